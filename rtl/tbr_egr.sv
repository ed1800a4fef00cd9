// Egress: per-carrier reordering, LLR packing onto the output stream, abort beats.
module tbr_egr
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FROM TBR_LLR
    input  logic     i_llr_valid,
    output logic     o_llr_ready,
    input  llr_rec_t i_llr,

    // CONTROL
    input  logic    [NUM_CARRIERS-1:0] i_abort,
    output logic    [NUM_CARRIERS-1:0] o_abort_done,
    output logic    [NUM_CARRIERS-1:0] o_slot_free,
    output events_t [NUM_CARRIERS-1:0] o_events,

    // OUTPUT STREAM
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    AXIS_W-1:0] o_m_tdata,
    output logic [AXIS_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic [ CAR_IDX_W-1:0] o_m_tid,
    output logic [OUT_USER_W-1:0] o_m_tuser
);

  localparam int BYTE_IDX_W = 6;
  localparam int OWED_W = SLOT_W + 1;
  localparam int CAR_SEL_W = NUM_CARRIERS > 1 ? $clog2(NUM_CARRIERS) : 1;

  typedef struct packed {
    logic                  abort_flag;
    logic [BYTE_IDX_W-1:0] byte_index;
    logic [SC_W-1:0]       sc;
    logic [SYMBOL_W-1:0]   symbol;
  } user_t;

  // CARRIER STATE
  logic    [NUM_CARRIERS-1:0]                 abort_r;
  logic    [NUM_CARRIERS-1:0]                 flush;
  logic    [NUM_CARRIERS-1:0]                 wr_valid;
  logic    [NUM_CARRIERS-1:0]                 pending_r;  // abort waiting for its beat
  logic    [NUM_CARRIERS-1:0]                 open_r;  // output packet open
  logic    [NUM_CARRIERS-1:0][  SYMBOL_W-1:0] open_symbol_r;
  logic    [NUM_CARRIERS-1:0][    OWED_W-1:0] owed_r;  // slot frees still to send
  logic    [NUM_CARRIERS-1:0]                 holds;  // output register holds a beat of c
  logic    [NUM_CARRIERS-1:0]                 done;

  // LANE BEATS
  logic    [NUM_CARRIERS-1:0]                 beat_valid;
  logic    [NUM_CARRIERS-1:0]                 beat_take;
  logic    [NUM_CARRIERS-1:0][    AXIS_W-1:0] beat_data;
  logic    [NUM_CARRIERS-1:0][AXIS_BYTES-1:0] beat_keep;
  logic    [NUM_CARRIERS-1:0]                 beat_last;
  logic    [NUM_CARRIERS-1:0][  SYMBOL_W-1:0] beat_symbol;
  logic    [NUM_CARRIERS-1:0][      SC_W-1:0] beat_sc;
  logic    [NUM_CARRIERS-1:0][BYTE_IDX_W-1:0] beat_byte;
  logic    [NUM_CARRIERS-1:0][   EVENT_W-1:0] beat_res;
  events_t [NUM_CARRIERS-1:0]                 beat_events;

  // OUTPUT SELECTION
  logic    [NUM_CARRIERS-1:0]                 abort_offer;
  logic    [NUM_CARRIERS-1:0]                 offer;
  logic    [   CAR_SEL_W-1:0]                 turn_r;
  logic    [   CAR_SEL_W-1:0]                 grant;
  logic                                       grant_valid;
  logic                                       out_load;
  logic                                       out_accept;

  // OUTPUT REGISTER
  logic                                       out_valid_r;
  logic    [      AXIS_W-1:0]                 out_data_r;
  logic    [  AXIS_BYTES-1:0]                 out_keep_r;
  logic                                       out_last_r;
  logic    [   CAR_IDX_W-1:0]                 out_tid_r;
  user_t                                      out_user_r;
  logic                                       out_live_r;  // no abort of its carrier since loaded
  logic    [     EVENT_W-1:0]                 out_res_r;
  events_t                                    out_events_r;

  // INPUT
  assign o_llr_ready = i_rst_n;

  // PER CARRIER
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    assign flush[c] = i_abort[c] || abort_r[c];
    assign wr_valid[c] = i_llr_valid && i_rst_n && (i_llr.tag.carrier == CAR_IDX_W'(c))
        && !i_llr.tag.stale && !flush[c];

    tbr_egr_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (flush[c]),
        .i_wr_valid   (wr_valid[c]),
        .i_wr         (i_llr),
        .o_beat_valid (beat_valid[c]),
        .i_beat_take  (beat_take[c]),
        .o_beat_data  (beat_data[c]),
        .o_beat_keep  (beat_keep[c]),
        .o_beat_last  (beat_last[c]),
        .o_beat_symbol(beat_symbol[c]),
        .o_beat_sc    (beat_sc[c]),
        .o_beat_byte  (beat_byte[c]),
        .o_beat_res   (beat_res[c]),
        .o_beat_events(beat_events[c])
    );

    assign holds[c] = out_valid_r && (out_tid_r == CAR_IDX_W'(c));

    // ABORT
    // The abort beat waits until a beat of the carrier already on the bus has
    // gone, because that beat may be the one that closes the packet.
    assign abort_offer[c] = pending_r[c] && open_r[c] && !holds[c] && !i_abort[c];
    assign offer[c] = abort_offer[c] || (!pending_r[c] && !i_abort[c] && beat_valid[c]);
    assign beat_take[c] = grant_valid && (grant == CAR_SEL_W'(c)) && !pending_r[c];
    assign done[c] = pending_r[c] && !open_r[c] && !holds[c] && !i_abort[c];
    assign o_abort_done[c] = done[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[c] <= 1'b0;
      end else if (i_abort[c]) begin
        pending_r[c] <= 1'b1;
      end else if (done[c]) begin
        pending_r[c] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[c]        <= 1'b0;
        open_symbol_r[c] <= '0;
      end else if (out_accept && holds[c]) begin
        open_r[c]        <= !out_last_r;
        open_symbol_r[c] <= out_user_r.symbol;
      end
    end

    // SLOT FREES
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush[c]) begin
        owed_r[c] <= '0;
      end else begin
        owed_r[c] <= owed_r[c] - OWED_W'(owed_r[c] != '0)
            + ((out_accept && holds[c] && out_live_r) ? OWED_W'(out_res_r) : '0);
      end
    end

    assign o_slot_free[c] = (owed_r[c] != '0);

    // EVENTS
    assign o_events[c] = (out_accept && holds[c]) ? out_events_r : '0;
  end

  // CARRIER TURNS
  assign out_load   = !out_valid_r || i_m_tready;
  assign out_accept = out_valid_r && i_m_tready;

  always_comb begin
    logic [CAR_SEL_W:0] cand;
    grant       = turn_r;
    grant_valid = 1'b0;
    for (int offset = NUM_CARRIERS - 1; offset >= 0; offset--) begin
      cand = (CAR_SEL_W + 1)'(turn_r) + (CAR_SEL_W + 1)'(offset);
      if (cand >= (CAR_SEL_W + 1)'(NUM_CARRIERS)) begin
        cand = cand - (CAR_SEL_W + 1)'(NUM_CARRIERS);
      end
      if (out_load && offer[cand[CAR_SEL_W-1:0]]) begin
        grant       = cand[CAR_SEL_W-1:0];
        grant_valid = 1'b1;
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

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && grant_valid) begin
      out_tid_r <= CAR_IDX_W'(grant);
      if (pending_r[grant]) begin
        out_data_r            <= '0;
        out_keep_r            <= '0;
        out_last_r            <= 1'b1;
        out_user_r            <= '0;
        out_user_r.abort_flag <= 1'b1;
        out_user_r.symbol     <= open_symbol_r[grant];
        out_res_r             <= '0;
        out_events_r          <= '0;
      end else begin
        out_data_r            <= beat_data[grant];
        out_keep_r            <= beat_keep[grant];
        out_last_r            <= beat_last[grant];
        out_user_r.abort_flag <= 1'b0;
        out_user_r.byte_index <= beat_byte[grant];
        out_user_r.sc         <= beat_sc[grant];
        out_user_r.symbol     <= beat_symbol[grant];
        out_res_r             <= beat_res[grant];
        out_events_r          <= beat_events[grant];
      end
    end
  end

  // The beat's slots are freed only if no abort of its carrier came in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_live_r <= 1'b0;
    end else if (out_load && grant_valid) begin
      out_live_r <= 1'b1;
    end else if ((holds & flush) != '0) begin
      out_live_r <= 1'b0;
    end
  end

  // Gated by reset so TVALID is low from the first cycle of reset, before the
  // register has seen a clock edge.
  assign o_m_tvalid = out_valid_r && i_rst_n;
  assign o_m_tdata = out_data_r;
  assign o_m_tkeep = out_keep_r;
  assign o_m_tlast = out_last_r;
  assign o_m_tid = out_tid_r;
  assign o_m_tuser = OUT_USER_W'(out_user_r);

  // ABORT
  // The lane stays flushed in the cycle after the pulse, in which tbr_disp
  // empties the carrier, so both units leave the abort in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= '0;
    end else begin
      abort_r <= i_abort;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid
        && $stable(
      {o_m_tdata, o_m_tkeep, o_m_tlast, o_m_tid, o_m_tuser}
  ));
  a_keep_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid |-> ((o_m_tkeep & (o_m_tkeep + 1'b1)) == '0));
  a_keep_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !o_m_tlast |-> &o_m_tkeep);
  logic [AXIS_W-1:0] keep_mask;

  always_comb begin
    for (int b = 0; b < AXIS_BYTES; b++) begin
      keep_mask[8*b+:8] = {8{o_m_tkeep[b]}};
    end
  end

  a_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid |-> (o_m_tdata & ~keep_mask) == '0);
  a_abort_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && out_user_r.abort_flag |-> o_m_tlast && o_m_tkeep == '0 && o_m_tdata == '0);
  a_tid_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid |-> int'(o_m_tid) < NUM_CARRIERS);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_check
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r[c]) <= REORDER_DEPTH);
    a_lane_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take[c] |-> beat_valid[c] && !flush[c]);
  end
`endif

endmodule
