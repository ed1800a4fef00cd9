// Noise scaling of tbr_qr: turns a group into the initial columns of [H; sigma I].
module tbr_qr_scale
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    // Only tbr_irc uses the covariance, so it is ignored here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  grp_rec_t                  i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_side_valid,
    output qr_side_t                  o_side,
    output logic                      o_valid,
    output logic                      o_first,
    output cplx_entry_t [QR_ROWS-1:0] o_rows,
    output col_meta_t                 o_meta
);

  localparam int PROD_W = 32;
  localparam int GEN_SLOT_W = 3;

  typedef struct packed {
    job_t                                 job;
    logic [GROUP_ID_W-1:0]                group_id;
    cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] h;
  } grp_keep_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    logic [RX_W-1:0]    rx;
    logic [QAM_W-1:0]   qam;
  } shape_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } cplx_prod_t;

  // NOISE LEVEL PIPELINE
  logic                                         valid_0_r;
  grp_keep_t                                    keep_0_r;
  logic        [  SIGMA2_W-1:0]                 sigma2_0_r;
  logic                                         valid_1_r;
  grp_keep_t                                    keep_1_r;
  logic        [MAX_LAYERS-1:0][  SAMPLE_W-1:0] hmag_1_r;
  logic        [  SIGMA2_W-1:0]                 sigma2_1_r;
  logic        [ G_SHIFT_W-1:0]                 shift_1_r;
  logic                                         valid_2_r;
  grp_keep_t                                    keep_2_r;
  logic        [ G_SHIFT_W-1:0]                 shift_2_r;
  logic        [       T_W-1:0]                 rsqrt_2_r;
  logic        [MAX_LAYERS-1:0][           4:0] hbits_2_r;
  logic                                         valid_3_r;
  // The group id has left with the sideband by this stage.
  /* verilator lint_off UNUSEDSIGNAL */
  grp_keep_t                                    keep_3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ G_SHIFT_W-1:0]                 shift_3_r;
  logic        [       T_W-1:0]                 rsqrt_3_r;
  logic        [          31:0]                 scale_3_r;
  logic        [MAX_LAYERS-1:0][           4:0] hbits_3_r;
  logic                                         valid_4_r;
  logic        [  SAMPLE_W-1:0]                 scale_4_r;
  logic        [MAX_LAYERS-1:0][           4:0] hbits_4_r;
  logic        [ G_SHIFT_W-1:0]                 shift_4_r;
  logic        [       T_W-1:0]                 rsqrt_4_r;
  cplx16_t     [    MAX_RX-1:0][MAX_LAYERS-1:0] h_4_r;
  shape_t                                       shape_4_r;
  logic        [MAX_LAYERS-1:0][  SAMPLE_W-1:0] hmag;
  logic        [MAX_LAYERS-1:0][           3:0] data_shift;

  logic        [  SIGMA2_W-1:0]                 sigma2_floor;
  logic        [           5:0]                 lead_zeros;
  // Only the table index and the rounded scale are taken from these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  SIGMA2_W-1:0]                 sigma2_norm;
  logic        [          32:0]                 scale_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       T_W-1:0]                 rsqrt_value;

  // COLUMN GENERATOR STATE
  logic                                         gen_active_r;
  logic        [GEN_SLOT_W-1:0]                 gen_slot_r;
  cplx16_t     [    MAX_RX-1:0][MAX_LAYERS-1:0] gen_h_r;
  shape_t                                       gen_shape_r;
  logic        [ G_SHIFT_W-1:0]                 gen_shift_r;
  logic        [       T_W-1:0]                 gen_rsqrt_r;
  logic        [          15:0]                 gen_scale_r;
  logic                                         gen_start;
  logic                                         gen_last;

  // PRODUCT STAGE
  logic                                         prod_valid_r;
  logic        [GEN_SLOT_W-1:0]                 prod_slot_r;
  cplx_prod_t  [    MAX_RX-1:0]                 prod_r;
  shape_t                                       prod_shape_r;
  logic        [ G_SHIFT_W-1:0]                 prod_shift_r;
  logic        [       T_W-1:0]                 prod_rsqrt_r;
  logic        [MAX_LAYERS-1:0]                 col_h;

  logic        [MAX_LAYERS-1:0][           3:0] gen_data_shift_r;
  logic        [           3:0]                 prod_data_shift_r;

  // ROUNDING STAGE
  logic                                         round_valid_r;
  logic        [GEN_SLOT_W-1:0]                 round_slot_r;
  cplx_prod_t  [    MAX_RX-1:0]                 round_r;
  shape_t                                       round_shape_r;
  logic        [       T_W-1:0]                 round_rsqrt_r;
  logic        [           3:0]                 round_data_shift_r;
  cplx_prod_t  [    MAX_RX-1:0]                 round_nxt;

  cplx_entry_t [   QR_ROWS-1:0]                 rows_nxt;
  col_meta_t                                    meta_nxt;

  function automatic logic [5:0] count_lead_zeros(input logic [31:0] value);
    logic [5:0] count;
    logic       found;
    count = 6'd32;
    found = 1'b0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      if (!found && value[bit_index]) begin
        count = 6'(31 - bit_index);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic [SAMPLE_W-1:0] magnitude(input logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? SAMPLE_W'(-value) : SAMPLE_W'(value);
  endfunction

  function automatic logic [4:0] bit_length(input logic [15:0] value);
    logic [4:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      if (value[bit_index]) begin
        length = 5'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Extra left scaling of the data columns: as large as the entries allow,
  // at most 10 so that MC << b fits, and leaving a right shift of at least 1.
  function automatic logic [3:0] data_scale(input logic [4:0] hbits, input logic [4:0] sbits,
                                            input logic [G_SHIFT_W-1:0] shift);
    int room;
    room = 40 - int'(hbits) - int'(sbits) - int'(shift);
    if (room > 10) room = 10;
    if (room > 17 - int'(shift)) room = 17 - int'(shift);
    if (room < 0) room = 0;
    return 4'(room);
  endfunction

  function automatic logic signed [PROD_W-1:0] shift_round(input logic signed [PROD_W-1:0] value,
                                                           input logic [G_SHIFT_W-1:0] shift,
                                                           input logic [3:0] extra);
    logic        [       4:0] amount;
    logic signed [PROD_W-1:0] half;
    amount = 5'd18 - 5'(shift) - 5'(extra);
    half   = PROD_W'(1) <<< (amount - 5'd1);
    return (value + half) >>> amount;
  endfunction

  function automatic logic signed [ENTRY_W-1:0] clip(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(CLIP)) return ENTRY_W'(CLIP);
    if (value < -PROD_W'(CLIP)) return -ENTRY_W'(CLIP);
    return ENTRY_W'(value);
  endfunction

  // RSQRT TABLE
  tbr_qr_rsqrt u_rsqrt (
      .i_index(sigma2_norm[31:24]),
      .o_value(rsqrt_value)
  );

  // NOISE LEVEL
  assign sigma2_floor = (sigma2_0_r < SIGMA2_W'(SIGMA2_FLOOR)) ? SIGMA2_W'(SIGMA2_FLOOR) : sigma2_0_r;
  assign lead_zeros = count_lead_zeros(sigma2_floor);
  assign sigma2_norm = sigma2_1_r << {shift_1_r, 1'b0};

  always_comb begin
    hmag = '0;
    for (int rx = 0; rx < MAX_RX; rx++) begin
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        if (RX_W'(rx) < keep_0_r.job.desc.rx && LAYER_W'(layer) < keep_0_r.job.desc.layers) begin
          hmag[layer] = hmag[layer] | magnitude(keep_0_r.h[rx][layer].re) |
              magnitude(keep_0_r.h[rx][layer].im);
        end
      end
    end
  end

  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      data_shift[layer] = data_scale(hbits_4_r[layer], bit_length(scale_4_r), shift_4_r);
    end
  end
  assign scale_round = ({1'b0, scale_3_r} + 33'h0_0000_8000) >> 16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_0_r <= 1'b0;
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
    end else begin
      valid_4_r <= valid_3_r;
      valid_0_r <= i_start;
      valid_1_r <= valid_0_r;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    keep_0_r   <= '{job: i_grp.job, group_id: i_grp.group_id, h: i_grp.h};
    sigma2_0_r <= i_grp.sigma2;
    keep_1_r   <= keep_0_r;
    hmag_1_r   <= hmag;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      hbits_2_r[layer] <= bit_length(hmag_1_r[layer]);
    end
    hbits_3_r <= hbits_2_r;
    hbits_4_r <= hbits_3_r;
    scale_4_r <= scale_round[15:0];
    shift_4_r <= shift_3_r;
    rsqrt_4_r <= rsqrt_3_r;
    h_4_r <= keep_3_r.h;
    shape_4_r <= '{
        layers: keep_3_r.job.desc.layers,
        rx: keep_3_r.job.desc.rx,
        qam: keep_3_r.job.desc.qam
    };
    sigma2_1_r <= sigma2_floor;
    shift_1_r <= G_SHIFT_W'(lead_zeros >> 1);
    keep_2_r <= keep_1_r;
    shift_2_r <= shift_1_r;
    rsqrt_2_r <= rsqrt_value;
    keep_3_r <= keep_2_r;
    shift_3_r <= shift_2_r;
    rsqrt_3_r <= rsqrt_2_r;
    scale_3_r <= 32'(qam_cm(keep_2_r.job.desc.qam)) * 32'(rsqrt_2_r);
  end

  assign o_side_valid    = valid_2_r;
  assign o_side.job      = keep_2_r.job;
  assign o_side.group_id = keep_2_r.group_id;
  assign o_side.shift    = shift_2_r;

  // COLUMN GENERATOR
  assign gen_start       = valid_4_r;
  assign gen_last        = (gen_slot_r == GEN_SLOT_W'(QR_COLS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_slot_r   <= '0;
    end else begin
      if (gen_start) begin
        gen_active_r <= 1'b1;
        gen_slot_r   <= '0;
      end else if (gen_active_r) begin
        gen_active_r <= !gen_last;
        gen_slot_r   <= gen_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_start) begin
      gen_h_r          <= h_4_r;
      gen_shape_r      <= shape_4_r;
      gen_shift_r      <= shift_4_r;
      gen_rsqrt_r      <= rsqrt_4_r;
      gen_scale_r      <= scale_4_r;
      gen_data_shift_r <= data_shift;
    end
  end

  // PRODUCTS
  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      col_h[layer] = (gen_slot_r == GEN_SLOT_W'(layer));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= gen_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_slot_r <= gen_slot_r;
    prod_shape_r <= gen_shape_r;
    prod_shift_r <= gen_shift_r;
    prod_rsqrt_r <= gen_rsqrt_r;
    prod_data_shift_r <= '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (col_h[layer]) begin
        prod_data_shift_r <= gen_data_shift_r[layer];
      end
    end
    for (int rx = 0; rx < MAX_RX; rx++) begin
      prod_r[rx].re <= '0;
      prod_r[rx].im <= '0;
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        if (col_h[layer]) begin
          prod_r[rx].re <= PROD_W'(gen_h_r[rx][layer].re) * $signed({1'b0, gen_scale_r});
          prod_r[rx].im <= PROD_W'(gen_h_r[rx][layer].im) * $signed({1'b0, gen_scale_r});
        end
      end
    end
  end

  // ROUNDING
  always_comb begin
    for (int rx = 0; rx < MAX_RX; rx++) begin
      round_nxt[rx].re = shift_round(prod_r[rx].re, prod_shift_r, prod_data_shift_r);
      round_nxt[rx].im = shift_round(prod_r[rx].im, prod_shift_r, prod_data_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_valid_r <= 1'b0;
    end else begin
      round_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    round_slot_r       <= prod_slot_r;
    round_r            <= round_nxt;
    round_shape_r      <= prod_shape_r;
    round_rsqrt_r      <= prod_rsqrt_r;
    round_data_shift_r <= prod_data_shift_r;
  end

  // COLUMN ASSEMBLY
  always_comb begin
    logic [LAYER_W-1:0] layers;
    logic [RX_W-1:0]    rx_count;
    layers      = round_shape_r.layers;
    rx_count    = round_shape_r.rx;
    rows_nxt    = '0;
    meta_nxt    = '0;
    meta_nxt.id = round_slot_r;
    if (round_slot_r < GEN_SLOT_W'(MAX_LAYERS)) begin
      meta_nxt.scale  = round_data_shift_r;
      meta_nxt.unused = (LAYER_W'(round_slot_r) >= layers);
      if (LAYER_W'(round_slot_r) < layers) begin
        for (int rx = 0; rx < MAX_RX; rx++) begin
          if (RX_W'(rx) < rx_count) begin
            rows_nxt[rx].re = clip(round_r[rx].re);
            rows_nxt[rx].im = clip(round_r[rx].im);
          end
        end
        for (int layer = 0; layer < MAX_LAYERS; layer++) begin
          if (round_slot_r == GEN_SLOT_W'(layer)) begin
            rows_nxt[MAX_RX+layer].re = ENTRY_W'(qam_mc(round_shape_r.qam)) <<< round_data_shift_r;
          end
        end
      end
    end else begin
      for (int rx = 0; rx < MAX_RX; rx++) begin
        if (round_slot_r == GEN_SLOT_W'(MAX_LAYERS + rx) && RX_W'(rx) < rx_count) begin
          rows_nxt[rx].re = ENTRY_W'({round_rsqrt_r, 5'd0});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= round_valid_r;
      o_first <= round_valid_r && (round_slot_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_rows <= rows_nxt;
    o_meta <= meta_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_start |-> !gen_active_r || gen_last);
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_1_r |-> shift_1_r <= G_SHIFT_W'(13));
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_2_r |-> rsqrt_2_r >= T_W'(16400))
  else $error("rsqrt %0d from sigma2 %h shift %0d", rsqrt_2_r, sigma2_1_r, shift_1_r);
`endif

endmodule
