// Private widths, records and constants of the QR and rotation units.
package tbr_qr_pkg;
  import tbr_pkg::*;

  // SIZES
  localparam int QR_ROWS = 8;
  localparam int QR_COLS = MAX_LAYERS + MAX_RX;
  localparam int COL_W = 3;  // column index
  localparam int NITER = 14;  // micro-rotations per level
  localparam int LEVELS = 4;  // phase level and three real levels
  localparam int BANKS = 4;  // groups held by a reorder RAM
  localparam int BANK_W = 2;

  // NUMBER FORMATS
  localparam int DATA_W = 28;  // internal entry, 12 + b fraction bits
  localparam int CLIP = (1 << 22) - 1;  // input entry bound
  localparam int KEY_W = 34;  // key in its column's scale
  localparam int ALIGNED_KEY_W = 54;  // key in the common scale
  localparam int SQUARE_W = 30;
  localparam int G_SHIFT_W = 4;  // group shift e of G
  localparam int GAIN_W = 15;
  localparam int T_W = 16;
  localparam int SIGMA2_FLOOR = 16;

  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } cplx_int_t;

  typedef struct packed {
    logic [COL_W-1:0]       id;
    logic                   done;    // already taken as a pivot
    logic                   unused;  // data column beyond the job's layers
    logic [LAYER_IDX_W-1:0] pos;     // sorted position, valid once done
    logic [3:0]             scale;   // extra fraction bits b of a data column
  } col_meta_t;

  // One column as it moves between the steps
  typedef struct packed {
    col_meta_t                meta;
    cplx16_t [MAX_LAYERS-1:0] side;  // row 0 of each finished step
    cplx_int_t [QR_ROWS-1:0]  rows;
  } col_t;

  // Group sideband kept beside the pipeline
  typedef struct packed {
    job_t                  job;
    logic [GROUP_ID_W-1:0] group_id;
    logic [G_SHIFT_W-1:0]  shift;
  } qr_side_t;

  // GAIN CONSTANTS, round(2^14 (8 / A^4)^(k+1))
  localparam logic [3:0][GAIN_W-1:0] GAIN_FIX = {15'd22945, 15'd21092, 15'd19389, 15'd17823};

  // PER-QAM CONSTANTS
  function automatic logic [15:0] qam_cm(input logic [QAM_W-1:0] qam);
    unique case (qam)
      4'd2: return 16'd46341;
      4'd4: return 16'd20724;
      4'd6: return 16'd10112;
      4'd8: return 16'd5026;
      default: return 16'd2510;
    endcase
  endfunction

  function automatic logic [11:0] qam_mc(input logic [QAM_W-1:0] qam);
    unique case (qam)
      4'd2: return 12'd2896;
      4'd4: return 12'd1295;
      4'd6: return 12'd632;
      4'd8: return 12'd314;
      default: return 12'd157;
    endcase
  endfunction

  // Strict rank threshold, r/sigma = 1.5 in Q9.6
  function automatic logic [6:0] qam_rth(input logic [QAM_W-1:0] qam);
    unique case (qam)
      4'd2: return 7'd68;
      4'd4: return 7'd30;
      4'd6: return 7'd15;
      4'd8: return 7'd7;
      default: return 7'd4;
    endcase
  endfunction

  // Offset of the loose rank test in eighths of an octave
  function automatic logic [6:0] qam_lth(input logic [QAM_W-1:0] qam);
    unique case (qam)
      4'd2: return 7'd98;
      4'd4: return 7'd79;
      4'd6: return 7'd63;
      4'd8: return 7'd47;
      default: return 7'd31;
    endcase
  endfunction

  // Round half up by n bits, n >= 1
  function automatic logic signed [DATA_W-1:0] round_shift(input logic signed [DATA_W-1:0] value,
                                                           input int n);
    logic signed [DATA_W:0] wide;
    wide = {value[DATA_W-1], value} + (DATA_W + 1)'(1 << (n - 1));
    return DATA_W'(wide >>> n);
  endfunction

  // Round half up by 6 + scale bits, scale 0 to 10
  function automatic logic signed [DATA_W-1:0] round_side(input logic signed [DATA_W-1:0] value,
                                                          input logic [3:0] scale);
    logic signed [DATA_W:0] wide;
    logic        [     4:0] amount;
    amount = 5'd6 + 5'(scale);
    wide   = {value[DATA_W-1], value} + ((DATA_W + 1)'(1) << (amount - 5'd1));
    return DATA_W'(wide >>> amount);
  endfunction

  function automatic logic signed [15:0] sat16(input logic signed [DATA_W-1:0] value);
    if (value > DATA_W'(32767)) return 16'sd32767;
    if (value < -DATA_W'(32768)) return -16'sd32768;
    return value[15:0];
  endfunction

endpackage
