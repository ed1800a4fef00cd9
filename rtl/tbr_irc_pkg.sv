// Types and constants private to the whitening unit.
package tbr_irc_pkg;
  import tbr_pkg::*;

  // FORMATS
  localparam int WHITE_FRAC = 15;  // W is Q.15
  localparam int WORK_W = 31;  // normalized covariance and row transform parts
  localparam int PIVOT_W = 30;
  localparam int PIVOT_SHIFT_W = 5;  // bit length of a pivot, 1 to 30
  localparam int TURN_W = 6;  // signed normalization exponent t
  localparam int E_ONE_BITS = 20;  // row transform diagonal at the start
  localparam int FLOOR_BITS = 20;  // pivot floor below the noise level
  localparam int TARGET_Z = 28;  // largest normalized diagonal in [2^28, 2^30)
  localparam int Q_OFFSET = 16 + E_ONE_BITS / 2;
  localparam int SCALE_W = 50;  // p_i times E_ii
  localparam int ROW_EXP_W = 5;  // e_i, 8 to 24
  localparam int ROW_SCALE_W = 16;  // r_i and its seed
  localparam int NEWTON_W = 28;  // last Newton product of r_i
  localparam int V_W = 47;  // E_ik times r_i
  localparam int APPLY_ACC_W = 2 * SAMPLE_W + 3;  // row sum of W times a vector
  localparam int LANES = 2;  // elimination lanes per step
  localparam int STEPS = MAX_RX - 1;
  localparam logic signed [WORK_W-1:0] WORK_MAX = WORK_W'((1 << 30) - 1);

  typedef logic signed [WORK_W-1:0] work_s_t;

  typedef struct packed {
    work_s_t im;
    work_s_t re;
  } work_c_t;

  // W for one group, lower triangle used, w[i][j] with j <= i
  typedef cplx16_t [MAX_RX-1:0][MAX_RX-1:0] white_t;

  // What the RE side needs from its group
  typedef struct packed {
    logic                  irc;       // whiten the samples, else pass them on
    logic [RX_W-1:0]       rx;
    white_t                w;
    logic [CAR_IDX_W-1:0]  carrier;   // group identity, for the pairing check
    logic [GROUP_ID_W-1:0] group_id;
  } factor_t;

  // What the factor pipeline returns for a group
  typedef struct packed {
    factor_t             factor;
    logic [SIGMA2_W-1:0] sigma2;
    logic                pivot;   // a pivot was floored, or the covariance is zero
  } factor_out_t;

  // Group identity and flags carried through the factor pipeline
  typedef struct packed {
    logic                     irc;
    logic                     degenerate;
    logic                     floored;
    logic [RX_W-1:0]          rx;
    logic [CAR_IDX_W-1:0]     carrier;
    logic [GROUP_ID_W-1:0]    group_id;
    logic signed [TURN_W-1:0] turn;        // t
  } side_t;

  // Working set of the elimination, a[i][k] and e[i][k] with k <= i
  typedef struct packed {
    side_t                            side;
    logic [PIVOT_W-1:0]               floor_level;  // phi
    logic [MAX_RX-1:0][PIVOT_W-1:0]   pivot;
    work_c_t [MAX_RX-1:0][MAX_RX-1:0] a;
    work_c_t [MAX_RX-1:0][MAX_RX-1:0] e;
  } work_t;

  // One update of the elimination
  typedef struct packed {
    logic       valid;
    logic       to_e;    // row transform entry, else covariance entry
    logic [1:0] row;
    logic [1:0] column;
  } op_t;

  // HELPERS
  function automatic int off_index(input logic [1:0] row, input logic [1:0] column);
    case ({
      row, column
    })
      4'b0001: return 0;
      4'b0010: return 1;
      4'b0011: return 2;
      4'b0110: return 3;
      4'b0111: return 4;
      default: return 5;
    endcase
  endfunction

  // Halving search, so the depth grows with the log of the width
  function automatic int bit_length(input logic [63:0] value);
    logic [63:0] rest;
    int          length;
    rest   = value;
    length = 0;
    for (int half = 32; half >= 1; half = half / 2) begin
      if ((rest >> half) != '0) begin
        length += half;
        rest = rest >> half;
      end
    end
    if (rest[0]) begin
      length += 1;
    end
    return length;
  endfunction

  function automatic work_s_t clamp_work(input logic signed [69:0] value);
    if (value > 70'(WORK_MAX)) begin
      return WORK_MAX;
    end else if (value < -70'(WORK_MAX)) begin
      return -WORK_MAX;
    end
    return WORK_W'(value);
  endfunction

  // Updates of step j, row by row: covariance columns j+1 to i, then row
  // transform columns 0 to j, then the row transform diagonal.
  function automatic int ops_of_step(input int step);
    int count;
    count = 0;
    for (int i = step + 1; i < MAX_RX; i++) begin
      count += (i - step) + (step + 1) + 1;
    end
    return count;
  endfunction

  function automatic op_t op_of_step(input int step, input int index);
    op_t op;
    int  n;
    op = '0;
    n  = 0;
    for (int i = step + 1; i < MAX_RX; i++) begin
      for (int k = step + 1; k <= i; k++) begin
        if (n == index) begin
          op = '{valid: 1'b1, to_e: 1'b0, row: 2'(i), column: 2'(k)};
        end
        n++;
      end
      for (int k = 0; k <= step; k++) begin
        if (n == index) begin
          op = '{valid: 1'b1, to_e: 1'b1, row: 2'(i), column: 2'(k)};
        end
        n++;
      end
      if (n == index) begin
        op = '{valid: 1'b1, to_e: 1'b1, row: 2'(i), column: 2'(i)};
      end
      n++;
    end
    return op;
  endfunction

  // 2^19 / sqrt(2i + 1), rounded, for i = 32 to 127
  function automatic logic [15:0] rsqrt_seed(input logic [6:0] index);
    case (index)
      7'd32:   return 16'd65030;
      7'd33:   return 16'd64052;
      7'd34:   return 16'd63117;
      7'd35:   return 16'd62222;
      7'd36:   return 16'd61363;
      7'd37:   return 16'd60540;
      7'd38:   return 16'd59748;
      7'd39:   return 16'd58987;
      7'd40:   return 16'd58254;
      7'd41:   return 16'd57548;
      7'd42:   return 16'd56867;
      7'd43:   return 16'd56210;
      7'd44:   return 16'd55574;
      7'd45:   return 16'd54960;
      7'd46:   return 16'd54366;
      7'd47:   return 16'd53791;
      7'd48:   return 16'd53233;
      7'd49:   return 16'd52693;
      7'd50:   return 16'd52169;
      7'd51:   return 16'd51660;
      7'd52:   return 16'd51165;
      7'd53:   return 16'd50685;
      7'd54:   return 16'd50218;
      7'd55:   return 16'd49763;
      7'd56:   return 16'd49321;
      7'd57:   return 16'd48890;
      7'd58:   return 16'd48470;
      7'd59:   return 16'd48061;
      7'd60:   return 16'd47663;
      7'd61:   return 16'd47273;
      7'd62:   return 16'd46894;
      7'd63:   return 16'd46523;
      7'd64:   return 16'd46161;
      7'd65:   return 16'd45807;
      7'd66:   return 16'd45462;
      7'd67:   return 16'd45124;
      7'd68:   return 16'd44793;
      7'd69:   return 16'd44470;
      7'd70:   return 16'd44153;
      7'd71:   return 16'd43843;
      7'd72:   return 16'd43540;
      7'd73:   return 16'd43243;
      7'd74:   return 16'd42951;
      7'd75:   return 16'd42666;
      7'd76:   return 16'd42386;
      7'd77:   return 16'd42112;
      7'd78:   return 16'd41843;
      7'd79:   return 16'd41579;
      7'd80:   return 16'd41320;
      7'd81:   return 16'd41065;
      7'd82:   return 16'd40816;
      7'd83:   return 16'd40571;
      7'd84:   return 16'd40330;
      7'd85:   return 16'd40093;
      7'd86:   return 16'd39861;
      7'd87:   return 16'd39632;
      7'd88:   return 16'd39408;
      7'd89:   return 16'd39187;
      7'd90:   return 16'd38970;
      7'd91:   return 16'd38756;
      7'd92:   return 16'd38546;
      7'd93:   return 16'd38340;
      7'd94:   return 16'd38136;
      7'd95:   return 16'd37936;
      7'd96:   return 16'd37739;
      7'd97:   return 16'd37545;
      7'd98:   return 16'd37354;
      7'd99:   return 16'd37166;
      7'd100:  return 16'd36980;
      7'd101:  return 16'd36798;
      7'd102:  return 16'd36618;
      7'd103:  return 16'd36441;
      7'd104:  return 16'd36266;
      7'd105:  return 16'd36093;
      7'd106:  return 16'd35924;
      7'd107:  return 16'd35756;
      7'd108:  return 16'd35591;
      7'd109:  return 16'd35428;
      7'd110:  return 16'd35267;
      7'd111:  return 16'd35109;
      7'd112:  return 16'd34953;
      7'd113:  return 16'd34798;
      7'd114:  return 16'd34646;
      7'd115:  return 16'd34496;
      7'd116:  return 16'd34347;
      7'd117:  return 16'd34201;
      7'd118:  return 16'd34056;
      7'd119:  return 16'd33913;
      7'd120:  return 16'd33772;
      7'd121:  return 16'd33633;
      7'd122:  return 16'd33496;
      7'd123:  return 16'd33360;
      7'd124:  return 16'd33225;
      7'd125:  return 16'd33093;
      7'd126:  return 16'd32962;
      7'd127:  return 16'd32832;
      default: return 16'd0;
    endcase
  endfunction

endpackage
