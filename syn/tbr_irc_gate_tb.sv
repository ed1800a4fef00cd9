`timescale 1ns / 1ps
module tbr_irc_gate_tb;
  import tbr_pkg::*;

  logic                        clk;
  logic                        rst_n;
  logic                        in_grp_valid;
  logic                        in_grp_ready;
  logic [$bits(grp_rec_t)-1:0] in_grp;
  logic                        in_re_valid;
  logic                        in_re_ready;
  logic [ $bits(re_rec_t)-1:0] in_re;
  logic                        out_grp_valid;
  logic                        out_grp_ready;
  logic [$bits(grp_rec_t)-1:0] out_grp;
  logic                        out_re_valid;
  logic                        out_re_ready;
  logic [ $bits(re_rec_t)-1:0] out_re;
  logic [    NUM_CARRIERS-1:0] pivot_flag;

  tbr_irc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_grp_valid (in_grp_valid),
      .o_grp_ready (in_grp_ready),
      .i_grp       (in_grp),
      .i_re_valid  (in_re_valid),
      .o_re_ready  (in_re_ready),
      .i_re        (in_re),
      .o_grp_valid (out_grp_valid),
      .i_grp_ready (out_grp_ready),
      .o_grp       (out_grp),
      .o_re_valid  (out_re_valid),
      .i_re_ready  (out_re_ready),
      .o_re        (out_re),
      .o_pivot_flag(pivot_flag)
  );

  // CONTROL OUTPUTS
  // The whitened group and RE records are payload, qualified by their valids.
  // No group or RE arrives, so nothing may leave and no pivot may be flagged.
  tbr_gate_check #(
      .CONTROL_W($bits({in_grp_ready, in_re_ready, out_grp_valid, out_re_valid, pivot_flag})),
      .QUIET_W  ($bits({out_grp_valid, out_re_valid, pivot_flag}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({in_grp_ready, in_re_ready, out_grp_valid, out_re_valid, pivot_flag}),
      .i_quiet  ({out_grp_valid, out_re_valid, pivot_flag})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the group and RE payloads.
    in_grp_valid = 1'b0;
    in_grp = 'x;
    in_re_valid = 1'b0;
    in_re = 'x;
    out_grp_ready = 1'b1;
    out_re_ready = 1'b1;
  end

endmodule
