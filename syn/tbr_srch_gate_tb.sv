`timescale 1ns / 1ps
module tbr_srch_gate_tb;
  import tbr_pkg::*;

  logic                       clk;
  logic                       rst_n;
  logic [   NUM_CARRIERS-1:0] abort;
  logic                       load_valid;
  logic                       load_ready;
  logic [$bits(search_t)-1:0] search;
  logic                       result_valid;
  logic                       result_ready;
  logic [$bits(result_t)-1:0] result;

  tbr_srch u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_abort       (abort),
      .i_load_valid  (load_valid),
      .o_load_ready  (load_ready),
      .i_search      (search),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result)
  );

  // CONTROL OUTPUTS
  // The result record is payload, qualified by its valid. No search is
  // loaded, so no result may leave.
  tbr_gate_check #(
      .CONTROL_W($bits({load_ready, result_valid})),
      .QUIET_W  ($bits(result_valid))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({load_ready, result_valid}),
      .i_quiet  (result_valid)
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so does the search job.
    abort = '0;
    load_valid = 1'b0;
    search = 'x;
    result_ready = 1'b1;
  end

endmodule
