`timescale 1ns / 1ps
module tbr_cmd_gate_tb;
  import tbr_pkg::*;

  logic                                       clk;
  logic                                       rst_n;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic [                     APB_ADDR_W-1:0] paddr;
  logic [                     APB_DATA_W-1:0] pwdata;
  logic [                                3:0] pstrb;
  logic [                                2:0] pprot;
  logic [                     APB_DATA_W-1:0] prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic [NUM_CARRIERS*$bits(desc_view_t)-1:0] desc_view;
  logic [                   NUM_CARRIERS-1:0] desc_pop;
  logic [                   NUM_CARRIERS-1:0] abort;
  logic [                   NUM_CARRIERS-1:0] ing_abort_done;
  logic [                   NUM_CARRIERS-1:0] egr_abort_done;
  logic [                                1:0] rec_count;
  logic [                      CAR_IDX_W-1:0] rec_carrier;
  logic                                       lat_take;
  logic [                      CAR_IDX_W-1:0] lat_carrier;
  logic [                   NUM_CARRIERS-1:0] lat_drop;
  logic [                   NUM_CARRIERS-1:0] framing_inc;
  logic                                       block_framing_inc;
  logic [                   NUM_CARRIERS-1:0] pivot_flag;
  logic [   NUM_CARRIERS*$bits(events_t)-1:0] events;
  logic                                       irq;

  tbr_cmd u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_pprot            (pprot),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_desc_view        (desc_view),
      .i_desc_pop         (desc_pop),
      .o_abort            (abort),
      .i_ing_abort_done   (ing_abort_done),
      .i_egr_abort_done   (egr_abort_done),
      .i_rec_count        (rec_count),
      .i_rec_carrier      (rec_carrier),
      .i_lat_take         (lat_take),
      .i_lat_carrier      (lat_carrier),
      .o_lat_drop         (lat_drop),
      .i_framing_inc      (framing_inc),
      .i_block_framing_inc(block_framing_inc),
      .i_pivot_flag       (pivot_flag),
      .i_events           (events),
      .o_irq              (irq)
  );

  // DESCRIPTOR VIEW
  // Icarus loses a struct array on a port of the flat netlist, so the
  // descriptor view is connected as a vector and split here.
  logic [NUM_CARRIERS-1:0][DESC_DEPTH-1:0] queue_valid;
  logic [NUM_CARRIERS-1:0]                 queue_job;

  always_comb begin
    desc_view_t carrier_view;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      carrier_view   = desc_view[c*$bits(desc_view_t)+:$bits(desc_view_t)];
      queue_valid[c] = carrier_view.valid;
      queue_job[c]   = carrier_view.job;
    end
  end

  // CONTROL OUTPUTS
  // Read data and the queued descriptors are payload, so only the APB
  // handshake, the queue's valid bits and job index, the abort requests, the
  // drop flags and the interrupt must be known. Nothing is written and no
  // record moves, so no descriptor, abort, drop flag or interrupt may appear.
  tbr_gate_check #(
      .CONTROL_W($bits({pready, pslverr, queue_valid, queue_job, abort, lat_drop, irq})),
      .QUIET_W  ($bits({queue_valid, abort, lat_drop, irq}))
  ) u_check (
      .o_clk    (clk),
      .o_rst_n  (rst_n),
      .i_control({pready, pslverr, queue_valid, queue_job, abort, lat_drop, irq}),
      .i_quiet  ({queue_valid, abort, lat_drop, irq})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the APB address and data and the
    // record tags behind a zero count and a low take.
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
    desc_pop = '0;
    ing_abort_done = '0;
    egr_abort_done = '0;
    rec_count = '0;
    rec_carrier = 'x;
    lat_take = 1'b0;
    lat_carrier = 'x;
    framing_inc = '0;
    block_framing_inc = 1'b0;
    pivot_flag = '0;
    events = '0;
  end

endmodule
