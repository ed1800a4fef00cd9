`timescale 1ns / 1ps
module tbr_irc_step_gate_tb #(
    parameter int STEP = 0
);
  localparam int WORK_W = 2151;  // work_t of the whitening package

  logic              clk;
  logic              rst_n;
  logic              enable;
  logic              in_valid;
  logic [WORK_W-1:0] in_work;
  logic              out_valid;
  logic [WORK_W-1:0] out_work;

  tbr_irc_step u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (in_valid),
      .i_work  (in_work),
      .o_valid (out_valid),
      .o_work  (out_work)
  );

  // CONTROL OUTPUTS
  // The work record is payload, qualified by the valid.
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
    in_work = 'x;
  end

endmodule
