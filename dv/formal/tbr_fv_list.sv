module tbr_fv_list
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [         1:0]             i_s1_sel,
    input logic                            i_s1_clear,
    input logic [  LIST_W-1:0]             i_s3_list,
    input logic                            i_s3_fin,
    input logic                            i_s4_write,
    input logic                            i_s4_leaves,
    input logic [METRIC_W-1:0]             i_s4_parent_exact,
    input logic [  LIST_E-1:0][CAND_W-1:0] i_s4_child,
    input logic                            i_s4_drop
);

  logic [         1:0][CAND_W-1:0] head_a;
  logic [         1:0][CAND_W-1:0] head_b;
  logic [         1:0][CAND_W-1:0] head_e;
  logic [LEAF_MAX-1:0][NODE_W-1:0] leaves;
  logic                            full;
  logic [METRIC_W-1:0]             worst;
  logic                            no_leaf;

  tbr_list u_list (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s1_sel         (i_s1_sel),
      .i_s1_clear       (i_s1_clear),
      .o_s1_head_a      (head_a),
      .o_s1_head_b      (head_b),
      .o_s1_head_e      (head_e),
      .i_s3_list        (i_s3_list),
      .i_s3_fin         (i_s3_fin),
      .o_s3_leaves      (leaves),
      .o_s4_full        (full),
      .o_s4_worst       (worst),
      .o_s4_no_leaf     (no_leaf),
      .i_s4_write       (i_s4_write),
      .i_s4_leaves      (i_s4_leaves),
      .i_s4_parent_exact(i_s4_parent_exact),
      .i_s4_child       (i_s4_child),
      .i_s4_drop        (i_s4_drop)
  );

`ifdef FORMAL
`ifndef TBR_FV_ONE_PASS
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
`endif
`endif

endmodule
