`timescale 1ns / 1ps
module tbr_egr_gate_tb;
  import tbr_pkg::*;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    llr_valid;
  logic                                    llr_ready;
  logic [            $bits(llr_rec_t)-1:0] llr;
  logic [                NUM_CARRIERS-1:0] abort;
  logic [                NUM_CARRIERS-1:0] abort_done;
  logic [                NUM_CARRIERS-1:0] slot_free;
  logic [NUM_CARRIERS*$bits(events_t)-1:0] events;
  logic                                    m_tvalid;
  logic                                    m_tready;
  logic [                      AXIS_W-1:0] m_tdata;
  logic [                  AXIS_BYTES-1:0] m_tkeep;
  logic                                    m_tlast;
  logic [                   CAR_IDX_W-1:0] m_tid;
  logic [                  OUT_USER_W-1:0] m_tuser;

  tbr_egr u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_valid (llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr       (llr),
      .i_abort     (abort),
      .o_abort_done(abort_done),
      .o_slot_free (slot_free),
      .o_events    (events),
      .o_m_tvalid  (m_tvalid),
      .i_m_tready  (m_tready),
      .o_m_tdata   (m_tdata),
      .o_m_tkeep   (m_tkeep),
      .o_m_tlast   (m_tlast),
      .o_m_tid     (m_tid),
      .o_m_tuser   (m_tuser)
  );

  // CONTROL OUTPUTS
  // The stream payload is qualified by TVALID, so only the handshakes, abort
  // status, slot returns and counter events must be known. Nothing is sent,
  // so no beat may leave and no slot or event may be returned.
  tbr_gate_check #(
      .CONTROL_W($bits({llr_ready, abort_done, slot_free, events, m_tvalid})),
      .QUIET_W  ($bits({m_tvalid, slot_free, events}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({llr_ready, abort_done, slot_free, events, m_tvalid}),
      .i_quiet  ({m_tvalid, slot_free, events})
  );

  // INPUT DRIVE
  initial begin
    // Every flop and macro word starts unknown, and so does the payload.
    llr_valid = 1'b0;
    llr = 'x;
    abort = '0;
    m_tready = 1'b1;
  end

endmodule
