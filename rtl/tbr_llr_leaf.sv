// Exact rescoring of one leaf, its bit labels and its distance to the best leaf.
module tbr_llr_leaf
  import tbr_pkg::*;
  import tbr_llr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_advance,
    input  path_t                   i_path,
    input  logic     [METRIC_W-1:0] i_exact,
    input  logic     [   TIE_W-1:0] i_tie,
    input  logic                    i_present,         // stage 0
    input  logic     [   LAYER_W:0] i_levels,          // stage 0
    input  logic     [     K_W-1:0] i_factor,          // stage 1
    input  logic     [   QAM_W-1:0] i_qam,             // stage 5
    input  rescore_t                i_best_rescore,
    input  labels_t                 i_best_labels,
    output logic                    o_order_valid,
    output rescore_t                o_order_rescore,
    output logic     [   TIE_W-1:0] o_order_tie,
    output logic                    o_select_valid,
    output rescore_t                o_select_rescore,
    output labels_t                 o_select_labels,
    output logic     [  DIFF_W-1:0] o_diff,
    output labels_t                 o_differs
);

  // PAM LABELS
  // TS 38.211 Gray labels of one odd-integer PAM value. Label 0 is the sign,
  // the others come from folding the magnitude about 2^(P-j).
  function automatic logic [PAM_BITS-1:0] pam_labels(input logic [PAM_W-1:0] value,
                                                     input logic [QAM_W-1:0] qam);
    logic [PAM_W:0] magnitude;
    logic [PAM_W:0] threshold;
    logic [QAM_W-1:0] pam;
    logic [PAM_BITS-1:0] labels;
    pam = qam >> 1;
    labels = '0;
    labels[0] = value[PAM_W-1];
    magnitude = value[PAM_W-1] ? (PAM_W + 1)'(-$signed(value)) : {1'b0, value};
    for (int j = 1; j < PAM_BITS; j++) begin
      if (QAM_W'(j) < pam) begin
        threshold = (PAM_W + 1)'(1) << (pam - QAM_W'(j));
        labels[j] = magnitude > threshold;
        magnitude = (magnitude > threshold) ? magnitude - threshold : threshold - magnitude;
      end
    end
    return labels;
  endfunction

  // STAGE DATA
  path_t    [       5:0]               path_r;
  logic     [       4:0][METRIC_W-1:0] exact_r;
  logic     [       5:0][   TIE_W-1:0] tie_r;
  logic     [       7:1]               valid_r;
  squares_t                            squares_r;
  logic     [   K_W-1:0]               factor_r;
  logic     [NORM_W-1:0]               norm_r;
  logic     [PROD_W-1:0]               prod_r;
  logic     [CORR_W-1:0]               corr_r;
  rescore_t [       7:5]               rescore_r;
  labels_t  [       7:6]               labels_r;
  logic     [DIFF_W-1:0]               diff_r;
  labels_t                             differs_r;

  // STAGE 0: INPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      path_r[0]  <= i_path;
      exact_r[0] <= i_exact;
      tie_r[0]   <= i_tie;
    end
  end

  // DELAY LINES
  // The factor is shared by every leaf, and each leaf keeps its own copy of
  // its stage 2 register, so that the multiplier is fed from a flop of the leaf.
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int stage = 1; stage <= 5; stage++) begin
        path_r[stage] <= path_r[stage-1];
      end
      for (int stage = 1; stage <= 4; stage++) begin
        exact_r[stage] <= exact_r[stage-1];
      end
      for (int stage = 1; stage <= 5; stage++) begin
        tie_r[stage] <= tie_r[stage-1];
      end
      for (int stage = 2; stage <= 7; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
      rescore_r[6] <= rescore_r[5];
      rescore_r[7] <= rescore_r[6];
      labels_r[7]  <= labels_r[6];
      factor_r     <= i_factor;
    end
  end

  // STAGE 1: SQUARES
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      valid_r[1] <= i_present;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        logic signed [SQ_W-1:0] value;
        value = SQ_W'($signed(path_r[0][level]));
        if ((LAYER_W + 1)'(level) < i_levels) begin
          squares_r[level] <= value * value;
        end else begin
          squares_r[level] <= '0;
        end
      end
    end
  end

  // STAGE 2: NORM
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      logic [NORM_W-1:0] sum;
      sum = '0;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        sum = sum + NORM_W'(squares_r[level]);
      end
      norm_r <= sum;
    end
  end

  // STAGE 3: MMSE TERM PRODUCT
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      prod_r <= PROD_W'(norm_r * factor_r);
    end
  end

  // STAGE 4: MMSE TERM ROUNDING
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      corr_r <= CORR_W'((prod_r + PROD_W'(128)) >> 8);
    end
  end

  // STAGE 5: RESCORED METRIC
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      rescore_r[5] <= $signed({2'b00, exact_r[4], 4'b0000}) - $signed(RESCORE_W'(corr_r));
    end
  end

  // STAGE 6: LABELS
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        logic [PAM_BITS-1:0] in_phase;
        logic [PAM_BITS-1:0] quadrature;
        in_phase   = pam_labels(path_r[5][2*layer], i_qam);
        quadrature = pam_labels(path_r[5][2*layer+1], i_qam);
        for (int index = 0; index < PAM_BITS; index++) begin
          labels_r[6][layer][2*index]   <= in_phase[index];
          labels_r[6][layer][2*index+1] <= quadrature[index];
        end
      end
    end
  end

  // STAGE 8: DIFFERENCE AND DISAGREEMENT
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      logic signed [RESCORE_W:0] difference;
      difference = (RESCORE_W + 1)'(rescore_r[7]) - (RESCORE_W + 1)'(i_best_rescore);
      if (!valid_r[7] || (difference > (RESCORE_W + 1)'(DIFF_MAX))) begin
        diff_r <= DIFF_MAX;
      end else begin
        diff_r <= DIFF_W'(difference);
      end
      differs_r <= (labels_r[7] ^ i_best_labels) & {$bits(labels_t) {valid_r[7]}};
    end
  end

  assign o_order_valid    = valid_r[5];
  assign o_order_rescore  = rescore_r[5];
  assign o_order_tie      = tie_r[5];
  assign o_select_valid   = valid_r[6];
  assign o_select_rescore = rescore_r[6];
  assign o_select_labels  = labels_r[6];
  assign o_diff           = diff_r;
  assign o_differs        = differs_r;

endmodule
