// One entry of V and W, from the banked row transform entry and the row scale.
module tbr_irc_scale_entry
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_enable,
    input  logic                          i_write,      // stage 0
    input  logic                          i_fill_slot,
    input  work_c_t                       i_e,          // E_ik
    input  logic                          i_read_slot,  // stage 12
    input  logic        [ROW_SCALE_W-1:0] i_seed,
    input  logic signed [   NEWTON_W-1:0] i_newton,
    input  logic        [  ROW_EXP_W-1:0] i_align,      // stage 14, e_i - e_min
    input  logic        [            5:0] i_length,     // stage 17
    input  logic                          i_keep,       // stage 18
    output logic        [        V_W-1:0] o_magnitude,  // after stage 16
    output cplx16_t                       o_w           // after stage 19
);

  localparam int LOW_W = 15;
  localparam int R_W = ROW_SCALE_W;
  localparam int T_W = 18;

  typedef logic signed [V_W-1:0] v_t;

  // STAGE 0: TRANSFORM BANK
  // The transform is only needed once the row scale is known, so it waits
  // in one of two banks instead of travelling with the group.
  work_c_t bank_r[2];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      bank_r[i_fill_slot] <= i_e;
    end
  end

  // STAGE 12: ROW SCALE
  // Every entry forms its own copy of r_i, so that no multiplier is fed from
  // a port.
  function automatic logic [R_W-1:0] clamp_scale(input logic signed [17:0] value);
    return (value > 18'sd65535) ? 16'hFFFF : R_W'(value);
  endfunction

  logic [R_W-1:0] row_scale_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      row_scale_r <= clamp_scale(18'({2'b0, i_seed}) + 18'(i_newton >>> 17));
    end
  end

  // STAGE 13: PARTIAL PRODUCTS OF E_ik r_i
  work_c_t            read_bank;
  logic signed [31:0] v_high_r  [2];
  logic        [30:0] v_low_r   [2];

  assign read_bank = bank_r[i_read_slot];

  function automatic work_s_t part_of(input work_c_t value, input int part);
    return (part == 0) ? value.re : value.im;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        v_high_r[part] <= 32'($signed(
            part_of(read_bank, part) >>> LOW_W
        )) * 32'($signed(
            {1'b0, row_scale_r}
        ));
        v_low_r[part] <= 31'(part_of(read_bank, part) & work_s_t'(16'h7FFF)) * 31'(row_scale_r);
      end
    end
  end

  // STAGE 14: FULL PRODUCT
  v_t v_full_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        v_full_r[part] <=
            $signed({32'(v_high_r[part]) + 32'(v_low_r[part] >> LOW_W), v_low_r[part][LOW_W-1:0]});
      end
    end
  end

  // STAGE 15: ROW ALIGNMENT
  v_t v_aligned_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        v_aligned_r[part] <= v_full_r[part] >>> i_align;
      end
    end
  end

  // STAGE 16: MAGNITUDE OF THE LARGER PART
  v_t             v_16_r      [2];
  logic [V_W-1:0] magnitude_r;
  logic [V_W-1:0] magnitude;

  always_comb begin
    magnitude = '0;
    for (int part = 0; part < 2; part++) begin
      magnitude |= (v_aligned_r[part] < 0) ? V_W'(-v_aligned_r[part]) : V_W'(v_aligned_r[part]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      magnitude_r <= magnitude;
      v_16_r      <= v_aligned_r;
    end
  end

  // STAGE 17: GROUP EXPONENT
  v_t v_17_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      v_17_r <= v_16_r;
    end
  end

  // STAGE 18: SHIFT TO ONE BIT ABOVE THE ROUNDING
  logic signed [T_W-1:0] t_r[2];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        t_r[part] <= T_W'(v_17_r[part] >>> (i_length - 6'd16));
      end
    end
  end

  // STAGE 19: ROUNDING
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

  cplx16_t w_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (i_keep) begin
        w_r.re <= round_white(t_r[0]);
        w_r.im <= round_white(t_r[1]);
      end else begin
        w_r <= '0;
      end
    end
  end

  assign o_magnitude = magnitude_r;
  assign o_w         = w_r;

endmodule
