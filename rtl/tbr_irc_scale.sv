// Row normalization of the eliminated transform into the whitening matrix W.
module tbr_irc_scale
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_enable,
    input  logic        i_valid,
    input  work_t       i_work,
    output logic        o_valid,
    output factor_out_t o_factor
);

  localparam int STAGES = 20;
  localparam int READ_STAGE = 12;  // the transform bank is read after this stage
  localparam int ALIGN_STAGE = 14;  // last reader of the row exponents
  localparam int EXPONENT_STAGE = 16;  // last reader of the smallest exponent
  localparam int LOW_W = 15;
  localparam int DIAG_W = E_ONE_BITS + 1;
  localparam int R_W = 16;
  localparam int T_W = 18;

  typedef logic signed [V_W-1:0] v_t;

  logic    [  STAGES-1:0]              valid_r;
  side_t                               side_r      [STAGES-1];
  logic    [READ_STAGE:0]              slot_pipe_r;

  // STAGE 0: LAST PIVOT AND TRANSFORM BANK
  // The transform is only needed once the row scales are known, so it waits
  // in one of two banks instead of travelling with the group.
  logic    [  MAX_RX-1:0][PIVOT_W-1:0] pivot_r;
  logic    [  MAX_RX-1:0][ DIAG_W-1:0] e_diag_r;
  work_c_t [  MAX_RX-1:0][ MAX_RX-1:0] bank_r      [       2];
  logic                                fill_slot_r;
  logic                                last_low;
  logic    [ PIVOT_W-1:0]              last_pivot;
  side_t                               side_in;

  always_comb begin
    last_low = ($signed(i_work.a[MAX_RX-1][MAX_RX-1].re) < work_s_t'({1'b0, i_work.floor_level}));
    last_pivot = last_low ? i_work.floor_level : PIVOT_W'(i_work.a[MAX_RX-1][MAX_RX-1].re);
    side_in = i_work.side;
    side_in.floored = i_work.side.floored || (last_low && (RX_W'(MAX_RX - 1) < i_work.side.rx));
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX - 1; i++) begin
        pivot_r[i] <= i_work.pivot[i];
      end
      pivot_r[MAX_RX-1] <= last_pivot;
      for (int i = 0; i < MAX_RX; i++) begin
        e_diag_r[i] <= DIAG_W'(i_work.e[i][i].re);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= 1'b0;
    end else if (i_enable && i_valid) begin
      fill_slot_r <= !fill_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k <= i; k++) begin
          bank_r[fill_slot_r][i][k] <= i_work.e[i][k];
        end
      end
    end
  end

  // STAGE 1: PARTIAL PRODUCTS OF p_i E_ii
  logic [MAX_RX-1:0][29:0] scale_hh_r;
  logic [MAX_RX-1:0][29:0] scale_hl_r;
  logic [MAX_RX-1:0][29:0] scale_lh_r;
  logic [MAX_RX-1:0][29:0] scale_ll_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        scale_hh_r[i] <= 30'(pivot_r[i][PIVOT_W-1:LOW_W]) * 30'(e_diag_r[i][DIAG_W-1:LOW_W]);
        scale_hl_r[i] <= 30'(pivot_r[i][PIVOT_W-1:LOW_W]) * 30'(e_diag_r[i][LOW_W-1:0]);
        scale_lh_r[i] <= 30'(pivot_r[i][LOW_W-1:0]) * 30'(e_diag_r[i][DIAG_W-1:LOW_W]);
        scale_ll_r[i] <= 30'(pivot_r[i][LOW_W-1:0]) * 30'(e_diag_r[i][LOW_W-1:0]);
      end
    end
  end

  // STAGE 2: MIDDLE TERM
  logic [MAX_RX-1:0][30:0] scale_mid_r;
  logic [MAX_RX-1:0][29:0] scale_hh_2_r;
  logic [MAX_RX-1:0][29:0] scale_ll_2_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        scale_mid_r[i] <= 31'(scale_hl_r[i]) + 31'(scale_lh_r[i]);
      end
      scale_hh_2_r <= scale_hh_r;
      scale_ll_2_r <= scale_ll_r;
    end
  end

  // STAGE 3: LOW CARRY
  logic [MAX_RX-1:0][     31:0] scale_mid_3_r;
  logic [MAX_RX-1:0][LOW_W-1:0] scale_low_3_r;
  logic [MAX_RX-1:0][     29:0] scale_hh_3_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        scale_mid_3_r[i] <= 32'(scale_mid_r[i]) + 32'(scale_ll_2_r[i][29:LOW_W]);
        scale_low_3_r[i] <= scale_ll_2_r[i][LOW_W-1:0];
      end
      scale_hh_3_r <= scale_hh_2_r;
    end
  end

  // STAGE 4: P_i
  logic [MAX_RX-1:0][SCALE_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        product_r[i] <= SCALE_W'({
          20'(scale_hh_3_r[i]) + 20'(scale_mid_3_r[i][31:LOW_W]),
          scale_mid_3_r[i][LOW_W-1:0],
          scale_low_3_r[i]
        });
      end
    end
  end

  // STAGE 5: ROW EXPONENT
  logic [MAX_RX-1:0][  SCALE_W-1:0] product_5_r;
  logic [MAX_RX-1:0][ROW_EXP_W-1:0] row_exp_5_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      product_5_r <= product_r;
      for (int i = 0; i < MAX_RX; i++) begin
        row_exp_5_r[i] <= ROW_EXP_W'((bit_length(64'(product_r[i])) - 1) / 2);
      end
    end
  end

  // STAGE 6: MANTISSA AND SMALLEST EXPONENT
  // e_i is at least 8, so the mantissa is always a right shift of P_i.
  logic [   MAX_RX-1:0][      R_W-1:0] mantissa_r;
  logic [   MAX_RX-1:0][ROW_EXP_W-1:0] row_exp_r  [   6:ALIGN_STAGE];
  logic [ROW_EXP_W-1:0]                exp_min_r  [6:EXPONENT_STAGE];
  logic [ROW_EXP_W-1:0]                exp_min;

  always_comb begin
    exp_min = row_exp_5_r[0];
    for (int i = 1; i < MAX_RX; i++) begin
      if ((RX_W'(i) < side_r[5].rx) && (row_exp_5_r[i] < exp_min)) begin
        exp_min = row_exp_5_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        mantissa_r[i] <= R_W'(product_5_r[i] >> (2 * row_exp_5_r[i] - 14));
      end
      row_exp_r[6] <= row_exp_5_r;
      exp_min_r[6] <= exp_min;
      for (int stage = 7; stage <= ALIGN_STAGE; stage++) begin
        row_exp_r[stage] <= row_exp_r[stage-1];
      end
      for (int stage = 7; stage <= EXPONENT_STAGE; stage++) begin
        exp_min_r[stage] <= exp_min_r[stage-1];
      end
    end
  end

  function automatic logic [R_W-1:0] clamp_scale(input logic signed [17:0] value);
    return (value > 18'sd65535) ? 16'hFFFF : R_W'(value);
  endfunction

  // STAGES 7 TO 12: RECIPROCAL SQUARE ROOT
  // y1 = (y0 v) >> 17 is formed as y0 + ((y0 (v - 2^17)) >> 17), which is
  // exact and keeps the product within 16 x 12 bits.
  logic [MAX_RX-1:0][R_W-1:0] seed_r;
  logic [MAX_RX-1:0][R_W-1:0] mantissa_7_r;
  logic [MAX_RX-1:0][R_W-1:0] seed_8_r;
  logic [MAX_RX-1:0][R_W-1:0] mantissa_8_r;
  logic [MAX_RX-1:0][R_W-1:0] square_r;
  logic [MAX_RX-1:0][R_W-1:0] seed_9_r;
  logic [MAX_RX-1:0][   16:0] newton_u_r;
  logic [MAX_RX-1:0][R_W-1:0] seed_10_r;
  logic signed [11:0] newton_d_r [MAX_RX];
  logic [MAX_RX-1:0][R_W-1:0] seed_11_r;
  logic signed [27:0] newton_p_r [MAX_RX];
  logic [MAX_RX-1:0][R_W-1:0] row_scale_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        seed_r[i]       <= rsqrt_seed(mantissa_r[i][15:9]);
        mantissa_7_r[i] <= mantissa_r[i];

        seed_8_r[i]     <= seed_r[i];
        mantissa_8_r[i] <= mantissa_7_r[i];
        square_r[i]     <= R_W'((32'(seed_r[i]) * 32'(seed_r[i])) >> 16);

        seed_9_r[i]     <= seed_8_r[i];
        newton_u_r[i]   <= 17'((32'(mantissa_8_r[i]) * 32'(square_r[i])) >> 14);

        seed_10_r[i]    <= seed_9_r[i];
        newton_d_r[i]   <= 12'(18'sd65536 - 18'($signed({1'b0, newton_u_r[i]})));

        seed_11_r[i]    <= seed_10_r[i];
        newton_p_r[i]   <= 28'($signed({1'b0, seed_10_r[i]})) * 28'(newton_d_r[i]);

        row_scale_r[i]  <= clamp_scale(18'({2'b0, seed_11_r[i]}) + 18'(newton_p_r[i] >>> 17));
      end
    end
  end

  // STAGE 13: PARTIAL PRODUCTS OF E_ik r_i
  work_c_t     [MAX_RX-1:0][MAX_RX-1:0] read_bank;
  logic signed [      31:0]             v_high_r  [MAX_RX][MAX_RX][2];
  logic        [      30:0]             v_low_r   [MAX_RX][MAX_RX][2];

  assign read_bank = bank_r[slot_pipe_r[READ_STAGE]];

  function automatic work_s_t part_of(input work_c_t value, input int part);
    return (part == 0) ? value.re : value.im;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k <= i; k++) begin
          for (int part = 0; part < 2; part++) begin
            v_high_r[i][k][part] <= 32'($signed(
                part_of(read_bank[i][k], part) >>> LOW_W
            )) * 32'($signed(
                {1'b0, row_scale_r[i]}
            ));
            v_low_r[i][k][part] <= 31'(part_of(
                read_bank[i][k], part
            ) & work_s_t'(16'h7FFF)) * 31'(row_scale_r[i]);
          end
        end
      end
    end
  end

  // STAGE 14: FULL PRODUCT
  v_t v_full_r[MAX_RX][MAX_RX][2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k <= i; k++) begin
          for (int part = 0; part < 2; part++) begin
            v_full_r[i][k][part] <= $signed(
                {
                  32'(v_high_r[i][k][part]) + 32'(v_low_r[i][k][part] >> LOW_W),
                  v_low_r[i][k][part][LOW_W-1:0]
                }
            );
          end
        end
      end
    end
  end

  // STAGE 15: ROW ALIGNMENT
  v_t v_aligned_r[MAX_RX][MAX_RX][2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k <= i; k++) begin
          for (int part = 0; part < 2; part++) begin
            v_aligned_r[i][k][part] <= v_full_r[i][k][part] >>> (row_exp_r[14][i] - exp_min_r[14]);
          end
        end
      end
    end
  end

  // STAGE 16: MAGNITUDE OF THE LARGEST PART
  v_t             v_16_r   [MAX_RX][MAX_RX][2];
  logic [V_W-1:0] mag_or_r;
  logic [V_W-1:0] mag_or;

  always_comb begin
    mag_or = '0;
    for (int i = 0; i < MAX_RX; i++) begin
      for (int k = 0; k <= i; k++) begin
        for (int part = 0; part < 2; part++) begin
          if (RX_W'(i) < side_r[15].rx) begin
            mag_or |= (v_aligned_r[i][k][part] < 0) ? V_W'(-v_aligned_r[i][k][part]) :
                V_W'(v_aligned_r[i][k][part]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      mag_or_r <= mag_or;
      v_16_r   <= v_aligned_r;
    end
  end

  // STAGE 17: GROUP EXPONENT
  v_t                v_17_r   [MAX_RX][MAX_RX][2];
  logic        [5:0] length_r;
  logic signed [7:0] q_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      v_17_r <= v_16_r;
      length_r <= 6'(bit_length(64'(mag_or_r)));
      q_r <= 8'($signed(
          side_r[16].turn
      )) + 8'(Q_OFFSET) + 8'(exp_min_r[16]) - 8'(bit_length(
          64'(mag_or_r)
      ));
    end
  end

  // STAGE 18: SHIFT TO ONE BIT ABOVE THE ROUNDING
  logic signed [T_W-1:0] t_r[MAX_RX][MAX_RX][2];
  logic [SIGMA2_W-1:0] sigma2_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k <= i; k++) begin
          for (int part = 0; part < 2; part++) begin
            t_r[i][k][part] <= T_W'(v_17_r[i][k][part] >>> (length_r - 6'd16));
          end
        end
      end
      if (q_r < 0) begin
        sigma2_r <= '0;
      end else if (q_r >= 8'sd16) begin
        sigma2_r <= '1;
      end else begin
        sigma2_r <= SIGMA2_W'(1) << (2 * q_r);
      end
    end
  end

  // STAGE 19: ROUNDING AND RESULT
  function automatic logic signed [SAMPLE_W-1:0] round_white(input logic signed [T_W-1:0] value);
    logic signed [T_W-1:0] rounded;
    rounded = (value + T_W'(1)) >>> 1;
    if (rounded > T_W'(32767)) begin
      return 16'sd32767;
    end else if (rounded < -T_W'(32768)) begin
      return -16'sd32768;
    end
    return SAMPLE_W'(rounded);
  endfunction

  factor_out_t result_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      result_r                 <= '0;
      result_r.factor.rx       <= side_r[18].rx;
      result_r.factor.carrier  <= side_r[18].carrier;
      result_r.factor.group_id <= side_r[18].group_id;
      if (side_r[18].irc && side_r[18].degenerate) begin
        result_r.pivot <= 1'b1;
      end else if (side_r[18].irc) begin
        result_r.factor.irc <= 1'b1;
        result_r.sigma2     <= sigma2_r;
        result_r.pivot      <= side_r[18].floored;
        for (int i = 0; i < MAX_RX; i++) begin
          for (int k = 0; k <= i; k++) begin
            if (RX_W'(i) < side_r[18].rx) begin
              result_r.factor.w[i][k].re <= round_white(t_r[i][k][0]);
              result_r.factor.w[i][k].im <= round_white(t_r[i][k][1]);
            end
          end
        end
      end
    end
  end

  // CONTROL AND SIDEBAND
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      side_r[0]      <= side_in;
      slot_pipe_r[0] <= fill_slot_r;
      for (int stage = 1; stage < STAGES - 1; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
      for (int stage = 1; stage <= READ_STAGE; stage++) begin
        slot_pipe_r[stage] <= slot_pipe_r[stage-1];
      end
    end
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_factor = result_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid |-> (valid_r[6:0] == '0));
  a_mantissa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[6] && side_r[6].irc && !side_r[6].degenerate |-> mantissa_r[0][15:14] != 2'b00);
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[17] && side_r[17].irc && !side_r[17].degenerate |-> length_r >= 6'd32);
`endif

endmodule
