// Gate-level reset check of the tbr_cmd netlist.
`timescale 1ns / 1ps
module tbr_cmd_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                                    clk;
  logic                                                    rst_n;
  logic                                                    psel;
  logic                                                    penable;
  logic                                                    pwrite;
  logic [                     APB_ADDR_W-1:0]              paddr;
  logic [                     APB_DATA_W-1:0]              pwdata;
  logic [                                3:0]              pstrb;
  logic [                                2:0]              pprot;
  logic [                     APB_DATA_W-1:0]              prdata;
  logic                                                    pready;
  logic                                                    pslverr;
  logic [NUM_CARRIERS*$bits(desc_view_t)-1:0]              desc_view;
  logic [                   NUM_CARRIERS-1:0]              desc_pop;
  logic [                   NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic [                   NUM_CARRIERS-1:0]              abort;
  logic [                   NUM_CARRIERS-1:0]              ing_abort_done;
  logic [                   NUM_CARRIERS-1:0]              egr_abort_done;
  logic [                   NUM_CARRIERS-1:0]              framing_inc;
  logic                                                    block_framing_inc;
  logic [                   NUM_CARRIERS-1:0]              pivot_flag;
  logic [   NUM_CARRIERS*$bits(events_t)-1:0]              events;
  logic                                                    irq;
  int                                                      errors;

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
      .o_epoch            (epoch),
      .o_abort            (abort),
      .i_ing_abort_done   (ing_abort_done),
      .i_egr_abort_done   (egr_abort_done),
      .i_framing_inc      (framing_inc),
      .i_block_framing_inc(block_framing_inc),
      .i_pivot_flag       (pivot_flag),
      .i_events           (events),
      .o_irq              (irq)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // Read data and the queued descriptors are payload, so only the APB
  // handshake, the queue's valid bits and job index, the epochs, the abort
  // requests and the interrupt must be known.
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

  task automatic check_known(input string when);
    logic [NUM_CARRIERS*(DESC_DEPTH+1)-1:0] queue_state;
    queue_state = {queue_valid, queue_job};
    if ((^{pready, pslverr, queue_state, epoch, abort, irq}) === 1'bx) begin
      $display("ERROR %s: pready=%b pslverr=%b queue=%b epoch=%b abort=%b irq=%b", when, pready,
               pslverr, queue_state, epoch, abort, irq);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown. +no_reset skips the reset to show that the
    // check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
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
    framing_inc = '0;
    block_framing_inc = 1'b0;
    pivot_flag = '0;
    events = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // Nothing was written, so no descriptor, abort or interrupt may appear.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (queue_valid[c] !== '0 || abort[c] !== 1'b0) begin
          $display("ERROR cycle %0d after reset: carrier %0d has a descriptor or abort", cycle, c);
          errors++;
        end
      end
      if (irq !== 1'b0) begin
        $display("ERROR cycle %0d after reset: interrupt with no cause", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
