// Exponent and reciprocal square root of one row's P_i, up to the last Newton product.
module tbr_irc_scale_root
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_enable,
    input  logic        [    PIVOT_W-1:0] i_pivot,
    input  logic        [   E_ONE_BITS:0] i_diag,     // E_ii.re
    output logic        [  ROW_EXP_W-1:0] o_row_exp,  // e_i, after stage 5
    output logic        [ROW_SCALE_W-1:0] o_seed,     // after stage 11
    output logic signed [   NEWTON_W-1:0] o_newton    // after stage 11
);

  localparam int LOW_W = 15;
  localparam int DIAG_W = E_ONE_BITS + 1;
  localparam int R_W = ROW_SCALE_W;

  // STAGE 0: OPERANDS
  logic [PIVOT_W-1:0] pivot_r;
  logic [ DIAG_W-1:0] e_diag_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      pivot_r  <= i_pivot;
      e_diag_r <= i_diag;
    end
  end

  // STAGE 1: PARTIAL PRODUCTS OF p_i E_ii
  logic [19:0] scale_hh_r;  // P_i is below 2^50, so 20 bits of the high product suffice
  logic [29:0] scale_hl_r;
  logic [29:0] scale_lh_r;
  logic [29:0] scale_ll_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      scale_hh_r <= 20'(30'(pivot_r[PIVOT_W-1:LOW_W]) * 30'(e_diag_r[DIAG_W-1:LOW_W]));
      scale_hl_r <= 30'(pivot_r[PIVOT_W-1:LOW_W]) * 30'(e_diag_r[LOW_W-1:0]);
      scale_lh_r <= 30'(pivot_r[LOW_W-1:0]) * 30'(e_diag_r[DIAG_W-1:LOW_W]);
      scale_ll_r <= 30'(pivot_r[LOW_W-1:0]) * 30'(e_diag_r[LOW_W-1:0]);
    end
  end

  // STAGE 2: MIDDLE TERM
  logic [30:0] scale_mid_r;
  logic [19:0] scale_hh_2_r;
  logic [29:0] scale_ll_2_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      scale_mid_r  <= 31'(scale_hl_r) + 31'(scale_lh_r);
      scale_hh_2_r <= scale_hh_r;
      scale_ll_2_r <= scale_ll_r;
    end
  end

  // STAGE 3: LOW CARRY
  logic [     31:0] scale_mid_3_r;
  logic [LOW_W-1:0] scale_low_3_r;
  logic [     19:0] scale_hh_3_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      scale_mid_3_r <= 32'(scale_mid_r) + 32'(scale_ll_2_r[29:LOW_W]);
      scale_low_3_r <= scale_ll_2_r[LOW_W-1:0];
      scale_hh_3_r  <= scale_hh_2_r;
    end
  end

  // STAGE 4: P_i
  logic [SCALE_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      product_r <= SCALE_W'({
        scale_hh_3_r + 20'(scale_mid_3_r[31:LOW_W]), scale_mid_3_r[LOW_W-1:0], scale_low_3_r
      });
    end
  end

  // STAGE 5: ROW EXPONENT
  logic [  SCALE_W-1:0] product_5_r;
  logic [ROW_EXP_W-1:0] row_exp_5_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      product_5_r <= product_r;
      row_exp_5_r <= ROW_EXP_W'((bit_length(64'(product_r)) - 1) / 2);
    end
  end

  // STAGE 6: MANTISSA
  // e_i is at least 8, so the mantissa is always a right shift of P_i.
  logic [R_W-1:0] mantissa_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      mantissa_r <= R_W'(product_5_r >> (2 * row_exp_5_r - 14));
    end
  end

  // STAGES 7 TO 11: RECIPROCAL SQUARE ROOT
  // y1 = (y0 v) >> 17 is formed as y0 + ((y0 (v - 2^17)) >> 17), which is
  // exact and keeps the product within 16 x 12 bits. The sum is taken in
  // tbr_irc_scale_entry.
  logic        [R_W-1:0] seed_r;
  logic        [R_W-1:0] mantissa_7_r;
  logic        [R_W-1:0] seed_8_r;
  logic        [R_W-1:0] mantissa_8_r;
  logic        [R_W-1:0] square_r;
  logic        [R_W-1:0] seed_9_r;
  logic        [   16:0] newton_u_r;
  logic        [R_W-1:0] seed_10_r;
  logic signed [   11:0] newton_d_r;
  logic        [R_W-1:0] seed_11_r;
  logic signed [   27:0] newton_p_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      seed_r       <= rsqrt_seed(mantissa_r[15:9]);
      mantissa_7_r <= mantissa_r;

      seed_8_r     <= seed_r;
      mantissa_8_r <= mantissa_7_r;
      square_r     <= R_W'((32'(seed_r) * 32'(seed_r)) >> 16);

      seed_9_r     <= seed_8_r;
      newton_u_r   <= 17'((32'(mantissa_8_r) * 32'(square_r)) >> 14);

      seed_10_r    <= seed_9_r;
      newton_d_r   <= 12'(18'sd65536 - 18'($signed({1'b0, newton_u_r})));

      seed_11_r    <= seed_10_r;
      newton_p_r   <= 28'($signed({1'b0, seed_10_r})) * 28'(newton_d_r);
    end
  end

  assign o_row_exp = row_exp_5_r;
  assign o_seed    = seed_11_r;
  assign o_newton  = newton_p_r;

endmodule
