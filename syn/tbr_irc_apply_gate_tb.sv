`timescale 1ns / 1ps
module tbr_irc_apply_gate_tb #(
    parameter int SIDE_W = 1
);
  import tbr_pkg::*;

  localparam int VECTOR_W = MAX_RX * $bits(cplx16_t);
  localparam int WHITE_W = MAX_RX * VECTOR_W;  // white_t of the whitening package

  logic                clk;
  logic                rst_n;
  logic                enable;
  logic                in_valid;
  logic                whiten;
  logic [    RX_W-1:0] rx;
  logic [ WHITE_W-1:0] white;
  logic [VECTOR_W-1:0] in_x;
  logic [  SIDE_W-1:0] in_side;
  logic                out_valid;
  logic [VECTOR_W-1:0] out_x;
  logic                out_clip;
  logic [  SIDE_W-1:0] out_side;

  tbr_irc_apply u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (in_valid),
      .i_whiten(whiten),
      .i_rx    (rx),
      .i_w     (white),
      .i_x     (in_x),
      .i_side  (in_side),
      .o_valid (out_valid),
      .o_x     (out_x),
      .o_clip  (out_clip),
      .o_side  (out_side)
  );

  // CONTROL OUTPUTS
  // The vector, its clamp flag and its side field are payload, qualified by
  // the valid.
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
    enable = 1'b1;
    in_valid = 1'b0;
    whiten = 1'bx;
    rx = 'x;
    white = 'x;
    in_x = 'x;
    in_side = 'x;
  end

endmodule
