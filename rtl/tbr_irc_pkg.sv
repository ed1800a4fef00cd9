// Types and constants private to the whitening unit.
package tbr_irc_pkg;
  import tbr_pkg::*;

  // FORMATS
  localparam int WHITE_FRAC = 10;
  localparam int WHITE_ONE = 1 << WHITE_FRAC;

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

  // FACTOR STAGE PLAN
  localparam int FRONT = 11;  // level, reciprocal, unit-mean covariance
  localparam int COLUMN_LEN = 15;  // one Cholesky column
  localparam int ROW_LEN = 7;  // one row of the inverse, all columns at once
  localparam int INVERSE = FRONT + MAX_RX * COLUMN_LEN;
  localparam int FACTOR_STAGES = INVERSE + (MAX_RX - 1) * ROW_LEN;
  localparam int COLUMN_STAGES = MAX_RX * COLUMN_LEN;
  localparam int ROW_STAGES = (MAX_RX - 1) * ROW_LEN;

  localparam int SUM_W = COV_W + 2;
  localparam int NORM_SHIFT_W = 6;
  localparam int OFFS = 6;
  localparam int PAIRS = 2;  // (row, term) products of one column, at most  // upper off-diagonal entries
  localparam logic signed [31:0] PIVOT_FLOOR = 32'sd262144;  // 2^-10 in Q.28

  typedef logic signed [15:0] s16_t;
  typedef logic signed [31:0] s32_t;
  typedef logic signed [33:0] s34_t;
  typedef logic signed [35:0] s36_t;
  typedef logic signed [47:0] s48_t;
  typedef s16_t [1:0] c16_t;  // [0] real, [1] imaginary
  typedef s32_t [1:0] c32_t;
  typedef s34_t [1:0] c34_t;

  // What a group carries through every stage
  typedef struct packed {
    logic                          irc;
    logic [RX_W-1:0]               rx;
    logic [CAR_IDX_W-1:0]          carrier;
    logic [GROUP_ID_W-1:0]         group_id;
    logic [SIGMA2_W-1:0]           sigma2_in;
    logic                          degenerate;
    logic [SIGMA2_W-1:0]           sigma2_out;
    logic [MAX_RX-1:0][15:0]       c_diag;
    c16_t [OFFS-1:0]               c_off;
    logic                          floored;
    logic [MAX_RX-1:0][15:0]       r;
    c16_t [MAX_RX-1:0][MAX_RX-1:0] l;           // l[i][j], i > j
    c16_t [MAX_RX-1:0][MAX_RX-1:0] v;           // v[i][j], i > j
  } state_t;

  // Level, reciprocal and unit-mean covariance
  typedef struct packed {
    logic [MAX_RX-1:0][COV_W-1:0]   diag_in;
    cplx_cov_t [OFFS-1:0]           off_in;
    logic [1:0][SUM_W-2:0]          half_sum;
    logic [SUM_W-1:0]               sum;
    logic signed [NORM_SHIFT_W-1:0] shift;
    logic [15:0]                    sum_n;
    logic [MAX_RX-1:0][15:0]        diag_n;
    c16_t [OFFS-1:0]                off_n;
    logic [31:0]                    level_product;
    logic [15:0]                    level;
    logic [15:0]                    recip_seed;
    logic [31:0]                    recip_t;
    logic [15:0]                    recip_e;
    logic [15:0]                    recip;
    logic [MAX_RX-1:0][31:0]        diag_p;
    s34_t [OFFS-1:0][1:0]           off_p;
    logic [MAX_RX-1:0][33:0]        diag_r;
    s36_t [OFFS-1:0][1:0]           off_r;
  } front_t;

  // Working values of one Cholesky column
  typedef struct packed {
    s32_t [MAX_RX-2:0][1:0] sq_p;
    s32_t [PAIRS-1:0][3:0]  a_p;        // by pair, see the Cholesky unit
    s34_t [MAX_RX-2:0]      sq_t;
    c34_t [PAIRS-1:0]       a_t;
    s34_t                   sq_pair;
    c34_t [MAX_RX-1:0]      a_pair;
    s34_t                   sq_sum;
    c34_t [MAX_RX-1:0]      a_sum;
    s34_t                   pivot_q28;
    c34_t [MAX_RX-1:0]      a_q28;
    c16_t [MAX_RX-1:0]      a_q14;
    logic [3:0]             rsqrt_k;
    logic [15:0]            rsqrt_m;
    logic [15:0]            rsqrt_y0;
    logic [15:0]            rsqrt_s;
    logic [17:0]            rsqrt_t;
    logic [17:0]            rsqrt_e;
    logic [16:0]            rsqrt_y1;
    c32_t [MAX_RX-1:0]      l_p;
  } column_t;

  // Working values of one row of the inverse
  typedef struct packed {
    s32_t [MAX_RX-1:0][MAX_RX-2:0][3:0] v_p;     // [column][term][product]
    c34_t [MAX_RX-1:0][MAX_RX-2:0]      v_t;
    c34_t [MAX_RX-1:0]                  v_pair;
    c34_t [MAX_RX-1:0]                  v_sum;
    c16_t [MAX_RX-1:0]                  v_q10;
    c32_t [MAX_RX-1:0]                  v_rp;
  } row_t;

  typedef struct packed {
    state_t state;
    front_t front;
  } front_context_t;

  typedef struct packed {
    state_t  state;
    column_t column;
  } column_context_t;

  typedef struct packed {
    state_t state;
    row_t   row;
  } row_context_t;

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

  function automatic logic [5:0] floor_log2(input logic [SUM_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (value[b]) begin
        position = 6'(b);
      end
    end
    return position;
  endfunction

  function automatic s16_t sat16(input s48_t value);
    if (value > 48'sd32767) begin
      return 16'sd32767;
    end else if (value < -48'sd32768) begin
      return -16'sd32768;
    end
    return s16_t'(value);
  endfunction

  // Shift right with floor for a positive count, left otherwise
  function automatic s48_t normalize(input s48_t value,
                                     input logic signed [NORM_SHIFT_W-1:0] shift);
    if (shift >= 0) begin
      return value >>> shift;
    end
    return value <<< (-shift);
  endfunction

  // 2^23 / (2i + 1), rounded, for i = 64 to 127
  function automatic logic [15:0] recip_seed(input logic [6:0] index);
    case (index)
      7'd64:   return 16'd65028;
      7'd65:   return 16'd64035;
      7'd66:   return 16'd63072;
      7'd67:   return 16'd62138;
      7'd68:   return 16'd61231;
      7'd69:   return 16'd60350;
      7'd70:   return 16'd59494;
      7'd71:   return 16'd58662;
      7'd72:   return 16'd57852;
      7'd73:   return 16'd57065;
      7'd74:   return 16'd56299;
      7'd75:   return 16'd55554;
      7'd76:   return 16'd54828;
      7'd77:   return 16'd54120;
      7'd78:   return 16'd53431;
      7'd79:   return 16'd52759;
      7'd80:   return 16'd52103;
      7'd81:   return 16'd51464;
      7'd82:   return 16'd50840;
      7'd83:   return 16'd50231;
      7'd84:   return 16'd49637;
      7'd85:   return 16'd49056;
      7'd86:   return 16'd48489;
      7'd87:   return 16'd47935;
      7'd88:   return 16'd47393;
      7'd89:   return 16'd46864;
      7'd90:   return 16'd46346;
      7'd91:   return 16'd45839;
      7'd92:   return 16'd45344;
      7'd93:   return 16'd44859;
      7'd94:   return 16'd44384;
      7'd95:   return 16'd43919;
      7'd96:   return 16'd43464;
      7'd97:   return 16'd43019;
      7'd98:   return 16'd42582;
      7'd99:   return 16'd42154;
      7'd100:  return 16'd41734;
      7'd101:  return 16'd41323;
      7'd102:  return 16'd40920;
      7'd103:  return 16'd40525;
      7'd104:  return 16'd40137;
      7'd105:  return 16'd39756;
      7'd106:  return 16'd39383;
      7'd107:  return 16'd39017;
      7'd108:  return 16'd38657;
      7'd109:  return 16'd38304;
      7'd110:  return 16'd37958;
      7'd111:  return 16'd37617;
      7'd112:  return 16'd37283;
      7'd113:  return 16'd36954;
      7'd114:  return 16'd36631;
      7'd115:  return 16'd36314;
      7'd116:  return 16'd36003;
      7'd117:  return 16'd35696;
      7'd118:  return 16'd35395;
      7'd119:  return 16'd35099;
      7'd120:  return 16'd34808;
      7'd121:  return 16'd34521;
      7'd122:  return 16'd34239;
      7'd123:  return 16'd33962;
      7'd124:  return 16'd33689;
      7'd125:  return 16'd33421;
      7'd126:  return 16'd33157;
      7'd127:  return 16'd32897;
      default: return 16'd0;
    endcase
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
