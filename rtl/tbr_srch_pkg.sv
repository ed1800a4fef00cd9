// Widths and records shared by the search engine and its lists.
package tbr_srch_pkg;
  import tbr_pkg::*;

  // WIDTHS
  localparam int PATH_W = MAX_LEVELS * PAM_W;
  localparam int DEPTH_W = $clog2(MAX_LEVELS + 1);
  localparam int RES_W = 24;  // residual, exact in units of 2^-6
  localparam int KEY_W = 1 + METRIC_W + TIE_W;  // absent, approximate metric, tie key
  localparam int ITER_W = TIE_W - 2;
  localparam int CAND_W = KEY_W + METRIC_W + PATH_W + DEPTH_W + 2 * RES_W;
  localparam int NODE_W = KEY_W + METRIC_W + PATH_W;

  // RECORDS
  // The units pass these as flat vectors. A candidate sorts on its top KEY_W
  // bits, smaller first, and an absent one last.
  typedef struct packed {
    logic                             absent;
    logic [METRIC_W-1:0]              approx;
    logic [TIE_W-1:0]                 tie;
    logic [METRIC_W-1:0]              exact;
    logic [MAX_LEVELS-1:0][PAM_W-1:0] path;
    logic [DEPTH_W-1:0]               depth;
    logic signed [RES_W-1:0]          res_re;
    logic signed [RES_W-1:0]          res_im;
  } cand_t;

  // A leaf in the leaf list, with the same key
  typedef struct packed {
    logic                             absent;
    logic [METRIC_W-1:0]              approx;
    logic [TIE_W-1:0]                 tie;
    logic [METRIC_W-1:0]              exact;
    logic [MAX_LEVELS-1:0][PAM_W-1:0] path;
  } node_t;

endpackage
