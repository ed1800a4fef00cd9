module tbr_qr_tb;
  import tbr_pkg::*;

  localparam int GRP_W = $bits(grp_rec_t);
  localparam int QR_W = $bits(qr_rec_t);
  localparam int RE_W = $bits(re_rec_t);
  localparam int LAT_REC_W = $bits(lat_rec_t);
`ifdef TBR_BUILD_SMALL
  localparam int SMALL = 1;
`else
  localparam int SMALL = 0;
`endif
  localparam int LATENCY_LIMIT = 320;
  localparam int LATENCY = (SMALL != 0) ? 161 : 309;  // with an empty output buffer
  // R and G are checked in the C reference against tolerances that grow with
  // the conditioning of the rows up to the one checked.

  import "DPI-C" function void tbr_dpi_qr(
    input int small_build,
    input bit [GRP_W-1:0] grp,
    output bit [QR_W-1:0] qr
  );
  import "DPI-C" function int tbr_qr_float_check(
    input int small_build,
    input bit [GRP_W-1:0] grp,
    input bit [QR_W-1:0] qr,
    output real reals[6],
    output int ints[6]
  );
  import "DPI-C" function void tbr_qr_dpi_rot(
    input int small_build,
    input bit [QR_W-1:0] qr,
    input bit [RE_W-1:0] re,
    output bit [LAT_REC_W-1:0] lat
  );

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic     grp_valid = 1'b0;
  logic     grp_ready;
  grp_rec_t grp;
  logic     qr_valid;
  logic     qr_ready;
  qr_rec_t  qr;
  logic     re_valid = 1'b0;
  logic     re_ready;
  re_rec_t  re;
  logic     lat_valid;
  logic     lat_ready;
  lat_rec_t lat;

  tbr_qr u_qr (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_grp_valid(grp_valid),
      .o_grp_ready(grp_ready),
      .i_grp      (grp),
      .o_qr_valid (qr_valid),
      .i_qr_ready (qr_ready),
      .o_qr       (qr)
  );

  tbr_rot u_rot (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_qr_valid (qr_valid),
      .o_qr_ready (qr_ready),
      .i_qr       (qr),
      .i_re_valid (re_valid),
      .o_re_ready (re_ready),
      .i_re       (re),
      .o_lat_valid(lat_valid),
      .i_lat_ready(lat_ready),
      .o_lat      (lat)
  );

  // RANDOM NUMBERS
  bit [31:0] seed = 32'h1234_5678;
  `include "tbr_random.svh"

  function automatic real unit_real();
    return real'(next32()) / 4294967296.0;
  endfunction

  // The stimulus functions are inlined at every call. The loops marked
  // unroll_disable stay rolled, which halves the bench's generated code.
  function automatic real gauss();
    real sum = 0.0;
    /* verilator unroll_disable */
    for (int i = 0; i < 12; i++) sum += unit_real();
    return sum - 6.0;
  endfunction

  // Box-Muller, for the flag rates, whose near-singular channels sit in the tails
  function automatic void complex_normal(output real real_part, output real imag_part);
    real radius;
    real angle;
    radius = $sqrt(-$ln((real'(next32()) + 1.0) / 4294967296.0));
    angle = 6.283185307179586 * unit_real();
    real_part = radius * $cos(angle);
    imag_part = radius * $sin(angle);
  endfunction

  function automatic logic signed [15:0] to16(input real value);
    if (value > 32767.0) return 16'sd32767;
    if (value < -32768.0) return -16'sd32768;
    return 16'(int'($rtoi(value)));
  endfunction

  // STIMULUS
  typedef enum int {
    KIND_RANDOM,
    KIND_RANK2,
    KIND_ZERO_NOISE,
    KIND_MAX_NOISE,
    KIND_TINY,
    KIND_FULL,
    KIND_MIXED
  } kind_e;

  int group_count = 0;

  function automatic grp_rec_t make_group(input kind_e kind, input int layers, input int rx,
                                          input int qam);
    grp_rec_t g;
    real amp;
    real snr_db;
    real s2;
    for (int w = 0; w < GRP_W / 32; w++) g[w*32+:32] = next32();  // garbage everywhere first
    g.job.carrier = CAR_IDX_W'(uniform(0, NUM_CARRIERS - 1));
    g.job.desc.layers = LAYER_W'(layers);
    g.job.desc.rx = RX_W'(rx);
    g.job.desc.qam = QAM_W'(qam);
    g.group_id = GROUP_ID_W'(group_count);
    group_count++;
    amp = 2.0 ** (real'(uniform(4, 140)) / 10.0);
    if (kind == KIND_TINY) amp = 1.0;
    if (kind == KIND_FULL) amp = 40000.0;
    /* verilator unroll_disable */
    for (int r = 0; r < MAX_RX; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (kind == KIND_MIXED && uniform(0, 3) == 0) begin
          g.h[r][l].re = (uniform(0, 1) == 1) ? 16'sd32767 : -16'sd32768;
          g.h[r][l].im = to16(gauss() * 2.0);
        end else begin
          g.h[r][l].re = to16(gauss() * amp / 1.41);
          g.h[r][l].im = to16(gauss() * amp / 1.41);
        end
      end
    end
    if (kind == KIND_RANK2 && MAX_LAYERS == 4) begin
      for (int r = 0; r < MAX_RX; r++) begin
        g.h[r][0].re = g.h[r][0].re >>> 1;
        g.h[r][0].im = g.h[r][0].im >>> 1;
        g.h[r][1].re = g.h[r][1].re >>> 1;
        g.h[r][1].im = g.h[r][1].im >>> 1;
        g.h[r][2].re = g.h[r][0].re + g.h[r][1].re;
        g.h[r][2].im = g.h[r][0].im + g.h[r][1].im;
        g.h[r][3].re = g.h[r][0].re - g.h[r][1].im;
        g.h[r][3].im = g.h[r][0].im + g.h[r][1].re;
      end
    end
    snr_db = real'(uniform(-10, 50));
    s2 = amp * amp / (10.0 ** (snr_db / 10.0));
    if (s2 > 4.0e9) s2 = 4.0e9;
    g.sigma2 = 32'($rtoi(s2));
    if (kind == KIND_ZERO_NOISE) g.sigma2 = 0;
    if (kind == KIND_MAX_NOISE) g.sigma2 = 32'hFFFF_FFFF;
    if (kind == KIND_TINY) g.sigma2 = 32'(uniform(0, 40));
    return g;
  endfunction

  // Full-size 16-QAM group at the given SNR, with unit average channel gain
  // at 2048 input LSBs. A rank-2 channel is A B / sqrt(2), with A of MAX_RX by
  // 2 and B of 2 by MAX_LAYERS, so the combining weights are random too.
  function automatic grp_rec_t make_rate_group(input bit rank2, input real snr_db);
    grp_rec_t g;
    real h_re[MAX_RX][MAX_LAYERS];
    real h_im[MAX_RX][MAX_LAYERS];
    real a_re[MAX_RX][2];
    real a_im[MAX_RX][2];
    real b_re[2][MAX_LAYERS];
    real b_im[2][MAX_LAYERS];
    g = make_group(KIND_RANDOM, MAX_LAYERS, MAX_RX, 4);
    for (int r = 0; r < MAX_RX; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) complex_normal(h_re[r][l], h_im[r][l]);
    end
    if (rank2) begin
      for (int r = 0; r < MAX_RX; r++) begin
        for (int k = 0; k < 2; k++) complex_normal(a_re[r][k], a_im[r][k]);
      end
      for (int k = 0; k < 2; k++) begin
        for (int l = 0; l < MAX_LAYERS; l++) complex_normal(b_re[k][l], b_im[k][l]);
      end
      for (int r = 0; r < MAX_RX; r++) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          h_re[r][l] = 0.0;
          h_im[r][l] = 0.0;
          for (int k = 0; k < 2; k++) begin
            h_re[r][l] += (a_re[r][k] * b_re[k][l] - a_im[r][k] * b_im[k][l]) * 0.7071067811865476;
            h_im[r][l] += (a_re[r][k] * b_im[k][l] + a_im[r][k] * b_re[k][l]) * 0.7071067811865476;
          end
        end
      end
    end
    for (int r = 0; r < MAX_RX; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        g.h[r][l].re = to16(h_re[r][l] * 2048.0);
        g.h[r][l].im = to16(h_im[r][l] * 2048.0);
      end
    end
    g.sigma2 = 32'($rtoi(2048.0 * 2048.0 / (10.0 ** (snr_db / 10.0)) + 0.5));
    return g;
  endfunction

  function automatic int random_qam();
    int bits;
    bits = 2 * uniform(1, MAX_QAM_BITS / 2);
    return bits;
  endfunction

  function automatic void show_group(input grp_rec_t g);
    $display("  layers %0d rx %0d qam %0d sigma2 %0d", g.job.desc.layers, g.job.desc.rx,
             g.job.desc.qam, g.sigma2);
    for (int r = 0; r < MAX_RX; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        $write(" (%0d,%0d)", int'(g.h[r][l].re), int'(g.h[r][l].im));
      end
      $write("\n");
    end
  endfunction

  // SCOREBOARD
  typedef struct {
    bit [GRP_W-1:0] grp;
    bit [QR_W-1:0]  qr;
    longint         accepted;
    int             rate_point;  // flag rate point of the group, -1 for none
  } expect_t;

  // FLAG RATE POINTS
  localparam int RATE_POINTS = 6;  // i.i.d. then rank 2, at 10, 20 and 30 dB
  localparam real RATE_SNR[3] = '{10.0, 20.0, 30.0};
  int rate_point_groups = 500;
  int rate_seen[RATE_POINTS];
  int rate_flagged[RATE_POINTS];
  int rate_point_queue[$];

  expect_t            expected               [$];
  int                 errors = 0;
  int                 model_mismatches = 0;
  int                 accuracy_failures = 0;
  int                 rot_mismatches = 0;
  int                 checked = 0;
  int                 accuracy_checked = 0;
  int                 accuracy_skipped = 0;
  int                 order_differs = 0;
  int                 order_clear_groups = 0;
  real                worst_r = 0.0;
  real                worst_g = 0.0;
  real                worst_r_scale = 0.0;
  real                worst_g_ratio = 0.0;
  real                worst_r_ratio = 0.0;
  real                worst_bwd_ratio = 0.0;
  int                 forward_checked = 0;
  int                 rank_checked = 0;
  int                 backward_checked = 0;
  int                 latency_min = 1 << 30;
  int                 latency_max = 0;
  longint             last_accept = -1;
  int                 gap_min = 1 << 30;
  int                 gap_max = 0;
  bit                 measure_rate = 1'b0;
  bit                 stall_phase = 1'b0;
  bit                 qr_pending = 1'b0;
  longint             qr_offered = 0;
  int                 rate_groups = 0;

  // Decompositions as tbr_rot should see them, for the RE checks
  bit      [QR_W-1:0] rot_groups             [$];

  always @(posedge clk) begin
    if (rst_n && grp_valid && grp_ready) begin
      expect_t e;
      bit [QR_W-1:0] model_qr;
      tbr_dpi_qr(SMALL, grp, model_qr);
      e.grp = grp;
      e.qr = model_qr;
      e.accepted = cycle;
      e.rate_point = rate_point_queue.pop_front();
      expected.push_back(e);
      rot_groups.push_back(model_qr);
      if (measure_rate && last_accept >= 0) begin
        automatic int gap = int'(cycle - last_accept);
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
        rate_groups++;
      end
      last_accept = cycle;
    end
  end

  // The latency runs from the cycle a group is taken to the cycle its record
  // is first offered.
  always @(posedge clk) begin
    longint offered;
    offered = qr_pending ? qr_offered : cycle;
    if (rst_n) begin
      qr_offered = offered;
      qr_pending = qr_valid && !qr_ready;
    end
    if (rst_n && qr_valid && qr_ready) begin
      if (expected.size() == 0) begin
        $display("ERROR: unexpected decomposition at cycle %0d", cycle);
        errors++;
      end else begin
        expect_t e;
        real reals[6];
        int ints[6];
        int latency;
        e = expected.pop_front();
        latency = int'(offered - e.accepted);
        if (!stall_phase) begin
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (qr !== qr_rec_t'(e.qr)) begin
          model_mismatches++;
          if (model_mismatches < 5) begin
            $display("ERROR: group %0d differs from the model", qr.group_id);
            $display("  rtl   %h", qr);
            $display("  model %h", e.qr);
          end
          errors++;
        end
        checked++;
        if (e.rate_point >= 0) begin
          rate_seen[e.rate_point]++;
          if (qr.rank != '0) rate_flagged[e.rate_point]++;
        end
        if (tbr_qr_float_check(SMALL, e.grp, qr, reals, ints) != 0) begin
          // reals: R error, largest R entry, G error, G, backward and R errors
          // against their tolerances. ints: forward and backward applied,
          // rank misses, same order, clear order, rank flags checked.
          accuracy_checked++;
          rank_checked += ints[5];
          if (ints[0] != 0) forward_checked++;
          if (ints[1] != 0) backward_checked++;
          if (ints[3] == 0) order_differs++;
          if (ints[4] != 0) order_clear_groups++;
          // Where the float order is clear-cut, the design must take it.
          if (ints[4] != 0 && ints[3] == 0) begin
            accuracy_failures++;
            $display("ERROR: group %0d sorted unlike the float QR, perm %h", qr.group_id, qr.perm);
            show_group(grp_rec_t'(e.grp));
            errors++;
          end
          if (ints[0] != 0 && reals[0] > worst_r) begin
            worst_r = reals[0];
            worst_r_scale = reals[1];
          end
          if (ints[0] != 0 && reals[2] > worst_g) worst_g = reals[2];
          if (ints[0] != 0 && reals[3] > worst_g_ratio) worst_g_ratio = reals[3];
          if (ints[1] != 0 && reals[4] > worst_bwd_ratio) worst_bwd_ratio = reals[4];
          if (ints[0] != 0 && reals[5] > worst_r_ratio) worst_r_ratio = reals[5];
          if ((ints[0] != 0 && (reals[5] > 1.0 || reals[3] > 1.0)) ||
              (ints[1] != 0 && reals[4] > 1.0) || ints[2] != 0) begin
            accuracy_failures++;
            if (accuracy_failures < 5) begin
              $display("ERROR: group %0d off the float QR: R %0.1f LSB (largest %0.0f), G %0.4f",
                       qr.group_id, reals[0], reals[1], reals[2]);
              $display("  R %0.2f, G %0.2f and backward %0.2f of tolerance, rank misses %0d",
                       reals[5], reals[3], reals[4], ints[2]);
              show_group(grp_rec_t'(e.grp));
            end
            errors++;
          end
        end else begin
          accuracy_skipped++;
        end
      end
    end
  end

  // RE STREAM AND ROTATION CHECK
  typedef struct {
    bit [RE_W-1:0] re;
    int            group;  // index into rot_groups, -1 when erased
  } re_expect_t;

  re_expect_t re_expected             [$];
  int         re_checked = 0;
  int         rate_res = 0;
  longint     rate_first = 0;
  longint     rate_last = 0;
  bit         in_reset_phase = 1'b1;
  int         rot_group_next = 0;
  bit         lat_ready_random = 1'b0;

  always @(posedge clk) begin
    if (rst_n && lat_valid && lat_ready) begin
      if (re_expected.size() == 0) begin
        $display("ERROR: unexpected lattice RE at cycle %0d", cycle);
        errors++;
      end else begin
        re_expect_t e;
        bit [LAT_REC_W-1:0] model_lat;
        bit [QR_W-1:0] group_qr;
        e = re_expected.pop_front();
        group_qr = (e.group >= 0) ? rot_groups[e.group] : '0;
        tbr_qr_dpi_rot(SMALL, group_qr, e.re, model_lat);
        if (lat !== lat_rec_t'(model_lat)) begin
          rot_mismatches++;
          if (rot_mismatches < 5) begin
            $display("ERROR: lattice RE differs from the model at cycle %0d", cycle);
            $display("  rtl   %h", lat);
            $display("  model %h", model_lat);
          end
          errors++;
        end
        re_checked++;
        if (measure_rate) begin
          if (rate_res == 0) rate_first = cycle;
          rate_last = cycle;
          rate_res++;
        end
      end
    end
  end

  // No port takes a transfer while its unit is in reset.
  always @(posedge clk) begin
    if (!rst_n && !in_reset_phase && (grp_ready || re_ready || qr_ready)) begin
      $display("ERROR: a port is ready during reset at cycle %0d", cycle);
      errors++;
    end
  end

  // ADMISSION
  // o_grp_ready follows from the cycles before alone: high when no group was
  // taken in the previous 7 cycles and fewer than OUTPUT_ENTRIES groups are
  // taken and not yet passed on. A reset drops every group, so the count and
  // the spacing start afresh after it.
  localparam int OUTPUT_ENTRIES = 64;
  int outstanding = 0;
  int outstanding_max = 0;
  int since_taken = 8;
  int admission_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding = 0;
      since_taken = 8;
    end else begin
      automatic bit want = since_taken >= 8 && outstanding < OUTPUT_ENTRIES;
      if (grp_ready !== want) begin
        admission_errors++;
        if (admission_errors < 5) begin
          $display("ERROR: o_grp_ready %b at cycle %0d, expected %b", grp_ready, cycle, want);
          $display("  %0d groups outstanding, %0d cycles since one was taken", outstanding,
                   since_taken);
        end
        errors++;
      end
      if (grp_valid && grp_ready) since_taken = 1;
      else if (since_taken < 8) since_taken++;
      outstanding += int'(grp_valid && grp_ready) - int'(qr_valid && qr_ready);
      if (outstanding > outstanding_max) outstanding_max = outstanding;
    end
  end

  `include "tbr_source.svh"

  always @(posedge clk) begin
    lat_ready <= lat_ready_random ? (uniform(0, 99) < 70) : 1'b1;
  end

  // One group and its REs: the first non-erased RE carries grp_first.
  int re_group_index = 0;

  task automatic add_group(input grp_rec_t g, input int res, input int erase_percent,
                           input int rate_point = -1);
    bit first_done = 1'b0;
    group_queue.push_back(g);
    rate_point_queue.push_back(rate_point);
    for (int i = 0; i < res; i++) begin
      re_expect_t e;
      re_rec_t r;
      for (int w = 0; w < RE_W / 32; w++) r[w*32+:32] = next32();
      r.job = g.job;
      r.pos.group_id = g.group_id;
      r.pos.sat = 1'b0;
      r.pos.erased = (i < res - 1 || first_done) && (uniform(0, 99) < erase_percent);
      r.pos.grp_first = !r.pos.erased && !first_done;
      if (r.pos.grp_first) first_done = 1'b1;
      e.re = r;
      e.group = r.pos.erased ? -1 : re_group_index;
      re_queue.push_back(r);
      re_expected.push_back(e);
    end
    re_group_index++;
  endtask

  // PHASES
  task automatic drain(input int limit);
    int waited = 0;
    while ((expected.size() > 0 || re_expected.size() > 0 || group_queue.size() > 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $display("ERROR: drain timed out with %0d groups and %0d REs outstanding", expected.size(),
               re_expected.size());
      errors++;
    end
  endtask

  re_rec_t held_res[$];
  int      full_outstanding = 0;
  int      tiny_groups = 0;

  initial begin
    int n;
    if ($value$plusargs("seed=%d", n)) seed = 32'(n);
    if ($value$plusargs("rate_groups=%d", n)) rate_point_groups = n;
    if ($value$plusargs("tiny_groups=%d", n)) tiny_groups = n;
    if (seed == 0) seed = 1;  // the generator sticks at zero
    repeat (4) @(posedge clk);
    in_reset_phase = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);

    // Full rate: back-to-back groups of 4 REs, everything ready
    measure_rate = 1'b1;
    for (int i = 0; i < 300; i++) begin
      automatic int layers = uniform(1, MAX_LAYERS);
      add_group(make_group(
                KIND_RANDOM, layers, uniform(layers > 2 ? layers : 2, MAX_RX), random_qam()), 4, 0);
    end
    drain(20000);
    measure_rate = 1'b0;

    // Stalls on both sides, gaps on the inputs, erased REs
    stall_phase = 1'b1;
    lat_ready_random = 1'b1;
    input_gap_percent = 30;
    for (int i = 0; i < 300; i++) begin
      automatic int layers = uniform(1, MAX_LAYERS);
      add_group(make_group(
                KIND_RANDOM, layers, uniform(layers > 2 ? layers : 2, MAX_RX), random_qam()),
                uniform(1, 8), 20);
    end
    drain(40000);
    stall_phase = 1'b0;
    lat_ready_random = 1'b0;
    input_gap_percent = 0;

    // Extremes, at every layer, antenna and QAM count. One flat loop keeps the
    // stimulus from being unrolled into the bench's code.
    for (int index = 0; index < 4096; index++) begin
      automatic int kind = KIND_RANK2 + index / 512;
      automatic int layers = 1 + (index / 64) % 8;
      automatic int rx = 1 + (index / 8) % 8;
      automatic int qam = 2 * (index % 8);
      if (kind <= KIND_MIXED && layers <= MAX_LAYERS && rx >= layers && rx >= 2 &&
          rx <= MAX_RX && qam >= 2 && qam <= MAX_QAM_BITS) begin
        add_group(make_group(kind_e'(kind), layers, rx, qam), 2, 0);
      end
    end
    for (int i = 0; i < 100; i++) begin
      add_group(make_group(KIND_RANK2, MAX_LAYERS, MAX_RX, random_qam()), 2, 0);
    end
    drain(40000);

    // Rank flag rates. Rank-2 channels need 4 layers, so the small build
    // measures i.i.d. channels only.
    /* verilator unroll_disable */
    for (int point = 0; point < RATE_POINTS; point++) begin
      if (point < 3 || MAX_LAYERS == 4) begin
        for (int i = 0; i < rate_point_groups; i++) begin
          add_group(make_rate_group(point >= 3, RATE_SNR[point%3]), 1, 0, point);
        end
      end
    end
    drain(40000 + 16 * RATE_POINTS * rate_point_groups);

    // Reset in mid-traffic, then traffic from the first cycle after it
    for (int i = 0; i < 60; i++) begin
      automatic int layers = uniform(1, MAX_LAYERS);
      add_group(make_group(
                KIND_RANDOM, layers, uniform(layers > 2 ? layers : 2, MAX_RX), random_qam()), 4,
                10);
    end
    repeat (200) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    group_queue.delete();
    re_queue.delete();
    expected.delete();
    rate_point_queue.delete();
    re_expected.delete();
    rot_groups.delete();
    re_group_index = 0;
    qr_pending = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < 60; i++) begin
      automatic int layers = uniform(1, MAX_LAYERS);
      add_group(make_group(
                KIND_RANDOM, layers, uniform(layers > 2 ? layers : 2, MAX_RX), random_qam()), 4,
                10);
    end
    drain(40000);

    // Full output buffer: the REs are held back, so tbr_rot takes no more
    // records and admission must stop at OUTPUT_ENTRIES groups outstanding.
    // Records wait in the buffer here, so their latency is not measured.
    stall_phase = 1'b1;
    for (int i = 0; i < OUTPUT_ENTRIES + 16; i++) begin
      automatic int layers = uniform(1, MAX_LAYERS);
      add_group(make_group(
                KIND_RANDOM, layers, uniform(layers > 2 ? layers : 2, MAX_RX), random_qam()), 2, 0);
    end
    held_res = re_queue;
    re_queue.delete();
    repeat (16 * OUTPUT_ENTRIES + 2 * LATENCY_LIMIT) @(posedge clk);
    full_outstanding = outstanding;
    re_queue = held_res;
    drain(40000);
    stall_phase = 1'b0;

    // Optional run of tiny full-size groups at the largest QAM, whose G sits
    // closest to its tolerance (+tiny_groups=N)
    /* verilator unroll_disable */
    for (int i = 0; i < tiny_groups; i++) begin
      add_group(make_group(KIND_TINY, MAX_LAYERS, MAX_RX, MAX_QAM_BITS), 1, 0);
    end
    drain(40000 + 16 * tiny_groups);

    $display("decompositions %0d, lattice REs %0d, accuracy checked %0d (skipped %0d clipped)",
             checked, re_checked, accuracy_checked, accuracy_skipped);
    $display("column order differs from the float QR in %0d groups (clear-cut groups %0d)",
             order_differs, order_clear_groups);
    $display("mismatches: decompositions %0d, lattice REs %0d, accuracy failures %0d",
             model_mismatches, rot_mismatches, accuracy_failures);
    $display("forward check on %0d groups: worst R error %0.1f LSB (largest entry %0.0f)",
             forward_checked, worst_r, worst_r_scale);
    $display("  worst R error %0.2f of its tolerance", worst_r_ratio);
    $display("  worst sigma G error %0.5f, %0.2f of its tolerance", worst_g, worst_g_ratio);
    $display("backward check on %0d groups: worst error %0.2f of its tolerance", backward_checked,
             worst_bwd_ratio);
    $display("rank flags checked against the float rule at %0d positions", rank_checked);
    for (int point = 0; point < RATE_POINTS; point++) begin
      if (rate_seen[point] > 0) begin
        $display("rank flag rate, %s at %0.0f dB: %0d of %0d groups (%0.3f%%)",
                 point < 3 ? "i.i.d." : "rank 2", RATE_SNR[point%3], rate_flagged[point],
                 rate_seen[point], 100.0 * real'(rate_flagged[point]) / real'(rate_seen[point]));
      end
    end
    // Limits on what the rank rule is for: ordinary channels rarely flagged at
    // 20 and 30 dB, rank-2 groups mostly flagged at 20 dB.
    if (rate_flagged[1] * 200 > rate_seen[1] || rate_flagged[2] * 200 > rate_seen[2]) begin
      $display("ERROR: more than 0.5%% of i.i.d. groups flagged at 20 or 30 dB");
      errors++;
    end
    if (MAX_LAYERS == 4 && rate_flagged[4] * 10 < rate_seen[4] * 8) begin
      $display("ERROR: fewer than 80%% of rank-2 groups flagged at 20 dB");
      errors++;
    end
    $display("admission: %0d cycles off the rule, at most %0d groups outstanding (%0d with REs held)",
             admission_errors, outstanding_max, full_outstanding);
    if (outstanding_max != OUTPUT_ENTRIES || full_outstanding != OUTPUT_ENTRIES) begin
      $display("ERROR: admission did not stop at exactly %0d groups outstanding", OUTPUT_ENTRIES);
      errors++;
    end
    $display("latency %0d to %0d cycles, group spacing %0d to %0d cycles over %0d groups",
             latency_min, latency_max, gap_min, gap_max, rate_groups);
    if (latency_max > LATENCY_LIMIT) begin
      $display("ERROR: latency %0d above %0d", latency_max, LATENCY_LIMIT);
      errors++;
    end
    if (latency_min != LATENCY || latency_max != LATENCY) begin
      $display("ERROR: latency not %0d cycles with an empty output buffer", LATENCY);
      errors++;
    end
    $display("lattice REs at full rate: %0d in %0d cycles", rate_res, rate_last - rate_first + 1);
    if (real'(rate_res) < 0.49 * real'(rate_last - rate_first + 1)) begin
      $display("ERROR: tbr_rot below 0.5 RE a cycle");
      errors++;
    end
    if (gap_min != 8 || gap_max != 8) begin
      $display("ERROR: groups not taken every 8 cycles at full rate");
      errors++;
    end
    if (checked == 0 || re_checked == 0 || forward_checked == 0 || backward_checked == 0 ||
        rank_checked == 0 || rate_seen[1] != rate_point_groups) begin
      $display("ERROR: nothing was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    int n;
    int limit;
    limit = 2000000;
    if ($value$plusargs("rate_groups=%d", n)) limit += 16 * RATE_POINTS * n;
    if ($value$plusargs("tiny_groups=%d", n)) limit += 16 * n;
    repeat (limit) @(posedge clk);
    $display("ERROR: timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
