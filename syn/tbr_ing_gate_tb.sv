// Gate-level reset check of the tbr_ing netlist.
`timescale 1ns / 1ps
module tbr_ing_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                                          clk;
  logic                                                          rst_n;
  logic                                                          s_tvalid;
  logic                                                          s_tready;
  logic       [                         AXIS_W-1:0]              s_tdata;
  logic                                                          s_tlast;
  logic       [                      IN_USER_W-1:0]              s_tuser;
  logic       [NUM_CARRIERS*$bits(desc_view_t)-1:0]              desc_view;
  logic       [                   NUM_CARRIERS-1:0]              desc_pop;
  logic       [                   NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic       [                   NUM_CARRIERS-1:0]              abort;
  logic       [                   NUM_CARRIERS-1:0]              abort_done;
  logic       [                   NUM_CARRIERS-1:0]              framing_inc;
  logic                                                          block_framing_inc;
  logic                                                          grp_valid;
  logic                                                          grp_ready;
  logic       [               $bits(grp_rec_t)-1:0]              grp;
  logic                                                          re_valid;
  logic                                                          re_ready;
  logic       [                $bits(re_rec_t)-1:0]              re;
  desc_view_t                                                    empty_view;
  int                                                            errors;

  tbr_ing u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_s_tvalid         (s_tvalid),
      .o_s_tready         (s_tready),
      .i_s_tdata          (s_tdata),
      .i_s_tlast          (s_tlast),
      .i_s_tuser          (s_tuser),
      .i_desc_view        (desc_view),
      .o_desc_pop         (desc_pop),
      .i_epoch            (epoch),
      .i_abort            (abort),
      .o_abort_done       (abort_done),
      .o_framing_inc      (framing_inc),
      .o_block_framing_inc(block_framing_inc),
      .o_grp_valid        (grp_valid),
      .i_grp_ready        (grp_ready),
      .o_grp              (grp),
      .o_re_valid         (re_valid),
      .i_re_ready         (re_ready),
      .o_re               (re)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // Group and RE records are payload, qualified by their valids.
  task automatic check_known(input string when);
    if ((^{s_tready, desc_pop, abort_done, framing_inc, block_framing_inc, grp_valid, re_valid})
        === 1'bx) begin
      $display(
          "ERROR %s: s_tready=%b desc_pop=%b abort_done=%b framing_inc=%b block_framing_inc=%b grp_valid=%b re_valid=%b",
          when, s_tready, desc_pop, abort_done, framing_inc, block_framing_inc, grp_valid,
          re_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the stream payload and the queued
    // descriptors behind the queue's valid bits. +no_reset skips the reset to
    // show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    s_tvalid = 1'b0;
    s_tdata = 'x;
    s_tlast = 1'bx;
    s_tuser = 'x;
    empty_view = 'x;
    empty_view.valid = '0;
    empty_view.job = 1'b0;
    desc_view = {NUM_CARRIERS{empty_view}};
    epoch = '0;
    abort = '0;
    grp_ready = 1'b1;
    re_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No beat and no descriptor arrived, so nothing may be popped, counted or sent.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (desc_pop !== '0 || framing_inc !== '0 || block_framing_inc !== 1'b0 ||
          grp_valid !== 1'b0 || re_valid !== 1'b0) begin
        $display("ERROR cycle %0d after reset: pop, framing count or record with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
