`timescale 1ns / 1ps
module tbr_qr_out_gate_tb;
  import tbr_pkg::*;

  // Sizes of the QR package
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int TAG_W = META_W + 2 * SAMPLE_W * MAX_LAYERS;
  localparam int SIDE_W = $bits(job_t) + GROUP_ID_W + G_SHIFT_W;  // qr_side_t

  logic                       clk;
  logic                       rst_n;
  logic                       in_valid;
  logic                       in_first;
  logic [         TAG_W-1:0]  tag;
  logic [        SIDE_W-1:0]  side;
  logic                       side_read;
  logic                       out_valid;
  logic [$bits(qr_rec_t)-1:0] qr;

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

  // CONTROL OUTPUTS
  // The decomposition is payload, qualified by its valid. The side record is
  // read only on request, so it stays unknown too.
  tbr_gate_check #(
      .CONTROL_W($bits({side_read, out_valid})),
      .QUIET_W  ($bits({side_read, out_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({side_read, out_valid}),
      .i_quiet  ({side_read, out_valid})
  );

  // INPUT DRIVE
  initial begin
    in_valid = 1'b0;
    in_first = 1'bx;
    tag = 'x;
    side = 'x;
  end

endmodule
