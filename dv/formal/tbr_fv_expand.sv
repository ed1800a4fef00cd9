module tbr_fv_expand
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic        [    CAND_W-1:0]                 i_node,
    input logic        [   LAYER_W-1:0]                 i_layers,
    input logic        [     QAM_W-1:0]                 i_qam,
    input cplx_lat_t   [MAX_LAYERS-1:0]                 i_y_hat,
    input logic signed [MAX_LAYERS-1:0][     LAT_W-1:0] i_r_diag,
    input cplx_lat_t   [   UPPER_N-1:0]                 i_r_upper,
    input logic        [    ITER_W-1:0]                 i_iter
);

  cand_t [  LIST_E-1:0] child;
  logic  [METRIC_W-1:0] first_inc;
  logic                 leaves;
  cand_t                node;

  tbr_srch_expand u_expand (
      .i_clk         (i_clk),
      .i_s1_node     (i_node),
      .i_s1_layers   (i_layers),
      .i_s1_qam      (i_qam),
      .i_s1_y_hat    (i_y_hat),
      .i_s1_r_diag   (i_r_diag),
      .i_s1_r_upper  (i_r_upper),
      .i_s4_iter     (i_iter),
      .o_s4_child    (child),
      .o_s4_first_inc(first_inc),
      .o_s4_leaves   (leaves),
      .o_s4_node     (node)
  );

  logic grows;

  always_comb begin
    grows = 1'b1;
    for (int k = 0; k < LIST_E; k++) begin
      if (child[k].approx < node.approx) begin
        grows = 1'b0;
      end
    end
  end

`ifdef FORMAL
  a_expand_grows :
  assert property (@(posedge i_clk) grows);
`else
  a_expand_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grows);
`endif

endmodule
