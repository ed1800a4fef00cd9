// Gate-level reset check of the tbr_qr_cordic netlist.
`timescale 1ns / 1ps
module tbr_qr_cordic_gate_tb #(
    // The netlist's own parameters, of which the testbench uses the sizes
    parameter int ROWS  = 8,
    parameter int LEVEL = 0,
    parameter int ITER  = 0,
    parameter int IN_W  = 25,
    parameter int OUT_W = 26
);
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic                      in_first;
  logic [ROWS*2*IN_W-1:0]    in_data;
  logic                      out_valid;
  logic                      out_first;
  logic [ROWS*2*OUT_W-1:0]   out_data;
  int                        errors;

  tbr_qr_cordic u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_first(in_first),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_data (out_data)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The rows and the first-column flag are payload, qualified by the valid.
  task automatic check_known(input string when);
    if ((^out_valid) === 1'bx) begin
      $display("ERROR %s: out_valid=%b", when, out_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so does everything the valid qualifies.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    in_valid = 1'b0;
    in_first = 1'bx;
    in_data = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (out_valid !== 1'b0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
