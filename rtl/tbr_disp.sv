// Dispatch: per-carrier RE queues, expansion caps, reorder slots and engine loading.
module tbr_disp
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FROM TBR_ROT
    input  logic                        i_lat_valid,
    output logic                        o_lat_ready,
    input  lat_rec_t                    i_lat,
    input  logic     [NUM_CARRIERS-1:0] i_lat_drop,

    // ABORT
    input logic [NUM_CARRIERS-1:0] i_abort,

    // ENGINES
    output search_t                   o_search,
    output logic    [NUM_ENGINES-1:0] o_load_valid,
    input  logic    [NUM_ENGINES-1:0] i_load_ready,

    // ERASED RES TO TBR_LLR
    output logic    o_bypass_valid,
    input  logic    i_bypass_ready,
    output re_tag_t o_bypass,

    // RETURNS
    input logic                       i_refund_valid,
    input refund_t                    i_refund,
    input logic    [NUM_CARRIERS-1:0] i_slot_free
);

  // Queue depth: the 160-cycle queue budget at the target rate, plus 20%.
  localparam int QUEUE_BUDGET = 160;
  localparam int QUEUE_DEPTH = QUEUE_BUDGET * NUM_ENGINES * 6 / (POOL_BASE * 5);
  localparam int NUM_UPPER = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam int CAR_SEL_W = NUM_CARRIERS > 1 ? $clog2(NUM_CARRIERS) : 1;

  // One queued RE. R keeps only the upper triangle, the rest is zero on the bus.
  typedef struct packed {
    logic [SYMBOL_W-1:0]                     symbol;
    logic [SC_W-1:0]                         sc;
    logic                                    last;
    logic                                    grp_first;
    logic                                    erased;
    logic                                    sat;
    logic [MAX_LAYERS-1:0]                   rank;
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0]  perm;
    logic [LAYER_W-1:0]                      layers;
    logic [QAM_W-1:0]                        qam;
    logic [LIST_W-1:0]                       list;
    logic [SHIFT_W-1:0]                      llr_shift;
    logic [CAP_W-1:0]                        cap;
    cplx_lat_t [MAX_LAYERS-1:0]              y_hat;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0] r_diag;
    cplx_lat_t [NUM_UPPER-1:0]               r_upper;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // CARRIER STATE
  logic    [NUM_CARRIERS-1:0]             flush_r;  // abort pulse of the cycle before
  logic    [NUM_CARRIERS-1:0]             in_match;
  logic    [NUM_CARRIERS-1:0]             queue_full;
  logic    [NUM_CARRIERS-1:0]             push;
  entry_t                                 in_entry;

  // POOL STAGE
  logic    [NUM_CARRIERS-1:0]             head_valid;
  logic    [NUM_CARRIERS-1:0]             slot_open;
  logic    [NUM_CARRIERS-1:0][SLOT_W-1:0] pool_slot;
  logic    [NUM_CARRIERS-1:0][ CAP_W-1:0] pool_cap;
  logic    [NUM_CARRIERS-1:0]             pool_fire;
  logic    [NUM_CARRIERS-1:0]             refund_match;

  // LOAD STAGE
  logic    [NUM_CARRIERS-1:0]             stage_valid_r;
  entry_t  [NUM_CARRIERS-1:0]             stage_r;
  logic    [NUM_CARRIERS-1:0][SLOT_W-1:0] stage_slot_r;
  logic    [NUM_CARRIERS-1:0][ CAP_W-1:0] stage_cap_r;
  logic    [NUM_CARRIERS-1:0]             stage_fire;
  logic    [NUM_CARRIERS-1:0]             eligible;
  logic    [NUM_CARRIERS-1:0]             searchable;
  logic    [   CAR_SEL_W-1:0]             turn_r;
  logic    [   CAR_SEL_W-1:0]             grant;
  logic                                   grant_valid;
  logic    [   CAR_SEL_W-1:0]             search_sel;
  logic                                   any_engine;
  logic    [ NUM_ENGINES-1:0]             engine_pick;
  logic                                   bypass_room;
  logic                                   bypass_load;
  re_tag_t                                bypass_r;
  logic                                   bypass_valid_r;
  logic                                   bypass_abort;
  re_tag_t [NUM_CARRIERS-1:0]             stage_tag;

  // INPUT
  always_comb begin
    int idx;
    in_entry           = '0;
    in_entry.symbol    = i_lat.job.desc.symbol;
    in_entry.sc        = i_lat.pos.sc;
    in_entry.last      = i_lat.pos.last;
    in_entry.grp_first = i_lat.pos.grp_first;
    in_entry.erased    = i_lat.pos.erased;
    in_entry.sat       = i_lat.pos.sat;
    in_entry.rank      = i_lat.rank;
    in_entry.perm      = i_lat.perm;
    in_entry.layers    = i_lat.job.desc.layers;
    in_entry.qam       = i_lat.job.desc.qam;
    in_entry.list      = i_lat.job.desc.list;
    in_entry.llr_shift = i_lat.job.desc.llr_shift;
    in_entry.cap       = i_lat.job.desc.cap;
    in_entry.y_hat     = i_lat.y_hat;
    in_entry.r_diag    = i_lat.r_diag;
    idx                = 0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        in_entry.r_upper[idx] = i_lat.r_off[row][col];
        idx++;
      end
    end
  end

  // A record that arrives while its carrier's drop flag is high is stale, so it
  // is taken and dropped. A carrier that is not built drops too.
  always_comb begin
    o_lat_ready = i_rst_n;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      in_match[c] = (i_lat.job.carrier == CAR_IDX_W'(c));
      push[c] = i_rst_n && i_lat_valid && in_match[c] && !i_lat_drop[c] && !queue_full[c]
          && !flush_r[c];
      if (in_match[c] && !i_lat_drop[c] && (queue_full[c] || flush_r[c])) begin
        o_lat_ready = 1'b0;
      end
    end
  end

  // ABORT
  // Every record of the carrier held at the pulse is stale, so the queue, pool
  // and load stage are emptied in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
    end else begin
      flush_r <= i_abort;
    end
  end

  // PER CARRIER
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    entry_t head_entry;

    tbr_disp_queue #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(flush_r[c]),
        .i_push (push[c]),
        .i_data (in_entry),
        .o_full (queue_full[c]),
        .o_valid(head_valid[c]),
        .o_data (head_entry),
        .i_pop  (pool_fire[c])
    );

    assign refund_match[c] = i_refund_valid && (i_refund.carrier == CAR_IDX_W'(c));
    assign pool_fire[c] = head_valid[c] && slot_open[c] && !flush_r[c]
        && (!stage_valid_r[c] || stage_fire[c]);

    tbr_disp_pool u_pool (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (flush_r[c]),
        .i_fire        (pool_fire[c]),
        .i_erased      (head_entry.erased),
        .i_last        (head_entry.last),
        .i_layers      (head_entry.layers),
        .i_cap_desc    (head_entry.cap),
        .o_slot_open   (slot_open[c]),
        .o_slot        (pool_slot[c]),
        .o_cap         (pool_cap[c]),
        .i_refund_valid(refund_match[c]),
        .i_refund_slot (i_refund.slot),
        .i_refund_used (i_refund.used),
        .i_slot_free   (i_slot_free[c])
    );

    // LOAD STAGE REGISTER
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush_r[c]) begin
        stage_valid_r[c] <= 1'b0;
      end else if (pool_fire[c]) begin
        stage_valid_r[c] <= 1'b1;
      end else if (stage_fire[c]) begin
        stage_valid_r[c] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (pool_fire[c]) begin
        stage_r[c]      <= head_entry;
        stage_slot_r[c] <= pool_slot[c];
        stage_cap_r[c]  <= pool_cap[c];
      end
    end

    // TAG
    always_comb begin
      stage_tag[c]           = '0;
      stage_tag[c].carrier   = CAR_IDX_W'(c);
      stage_tag[c].slot      = stage_slot_r[c];
      stage_tag[c].symbol    = stage_r[c].symbol;
      stage_tag[c].sc        = stage_r[c].sc;
      stage_tag[c].last      = stage_r[c].last;
      stage_tag[c].grp_first = stage_r[c].grp_first;
      stage_tag[c].erased    = stage_r[c].erased;
      stage_tag[c].sat       = stage_r[c].sat;
      stage_tag[c].rank      = stage_r[c].rank;
      stage_tag[c].perm      = stage_r[c].perm;
      stage_tag[c].layers    = stage_r[c].layers;
      stage_tag[c].qam       = stage_r[c].qam;
      stage_tag[c].list      = stage_r[c].list;
      stage_tag[c].llr_shift = stage_r[c].llr_shift;
    end

    assign searchable[c] = stage_valid_r[c] && !stage_r[c].erased && !flush_r[c];
    assign eligible[c] = stage_valid_r[c] && !flush_r[c]
        && (stage_r[c].erased ? bypass_room : any_engine);
    assign stage_fire[c] = grant_valid && (grant == CAR_SEL_W'(c));
  end

  // CARRIER TURNS
  // The search bus follows the carrier whose turn it is among those holding a
  // search, so its select comes from registers and not from the engines' ready.
  assign any_engine  = |i_load_ready;
  assign bypass_room = !bypass_valid_r || i_bypass_ready;

  always_comb begin
    logic [CAR_SEL_W:0] cand;
    grant       = turn_r;
    grant_valid = 1'b0;
    search_sel  = turn_r;
    for (int offset = NUM_CARRIERS - 1; offset >= 0; offset--) begin
      cand = (CAR_SEL_W + 1)'(turn_r) + (CAR_SEL_W + 1)'(offset);
      if (cand >= (CAR_SEL_W + 1)'(NUM_CARRIERS)) begin
        cand = cand - (CAR_SEL_W + 1)'(NUM_CARRIERS);
      end
      if (eligible[cand[CAR_SEL_W-1:0]]) begin
        grant       = cand[CAR_SEL_W-1:0];
        grant_valid = 1'b1;
      end
      if (searchable[cand[CAR_SEL_W-1:0]]) begin
        search_sel = cand[CAR_SEL_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (grant_valid) begin
      turn_r <= (grant == CAR_SEL_W'(NUM_CARRIERS - 1)) ? '0 : grant + 1'b1;
    end
  end

  // ENGINE LOADING
  always_comb begin
    engine_pick = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (i_load_ready[e]) begin
        engine_pick = '0;
        engine_pick[e] = 1'b1;
      end
    end
  end

  always_comb begin
    int idx;
    o_search        = '0;
    o_search.tag    = stage_tag[search_sel];
    o_search.cap    = stage_cap_r[search_sel];
    o_search.y_hat  = stage_r[search_sel].y_hat;
    o_search.r_diag = stage_r[search_sel].r_diag;
    idx             = 0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        o_search.r_off[row][col] = stage_r[search_sel].r_upper[idx];
        idx++;
      end
    end
  end

  assign o_load_valid = (grant_valid && !stage_r[grant].erased) ? engine_pick : '0;

  // BYPASS REGISTER
  assign bypass_load  = grant_valid && stage_r[grant].erased;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_valid_r <= 1'b0;
    end else if (bypass_load) begin
      bypass_valid_r <= 1'b1;
    end else if (i_bypass_ready) begin
      bypass_valid_r <= 1'b0;
    end
  end

  // The tag waiting here turns stale on an abort of its carrier, and one loaded
  // in the cycle of the pulse is stale already.
  always_comb begin
    bypass_abort = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (bypass_r.carrier == CAR_IDX_W'(c)) begin
        bypass_abort = i_abort[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bypass_load) begin
      bypass_r       <= stage_tag[grant];
      bypass_r.stale <= i_abort[grant];
    end else begin
      bypass_r.stale <= bypass_r.stale || bypass_abort;
    end
  end

  assign o_bypass_valid = bypass_valid_r;
  assign o_bypass = bypass_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CARRIERS-1:0][SLOT_W-1:0] expect_slot_r;
  logic [NUM_CARRIERS-1:0][  SC_W-1:0] expect_sc_r;
  logic [NUM_CARRIERS-1:0]             in_job_r;

  // Order of the REs leaving the load stage, per carrier
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_order
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush_r[c]) begin
        expect_slot_r[c] <= '0;
        in_job_r[c]      <= 1'b0;
        expect_sc_r[c]   <= '0;
      end else if (stage_fire[c]) begin
        expect_slot_r[c] <= expect_slot_r[c] + 1'b1;
        in_job_r[c]      <= !stage_r[c].last;
        expect_sc_r[c]   <= stage_r[c].sc + 1'b1;
      end
    end

    a_slot_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r[c])
      stage_fire[c] |-> stage_slot_r[c] == expect_slot_r[c]);
    a_sc_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r[c])
      stage_fire[c] && in_job_r[c] |-> stage_r[c].sc == expect_sc_r[c]);

    // Nothing held at an abort pulse leaves the queue or the load stage
    a_flush_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r[c] |-> !push[c] && !pool_fire[c] && !stage_fire[c]);
    a_flush_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r[c] |=> !stage_valid_r[c] && !head_valid[c]);
  end

  a_one_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_load_valid));
  a_engine_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load_valid & ~i_load_ready) == '0);
  a_search_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid != '0 |-> search_sel == grant);
  a_one_re :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stage_fire));
  // The stale flag of a waiting tag can rise, and nothing else of it changes
  re_tag_t bypass_fixed;

  always_comb begin
    bypass_fixed       = o_bypass;
    bypass_fixed.stale = 1'b0;
  end

  a_bypass_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bypass_valid && !i_bypass_ready |=> o_bypass_valid && $stable(
      bypass_fixed
  ) && !$fell(
      o_bypass.stale
  ));
  a_bypass_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bypass_valid && !i_bypass_ready && bypass_abort |=> o_bypass.stale);
  a_bypass_erased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bypass_valid |-> o_bypass.erased);
`endif

endmodule
