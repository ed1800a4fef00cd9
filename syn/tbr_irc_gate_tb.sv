// Gate-level reset check of the tbr_irc netlist.
`timescale 1ns / 1ps
module tbr_irc_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                        clk;
  logic                        rst_n;
  logic                        in_grp_valid;
  logic                        in_grp_ready;
  logic [$bits(grp_rec_t)-1:0] in_grp;
  logic                        in_re_valid;
  logic                        in_re_ready;
  logic [ $bits(re_rec_t)-1:0] in_re;
  logic                        out_grp_valid;
  logic                        out_grp_ready;
  logic [$bits(grp_rec_t)-1:0] out_grp;
  logic                        out_re_valid;
  logic                        out_re_ready;
  logic [ $bits(re_rec_t)-1:0] out_re;
  logic [    NUM_CARRIERS-1:0] pivot_flag;
  int                          errors;

  tbr_irc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_grp_valid (in_grp_valid),
      .o_grp_ready (in_grp_ready),
      .i_grp       (in_grp),
      .i_re_valid  (in_re_valid),
      .o_re_ready  (in_re_ready),
      .i_re        (in_re),
      .o_grp_valid (out_grp_valid),
      .i_grp_ready (out_grp_ready),
      .o_grp       (out_grp),
      .o_re_valid  (out_re_valid),
      .i_re_ready  (out_re_ready),
      .o_re        (out_re),
      .o_pivot_flag(pivot_flag)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The whitened group and RE records are payload, qualified by their valids.
  task automatic check_known(input string when);
    if ((^{in_grp_ready, in_re_ready, out_grp_valid, out_re_valid, pivot_flag}) === 1'bx) begin
      $display(
          "ERROR %s: in_grp_ready=%b in_re_ready=%b out_grp_valid=%b out_re_valid=%b pivot_flag=%b",
          when, in_grp_ready, in_re_ready, out_grp_valid, out_re_valid, pivot_flag);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the group and RE payloads.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    in_grp_valid = 1'b0;
    in_grp = 'x;
    in_re_valid = 1'b0;
    in_re = 'x;
    out_grp_ready = 1'b1;
    out_re_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No group or RE arrived, so nothing may leave and no pivot may be flagged.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (out_grp_valid !== '0 || out_re_valid !== '0 || pivot_flag !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
