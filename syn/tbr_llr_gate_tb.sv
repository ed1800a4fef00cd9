// Gate-level reset check of the tbr_llr netlist.
`timescale 1ns / 1ps
module tbr_llr_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                                clk;
  logic                                                rst_n;
  logic [               NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic [                NUM_ENGINES-1:0]              result_valid;
  logic [                NUM_ENGINES-1:0]              result_ready;
  logic [NUM_ENGINES*$bits(result_t)-1:0]              result;
  logic                                                bypass_valid;
  logic                                                bypass_ready;
  logic [            $bits(re_tag_t)-1:0]              bypass;
  logic                                                refund_valid;
  logic [            $bits(refund_t)-1:0]              refund;
  logic                                                llr_valid;
  logic                                                llr_ready;
  logic [           $bits(llr_rec_t)-1:0]              llr;
  int                                                  errors;

  tbr_llr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_epoch       (epoch),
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

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The refund and LLR records are payload, qualified by their valids.
  task automatic check_known(input string when);
    if ((^{result_ready, bypass_ready, refund_valid, llr_valid}) === 1'bx) begin
      $display("ERROR %s: result_ready=%b bypass_ready=%b refund_valid=%b llr_valid=%b", when,
               result_ready, bypass_ready, refund_valid, llr_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the result and bypass payloads.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    epoch = '0;
    result_valid = '0;
    result = 'x;
    bypass_valid = 1'b0;
    bypass = 'x;
    llr_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No result or bypass arrived, so no refund or LLR record may leave.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (refund_valid !== '0 || llr_valid !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
