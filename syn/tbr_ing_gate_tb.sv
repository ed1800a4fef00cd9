`timescale 1ns / 1ps
module tbr_ing_gate_tb;
  import tbr_pkg::*;

  logic                                             clk;
  logic                                             rst_n;
  logic                                             s_tvalid;
  logic                                             s_tready;
  logic       [                         AXIS_W-1:0] s_tdata;
  logic                                             s_tlast;
  logic       [                      IN_USER_W-1:0] s_tuser;
  logic       [NUM_CARRIERS*$bits(desc_view_t)-1:0] desc_view;
  logic       [                   NUM_CARRIERS-1:0] desc_pop;
  logic       [                   NUM_CARRIERS-1:0] abort;
  logic       [                   NUM_CARRIERS-1:0] abort_done;
  logic       [                   NUM_CARRIERS-1:0] framing_inc;
  logic                                             block_framing_inc;
  logic                                             grp_valid;
  logic                                             grp_ready;
  logic       [               $bits(grp_rec_t)-1:0] grp;
  logic                                             re_valid;
  logic                                             re_ready;
  logic       [                $bits(re_rec_t)-1:0] re;
  logic       [                                1:0] rec_count;
  logic       [                      CAR_IDX_W-1:0] rec_carrier;
  desc_view_t                                       empty_view;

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
      .i_abort            (abort),
      .o_abort_done       (abort_done),
      .o_framing_inc      (framing_inc),
      .o_block_framing_inc(block_framing_inc),
      .o_grp_valid        (grp_valid),
      .i_grp_ready        (grp_ready),
      .o_grp              (grp),
      .o_re_valid         (re_valid),
      .i_re_ready         (re_ready),
      .o_re               (re),
      .o_rec_count        (rec_count),
      .o_rec_carrier      (rec_carrier)
  );

  // CONTROL OUTPUTS
  // Group and RE records are payload, qualified by their valids, and the
  // counted records' carrier by their count. No beat and no descriptor
  // arrives, so nothing may be popped, counted or sent.
  tbr_gate_check #(
      .CONTROL_W($bits(
          {
            s_tready,
            desc_pop,
            abort_done,
            framing_inc,
            block_framing_inc,
            grp_valid,
            re_valid,
            rec_count
          }
      )),
      .QUIET_W($bits({desc_pop, framing_inc, block_framing_inc, grp_valid, re_valid, rec_count}))
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .i_control({
        s_tready,
        desc_pop,
        abort_done,
        framing_inc,
        block_framing_inc,
        grp_valid,
        re_valid,
        rec_count
      }),
      .i_quiet({desc_pop, framing_inc, block_framing_inc, grp_valid, re_valid, rec_count})
  );

  // INPUT DRIVE
  initial begin
    // Every flop starts unknown, and so do the stream payload and the queued
    // descriptors behind the queue's valid bits.
    s_tvalid = 1'b0;
    s_tdata = 'x;
    s_tlast = 1'bx;
    s_tuser = 'x;
    empty_view = 'x;
    empty_view.valid = '0;
    empty_view.job = 1'b0;
    desc_view = {NUM_CARRIERS{empty_view}};
    abort = '0;
    grp_ready = 1'b1;
    re_ready = 1'b1;
  end

endmodule
