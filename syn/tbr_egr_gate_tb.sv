// Gate-level reset check of the tbr_egr netlist.
`timescale 1ns / 1ps
module tbr_egr_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                                 clk;
  logic                                                 rst_n;
  logic                                                 llr_valid;
  logic                                                 llr_ready;
  logic [            $bits(llr_rec_t)-1:0]              llr;
  logic [                NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic [                NUM_CARRIERS-1:0]              abort;
  logic [                NUM_CARRIERS-1:0]              abort_done;
  logic [                NUM_CARRIERS-1:0]              slot_free;
  logic [NUM_CARRIERS*$bits(events_t)-1:0]              events;
  logic                                                 m_tvalid;
  logic                                                 m_tready;
  logic [                      AXIS_W-1:0]              m_tdata;
  logic [                  AXIS_BYTES-1:0]              m_tkeep;
  logic                                                 m_tlast;
  logic [                   CAR_IDX_W-1:0]              m_tid;
  logic [                  OUT_USER_W-1:0]              m_tuser;
  int                                                   errors;

  tbr_egr u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_valid (llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr       (llr),
      .i_epoch     (epoch),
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

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The stream payload is qualified by TVALID, so only the handshakes, abort
  // status, slot returns and counter events must be known. Icarus gets
  // $isunknown wrong on a concatenation, so the reduction XOR is used.
  task automatic check_known(input string when);
    if ((^{llr_ready, abort_done, slot_free, events, m_tvalid}) === 1'bx) begin
      $display("ERROR %s: llr_ready=%b abort_done=%b slot_free=%b events=%b m_tvalid=%b", when,
               llr_ready, abort_done, slot_free, events, m_tvalid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop and macro word starts unknown, and so does the payload.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    llr_valid = 1'b0;
    llr = 'x;
    epoch = '0;
    abort = '0;
    m_tready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // Nothing was sent, so nothing may leave.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (m_tvalid === 1'b1) begin
        $display("ERROR cycle %0d after reset: output beat with no input", cycle);
        errors++;
      end
      if (slot_free !== '0 || events !== '0) begin
        $display("ERROR cycle %0d after reset: slot returned or event counted with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
