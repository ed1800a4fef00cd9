// Gate-level reset check of the tbr_rot netlist.
`timescale 1ns / 1ps
module tbr_rot_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                        clk;
  logic                        rst_n;
  logic                        qr_valid;
  logic                        qr_ready;
  logic [ $bits(qr_rec_t)-1:0] qr;
  logic                        re_valid;
  logic                        re_ready;
  logic [ $bits(re_rec_t)-1:0] re;
  logic                        lat_valid;
  logic                        lat_ready;
  logic [$bits(lat_rec_t)-1:0] lat;
  int                          errors;

  tbr_rot u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_qr_valid (qr_valid),
      .o_qr_ready (qr_ready),
      .i_qr       (qr),
      .i_re_valid (re_valid),
      .o_re_ready (re_ready),
      .i_re       (re),
      .o_lat_valid(lat_valid),
      .i_lat_ready(lat_ready),
      .o_lat      (lat)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The lattice record is payload, qualified by its valid.
  task automatic check_known(input string when);
    if ((^{qr_ready, re_ready, lat_valid}) === 1'bx) begin
      $display("ERROR %s: qr_ready=%b re_ready=%b lat_valid=%b", when, qr_ready, re_ready,
               lat_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the decomposition and RE payloads.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    qr_valid = 1'b0;
    qr = 'x;
    re_valid = 1'b0;
    re = 'x;
    lat_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No decomposition or RE arrived, so no lattice record may leave.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (lat_valid !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
