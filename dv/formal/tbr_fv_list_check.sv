module tbr_fv_list_check
  import tbr_pkg::*, tbr_srch_pkg::*;
#(
    localparam int A_IN = LIST_AB + 2,  // A or B less a head, two of E
    localparam int LEAF_IN = LEAF_MAX + LIST_E,
    localparam int LOOP = 4,  // stages from one pass of a thread to its next
    localparam int SORT_W = METRIC_W + TIE_W,
    localparam int POS_W = $clog2(2 * LEAF_IN)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic  [         1:0]             i_s1_sel,
    input logic                             i_s1_clear,
    input logic                             i_s3_fin,
    input logic                             i_s4_drop,
    input logic                             i_s4_write,
    input logic  [  LIST_E-1:0][CAND_W-1:0] i_s4_child,
    input cand_t [ LIST_AB-1:0]             s1_a_r,
    input cand_t [ LIST_AB-1:0]             s1_b_r,
    input cand_t [  LIST_E-1:0]             s1_e_r,
    input logic  [METRIC_W-1:0]             s1_e_exact_r,
    input logic                             s1_e_leaves_r,
    input node_t [LEAF_MAX-1:0]             s1_leaf_r,
    input node_t [LEAF_MAX-1:0]             leaf_ins,
    input node_t [LEAF_MAX-1:0]             s2_leaf_r,
    input node_t [LEAF_MAX-1:0]             leaf_lvl2,
    input node_t [LEAF_MAX-1:0]             s3_leaf_r,
    input node_t [LEAF_MAX-1:0]             leaf_done
);

  localparam logic [1:0] SEL_A = 2'd1;
  localparam logic [1:0] SEL_B = 2'd2;
  localparam logic [1:0] SEL_E = 2'd3;

  function automatic logic [SORT_W-1:0] cand_key(cand_t rec);
    return {rec.approx, rec.tie};
  endfunction

  function automatic logic [SORT_W-1:0] node_key(node_t rec);
    return {rec.approx, rec.tie};
  endfunction

  // Present records first and in order, absent ones out_list them in any order
  function automatic logic list_ordered(cand_t [LIST_AB-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k + 1 < LIST_AB; k++) begin
      if (!list[k+1].absent && (list[k].absent || cand_key(list[k]) > cand_key(list[k+1]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic leaf_ordered(node_t [LEAF_MAX-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k + 1 < LEAF_MAX; k++) begin
      if (!list[k+1].absent && (list[k].absent || node_key(list[k]) > node_key(list[k+1]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic children_ordered(cand_t [LIST_E-1:0] list);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k + 1 < LIST_E; k++) begin
      if (!list[k+1].absent && (list[k].absent || cand_key(list[k]) > cand_key(list[k+1]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // A merge keeps the watched record no more often than it came in, and a record that came
  // in more often than it left was evicted from a full list at or past its last entry.
  function automatic logic [3:0] cand_count(cand_t [A_IN-1:0] list, cand_t watch);
    logic [3:0] count;
    count = '0;
    for (int k = 0; k < A_IN; k++) begin
      count += 4'(!list[k].absent && list[k] == watch);
    end
    return count;
  endfunction

  function automatic logic [4:0] node_count(node_t [LEAF_IN-1:0] list, node_t watch);
    logic [4:0] count;
    count = '0;
    for (int k = 0; k < LEAF_IN; k++) begin
      count += 5'(!list[k].absent && list[k] == watch);
    end
    return count;
  endfunction

  function automatic logic cand_kept(cand_t [A_IN-1:0] in_list, cand_t [LIST_AB-1:0] out_list,
                                     logic [POS_W-1:0] pos);
    cand_t [A_IN-1:0] out_pad;
    cand_t            watch;
    logic  [     3:0] count_in;
    logic  [     3:0] count_out;
    int               at;
    out_pad = '0;
    for (int k = 0; k < A_IN; k++) begin
      out_pad[k].absent = 1'b1;
    end
    out_pad[LIST_AB-1:0] = out_list;
    at = int'(pos) % (A_IN + LIST_AB);
    watch = (at < A_IN) ? in_list[at] : out_pad[at-A_IN];
    count_in = cand_count(in_list, watch);
    count_out = cand_count(out_pad, watch);
    return count_out <= count_in && (count_out == count_in ||
        (!out_list[LIST_AB-1].absent && cand_key(
        watch
    ) >= cand_key(
        out_list[LIST_AB-1]
    )));
  endfunction

  function automatic logic node_kept(node_t [LEAF_IN-1:0] in_list, node_t [LEAF_MAX-1:0] out_list,
                                     logic [POS_W-1:0] pos);
    node_t [LEAF_IN-1:0] out_pad;
    node_t               watch;
    logic  [        4:0] count_in;
    logic  [        4:0] count_out;
    int                  at;
    out_pad = '0;
    for (int k = 0; k < LEAF_IN; k++) begin
      out_pad[k].absent = 1'b1;
    end
    out_pad[LEAF_MAX-1:0] = out_list;
    at = int'(pos) % (LEAF_IN + LEAF_MAX);
    watch = (at < LEAF_IN) ? in_list[at] : out_pad[at-LEAF_IN];
    count_in = node_count(in_list, watch);
    count_out = node_count(out_pad, watch);
    return count_out <= count_in && (count_out == count_in ||
        (!out_list[LEAF_MAX-1].absent && node_key(
        watch
    ) >= node_key(
        out_list[LEAF_MAX-1]
    )));
  endfunction

  // The column insertion keeps every record it takes in, except ones at or past every record
  // it keeps, and then only when it keeps a full list.
  function automatic logic insert_kept(node_t [LEAF_IN-1:0] in_list,
                                       node_t [LEAF_MAX-1:0] out_list, logic [POS_W-1:0] pos);
    node_t [LEAF_IN-1:0] out_pad;
    node_t               watch;
    logic                full;
    logic                beyond;
    int                  at;
    out_pad = '0;
    for (int k = 0; k < LEAF_IN; k++) begin
      out_pad[k].absent = 1'b1;
    end
    out_pad[LEAF_MAX-1:0] = out_list;
    at = int'(pos) % (LEAF_IN + LEAF_MAX);
    watch = (at < LEAF_IN) ? in_list[at] : out_pad[at-LEAF_IN];
    full = 1'b1;
    beyond = 1'b1;
    for (int k = 0; k < LEAF_MAX; k++) begin
      full = full && !out_list[k].absent;
      if (node_key(watch) < node_key(out_list[k])) begin
        beyond = 1'b0;
      end
    end
    return node_count(out_pad, watch) <= node_count(in_list, watch) &&
        (node_count(out_pad, watch) == node_count(in_list, watch) || (full && beyond));
  endfunction

  // A half-cleaner level only reorders its records.
  function automatic logic level_kept(node_t [LEAF_MAX-1:0] in_list,
                                      node_t [LEAF_MAX-1:0] out_list, logic [POS_W-1:0] pos);
    node_t [LEAF_IN-1:0] in_pad;
    node_t [LEAF_IN-1:0] out_pad;
    node_t               watch;
    int                  at;
    in_pad  = '0;
    out_pad = '0;
    for (int k = 0; k < LEAF_IN; k++) begin
      in_pad[k].absent  = 1'b1;
      out_pad[k].absent = 1'b1;
    end
    in_pad[LEAF_MAX-1:0]  = in_list;
    out_pad[LEAF_MAX-1:0] = out_list;
    at = int'(pos) % (2 * LEAF_MAX);
    watch = (at < LEAF_MAX) ? in_list[at] : out_list[at-LEAF_MAX];
    return node_count(in_pad, watch) == node_count(out_pad, watch);
  endfunction

  // The merge drops its least record, which is the selected head only when that head is
  // strictly least of its merge, because equal keys may leave either record first. Passes
  // where it is not are left unchecked. The search selects the least head except in greedy
  // completion, which takes E1 while A is no longer read.
  function automatic logic head_least(cand_t [LIST_AB-1:0] list, cand_t first, cand_t second,
                                      logic from_e);
    cand_t [A_IN-1:0] merge_in;
    cand_t            head;
    logic             ok;
    merge_in = {second, first, list};
    head = from_e ? first : list[0];
    ok = !head.absent;
    for (int k = 0; k < A_IN; k++) begin
      if (k != (from_e ? LIST_AB : 0) && !merge_in[k].absent &&
          cand_key(merge_in[k]) <= cand_key(head)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // MERGE INPUTS
  // Rebuilt from the stage 1 lists: the selected head is removed, E1 and E3 go to A and E2
  // and E4 to B, and new records hold the parent's exact metric plus their increment.
  cand_t [ LIST_E-1:0] e_rec;
  node_t [ LIST_E-1:0] e_leaf_rec;
  cand_t [   A_IN-1:0] a_src;
  cand_t [   A_IN-1:0] b_src;
  node_t [LEAF_IN-1:0] leaf_src;

  always_comb begin
    for (int k = 0; k < LIST_E; k++) begin
      logic [METRIC_W:0] sum;
      sum = {1'b0, s1_e_exact_r} + {1'b0, s1_e_r[k].exact};
      e_rec[k] = s1_e_r[k];
      e_rec[k].exact = sum[METRIC_W] ? '1 : sum[METRIC_W-1:0];
      e_rec[k].absent = s1_e_r[k].absent || s1_e_leaves_r || i_s1_clear;
      e_leaf_rec[k].absent = s1_e_r[k].absent || !s1_e_leaves_r;
      e_leaf_rec[k].approx = e_rec[k].approx;
      e_leaf_rec[k].tie = e_rec[k].tie;
      e_leaf_rec[k].exact = e_rec[k].exact;
      e_leaf_rec[k].path = e_rec[k].path;
    end

    for (int k = 0; k < LIST_AB; k++) begin
      a_src[k] = s1_a_r[k];
      b_src[k] = s1_b_r[k];
      if (i_s1_sel == SEL_A) begin
        a_src[k] = (k + 1 < LIST_AB) ? s1_a_r[k+1] : '{absent: 1'b1, default: '0};
      end
      if (i_s1_sel == SEL_B) begin
        b_src[k] = (k + 1 < LIST_AB) ? s1_b_r[k+1] : '{absent: 1'b1, default: '0};
      end
      a_src[k].absent = a_src[k].absent || i_s1_clear;
      b_src[k].absent = b_src[k].absent || i_s1_clear;
    end
    a_src[LIST_AB] = e_rec[0];
    a_src[LIST_AB].absent = e_rec[0].absent || i_s1_sel == SEL_E;
    a_src[LIST_AB+1] = e_rec[2];
    b_src[LIST_AB] = e_rec[1];
    b_src[LIST_AB+1] = e_rec[3];

    for (int k = 0; k < LEAF_MAX; k++) begin
      leaf_src[k] = s1_leaf_r[k];
    end
    for (int k = 0; k < LIST_E; k++) begin
      leaf_src[LEAF_MAX+k] = e_leaf_rec[k];
    end
  end

  // HEAD SELECTION
  logic a_least;
  logic b_least;

  always_comb begin
    a_least = 1'b1;
    b_least = 1'b1;
    if (!i_s1_clear && i_s1_sel == SEL_A) begin
      a_least = head_least(s1_a_r, e_rec[0], e_rec[2], 1'b0);
    end
    if (!i_s1_clear && i_s1_sel == SEL_E) begin
      a_least = head_least(s1_a_r, e_rec[0], e_rec[2], 1'b1);
    end
    if (!i_s1_clear && i_s1_sel == SEL_B) begin
      b_least = head_least(s1_b_r, e_rec[1], e_rec[3], 1'b0);
    end
  end

  // ONE LOOP LATER
  // A reset anywhere in the loop, a finish in stage 3 or a drop in stage 4 empties the pass.
  cand_t [LOOP-1:0][   A_IN-1:0] a_src_r;
  cand_t [LOOP-1:0][   A_IN-1:0] b_src_r;
  node_t [LOOP-1:0][LEAF_IN-1:0] leaf_src_r;
  logic  [LOOP-1:0]              clean_r;
  logic  [LOOP-1:0]              leaf_clean_r;
  logic  [LOOP-1:0]              a_least_r;
  logic  [LOOP-1:0]              b_least_r;

  always_ff @(posedge i_clk) begin
    a_src_r[0]      <= a_src;
    b_src_r[0]      <= b_src;
    leaf_src_r[0]   <= leaf_src;
    clean_r[0]      <= i_rst_n;
    a_least_r[0]    <= a_least;
    b_least_r[0]    <= b_least;
    leaf_clean_r[0] <= i_rst_n;
    for (int stage = 1; stage < LOOP; stage++) begin
      a_src_r[stage] <= a_src_r[stage-1];
      b_src_r[stage] <= b_src_r[stage-1];
      leaf_src_r[stage] <= leaf_src_r[stage-1];
      clean_r[stage] <= clean_r[stage-1] && i_rst_n;
      a_least_r[stage] <= a_least_r[stage-1];
      b_least_r[stage] <= b_least_r[stage-1];
      leaf_clean_r[stage] <= leaf_clean_r[stage-1] && i_rst_n &&
          !(stage == 2 && i_s3_fin) && !(stage == 3 && i_s4_drop);
    end
  end

  // WATCHED RECORD
  // The record checked in a cycle is taken from the merge input or output at a position that
  // steps every cycle. The position is never reset, so the solver can start it anywhere and
  // every position is covered at every cycle.
  logic [POS_W-1:0] pos_r;

  always_ff @(posedge i_clk) begin
    pos_r <= pos_r + 1'b1;
  end

  logic a_ok;
  logic b_ok;
  logic leaf_ok;
  logic insert_ok;
  logic level2_ok;
  logic level3_ok;
  logic a_sorted_ok;
  logic b_sorted_ok;
  logic e_sorted_ok;
  logic leaf_sorted_ok;

  assign a_ok = !clean_r[LOOP-1] || !a_least_r[LOOP-1] ||
      cand_kept(a_src_r[LOOP-1], s1_a_r, pos_r);
  assign b_ok = !clean_r[LOOP-1] || !b_least_r[LOOP-1] ||
      cand_kept(b_src_r[LOOP-1], s1_b_r, pos_r);
  assign leaf_ok = !leaf_clean_r[LOOP-1] || node_kept(leaf_src_r[LOOP-1], s1_leaf_r, pos_r);
  assign insert_ok = insert_kept(leaf_src, leaf_ins, pos_r);
  assign level2_ok = level_kept(s2_leaf_r, leaf_lvl2, pos_r);
  assign level3_ok = level_kept(s3_leaf_r, leaf_done, pos_r);
  assign a_sorted_ok = list_ordered(s1_a_r);
  assign b_sorted_ok = list_ordered(s1_b_r);
  assign e_sorted_ok = children_ordered(s1_e_r);
  assign leaf_sorted_ok = leaf_ordered(s1_leaf_r);

  // ASSERTIONS
`ifdef FORMAL
  m_children_sorted :
  assume property (@(posedge i_clk) !i_s4_write || children_ordered(i_s4_child));

`ifdef TBR_FV_ONE_PASS
  // The one-pass proofs start from any state whose stage 1 lists are sorted, which
  // the a_list_*_sorted assertions prove of every reachable state. The history registers start
  // empty, so the first merge checked is the one that leaves stage 1 in the first cycle. Each
  // list has its own start assumption, so that a proof can drop the lists it does not read.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  m_start_clean :
  assume property (@(posedge i_clk) !first_r || (clean_r == '0 && leaf_clean_r == '0));
  m_start_a_sorted :
  assume property (@(posedge i_clk) !first_r || a_sorted_ok);
  m_start_b_sorted :
  assume property (@(posedge i_clk) !first_r || b_sorted_ok);
  m_start_e_sorted :
  assume property (@(posedge i_clk) !first_r || e_sorted_ok);
  m_start_leaf_sorted :
  assume property (@(posedge i_clk) !first_r || leaf_sorted_ok);
`endif

  a_list_a_sorted :
  assert property (@(posedge i_clk) !i_rst_n || a_sorted_ok);
  a_list_b_sorted :
  assert property (@(posedge i_clk) !i_rst_n || b_sorted_ok);
  a_list_e_sorted :
  assert property (@(posedge i_clk) !i_rst_n || e_sorted_ok);
  a_list_leaf_sorted :
  assert property (@(posedge i_clk) !i_rst_n || leaf_sorted_ok);
  a_list_a_kept :
  assert property (@(posedge i_clk) !i_rst_n || a_ok);
  a_list_b_kept :
  assert property (@(posedge i_clk) !i_rst_n || b_ok);
  a_list_leaf_kept :
  assert property (@(posedge i_clk) !i_rst_n || leaf_ok);
  a_list_insert_kept :
  assert property (@(posedge i_clk) !i_rst_n || insert_ok);
  a_list_level2_kept :
  assert property (@(posedge i_clk) !i_rst_n || level2_ok);
  a_list_level3_kept :
  assert property (@(posedge i_clk) !i_rst_n || level3_ok);
`else
  m_children_sorted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_s4_write |-> children_ordered(
      i_s4_child
  ));

  a_list_a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_sorted_ok);
  a_list_b_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_sorted_ok);
  a_list_e_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_sorted_ok);
  a_list_leaf_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_sorted_ok);
  a_list_a_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r[LOOP-1] |-> a_ok);
  a_list_b_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r[LOOP-1] |-> b_ok);
  a_list_leaf_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_clean_r[LOOP-1] |-> leaf_ok);
  a_list_insert_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_ok);
  a_list_level2_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level2_ok);
  a_list_level3_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level3_ok);
`endif

endmodule

bind tbr_list tbr_fv_list_check u_fv_list (
    .*,
    .s1_a_r(g_ab[0].s1_r),
    .s1_b_r(g_ab[1].s1_r)
);
