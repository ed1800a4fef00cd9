module tbr_srch_expand
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic i_clk,

    // STAGE 1
    input logic        [    CAND_W-1:0]                 i_s1_node,
    input logic        [   LAYER_W-1:0]                 i_s1_layers,
    input logic        [     QAM_W-1:0]                 i_s1_qam,
    input cplx_lat_t   [MAX_LAYERS-1:0]                 i_s1_y_hat,
    input logic signed [MAX_LAYERS-1:0][     LAT_W-1:0] i_s1_r_diag,
    input cplx_lat_t   [   UPPER_N-1:0]                 i_s1_r_upper,

    // STAGE 4
    input  logic [  ITER_W-1:0]             i_s4_iter,
    output logic [  LIST_E-1:0][CAND_W-1:0] o_s4_child,
    output logic [METRIC_W-1:0]             o_s4_first_inc,
    output logic                            o_s4_leaves,
    output logic [  CAND_W-1:0]             o_s4_node
);

  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  // Increments are chosen by the solver in every cycle, through free inputs of the harness.
  // An undriven wire would not do, because Yosys gives each reader of it a value of its own.
  // Only the order of the increments is kept, which is what the real slicer and squarer give
  // (a_e_sorted in tbr_list checks it in simulation).
  logic [LIST_E-1:0][METRIC_W-1:0] free_inc;
  logic [LIST_E-1:0][METRIC_W-1:0] free_exact;

  assign free_inc   = tbr_fv_srch.i_free_inc;
  assign free_exact = tbr_fv_srch.i_free_exact;

  // STAGES 1 TO 3
  cand_t node1;
  cand_t node2_r;
  cand_t node3_r;
  cand_t node4_r;
  logic  leaves2_r;
  logic  leaves3_r;
  logic  leaves4_r;
  logic  qpsk2_r;
  logic  qpsk3_r;
  logic  qpsk4_r;

  assign node1 = cand_t'(i_s1_node);

  always_ff @(posedge i_clk) begin
    node2_r   <= node1;
    leaves2_r <= DEPTH_W'(node1.depth + 1'b1) == DEPTH_W'({i_s1_layers, 1'b0});
    qpsk2_r   <= i_s1_qam == QAM_W'(2);
    node3_r   <= node2_r;
    leaves3_r <= leaves2_r;
    qpsk3_r   <= qpsk2_r;
    node4_r   <= node3_r;
    leaves4_r <= leaves3_r;
    qpsk4_r   <= qpsk3_r;
  end

  // STAGE 4
  cand_t [LIST_E-1:0] child4;

  always_comb begin
    for (int child = 0; child < LIST_E; child++) begin
      logic [METRIC_W:0] sum;
      sum                  = {1'b0, node4_r.approx} + {1'b0, free_inc[child]};
      child4[child]        = node4_r;
      child4[child].absent = qpsk4_r && (child >= 2);
      child4[child].approx = sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
      child4[child].tie    = {i_s4_iter, 2'(child)};
      child4[child].exact  = free_exact[child];
      child4[child].depth  = node4_r.depth + 1'b1;
    end
  end

  assign o_s4_child     = child4;
  assign o_s4_first_inc = free_inc[0];
  assign o_s4_leaves    = leaves4_r;
  assign o_s4_node      = node4_r;

  m_inc_sorted :
  assume property (@(posedge i_clk)
    free_inc[0] <= free_inc[1] && free_inc[1] <= free_inc[2] && free_inc[2] <= free_inc[3]);

endmodule
