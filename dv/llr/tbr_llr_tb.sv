module tbr_llr_tb;
  import tbr_pkg::*;

  import "DPI-C" function void tbr_dpi_llr(
    input int build_small,
    input bit [$bits(result_t)-1:0] res,
    output bit [$bits(llr_rec_t)-1:0] llr
  );

`ifdef TBR_BUILD_SMALL
  localparam int SMALL = 1;
`else
  localparam int SMALL = 0;
`endif
  localparam int RANDOM_RECORDS = 6000;
  localparam int TIMEOUT = 200000;
  localparam int BURST = 24;  // records per requester in each full-rate burst

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // DUT
  logic     [NUM_CARRIERS-1:0] abort;
  logic     [ NUM_ENGINES-1:0] result_valid;
  logic     [ NUM_ENGINES-1:0] result_ready;
  result_t  [ NUM_ENGINES-1:0] result;
  logic                        bypass_valid;
  logic                        bypass_ready;
  re_tag_t                     bypass;
  logic                        refund_valid;
  refund_t                     refund;
  logic                        llr_valid;
  logic                        llr_ready;
  llr_rec_t                    llr;

  tbr_llr u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort),
      .i_result_valid(result_valid),
      .o_result_ready(result_ready),
      .i_result      (result),
      .i_bypass_valid(bypass_valid),
      .o_bypass_ready(bypass_ready),
      .i_bypass      (bypass),
      .o_refund_valid(refund_valid),
      .o_refund      (refund),
      .o_llr_valid   (llr_valid),
      .i_llr_ready   (llr_ready),
      .o_llr         (llr)
  );

  // RANDOM SOURCE
  // xorshift64 on a fixed seed, so every run draws the same records
  longint unsigned state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned draw(input int unsigned range);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return (range == 0) ? 0 : int'(state[62:31] % 32'(range));
  endfunction

  function automatic int unsigned draw32();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[63:32];
  endfunction

  function automatic bit chance(input int percent);
    return draw(100) < 32'(percent);
  endfunction

  // STIMULUS
  // Directed flavours of a result
  typedef enum int {
    PLAIN,
    TIES,        // equal rescored metrics, tie keys decide
    SAME_TIES,   // equal metrics and equal tie keys, the index decides
    NO_COUNTER,  // one layer has no counter-hypothesis for any bit
    ALL_SAME,    // every leaf identical, every bit clipped
    HUGE,        // saturated and very large metrics
    EMPTY        // count zero
  } flavour_e;

  result_t engine_queue[NUM_ENGINES] [$];
  re_tag_t bypass_queue[          $];
  int      generated;

  function automatic int pam_max(input int qam);
    return (1 << (qam / 2)) - 1;
  endfunction

  function automatic logic [PAM_W-1:0] random_pam(input int qam);
    int value;
    value = 2 * int'(draw(32'((1 << (qam / 2))))) - pam_max(qam);
    return PAM_W'(value);
  endfunction

  function automatic re_tag_t random_tag(input int layers, input int qam);
    re_tag_t tag;
    int      order[MAX_LAYERS];
    tag = '0;
    tag.carrier = CAR_IDX_W'(draw(NUM_CARRIERS));
    // Now and then a carrier that the small build lacks
    if (NUM_CARRIERS == 1 && chance(1)) begin
      tag.carrier = CAR_IDX_W'(1);
    end
    tag.slot = SLOT_W'(draw(REORDER_DEPTH));
    tag.symbol = SYMBOL_W'(draw(14));
    tag.sc = SC_W'(draw(MAX_SC));
    tag.last = chance(5);
    tag.grp_first = chance(25);
    tag.sat = chance(12);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      tag.rank[k] = (k < layers) && chance(8);
      order[k] = k;
    end
    for (int k = layers - 1; k > 0; k--) begin
      int j;
      int swap;
      j = int'(draw(32'(k + 1)));
      swap = order[k];
      order[k] = order[j];
      order[j] = swap;
    end
    for (int k = 0; k < MAX_LAYERS; k++) begin
      tag.perm[k] = (k < layers) ? LAYER_IDX_W'(order[k]) : LAYER_IDX_W'(draw(MAX_LAYERS));
    end
    tag.layers = LAYER_W'(layers);
    tag.qam = QAM_W'(qam);
    tag.llr_shift = SHIFT_W'(draw(8));
    return tag;
  endfunction

  function automatic result_t make_result(input int layers, input int qam, input flavour_e flavour);
    result_t res;
    int      count;
    int      spread;
    res = '0;
    for (int i = 0; i < LEAF_MAX; i++) begin
      res.leaves[i] = {$bits(leaf_t) {1'b0}};
      for (int w = 0; w < $bits(leaf_t); w += 32) begin
        res.leaves[i] = res.leaves[i] | ($bits(leaf_t)'(draw32()) << w);
      end
    end
    res.tag = random_tag(layers, qam);
    count = (flavour == EMPTY) ? 0 : 1 + int'(draw(LEAF_MAX));
    res.count = LEAF_CNT_W'(count);
    res.tag.list = LIST_W'(count);
    res.cap_hit = chance(10);
    res.used = USED_W'(draw(48));
    res.cap = CAP_W'(1 + draw(MAX_CAP));
    spread = chance(30) ? 16 : (chance(50) ? 400 : 20000);

    for (int i = 0; i < count; i++) begin
      for (int level = 0; level < 2 * layers; level++) begin
        if (i > 0 && chance(70)) begin
          res.leaves[i].path[level] = res.leaves[0].path[level];
        end else begin
          res.leaves[i].path[level] = random_pam(qam);
        end
      end
      res.leaves[i].exact = METRIC_W'(draw(32'(spread)));
      res.leaves[i].tie   = TIE_W'(i * 29 + int'(draw(29)));
    end

    case (flavour)
      TIES, SAME_TIES: begin
        // Flip signs of a copy, so both leaves have the same norm and metric
        for (int i = 1; i < count; i += 2) begin
          res.leaves[i].path  = res.leaves[i-1].path;
          res.leaves[i].exact = res.leaves[i-1].exact;
          for (int level = 0; level < 2 * layers; level++) begin
            if (chance(50)) begin
              res.leaves[i].path[level] = PAM_W'(-$signed(res.leaves[i].path[level]));
            end
          end
          if (flavour == SAME_TIES) begin
            res.leaves[i].tie = res.leaves[i-1].tie;
          end
        end
      end
      NO_COUNTER: begin
        int layer;
        layer = int'(draw(32'(layers)));
        for (int i = 1; i < count; i++) begin
          res.leaves[i].path[2*layer]   = res.leaves[0].path[2*layer];
          res.leaves[i].path[2*layer+1] = res.leaves[0].path[2*layer+1];
        end
      end
      ALL_SAME: begin
        for (int i = 1; i < count; i++) begin
          res.leaves[i].path = res.leaves[0].path;
        end
      end
      HUGE: begin
        for (int i = 0; i < count; i++) begin
          res.leaves[i].exact = chance(50) ? '1 : METRIC_W'(draw32());
        end
      end
      default: ;
    endcase
    return res;
  endfunction

  function automatic re_tag_t make_erased(input int layers, input int qam);
    re_tag_t tag;
    tag = random_tag(layers, qam);
    tag.erased = 1'b1;
    tag.sat = 1'b0;
    return tag;
  endfunction

  function automatic int random_qam();
    return 2 * (1 + int'(draw(32'(MAX_QAM_BITS / 2))));
  endfunction

  task automatic push_record(input int layers, input int qam, input flavour_e flavour);
    if (chance(10)) begin
      bypass_queue.push_back(make_erased(layers, qam));
    end else begin
      engine_queue[draw(NUM_ENGINES)].push_back(make_result(layers, qam, flavour));
    end
    generated++;
  endtask

  // Every QAM and layer count with every flavour, then random records
  task automatic fill_queues();
    for (int qam = 2; qam <= MAX_QAM_BITS; qam += 2) begin
      for (int layers = 1; layers <= MAX_LAYERS; layers++) begin
        for (int f = PLAIN; f <= EMPTY; f++) begin
          for (int n = 0; n < 4; n++) begin
            push_record(layers, qam, flavour_e'(f));
          end
        end
      end
    end
    for (int n = 0; n < RANDOM_RECORDS; n++) begin
      push_record(1 + int'(draw(MAX_LAYERS)), random_qam(), chance(70) ? PLAIN : flavour_e'(draw(
                  EMPTY + 1)));
    end
  endtask

  // DRIVERS
  function automatic logic aborted(input logic [CAR_IDX_W-1:0] carrier);
    return (int'(carrier) < NUM_CARRIERS) && abort[carrier];
  endfunction

  // Now and then a record is stale when it is offered. An abort in the cycle
  // it is written, or while it waits, makes it stale as in an engine.
  function automatic logic offer_stale(input logic [CAR_IDX_W-1:0] carrier);
    return chance(6) || aborted(carrier);
  endfunction

  // An offer stays up until it is taken, as the handshake requires.
  int offer_percent;
  int ready_percent;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid <= '0;
      bypass_valid <= 1'b0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        logic taken;
        taken = result_valid[e] && result_ready[e];
        if (taken) begin
          void'(engine_queue[e].pop_front());
        end
        if ((taken || !result_valid[e]) && engine_queue[e].size() > 0 && chance(
                offer_percent
            )) begin
          result_t offer;
          offer = engine_queue[e][0];
          offer.tag.stale = offer_stale(offer.tag.carrier);
          result_valid[e] <= 1'b1;
          result[e] <= offer;
        end else if (taken) begin
          result_valid[e] <= 1'b0;
        end else if (aborted(result[e].tag.carrier)) begin
          result[e].tag.stale <= 1'b1;
        end
      end
      begin
        logic taken;
        taken = bypass_valid && bypass_ready;
        if (taken) begin
          void'(bypass_queue.pop_front());
        end
        if ((taken || !bypass_valid) && bypass_queue.size() > 0 && chance(offer_percent)) begin
          re_tag_t offer;
          offer = bypass_queue[0];
          offer.stale = offer_stale(offer.carrier);
          bypass_valid <= 1'b1;
          bypass <= offer;
        end else if (taken) begin
          bypass_valid <= 1'b0;
        end else if (aborted(bypass.carrier)) begin
          bypass.stale <= 1'b1;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    llr_ready <= chance(ready_percent);
  end

  // Abort pulses of one or both carriers, now and then on consecutive cycles
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort <= '0;
    end else if (chance((abort != '0) ? 30 : 2)) begin
      abort <= NUM_CARRIERS'(1 + draw((1 << NUM_CARRIERS) - 1));
    end else begin
      abort <= '0;
    end
  end

  // SCOREBOARD
  llr_rec_t expected_queue        [            $];
  logic     refund_expected;
  refund_t  refund_expected_value;
  int       errors;
  int       compared;
  int       stale_seen;
  int       taken_count;
  int       cycle;

  // Records made stale inside the unit, by where the abort found them
  int       stale_at_take;
  int       stale_in_pipeline;
  int       stale_at_output;  // head of the output FIFO
  int       stale_behind_output;  // second entry of the output FIFO
  int       stale_left;

  // Cover counts, so that a flavour that stops reaching the DUT fails the test
  int       clipped_seen;
  int       attenuated_seen;
  int       rank_seen;
  int       erased_seen;
  int       crowded_cycles;
  int       idle_ready_cycles;

  // Fairness and rate
  int       passed                [NUM_ENGINES+1];  // transfers of others while an offer waits
  int       worst_passed;
  int       burst_takes;
  int       burst_first;
  int       burst_last;

  function automatic bit is_stale(input re_tag_t tag);
    return (int'(tag.carrier) >= NUM_CARRIERS) || tag.stale;
  endfunction

  task automatic error(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // Every record still owed when an abort of its carrier pulses must leave
  // stale. The output FIFO's count, read only to sort the cover counts, tells
  // which of them the abort found in the FIFO.
  task automatic mark_aborted(input logic just_taken, input logic just_left);
    for (int n = 0; n < expected_queue.size(); n++) begin
      int position;
      position = n + int'(just_left);
      if (aborted(expected_queue[n].tag.carrier) && !expected_queue[n].tag.stale) begin
        expected_queue[n].tag.stale = 1'b1;
        if (position < int'(u_dut.fifo_count)) begin
          if (position == 0) stale_at_output++;
          else stale_behind_output++;
        end else if (just_taken && n == expected_queue.size() - 1) begin
          stale_at_take++;
        end else begin
          stale_in_pipeline++;
        end
      end
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_expected <= 1'b0;
    end else begin
      logic                           any_taken;
      result_t                        taken_result;
      logic                           taken_bypass;
      bit      [$bits(llr_rec_t)-1:0] model_out;

      // Taken records
      any_taken = 1'b0;
      taken_bypass = 1'b0;
      taken_result = '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (result_valid[e] && result_ready[e]) begin
          if (any_taken) error("two records taken in one cycle");
          any_taken = 1'b1;
          taken_result = result[e];
        end
      end
      if (bypass_valid && bypass_ready) begin
        if (any_taken) error("two records taken in one cycle");
        any_taken = 1'b1;
        taken_bypass = 1'b1;
        taken_result = '0;
        taken_result.tag = bypass;
      end
      if (any_taken) taken_count++;
      if ($countones({bypass_valid, result_valid}) > 1) crowded_cycles++;
      if ((result_ready & ~result_valid) != '0 || (bypass_ready && !bypass_valid)) begin
        idle_ready_cycles++;
      end

      // An offer sees at most NUM_ENGINES other transfers before its own
      for (int r = 0; r <= NUM_ENGINES; r++) begin
        logic offered;
        logic taken;
        offered = (r == NUM_ENGINES) ? bypass_valid : result_valid[r];
        taken   = offered && ((r == NUM_ENGINES) ? bypass_ready : result_ready[r]);
        if (taken) begin
          if (passed[r] > NUM_ENGINES) begin
            error($sformatf("requester %0d taken after %0d other transfers", r, passed[r]));
          end
          if (passed[r] > worst_passed) worst_passed = passed[r];
          passed[r] = 0;
        end else if (offered && any_taken) begin
          passed[r]++;
        end
      end

      if (any_taken) begin
        if (burst_takes == 0) burst_first = cycle;
        burst_last = cycle;
        burst_takes++;
      end

      // Refund of the record taken last cycle
      if (refund_valid != refund_expected) begin
        error($sformatf("refund valid %0d, expected %0d", refund_valid, refund_expected));
      end else if (refund_valid && refund != refund_expected_value) begin
        error($sformatf("refund %h, expected %h", refund, refund_expected_value));
      end

      // LLR records, in the order they were taken. An abort in this cycle
      // comes too late for the record that leaves in it.
      if (llr_valid && llr_ready) begin
        if (expected_queue.size() == 0) begin
          error("LLR record with none expected");
        end else begin
          llr_rec_t expected;
          expected = expected_queue.pop_front();
          compared++;
          if (expected.tag.stale) stale_left++;
          for (int n = 0; n < LLR_BYTES; n++) begin
            if (!llr.tag.sat && (llr.llr[n] == 8'sd127 || llr.llr[n] == -8'sd127)) clipped_seen++;
            if (llr.tag.sat && (llr.llr[n] == 8'sd31 || llr.llr[n] == -8'sd31)) attenuated_seen++;
          end
          if (llr.tag.rank != '0 && !llr.tag.erased) rank_seen++;
          if (llr.tag.erased) erased_seen++;
          if (llr != expected) begin
            error($sformatf(
                  "LLR record %0d differs\n  seen     %h\n  expected %h", compared, llr, expected));
          end
        end
      end

      // A stale record is dropped with no refund. One taken in the cycle of an
      // abort is refunded and leaves stale.
      refund_expected <= 1'b0;
      if (any_taken && is_stale(taken_result.tag)) begin
        stale_seen++;
      end else if (any_taken) begin
        tbr_dpi_llr(SMALL, taken_result, model_out);
        expected_queue.push_back(llr_rec_t'(model_out));
        refund_expected <= 1'b1;
        refund_expected_value.carrier <= taken_result.tag.carrier;
        refund_expected_value.slot <= taken_result.tag.slot;
        refund_expected_value.used <= taken_bypass ? '0 : taken_result.used;
      end
      mark_aborted(any_taken && !is_stale(taken_result.tag), llr_valid && llr_ready);
    end
  end

  // SEQUENCE
  initial begin
    i_rst_n = 1'b0;
    offer_percent = 70;
    ready_percent = 80;
    errors = 0;
    clipped_seen = 0;
    attenuated_seen = 0;
    rank_seen = 0;
    erased_seen = 0;
    crowded_cycles = 0;
    idle_ready_cycles = 0;
    worst_passed = 0;
    burst_takes = 0;
    passed = '{default: 0};
    compared = 0;
    stale_seen = 0;
    stale_at_take = 0;
    stale_in_pipeline = 0;
    stale_at_output = 0;
    stale_behind_output = 0;
    stale_left = 0;
    taken_count = 0;
    generated = 0;
    fill_queues();
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    cycle = 0;
    while (cycle < TIMEOUT) begin
      @(posedge i_clk);
      cycle++;
      // Full rate in the middle third, stalls elsewhere
      if (cycle == 2000) begin
        offer_percent = 100;
        ready_percent = 100;
      end
      if (cycle == 6000) begin
        offer_percent = 60;
        ready_percent = 40;
      end
      if (taken_count == generated && expected_queue.size() == 0) break;
    end
    repeat (20) @(posedge i_clk);

    // Bursts at full rate must take one record a cycle from the first on
    offer_percent = 100;
    ready_percent = 100;
    for (int requester = NUM_ENGINES; requester >= -1; requester--) begin
      int records;
      records = 0;
      for (int n = 0; n < BURST; n++) begin
        for (int r = 0; r <= NUM_ENGINES; r++) begin
          if (requester == -1 || requester == r) begin
            if (r == NUM_ENGINES) begin
              bypass_queue.push_back(make_erased(1 + int'(draw(MAX_LAYERS)), random_qam()));
            end else begin
              engine_queue[r].push_back(make_result(1 + int'(draw(MAX_LAYERS)), random_qam(), PLAIN
                                        ));
            end
            records++;
            generated++;
          end
        end
      end
      burst_takes = 0;
      while (cycle < TIMEOUT && burst_takes < records) begin
        @(posedge i_clk);
        cycle++;
      end
      if (burst_last - burst_first + 1 != records) begin
        error($sformatf(
              "burst of %0d records from requester %0d took %0d cycles",
              records,
              requester,
              burst_last - burst_first + 1
              ));
      end
      repeat (4) @(posedge i_clk);
      cycle += 4;
    end
    while (cycle < TIMEOUT && expected_queue.size() != 0) begin
      @(posedge i_clk);
      cycle++;
    end
    repeat (20) @(posedge i_clk);

    if (taken_count != generated)
      error($sformatf("%0d of %0d records taken", taken_count, generated));
    if (expected_queue.size() != 0)
      error($sformatf("%0d LLR records missing", expected_queue.size()));
    if (compared < generated / 2) error($sformatf("only %0d records compared", compared));
    if (stale_seen == 0) error("no stale record was offered");
    if (stale_at_take == 0) error("no abort met a record in the cycle it was taken");
    if (stale_in_pipeline == 0) error("no abort met a record in the pipeline");
    if (stale_at_output == 0) error("no abort met a record at the output");
    if (stale_behind_output == 0) error("no abort met a record behind the output");
    if (clipped_seen == 0) error("no clipped bit was exercised");
    if (attenuated_seen == 0) error("no attenuated clipped bit was exercised");
    if (rank_seen == 0) error("no rank-flagged RE was exercised");
    if (erased_seen == 0) error("no erased RE was exercised");
    if (crowded_cycles == 0) error("never more than one requester at once");
    if (idle_ready_cycles == 0) error("no ready was seen without its valid");
    $display("%0d records, %0d compared, %0d stale when offered, %0d cycles", generated, compared,
             stale_seen, cycle);
    $display("aborted: %0d at take, %0d in the pipeline, %0d at the output, %0d behind it",
             stale_at_take, stale_in_pipeline, stale_at_output, stale_behind_output);
    $display("%0d stale records left the unit", stale_left);
    $display("covered: %0d clipped bytes, %0d attenuated clipped bytes, %0d rank-flagged REs",
             clipped_seen, attenuated_seen, rank_seen);
    $display("covered: %0d erased REs, %0d cycles with several requesters", erased_seen,
             crowded_cycles);
    $display("fairness: at most %0d other transfers while an offer waited (bound %0d)",
             worst_passed, NUM_ENGINES);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
