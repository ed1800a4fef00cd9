// Private widths, records and constants of the QR and rotation units.
package tbr_qr_pkg;
  import tbr_pkg::*;

  // SIZES
  localparam int QR_ROWS = MAX_RX + MAX_LAYERS;  // live rows of the first step
  localparam int QR_COLS = MAX_LAYERS + MAX_RX;
  localparam int COL_W = 3;  // column index
  localparam int NITER = 14;  // micro-rotations per level
  localparam int LEVELS = 4;  // phase level and three real levels
  localparam int ARRAY_STAGES = 1 + LEVELS * NITER;  // CORDIC stages of one step
  localparam int FACTORS = 4;  // gain factors of a row that sits a level out
  localparam int BANKS = 4;  // groups held by a reorder RAM
  localparam int BANK_W = 2;
  localparam int SEQ_W = 6;  // group sequence number
  localparam int OUT_DEPTH = 1 << SEQ_W;  // output buffer entries and credits

  // NUMBER FORMATS
  localparam int ENTRY_W = 25;  // column entry between steps, 12 + b fraction bits
  localparam int PHASE_W = 26;  // phase level and level 1
  localparam int LEVEL2_W = 27;
  localparam int LEVEL3_W = 28;  // level 3 and the renormalization input
  localparam int CLIP = (1 << 22) - 1;  // input entry bound
  localparam int KEY_W = 34;  // key in its column's scale
  localparam int ALIGNED_KEY_W = 54;  // key in the common scale
  localparam int SQUARE_W = 30;
  localparam int GAIN_W = 15;
  localparam int T_W = 16;
  localparam int SIGMA2_FLOOR = 16;
  localparam int SIDE_W = 2 * SAMPLE_W;

  typedef struct packed {
    logic signed [ENTRY_W-1:0] im;
    logic signed [ENTRY_W-1:0] re;
  } cplx_entry_t;

  typedef struct packed {
    logic [COL_W-1:0]       id;
    logic                   done;    // already taken as a pivot
    logic                   unused;  // data column beyond the job's layers
    logic [LAYER_IDX_W-1:0] pos;     // sorted position, valid once done
    logic [3:0]             scale;   // extra fraction bits b of a data column
  } col_meta_t;

  localparam int META_W = $bits(col_meta_t);

  // Group sideband kept beside the pipeline
  typedef struct packed {
    job_t                  job;
    logic [GROUP_ID_W-1:0] group_id;
    logic [G_SHIFT_W-1:0]  shift;
  } qr_side_t;

  // Shift of gain factor i of a row that sits a level out
  function automatic int factor_shift(input int index);
    unique case (index)
      0: return 1;
      1: return 4;
      2: return 5;
      default: return 9;
    endcase
  endfunction

  // A column's tag before step k: its metadata and the side values of steps 0 to k-1
  function automatic int tag_width(input int step);
    return META_W + SIDE_W * step;
  endfunction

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

  function automatic logic signed [SAMPLE_W-1:0] sat16(input logic signed [LEVEL3_W-1:0] value);
    if (value > LEVEL3_W'(32767)) return 16'sd32767;
    if (value < -LEVEL3_W'(32768)) return -16'sd32768;
    return value[15:0];
  endfunction

endpackage
