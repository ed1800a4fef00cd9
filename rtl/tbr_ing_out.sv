// Record stage of the input parser: block exponent, RE buffer and group pairing.
module tbr_ing_out
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // STAGED BEAT
    input  logic                  i_stage_valid,
    input  logic                  i_stage_two,
    input  logic                  i_stage_erased,
    input  job_t                  i_stage_job,
    input  logic [  NUM_RE_W-1:0] i_stage_index,
    input  logic                  i_stage_grp_first,
    input  logic [GROUP_ID_W-1:0] i_stage_group_id,
    input  logic [     EXP_W-1:0] i_stage_exp,
    input  logic [    AXIS_W-1:0] i_stage_data,
    output logic                  o_stage_room,

    // GROUP RECORD
    input  logic     i_grp_push,
    input  grp_rec_t i_grp,
    output logic     o_grp_room,

    // RECORDS
    output logic     o_grp_valid,
    input  logic     i_grp_ready,
    output grp_rec_t o_grp,
    output logic     o_re_valid,
    input  logic     i_re_ready,
    output re_rec_t  o_re,

    // RE RECORDS ENTERING THE BUFFER
    output logic [          1:0] o_rec_count,
    output logic [CAR_IDX_W-1:0] o_rec_carrier,

    // ABORT, READ BY THE ASSERTIONS ONLY
    input logic [NUM_CARRIERS-1:0] i_abort
);

  // CONSTANTS
  localparam int LANES = 2;
  localparam int LANE_DEPTH = 4;
  localparam int RE_DEPTH = LANES * LANE_DEPTH;
  localparam int LANE_CNT_W = $clog2(LANE_DEPTH + 1);
  localparam int FILL_W = $clog2(RE_DEPTH + LANES + 1);
  localparam int GRP_DEPTH = 2;
  localparam int GRP_CNT_W = $clog2(GRP_DEPTH + 1);
  localparam int WORD_W = 32;
  localparam int RE_BITS = IN_ANT * WORD_W;  // one RE on the stream

  localparam logic [SAMPLE_W-1:0] SAMPLE_POS_RAIL = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [SAMPLE_W-1:0] SAMPLE_NEG_RAIL = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Clip a sample shifted by the block exponent, returning {clipped, value}
  function automatic logic [SAMPLE_W:0] scale_sample(logic [SAMPLE_W-1:0] value,
                                                     logic [EXP_W-1:0] shift);
    logic [2*SAMPLE_W-1:0] wide;
    logic                  clipped;
    wide    = {{SAMPLE_W{value[SAMPLE_W-1]}}, value} << shift;
    clipped = (|wide[2*SAMPLE_W-1:SAMPLE_W-1]) && !(&wide[2*SAMPLE_W-1:SAMPLE_W-1]);
    if (clipped) begin
      return {1'b1, value[SAMPLE_W-1] ? SAMPLE_NEG_RAIL : SAMPLE_POS_RAIL};
    end
    return {1'b0, wide[SAMPLE_W-1:0]};
  endfunction

  // STAGED BEAT
  logic                                     beat_valid_r;
  logic                                     beat_two_r;
  logic                                     beat_erased_r;
  job_t                                     beat_job_r;
  logic    [  NUM_RE_W-1:0]                 beat_index_r;
  logic                                     beat_grp_first_r;
  logic    [GROUP_ID_W-1:0]                 beat_group_id_r;
  logic    [     EXP_W-1:0]                 beat_exp_r;
  logic    [    AXIS_W-1:0]                 beat_data_r;

  // RECORD BUFFERS
  logic                                     grp_ready;
  logic                                     grp_valid;
  logic                                     grp_pop;
  logic    [ GRP_CNT_W-1:0]                 grp_count;
  re_rec_t [     LANES-1:0]                 stage_rec;
  logic    [     LANES-1:0]                 lane_push;
  logic    [     LANES-1:0]                 lane_ready;
  re_rec_t [     LANES-1:0]                 lane_in;
  logic    [     LANES-1:0]                 lane_valid;
  logic    [     LANES-1:0]                 lane_pop;
  re_rec_t [     LANES-1:0]                 lane_out;
  logic    [     LANES-1:0][LANE_CNT_W-1:0] lane_count;
  logic                                     wr_lane_r;
  logic                                     rd_lane_r;
  logic    [    FILL_W-1:0]                 fill;

  // OUTPUT PAIRING
  re_rec_t                                  head;
  logic                                     head_valid;
  logic                                     head_first;
  logic                                     re_done_r;
  logic                                     grp_done_r;
  logic                                     re_fire;
  logic                                     grp_fire;
  logic                                     advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_stage_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage_valid) begin
      beat_two_r       <= i_stage_two;
      beat_erased_r    <= i_stage_erased;
      beat_job_r       <= i_stage_job;
      beat_index_r     <= i_stage_index;
      beat_grp_first_r <= i_stage_grp_first;
      beat_group_id_r  <= i_stage_group_id;
      beat_exp_r       <= i_stage_exp;
      beat_data_r      <= i_stage_data;
    end
  end

  // GROUP BUFFER
  tbr_fifo #(
      .WIDTH($bits(grp_rec_t)),
      .DEPTH(GRP_DEPTH)
  ) u_grp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_grp_push),
      .o_ready(grp_ready),
      .i_data (i_grp),
      .o_valid(grp_valid),
      .i_ready(grp_pop),
      .o_data (o_grp),
      .o_count(grp_count)
  );

  assign o_grp_room = grp_ready;

  // SCALING STAGE
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [NUM_RE_W-1:0] index;
      logic                sat;
      index                      = beat_index_r + NUM_RE_W'(j);
      sat                        = 1'b0;
      stage_rec[j]               = '0;
      stage_rec[j].job           = beat_job_r;
      stage_rec[j].pos.sc        = beat_job_r.desc.first_sc + index;
      stage_rec[j].pos.last      = index == beat_job_r.desc.num_re - 1'b1;
      stage_rec[j].pos.grp_first = (j == 0) && beat_grp_first_r;
      stage_rec[j].pos.erased    = beat_erased_r;
      stage_rec[j].pos.group_id  = beat_group_id_r;
      for (int r = 0; r < IN_ANT; r++) begin
        logic [SAMPLE_W-1:0] in_re;
        logic [SAMPLE_W-1:0] in_im;
        logic [  SAMPLE_W:0] out_re;
        logic [  SAMPLE_W:0] out_im;
        in_re  = beat_data_r[RE_BITS*j+WORD_W*r+:SAMPLE_W];
        in_im  = beat_data_r[RE_BITS*j+WORD_W*r+SAMPLE_W+:SAMPLE_W];
        out_re = scale_sample(in_re, beat_exp_r);
        out_im = scale_sample(in_im, beat_exp_r);
        if (RX_W'(r) < beat_job_r.desc.rx) begin
          stage_rec[j].y[r].re = out_re[SAMPLE_W-1:0];
          stage_rec[j].y[r].im = out_im[SAMPLE_W-1:0];
          sat = sat || out_re[SAMPLE_W] || out_im[SAMPLE_W] ||
              in_re == SAMPLE_POS_RAIL || in_re == SAMPLE_NEG_RAIL ||
              in_im == SAMPLE_POS_RAIL || in_im == SAMPLE_NEG_RAIL;
        end
      end
      stage_rec[j].pos.sat = sat;
    end
  end

  // RE BUFFER
  // Two lanes written alternately take the two REs of a beat in one cycle.
  always_comb begin
    lane_push = '0;
    lane_in   = stage_rec;
    if (beat_valid_r) begin
      lane_push[wr_lane_r]  = 1'b1;
      lane_push[!wr_lane_r] = beat_two_r;
      lane_in[wr_lane_r]    = stage_rec[0];
      lane_in[!wr_lane_r]   = stage_rec[1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tbr_fifo #(
        .WIDTH($bits(re_rec_t)),
        .DEPTH(LANE_DEPTH)
    ) u_re_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(lane_push[lane]),
        .o_ready(lane_ready[lane]),
        .i_data (lane_in[lane]),
        .o_valid(lane_valid[lane]),
        .i_ready(lane_pop[lane]),
        .o_data (lane_out[lane]),
        .o_count(lane_count[lane])
    );
  end

  // A beat is taken only if its REs fit behind the fill and the staged REs
  assign fill = FILL_W'(lane_count[0]) + FILL_W'(lane_count[1]) +
      FILL_W'(beat_valid_r) + FILL_W'(beat_valid_r && beat_two_r);
  assign o_stage_room = fill <= FILL_W'(RE_DEPTH - LANES);

  assign o_rec_count = beat_valid_r ? (beat_two_r ? 2'd2 : 2'd1) : 2'd0;
  assign o_rec_carrier = beat_job_r.carrier;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_lane_r <= 1'b0;
    end else if (beat_valid_r && !beat_two_r) begin
      wr_lane_r <= !wr_lane_r;
    end
  end

  // OUTPUT
  // A group record is offered together with its first RE. The next RE waits
  // until both handshakes are done, so the two streams stay paired.
  assign head        = lane_out[rd_lane_r];
  assign head_valid  = lane_valid[rd_lane_r];
  assign head_first  = head_valid && head.pos.grp_first;
  assign o_re        = head;
  assign o_re_valid  = head_valid && !re_done_r;
  assign o_grp_valid = head_first && !grp_done_r;
  assign re_fire     = o_re_valid && i_re_ready;
  assign grp_fire    = o_grp_valid && i_grp_ready;
  assign advance     = head_first ? ((re_done_r || re_fire) && (grp_done_r || grp_fire)) : re_fire;
  assign grp_pop     = advance && head_first;

  always_comb begin
    lane_pop            = '0;
    lane_pop[rd_lane_r] = advance;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lane_r  <= 1'b0;
      re_done_r  <= 1'b0;
      grp_done_r <= 1'b0;
    end else begin
      if (advance) begin
        rd_lane_r <= !rd_lane_r;
      end
      re_done_r  <= head_first && !advance && (re_done_r || re_fire);
      grp_done_r <= head_first && !advance && (grp_done_r || grp_fire);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int CHK_FILL_W = $clog2(RE_DEPTH + 1);

  logic  [NUM_CARRIERS-1:0]               chk_open_r;  // job entered without its last RE
  logic  [NUM_CARRIERS-1:0]               chk_cut_r;  // aborted since its last RE entered
  logic                                   chk_enter_start;
  logic  [    RE_DEPTH-1:0]               chk_start_r;  // job start per buffered RE, oldest first
  logic  [    RE_DEPTH-1:0]               chk_start_nxt;
  logic  [  CHK_FILL_W-1:0]               chk_fill_r;
  logic  [  CHK_FILL_W-1:0]               chk_fill_nxt;
  logic  [NUM_CARRIERS-1:0][NUM_RE_W-1:0] chk_idx_r;
  logic  [NUM_CARRIERS-1:0]               chk_job_r;
  desc_t [NUM_CARRIERS-1:0]               chk_desc_r;
  logic  [    NUM_RE_W-1:0]               chk_expect;
  logic                                   chk_same_job;

  // Job starts, marked as the REs enter
  // An RE of carrier c that enters after an abort of c belongs to a later job
  // (a_abort_fence in tbr_ing), so the abort ends the job here even when its
  // last RE never came.
  always_comb begin
    chk_enter_start = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (beat_job_r.carrier == CAR_IDX_W'(c)) begin
        chk_enter_start = !chk_open_r[c] || chk_cut_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_open_r <= '0;
      chk_cut_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (beat_valid_r && beat_job_r.carrier == CAR_IDX_W'(c)) begin
          chk_open_r[c] <= !stage_rec[beat_two_r].pos.last;
          chk_cut_r[c]  <= 1'b0;
        end
        if (i_abort[c]) begin
          chk_cut_r[c] <= 1'b1;
        end
      end
    end
  end

  // Start flags in buffer order
  always_comb begin
    chk_start_nxt = chk_start_r;
    chk_fill_nxt  = chk_fill_r;
    if (advance) begin
      chk_start_nxt = chk_start_r >> 1;
      chk_fill_nxt  = chk_fill_r - 1'b1;
    end
    if (beat_valid_r) begin
      for (int i = 0; i < RE_DEPTH; i++) begin
        if (CHK_FILL_W'(i) == chk_fill_nxt) begin
          chk_start_nxt[i] = chk_enter_start;
        end
        if (CHK_FILL_W'(i) == chk_fill_nxt + 1'b1 && beat_two_r) begin
          chk_start_nxt[i] = 1'b0;
        end
      end
      chk_fill_nxt = chk_fill_nxt + CHK_FILL_W'(o_rec_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_start_r <= '0;
      chk_fill_r  <= '0;
    end else begin
      chk_start_r <= chk_start_nxt;
      chk_fill_r  <= chk_fill_nxt;
    end
  end

  // Index the RE at the head should have
  always_comb begin
    chk_expect   = '0;
    chk_same_job = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (o_re.job.carrier == CAR_IDX_W'(c) && !chk_start_r[0]) begin
        chk_expect   = chk_idx_r[c];
        chk_same_job = chk_job_r[c] == o_re.job.job && chk_desc_r[c] == o_re.job.desc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (re_fire) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (o_re.job.carrier == CAR_IDX_W'(c)) begin
          chk_idx_r[c]  <= chk_expect + 1'b1;
          chk_job_r[c]  <= o_re.job.job;
          chk_desc_r[c] <= o_re.job.desc;
        end
      end
    end
  end

  a_re_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_re_valid && !i_re_ready |=> o_re_valid && $stable(
      o_re
  ));
  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ));
  a_grp_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grp_valid |-> grp_valid);
  a_grp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_count <= GRP_CNT_W'(GRP_DEPTH));
  a_grp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_push |-> grp_ready);
  a_lane_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_push & ~lane_ready) == '0);
  a_buffer_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    CHK_FILL_W'(lane_count[0]) + CHK_FILL_W'(lane_count[1]) == chk_fill_r);
  a_re_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    re_fire |-> o_re.pos.sc == o_re.job.desc.first_sc + chk_expect && chk_same_job);
  a_re_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    re_fire |-> chk_expect < o_re.job.desc.num_re &&
    (o_re.pos.last == (chk_expect == o_re.job.desc.num_re - 1'b1)));
  a_erased_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    re_fire && o_re.pos.erased |-> o_re.y == '0 && !o_re.pos.sat && !o_re.pos.grp_first);
`endif

endmodule
