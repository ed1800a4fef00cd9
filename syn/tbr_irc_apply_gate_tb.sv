// Gate-level reset check of the tbr_irc_apply netlist.
`timescale 1ns / 1ps
module tbr_irc_apply_gate_tb #(
    parameter int SIDE_W = 1
);
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int VECTOR_W = MAX_RX * $bits(cplx16_t);
  localparam int WHITE_W = MAX_RX * VECTOR_W;  // white_t of the whitening package

  logic                clk;
  logic                rst_n;
  logic                enable;
  logic                in_valid;
  logic                whiten;
  logic [    RX_W-1:0] rx;
  logic [ WHITE_W-1:0] white;
  logic [VECTOR_W-1:0] in_x;
  logic [  SIDE_W-1:0] in_side;
  logic                out_valid;
  logic [VECTOR_W-1:0] out_x;
  logic [  SIDE_W-1:0] out_side;
  int                  errors;

  tbr_irc_apply u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (in_valid),
      .i_whiten(whiten),
      .i_rx    (rx),
      .i_w     (white),
      .i_x     (in_x),
      .i_side  (in_side),
      .o_valid (out_valid),
      .o_x     (out_x),
      .o_side  (out_side)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The vector and its side field are payload, qualified by the valid.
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
    enable = 1'b1;
    in_valid = 1'b0;
    whiten = 1'bx;
    rx = 'x;
    white = 'x;
    in_x = 'x;
    in_side = 'x;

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
