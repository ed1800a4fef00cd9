// Tree expansion of the search loop: slicing, child errors, increments and child residuals.
module tbr_srch_expand
  import tbr_pkg::*, tbr_srch_pkg::*;
(
    input logic i_clk,

    // STAGE 1
    input logic        [    CAND_W-1:0]            i_s1_node,    // the current best
    input logic        [   LAYER_W-1:0]            i_s1_layers,
    input logic        [     QAM_W-1:0]            i_s1_qam,
    input cplx_lat_t   [MAX_LAYERS-1:0]            i_s1_y_hat,
    input logic signed [MAX_LAYERS-1:0][LAT_W-1:0] i_s1_r_diag,  // clamped to 1 or more
    input cplx_lat_t   [   UPPER_N-1:0]            i_s1_r_upper, // r_off above the diagonal

    // STAGE 4
    input  logic [  ITER_W-1:0]             i_s4_iter,
    output logic [  LIST_E-1:0][CAND_W-1:0] o_s4_child,      // exact field holds the increment
    output logic [METRIC_W-1:0]             o_s4_first_inc,
    output logic                            o_s4_leaves,
    output logic [  CAND_W-1:0]             o_s4_node
);

  localparam int MULT_N = (1 << PAM_BITS) - 1;  // largest PAM value
  localparam int MULT_W = LAT_W - 1 + PAM_BITS;
  localparam int MAG_W = RES_W - 1;
  localparam int ERR_W = RES_W;
  localparam int PROD_W = LAT_W + PAM_W;
  localparam int SQ_IN_W = 16;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  typedef struct packed {
    logic signed [PROD_W-1:0] rr_sr;
    logic signed [PROD_W-1:0] ri_si;
    logic signed [PROD_W-1:0] rr_si;
    logic signed [PROD_W-1:0] ri_sr;
  } term_t;

  typedef struct packed {
    cand_t                         node;
    logic                          part;      // 0 real, 1 imaginary level
    logic                          bottom;    // layer 0
    logic                          leaves;
    logic [$clog2(MAX_LEVELS)-1:0] level;
    logic [PAM_BITS-1:0]           pam_max;   // M - 1
    logic                          qpsk;
    logic                          neg;
    logic signed [RES_W-1:0]       part_res;
    logic [LAT_W-1:0]              r_kk;
    cplx_lat_t                     r_cross;   // r_off[k-1][k]
  } slice_t;

  // STAGE 1: CURRENT BEST AND ITS LEVEL
  cand_t                         node1;
  logic        [LAYER_IDX_W-1:0] layer1;
  logic        [LAYER_IDX_W-1:0] target1;
  logic signed [      RES_W-1:0] part_res1;
  slice_t                        slice1;
  cplx_lat_t   [ MAX_LAYERS-1:0] row1;
  cplx_lat_t                     y_target1;

  // Only the low bits of the layer are used.
  /* verilator lint_off UNUSEDSIGNAL */
  int                            layer_int;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    node1           = cand_t'(i_s1_node);
    layer_int       = int'(i_s1_layers) - 1 - int'(node1.depth[DEPTH_W-1:1]);
    layer1          = LAYER_IDX_W'(layer_int);
    target1         = layer1 - 1'b1;
    part_res1       = node1.depth[0] ? node1.res_im : node1.res_re;

    slice1.node     = node1;
    slice1.part     = node1.depth[0];
    slice1.bottom   = (layer1 == '0);
    slice1.leaves   = (DEPTH_W'(node1.depth + 1'b1) == DEPTH_W'({i_s1_layers, 1'b0}));
    slice1.level    = {layer1, node1.depth[0]};
    slice1.pam_max  = PAM_BITS'((1 << int'(i_s1_qam[QAM_W-1:1])) - 1);
    slice1.qpsk     = (i_s1_qam == QAM_W'(2));
    slice1.neg      = part_res1[RES_W-1];
    slice1.part_res = part_res1;
    slice1.r_kk     = LAT_W'(i_s1_r_diag[layer1]);
    slice1.r_cross  = '0;
    for (int layer = 1; layer < MAX_LAYERS; layer++) begin
      if (int'(layer1) == layer) begin
        slice1.r_cross = i_s1_r_upper[upper_index(layer-1, layer)];
      end
    end

    // Row of the next layer, zero left of the path
    y_target1 = i_s1_y_hat[target1];
    row1      = '0;
    for (int row = 0; row + 1 < MAX_LAYERS; row++) begin
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        if (int'(target1) == row) begin
          row1[col] = i_s1_r_upper[upper_index(row, col)];
        end
      end
    end
  end

  // The diagonal and the row are only selected in stage 1, and their products are formed in
  // stage 2, which keeps every multiplier off the late layer select.
  slice_t                     slice2_r;
  cplx_lat_t [MAX_LAYERS-1:0] row2_r;
  cplx_lat_t                  y_target2_r;

  always_ff @(posedge i_clk) begin
    slice2_r    <= slice1;
    row2_r      <= row1;
    y_target2_r <= y_target1;
  end

  // STAGE 2: SLICE BY COMPARISON
  logic        [     MAG_W-1:0]             mag2;
  logic        [      MULT_N:1][MULT_W-1:0] mult2;
  term_t       [MAX_LAYERS-1:0]             terms2;
  logic        [  PAM_BITS-1:0]             count2;
  logic signed [     RES_W-1:0]             partial_re2;
  logic signed [     RES_W-1:0]             partial_im2;

  always_comb begin
    mag2 = MAG_W'(slice2_r.part_res[RES_W-1] ? -slice2_r.part_res : slice2_r.part_res);

    // Multiples of the diagonal by shift-and-add
    for (int mul = 1; mul <= MULT_N; mul++) begin
      mult2[mul] = MULT_W'(slice2_r.r_kk) * MULT_W'(mul);
    end

    count2 = '0;
    for (int mul = 1; mul <= MULT_N; mul++) begin
      if (PAM_BITS'(mul) <= slice2_r.pam_max && mag2 >= MAG_W'(mult2[mul])) begin
        count2 = PAM_BITS'(mul);
      end
    end

    // Products of the path for the residual of the next layer
    for (int col = 0; col < MAX_LAYERS; col++) begin
      logic signed [PAM_W-1:0] sym_re;
      logic signed [PAM_W-1:0] sym_im;
      sym_re = slice2_r.node.path[2*col];
      sym_im = slice2_r.node.path[2*col+1];
      terms2[col].rr_sr = PROD_W'(row2_r[col].re * sym_re);
      terms2[col].ri_si = PROD_W'(row2_r[col].im * sym_im);
      terms2[col].rr_si = PROD_W'(row2_r[col].re * sym_im);
      terms2[col].ri_sr = PROD_W'(row2_r[col].im * sym_re);
    end

    // Adder tree of the partial residual
    partial_re2 = RES_W'(y_target2_r.re);
    partial_im2 = RES_W'(y_target2_r.im);
    for (int col = 0; col < MAX_LAYERS; col++) begin
      partial_re2 = partial_re2 - RES_W'(terms2[col].rr_sr) + RES_W'(terms2[col].ri_si);
      partial_im2 = partial_im2 - RES_W'(terms2[col].rr_si) - RES_W'(terms2[col].ri_sr);
    end
  end

  // Parts of the slice record are not needed after stage 2.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_t                                 slice3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   MAG_W-1:0]             mag3_r;
  logic        [    MULT_N:1][MULT_W-1:0] mult3_r;
  logic        [PAM_BITS-1:0]             count3_r;
  logic signed [   RES_W-1:0]             partial_re3_r;
  logic signed [   RES_W-1:0]             partial_im3_r;

  always_ff @(posedge i_clk) begin
    slice3_r      <= slice2_r;
    mag3_r        <= mag2;
    mult3_r       <= mult2;
    count3_r      <= count2;
    partial_re3_r <= partial_re2;
    partial_im3_r <= partial_im2;
  end

  // STAGE 3: CHILD SYMBOLS AND ERRORS
  logic signed [LIST_E-1:0][  PAM_W:0] fold3;
  logic signed [LIST_E-1:0][PAM_W-1:0] sym3;
  logic        [LIST_E-1:0][ERR_W-1:0] err3;

  always_comb begin
    logic signed [PAM_W:0] nearest;
    logic signed [PAM_W:0] top;
    logic                  outward;
    nearest  = (PAM_W + 1)'({count3_r[PAM_BITS-1:1], 1'b1});
    top      = (PAM_W + 1)'(slice3_r.pam_max);
    outward  = count3_r[0];

    fold3[0] = nearest;
    if (slice3_r.qpsk) begin
      fold3[0] = (PAM_W + 1)'(1);
      fold3[1] = -(PAM_W + 1)'(1);
      fold3[2] = -(PAM_W + 1)'(3);
      fold3[3] = -(PAM_W + 1)'(5);
    end else if (nearest == top) begin
      fold3[1] = nearest - (PAM_W + 1)'(2);
      fold3[2] = nearest - (PAM_W + 1)'(4);
      fold3[3] = nearest - (PAM_W + 1)'(6);
    end else if (outward) begin
      fold3[1] = nearest + (PAM_W + 1)'(2);
      fold3[2] = nearest - (PAM_W + 1)'(2);
      fold3[3] = (nearest + (PAM_W + 1)'(4) <= top) ? nearest + (PAM_W + 1)'(4) : nearest - (PAM_W + 1)'(4);
    end else begin
      fold3[1] = nearest - (PAM_W + 1)'(2);
      fold3[2] = nearest + (PAM_W + 1)'(2);
      fold3[3] = nearest - (PAM_W + 1)'(4);
    end

    for (int child = 0; child < LIST_E; child++) begin
      logic [PAM_BITS-1:0] index;
      logic [  MULT_W-1:0] multiple;
      index    = PAM_BITS'(fold3[child][PAM_W] ? -fold3[child] : fold3[child]);
      multiple = mult3_r[index];
      if (fold3[child][PAM_W]) begin
        err3[child] = ERR_W'(mag3_r) + ERR_W'(multiple);
      end else if (index <= count3_r) begin
        err3[child] = ERR_W'(mag3_r) - ERR_W'(multiple);
      end else begin
        err3[child] = ERR_W'(multiple) - ERR_W'(mag3_r);
      end
      sym3[child] = PAM_W'(slice3_r.neg ? -fold3[child] : fold3[child]);
    end
  end

  // Parts of the slice record are not needed in stage 4.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_t                              slice4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ RES_W-1:0]            partial_re4_r;
  logic signed [ RES_W-1:0]            partial_im4_r;
  logic signed [LIST_E-1:0][PAM_W-1:0] sym4_r;
  logic        [LIST_E-1:0][ERR_W-1:0] err4_r;

  always_ff @(posedge i_clk) begin
    slice4_r      <= slice3_r;
    partial_re4_r <= partial_re3_r;
    partial_im4_r <= partial_im3_r;
    sym4_r        <= sym3;
    err4_r        <= err3;
  end

  // STAGE 4: INCREMENTS AND CHILDREN
  cand_t [LIST_E-1:0]               child4;
  logic  [LIST_E-1:0][METRIC_W-1:0] inc_approx4;
  logic  [LIST_E-1:0][METRIC_W-1:0] inc_exact4;

  always_comb begin
    for (int child = 0; child < LIST_E; child++) begin
      logic                        over;
      logic        [  SQ_IN_W-1:0] low;
      logic signed [   PROD_W-1:0] cross_re;
      logic signed [   PROD_W-1:0] cross_im;

      // Only some fields of these records are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      logic        [2*SQ_IN_W-1:0] spread;
      logic        [2*SQ_IN_W-1:0] square;
      /* verilator lint_on UNUSEDSIGNAL */
      over = |err4_r[child][ERR_W-1:SQ_IN_W];
      low = err4_r[child][SQ_IN_W-1:0];

      // Zero insertion
      spread = '0;
      for (int bit_idx = 0; bit_idx < SQ_IN_W; bit_idx++) begin
        spread[2*bit_idx] = low[bit_idx];
      end
      square               = low * low;

      inc_approx4[child]   = over ? METRIC_MAX : spread[2*SQ_IN_W-1:8];
      inc_exact4[child]    = over ? METRIC_MAX : square[2*SQ_IN_W-1:8];

      child4[child]        = slice4_r.node;
      child4[child].absent = slice4_r.qpsk && (child >= 2);
      begin
        logic [METRIC_W:0] sum;
        sum = {1'b0, slice4_r.node.approx} + {1'b0, inc_approx4[child]};
        child4[child].approx = sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
      end
      child4[child].tie = {i_s4_iter, 2'(child)};
      child4[child].exact = inc_exact4[child];
      child4[child].path[slice4_r.level] = sym4_r[child];
      child4[child].depth = slice4_r.node.depth + 1'b1;

      // Cross term of the next layer, formed here beside the exact square
      cross_re = PROD_W'(slice4_r.r_cross.im * $signed(sym4_r[child]));
      cross_im = PROD_W'(slice4_r.r_cross.re * $signed(sym4_r[child]));
      if (slice4_r.part && !slice4_r.bottom) begin
        child4[child].res_re = partial_re4_r + RES_W'($signed(cross_re));
        child4[child].res_im = partial_im4_r - RES_W'($signed(cross_im));
      end
    end
  end

  assign o_s4_child     = child4;
  assign o_s4_first_inc = inc_approx4[0];
  assign o_s4_leaves    = slice4_r.leaves;
  assign o_s4_node      = slice4_r.node;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar child = 0; child < LIST_E; child++) begin : g_grow
    a_child_not_below_parent :
    assert property (@(posedge i_clk) child4[child].approx >= slice4_r.node.approx);
  end
`endif

endmodule
