`timescale 1ns / 1ps
module tbr_irc_scale_gate_tb;
  import tbr_pkg::*;

  localparam int WORK_W = 2151;  // work_t of the whitening package
  localparam int WHITE_W = MAX_RX * MAX_RX * $bits(cplx16_t);
  // factor_out_t of the whitening package
  localparam int FACTOR_W = 1 + RX_W + WHITE_W + CAR_IDX_W + GROUP_ID_W + SIGMA2_W + 1;

  logic                clk;
  logic                rst_n;
  logic                enable;
  logic                in_valid;
  logic [  WORK_W-1:0] work;
  logic                out_valid;
  logic [FACTOR_W-1:0] factor;

  tbr_irc_scale u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (in_valid),
      .i_work  (work),
      .o_valid (out_valid),
      .o_factor(factor)
  );

  // CONTROL OUTPUTS
  // The factor is payload, qualified by the valid.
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
    work = 'x;
  end

endmodule
