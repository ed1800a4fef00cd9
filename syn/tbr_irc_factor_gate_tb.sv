// Gate-level reset check of the tbr_irc_factor netlist.
`timescale 1ns / 1ps
module tbr_irc_factor_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int WHITE_W = MAX_RX * MAX_RX * $bits(cplx16_t);
  // factor_out_t of the whitening package
  localparam int FACTOR_W = 1 + RX_W + WHITE_W + CAR_IDX_W + GROUP_ID_W + SIGMA2_W + 1;

  logic                        clk;
  logic                        rst_n;
  logic                        in_valid;
  logic                        in_ready;
  logic [$bits(grp_rec_t)-1:0] grp;
  logic                        out_valid;
  logic                        out_ready;
  logic [        FACTOR_W-1:0] factor;
  int                          errors;

  tbr_irc_factor u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .o_ready (in_ready),
      .i_grp   (grp),
      .o_valid (out_valid),
      .i_ready (out_ready),
      .o_factor(factor)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The factor is payload, qualified by its valid.
  task automatic check_known(input string when);
    if ((^{in_ready, out_valid}) === 1'bx) begin
      $display("ERROR %s: in_ready=%b out_valid=%b", when, in_ready, out_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so does the group payload.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    in_valid = 1'b0;
    grp = 'x;
    out_ready = 1'b1;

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
