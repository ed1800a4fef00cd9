// Output stage of tbr_qr: gain removal, masks, rank flags and record assembly.
module tbr_qr_out
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_adv,
    input  logic     i_valid,
    input  logic     i_first,
    // The rows of the last step are spent, only side values and metadata count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_t     i_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qr_side_t i_side,      // head of the sideband FIFO
    output logic     o_side_pop,
    output logic     o_valid,
    output qr_rec_t  o_qr
);

  localparam int PROD_W = 32;

  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    prod_t im;
    prod_t re;
  } cplx_prod_t;

  // COLLECTION
  logic       [     COL_W-1:0]                  slot_r;
  logic                                         full_r;
  cplx16_t    [   QR_COLS-1:0][ MAX_LAYERS-1:0] side_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] pos_r;
  logic       [     COL_W-1:0]                  slot;

  // SORTED VALUES
  logic                                         sort_valid_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] perm_r;
  logic       [MAX_LAYERS-1:0][   SAMPLE_W-1:0] diag_r;
  cplx16_t    [MAX_LAYERS-1:0][ MAX_LAYERS-1:0] off_r;
  cplx16_t    [MAX_LAYERS-1:0][     MAX_RX-1:0] gain_in_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] perm_nxt;

  // GAIN PRODUCTS
  logic                                         prod_valid_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] prod_perm_r;
  prod_t      [MAX_LAYERS-1:0]                  diag_prod_r;
  cplx_prod_t [MAX_LAYERS-1:0][ MAX_LAYERS-1:0] off_prod_r;
  cplx_prod_t [MAX_LAYERS-1:0][     MAX_RX-1:0] g_prod_r;

  // ROUNDED VALUES
  logic                                         fix_valid_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] fix_perm_r;
  logic       [MAX_LAYERS-1:0][   SAMPLE_W-1:0] diag_fix_r;
  cplx16_t    [MAX_LAYERS-1:0][ MAX_LAYERS-1:0] off_fix_r;
  cplx16_t    [MAX_LAYERS-1:0][     MAX_RX-1:0] g_fix_r;

  function automatic prod_t gain_product(input logic signed [SAMPLE_W-1:0] value, input int step);
    prod_t wide;
    prod_t gain;
    wide = PROD_W'(value);
    gain = PROD_W'(GAIN_FIX[step]);
    return wide * gain;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] gain_round(input prod_t value);
    prod_t rounded;
    rounded = (value + PROD_W'(1 << 13)) >>> 14;
    if (rounded > PROD_W'(32767)) return 16'sd32767;
    if (rounded < -PROD_W'(32768)) return -16'sd32768;
    return rounded[SAMPLE_W-1:0];
  endfunction

  // COLLECTION
  assign slot = i_first ? '0 : slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      full_r <= 1'b0;
    end else if (i_adv) begin
      if (i_valid) begin
        slot_r <= slot + 1'b1;
      end
      full_r <= i_valid && (slot == COL_W'(QR_COLS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      for (int col = 0; col < QR_COLS; col++) begin
        if (i_col.meta.id == COL_W'(col)) begin
          side_r[col] <= i_col.side;
        end
      end
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (i_col.meta.id == COL_W'(col)) begin
          pos_r[col] <= i_col.meta.pos;
        end
      end
    end
  end

  // PERMUTATION
  always_comb begin
    perm_nxt = '0;
    for (int col = 0; col < MAX_LAYERS; col++) begin
      perm_nxt[pos_r[col]] = LAYER_IDX_W'(col);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_valid_r <= 1'b0;
    end else if (i_adv) begin
      sort_valid_r <= full_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      perm_r <= perm_nxt;
      for (int row = 0; row < MAX_LAYERS; row++) begin
        diag_r[row] <= side_r[perm_nxt[row]][row].re;
        for (int col = 0; col < MAX_LAYERS; col++) begin
          off_r[row][col] <= side_r[perm_nxt[col]][row];
        end
        for (int rx = 0; rx < MAX_RX; rx++) begin
          gain_in_r[row][rx] <= side_r[MAX_LAYERS+rx][row];
        end
      end
    end
  end

  // GAIN REMOVAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      fix_valid_r  <= 1'b0;
    end else if (i_adv) begin
      prod_valid_r <= sort_valid_r;
      fix_valid_r  <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      prod_perm_r <= perm_r;
      for (int row = 0; row < MAX_LAYERS; row++) begin
        diag_prod_r[row] <= gain_product(diag_r[row], row);
        for (int col = 0; col < MAX_LAYERS; col++) begin
          off_prod_r[row][col].re <= gain_product(off_r[row][col].re, row);
          off_prod_r[row][col].im <= gain_product(off_r[row][col].im, row);
        end
        for (int rx = 0; rx < MAX_RX; rx++) begin
          g_prod_r[row][rx].re <= gain_product(gain_in_r[row][rx].re, row);
          g_prod_r[row][rx].im <= gain_product(gain_in_r[row][rx].im, row);
        end
      end
      fix_perm_r <= prod_perm_r;
      for (int row = 0; row < MAX_LAYERS; row++) begin
        diag_fix_r[row] <= gain_round(diag_prod_r[row]);
        for (int col = 0; col < MAX_LAYERS; col++) begin
          off_fix_r[row][col].re <= gain_round(off_prod_r[row][col].re);
          off_fix_r[row][col].im <= gain_round(off_prod_r[row][col].im);
        end
        for (int rx = 0; rx < MAX_RX; rx++) begin
          g_fix_r[row][rx].re <= gain_round(g_prod_r[row][rx].re);
          g_fix_r[row][rx].im <= gain_round(g_prod_r[row][rx].im);
        end
      end
    end
  end

  // RECORD
  always_comb begin
    logic [LAYER_W-1:0] layers;
    logic [   RX_W-1:0] rx_count;
    logic [        6:0] threshold;
    layers        = i_side.job.desc.layers;
    rx_count      = i_side.job.desc.rx;
    threshold     = qam_rth(i_side.job.desc.qam);
    o_qr          = '0;
    o_qr.job      = i_side.job;
    o_qr.group_id = i_side.group_id;
    o_qr.perm     = fix_perm_r;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      if (LAYER_W'(row) < layers) begin
        o_qr.r_diag[row] = diag_fix_r[row];
        o_qr.rank[row]   = ($signed(diag_fix_r[row]) < $signed({9'd0, threshold}));
        for (int col = row + 1; col < MAX_LAYERS; col++) begin
          if (LAYER_W'(col) < layers) begin
            o_qr.r_off[row][col] = off_fix_r[row][col];
          end
        end
        for (int rx = 0; rx < MAX_RX; rx++) begin
          if (RX_W'(rx) < rx_count) begin
            o_qr.g[row][rx] = g_fix_r[row][rx];
          end
        end
      end
    end
    o_qr.g[0][0].re[0] = i_side.shift[0];
    o_qr.g[0][0].im[0] = i_side.shift[1];
    o_qr.g[0][1].re[0] = i_side.shift[2];
    o_qr.g[0][1].im[0] = i_side.shift[3];
  end

  assign o_valid    = fix_valid_r && i_adv;
  assign o_side_pop = fix_valid_r && i_adv;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
  a_group_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adv && i_valid && !i_first |-> slot_r != '0);
  a_perm_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sort_valid_r |-> $countones(
      perm_decode(perm_r)
  ) == MAX_LAYERS);

  function automatic logic [MAX_LAYERS-1:0] perm_decode(
      input logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] perm);
    logic [MAX_LAYERS-1:0] seen;
    seen = '0;
    for (int pos = 0; pos < MAX_LAYERS; pos++) begin
      seen[perm[pos]] = 1'b1;
    end
    return seen;
  endfunction
`endif

endmodule
