`timescale 1ns / 1ps
module tbr_qr_gate_tb;
  import tbr_pkg::*;

  logic                        clk;
  logic                        rst_n;
  logic                        grp_valid;
  logic                        grp_ready;
  logic [$bits(grp_rec_t)-1:0] grp;
  logic                        qr_valid;
  logic                        qr_ready;
  logic [ $bits(qr_rec_t)-1:0] qr;

  tbr_qr u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_grp_valid(grp_valid),
      .o_grp_ready(grp_ready),
      .i_grp      (grp),
      .o_qr_valid (qr_valid),
      .i_qr_ready (qr_ready),
      .o_qr       (qr)
  );

  // CONTROL OUTPUTS
  // The decomposition is payload, qualified by its valid. No group arrives,
  // so no decomposition may leave.
  tbr_gate_check #(
      .CONTROL_W($bits({grp_ready, qr_valid})),
      .QUIET_W  ($bits({qr_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({grp_ready, qr_valid}),
      .i_quiet  ({qr_valid})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so does the group payload.
    grp_valid = 1'b0;
    grp = 'x;
    qr_ready = 1'b1;
  end

endmodule
