`timescale 1ns / 1ps
module tbr_disp_gate_tb;
  import tbr_pkg::*;

  logic                        clk;
  logic                        rst_n;
  logic                        lat_valid;
  logic                        lat_ready;
  logic [$bits(lat_rec_t)-1:0] lat;
  logic [    NUM_CARRIERS-1:0] lat_drop;
  logic [    NUM_CARRIERS-1:0] abort;
  logic [ $bits(search_t)-1:0] search;
  logic [     NUM_ENGINES-1:0] load_valid;
  logic [     NUM_ENGINES-1:0] load_ready;
  logic                        bypass_valid;
  logic                        bypass_ready;
  logic [ $bits(re_tag_t)-1:0] bypass;
  logic                        refund_valid;
  logic [ $bits(refund_t)-1:0] refund;
  logic [    NUM_CARRIERS-1:0] slot_free;

  tbr_disp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lat_valid   (lat_valid),
      .o_lat_ready   (lat_ready),
      .i_lat         (lat),
      .i_lat_drop    (lat_drop),
      .i_abort       (abort),
      .o_search      (search),
      .o_load_valid  (load_valid),
      .i_load_ready  (load_ready),
      .o_bypass_valid(bypass_valid),
      .i_bypass_ready(bypass_ready),
      .o_bypass      (bypass),
      .i_refund_valid(refund_valid),
      .i_refund      (refund),
      .i_slot_free   (slot_free)
  );

  // CONTROL OUTPUTS
  // The search job and the bypass tag are payload, qualified by their valids.
  // No RE arrives, so no engine may be loaded and nothing bypassed.
  tbr_gate_check #(
      .CONTROL_W($bits({lat_ready, load_valid, bypass_valid})),
      .QUIET_W  ($bits({load_valid, bypass_valid}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({lat_ready, load_valid, bypass_valid}),
      .i_quiet  ({load_valid, bypass_valid})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the RE and refund payloads.
    lat_valid = 1'b0;
    lat = 'x;
    lat_drop = '0;
    abort = '0;
    load_ready = '1;
    bypass_ready = 1'b1;
    refund_valid = 1'b0;
    refund = 'x;
    slot_free = '0;
  end

endmodule
