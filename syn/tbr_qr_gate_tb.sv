// Gate-level reset check of the tbr_qr netlist.
`timescale 1ns / 1ps
module tbr_qr_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                        clk;
  logic                        rst_n;
  logic                        grp_valid;
  logic                        grp_ready;
  logic [$bits(grp_rec_t)-1:0] grp;
  logic                        qr_valid;
  logic                        qr_ready;
  logic [ $bits(qr_rec_t)-1:0] qr;
  int                          errors;

  tbr_qr u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_grp_valid(grp_valid),
      .o_grp_ready(grp_ready),
      .i_grp      (grp),
      .o_qr_valid (qr_valid),
      .i_qr_ready (qr_ready),
      .o_qr       (qr)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The decomposition is payload, qualified by its valid.
  task automatic check_known(input string when);
    if ((^{grp_ready, qr_valid}) === 1'bx) begin
      $display("ERROR %s: grp_ready=%b qr_valid=%b", when, grp_ready, qr_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the group payload.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    grp_valid = 1'b0;
    grp = 'x;
    qr_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No group arrived, so no decomposition may leave.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (qr_valid !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
