// Gate-level reset check of the tbr_qr_out netlist.
`timescale 1ns / 1ps
module tbr_qr_out_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  // Sizes of the QR package
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int TAG_W = META_W + 2 * SAMPLE_W * MAX_LAYERS;
  localparam int SIDE_W = $bits(job_t) + GROUP_ID_W + 4;  // qr_side_t

  logic                       clk;
  logic                       rst_n;
  logic                       in_valid;
  logic                       in_first;
  logic [         TAG_W-1:0]  tag;
  logic [        SIDE_W-1:0]  side;
  logic                       side_read;
  logic                       out_valid;
  logic [$bits(qr_rec_t)-1:0] qr;
  int                         errors;

  tbr_qr_out u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_first    (in_first),
      .i_tag      (tag),
      .i_side     (side),
      .o_side_read(side_read),
      .o_valid    (out_valid),
      .o_qr       (qr)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The decomposition is payload, qualified by its valid.
  task automatic check_known(input string when);
    if ((^{side_read, out_valid}) === 1'bx) begin
      $display("ERROR %s: side_read=%b out_valid=%b", when, side_read, out_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so does everything the valid qualifies,
    // including the side record, which is read only on request.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    in_valid = 1'b0;
    in_first = 1'bx;
    tag = 'x;
    side = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (side_read !== 1'b0 || out_valid !== 1'b0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
