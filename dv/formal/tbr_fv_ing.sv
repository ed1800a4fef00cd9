module tbr_fv_ing
  import tbr_pkg::*;
#(
    parameter int MAX_FORMAL_RE = 1,  // num_re of every queued entry, 3 at most
    parameter int READY_BOUND   = 24
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_s_tvalid,
    input logic  [      AXIS_W-1:0] i_s_tdata,
    input logic                     i_s_tlast,
    input logic  [   IN_USER_W-1:0] i_s_tuser,
    input logic  [NUM_CARRIERS-1:0] i_push,
    input desc_t                    i_push_desc,
    input logic  [NUM_CARRIERS-1:0] i_abort
);

  localparam int STALL_W = $clog2(READY_BOUND + 1);

  logic                          s_tready;
  desc_view_t [NUM_CARRIERS-1:0] desc_view;
  logic       [NUM_CARRIERS-1:0] desc_pop;
  logic       [NUM_CARRIERS-1:0] abort_done;
  logic       [NUM_CARRIERS-1:0] framing_inc;
  logic                          block_framing_inc;
  logic                          grp_valid;
  grp_rec_t                      grp;
  logic                          re_valid;
  re_rec_t                       re;
  logic       [             1:0] rec_count;
  logic       [   CAR_IDX_W-1:0] rec_carrier;

  tbr_ing u_ing (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_tvalid         (i_s_tvalid),
      .o_s_tready         (s_tready),
      .i_s_tdata          (i_s_tdata),
      .i_s_tlast          (i_s_tlast),
      .i_s_tuser          (i_s_tuser),
      .i_desc_view        (desc_view),
      .o_desc_pop         (desc_pop),
      .i_abort            (i_abort),
      .o_abort_done       (abort_done),
      .o_framing_inc      (framing_inc),
      .o_block_framing_inc(block_framing_inc),
      .o_grp_valid        (grp_valid),
      .i_grp_ready        (1'b1),
      .o_grp              (grp),
      .o_re_valid         (re_valid),
      .i_re_ready         (1'b1),
      .o_re               (re),
      .o_rec_count        (rec_count),
      .o_rec_carrier      (rec_carrier)
  );

  // DESCRIPTOR QUEUE MODEL
  // Stands in for the tbr_cmd queue, whose order is proved on its own. Pushed
  // entries are short, so a close-out ends quickly.
  localparam int QCOUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int QIDX_W = $clog2(DESC_DEPTH);

  desc_t [NUM_CARRIERS-1:0][DESC_DEPTH-1:0] entry_r;
  logic  [NUM_CARRIERS-1:0][  QCOUNT_W-1:0] count_r;
  logic  [NUM_CARRIERS-1:0]                 job_r;
  logic  [NUM_CARRIERS-1:0]                 push;
  logic                                     push_ok;
  logic                                     pop_ok;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_queue
    logic [QIDX_W-1:0] write_index;

    assign push[c] = i_push[c] && !i_abort[c] && count_r[c] != QCOUNT_W'(DESC_DEPTH);
    assign write_index = QIDX_W'(count_r[c] - QCOUNT_W'(desc_pop[c]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
        job_r[c]   <= 1'b0;
      end else begin
        if (i_abort[c]) begin
          count_r[c] <= '0;
        end else begin
          count_r[c] <= count_r[c] + QCOUNT_W'(push[c]) - QCOUNT_W'(desc_pop[c]);
        end
        if (desc_pop[c]) begin
          job_r[c] <= !job_r[c];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (push[c] && write_index == QIDX_W'(i)) begin
          entry_r[c][i] <= i_push_desc;
        end else if (desc_pop[c] && i < DESC_DEPTH - 1) begin
          entry_r[c][i] <= entry_r[c][i+1];
        end
      end
    end

    always_comb begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        desc_view[c].valid[i] = count_r[c] > QCOUNT_W'(i);
      end
      desc_view[c].entry = entry_r[c];
      desc_view[c].job   = job_r[c];
    end
  end

  // Only what tbr_cmd accepts: the group divides num_re. For num_re up to 3
  // that leaves a group of 1 or of num_re.
  assign push_ok = i_push_desc.num_re != '0 && i_push_desc.num_re <= NUM_RE_W'(MAX_FORMAL_RE) &&
      (i_push_desc.group == GROUP_W'(1) || NUM_RE_W'(i_push_desc.group) == i_push_desc.num_re);

  always_comb begin
    pop_ok = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (desc_pop[c] && !desc_view[c].valid[0]) begin
        pop_ok = 1'b0;
      end
    end
  end

  // ABORT FENCE
  // A carrier is cut from its abort until an entry is popped for a header
  // accepted after the abort. An RE of a cut carrier entering the RE buffer
  // would belong to a job begun at or before the abort. The pop is a cycle
  // behind its claim, so a header accepted in the claim's cycle still counts.
  logic [NUM_CARRIERS-1:0] cut_r;
  logic [NUM_CARRIERS-1:0] header_r;  // header accepted since the abort

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_fence
    logic header;

    assign header = i_s_tvalid && s_tready && beat_kind_e'(i_s_tuser[1:0]) == BEAT_HEADER &&
        i_s_tdata[CAR_IDX_W-1:0] == CAR_IDX_W'(c);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cut_r[c]    <= 1'b0;
        header_r[c] <= 1'b0;
      end else if (i_abort[c]) begin
        cut_r[c]    <= 1'b1;
        header_r[c] <= 1'b0;
      end else begin
        if (header) begin
          header_r[c] <= 1'b1;
        end
        if (desc_pop[c] && header_r[c]) begin
          cut_r[c] <= 1'b0;
        end
      end
    end
  end

  // STALL COUNT
  logic [STALL_W-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || s_tready) begin
      stall_r <= '0;
    end else if (stall_r != STALL_W'(READY_BOUND)) begin
      stall_r <= stall_r + 1'b1;
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_push :
  assume property (@(posedge i_clk) i_push == '0 || push_ok);

  a_ing_ready :
  assert property (@(posedge i_clk) !i_rst_n || stall_r < STALL_W'(READY_BOUND));
  a_ing_pop_valid :
  assert property (@(posedge i_clk) !i_rst_n || pop_ok);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_fence_formal
    a_ing_abort_fence :
    assert property (@(posedge i_clk)
      !i_rst_n || rec_count == '0 || rec_carrier != CAR_IDX_W'(c) || !cut_r[c]);
  end
`else
  m_push :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_push != '0 |-> push_ok);

  a_ing_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !s_tready |-> ##[1:READY_BOUND-1] s_tready);
  a_ing_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |desc_pop |-> pop_ok);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_fence_sva
    a_ing_abort_fence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_count != '0 && rec_carrier == CAR_IDX_W'(c) |-> !cut_r[c]);
  end
`endif

endmodule
