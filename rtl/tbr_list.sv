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

  localparam int NET = (LIST_AB + 2 <= 8) ? 8 : 16;
  localparam int NET_LEVELS = $clog2(NET);
  localparam int LEAF_LEVELS = $clog2(LEAF_MAX);
  localparam logic [1:0] SEL_A = 2'd1;
  localparam logic [1:0] SEL_B = 2'd2;
  localparam logic [1:0] SEL_E = 2'd3;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  // An absent record sorts last, and every absent key is all ones so a padded sequence stays bitonic.
  function automatic cand_t norm_cand(cand_t rec);
    cand_t out;
    out = rec;
    if (rec.absent) begin
      out.approx = '1;
      out.tie    = '1;
    end
    return out;
  endfunction

  function automatic node_t norm_node(node_t rec);
    node_t out;
    out = rec;
    if (rec.absent) begin
      out.approx = '1;
      out.tie    = '1;
    end
    return out;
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
  cand_t [ LIST_AB-1:0] s1_a_r;
  cand_t [ LIST_AB-1:0] s1_b_r;
  cand_t [  LIST_E-1:0] s1_e_r;
  logic                 s1_e_leaves_r;
  logic  [METRIC_W-1:0] s1_e_exact_r;
  node_t [LEAF_MAX-1:0] s1_leaf_r;

  cand_t [     NET-1:0] s2_a_r;
  cand_t [     NET-1:0] s2_b_r;
  node_t [LEAF_MAX-1:0] s2_leaf_r;
  cand_t [     NET-1:0] s3_a_r;
  cand_t [     NET-1:0] s3_b_r;
  node_t [LEAF_MAX-1:0] s3_leaf_r;
  cand_t [     NET-1:0] s4_a_r;
  cand_t [     NET-1:0] s4_b_r;
  node_t [LEAF_MAX-1:0] s4_leaf_r;

  // Only some fields of these records are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t                s4_worst_r;  // key fields only
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 1: E WITH EXACT METRICS
  cand_t [  LIST_E-1:0] e_full;
  cand_t [  LIST_E-1:0] e_cand;
  node_t [  LIST_E-1:0] e_leaf;

  always_comb begin
    for (int idx = 0; idx < LIST_E; idx++) begin
      e_full[idx]        = s1_e_r[idx];
      e_full[idx].exact  = sat_add(s1_e_exact_r, s1_e_r[idx].exact);
      e_cand[idx]        = e_full[idx];
      e_cand[idx].absent = s1_e_r[idx].absent || s1_e_leaves_r || i_s1_clear;
      e_leaf[idx]        = to_node(e_full[idx]);
      e_leaf[idx].absent = s1_e_r[idx].absent || !s1_e_leaves_r;
      e_leaf[idx]        = norm_node(e_leaf[idx]);
    end
  end

  assign o_s1_head_a = {s1_a_r[1], s1_a_r[0]};
  assign o_s1_head_b = {s1_b_r[1], s1_b_r[0]};
  assign o_s1_head_e = {e_cand[1], e_cand[0]};

  // STAGE 1: MERGE INPUTS
  cand_t [NET-1:0] a_in;
  cand_t [NET-1:0] b_in;
  cand_t [NET-1:0] a_lvl1;
  cand_t [NET-1:0] b_lvl1;
  cand_t           absent_cand;

  always_comb begin
    absent_cand        = '0;
    absent_cand.absent = 1'b1;
    for (int idx = 0; idx < NET; idx++) begin
      a_in[idx] = norm_cand(absent_cand);
      b_in[idx] = norm_cand(absent_cand);
    end
    for (int idx = 0; idx < LIST_AB; idx++) begin
      a_in[idx] = s1_a_r[idx];
      b_in[idx] = s1_b_r[idx];
      if (i_s1_sel == SEL_A) begin
        a_in[idx] = (idx + 1 < LIST_AB) ? s1_a_r[idx+1] : absent_cand;
      end
      if (i_s1_sel == SEL_B) begin
        b_in[idx] = (idx + 1 < LIST_AB) ? s1_b_r[idx+1] : absent_cand;
      end
      if (i_s1_clear) begin
        a_in[idx].absent = 1'b1;
        b_in[idx].absent = 1'b1;
      end
      a_in[idx] = norm_cand(a_in[idx]);
      b_in[idx] = norm_cand(b_in[idx]);
    end

    // New entries go in descending, after the padding
    if (i_s1_sel == SEL_E) begin
      a_in[NET-1] = norm_cand(e_cand[2]);
      a_in[NET-2] = norm_cand(absent_cand);
    end else begin
      a_in[NET-1] = norm_cand(e_cand[0]);
      a_in[NET-2] = norm_cand(e_cand[2]);
    end
    b_in[NET-1] = norm_cand(e_cand[1]);
    b_in[NET-2] = norm_cand(e_cand[3]);
  end

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 2)
  ) u_a_lvl1 (
      .i_rec(a_in),
      .o_rec(a_lvl1)
  );

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 2)
  ) u_b_lvl1 (
      .i_rec(b_in),
      .o_rec(b_lvl1)
  );

  // STAGE 1: LEAF MERGE, KEEP THE LESSER, FIRST HALF-CLEANER
  node_t [LEAF_MAX-1:0] leaf_keep;
  node_t [LEAF_MAX-1:0] leaf_lvl1;

  always_comb begin
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      leaf_keep[idx] = norm_node(s1_leaf_r[idx]);
    end
    for (int idx = 0; idx < LIST_E; idx++) begin
      if (e_leaf[idx][NODE_W-1-:KEY_W] < leaf_keep[LEAF_MAX-1-idx][NODE_W-1-:KEY_W]) begin
        leaf_keep[LEAF_MAX-1-idx] = e_leaf[idx];
      end
    end
  end

  tbr_list_level #(
      .N    (LEAF_MAX),
      .W    (NODE_W),
      .KEY_W(KEY_W),
      .DIST (LEAF_MAX / 2)
  ) u_leaf_lvl1 (
      .i_rec(leaf_keep),
      .o_rec(leaf_lvl1)
  );

  always_ff @(posedge i_clk) begin
    s2_a_r    <= a_lvl1;
    s2_b_r    <= b_lvl1;
    s2_leaf_r <= leaf_lvl1;
    if (!i_rst_n) begin
      for (int idx = 0; idx < NET; idx++) begin
        s2_a_r[idx].absent <= 1'b1;
        s2_b_r[idx].absent <= 1'b1;
      end
      for (int idx = 0; idx < LEAF_MAX; idx++) begin
        s2_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  // STAGE 2
  cand_t [     NET-1:0] a_lvl2;
  cand_t [     NET-1:0] b_lvl2;
  node_t [LEAF_MAX-1:0] leaf_lvl2;
  node_t [LEAF_MAX-1:0] leaf_lvl3;

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 4)
  ) u_a_lvl2 (
      .i_rec(s2_a_r),
      .o_rec(a_lvl2)
  );

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 4)
  ) u_b_lvl2 (
      .i_rec(s2_b_r),
      .o_rec(b_lvl2)
  );

  tbr_list_level #(
      .N    (LEAF_MAX),
      .W    (NODE_W),
      .KEY_W(KEY_W),
      .DIST (LEAF_MAX / 4)
  ) u_leaf_lvl2 (
      .i_rec(s2_leaf_r),
      .o_rec(leaf_lvl2)
  );

  tbr_list_level #(
      .N    (LEAF_MAX),
      .W    (NODE_W),
      .KEY_W(KEY_W),
      .DIST (LEAF_MAX / 8)
  ) u_leaf_lvl3 (
      .i_rec(leaf_lvl2),
      .o_rec(leaf_lvl3)
  );

  always_ff @(posedge i_clk) begin
    s3_a_r    <= a_lvl2;
    s3_b_r    <= b_lvl2;
    s3_leaf_r <= leaf_lvl3;
    if (!i_rst_n) begin
      for (int idx = 0; idx < NET; idx++) begin
        s3_a_r[idx].absent <= 1'b1;
        s3_b_r[idx].absent <= 1'b1;
      end
      for (int idx = 0; idx < LEAF_MAX; idx++) begin
        s3_leaf_r[idx].absent <= 1'b1;
      end
    end
  end

  // STAGE 3
  cand_t [     NET-1:0] a_lvl3;
  cand_t [     NET-1:0] b_lvl3;
  node_t [LEAF_MAX-1:0] leaf_done;
  node_t                worst;

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 8)
  ) u_a_lvl3 (
      .i_rec(s3_a_r),
      .o_rec(a_lvl3)
  );

  tbr_list_level #(
      .N    (NET),
      .W    (CAND_W),
      .KEY_W(KEY_W),
      .DIST (NET / 8)
  ) u_b_lvl3 (
      .i_rec(s3_b_r),
      .o_rec(b_lvl3)
  );

  if (LEAF_LEVELS > 3) begin : g_leaf_lvl4
    tbr_list_level #(
        .N    (LEAF_MAX),
        .W    (NODE_W),
        .KEY_W(KEY_W),
        .DIST (LEAF_MAX / 16)
    ) u_leaf_lvl4 (
        .i_rec(s3_leaf_r),
        .o_rec(leaf_done)
    );
  end else begin : g_leaf_done
    assign leaf_done = s3_leaf_r;
  end

  assign o_s3_leaves = leaf_done;

  always_comb begin
    worst = leaf_done[LEAF_MAX-1];
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      if (i_s3_list == LIST_W'(idx + 1)) begin
        worst = leaf_done[idx];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s4_a_r     <= a_lvl3;
    s4_b_r     <= b_lvl3;
    s4_worst_r <= worst;
    for (int idx = 0; idx < LEAF_MAX; idx++) begin
      s4_leaf_r[idx] <= leaf_done[idx];
      if (i_s3_fin || !i_rst_n) begin
        s4_leaf_r[idx].absent <= 1'b1;
      end
    end
    if (i_s3_fin || !i_rst_n) begin
      s4_worst_r.absent <= 1'b1;
    end
    if (!i_rst_n) begin
      for (int idx = 0; idx < NET; idx++) begin
        s4_a_r[idx].absent <= 1'b1;
        s4_b_r[idx].absent <= 1'b1;
      end
    end
  end

  // STAGE 4
  cand_t [NET-1:0] a_done;
  cand_t [NET-1:0] b_done;

  if (NET_LEVELS > 3) begin : g_lvl4
    tbr_list_level #(
        .N    (NET),
        .W    (CAND_W),
        .KEY_W(KEY_W),
        .DIST (NET / 16)
    ) u_a_lvl4 (
        .i_rec(s4_a_r),
        .o_rec(a_done)
    );

    tbr_list_level #(
        .N    (NET),
        .W    (CAND_W),
        .KEY_W(KEY_W),
        .DIST (NET / 16)
    ) u_b_lvl4 (
        .i_rec(s4_b_r),
        .o_rec(b_done)
    );
  end else begin : g_done
    assign a_done = s4_a_r;
    assign b_done = s4_b_r;
  end

  assign o_s4_full    = !s4_worst_r.absent;
  assign o_s4_worst   = s4_worst_r.approx;
  assign o_s4_no_leaf = s4_leaf_r[0].absent;

  // Only the absent flags are control state, and the data of an absent record is never used.
  always_ff @(posedge i_clk) begin
    s1_a_r        <= a_done[LIST_AB-1:0];
    s1_b_r        <= b_done[LIST_AB-1:0];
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
    for (int idx = 0; idx < LIST_AB; idx++) begin
      if (!i_rst_n) begin
        s1_a_r[idx].absent <= 1'b1;
        s1_b_r[idx].absent <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic cand_sorted(cand_t [NET-1:0] list, int len);
    logic ok;
    ok = 1'b1;
    for (int idx = 0; idx + 1 < len; idx++) begin
      if (list[idx][CAND_W-1-:KEY_W] > list[idx+1][CAND_W-1-:KEY_W]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic node_sorted(node_t [LEAF_MAX-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int idx = 0; idx + 1 < LEAF_MAX; idx++) begin
      if (list[idx][NODE_W-1-:KEY_W] > list[idx+1][NODE_W-1-:KEY_W]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic [KEY_W-1:0] key_of(cand_t rec);

    // Only some fields of these records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    cand_t normed;
    /* verilator lint_on UNUSEDSIGNAL */
    normed = norm_cand(rec);
    return normed[CAND_W-1-:KEY_W];
  endfunction

  logic e_sorted;
  always_comb begin
    e_sorted = 1'b1;
    for (int idx = 0; idx + 1 < LIST_E; idx++) begin
      if (key_of(i_s4_child[idx]) > key_of(i_s4_child[idx+1])) begin
        e_sorted = 1'b0;
      end
    end
  end

  a_a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_sorted(a_done, LIST_AB));
  a_b_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_sorted(b_done, LIST_AB));
  a_e_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s4_write |-> e_sorted);
  a_leaf_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_sorted(leaf_done));
  for (genvar idx = 0; idx < LIST_E; idx++) begin : g_exact_grows
    a_exact_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !s1_e_r[idx].absent |-> e_full[idx].exact >= s1_e_exact_r);
  end
`endif

endmodule
