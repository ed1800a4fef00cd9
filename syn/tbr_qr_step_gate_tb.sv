// Gate-level reset check of the tbr_qr_step netlist.
`timescale 1ns / 1ps
module tbr_qr_step_gate_tb #(
    parameter int STEP = 0
);
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  // Sizes of the QR package
  localparam int ROWS = MAX_RX + MAX_LAYERS - STEP;
  localparam int ENTRY_W = 2 * 25;  // cplx_entry_t
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int TAG_IN_W = META_W + 2 * SAMPLE_W * STEP;
  localparam int TAG_OUT_W = TAG_IN_W + 2 * SAMPLE_W;

  logic                        clk;
  logic                        rst_n;
  logic                        in_valid;
  logic                        in_first;
  logic [  ROWS*ENTRY_W-1:0]   in_rows;
  logic [      TAG_IN_W-1:0]   in_tag;
  logic                        out_valid;
  logic                        out_first;
  logic [(ROWS-1)*ENTRY_W-1:0] out_rows;
  logic [     TAG_OUT_W-1:0]   out_tag;
  int                          errors;

  tbr_qr_step u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_first(in_first),
      .i_rows (in_rows),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_rows (out_rows),
      .o_tag  (out_tag)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The rows, the tag and the first-column flag are payload, qualified by
  // the valid.
  task automatic check_known(input string when);
    if ((^out_valid) === 1'bx) begin
      $display("ERROR %s: out_valid=%b", when, out_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop and RAM word starts unknown, and so does everything the
    // valid qualifies. +no_reset skips the reset to show that the check can
    // fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    in_valid = 1'b0;
    in_first = 1'bx;
    in_rows = 'x;
    in_tag = 'x;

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
