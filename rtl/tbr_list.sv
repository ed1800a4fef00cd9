// Candidate lists A, B and E and the leaf list of the four threads, with their merges.
module tbr_list
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // STAGE 1
    input  logic [1:0]             i_s1_sel,     // head removed: 0 none, 1 A, 2 B, 3 E
    input  logic                   i_s1_clear,   // drop A, B and candidate E
    output logic [1:0][CAND_W-1:0] o_s1_head_a,
    output logic [1:0][CAND_W-1:0] o_s1_head_b,
    output logic [1:0][CAND_W-1:0] o_s1_head_e,

    // STAGE 3
    input  logic [  LIST_W-1:0]             i_s3_list,
    input  logic                            i_s3_fin,    // leaf list leaves for the result buffer
    output logic [LEAF_MAX-1:0][NODE_W-1:0] o_s3_leaves,

    // STAGE 4
    output logic o_s4_full,  // list leaves held before this expansion
    output logic [METRIC_W-1:0] o_s4_worst,
    output logic o_s4_no_leaf,
    input logic i_s4_write,
    input logic i_s4_leaves,  // the children are leaves
    input logic [METRIC_W-1:0] i_s4_parent_exact,
    input logic [LIST_E-1:0][CAND_W-1:0] i_s4_child,  // exact field holds the increment
    input logic i_s4_drop
);

  localparam int LIVE = LIST_AB + 2;
  localparam int NET = (LIVE <= 8) ? 8 : 16;
  localparam int NET_LEVELS = $clog2(NET);
  localparam int COLUMN = LEAF_MAX / LIST_E;  // leaves per column of the insertion
  localparam int DROP_SPAN = 2;  // list entries per copy of the stage 4 drop flag
  localparam int DROP_COPIES = (LIST_AB + DROP_SPAN - 1) / DROP_SPAN;
  localparam int LIST_A = 0;
  localparam int LIST_B = 1;
  localparam logic [1:0] SEL_A = 2'd1;
  localparam logic [1:0] SEL_B = 2'd2;
  localparam logic [1:0] SEL_E = 2'd3;
  localparam logic [1:0] OP_KEEP = 2'd0;
  localparam logic [1:0] OP_SWAP = 2'd1;
  localparam logic [1:0] OP_COMPARE = 2'd2;
  localparam int KIND_MIXED = -1;
  localparam int KIND_PAD = -2;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  // A and B merges as a bitonic network of NET records: the list ascending, padding, and the two
  // new entries descending. Each position is followed through the levels as a known list entry,
  // padding, or a mix, so that only the compare-exchanges that depend on the data are built and
  // only positions that are not padding are registered. Bit 2 of a position is its padding flag
  // after the level, bits 1:0 the operation of the pair it leads in that level.
  function automatic logic [NET-1:0][2:0] ab_plan(int level);
    int                  kind [NET];
    int                  held;
    logic [NET-1:0][2:0] plan;
    for (int pos = 0; pos < NET; pos++) begin
      kind[pos] = (pos < LIST_AB) ? pos : ((pos >= NET - 2) ? KIND_MIXED : KIND_PAD);
    end
    plan = '0;
    for (int lvl = 1; lvl <= level; lvl++) begin
      plan = '0;
      for (int pos = 0; pos < NET; pos++) begin
        if ((pos / (NET >> lvl)) % 2 == 0) begin
          if (kind[pos+(NET>>lvl)] == KIND_PAD) begin
            plan[pos][1:0] = OP_KEEP;
          end else if (kind[pos] == KIND_PAD || (kind[pos] >= 0 && kind[pos+(NET>>lvl)] >= 0)) begin
            if (kind[pos] == KIND_PAD || kind[pos] > kind[pos+(NET>>lvl)]) begin
              plan[pos][1:0]       = OP_SWAP;
              held                 = kind[pos];
              kind[pos]            = kind[pos+(NET>>lvl)];
              kind[pos+(NET>>lvl)] = held;
            end else begin
              plan[pos][1:0] = OP_KEEP;
            end
          end else begin
            plan[pos][1:0]       = OP_COMPARE;
            kind[pos]            = KIND_MIXED;
            kind[pos+(NET>>lvl)] = KIND_MIXED;
          end
        end
      end
    end
    for (int pos = 0; pos < NET; pos++) begin
      plan[pos][2] = (kind[pos] == KIND_PAD);
    end
    return plan;
  endfunction

  function automatic logic [NET-1:0][1:0] ab_ops(int level);
    logic [NET-1:0][2:0] plan;
    logic [NET-1:0][1:0] ops;
    plan = ab_plan(level);
    for (int pos = 0; pos < NET; pos++) begin
      ops[pos] = plan[pos][1:0];
    end
    return ops;
  endfunction

  function automatic logic ab_pad(int level, int pos);
    logic [NET-1:0][2:0] plan;
    plan = ab_plan(level);
    return plan[pos][2];
  endfunction

  // Register slot of a position that is not padding
  function automatic int ab_slot(int level, int pos);
    logic [NET-1:0][2:0] plan;
    int                  slot;
    plan = ab_plan(level);
    slot = 0;
    for (int idx = 0; idx < pos; idx++) begin
      slot = slot + int'(!plan[idx][2]);
    end
    return slot;
  endfunction

  function automatic logic ahead_of(logic [KEY_W-1:0] lhs, logic [KEY_W-1:0] rhs);
    return !lhs[KEY_W-1] && (rhs[KEY_W-1] || lhs[KEY_W-2:0] < rhs[KEY_W-2:0]);
  endfunction

  function automatic logic [METRIC_W-1:0] sat_add(logic [METRIC_W-1:0] lhs,
                                                  logic [METRIC_W-1:0] rhs);
    logic [METRIC_W:0] sum;
    sum = {1'b0, lhs} + {1'b0, rhs};
    return sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
  endfunction

  // The depth and residual are dropped from a leaf.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_t to_node(cand_t rec);
    node_t out;
    out.absent = rec.absent;
    out.approx = rec.approx;
    out.tie    = rec.tie;
    out.exact  = rec.exact;
    out.path   = rec.path;
    return out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE REGISTERS
  // A and B are held per list in g_ab.
  cand_t [  LIST_E-1:0] s1_e_r;
  logic                 s1_e_leaves_r;
  logic  [METRIC_W-1:0] s1_e_exact_r;
  node_t [LEAF_MAX-1:0] s1_leaf_r;

  logic  [         1:0] s2_drop_r;  // by list, drop the head of the merge
  logic  [         1:0] s3_drop_r;
  logic                 s2_clear_r;
  logic                 s3_clear_r;
  logic                 s4_clear_r;
  node_t [LEAF_MAX-1:0] s2_leaf_r;
  node_t [LEAF_MAX-1:0] s3_leaf_r;
  node_t [LEAF_MAX-1:0] s4_leaf_r;
  logic                 s4_worst_absent_r;
  logic  [METRIC_W-1:0] s4_worst_approx_r;

  // STAGE 1: E WITH EXACT METRICS
  cand_t [  LIST_E-1:0] e_full;
  cand_t [         1:0] e_cand;
  cand_t [  LIST_E-1:0] e_new;
  node_t [  LIST_E-1:0] e_leaf;

  always_comb begin
    for (int idx = 0; idx < LIST_E; idx++) begin
      e_full[idx]        = s1_e_r[idx];
      e_full[idx].exact  = sat_add(s1_e_exact_r, s1_e_r[idx].exact);
      e_new[idx]         = e_full[idx];
      e_new[idx].absent  = s1_e_r[idx].absent || s1_e_leaves_r;
      e_leaf[idx]        = to_node(e_full[idx]);
      e_leaf[idx].absent = s1_e_r[idx].absent || !s1_e_leaves_r;
    end
    for (int idx = 0; idx < 2; idx++) begin
      e_cand[idx]        = e_new[idx];
      e_cand[idx].absent = e_new[idx].absent || i_s1_clear;
    end
  end

  assign o_s1_head_a = {g_ab[LIST_A].s1_r[1], g_ab[LIST_A].s1_r[0]};
  assign o_s1_head_b = {g_ab[LIST_B].s1_r[1], g_ab[LIST_B].s1_r[0]};
  assign o_s1_head_e = {e_cand[1], e_cand[0]};

  // A AND B MERGES
  // The selected head is the least record of its merge, so it is removed after the last level
  // by taking the merge from its second entry. A head from E is E1, which goes to A.
  logic [1:0][DROP_COPIES-1:0] s4_drop_r;  // by list and slice of the list

  always_ff @(posedge i_clk) begin
    s2_drop_r[LIST_A] <= (i_s1_sel == SEL_A) || (i_s1_sel == SEL_E);
    s2_drop_r[LIST_B] <= (i_s1_sel == SEL_B);
    s2_clear_r        <= i_s1_clear || !i_rst_n;
    s3_drop_r         <= s2_drop_r;
    s3_clear_r        <= s2_clear_r || !i_rst_n;
    s4_clear_r        <= s3_clear_r || !i_rst_n;
  end

  // The small build merges without padding.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t pad_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pad_cand = '{absent: 1'b1, default: '0};

  for (genvar list = 0; list < 2; list++) begin : g_ab
    cand_t [LIST_AB-1:0] s1_r;
    cand_t [   LIVE-1:0] s2_r;
    cand_t [   LIVE-1:0] s3_r;
    cand_t [   LIVE-1:0] s4_r;
    cand_t [LIST_AB-1:0] done;
    cand_t [    NET-1:0] in1;
    cand_t [    NET-1:0] in2;
    cand_t [    NET-1:0] in3;
    cand_t [    NET-1:0] in4;
    cand_t [    NET-1:0] out4;

    // Padding positions of the level outputs are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    cand_t [    NET-1:0] out1;
    cand_t [    NET-1:0] out2;
    cand_t [    NET-1:0] out3;
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 1: A takes E1 and E3, B takes E2 and E4
    for (genvar pos = 0; pos < NET; pos++) begin : g_in1
      if (pos < LIST_AB) begin : g_list
        assign in1[pos] = s1_r[pos];
      end else if (pos == NET - 1) begin : g_first
        assign in1[pos] = e_new[list];
      end else if (pos == NET - 2) begin : g_second
        assign in1[pos] = e_new[list+2];
      end else begin : g_pad
        assign in1[pos] = pad_cand;
      end
    end

    tbr_list_level #(
        .N    (NET),
        .W    (CAND_W),
        .KEY_W(KEY_W),
        .DIST (NET / 2),
        .OPS  (ab_ops(1))
    ) u_lvl1 (
        .i_rec(in1),
        .o_rec(out1)
    );

    // Stages 2 to 4 hold the positions that are not padding.
    cand_t [LIVE-1:0] live1;
    cand_t [LIVE-1:0] live2;
    cand_t [LIVE-1:0] live3;

    for (genvar pos = 0; pos < NET; pos++) begin : g_pos
      if (ab_pad(1, pos)) begin : g_pad2
        assign in2[pos] = pad_cand;
      end else begin : g_live2
        localparam int SLOT = ab_slot(1, pos);
        assign live1[SLOT] = out1[pos];
        assign in2[pos]    = s2_r[SLOT];
      end

      if (ab_pad(2, pos)) begin : g_pad3
        assign in3[pos] = pad_cand;
      end else begin : g_live3
        localparam int SLOT = ab_slot(2, pos);
        assign live2[SLOT] = out2[pos];
        assign in3[pos]    = s3_r[SLOT];
      end

      if (ab_pad(3, pos)) begin : g_pad4
        assign in4[pos] = pad_cand;
      end else begin : g_live4
        localparam int SLOT = ab_slot(3, pos);
        assign live3[SLOT] = out3[pos];
        assign in4[pos]    = s4_r[SLOT];
      end
    end

    always_ff @(posedge i_clk) begin
      s2_r <= live1;
      s3_r <= live2;
      s4_r <= live3;
      if (!i_rst_n) begin
        for (int idx = 0; idx < LIVE; idx++) begin
          s2_r[idx].absent <= 1'b1;
          s3_r[idx].absent <= 1'b1;
          s4_r[idx].absent <= 1'b1;
        end
      end
    end

    tbr_list_level #(
        .N    (NET),
        .W    (CAND_W),
        .KEY_W(KEY_W),
        .DIST (NET / 4),
        .OPS  (ab_ops(2))
    ) u_lvl2 (
        .i_rec(in2),
        .o_rec(out2)
    );

    tbr_list_level #(
        .N    (NET),
        .W    (CAND_W),
        .KEY_W(KEY_W),
        .DIST (NET / 8),
        .OPS  (ab_ops(3))
    ) u_lvl3 (
        .i_rec(in3),
        .o_rec(out3)
    );

    if (NET_LEVELS > 3) begin : g_lvl4
      tbr_list_level #(
          .N    (NET),
          .W    (CAND_W),
          .KEY_W(KEY_W),
          .DIST (NET / 16),
          .OPS  (ab_ops(4))
      ) u_lvl4 (
          .i_rec(in4),
          .o_rec(out4)
      );
    end else begin : g_done
      assign out4 = in4;
    end

    // The drop flag selects on every bit of the list, and ABC does not buffer a flop output.
    // Each slice of DROP_SPAN entries therefore has its own copy, which keep stops Yosys from
    // merging.
    for (genvar copy = 0; copy < DROP_COPIES; copy++) begin : g_drop
      (* keep *)
      always_ff @(posedge i_clk) begin
        s4_drop_r[list][copy] <= s3_drop_r[list];
      end
    end

    // Stage 4: drop the selected head, or every entry when the context starts a job or is idle
    always_comb begin
      for (int idx = 0; idx < LIST_AB; idx++) begin
        done[idx] = s4_drop_r[list][idx/DROP_SPAN] ? out4[idx+1] : out4[idx];
        if (s4_clear_r) begin
          done[idx].absent = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      s1_r <= done;
      if (!i_rst_n) begin
        for (int idx = 0; idx < LIST_AB; idx++) begin
          s1_r[idx].absent <= 1'b1;
        end
      end
    end
  end

  // LEAF MERGE, STAGE 1: COLUMN INSERTION
  // The bitonic leaf merge keeps the lesser of leaf LEAF_MAX-1-n and new leaf n and then runs
  // its half-cleaners. The levels down to a distance of LIST_E only ever move new leaf n within
  // the column of leaves LIST_E apart that ends at leaf LEAF_MAX-1-n, so they are evaluated at once
  // by comparing the new leaf with every leaf of its column. Both inputs are sorted, which makes
  // these comparisons decide every compare-exchange of those levels.
  node_t [LEAF_MAX-1:0] leaf_ins;

  always_comb begin
    for (int col = 0; col < LIST_E; col++) begin
      node_t              add;
      logic  [COLUMN-1:0] ahead;
      add = e_leaf[LIST_E-1-col];
      for (int row = 0; row < COLUMN; row++) begin
        ahead[row] = ahead_of(add[NODE_W-1-:KEY_W], s1_leaf_r[col+LIST_E*row][NODE_W-1-:KEY_W]);
      end
      leaf_ins[col] = ahead[0] ? add : s1_leaf_r[col];
      for (int row = 1; row < COLUMN; row++) begin
        if (ahead[row-1]) begin
          leaf_ins[col+LIST_E*row] = s1_leaf_r[col+LIST_E*(row-1)];
        end else if (ahead[row]) begin
          leaf_ins[col+LIST_E*row] = add;
        end else begin
          leaf_ins[col+LIST_E*row] = s1_leaf_r[col+LIST_E*row];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s2_leaf_r <= leaf_ins;
    if (!i_rst_n) begin
      for (int idx = 0; idx < LEAF_MAX; idx++) begin
        s2_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  // LEAF MERGE, STAGES 2 AND 3
  node_t [LEAF_MAX-1:0] leaf_lvl2;
  node_t [LEAF_MAX-1:0] leaf_done;
  logic                 worst_absent;
  logic  [METRIC_W-1:0] worst_approx;

  tbr_list_level #(
      .N    (LEAF_MAX),
      .W    (NODE_W),
      .KEY_W(KEY_W),
      .DIST (LIST_E / 2)
  ) u_leaf_lvl2 (
      .i_rec(s2_leaf_r),
      .o_rec(leaf_lvl2)
  );

  always_ff @(posedge i_clk) begin
    s3_leaf_r <= leaf_lvl2;
    if (!i_rst_n) begin
      for (int idx = 0; idx < LEAF_MAX; idx++) begin
        s3_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  tbr_list_level #(
      .N    (LEAF_MAX),
      .W    (NODE_W),
      .KEY_W(KEY_W),
      .DIST (LIST_E / 4)
  ) u_leaf_lvl3 (
      .i_rec(s3_leaf_r),
      .o_rec(leaf_done)
  );

  assign o_s3_leaves = leaf_done;

  always_comb begin
    worst_absent = leaf_done[LEAF_MAX-1].absent;
    worst_approx = leaf_done[LEAF_MAX-1].approx;
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      if (i_s3_list == LIST_W'(idx + 1)) begin
        worst_absent = leaf_done[idx].absent;
        worst_approx = leaf_done[idx].approx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s4_worst_approx_r <= worst_approx;
    s4_worst_absent_r <= worst_absent || i_s3_fin || !i_rst_n;
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      s4_leaf_r[idx] <= leaf_done[idx];
      if (i_s3_fin || !i_rst_n) begin
        s4_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  // STAGE 4
  assign o_s4_full    = !s4_worst_absent_r;
  assign o_s4_worst   = s4_worst_approx_r;
  assign o_s4_no_leaf = s4_leaf_r[0].absent;

  // Only the absent flags are control state, and the data of an absent record is never used.
  always_ff @(posedge i_clk) begin
    s1_e_exact_r  <= i_s4_parent_exact;
    s1_e_leaves_r <= i_s4_leaves;
    s1_e_r        <= i_s4_child;
    s1_leaf_r     <= s4_leaf_r;
    for (int idx = 0; idx < LIST_E; idx++) begin
      if (!i_s4_write || i_s4_drop || !i_rst_n) begin
        s1_e_r[idx].absent <= 1'b1;
      end
    end
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      if (i_s4_drop || !i_rst_n) begin
        s1_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic cand_sorted(cand_t [LIST_AB-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int idx = 0; idx + 1 < LIST_AB; idx++) begin
      if (ahead_of(list[idx+1][CAND_W-1-:KEY_W], list[idx][CAND_W-1-:KEY_W])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic node_sorted(node_t [LEAF_MAX-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int idx = 0; idx + 1 < LEAF_MAX; idx++) begin
      if (ahead_of(list[idx+1][NODE_W-1-:KEY_W], list[idx][NODE_W-1-:KEY_W])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic e_sorted;
  always_comb begin
    e_sorted = 1'b1;
    for (int idx = 0; idx + 1 < LIST_E; idx++) begin
      if (ahead_of(i_s4_child[idx+1][CAND_W-1-:KEY_W], i_s4_child[idx][CAND_W-1-:KEY_W])) begin
        e_sorted = 1'b0;
      end
    end
  end

  a_a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_sorted(g_ab[LIST_A].done));
  a_b_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_sorted(g_ab[LIST_B].done));
  a_e_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s4_write |-> e_sorted);
  a_leaf_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_sorted(leaf_done));
  // The copies can differ only before the first clock edge.
  for (genvar list = 0; list < 2; list++) begin : g_drop_copies
    a_drop_copies :
    assert property (@(posedge i_clk) 1'b1 |=> s4_drop_r[list] == {DROP_COPIES{s4_drop_r[list][0]}});
  end
  for (genvar idx = 0; idx < LIST_E; idx++) begin : g_exact_grows
    a_exact_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !s1_e_r[idx].absent |-> e_full[idx].exact >= s1_e_exact_r);
  end
`endif

endmodule
