`timescale 1ns / 1ps
module tbr_irc_factor_gate_tb;
  import tbr_pkg::*;

  localparam int WHITE_W = MAX_RX * MAX_RX * $bits(cplx16_t);
  // factor_out_t of the whitening package
  localparam int FACTOR_W = 1 + RX_W + WHITE_W + CAR_IDX_W + GROUP_ID_W + SIGMA2_W + 1;

  logic                        clk;
  logic                        rst_n;
  logic                        in_valid;
  logic                        in_ready;
  logic [$bits(grp_rec_t)-1:0] grp;
  logic                        out_valid;
  logic                        out_ready;
  logic [        FACTOR_W-1:0] factor;

  tbr_irc_factor u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .o_ready (in_ready),
      .i_grp   (grp),
      .o_valid (out_valid),
      .i_ready (out_ready),
      .o_factor(factor)
  );

  // CONTROL OUTPUTS
  // The factor is payload, qualified by its valid.
  tbr_gate_check #(
      .CONTROL_W($bits({in_ready, out_valid})),
      .QUIET_W  ($bits({out_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({in_ready, out_valid}),
      .i_quiet  ({out_valid})
  );

  // INPUT DRIVE
  initial begin
    in_valid = 1'b0;
    grp = 'x;
    out_ready = 1'b1;
  end

endmodule
