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
  localparam int UPPER_N = MAX_LAYERS * (MAX_LAYERS - 1) / 2;  // r_off entries above the diagonal

  // Place of r_off[row][col], col > row, among the entries above the diagonal, row by row
  function automatic int upper_index(int row, int col);
    return row * MAX_LAYERS - row * (row + 1) / 2 + col - row - 1;
  endfunction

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

  // A job as the engine keeps it. Entries of r_off on and below the diagonal are never read.
  typedef struct packed {
    re_tag_t                                 tag;
    logic [CAP_W-1:0]                        cap;
    cplx_lat_t [MAX_LAYERS-1:0]              y_hat;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0] r_diag;   // clamped to 1 or more
    cplx_lat_t [UPPER_N-1:0]                 r_upper;
  } job_rec_t;

endpackage
