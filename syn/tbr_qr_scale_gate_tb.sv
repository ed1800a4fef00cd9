// Gate-level reset check of the tbr_qr_scale netlist.
`timescale 1ns / 1ps
module tbr_qr_scale_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  // Sizes of the QR package
  localparam int QR_ROWS = MAX_RX + MAX_LAYERS;
  localparam int ENTRY_W = 2 * 25;  // cplx_entry_t
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int SIDE_W = $bits(job_t) + GROUP_ID_W + 4;  // qr_side_t

  logic                        clk;
  logic                        rst_n;
  logic                        start;
  logic [$bits(grp_rec_t)-1:0] grp;
  logic                        side_valid;
  logic [          SIDE_W-1:0] side;
  logic                        out_valid;
  logic                        out_first;
  logic [ QR_ROWS*ENTRY_W-1:0] rows;
  logic [          META_W-1:0] meta;
  int                          errors;

  tbr_qr_scale u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_grp       (grp),
      .o_side_valid(side_valid),
      .o_side      (side),
      .o_valid     (out_valid),
      .o_first     (out_first),
      .o_rows      (rows),
      .o_meta      (meta)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The side record, the rows, their column data and the first-column flag
  // are payload, qualified by the valids.
  task automatic check_known(input string when);
    if ((^{side_valid, out_valid}) === 1'bx) begin
      $display("ERROR %s: side_valid=%b out_valid=%b", when, side_valid, out_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so does the group payload.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    start = 1'b0;
    grp = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (side_valid !== 1'b0 || out_valid !== 1'b0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
