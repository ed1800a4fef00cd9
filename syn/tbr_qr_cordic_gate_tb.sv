`timescale 1ns / 1ps
module tbr_qr_cordic_gate_tb #(
    // The netlist's own parameters, of which the testbench uses the sizes
    parameter int ROWS  = 8,
    parameter int LEVEL = 0,
    parameter int ITER  = 0,
    parameter int IN_W  = 25,
    parameter int OUT_W = 26
);
  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_first;
  logic [ROWS*2*IN_W-1:0]  in_data;
  logic                    out_valid;
  logic                    out_first;
  logic [ROWS*2*OUT_W-1:0] out_data;

  tbr_qr_cordic u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_first(in_first),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_first(out_first),
      .o_data (out_data)
  );

  // CONTROL OUTPUTS
  // The rows and the first-column flag are payload, qualified by the valid.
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
    in_valid = 1'b0;
    in_first = 1'bx;
    in_data = 'x;
  end

endmodule
