`timescale 1ns / 1ps
module tbr_rot_gate_tb;
  import tbr_pkg::*;

  logic                        clk;
  logic                        rst_n;
  logic                        qr_valid;
  logic                        qr_ready;
  logic [ $bits(qr_rec_t)-1:0] qr;
  logic                        re_valid;
  logic                        re_ready;
  logic [ $bits(re_rec_t)-1:0] re;
  logic                        lat_valid;
  logic                        lat_ready;
  logic [$bits(lat_rec_t)-1:0] lat;

  tbr_rot u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_qr_valid (qr_valid),
      .o_qr_ready (qr_ready),
      .i_qr       (qr),
      .i_re_valid (re_valid),
      .o_re_ready (re_ready),
      .i_re       (re),
      .o_lat_valid(lat_valid),
      .i_lat_ready(lat_ready),
      .o_lat      (lat)
  );

  // CONTROL OUTPUTS
  // The lattice record is payload, qualified by its valid. No decomposition
  // or RE arrives, so no lattice record may leave.
  tbr_gate_check #(
      .CONTROL_W($bits({qr_ready, re_ready, lat_valid})),
      .QUIET_W  ($bits({lat_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({qr_ready, re_ready, lat_valid}),
      .i_quiet  ({lat_valid})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the decomposition and RE payloads.
    qr_valid = 1'b0;
    qr = 'x;
    re_valid = 1'b0;
    re = 'x;
    lat_ready = 1'b1;
  end

endmodule
