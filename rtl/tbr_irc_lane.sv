// One elimination update, (p x - a b) >> s, with exact products from 16x16 partials.
module tbr_irc_lane
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_valid,
    input  op_t                         i_op,
    input  logic    [      PIVOT_W-1:0] i_pivot,
    input  logic    [PIVOT_SHIFT_W-1:0] i_shift,
    input  work_c_t                     i_x,
    input  work_c_t                     i_a,
    input  work_c_t                     i_b,
    output logic                        o_valid,
    output op_t                         o_op,
    output work_c_t                     o_value
);

  localparam int STAGES = 8;
  localparam int PRODUCTS = 3;  // per part: p x, then the two terms of a b
  localparam int LOW_W = 15;
  localparam int TOTAL_W = 36 + 2 * LOW_W;

  typedef logic signed [15:0] half_t;

  typedef struct packed {
    logic signed [31:0] hh;
    logic signed [31:0] hl;
    logic signed [31:0] lh;
    logic [29:0]        ll;
  } partial_t;

  localparam int SHIFT_STAGE = 6;  // the shift is used after this stage

  logic [       STAGES-1:0] valid_r;
  op_t                      op_r    [       STAGES];
  logic [PIVOT_SHIFT_W-1:0] shift_r [SHIFT_STAGE+1];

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
  work_s_t pivot_r;
  work_c_t x_r;
  work_c_t a_r;
  work_c_t b_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      pivot_r <= work_s_t'({1'b0, i_pivot});
      x_r     <= i_x;
      a_r     <= i_a;
      b_r     <= i_b;
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  // Real part p xr - ar br + ai bi, imaginary part p xi - ar bi - ai br.
  partial_t [PRODUCTS-1:0] partial_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      partial_r[0][0] <= partials(pivot_r, x_r.re);
      partial_r[0][1] <= partials(a_r.re, b_r.re);
      partial_r[0][2] <= partials(a_r.im, b_r.im);
      partial_r[1][0] <= partials(pivot_r, x_r.im);
      partial_r[1][1] <= partials(a_r.re, b_r.im);
      partial_r[1][2] <= partials(a_r.im, b_r.re);
    end
  end

  // STAGE 2: MIDDLE TERMS AND FIRST PAIRS
  logic signed [32:0] mid_r      [2] [PRODUCTS];
  logic signed [33:0] high_pair_r[2];
  logic signed [31:0] high_last_r[2];
  logic signed [31:0] low_pair_r [2];
  logic        [29:0] low_last_r [2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        for (int n = 0; n < PRODUCTS; n++) begin
          mid_r[part][n] <= 33'($signed(partial_r[part][n].hl)) +
              33'($signed(partial_r[part][n].lh));
        end
        high_pair_r[part] <= 34'($signed(
            partial_r[part][0].hh
        )) - 34'($signed(
            partial_r[part][1].hh
        ));
        high_last_r[part] <= $signed(partial_r[part][2].hh);
        low_pair_r[part] <= 32'($signed(
            {1'b0, partial_r[part][0].ll}
        )) - 32'($signed(
            {1'b0, partial_r[part][1].ll}
        ));
        low_last_r[part] <= partial_r[part][2].ll;
      end
    end
  end

  // STAGE 3: HIGH AND LOW SUMS
  // The third product is added for the real part and subtracted for the
  // imaginary part.
  logic signed [34:0] high_r    [2];
  logic signed [32:0] low_r     [2];
  logic signed [33:0] mid_pair_r[2];
  logic signed [32:0] mid_last_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      high_r[0] <= 35'(high_pair_r[0]) + 35'(high_last_r[0]);
      high_r[1] <= 35'(high_pair_r[1]) - 35'(high_last_r[1]);
      low_r[0]  <= 33'(low_pair_r[0]) + 33'($signed({1'b0, low_last_r[0]}));
      low_r[1]  <= 33'(low_pair_r[1]) - 33'($signed({1'b0, low_last_r[1]}));
      for (int part = 0; part < 2; part++) begin
        mid_pair_r[part] <= 34'(mid_r[part][0]) - 34'(mid_r[part][1]);
        mid_last_r[part] <= mid_r[part][2];
      end
    end
  end

  // STAGE 4: MIDDLE SUM
  logic signed [34:0] high_4_r [2];
  logic signed [32:0] low_4_r  [2];
  logic signed [34:0] mid_sum_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      high_4_r <= high_r;
      low_4_r <= low_r;
      mid_sum_r[0] <= 35'(mid_pair_r[0]) + 35'(mid_last_r[0]);
      mid_sum_r[1] <= 35'(mid_pair_r[1]) - 35'(mid_last_r[1]);
    end
  end

  // STAGE 5: LOW CARRY INTO THE MIDDLE
  logic signed [     34:0] high_5_r    [2];
  logic signed [     35:0] mid_carry_r [2];
  logic        [LOW_W-1:0] low_bits_5_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      high_5_r <= high_4_r;
      for (int part = 0; part < 2; part++) begin
        mid_carry_r[part]  <= 36'(mid_sum_r[part]) + 36'(low_4_r[part] >>> LOW_W);
        low_bits_5_r[part] <= low_4_r[part][LOW_W-1:0];
      end
    end
  end

  // STAGE 6: MIDDLE CARRY INTO THE HIGH PART
  logic signed [TOTAL_W-1:0] total_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        total_r[part] <= $signed(
            {
              36'(high_5_r[part]) + 36'(mid_carry_r[part] >>> LOW_W),
              mid_carry_r[part][LOW_W-1:0],
              low_bits_5_r[part]
            }
        );
      end
    end
  end

  // STAGE 7: SHIFT AND CLAMP
  work_c_t value_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      value_r.re <= clamp_work(70'(total_r[0] >>> shift_r[SHIFT_STAGE]));
      value_r.im <= clamp_work(70'(total_r[1] >>> shift_r[SHIFT_STAGE]));
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      op_r[0]    <= i_op;
      shift_r[0] <= i_shift;
      for (int stage = 1; stage < STAGES; stage++) begin
        op_r[stage] <= op_r[stage-1];
      end
      for (int stage = 1; stage <= SHIFT_STAGE; stage++) begin
        shift_r[stage] <= shift_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_op    = op_r[STAGES-1];
  assign o_value = value_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid |-> (i_shift >= PIVOT_SHIFT_W'(1)) && (i_shift <= PIVOT_SHIFT_W'(PIVOT_W)));
`endif

endmodule
