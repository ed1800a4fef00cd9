// Gate-level reset check of the tbr_disp netlist.
`timescale 1ns / 1ps
module tbr_disp_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     lat_valid;
  logic                                     lat_ready;
  logic [$bits(lat_rec_t)-1:0]              lat;
  logic [    NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic [ $bits(search_t)-1:0]              search;
  logic [     NUM_ENGINES-1:0]              load_valid;
  logic [     NUM_ENGINES-1:0]              load_ready;
  logic                                     bypass_valid;
  logic                                     bypass_ready;
  logic [ $bits(re_tag_t)-1:0]              bypass;
  logic                                     refund_valid;
  logic [ $bits(refund_t)-1:0]              refund;
  logic [    NUM_CARRIERS-1:0]              slot_free;
  int                                       errors;

  tbr_disp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lat_valid   (lat_valid),
      .o_lat_ready   (lat_ready),
      .i_lat         (lat),
      .i_epoch       (epoch),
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

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The search job and the bypass tag are payload, qualified by their valids.
  task automatic check_known(input string when);
    if ((^{lat_ready, load_valid, bypass_valid}) === 1'bx) begin
      $display("ERROR %s: lat_ready=%b load_valid=%b bypass_valid=%b", when, lat_ready, load_valid,
               bypass_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the RE and refund payloads.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    lat_valid = 1'b0;
    lat = 'x;
    epoch = '0;
    load_ready = '1;
    bypass_ready = 1'b1;
    refund_valid = 1'b0;
    refund = 'x;
    slot_free = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No RE arrived, so no engine may be loaded and nothing bypassed.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (load_valid !== '0 || bypass_valid !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
