module tbr_srch_tb;
  import tbr_pkg::*;

  // The scoreboard processes update their own variables in program order.
  /* verilator lint_off BLKSEQ */

  import "DPI-C" function void tbr_dpi_search(
    input int build_small,
    input bit [$bits(search_t)-1:0] job,
    output bit [$bits(result_t)-1:0] res
  );

`ifdef TBR_BUILD_SMALL
  localparam int SMALL = 1;
`else
  localparam int SMALL = 0;
`endif
  localparam int SLOTS = 1 << SLOT_W;

  // Place of a job in the cycle after the abort of its carrier
  typedef enum int {
    PLACE_NONE,
    PLACE_LOADED,  // loaded with its stale flag set
    PLACE_UNSEEN,  // aborted in the last cycle, not yet looked up
    PLACE_PENDING,
    PLACE_SEARCHING,
    PLACE_BUFFER
  } place_e;

  // DUT
  logic                       clk;
  logic                       rst_n;
  logic    [NUM_CARRIERS-1:0] abort;
  logic                       load_valid;
  logic                       load_ready;
  search_t                    search;
  logic                       result_valid;
  logic                       result_ready;
  result_t                    result;

  tbr_srch dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_abort       (abort),
      .i_load_valid  (load_valid),
      .o_load_ready  (load_ready),
      .i_search      (search),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SCOREBOARD
  result_t     expected       [SLOTS];
  bit          outstanding    [SLOTS];
  place_e      place          [SLOTS];  // PLACE_NONE unless stale
  longint      abort_cycle    [SLOTS];
  bit          bystander      [SLOTS];  // in flight when another carrier was aborted
  int          job_carrier    [SLOTS];
  longint      cycle;
  int          loaded;
  int          checked;
  int          errors;
  int          load_errors;
  int          result_errors;
  int          abort_errors;
  int          dropped;
  int          seed;
  int          ready_pct;
  int unsigned next_slot;
  search_t     queue_jobs     [    $];

  // CASES REACHED
  int          seen_cap_hit;
  int          seen_greedy;
  int          seen_empty;
  int          seen_leaf_stop;
  int          seen_hold;
  int          seen_tie;
  int          seen_place     [place_e];
  int          seen_stale_result;
  int          seen_bystander;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic logic signed [LAT_W-1:0] sat16(longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return LAT_W'(value);
  endfunction

  // Lattice with a random symbol vector and noise, or pure noise
  function automatic search_t make_job(int layers, int qam, int list, int cap, bit noise_only);
    search_t job;
    int pam;
    int r_max;
    int sym[MAX_LEVELS];
    if (list < 1 || list > LEAF_MAX || cap < 1 || cap > MAX_CAP) begin
      $fatal(1, "list %0d or cap %0d out of range", list, cap);
    end
    job               = '0;
    job.tag.layers    = LAYER_W'(layers);
    job.tag.qam       = QAM_W'(qam);
    job.tag.list      = LIST_W'(list);
    job.tag.carrier   = CAR_IDX_W'($urandom % NUM_CARRIERS);
    job.tag.symbol    = SYMBOL_W'($urandom);
    job.tag.sc        = SC_W'($urandom);
    job.tag.llr_shift = SHIFT_W'($urandom);
    job.tag.sat       = 1'($urandom);
    job.cap           = CAP_W'(cap);
    pam               = 1 << (qam / 2);
    r_max             = 30000 / (pam * layers);
    if (r_max < 8) r_max = 8;
    for (int lvl = 0; lvl < 2 * layers; lvl++) begin
      sym[lvl] = 2 * rand_range(0, pam - 1) - (pam - 1);
    end
    for (int row = 0; row < layers; row++) begin
      longint acc_re;
      longint acc_im;
      job.r_diag[row] = LAT_W'(rand_range(8, r_max));
      for (int col = row + 1; col < layers; col++) begin
        job.r_off[row][col].re = LAT_W'(rand_range(-r_max / 2, r_max / 2));
        job.r_off[row][col].im = LAT_W'(rand_range(-r_max / 2, r_max / 2));
      end
      acc_re = longint'($signed(job.r_diag[row])) * sym[2*row] + longint'(rand_range(-96, 96));
      acc_im = longint'($signed(job.r_diag[row])) * sym[2*row+1] + longint'(rand_range(-96, 96));
      for (int col = row + 1; col < layers; col++) begin
        acc_re += longint'(job.r_off[row][col].re) * sym[2*col]
                - longint'(job.r_off[row][col].im) * sym[2*col+1];
        acc_im += longint'(job.r_off[row][col].re) * sym[2*col+1]
                + longint'(job.r_off[row][col].im) * sym[2*col];
      end
      if (noise_only) begin
        acc_re = longint'(rand_range(-32768, 32767));
        acc_im = longint'(rand_range(-32768, 32767));
      end
      job.y_hat[row].re = sat16(acc_re);
      job.y_hat[row].im = sat16(acc_im);
    end
    return job;
  endfunction

  function automatic int rand_qam();
    return 2 * rand_range(1, MAX_QAM_BITS / 2);
  endfunction

  function automatic search_t random_job();
    int cap;
    cap = ($urandom % 4 == 0) ? rand_range(1, 8) : rand_range(8, MAX_CAP);
    return make_job(
        rand_range(1, MAX_LAYERS), rand_qam(), rand_range(1, LEAF_MAX), cap, ($urandom % 5) == 0
    );
  endfunction

  // Received point on a boundary, on a symbol or at zero, so children tie
  function automatic search_t tie_job(int qam, int layers, int where);
    search_t job;
    int r;
    job = make_job(layers, qam, LEAF_MAX, MAX_CAP, 1'b0);
    r   = 40 + 8 * where;
    for (int row = 0; row < layers; row++) begin
      int k;
      job.r_diag[row] = LAT_W'(r);
      k = where % ((1 << (qam / 2)) / 2 + 1);
      unique case (where % 3)
        0: job.y_hat[row].re = sat16(2 * k * r);
        1: job.y_hat[row].re = sat16(-(2 * k + 1) * r);
        default: job.y_hat[row].re = '0;
      endcase
      job.y_hat[row].im = sat16(-2 * k * r);
    end
    return job;
  endfunction

  task automatic push_job(search_t job);
    job.tag.slot = SLOT_W'(next_slot);
    next_slot++;
    queue_jobs.push_back(job);
  endtask

  // Place of an aborted job, from the engine's registers
  function automatic place_e locate(int slot);
    place_e found;
    int hits;
    found = PLACE_NONE;
    hits  = 0;
    if (dut.pend_valid_r && int'(dut.pend_r.tag.slot) == slot) begin
      found = PLACE_PENDING;
      hits++;
    end
    if (dut.ctl1_r.busy && int'(dut.job_r[dut.ctl1_r.tid].tag.slot) == slot) begin
      found = PLACE_SEARCHING;
      hits++;
    end
    if (dut.ctl2_r.busy && int'(dut.job_r[dut.ctl2_r.tid].tag.slot) == slot) begin
      found = PLACE_SEARCHING;
      hits++;
    end
    if (dut.ctl3_r.busy && int'(dut.job_r[dut.ctl3_r.tid].tag.slot) == slot) begin
      found = PLACE_SEARCHING;
      hits++;
    end
    if (dut.ctl4_r.busy && int'(dut.job_r[dut.ctl4_r.tid].tag.slot) == slot) begin
      found = PLACE_SEARCHING;
      hits++;
    end
    for (int entry = 0; entry < $size(dut.buf_resv_r); entry++) begin
      if (dut.buf_resv_r[entry] && int'(dut.buf_r[entry].tag.slot) == slot) begin
        found = PLACE_BUFFER;
        hits++;
      end
    end
    if (hits != 1) begin
      $error("aborted job of slot %0d found in %0d places", slot, hits);
      abort_errors++;
    end
    return found;
  endfunction

  // A stale job leaves the pending register in the cycle after the abort, and a stale thread
  // stops in its next stage 4.
  function automatic bit kept_too_long(logic [SLOT_W-1:0] slot, longint limit);
    return outstanding[slot] && place[slot] != PLACE_NONE && place[slot] != PLACE_UNSEEN
        && place[slot] != PLACE_BUFFER && cycle >= abort_cycle[slot] + limit;
  endfunction

  function automatic bit thread_kept_too_long();
    bit kept;
    kept = 1'b0;
    if (dut.ctl1_r.busy) kept |= kept_too_long(dut.job_r[dut.ctl1_r.tid].tag.slot, 5);
    if (dut.ctl2_r.busy) kept |= kept_too_long(dut.job_r[dut.ctl2_r.tid].tag.slot, 5);
    if (dut.ctl3_r.busy) kept |= kept_too_long(dut.job_r[dut.ctl3_r.tid].tag.slot, 5);
    if (dut.ctl4_r.busy) kept |= kept_too_long(dut.job_r[dut.ctl4_r.tid].tag.slot, 5);
    return kept;
  endfunction

  // LOADS, RESULTS AND ABORTS
  // One process in a fixed order: aborted jobs are looked up in the registers that the abort
  // edge wrote, a result taken in the cycle of an abort is checked as fresh, and a job loaded in
  // that cycle is aborted with the others.
  always @(posedge clk) begin
    if (rst_n) begin

      // Aborted jobs
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (outstanding[slot] && place[slot] == PLACE_UNSEEN) begin
          place[slot] = locate(slot);
          seen_place[place[slot]]++;
        end
      end
      if (dut.pend_valid_r && kept_too_long(dut.pend_r.tag.slot, 2)) begin
        $error("stale job of slot %0d still pending", dut.pend_r.tag.slot);
        abort_errors++;
      end
      if (thread_kept_too_long()) begin
        $error("stale thread still searching");
        abort_errors++;
      end

      // Result
      if (result_valid && result_ready) begin
        int slot;
        result_t want;
        slot = int'(result.tag.slot);
        want = expected[slot];
        if (place[slot] == PLACE_BUFFER) want.tag.stale = 1'b1;
        if (!outstanding[slot]) begin
          $error("result for slot %0d that is not outstanding", slot);
          result_errors++;
        end else if (place[slot] != PLACE_NONE && place[slot] != PLACE_BUFFER) begin
          $error("result for slot %0d, whose job was dropped by an abort", slot);
          result_errors++;
        end else if (result !== want) begin
          result_errors++;
          $display("  layers %0d qam %0d list %0d cap %0d stale %0d", result.tag.layers,
                   result.tag.qam, result.tag.list, result.cap, result.tag.stale);
          $display("  count  %0d / %0d", result.count, want.count);
          $display("  used   %0d / %0d", result.used, want.used);
          $display("  capHit %0d / %0d", result.cap_hit, want.cap_hit);
          for (int idx = 0; idx < LEAF_MAX; idx++) begin
            if (result.leaves[idx] !== want.leaves[idx]) begin
              $display(
                  "  leaf %0d: approx %0d exact %0d tie %0d path %h / approx %0d exact %0d tie %0d path %h",
                  idx, result.leaves[idx].approx, result.leaves[idx].exact,
                  result.leaves[idx].tie, result.leaves[idx].path, want.leaves[idx].approx,
                  want.leaves[idx].exact, want.leaves[idx].tie, want.leaves[idx].path);
            end
          end
          $error("slot %0d: result differs from the model", slot);
          outstanding[slot] = 1'b0;
          place[slot]       = PLACE_NONE;
        end else begin
          if (place[slot] == PLACE_BUFFER) seen_stale_result++;
          else if (bystander[slot]) seen_bystander++;
          outstanding[slot] = 1'b0;
          place[slot]       = PLACE_NONE;
        end
        checked++;
        if (result.cap_hit) seen_cap_hit++;
        if (result.cap_hit && result.used > result.cap) seen_greedy++;
        if (!result.cap_hit && int'(result.count) < int'(result.tag.list)) seen_empty++;
        if (!result.cap_hit && int'(result.count) == int'(result.tag.list)) seen_leaf_stop++;
      end

      // Load
      if (load_valid && load_ready) begin
        bit [$bits(result_t)-1:0] res_bits;
        int slot;
        slot = int'(search.tag.slot);
        if (outstanding[slot]) begin
          $error("slot %0d reused while outstanding", slot);
          load_errors++;
        end
        tbr_dpi_search(SMALL, search, res_bits);
        expected[slot]    = result_t'(res_bits);
        outstanding[slot] = 1'b1;
        bystander[slot]   = 1'b0;
        job_carrier[slot] = int'(search.tag.carrier);
        place[slot]       = search.tag.stale ? PLACE_LOADED : PLACE_NONE;
        abort_cycle[slot] = cycle;
        if (search.tag.stale) seen_place[PLACE_LOADED]++;
        loaded++;
        void'(queue_jobs.pop_front());
      end

      // Abort
      if (abort != '0) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (outstanding[slot] && abort[job_carrier[slot]]) begin
            if (place[slot] == PLACE_NONE) begin
              place[slot]       = PLACE_UNSEEN;
              abort_cycle[slot] = cycle;
            end
          end else if (outstanding[slot]) begin
            bystander[slot] = 1'b1;
          end
        end
      end
    end
    cycle++;
  end

  always @(negedge clk) begin
    load_valid <= (queue_jobs.size() != 0);
    if (queue_jobs.size() != 0) begin
      search <= queue_jobs[0];
    end
    result_ready <= (int'($urandom % 100) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && dut.ctl4_r.busy && dut.ctl4_r.mode == 2'd2) seen_hold++;
    if (rst_n && dut.s4_write) begin
      for (int idx = 0; idx + 1 < LIST_E; idx++) begin
        if (dut.u_expand.err4_r[idx] == dut.u_expand.err4_r[idx+1] && !dut.u_expand.slice4_r.qpsk)
          seen_tie++;
      end
    end
  end

  // NOTHING MOVES IN RESET
  int reset_errors;

  always @(posedge clk) begin
    if (!rst_n && (load_ready || result_valid)) begin
      $error("handshake open during reset");
      reset_errors++;
    end
  end

  // EXPANSION RATE
  bit measure;
  int rate_cycles;
  int rate_expansions;
  int rate_lost;
  int rate_held;

  always @(posedge clk) begin
    if (rst_n && measure) begin
      rate_cycles++;
      if (dut.expand1) rate_expansions++;
      if (dut.ctl1.busy && dut.ctl1.mode == 2'd2) rate_held++;
      if (!dut.expand1 && !dut.ctl1.busy && (queue_jobs.size() != 0 || dut.pend_valid_r))
        rate_lost++;
    end
  end

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((queue_jobs.size() != 0 || outstanding.sum() with (int'(item)) != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  function automatic int count_outstanding();
    int total;
    total = 0;
    for (int idx = 0; idx < SLOTS; idx++) begin
      if (outstanding[idx] && place[idx] == PLACE_NONE) total++;
    end
    return total;
  endfunction

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((queue_jobs.size() != 0 || count_outstanding() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (queue_jobs.size() != 0 || count_outstanding() != 0) begin
      $error("engine did not finish: %0d queued, %0d outstanding", queue_jobs.size(),
             count_outstanding());
      errors++;
    end
  endtask

  // STIMULUS
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n           = 1'b0;
    abort           = '0;
    cycle           = 0;
    load_valid      = 1'b0;
    search          = '0;
    ready_pct       = 100;
    next_slot       = 0;
    loaded          = 0;
    checked         = 0;
    errors          = 0;
    load_errors     = 0;
    result_errors   = 0;
    abort_errors    = 0;
    dropped         = 0;
    measure         = 1'b0;
    rate_cycles     = 0;
    rate_expansions = 0;
    rate_lost       = 0;
    rate_held       = 0;
    seen_cap_hit    = 0;
    seen_greedy     = 0;
    seen_empty      = 0;
    seen_leaf_stop  = 0;
    seen_hold       = 0;
    seen_tie        = 0;
    seen_stale_result = 0;
    seen_bystander  = 0;
    for (place_e kind = kind.first(); ; kind = kind.next()) begin
      seen_place[kind] = 0;
      if (kind == kind.last()) break;
    end
    for (int idx = 0; idx < SLOTS; idx++) begin
      outstanding[idx] = 1'b0;
      place[idx]       = PLACE_NONE;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Every QAM and layer count
    for (int layers = 1; layers <= MAX_LAYERS; layers++) begin
      for (int bits = 2; bits <= MAX_QAM_BITS; bits += 2) begin
        push_job(make_job(layers, bits, LEAF_MAX, MAX_CAP, 1'b0));
        push_job(make_job(layers, bits, 1, 16, 1'b0));
        push_job(make_job(layers, bits, LEAF_MAX / 2, 24, 1'b1));
      end
    end
    wait_idle(20000);
    $display("phase qam-layers: %0d checked", checked);

    // Boundary ties
    for (int bits = 2; bits <= MAX_QAM_BITS; bits += 2) begin
      for (int where = 0; where < 12; where++) begin
        push_job(tie_job(bits, 1 + where % MAX_LAYERS, where));
      end
    end
    wait_idle(20000);
    $display("phase ties: %0d checked", checked);

    // Cap before any leaf, greedy completion
    for (int cap = 1; cap <= 2 * MAX_LEVELS; cap++) begin
      push_job(make_job(MAX_LAYERS, rand_qam(), LEAF_MAX, cap, 1'b1));
      push_job(make_job(MAX_LAYERS, rand_qam(), 1 + cap % LEAF_MAX, cap, 1'b0));
    end
    wait_idle(20000);
    $display("phase cap: %0d checked", checked);

    // Single layer, and lists that empty before the leaf list fills
    for (int bits = 2; bits <= MAX_QAM_BITS; bits += 2) begin
      push_job(make_job(1, bits, LEAF_MAX, MAX_CAP, 1'b0));
      push_job(make_job(1, bits, LEAF_MAX, MAX_CAP, 1'b1));
    end
    push_job(make_job(1, 2, LEAF_MAX, MAX_CAP, 1'b0));
    push_job(make_job(2, 2, LEAF_MAX, MAX_CAP, 1'b1));
    wait_idle(20000);
    $display("phase single layer: %0d checked", checked);

    // Random traffic under a stalling consumer
    ready_pct = 40;
    for (int idx = 0; idx < 3000; idx++) begin
      push_job(random_job());
      if (queue_jobs.size() > 6) begin
        while (queue_jobs.size() > 2) @(posedge clk);
      end
    end
    wait_idle(100000);
    $display("phase random: %0d checked", checked);

    // Aborts in the cycle of a load, while a result waits and at random, with jobs of every
    // carrier in flight and some loaded stale
    for (int round = 0; round < 60; round++) begin
      logic [NUM_CARRIERS-1:0] mask;
      int waited;
      ready_pct = (round % 4 == 0) ? 100 : 25;
      for (int idx = 0; idx < 8; idx++) begin
        search_t job;
        job = make_job(rand_range(1, MAX_LAYERS), rand_qam(), rand_range(1, LEAF_MAX),
                       rand_range(8, MAX_CAP), ($urandom % 2) == 1);
        job.tag.stale = ($urandom % 8) == 0;
        push_job(job);
      end
      repeat (rand_range(1, 40)) @(negedge clk);
      waited = 0;
      unique case (round % 3)
        0: begin
          while (!(queue_jobs.size() != 0 && load_ready) && waited < 400) begin
            @(negedge clk);
            waited++;
          end
        end
        1: begin
          while (!result_valid && waited < 400) begin
            @(negedge clk);
            waited++;
          end
        end
        default: ;
      endcase
      do mask = NUM_CARRIERS'($urandom); while (mask == '0);
      abort = mask;
      @(negedge clk);
      abort = '0;

      // Aborts again, one to three cycles later
      if (round % 5 == 0) begin
        repeat (rand_range(0, 2)) @(negedge clk);
        abort = mask;
        @(negedge clk);
        abort = '0;
      end

      wait_idle(40000);
      ready_pct = 100;
      repeat (2 * THREADS * MAX_CAP) @(negedge clk);
      for (int idx = 0; idx < SLOTS; idx++) begin
        if (outstanding[idx] && place[idx] != PLACE_NONE) begin
          if (place[idx] == PLACE_BUFFER) begin
            $error("stale result of slot %0d never left", idx);
            abort_errors++;
          end
          dropped++;
          outstanding[idx] = 1'b0;
          place[idx]       = PLACE_NONE;
        end
      end
    end
    if (dut.pend_valid_r || dut.ctl1_r.busy || dut.ctl2_r.busy || dut.ctl3_r.busy
        || dut.ctl4_r.busy) begin
      $error("engine not idle after the aborts");
      errors++;
    end
    $display(
        "phase abort: %0d checked, %0d dropped, %0d loaded stale, aborted %0d pending, %0d searching, %0d in the buffer, %0d stale results, %0d results of other carriers",
        checked, dropped, seen_place[PLACE_LOADED], seen_place[PLACE_PENDING],
        seen_place[PLACE_SEARCHING], seen_place[PLACE_BUFFER], seen_stale_result, seen_bystander);
    if (seen_place[PLACE_LOADED] == 0 || seen_place[PLACE_PENDING] == 0
        || seen_place[PLACE_SEARCHING] == 0 || seen_place[PLACE_BUFFER] == 0
        || seen_stale_result == 0 || (NUM_CARRIERS > 1 && seen_bystander == 0)) begin
      $error("an abort case was not reached");
      errors++;
    end

    // Reset in mid-traffic, with a job offered in the first cycle after it
    for (int idx = 0; idx < 12; idx++) push_job(random_job());
    while (queue_jobs.size() > 4) @(posedge clk);
    repeat (9) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    queue_jobs.delete();
    repeat (3) @(posedge clk);
    for (int idx = 0; idx < SLOTS; idx++) begin
      outstanding[idx] = 1'b0;
      place[idx]       = PLACE_NONE;
    end
    push_job(make_job(MAX_LAYERS, MAX_QAM_BITS, LEAF_MAX, MAX_CAP, 1'b0));
    @(negedge clk);
    rst_n = 1'b1;
    begin
      int before_release;
      before_release = loaded;
      @(posedge clk);
      @(negedge clk);
      if (loaded != before_release + 1) begin
        $error("no job taken in the first cycle after reset");
        errors++;
      end
    end
    wait_idle(20000);
    $display("phase reset: %0d checked", checked);

    // Expansion rate with work always pending
    for (int idx = 0; idx < 60; idx++) begin
      push_job(make_job(
               MAX_LAYERS, rand_qam(), LEAF_MAX, rand_range(16, MAX_CAP), ($urandom % 2) == 1));
    end
    repeat (4) @(posedge clk);
    measure = 1'b1;
    while (queue_jobs.size() > 0) @(posedge clk);
    measure = 1'b0;
    wait_idle(20000);
    $display(
        "phase rate: %0d expansions in %0d cycles, %0d passes held by a full result buffer, %0d idle slots with work pending",
        rate_expansions, rate_cycles, rate_held, rate_lost);
    if (rate_lost != 0 || rate_expansions + rate_held != rate_cycles) begin
      $error("expansion rate below one a cycle while work was pending");
      errors++;
    end

    errors = errors + load_errors + result_errors + reset_errors + abort_errors;
    $display("%0d results checked, %0d loaded", checked, loaded);
    $display(
        "cap hits %0d, greedy %0d, lists emptied %0d, leaf stops %0d, held passes %0d, child ties %0d",
        seen_cap_hit, seen_greedy, seen_empty, seen_leaf_stop, seen_hold, seen_tie);
    if (seen_cap_hit == 0 || seen_greedy == 0 || seen_empty == 0 || seen_leaf_stop == 0
        || seen_hold == 0 || seen_tie == 0) begin
      $error("a required case was not reached");
      errors++;
    end
    if (errors == 0 && checked > 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #4000000;
    $fatal(1, "timeout");
  end

endmodule
