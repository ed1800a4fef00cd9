// Real or imaginary part of one elimination update, from its operands to the clamped result.
module tbr_irc_lane_half
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
#(
    parameter int PART = 0  // 0 for re, 1 for im
) (
    input  logic                        i_clk,
    input  logic                        i_enable,
    input  logic    [      PIVOT_W-1:0] i_pivot,
    input  logic    [PIVOT_SHIFT_W-1:0] i_shift,
    input  work_s_t                     i_x,       // x.re or x.im
    input  work_c_t                     i_a,
    input  work_c_t                     i_b,
    output work_s_t                     o_value
);

  localparam int PRODUCTS = 3;  // p x, then the two terms of a b
  localparam int LOW_W = 15;
  localparam int TOTAL_W = 36 + 2 * LOW_W;
  localparam int SHIFT_STAGE = 6;  // the shift is used after this stage

  typedef logic signed [15:0] half_t;

  typedef struct packed {
    logic signed [31:0] hh;
    logic signed [31:0] hl;
    logic signed [31:0] lh;
    logic [29:0]        ll;
  } partial_t;

  function automatic partial_t partials(input work_s_t u, input work_s_t v);
    partial_t p;
    half_t    u_high;
    half_t    u_low;
    half_t    v_high;
    half_t    v_low;
    u_high = u[WORK_W-1:LOW_W];
    v_high = v[WORK_W-1:LOW_W];
    u_low  = {1'b0, u[LOW_W-1:0]};
    v_low  = {1'b0, v[LOW_W-1:0]};
    p.hh   = 32'(u_high) * 32'(v_high);
    p.hl   = 32'(u_high) * 32'(v_low);
    p.lh   = 32'(u_low) * 32'(v_high);
    p.ll   = 30'(32'(u_low) * 32'(v_low));
    return p;
  endfunction

  // STAGE 0: OPERANDS
  // Both parts register their own copy of the operands, so that no multiplier
  // is fed from a port.
  work_s_t                     pivot_r;
  work_s_t                     x_r;
  work_c_t                     a_r;
  work_c_t                     b_r;
  logic    [PIVOT_SHIFT_W-1:0] shift_r [SHIFT_STAGE+1];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      pivot_r    <= work_s_t'({1'b0, i_pivot});
      x_r        <= i_x;
      a_r        <= i_a;
      b_r        <= i_b;
      shift_r[0] <= i_shift;
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  // Real part p xr - ar br + ai bi, imaginary part p xi - ar bi - ai br.
  work_s_t                 b_first;
  work_s_t                 b_second;
  partial_t [PRODUCTS-1:0] partial_r;

  assign b_first  = (PART == 0) ? b_r.re : b_r.im;
  assign b_second = (PART == 0) ? b_r.im : b_r.re;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      partial_r[0] <= partials(pivot_r, x_r);
      partial_r[1] <= partials(a_r.re, b_first);
      partial_r[2] <= partials(a_r.im, b_second);
    end
  end

  // STAGE 2: MIDDLE TERMS AND FIRST PAIRS
  logic signed [32:0] mid_r       [PRODUCTS];
  logic signed [33:0] high_pair_r;
  logic signed [31:0] high_last_r;
  logic signed [31:0] low_pair_r;
  logic        [29:0] low_last_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int n = 0; n < PRODUCTS; n++) begin
        mid_r[n] <= 33'($signed(partial_r[n].hl)) + 33'($signed(partial_r[n].lh));
      end
      high_pair_r <= 34'($signed(partial_r[0].hh)) - 34'($signed(partial_r[1].hh));
      high_last_r <= $signed(partial_r[2].hh);
      low_pair_r  <= 32'($signed({1'b0, partial_r[0].ll})) - 32'($signed({1'b0, partial_r[1].ll}));
      low_last_r  <= partial_r[2].ll;
    end
  end

  // STAGE 3: HIGH AND LOW SUMS
  // The third product is added for the real part and subtracted for the
  // imaginary part.
  logic signed [34:0] high_r;
  logic signed [32:0] low_r;
  logic signed [33:0] mid_pair_r;
  logic signed [32:0] mid_last_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (PART == 0) begin
        high_r <= 35'(high_pair_r) + 35'(high_last_r);
        low_r  <= 33'(low_pair_r) + 33'($signed({1'b0, low_last_r}));
      end else begin
        high_r <= 35'(high_pair_r) - 35'(high_last_r);
        low_r  <= 33'(low_pair_r) - 33'($signed({1'b0, low_last_r}));
      end
      mid_pair_r <= 34'(mid_r[0]) - 34'(mid_r[1]);
      mid_last_r <= mid_r[2];
    end
  end

  // STAGE 4: MIDDLE SUM
  logic signed [34:0] high_4_r;
  logic signed [32:0] low_4_r;
  logic signed [34:0] mid_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      high_4_r <= high_r;
      low_4_r  <= low_r;
      if (PART == 0) begin
        mid_sum_r <= 35'(mid_pair_r) + 35'(mid_last_r);
      end else begin
        mid_sum_r <= 35'(mid_pair_r) - 35'(mid_last_r);
      end
    end
  end

  // STAGE 5: LOW CARRY INTO THE MIDDLE
  logic signed [     34:0] high_5_r;
  logic signed [     35:0] mid_carry_r;
  logic        [LOW_W-1:0] low_bits_5_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      high_5_r     <= high_4_r;
      mid_carry_r  <= 36'(mid_sum_r) + 36'(low_4_r >>> LOW_W);
      low_bits_5_r <= low_4_r[LOW_W-1:0];
    end
  end

  // STAGE 6: MIDDLE CARRY INTO THE HIGH PART
  logic signed [TOTAL_W-1:0] total_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      total_r <= $signed({36'(high_5_r) + 36'(mid_carry_r >>> LOW_W), mid_carry_r[LOW_W-1:0],
                          low_bits_5_r});
    end
  end

  // STAGE 7: SHIFT AND CLAMP
  work_s_t value_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      value_r <= clamp_work(70'(total_r >>> shift_r[SHIFT_STAGE]));
    end
  end

  // SHIFT DELAY
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int stage = 1; stage <= SHIFT_STAGE; stage++) begin
        shift_r[stage] <= shift_r[stage-1];
      end
    end
  end

  assign o_value = value_r;

endmodule
