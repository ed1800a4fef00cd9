module tbr_irc_tb;
  import tbr_pkg::*;

  localparam int GRP_W = $bits(grp_rec_t);
  localparam int RE_W = $bits(re_rec_t);
`ifdef TBR_BUILD_SMALL
  localparam int SMALL = 1;
`else
  localparam int SMALL = 0;
`endif
  localparam int LATENCY_LIMIT = 96;
  localparam int INR_STEPS = 9;  // 0 to 40 dB in 5 dB steps

  typedef enum int {
    KIND_INTERFERER,
    KIND_TWO_INTERFERERS,
    KIND_ZERO_PIVOT,
    KIND_ZERO,
    KIND_INDEFINITE,
    KIND_TINY,
    KIND_PLAIN
  } kind_e;

  import "DPI-C" function void tbr_irc_seed(input int seed);
  import "DPI-C" function void tbr_irc_make_group(
    input int small_build,
    input int kind,
    input int irc,
    input int rx,
    input int inr_db,
    input int carrier,
    input int group_id,
    output bit [GRP_W-1:0] grp
  );
  import "DPI-C" function void tbr_irc_make_samples(
    input int small_build,
    input bit [GRP_W-1:0] grp,
    input int full_scale,
    inout bit [RE_W-1:0] re
  );
  import "DPI-C" function int tbr_irc_check_group(
    input int small_build,
    input bit [GRP_W-1:0] in_grp,
    input bit [GRP_W-1:0] out_grp,
    input int flag,
    output real reals[3],
    output int ints[3]
  );
  import "DPI-C" function int tbr_irc_check_re(
    input int small_build,
    input bit [GRP_W-1:0] in_grp,
    input bit [RE_W-1:0] in_re,
    input bit [RE_W-1:0] out_re,
    output real reals[2]
  );
  import "DPI-C" function int tbr_irc_model_group(
    input int small_build,
    input bit [GRP_W-1:0] in_grp,
    output bit [GRP_W-1:0] out_grp
  );
  import "DPI-C" function void tbr_irc_model_re(
    input int small_build,
    input bit [GRP_W-1:0] grp,
    input bit [RE_W-1:0] in_re,
    output bit [RE_W-1:0] out_re
  );
  import "DPI-C" function void tbr_irc_make_case(
    input int small_build,
    input int which,
    input int index,
    input int group_id,
    output bit [GRP_W-1:0] grp
  );
  import "DPI-C" function void tbr_irc_make_case_samples(
    input int small_build,
    input int which,
    input int index,
    input int re_index,
    inout bit [RE_W-1:0] re
  );
  import "DPI-C" function int tbr_irc_exact_flag(
    input int small_build,
    input bit [GRP_W-1:0] grp
  );
  import "DPI-C" function int tbr_irc_float_clips(
    input int small_build,
    input bit [GRP_W-1:0] grp,
    input bit [RE_W-1:0] re
  );

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                        grp_valid = 1'b0;
  logic                        grp_ready;
  grp_rec_t                    grp;
  logic                        re_valid = 1'b0;
  logic                        re_ready;
  re_rec_t                     re;
  logic                        out_grp_valid;
  logic                        out_grp_ready = 1'b1;
  grp_rec_t                    out_grp;
  logic                        out_re_valid;
  logic                        out_re_ready = 1'b1;
  re_rec_t                     out_re;
  logic     [NUM_CARRIERS-1:0] pivot_flag;

  tbr_irc u_irc (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_grp_valid (grp_valid),
      .o_grp_ready (grp_ready),
      .i_grp       (grp),
      .i_re_valid  (re_valid),
      .o_re_ready  (re_ready),
      .i_re        (re),
      .o_grp_valid (out_grp_valid),
      .i_grp_ready (out_grp_ready),
      .o_grp       (out_grp),
      .o_re_valid  (out_re_valid),
      .i_re_ready  (out_re_ready),
      .o_re        (out_re),
      .o_pivot_flag(pivot_flag)
  );

  // RANDOM NUMBERS
  bit [31:0] seed = 32'h2468_ace1;
  `include "tbr_random.svh"

  // SCOREBOARD
  typedef struct {
    bit [GRP_W-1:0] grp;
    longint         accepted;
  } grp_expect_t;

  typedef struct {
    bit [RE_W-1:0]  re;
    bit [GRP_W-1:0] grp;
  } re_expect_t;

  grp_expect_t grp_expected[$];
  re_expect_t re_expected[$];
  bit group_flags[$];  // pivot flag of each group, in combine order
  bit model_check = 1'b0;
  int errors = 0;
  int groups_checked = 0;
  int bound_checked = 0;
  int q_checked = 0;
  int res_checked = 0;
  int res_bound_checked = 0;
  int flags_seen = 0;
  int flags_expected = 0;
  int model_mismatches = 0;
  real worst_ratio[INR_STEPS];
  real worst_abs[INR_STEPS];
  real worst_re_ratio = 0.0;
  real q_low = 1.0e9;
  real q_high = 0.0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  bit latency_phase = 1'b0;
  bit grp_pending = 1'b0;
  longint grp_offered = 0;
  int inr_of_group[$];

  // Review case run instead of the random bench (+case=N), 0 for none
  int review_case = 0;
  int case_checks = 0;

  // The flag of a group pulses in the cycle after the group is combined, which
  // can be the cycle its record leaves, so both are handled in one process.
  logic combine_d = 1'b0;
  logic [CAR_IDX_W-1:0] combine_carrier_d;

  always @(posedge clk) begin
    longint offered;
    if (!rst_n) begin
      combine_d <= 1'b0;
    end else begin
      combine_d <= u_irc.combine;
      combine_carrier_d <= u_irc.store_grp.job.carrier;
      if (combine_d) group_flags.push_back(pivot_flag[combine_carrier_d]);
      if (pivot_flag != '0) flags_seen++;
      if (pivot_flag != '0 && !combine_d) begin
        $display("ERROR: pivot flag without a group at cycle %0d", cycle);
        errors++;
      end
    end
    offered = grp_pending ? grp_offered : cycle;
    if (rst_n) begin
      grp_offered = offered;
      grp_pending = out_grp_valid && !out_grp_ready;
    end
    if (rst_n && out_grp_valid && out_grp_ready) begin
      if (grp_expected.size() == 0 || group_flags.size() == 0) begin
        $display("ERROR: unexpected group at cycle %0d", cycle);
        errors++;
      end else begin
        grp_expect_t e;
        real reals[3];
        int ints[3];
        int fail;
        int inr;
        bit flag;
        e = grp_expected.pop_front();
        inr = inr_of_group.pop_front();
        flag = group_flags.pop_front();
        if (latency_phase) begin
          automatic int latency = int'(offered - e.accepted);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        fail = tbr_irc_check_group(SMALL, e.grp, out_grp, int'(flag), reals, ints);
        groups_checked++;
        if (review_case == 4) begin
          automatic int exact = tbr_irc_exact_flag(SMALL, e.grp);
          case_checks++;
          if (exact != int'(flag)) begin
            errors++;
            $display("ERROR: group %0d pivot flag %0d, the exact pivots against the floor give %0d",
                     out_grp.group_id, flag, exact);
          end
        end
        if (ints[2] == 1) flags_expected++;
        if (ints[0] != 0) begin
          bound_checked++;
          if (reals[0] > worst_ratio[inr]) worst_ratio[inr] = reals[0];
          if (reals[1] > worst_abs[inr]) worst_abs[inr] = reals[1];
        end
        if (ints[1] != 0) begin
          q_checked++;
          if (reals[2] < q_low) q_low = reals[2];
          if (reals[2] > q_high) q_high = reals[2];
        end
        if (fail != 0) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR: group %0d fails check %0d (bound ratio %0.3f, q top %0.1f, flag %0d)",
                     out_grp.group_id, fail, reals[0], reals[2], flag);
            $display("  in  %h", e.grp);
            $display("  out %h", out_grp);
          end
        end
        if (model_check) begin
          bit [GRP_W-1:0] model_grp;
          int model_flag;
          model_flag = tbr_irc_model_group(SMALL, e.grp, model_grp);
          if (out_grp !== grp_rec_t'(model_grp) || model_flag != int'(flag)) begin
            model_mismatches++;
            errors++;
            if (model_mismatches < 5) begin
              $display("ERROR: group %0d differs from the model (flag %0d, model %0d)",
                       out_grp.group_id, flag, model_flag);
              $display("  rtl   %h", out_grp);
              $display("  model %h", model_grp);
            end
          end
        end
      end
    end
  end

  // RE CHECKS
  always @(posedge clk) begin
    if (rst_n && out_re_valid && out_re_ready) begin
      if (re_expected.size() == 0) begin
        $display("ERROR: unexpected RE at cycle %0d", cycle);
        errors++;
      end else begin
        re_expect_t e;
        real reals[2];
        int fail;
        e = re_expected.pop_front();
        fail = tbr_irc_check_re(SMALL, e.grp, e.re, out_re, reals);
        res_checked++;
        if (review_case == 3) begin
          automatic re_rec_t in_re = e.re;
          automatic bit clips = tbr_irc_float_clips(SMALL, e.grp, e.re) != 0;
          case_checks++;
          if (out_re.pos.sat != (in_re.pos.sat || clips)) begin
            errors++;
            $display("ERROR: RE of group %0d sat %0d, float whitening clips %0d",
                     out_re.pos.group_id, out_re.pos.sat, clips);
          end
        end
        if (reals[0] > 0.0) res_bound_checked++;
        if (reals[0] > worst_re_ratio) worst_re_ratio = reals[0];
        if (fail != 0) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR: RE of group %0d fails check %0d (bound ratio %0.3f, error %0.1f LSB)",
                     out_re.pos.group_id, fail, reals[0], reals[1]);
            $display("  in  %h", e.re);
            $display("  out %h", out_re);
          end
        end
        if (model_check) begin
          bit [RE_W-1:0] model_re;
          tbr_irc_model_re(SMALL, e.grp, e.re, model_re);
          if (out_re !== re_rec_t'(model_re)) begin
            model_mismatches++;
            errors++;
            if (model_mismatches < 5) begin
              $display("ERROR: RE of group %0d differs from the model", out_re.pos.group_id);
              $display("  rtl   %h", out_re);
              $display("  model %h", model_re);
            end
          end
        end
      end
    end
  end

  `include "tbr_source.svh"

  int output_stall_percent = 0;
  bit in_reset_phase = 1'b1;

  bit hold_grp_output = 1'b0;

  always @(posedge clk) begin
    automatic bit grp_draw = uniform(0, 99) >= output_stall_percent;
    out_grp_ready <= grp_draw && !hold_grp_output;
    out_re_ready  <= uniform(0, 99) >= output_stall_percent;
  end

  // FACTOR SPACING
  // Groups enter the factor at least 8 advancing cycles apart, and never while
  // it stands still. Stops are sorted by the advancing cycles since the last
  // group was taken, and counted when a group was waiting at the input.
  int advances_since_take = 8;
  int stops_by_phase[9];
  int stops_with_group_waiting = 0;
  bit factor_stopped = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      advances_since_take = 8;
      factor_stopped = 1'b0;
    end else begin
      if (!u_irc.u_factor.advance && !factor_stopped) begin
        stops_by_phase[advances_since_take]++;
        if (advances_since_take == 0 && grp_valid) stops_with_group_waiting++;
      end
      factor_stopped = !u_irc.u_factor.advance;
      if (!u_irc.u_factor.advance && u_irc.u_factor.o_ready) begin
        $display("ERROR: factor ready while it stands still at cycle %0d", cycle);
        errors++;
      end
      if (u_irc.u_factor.take) begin
        if (advances_since_take < 7) begin
          $display("ERROR: group taken %0d advancing cycles after the last at cycle %0d",
                   advances_since_take + 1, cycle);
          errors++;
        end
        advances_since_take = 0;
      end else if (u_irc.u_factor.advance && advances_since_take < 8) begin
        advances_since_take++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && grp_valid && grp_ready) begin
      grp_expected.push_back('{grp: grp, accepted: cycle});
    end
  end

  // No port takes a transfer while the unit is in reset.
  always @(posedge clk) begin
    if (!rst_n && !in_reset_phase && (grp_ready || re_ready)) begin
      $display("ERROR: a port is ready during reset at cycle %0d", cycle);
      errors++;
    end
  end

  // STIMULUS
  int group_count = 0;
  int sc_count = 0;

  task automatic add_group(input kind_e kind, input int irc, input int inr_step, input int res,
                           input int erase_percent);
    bit [GRP_W-1:0] g;
    bit first_done = 1'b0;
    int rx;
    grp_rec_t made;
    rx = uniform(2, MAX_RX);
    tbr_irc_make_group(SMALL, int'(kind), irc, rx, 5 * inr_step, uniform(0, NUM_CARRIERS - 1),
                       group_count, g);
    group_count++;
    made = g;
    group_queue.push_back(g);
    inr_of_group.push_back(inr_step);
    for (int i = 0; i < res; i++) begin
      bit [RE_W-1:0] bits;
      re_rec_t r;
      for (int w = 0; w < RE_W / 32; w++) bits[w*32+:32] = next32();
      r = bits;
      r.job = made.job;
      r.pos.sc = SC_W'(sc_count);
      r.pos.last = 1'b0;
      r.pos.sat = 1'b0;
      r.pos.erased = (i < res - 1 || first_done) && (uniform(0, 99) < erase_percent);
      r.pos.grp_first = !r.pos.erased && !first_done;
      r.pos.group_id = r.pos.erased ? '0 : made.group_id;
      if (r.pos.grp_first) first_done = 1'b1;
      bits = r;
      if (!r.pos.erased) tbr_irc_make_samples(SMALL, g, int'(uniform(0, 3) == 0), bits);
      if (r.pos.erased) begin
        r = bits;
        r.y = '0;
        bits = r;
      end
      sc_count++;
      re_queue.push_back(re_rec_t'(bits));
      re_expected.push_back('{re: bits, grp: g});
    end
  endtask

  task automatic add_case_group(input int index, input int res);
    bit [GRP_W-1:0] g;
    grp_rec_t made;
    tbr_irc_make_case(SMALL, review_case, index, group_count, g);
    group_count++;
    made = g;
    group_queue.push_back(g);
    inr_of_group.push_back(0);
    for (int i = 0; i < res; i++) begin
      bit [RE_W-1:0] bits;
      re_rec_t r;
      for (int w = 0; w < RE_W / 32; w++) bits[w*32+:32] = next32();
      r = bits;
      r.job = made.job;
      r.pos.sc = SC_W'(sc_count);
      r.pos.last = 1'b0;
      r.pos.sat = 1'b0;
      r.pos.erased = 1'b0;
      r.pos.grp_first = (i == 0);
      r.pos.group_id = made.group_id;
      bits = r;
      tbr_irc_make_case_samples(SMALL, review_case, index, i, bits);
      sc_count++;
      re_queue.push_back(re_rec_t'(bits));
      re_expected.push_back('{re: bits, grp: g});
    end
  endtask

  // REVIEW CASES
  // W1 stops the factor with groups at every stage. The first rounds offer a
  // group every 8 cycles into a held output, which stops the factor one
  // advancing cycle after a group was taken with the next group waiting. The
  // later rounds add input gaps of up to 90% and short output releases, so
  // the stops fall at other distances from the last group. The other cases
  // whiten the review's covariances and samples.
  task automatic run_review_case();
    if (review_case == 1) begin
      for (int round = 0; round < 24; round++) begin
        input_gap_percent = round < 8 ? 0 : 30 * (round % 4);
        output_stall_percent = round < 8 ? 0 : 90;
        hold_grp_output = round < 8;
        for (int i = 0; i < 24; i++) add_group(KIND_INTERFERER, 1, uniform(0, INR_STEPS - 1), 4, 0);
        repeat (300 + round) @(posedge clk);
        hold_grp_output = 1'b0;
        output_stall_percent = 0;
        drain(20000);
      end
      input_gap_percent = 0;
    end else begin
      for (int index = 0; index < 2; index++) add_case_group(index, 2);
      drain(20000);
    end
  endtask

  function automatic bit review_case_applied();
    case (review_case)
      1: return stops_with_group_waiting > 0;
      2: return res_bound_checked > 0 && bound_checked > 0;
      3, 4: return case_checks > 0;
      6: return q_checked > 0;
      default: return 1'b0;
    endcase
  endfunction

  task automatic drain(input int limit);
    int waited = 0;
    while ((grp_expected.size() > 0 || re_expected.size() > 0 || group_queue.size() > 0 ||
            re_queue.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $display("ERROR: drain timed out with %0d groups and %0d REs outstanding",
               grp_expected.size(), re_expected.size());
      errors++;
    end
  endtask

  // Line rate: a group of 4 REs every 8 cycles with nothing stalled must keep
  // the RE output at 0.5 a cycle.
  longint rate_first = 0;
  longint rate_last = 0;
  int     rate_res = 0;
  bit     rate_phase = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rate_phase && out_re_valid && out_re_ready) begin
      if (rate_res == 0) rate_first = cycle;
      rate_last = cycle;
      rate_res++;
    end
  end

  bit [31:0] first_seed;

  initial begin
    int  n;
    int  kind;
    real rate;
    for (int i = 0; i < INR_STEPS; i++) begin
      worst_ratio[i] = 0.0;
      worst_abs[i]   = 0.0;
    end
    if ($value$plusargs("seed=%d", n)) seed = 32'(n);
    if (seed == 0) seed = 1;
    first_seed = seed;
    if ($value$plusargs("model=%d", n)) model_check = (n != 0);
    if ($value$plusargs("case=%d", n)) review_case = n;
    tbr_irc_seed(int'(seed));
    repeat (4) @(posedge clk);
    in_reset_phase = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);

    if (review_case != 0) begin
      run_review_case();
      $display("tbr_irc review case W%0d, %s build, seed %0d", review_case,
               (SMALL != 0) ? "small" : "large", first_seed);
      $display("groups %0d, bound applied %0d, q checked %0d, REs %0d (bound applied %0d)",
               groups_checked, bound_checked, q_checked, res_checked, res_bound_checked);
      $display("worst H error %0.2f LSB, %0.3f of its bound, worst y error %0.3f of its bound",
               worst_abs[0], worst_ratio[0], worst_re_ratio);
      if (q_checked > 0) $display("largest W part implied by q: %0.1f to %0.1f", q_low, q_high);
      $display("pivot flags %0d, case checks %0d", flags_seen, case_checks);
      $display("factor stops by advancing cycles since a group was taken (0 to 7, 8 or more):");
      for (int i = 0; i < 9; i++) $write(" %0d", stops_by_phase[i]);
      $display(", %0d right after a group with the next one waiting", stops_with_group_waiting);
      $display("model comparison %s, %0d mismatches", model_check ? "on" : "off", model_mismatches);
      if (!review_case_applied()) begin
        $display("ERROR: the case never applied");
        errors++;
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // Line rate, irc=1 with one interferer at every level
    latency_phase = 1'b1;
    rate_phase = 1'b1;
    for (int i = 0; i < 200; i++) add_group(KIND_INTERFERER, 1, i % INR_STEPS, 4, 0);
    drain(20000);
    rate_phase = 1'b0;
    latency_phase = 1'b0;
    rate = (rate_last > rate_first) ? real'(rate_res - 1) / real'(rate_last - rate_first) : 0.0;

    // Alternating irc=0 and irc=1 groups, interferers of every level
    for (int i = 0; i < 400; i++) begin
      add_group((i % 7 == 3) ? KIND_TWO_INTERFERERS : KIND_INTERFERER, i % 2, (i / 2) % INR_STEPS,
                uniform(1, 6), 0);
    end
    drain(40000);

    // Stalls on every side, gaps and erased REs, and every kind of covariance
    input_gap_percent = 30;
    output_stall_percent = 30;
    for (int i = 0; i < 600; i++) begin
      kind = uniform(0, 6);
      add_group(kind_e'(kind), (uniform(0, 4) == 0) ? 0 : 1, uniform(0, INR_STEPS - 1), uniform(1, 8
                ), 20);
    end
    drain(80000);
    input_gap_percent = 0;
    output_stall_percent = 0;

    // Reset in mid-traffic, then traffic from the first cycle after it
    for (int i = 0; i < 40; i++) add_group(KIND_INTERFERER, 1, uniform(0, INR_STEPS - 1), 4, 10);
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    group_queue.delete();
    re_queue.delete();
    grp_expected.delete();
    re_expected.delete();
    group_flags.delete();
    inr_of_group.delete();
    rst_n <= 1'b1;
    for (int i = 0; i < 40; i++) add_group(KIND_INTERFERER, 1, uniform(0, INR_STEPS - 1), 4, 0);
    drain(20000);

    // REPORT
    $display("tbr_irc bench, %s build, seed %0d", (SMALL != 0) ? "small" : "large", first_seed);
    $display("groups %0d, bound applied %0d, q checked %0d, REs %0d (bound applied %0d)",
             groups_checked, bound_checked, q_checked, res_checked, res_bound_checked);
    for (int i = 0; i < INR_STEPS; i++) begin
      $display("  INR %2d dB: worst H error %0.2f LSB, %0.3f of its bound", 5 * i, worst_abs[i],
               worst_ratio[i]);
    end
    $display("worst y error %0.3f of its bound", worst_re_ratio);
    $display("largest W part implied by q: %0.1f to %0.1f", q_low, q_high);
    $display("pivot flags %0d (%0d required)", flags_seen, flags_expected);
    $display("group latency %0d to %0d cycles, line-rate RE output %0.3f per cycle", latency_min,
             latency_max, rate);
    $display("model comparison %s, %0d mismatches", model_check ? "on" : "off", model_mismatches);
    if (latency_max > LATENCY_LIMIT) begin
      $display("ERROR: group latency %0d over %0d cycles", latency_max, LATENCY_LIMIT);
      errors++;
    end
    if (rate < 0.499) begin
      $display("ERROR: line-rate RE output below 0.5 a cycle");
      errors++;
    end
    if (bound_checked == 0 || res_bound_checked == 0 || flags_seen == 0) begin
      $display("ERROR: a check never applied");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("ERROR: time limit");
    $display("TEST FAILED");
    $finish;
  end

endmodule
