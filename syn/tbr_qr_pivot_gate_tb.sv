`timescale 1ns / 1ps
module tbr_qr_pivot_gate_tb #(
    parameter int STEP = 0
);
  import tbr_pkg::*;

  // Sizes of the QR package
  localparam int ROWS = MAX_RX + MAX_LAYERS - STEP;
  localparam int ENTRY_W = 25;
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int TAG_IN_W = META_W + 2 * SAMPLE_W * STEP;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic                      in_first;
  logic [ROWS*2*ENTRY_W-1:0] in_rows;
  logic [      TAG_IN_W-1:0] in_tag;
  logic                      out_valid;
  logic                      out_first;
  logic [ROWS*2*ENTRY_W-1:0] out_data;
  logic [      TAG_IN_W-1:0] norm_tag;

  tbr_qr_pivot u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_first   (in_first),
      .i_rows    (in_rows),
      .i_tag     (in_tag),
      .o_valid   (out_valid),
      .o_first   (out_first),
      .o_data    (out_data),
      .o_norm_tag(norm_tag)
  );

  // CONTROL OUTPUTS
  // The reordered rows, the first-column flag and the delayed tag are
  // payload, qualified by the valid.
  tbr_gate_check #(
      .CONTROL_W($bits({out_valid})),
      .QUIET_W  ($bits({out_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({out_valid}),
      .i_quiet  ({out_valid})
  );

  // INPUT DRIVE
  initial begin
    in_valid = 1'b0;
    in_first = 1'bx;
    in_rows = 'x;
    in_tag = 'x;
  end

endmodule
