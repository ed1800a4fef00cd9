// Build parameters, widths and the records passed between the units.
package tbr_pkg;

  // BUILD SELECTION
`ifdef TBR_BUILD_SMALL
  localparam int NUM_ENGINES = 4;
  localparam int MAX_LAYERS = 2;
  localparam int MAX_QAM_BITS = 8;
  localparam int NUM_CARRIERS = 1;
  localparam int LIST_AB = 6;
  localparam int LEAF_MAX = 8;
  localparam int POOL_BASE = 16;
  localparam int POOL_X_MAX = 4;
  localparam int POOL_S_MAX = 128;
  localparam int POOL_SHARE = 4;
  localparam int BUILD_ID = 1;
`else
  localparam int NUM_ENGINES = 16;
  localparam int MAX_LAYERS = 4;
  localparam int MAX_QAM_BITS = 10;
  localparam int NUM_CARRIERS = 2;
  localparam int LIST_AB = 10;
  localparam int LEAF_MAX = 16;
  localparam int POOL_BASE = 32;
  localparam int POOL_X_MAX = 12;
  localparam int POOL_S_MAX = 1024;
  localparam int POOL_SHARE = 6;
  localparam int BUILD_ID = 0;
`endif

  // FIXED SIZES
  localparam int MAX_RX = 4;
  localparam int IN_ANT = 4;  // antennas and layers carried by every input beat
  localparam int THREADS = 4;  // threads per engine
  localparam int LIST_E = 4;
  localparam int MAX_LEVELS = 2 * MAX_LAYERS;
  localparam int PAM_BITS = MAX_QAM_BITS / 2;
  localparam int DESC_DEPTH = 8;
  localparam int REORDER_DEPTH = 128;
  localparam int MAX_CAP = 64;
  localparam int MAX_GROUP = 16;
  localparam int MAX_SC = 3276;

  // WIDTHS
  localparam int SYMBOL_W = 4;
  localparam int SC_W = 12;
  localparam int NUM_RE_W = 12;
  localparam int LAYER_W = 3;
  localparam int RX_W = 3;
  localparam int QAM_W = 4;  // bits per QAM symbol, 2 to 10
  localparam int GROUP_W = 5;
  localparam int LIST_W = 5;
  localparam int CAP_W = 7;
  localparam int SHIFT_W = 3;
  localparam int SLOT_W = $clog2(REORDER_DEPTH);
  localparam int GROUP_ID_W = 4;
  localparam int EXP_W = 4;
  localparam int G_SHIFT_W = 4;  // group shift e of G
  localparam int SIGMA2_W = 32;
  localparam int SAMPLE_W = 16;
  localparam int COV_W = 32;
  localparam int LAT_W = 16;  // noise-normalized lattice values, Q9.6
  localparam int PAM_W = PAM_BITS + 1;  // odd-integer PAM symbol, signed
  localparam int METRIC_W = 24;  // unsigned Q20.4, saturating
  localparam int TIE_W = 9;
  localparam int USED_W = 7;  // slots used by one search
  localparam int LEAF_CNT_W = $clog2(LEAF_MAX + 1);
  localparam int LAYER_IDX_W = $clog2(MAX_LAYERS) > 0 ? $clog2(MAX_LAYERS) : 1;
  localparam int LLR_W = 8;
  localparam int LLR_BYTES = MAX_LAYERS * MAX_QAM_BITS;
  localparam int LLR_CNT_W = $clog2(LLR_BYTES + 1);
  localparam int ENGINE_W = $clog2(NUM_ENGINES);
  localparam int CAR_IDX_W = 1;  // carrier index as carried in records and TID

  // STREAMS AND APB
  localparam int AXIS_W = 256;
  localparam int AXIS_BYTES = AXIS_W / 8;
  localparam int IN_USER_W = 6;
  localparam int OUT_USER_W = 23;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Beat kinds on the input TUSER[1:0]
  typedef enum logic [1:0] {
    BEAT_HEADER  = 2'd0,
    BEAT_CHANNEL = 2'd1,
    BEAT_COV     = 2'd2,
    BEAT_RE      = 2'd3
  } beat_kind_e;

  // Reject codes recorded by tbr_cmd, in priority order
  typedef enum logic [3:0] {
    REJ_NONE       = 4'd0,
    REJ_QUEUE_FULL = 4'd1,
    REJ_SYMBOL     = 4'd2,
    REJ_NUM_RE     = 4'd3,
    REJ_SC_RANGE   = 4'd4,
    REJ_LAYERS     = 4'd5,
    REJ_RX         = 4'd6,
    REJ_LAYERS_RX  = 4'd7,
    REJ_QAM        = 4'd8,
    REJ_GROUP      = 4'd9,
    REJ_GROUP_DIV  = 4'd10,
    REJ_LIST       = 4'd11,
    REJ_CAP        = 4'd12
  } reject_e;

  // BASIC TYPES
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [LAT_W-1:0] im;
    logic signed [LAT_W-1:0] re;
  } cplx_lat_t;

  // Job configuration as pushed by firmware
  typedef struct packed {
    logic [SYMBOL_W-1:0] symbol;
    logic [SC_W-1:0]     first_sc;
    logic [NUM_RE_W-1:0] num_re;
    logic [LAYER_W-1:0]  layers;
    logic [RX_W-1:0]     rx;
    logic [QAM_W-1:0]    qam;
    logic [GROUP_W-1:0]  group;
    logic [LIST_W-1:0]   list;
    logic [CAP_W-1:0]    cap;
    logic                irc;
    logic [SHIFT_W-1:0]  llr_shift;
  } desc_t;

  // Job sideband carried by every group and RE record
  typedef struct packed {
    logic [CAR_IDX_W-1:0] carrier;
    logic                 job;
    desc_t                desc;
  } job_t;

  // Per-RE flags and position
  typedef struct packed {
    logic [SC_W-1:0]       sc;
    logic                  last;       // last RE of its symbol
    logic                  grp_first;  // first non-erased RE of its group
    logic                  erased;
    logic                  sat;
    logic [GROUP_ID_W-1:0] group_id;   // running group count, modulo
  } re_pos_t;

  // Noise covariance of one group, upper triangle
  typedef struct packed {
    logic signed [COV_W-1:0] im;
    logic signed [COV_W-1:0] re;
  } cplx_cov_t;

  typedef struct packed {
    logic [IN_ANT-1:0][COV_W-1:0] diag;  // unsigned
    cplx_cov_t [5:0]              off;   // (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  } cov_t;

  // tbr_ing to tbr_irc, and tbr_irc to tbr_qr
  typedef struct packed {
    job_t                                 job;
    logic [GROUP_ID_W-1:0]                group_id;
    cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] h;         // h[rx][layer]
    cov_t                                 cov;
    logic [SIGMA2_W-1:0]                  sigma2;
  } grp_rec_t;

  // tbr_ing to tbr_irc, and tbr_irc to tbr_rot
  typedef struct packed {
    job_t                 job;
    re_pos_t              pos;
    cplx16_t [MAX_RX-1:0] y;
  } re_rec_t;

  // tbr_qr to tbr_rot: one sorted decomposition
  typedef struct packed {
    job_t                                       job;
    logic [GROUP_ID_W-1:0]                      group_id;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0]    r_diag;    // r_kk, real
    cplx_lat_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_off;     // r_off[k][j], used for j > k
    cplx_lat_t [MAX_LAYERS-1:0][MAX_RX-1:0]     g;         // g[k][rx], rows of the scaled Q1^H
    logic [G_SHIFT_W-1:0]                       shift;     // group shift e of g
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0]     perm;      // perm[k]: original layer of position k
    logic [MAX_LAYERS-1:0]                      rank;      // r_kk below threshold, by position
  } qr_rec_t;

  // tbr_rot to tbr_disp: an RE in lattice form with its group's R
  typedef struct packed {
    job_t                                       job;
    re_pos_t                                    pos;
    cplx_lat_t [MAX_LAYERS-1:0]                 y_hat;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0]    r_diag;
    cplx_lat_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_off;
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0]     perm;
    logic [MAX_LAYERS-1:0]                      rank;
  } lat_rec_t;

  // Tag of a dispatched RE, carried through the engines, tbr_llr and tbr_egr
  typedef struct packed {
    logic [CAR_IDX_W-1:0] carrier;
    logic stale;  // its carrier was aborted in or after the cycle it left tbr_disp's load stage
    logic [SLOT_W-1:0] slot;
    logic [SYMBOL_W-1:0] symbol;
    logic [SC_W-1:0] sc;
    logic last;
    logic grp_first;
    logic erased;
    logic sat;
    logic [MAX_LAYERS-1:0] rank;
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] perm;
    logic [LAYER_W-1:0] layers;
    logic [QAM_W-1:0] qam;
    logic [LIST_W-1:0] list;
    logic [SHIFT_W-1:0] llr_shift;
  } re_tag_t;

  // tbr_disp to one engine: a search job
  typedef struct packed {
    re_tag_t                                    tag;
    logic [CAP_W-1:0]                           cap;     // cap_i from the pool
    cplx_lat_t [MAX_LAYERS-1:0]                 y_hat;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0]    r_diag;
    cplx_lat_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_off;
  } search_t;

  // One leaf of a finished search
  typedef struct packed {
    logic [MAX_LEVELS-1:0][PAM_W-1:0] path;    // odd-integer PAM by real level
    logic [METRIC_W-1:0]              approx;
    logic [METRIC_W-1:0]              exact;
    logic [TIE_W-1:0]                 tie;
  } leaf_t;

  // An engine's finished search, to tbr_llr
  typedef struct packed {
    re_tag_t               tag;
    logic [LEAF_CNT_W-1:0] count;
    leaf_t [LEAF_MAX-1:0]  leaves;   // sorted by approx, then tie
    logic                  cap_hit;
    logic [USED_W-1:0]     used;
    logic [CAP_W-1:0]      cap;
  } result_t;

  // tbr_llr to tbr_disp: slots used by a finished RE, for the pool refund
  typedef struct packed {
    logic [CAR_IDX_W-1:0] carrier;
    logic [SLOT_W-1:0]    slot;
    logic [USED_W-1:0]    used;
  } refund_t;

  // tbr_llr to tbr_egr
  typedef struct packed {
    re_tag_t                         tag;
    logic                            cap_hit;
    logic [LLR_CNT_W-1:0]            nbytes;
    logic [LLR_BYTES-1:0][LLR_W-1:0] llr;      // byte 0 first on the stream
  } llr_rec_t;

  // Descriptor queue view, per carrier, oldest entry at index 0
  typedef struct packed {
    logic [DESC_DEPTH-1:0]  valid;
    desc_t [DESC_DEPTH-1:0] entry;
    logic                   job;    // job index of entry 0
  } desc_view_t;

  // RE-level event counts of one carrier in one cycle
  localparam int EVENT_W = 5;
  typedef struct packed {
    logic [EVENT_W-1:0] sat;
    logic [EVENT_W-1:0] rank;
    logic [EVENT_W-1:0] cap;
  } events_t;

endpackage
