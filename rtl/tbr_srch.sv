// Search engine: four threads interleaved through a four-stage expansion loop.
module tbr_srch
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_CARRIERS-1:0] i_abort,

    // LOAD
    input  logic    i_load_valid,
    output logic    o_load_ready,
    input  search_t i_search,

    // RESULT
    output logic    o_result_valid,
    input  logic    i_result_ready,
    output result_t o_result
);

  localparam int TID_W = $clog2(THREADS);
  localparam int ENTRY_W = $bits(
      re_tag_t
  ) + CAP_W + USED_W + 1 + LEAF_CNT_W + LEAF_MAX * $bits(
      leaf_t
  );

  // The result buffer is kept in flops, so it stays within 4,096 bits.
  localparam int BUF_DEPTH = (4 * ENTRY_W <= 4096) ? 4 : 2;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);

  typedef enum logic [1:0] {
    MODE_NORMAL = 2'd0,
    MODE_GREEDY = 2'd1,
    MODE_HOLD   = 2'd2
  } mode_e;

  // Encoded as the head that tbr_list removes
  typedef enum logic [1:0] {
    NEXT_ROOT = 2'd0,
    NEXT_A    = 2'd1,
    NEXT_B    = 2'd2,
    NEXT_E    = 2'd3
  } next_e;

  typedef struct packed {
    logic                 busy;
    mode_e                mode;
    logic [TID_W-1:0]     tid;
    logic [ITER_W-1:0]    iter;       // expansions done
    next_e                next;
    logic                 cap_hit;
    logic                 fin;        // hand the previous search's leaves to the buffer
    logic [BUF_PTR_W-1:0] fin_entry;
  } ctl_t;

  // Least other head, for the pre-decision and the termination test
  typedef struct packed {
    logic                absent;
    logic [METRIC_W-1:0] approx;
    logic [TIE_W-1:0]    tie;
    logic [METRIC_W-1:0] diff;
    next_e               list;
  } other_t;

  typedef struct packed {
    re_tag_t               tag;
    logic [CAP_W-1:0]      cap;
    logic [USED_W-1:0]     used;
    logic                  cap_hit;
    logic [LEAF_CNT_W-1:0] count;
    leaf_t [LEAF_MAX-1:0]  leaves;
  } entry_t;

  // Records are read field by field, so many of their bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */

  // A carrier that is not built counts as aborted in every cycle.
  function automatic logic aborted(logic [CAR_IDX_W-1:0] carrier, logic [NUM_CARRIERS-1:0] abort);
    logic hit;
    hit = 1'b1;
    for (int car = 0; car < NUM_CARRIERS; car++) begin
      if (int'(carrier) == car) begin
        hit = abort[car];
      end
    end
    return hit;
  endfunction

  function automatic re_tag_t marked(re_tag_t tag, logic [NUM_CARRIERS-1:0] abort);
    re_tag_t out;
    out       = tag;
    out.stale = tag.stale || aborted(tag.carrier, abort);
    return out;
  endfunction

  function automatic logic precedes(logic absent_l, logic [METRIC_W-1:0] approx_l,
                                    logic [TIE_W-1:0] tie_l, logic absent_r,
                                    logic [METRIC_W-1:0] approx_r, logic [TIE_W-1:0] tie_r);
    return !absent_l && (absent_r || {approx_l, tie_l} < {approx_r, tie_r});
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // PENDING JOB AND JOB REGISTERS
  logic                                 pend_valid_r;
  job_rec_t                             pend_r;
  logic                                 pend_stale;
  job_rec_t [  THREADS-1:0]             job_r;

  // CONTEXT PIPELINE
  ctl_t                                 ctl1_r;
  ctl_t                                 ctl2_r;
  ctl_t                                 ctl3_r;
  ctl_t                                 ctl4_r;
  ctl_t                                 ctl1;
  ctl_t                                 ctl1_nxt;
  logic                                 inject;

  // Only some fields of these records are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  job_rec_t                             job1;
  job_rec_t                             job_next_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // LIST INTERFACE
  logic     [          1:0][CAND_W-1:0] head_a;
  logic     [          1:0][CAND_W-1:0] head_b;
  logic     [          1:0][CAND_W-1:0] head_e;
  logic     [ LEAF_MAX-1:0][NODE_W-1:0] fin_leaves;
  logic                                 list_full;
  logic     [ METRIC_W-1:0]             list_worst;
  logic                                 list_no_leaf;
  logic     [   LIST_E-1:0][CAND_W-1:0] child;
  logic     [ METRIC_W-1:0]             first_inc;
  logic                                 child_leaves;
  logic     [   CAND_W-1:0]             node4_flat;

  // Only some fields of these records are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t                                node4;
  /* verilator lint_on UNUSEDSIGNAL */

  // RESULT BUFFER
  entry_t   [BUF_DEPTH-1:0]             buf_r;
  logic     [BUF_DEPTH-1:0]             buf_resv_r;
  logic     [BUF_DEPTH-1:0]             buf_filled_r;
  logic     [BUF_PTR_W-1:0]             buf_wr_r;
  logic     [BUF_PTR_W-1:0]             buf_rd_r;

  // STAGE 1: START A PENDING JOB
  assign pend_stale = pend_r.tag.stale;
  assign inject     = !ctl1_r.busy && pend_valid_r && !pend_stale;
  assign job1       = ctl1_r.busy ? job_next_r : pend_r;

  always_comb begin
    ctl1 = ctl1_r;
    if (inject) begin
      ctl1.busy    = 1'b1;
      ctl1.mode    = MODE_NORMAL;
      ctl1.iter    = '0;
      ctl1.next    = NEXT_ROOT;
      ctl1.cap_hit = 1'b0;
    end
  end

  // STAGE 1: SELECT THE CURRENT BEST
  logic expand1;
  next_e sel1;
  cand_t node1;
  cand_t root1;
  cand_t a1;
  cand_t b1;
  cand_t e1;

  // Only the keys of the second heads are read.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t a2;
  cand_t b2;
  cand_t e2;
  /* verilator lint_on UNUSEDSIGNAL */
  other_t [2:0] other1;

  assign expand1 = ctl1.busy && (ctl1.mode != MODE_HOLD);

  // The node is selected by the context registers alone, which keeps the stale check of the
  // pending job off the slicing path. A started job takes the root either way, and an idle pass
  // is never written.
  assign sel1    = ctl1_r.busy ? ctl1_r.next : NEXT_ROOT;
  assign a1      = cand_t'(head_a[0]);
  assign a2      = cand_t'(head_a[1]);
  assign b1      = cand_t'(head_b[0]);
  assign b2      = cand_t'(head_b[1]);
  assign e1      = cand_t'(head_e[0]);
  assign e2      = cand_t'(head_e[1]);

  always_comb begin
    logic [LAYER_IDX_W-1:0] top_layer;
    top_layer    = LAYER_IDX_W'(job1.tag.layers - 1'b1);
    root1        = '0;
    root1.res_re = RES_W'(job1.y_hat[top_layer].re);
    root1.res_im = RES_W'(job1.y_hat[top_layer].im);

    unique case (sel1)
      NEXT_A:  node1 = a1;
      NEXT_B:  node1 = b1;
      NEXT_E:  node1 = e1;
      default: node1 = root1;
    endcase

    // Heads that can be next: the second of the selected list and the first of the others
    other1[0] = '{absent: a1.absent, approx: a1.approx, tie: a1.tie, diff: '0, list: NEXT_A};
    other1[1] = '{absent: b1.absent, approx: b1.approx, tie: b1.tie, diff: '0, list: NEXT_B};
    other1[2] = '{absent: e1.absent, approx: e1.approx, tie: e1.tie, diff: '0, list: NEXT_A};
    unique case (sel1)
      NEXT_A: begin
        other1[0] = '{
            absent: a2.absent,
            approx: a2.approx,
            tie: a2.tie,
            diff: '0,
            list: NEXT_A
        };
      end
      NEXT_B: begin
        other1[1] = '{
            absent: b2.absent,
            approx: b2.approx,
            tie: b2.tie,
            diff: '0,
            list: NEXT_B
        };
      end
      NEXT_E: begin
        other1[2] = '{
            absent: e2.absent,
            approx: e2.approx,
            tie: e2.tie,
            diff: '0,
            list: NEXT_B
        };
      end
      default: begin
        other1[0].absent = 1'b1;
        other1[1].absent = 1'b1;
        other1[2].absent = 1'b1;
      end
    endcase
    for (int idx = 0; idx < 3; idx++) begin
      other1[idx].diff = other1[idx].approx - node1.approx;
    end
  end

  // STAGE 2: LEAST OTHER HEAD
  other_t [2:0] other2_r;
  other_t       least2;
  other_t       least3_r;

  // Only some fields of these records are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  other_t       least4_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    least2 = other2_r[0];
    if (precedes(
            other2_r[1].absent,
            other2_r[1].approx,
            other2_r[1].tie,
            least2.absent,
            least2.approx,
            least2.tie
        )) begin
      least2 = other2_r[1];
    end
    if (precedes(
            other2_r[2].absent,
            other2_r[2].approx,
            other2_r[2].tie,
            least2.absent,
            least2.approx,
            least2.tie
        )) begin
      least2 = other2_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    other2_r <= other1;
    least3_r <= least2;
    least4_r <= least3_r;
  end

  // EXPANSION AND LISTS
  tbr_srch_expand u_expand (
      .i_clk         (i_clk),
      .i_s1_node     (node1),
      .i_s1_layers   (job1.tag.layers),
      .i_s1_qam      (job1.tag.qam),
      .i_s1_y_hat    (job1.y_hat),
      .i_s1_r_diag   (job1.r_diag),
      .i_s1_r_upper  (job1.r_upper),
      .i_s4_iter     (ctl4_r.iter),
      .o_s4_child    (child),
      .o_s4_first_inc(first_inc),
      .o_s4_leaves   (child_leaves),
      .o_s4_node     (node4_flat)
  );

  assign node4 = cand_t'(node4_flat);

  logic s4_write;
  logic s4_drop;

  tbr_list u_list (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s1_sel         ((ctl1_r.busy && ctl1_r.mode != MODE_HOLD) ? ctl1_r.next : NEXT_ROOT),
      .i_s1_clear       (!ctl1_r.busy),
      .o_s1_head_a      (head_a),
      .o_s1_head_b      (head_b),
      .o_s1_head_e      (head_e),
      .i_s3_list        (job_r[ctl3_r.tid].tag.list),
      .i_s3_fin         (ctl3_r.fin),
      .o_s3_leaves      (fin_leaves),
      .o_s4_full        (list_full),
      .o_s4_worst       (list_worst),
      .o_s4_no_leaf     (list_no_leaf),
      .i_s4_write       (s4_write),
      .i_s4_leaves      (child_leaves),
      .i_s4_parent_exact(node4.exact),
      .i_s4_child       (child),
      .i_s4_drop        (s4_drop)
  );

  // STAGE 4: PRE-DECISION AND TERMINATION
  re_tag_t              job4_tag_r;
  logic    [ CAP_W-1:0] job4_cap_r;
  logic                 expand4;
  logic                 stale4;
  logic                 first_ok;
  logic                 first_wins;
  next_e                next_pre;
  logic                 no_candidate;
  logic    [METRIC_W:0] leaf_gap;  // worst leaf less the parent metric
  logic                 first_beyond;
  logic                 leaf_full;
  logic                 leaf_stop;
  logic                 cap_reached;
  logic                 cap_stop;
  logic                 stop_early;  // stops whatever the first child is
  logic                 stop_late;  // stops if the first child is beyond the worst leaf
  logic                 want_retire;
  logic                 grant;
  logic                 retire;
  logic                 greedy_start;
  logic                 cap_hit4;
  logic    [USED_W-1:0] used4;

  // Stage 4 reads only the tag and cap, which are taken from the job registers a cycle early.
  always_ff @(posedge i_clk) begin
    job4_tag_r <= marked(job_r[ctl3_r.tid].tag, i_abort);
    job4_cap_r <= job_r[ctl3_r.tid].cap;
  end

  assign expand4 = ctl4_r.busy && (ctl4_r.mode != MODE_HOLD);
  assign stale4 = ctl4_r.busy && job4_tag_r.stale;
  assign first_ok = expand4 && !child_leaves;
  assign first_wins = first_ok && (least4_r.absent || first_inc < least4_r.diff);
  assign next_pre = first_wins ? NEXT_E : least4_r.list;
  assign no_candidate = least4_r.absent && !first_ok;
  assign cap_reached = ({1'b0, ctl4_r.iter} + 1'b1) >= (ITER_W + 1)'(job4_cap_r);
  assign grant = !buf_resv_r[buf_wr_r];
  assign used4 = USED_W'(ctl4_r.iter) + USED_W'(expand4);

  // The first increment arrives late from the error registers, so the gap from the parent to the
  // worst leaf is formed beside it and the increment meets a comparator alone.
  assign leaf_gap = {1'b0, list_worst} - {1'b0, node4.approx};
  assign first_beyond = leaf_gap[METRIC_W] || (first_inc >= leaf_gap[METRIC_W-1:0]);
  assign leaf_full = list_full && (least4_r.absent || least4_r.approx >= list_worst);
  assign leaf_stop = leaf_full && (!first_ok || first_beyond);

  // Stop decision
  always_comb begin
    stop_early = 1'b0;
    stop_late  = 1'b0;
    if (ctl4_r.busy) begin
      unique case (ctl4_r.mode)
        MODE_NORMAL: begin
          stop_early = no_candidate || (leaf_full && !first_ok)
                       || (cap_reached && !(list_no_leaf && !child_leaves));
          stop_late = leaf_full && first_ok;
        end
        MODE_GREEDY: stop_early = child_leaves;
        default:     stop_early = 1'b1;
      endcase
    end
  end

  assign want_retire = stop_early || (stop_late && first_beyond);
  assign cap_stop     = ctl4_r.busy && (ctl4_r.mode == MODE_NORMAL) && !no_candidate && !leaf_stop
                        && cap_reached;
  assign cap_hit4 = ctl4_r.cap_hit || cap_stop;
  assign greedy_start = cap_stop && list_no_leaf && !child_leaves;
  assign retire = want_retire && grant && !stale4;

  // Read by the testbench only, which counts the passes lost to a full result buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  assign result_wait = want_retire && !grant && !stale4;
  assign s4_drop = stale4;
  assign s4_write = expand4 && !stale4;

  always_comb begin
    ctl1_nxt         = ctl4_r;
    ctl1_nxt.iter    = ctl4_r.iter + ITER_W'(expand4);
    ctl1_nxt.fin     = 1'b0;
    ctl1_nxt.cap_hit = cap_hit4;
    if (expand4) begin
      ctl1_nxt.next = (ctl4_r.mode == MODE_GREEDY) ? NEXT_E : next_pre;
    end
    if (stale4) begin
      ctl1_nxt.busy = 1'b0;
      ctl1_nxt.mode = MODE_NORMAL;
    end else if (retire) begin
      ctl1_nxt.busy      = 1'b0;
      ctl1_nxt.mode      = MODE_NORMAL;
      ctl1_nxt.fin       = 1'b1;
      ctl1_nxt.fin_entry = buf_wr_r;
    end else if (want_retire) begin
      ctl1_nxt.mode = MODE_HOLD;
    end else if (greedy_start) begin
      ctl1_nxt.mode = MODE_GREEDY;
    end
  end

  // CONTEXT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl1_r <= '{tid: TID_W'(0), mode: MODE_NORMAL, next: NEXT_ROOT, default: '0};
      ctl2_r <= '{tid: TID_W'(3), mode: MODE_NORMAL, next: NEXT_ROOT, default: '0};
      ctl3_r <= '{tid: TID_W'(2), mode: MODE_NORMAL, next: NEXT_ROOT, default: '0};
      ctl4_r <= '{tid: TID_W'(1), mode: MODE_NORMAL, next: NEXT_ROOT, default: '0};
    end else begin
      ctl2_r <= ctl1;
      ctl3_r <= ctl2_r;
      ctl4_r <= ctl3_r;
      ctl1_r <= ctl1_nxt;
    end
  end

  // PENDING REGISTER
  logic any_idle;
  logic ready_early;
  logic ready_late;

  // A job can be taken in the cycle the pending one starts, when another context is free. The
  // first child's leaf test is the latest term of the stop decision, so it enters last.
  assign any_idle = (!ctl1_r.busy && !inject) || !ctl2_r.busy || !ctl3_r.busy || !ctl4_r.busy;
  assign ready_early = any_idle || stale4 || (grant && stop_early);
  assign ready_late = grant && stop_late;
  assign o_load_ready = i_rst_n && (!pend_valid_r || inject)
                        && (ready_early || (ready_late && first_beyond));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (i_load_valid && o_load_ready) begin
      pend_valid_r <= 1'b1;
    end else if (inject || (pend_valid_r && pend_stale)) begin
      pend_valid_r <= 1'b0;
    end
  end

  // The job of a thread that goes on is read one cycle early, and a loaded job has its
  // diagonal clamped to one LSB, which keeps the job select and the clamp off the slicing path.
  always_ff @(posedge i_clk) begin
    job_next_r     <= job_r[ctl4_r.tid];
    job_next_r.tag <= marked(job_r[ctl4_r.tid].tag, i_abort);
  end

  // The job is taken whenever the pending register is free or starts, and marked valid only on
  // an accepted load. This keeps the stop decision of stage 4 off the enable of the whole record.
  always_ff @(posedge i_clk) begin
    pend_r.tag.stale <= pend_r.tag.stale || aborted(pend_r.tag.carrier, i_abort);
    if (i_load_valid && (!pend_valid_r || inject)) begin
      pend_r.tag   <= marked(i_search.tag, i_abort);
      pend_r.cap   <= i_search.cap;
      pend_r.y_hat <= i_search.y_hat;
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        pend_r.r_diag[layer] <= i_search.r_diag[layer];
        if ($signed(i_search.r_diag[layer]) <= 0) begin
          pend_r.r_diag[layer] <= LAT_W'(1);
        end
      end
      for (int row = 0; row < MAX_LAYERS; row++) begin
        for (int col = row + 1; col < MAX_LAYERS; col++) begin
          pend_r.r_upper[upper_index(row, col)] <= i_search.r_off[row][col];
        end
      end
    end

    // Every thread's job
    for (int thread = 0; thread < THREADS; thread++) begin
      job_r[thread].tag.stale <= job_r[thread].tag.stale ||
          aborted(job_r[thread].tag.carrier, i_abort);
    end
    if (inject) begin
      job_r[ctl1_r.tid]     <= pend_r;
      job_r[ctl1_r.tid].tag <= marked(pend_r.tag, i_abort);
    end
  end

  // RESULT BUFFER
  logic                   pop;
  logic  [LEAF_CNT_W-1:0] present;
  logic  [LEAF_CNT_W-1:0] fin_count;
  leaf_t [  LEAF_MAX-1:0] fin_out;

  assign pop            = o_result_valid && i_result_ready;
  assign o_result_valid = i_rst_n && buf_resv_r[buf_rd_r] && buf_filled_r[buf_rd_r];

  always_comb begin
    entry_t head;
    head             = buf_r[buf_rd_r];
    o_result         = '0;
    o_result.tag     = head.tag;
    o_result.count   = head.count;
    o_result.leaves  = head.leaves;
    o_result.cap_hit = head.cap_hit;
    o_result.used    = head.used;
    o_result.cap     = head.cap;
  end

  // The leaf list is sorted with absent leaves last, so a leaf is kept when it is present and
  // within the job's list length. The count is only stored, which keeps it off the leaf write.
  always_comb begin
    logic [LIST_W-1:0] list_len;
    list_len = buf_r[ctl3_r.fin_entry].tag.list;
    present  = '0;
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      present = present + LEAF_CNT_W'(!fin_leaves[idx][NODE_W-1]);
    end
    fin_count = (LIST_W'(present) > list_len) ? LEAF_CNT_W'(list_len) : present;
    for (int idx = 0; idx < LEAF_MAX; idx++) begin

      // Only some fields of these records are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      node_t leaf;
      /* verilator lint_on UNUSEDSIGNAL */
      leaf = node_t'(fin_leaves[idx]);
      fin_out[idx] = '0;
      if (!leaf.absent && LIST_W'(idx) < list_len) begin
        fin_out[idx].path   = leaf.path;
        fin_out[idx].approx = leaf.approx;
        fin_out[idx].exact  = leaf.exact;
        fin_out[idx].tie    = leaf.tie;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_resv_r   <= '0;
      buf_filled_r <= '0;
      buf_wr_r     <= '0;
      buf_rd_r     <= '0;
    end else begin
      if (retire) begin
        buf_resv_r[buf_wr_r] <= 1'b1;
        buf_wr_r             <= buf_wr_r + 1'b1;
      end
      if (ctl3_r.fin) begin
        buf_filled_r[ctl3_r.fin_entry] <= 1'b1;
      end
      if (pop) begin
        buf_resv_r[buf_rd_r]   <= 1'b0;
        buf_filled_r[buf_rd_r] <= 1'b0;
        buf_rd_r               <= buf_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < BUF_DEPTH; entry++) begin
      buf_r[entry].tag.stale <= buf_r[entry].tag.stale ||
          aborted(buf_r[entry].tag.carrier, i_abort);
    end
    if (retire) begin
      buf_r[buf_wr_r].tag     <= marked(job4_tag_r, i_abort);
      buf_r[buf_wr_r].cap     <= job4_cap_r;
      buf_r[buf_wr_r].used    <= used4;
      buf_r[buf_wr_r].cap_hit <= cap_hit4;
    end
    if (ctl3_r.fin) begin
      buf_r[ctl3_r.fin_entry].count  <= fin_count;
      buf_r[ctl3_r.fin_entry].leaves <= fin_out;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic    least_ok;
  result_t result_fixed;  // the stale flag can rise while the result waits

  // Only some fields of these records are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t least_head;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    least_head = a1;
    if (precedes(
            b1.absent, b1.approx, b1.tie, least_head.absent, least_head.approx, least_head.tie
        )) begin
      least_head = b1;
    end
    if (precedes(
            e1.absent, e1.approx, e1.tie, least_head.absent, least_head.approx, least_head.tie
        )) begin
      least_head = e1;
    end
    least_ok = !node1.absent && (node1.approx == least_head.approx) && (node1.tie == least_head.tie);
  end

  always_comb begin
    result_fixed           = o_result;
    result_fixed.tag.stale = 1'b0;
  end

  a_predecision_is_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expand1 && (ctl1.mode == MODE_NORMAL) && (ctl1.next != NEXT_ROOT) |-> least_ok);
  a_greedy_node_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expand1 |-> !node1.absent);
  a_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expand4 |-> ({1'b0, ctl4_r.iter} + 1'b1) <= (ITER_W + 1)'(job4_cap_r)
                 + (ITER_W + 1)'({job4_tag_r.layers, 1'b0}));
  a_no_idle_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid_r && !pend_stale |-> ctl1.busy);
  a_fin_filled_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctl3_r.fin |-> buf_resv_r[ctl3_r.fin_entry] && !buf_filled_r[ctl3_r.fin_entry]);
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      result_fixed
  ));
  a_result_stays_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready && o_result.tag.stale |=> o_result.tag.stale);
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_search
  ));
`endif

endmodule
