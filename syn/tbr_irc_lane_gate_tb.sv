`timescale 1ns / 1ps
module tbr_irc_lane_gate_tb;
  // Sizes of the whitening package
  localparam int OP_W = 6;  // op_t
  localparam int PIVOT_W = 30;
  localparam int PIVOT_SHIFT_W = 5;
  localparam int VALUE_W = 62;  // work_c_t

  logic                     clk;
  logic                     rst_n;
  logic                     enable;
  logic                     in_valid;
  logic [         OP_W-1:0] in_op;
  logic [      PIVOT_W-1:0] pivot;
  logic [PIVOT_SHIFT_W-1:0] shift;
  logic [      VALUE_W-1:0] in_x;
  logic [      VALUE_W-1:0] in_a;
  logic [      VALUE_W-1:0] in_b;
  logic                     out_valid;
  logic [         OP_W-1:0] out_op;
  logic [      VALUE_W-1:0] out_value;

  tbr_irc_lane u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (in_valid),
      .i_op    (in_op),
      .i_pivot (pivot),
      .i_shift (shift),
      .i_x     (in_x),
      .i_a     (in_a),
      .i_b     (in_b),
      .o_valid (out_valid),
      .o_op    (out_op),
      .o_value (out_value)
  );

  // CONTROL OUTPUTS
  // The operation tag and the value are payload, qualified by the valid.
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
    in_op = 'x;
    pivot = 'x;
    shift = 'x;
    in_x = 'x;
    in_a = 'x;
    in_b = 'x;
  end

endmodule
