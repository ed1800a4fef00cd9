`timescale 1ns / 1ps
module tbr_llr_gate_tb;
  import tbr_pkg::*;

  logic                                   clk;
  logic                                   rst_n;
  logic [               NUM_CARRIERS-1:0] abort;
  logic [                NUM_ENGINES-1:0] result_valid;
  logic [                NUM_ENGINES-1:0] result_ready;
  logic [NUM_ENGINES*$bits(result_t)-1:0] result;
  logic                                   bypass_valid;
  logic                                   bypass_ready;
  logic [            $bits(re_tag_t)-1:0] bypass;
  logic                                   refund_valid;
  logic [            $bits(refund_t)-1:0] refund;
  logic                                   llr_valid;
  logic                                   llr_ready;
  logic [           $bits(llr_rec_t)-1:0] llr;

  tbr_llr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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

  // CONTROL OUTPUTS
  // The refund and LLR records are payload, qualified by their valids. No
  // result or bypass arrives, so no refund or LLR record may leave.
  tbr_gate_check #(
      .CONTROL_W($bits({result_ready, bypass_ready, refund_valid, llr_valid})),
      .QUIET_W  ($bits({refund_valid, llr_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({result_ready, bypass_ready, refund_valid, llr_valid}),
      .i_quiet  ({refund_valid, llr_valid})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the result and bypass payloads.
    abort = '0;
    result_valid = '0;
    result = 'x;
    bypass_valid = 1'b0;
    bypass = 'x;
    llr_ready = 1'b1;
  end

endmodule
