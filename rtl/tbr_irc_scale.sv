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

  logic  [  STAGES-1:0] valid_r;
  side_t                side_r      [STAGES-1];
  logic  [READ_STAGE:0] slot_pipe_r;

  // STAGE 0: LAST PIVOT
  logic                 fill_slot_r;
  logic                 last_low;
  logic  [ PIVOT_W-1:0] last_pivot;
  side_t                side_in;

  always_comb begin
    last_low = ($signed(i_work.a[MAX_RX-1][MAX_RX-1].re) < work_s_t'({1'b0, i_work.floor_level}));
    last_pivot = last_low ? i_work.floor_level : PIVOT_W'(i_work.a[MAX_RX-1][MAX_RX-1].re);
    side_in = i_work.side;
    side_in.floored = i_work.side.floored || (last_low && (RX_W'(MAX_RX - 1) < i_work.side.rx));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= 1'b0;
    end else if (i_enable && i_valid) begin
      fill_slot_r <= !fill_slot_r;
    end
  end

  // STAGES 1 TO 11: ROW EXPONENTS AND RECIPROCAL SQUARE ROOTS
  logic        [MAX_RX-1:0][  ROW_EXP_W-1:0] row_exp;
  logic        [MAX_RX-1:0][ROW_SCALE_W-1:0] seed;
  logic signed [MAX_RX-1:0][   NEWTON_W-1:0] newton;

  for (genvar row = 0; row < MAX_RX; row++) begin : g_root
    tbr_irc_scale_root u_root (
        .i_clk    (i_clk),
        .i_enable (i_enable),
        .i_pivot  ((row == MAX_RX - 1) ? last_pivot : i_work.pivot[row]),
        .i_diag   (i_work.e[row][row].re[E_ONE_BITS:0]),
        .o_row_exp(row_exp[row]),
        .o_seed   (seed[row]),
        .o_newton (newton[row])
    );
  end

  // STAGE 6: SMALLEST EXPONENT
  logic [   MAX_RX-1:0][ROW_EXP_W-1:0] row_exp_r[   6:ALIGN_STAGE];
  logic [ROW_EXP_W-1:0]                exp_min_r[6:EXPONENT_STAGE];
  logic [ROW_EXP_W-1:0]                exp_min;

  always_comb begin
    exp_min = row_exp[0];
    for (int i = 1; i < MAX_RX; i++) begin
      if ((RX_W'(i) < side_r[5].rx) && (row_exp[i] < exp_min)) begin
        exp_min = row_exp[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      row_exp_r[6] <= row_exp;
      exp_min_r[6] <= exp_min;
      for (int stage = 7; stage <= ALIGN_STAGE; stage++) begin
        row_exp_r[stage] <= row_exp_r[stage-1];
      end
      for (int stage = 7; stage <= EXPONENT_STAGE; stage++) begin
        exp_min_r[stage] <= exp_min_r[stage-1];
      end
    end
  end

  // STAGES 12 TO 19: ENTRIES OF V AND W
  logic   [MAX_RX-1:0][V_W-1:0] magnitude;
  white_t                       white;
  logic                         keep;
  logic   [       5:0]          length_r;

  assign keep = side_r[18].irc && !side_r[18].degenerate;

  for (genvar row = 0; row < MAX_RX; row++) begin : g_row
    logic [V_W-1:0] entry_magnitude[row+1];
    logic [V_W-1:0] row_magnitude;

    for (genvar k = 0; k <= row; k++) begin : g_entry
      tbr_irc_scale_entry u_entry (
          .i_clk      (i_clk),
          .i_enable   (i_enable),
          .i_write    (i_enable && i_valid),
          .i_fill_slot(fill_slot_r),
          .i_e        (i_work.e[row][k]),
          .i_read_slot(slot_pipe_r[READ_STAGE]),
          .i_seed     (seed[row]),
          .i_newton   (newton[row]),
          .i_align    (ROW_EXP_W'(row_exp_r[ALIGN_STAGE][row] - exp_min_r[ALIGN_STAGE])),
          .i_length   (length_r),
          .i_keep     (keep && (RX_W'(row) < side_r[18].rx)),
          .o_magnitude(entry_magnitude[k]),
          .o_w        (white[row][k])
      );
    end

    for (genvar k = row + 1; k < MAX_RX; k++) begin : g_upper
      assign white[row][k] = '0;
    end

    always_comb begin
      row_magnitude = '0;
      for (int k = 0; k <= row; k++) begin
        row_magnitude |= entry_magnitude[k];
      end
    end

    assign magnitude[row] = row_magnitude;
  end

  // STAGE 17: GROUP EXPONENT
  // The entry magnitudes are registered unmasked, and rows past rx are left out here.
  logic        [V_W-1:0] mag_or;
  logic signed [    7:0] q_r;

  always_comb begin
    mag_or = '0;
    for (int i = 0; i < MAX_RX; i++) begin
      if (RX_W'(i) < side_r[16].rx) begin
        mag_or |= magnitude[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      length_r <= 6'(bit_length(64'(mag_or)));
      q_r <= 8'($signed(
          side_r[16].turn
      )) + 8'(Q_OFFSET) + 8'(exp_min_r[16]) - 8'(bit_length(
          64'(mag_or)
      ));
    end
  end

  // STAGE 18: NOISE SCALE
  logic [SIGMA2_W-1:0] sigma2_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (q_r < 0) begin
        sigma2_r <= '0;
      end else if (q_r >= 8'sd16) begin
        sigma2_r <= '1;
      end else begin
        sigma2_r <= SIGMA2_W'(1) << (2 * q_r);
      end
    end
  end

  // STAGE 19: RESULT
  // W is registered in the entries, which clear it for a group that is not whitened.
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

  always_comb begin
    o_factor          = result_r;
    o_factor.factor.w = white;
  end

  assign o_valid = valid_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid |-> (valid_r[6:0] == '0));
  // A row exponent of 7 or more leaves the leading one of the first row's
  // mantissa in bit 14 or 15.
  a_mantissa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[6] && side_r[6].irc && !side_r[6].degenerate |-> row_exp_r[6][0] >= ROW_EXP_W'(7));
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[17] && side_r[17].irc && !side_r[17].degenerate |-> length_r >= 6'd32);
`endif

endmodule
