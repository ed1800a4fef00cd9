module tbr_fv_egr
  import tbr_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_llr_valid,
    input llr_rec_t                    i_llr,
    input logic     [NUM_CARRIERS-1:0] i_abort,
    input logic                        i_m_tready
);

  localparam int BEAT_W = AXIS_W + AXIS_BYTES + 1 + CAR_IDX_W + OUT_USER_W;

  logic                       llr_ready;
  logic    [NUM_CARRIERS-1:0] abort_done;
  logic    [NUM_CARRIERS-1:0] slot_free;
  events_t [NUM_CARRIERS-1:0] events;
  logic                       m_tvalid;
  logic    [      AXIS_W-1:0] m_tdata;
  logic    [  AXIS_BYTES-1:0] m_tkeep;
  logic                       m_tlast;
  logic    [   CAR_IDX_W-1:0] m_tid;
  logic    [  OUT_USER_W-1:0] m_tuser;

  tbr_egr u_egr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (i_llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr       (i_llr),
      .i_abort     (i_abort),
      .o_abort_done(abort_done),
      .o_slot_free (slot_free),
      .o_events    (events),
      .o_m_tvalid  (m_tvalid),
      .i_m_tready  (i_m_tready),
      .o_m_tdata   (m_tdata),
      .o_m_tkeep   (m_tkeep),
      .o_m_tlast   (m_tlast),
      .o_m_tid     (m_tid),
      .o_m_tuser   (m_tuser)
  );

  // STALLED BEAT
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] beat_r;
  logic              stalled_r;

  assign beat = {m_tdata, m_tkeep, m_tlast, m_tid, m_tuser};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
    end else begin
      stalled_r <= m_tvalid && !i_m_tready;
    end
    beat_r <= beat;
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_egr_valid_hold :
  assert property (@(posedge i_clk) !i_rst_n || !stalled_r || m_tvalid);
  a_egr_beat_stable :
  assert property (@(posedge i_clk) !i_rst_n || !stalled_r || beat == beat_r);
  a_egr_reset_idle :
  assert property (@(posedge i_clk) i_rst_n || !m_tvalid);
`else
  a_egr_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_tvalid && !i_m_tready |=> m_tvalid);
  a_egr_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_tvalid && !i_m_tready |=> $stable(
      beat
  ));
  a_egr_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_tvalid);
`endif

endmodule
