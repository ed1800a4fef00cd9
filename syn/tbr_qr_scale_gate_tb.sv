`timescale 1ns / 1ps
module tbr_qr_scale_gate_tb;
  import tbr_pkg::*;

  // Sizes of the QR package
  localparam int QR_ROWS = MAX_RX + MAX_LAYERS;
  localparam int ENTRY_W = 2 * 25;  // cplx_entry_t
  localparam int META_W = 3 + 1 + 1 + LAYER_IDX_W + 4;  // col_meta_t
  localparam int SIDE_W = $bits(job_t) + GROUP_ID_W + G_SHIFT_W;  // qr_side_t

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

  // CONTROL OUTPUTS
  // The side record, the rows, their column data and the first-column flag
  // are payload, qualified by the valids.
  tbr_gate_check #(
      .CONTROL_W($bits({side_valid, out_valid})),
      .QUIET_W  ($bits({side_valid, out_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({side_valid, out_valid}),
      .i_quiet  ({side_valid, out_valid})
  );

  // INPUT DRIVE
  initial begin
    start = 1'b0;
    grp = 'x;
  end

endmodule
