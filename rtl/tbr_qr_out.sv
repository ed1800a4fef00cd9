// Output stage of tbr_qr: gain removal, masks, rank flags and record assembly.
module tbr_qr_out
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    localparam int TAG_W = tag_width(MAX_LAYERS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_first,
    // The scale of a column and its pivot flags are spent by now.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [TAG_W-1:0] i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qr_side_t             i_side,       // read the cycle after o_side_read
    output logic                 o_side_read,
    output logic                 o_valid,
    output qr_rec_t              o_qr
);

  localparam int PROD_W = 32;
  localparam int RANK_DEPTH = 5;  // squares, three adder levels, log estimates
  localparam int SQUARE_OUT_W = 31;
  localparam int ENERGY_W = 33;
  localparam int LOG_W = 9;
  localparam int TERMS = 4;  // column energy terms, diagonal and up to three off-diagonals

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [SQUARE_OUT_W-1:0] square_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [LOG_W-1:0] log_t;

  typedef struct packed {
    prod_t im;
    prod_t re;
  } cplx_prod_t;

  // Rounded R and G, held until the rank flags are known
  typedef struct packed {
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0]   perm;
    logic [MAX_LAYERS-1:0][SAMPLE_W-1:0]      diag;
    cplx16_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] off;
    cplx16_t [MAX_LAYERS-1:0][MAX_RX-1:0]     g;
  } fixed_t;

  // COLLECTION
  logic       [     COL_W-1:0]                  slot_r;
  logic                                         full_r;
  cplx16_t    [   QR_COLS-1:0][ MAX_LAYERS-1:0] side_r;
  logic       [MAX_LAYERS-1:0][LAYER_IDX_W-1:0] pos_r;
  logic       [     COL_W-1:0]                  slot;
  // Only the column index and the sorted position are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                    in_meta;
  /* verilator lint_on UNUSEDSIGNAL */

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
  fixed_t                                       fix_r;

  // RANK PIPELINE
  logic       [RANK_DEPTH-1:0]                  rank_valid_r;
  fixed_t     [RANK_DEPTH-1:0]                  rank_fix_r;

  // RANK MEASURES
  square_t    [MAX_LAYERS-1:0]                  diag_sq_r;
  square_t    [MAX_LAYERS-1:0][ MAX_LAYERS-1:0] re_sq_r;
  square_t    [MAX_LAYERS-1:0][ MAX_LAYERS-1:0] im_sq_r;
  energy_t    [MAX_LAYERS-1:0][      TERMS-1:0] term_r;
  energy_t    [MAX_LAYERS-1:0][            1:0] half_r;
  energy_t    [MAX_LAYERS-1:0]                  half_diag_r;
  energy_t    [MAX_LAYERS-1:0]                  col_energy_r;
  energy_t    [MAX_LAYERS-1:0]                  sum_diag_r;
  log_t       [MAX_LAYERS-1:0]                  diag_log_r;
  log_t       [MAX_LAYERS-1:0]                  col_log_r;

  // SIDEBAND
  qr_side_t                                     side_rec_r;

  // RANK FLAGS
  fixed_t                                       out_fix;
  logic       [MAX_LAYERS-1:0]                  strict;
  logic       [MAX_LAYERS-1:0]                  loose;
  logic       [MAX_LAYERS-1:0]                  rank;

  function automatic prod_t gain_product(input logic signed [SAMPLE_W-1:0] value, input int step);
    prod_t wide;
    prod_t gain;
    wide = PROD_W'(value);
    gain = PROD_W'(GAIN_FIX[step]);
    return wide * gain;
  endfunction

  function automatic square_t square(input logic signed [SAMPLE_W-1:0] value);
    prod_t wide;
    wide = PROD_W'(value);
    return SQUARE_OUT_W'(wide * wide);
  endfunction

  // Eight times the bit length plus the three bits below the leading one
  function automatic log_t log_estimate(input energy_t value);
    logic [5:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (value[bit_index]) begin
        length = 6'(bit_index + 1);
      end
    end
    if (length == '0) return '0;
    return {length, 3'b000} + LOG_W'(3'({value, 3'b000} >> (length - 6'd1)));
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] gain_round(input prod_t value);
    prod_t rounded;
    rounded = (value + PROD_W'(1 << 13)) >>> 14;
    if (rounded > PROD_W'(32767)) return 16'sd32767;
    if (rounded < -PROD_W'(32768)) return -16'sd32768;
    return rounded[SAMPLE_W-1:0];
  endfunction

  // COLLECTION
  assign in_meta = col_meta_t'(i_tag[META_W-1:0]);
  assign slot = i_first ? '0 : slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      full_r <= 1'b0;
    end else begin
      if (i_valid) begin
        slot_r <= slot + 1'b1;
      end
      full_r <= i_valid && (slot == COL_W'(QR_COLS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int col = 0; col < QR_COLS; col++) begin
        if (in_meta.id == COL_W'(col)) begin
          side_r[col] <= i_tag[TAG_W-1:META_W];
        end
      end
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (in_meta.id == COL_W'(col)) begin
          pos_r[col] <= in_meta.pos;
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
    end else begin
      sort_valid_r <= full_r;
    end
  end

  always_ff @(posedge i_clk) begin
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

  // GAIN REMOVAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      fix_valid_r  <= 1'b0;
    end else begin
      prod_valid_r <= sort_valid_r;
      fix_valid_r  <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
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
    fix_r.perm <= prod_perm_r;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      fix_r.diag[row] <= gain_round(diag_prod_r[row]);
      for (int col = 0; col < MAX_LAYERS; col++) begin
        fix_r.off[row][col].re <= gain_round(off_prod_r[row][col].re);
        fix_r.off[row][col].im <= gain_round(off_prod_r[row][col].im);
      end
      for (int rx = 0; rx < MAX_RX; rx++) begin
        fix_r.g[row][rx].re <= gain_round(g_prod_r[row][rx].re);
        fix_r.g[row][rx].im <= gain_round(g_prod_r[row][rx].im);
      end
    end
  end

  // RANK MEASURES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= '0;
    end else begin
      rank_valid_r <= {rank_valid_r[RANK_DEPTH-2:0], fix_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    rank_fix_r <= {rank_fix_r[RANK_DEPTH-2:0], fix_r};
  end

  // SQUARES
  // Column k of R holds the diagonal and the entries above it.
  always_ff @(posedge i_clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      diag_sq_r[col] <= square(fix_r.diag[col]);
      for (int row = 0; row < MAX_LAYERS; row++) begin
        re_sq_r[row][col] <= (row < col) ? square(fix_r.off[row][col].re) : '0;
        im_sq_r[row][col] <= (row < col) ? square(fix_r.off[row][col].im) : '0;
      end
    end
  end

  // COLUMN ENERGY
  always_ff @(posedge i_clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      term_r[col] <= '0;
      term_r[col][0] <= ENERGY_W'(diag_sq_r[col]);
      for (int row = 0; row < MAX_LAYERS && row < TERMS - 1; row++) begin
        term_r[col][row+1] <= ENERGY_W'(re_sq_r[row][col]) + ENERGY_W'(im_sq_r[row][col]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      half_diag_r[col] <= term_r[col][0];
      half_r[col][0]   <= term_r[col][0] + term_r[col][1];
      half_r[col][1]   <= term_r[col][2] + term_r[col][3];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      sum_diag_r[col]   <= half_diag_r[col];
      col_energy_r[col] <= half_r[col][0] + half_r[col][1];
    end
  end

  // LOG ESTIMATES
  always_ff @(posedge i_clk) begin
    for (int col = 0; col < MAX_LAYERS; col++) begin
      diag_log_r[col] <= log_estimate(sum_diag_r[col]);
      col_log_r[col]  <= log_estimate(col_energy_r[col]);
    end
  end

  // SIDEBAND
  // The side record is read two cycles before the record leaves and held here,
  // so that no path runs from one port of this stage to another. Reading it that
  // early keeps the latency of tbr_qr.
  always_ff @(posedge i_clk) begin
    side_rec_r <= i_side;
  end

  // RANK FLAGS
  assign out_fix = rank_fix_r[RANK_DEPTH-1];

  always_comb begin
    logic [LAYER_W-1:0] layers;
    logic [        6:0] threshold;
    logic [        6:0] offset;
    int                 count;
    layers    = side_rec_r.job.desc.layers;
    threshold = qam_rth(side_rec_r.job.desc.qam);
    offset    = qam_lth(side_rec_r.job.desc.qam);
    count     = 0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      strict[row] = $signed(out_fix.diag[row]) < $signed({9'd0, threshold});
      loose[row]  = ({diag_log_r[row], 1'b0} < {1'b0, col_log_r[row]} + 10'(offset));
      if (LAYER_W'(row) < layers && loose[row]) count++;
    end
    for (int row = 0; row < MAX_LAYERS; row++) begin
      rank[row] = LAYER_W'(row) < layers && (strict[row] || (loose[row] && count >= 2));
    end
  end

  // RECORD
  always_comb begin
    logic [LAYER_W-1:0] layers;
    logic [   RX_W-1:0] rx_count;
    layers        = side_rec_r.job.desc.layers;
    rx_count      = side_rec_r.job.desc.rx;
    o_qr          = '0;
    o_qr.job      = side_rec_r.job;
    o_qr.group_id = side_rec_r.group_id;
    o_qr.shift    = side_rec_r.shift;
    o_qr.perm     = out_fix.perm;
    o_qr.rank     = rank;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      if (LAYER_W'(row) < layers) begin
        o_qr.r_diag[row] = out_fix.diag[row];
        for (int col = row + 1; col < MAX_LAYERS; col++) begin
          if (LAYER_W'(col) < layers) begin
            o_qr.r_off[row][col] = out_fix.off[row][col];
          end
        end
        for (int rx = 0; rx < MAX_RX; rx++) begin
          if (RX_W'(rx) < rx_count) begin
            o_qr.g[row][rx] = out_fix.g[row][rx];
          end
        end
      end
    end
  end

  assign o_valid     = rank_valid_r[RANK_DEPTH-1];
  assign o_side_read = rank_valid_r[RANK_DEPTH-3];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
  a_group_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> slot_r != '0);
  a_perm_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sort_valid_r |-> $countones(
      perm_decode(perm_r)
  ) == MAX_LAYERS);

  // A column's energy includes its diagonal, so the sums never wrap.
  for (genvar col = 0; col < MAX_LAYERS; col++) begin : g_energy_check
    a_energy_covers_diag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rank_valid_r[3] |-> col_energy_r[col] >= sum_diag_r[col]);
  end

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
