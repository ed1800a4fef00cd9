// Widths and types of the LLR datapath.
package tbr_llr_pkg;
  import tbr_pkg::*;

  // WIDTHS
  localparam int SQ_W = 2 * PAM_W - 1;
  localparam int NORM_W = 14;
  localparam int K_W = 16;
  localparam int PROD_W = 30;
  localparam int CORR_W = 21;
  localparam int RESCORE_W = 30;
  localparam int DIFF_W = 18;
  localparam logic [DIFF_W-1:0] DIFF_MAX = '1;

  // Quarters of the leaf list in the minimum per bit
  localparam int QUARTERS = 4;
  localparam int QUARTER = LEAF_MAX / QUARTERS;

  typedef logic [MAX_LEVELS-1:0][PAM_W-1:0] path_t;
  typedef logic [MAX_LEVELS-1:0][SQ_W-1:0] squares_t;
  typedef logic [MAX_LAYERS-1:0][MAX_QAM_BITS-1:0] labels_t;
  typedef logic signed [RESCORE_W-1:0] rescore_t;

endpackage
