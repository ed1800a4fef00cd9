`timescale 1ns / 1ps
module tbr_gate_check #(
    parameter int CONTROL_W = 1,
    parameter int QUIET_W   = 1
) (
    output logic                 o_clk,
    output logic                 o_rst_n,
    input  logic [CONTROL_W-1:0] i_control,  // must be known after reset
    input  logic [  QUIET_W-1:0] i_quiet     // must stay low with no input
);

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  int errors;

  initial o_clk = 1'b0;
  always #1.3565 o_clk = !o_clk;

  initial begin
    errors  = 0;

    // +no_reset skips the reset to show that the check can fail
    o_rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    repeat (RESET_CYCLES) @(posedge o_clk);
    #0.5 o_rst_n = 1'b1;

    // IDLE AFTER RESET
    // Icarus gets $isunknown wrong on a concatenation, so the reduction XOR is
    // used to find an unknown bit.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge o_clk);
      if ((^i_control) === 1'bx) begin
        $display("ERROR cycle %0d after reset: control outputs unknown (%b)", cycle, i_control);
        errors++;
      end
      if (i_quiet !== '0) begin
        $display("ERROR cycle %0d after reset: output asserted with no input (%b)", cycle, i_quiet);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
