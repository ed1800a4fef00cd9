// One step of the sorted QR: column keys, pivot choice, reorder and CORDIC array.
module tbr_qr_step
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter int STEP = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_adv,
    input  logic i_valid,
    input  logic i_first,
    input  col_t i_col,
    output logic o_valid,
    output logic o_first,
    output col_t o_col
);

  localparam int COMPONENTS = 2 * QR_ROWS;
  localparam int KEY_STAGES = 5;  // square, then four adder levels
  localparam int TOKEN_DELAY = MAX_LAYERS + KEY_STAGES;  // last candidate key is stored
  localparam int PAIRS = (MAX_LAYERS + 1) / 2;
  localparam int STAGES = 1 + LEVELS * NITER;
  localparam int RAM_DEPTH = BANKS * 8;
  localparam int RAM_ADDR_W = BANK_W + COL_W;
  localparam logic [ALIGNED_KEY_W-1:0] KEY_MAX = '1;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  id;
    logic              candidate;
    logic              unused;
    logic [3:0]        scale;
  } key_tag_t;

  // WRITE SIDE
  logic     [     BANK_W-1:0]                                       wr_bank_r;
  logic     [     BANK_W-1:0]                                       wr_bank;
  logic                                                             wr_en;
  logic     [ RAM_ADDR_W-1:0]                                       wr_addr;

  // KEY PIPELINE
  logic                                                             sq_valid_r;
  key_tag_t                                                         sq_tag_r;
  logic     [ COMPONENTS-1:0][     SQUARE_W-1:0]                    sq_r;
  logic                                                             sum8_valid_r;
  key_tag_t                                                         sum8_tag_r;
  logic     [            7:0][        KEY_W-1:0]                    sum8_r;
  logic                                                             sum4_valid_r;
  key_tag_t                                                         sum4_tag_r;
  logic     [            3:0][        KEY_W-1:0]                    sum4_r;
  logic                                                             sum2_valid_r;
  key_tag_t                                                         sum2_tag_r;
  logic     [            1:0][        KEY_W-1:0]                    sum2_r;
  logic                                                             key_valid_r;
  key_tag_t                                                         key_tag_r;
  logic     [      KEY_W-1:0]                                       key_r;
  logic     [      BANKS-1:0][   MAX_LAYERS-1:0][ALIGNED_KEY_W-1:0] key_store_r;
  logic     [      BANKS-1:0][   MAX_LAYERS-1:0]                    cand_store_r;

  // PIVOT CHOICE
  logic     [TOKEN_DELAY-1:0]                                       token_valid_r;
  logic     [TOKEN_DELAY-1:0][       BANK_W-1:0]                    token_bank_r;
  logic                                                             pair_valid_r;
  logic     [     BANK_W-1:0]                                       pair_bank_r;
  logic     [      PAIRS-1:0]                                       pair_cand_r;
  logic     [      PAIRS-1:0][ALIGNED_KEY_W-1:0]                    pair_key_r;
  logic     [      PAIRS-1:0][        COL_W-1:0]                    pair_idx_r;
  logic                                                             sel_valid_r;
  logic     [     BANK_W-1:0]                                       sel_bank_r;
  logic     [      COL_W-1:0]                                       sel_pivot_r;
  logic     [      COL_W-1:0]                                       sel_pivot_nxt;

  // READ SEQUENCER
  logic                                                             seq_active_r;
  logic     [      COL_W-1:0]                                       seq_slot_r;
  logic     [      COL_W-1:0]                                       seq_pivot_r;
  logic     [     BANK_W-1:0]                                       seq_bank_r;
  logic                                                             rd_en;
  logic     [      COL_W-1:0]                                       rd_slot;
  logic     [      COL_W-1:0]                                       rd_pivot;
  logic     [     BANK_W-1:0]                                       rd_bank;
  logic     [      COL_W-1:0]                                       rd_col;
  logic                                                             rd_valid_r;
  logic                                                             rd_first_r;
  col_t                                                             rd_data;
  col_t                                                             array_in;

  // CORDIC ARRAY
  // The rows go through the stages, the rest of the column rides beside them.
  typedef struct packed {
    col_meta_t                meta;
    cplx16_t [MAX_LAYERS-1:0] side;
  } col_tag_t;

  logic        [  STAGES:0] stage_valid;
  logic        [  STAGES:0] stage_first;
  logic signed [DATA_W-1:0] stage_re     [STAGES+1] [QR_ROWS];
  logic signed [DATA_W-1:0] stage_im     [STAGES+1] [QR_ROWS];
  col_tag_t    [STAGES-1:0] tag_pipe_r;
  logic                     norm_valid_r;
  logic                     norm_first_r;
  col_tag_t                 norm_tag_r;
  logic signed [DATA_W-1:0] norm_re_r    [ QR_ROWS];
  logic signed [DATA_W-1:0] norm_im_r    [ QR_ROWS];
  col_t                     out_nxt;

  // Each key is summed in its column's own scale, where no entry exceeds
  // 2^23.5, and aligned to the common scale only when it is stored.
  function automatic logic signed [15:0] key_operand(input logic signed [DATA_W-1:0] value);
    logic signed [DATA_W-1:0] scaled;
    scaled = value >>> 9;
    if (scaled > DATA_W'(32767)) return 16'sd32767;
    if (scaled < -DATA_W'(32767)) return -16'sd32767;
    return scaled[15:0];
  endfunction

  function automatic logic [SQUARE_W-1:0] square(input logic signed [15:0] value);
    logic signed [31:0] wide;
    wide = 32'(value);
    return SQUARE_W'(wide * wide);
  endfunction

  // WRITE SIDE
  assign wr_bank = i_first ? wr_bank_r + 1'b1 : wr_bank_r;
  assign wr_en   = i_valid && i_adv;
  assign wr_addr = {wr_bank, i_col.meta.id};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= '0;
    end else if (wr_en) begin
      wr_bank_r <= wr_bank;
    end
  end

  tbr_ram_1r1w #(
      .WIDTH($bits(col_t)),
      .DEPTH(RAM_DEPTH)
  ) u_reorder (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_col),
      .i_rd_en  (rd_en),
      .i_rd_addr({rd_bank, rd_col}),
      .o_rd_data(rd_data)
  );

  // KEY PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r   <= 1'b0;
      sum8_valid_r <= 1'b0;
      sum4_valid_r <= 1'b0;
      sum2_valid_r <= 1'b0;
      key_valid_r  <= 1'b0;
    end else if (i_adv) begin
      sq_valid_r   <= i_valid;
      sum8_valid_r <= sq_valid_r;
      sum4_valid_r <= sum8_valid_r;
      sum2_valid_r <= sum4_valid_r;
      key_valid_r  <= sum2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      sq_tag_r.bank      <= wr_bank;
      sq_tag_r.id        <= i_col.meta.id;
      sq_tag_r.candidate <= (i_col.meta.id < COL_W'(MAX_LAYERS)) && !i_col.meta.done;
      sq_tag_r.unused    <= i_col.meta.unused;
      sq_tag_r.scale     <= i_col.meta.scale;
      for (int row = 0; row < QR_ROWS; row++) begin
        sq_r[2*row]   <= square(key_operand(i_col.rows[row].re));
        sq_r[2*row+1] <= square(key_operand(i_col.rows[row].im));
      end
      sum8_tag_r <= sq_tag_r;
      for (int term = 0; term < 8; term++) begin
        sum8_r[term] <= KEY_W'(sq_r[2*term]) + KEY_W'(sq_r[2*term+1]);
      end
      sum4_tag_r <= sum8_tag_r;
      for (int term = 0; term < 4; term++) begin
        sum4_r[term] <= sum8_r[2*term] + sum8_r[2*term+1];
      end
      sum2_tag_r <= sum4_tag_r;
      for (int term = 0; term < 2; term++) begin
        sum2_r[term] <= sum4_r[2*term] + sum4_r[2*term+1];
      end
      key_tag_r <= sum2_tag_r;
      key_r     <= sum2_r[0] + sum2_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_store_r <= '0;
    end else if (i_adv && key_valid_r) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (key_tag_r.id == COL_W'(col)) begin
          cand_store_r[key_tag_r.bank][col] <= key_tag_r.candidate;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && key_valid_r) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (key_tag_r.id == COL_W'(col)) begin
          key_store_r[key_tag_r.bank][col] <= key_tag_r.unused ? KEY_MAX :
              ALIGNED_KEY_W'(key_r) << {5'd10 - 5'(key_tag_r.scale), 1'b0};
        end
      end
    end
  end

  // PIVOT CHOICE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= '0;
    end else if (i_adv) begin
      token_valid_r <= {token_valid_r[TOKEN_DELAY-2:0], i_valid && i_first};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      token_bank_r <= {token_bank_r[TOKEN_DELAY-2:0], wr_bank};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      sel_valid_r  <= 1'b0;
    end else if (i_adv) begin
      pair_valid_r <= token_valid_r[TOKEN_DELAY-1];
      sel_valid_r  <= pair_valid_r;
    end
  end

  // Lower index wins on equal keys, in both levels.
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      pair_bank_r <= token_bank_r[TOKEN_DELAY-1];
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic [BANK_W-1:0] bank;
        logic              low_cand;
        logic              high_cand;
        bank      = token_bank_r[TOKEN_DELAY-1];
        low_cand  = cand_store_r[bank][2*pair];
        high_cand = (2 * pair + 1 < MAX_LAYERS) ? cand_store_r[bank][(2*pair+1)%MAX_LAYERS] : 1'b0;
        if (high_cand && (!low_cand ||
            key_store_r[bank][(2*pair+1)%MAX_LAYERS] < key_store_r[bank][2*pair])) begin
          pair_cand_r[pair] <= 1'b1;
          pair_key_r[pair]  <= key_store_r[bank][(2*pair+1)%MAX_LAYERS];
          pair_idx_r[pair]  <= COL_W'(2 * pair + 1);
        end else begin
          pair_cand_r[pair] <= low_cand;
          pair_key_r[pair]  <= key_store_r[bank][2*pair];
          pair_idx_r[pair]  <= COL_W'(2 * pair);
        end
      end
    end
  end

  always_comb begin
    logic                     best_cand;
    logic [ALIGNED_KEY_W-1:0] best_key;
    best_cand     = pair_cand_r[0];
    best_key      = pair_key_r[0];
    sel_pivot_nxt = pair_idx_r[0];
    for (int pair = 1; pair < PAIRS; pair++) begin
      if (pair_cand_r[pair] && (!best_cand || pair_key_r[pair] < best_key)) begin
        best_cand     = 1'b1;
        best_key      = pair_key_r[pair];
        sel_pivot_nxt = pair_idx_r[pair];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      sel_bank_r  <= pair_bank_r;
      sel_pivot_r <= sel_pivot_nxt;
    end
  end

  // READ SEQUENCER
  // The pivot is read first, then every other column in index order.
  assign rd_en = i_adv && (sel_valid_r || seq_active_r);
  assign rd_slot = sel_valid_r ? '0 : seq_slot_r;
  assign rd_pivot = sel_valid_r ? sel_pivot_r : seq_pivot_r;
  assign rd_bank = sel_valid_r ? sel_bank_r : seq_bank_r;
  assign rd_col   = (rd_slot == '0) ? rd_pivot :
                    (rd_slot - 1'b1 < rd_pivot) ? rd_slot - 1'b1 : rd_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      seq_slot_r   <= '0;
      rd_valid_r   <= 1'b0;
      rd_first_r   <= 1'b0;
    end else if (i_adv) begin
      if (sel_valid_r) begin
        seq_active_r <= 1'b1;
        seq_slot_r   <= COL_W'(1);
      end else if (seq_active_r) begin
        seq_active_r <= (seq_slot_r != COL_W'(QR_COLS - 1));
        seq_slot_r   <= seq_slot_r + 1'b1;
      end
      rd_valid_r <= sel_valid_r || seq_active_r;
      rd_first_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && sel_valid_r) begin
      seq_pivot_r <= sel_pivot_r;
      seq_bank_r  <= sel_bank_r;
    end
  end

  always_comb begin
    array_in = rd_data;
    if (rd_first_r) begin
      array_in.meta.done = 1'b1;
      array_in.meta.pos  = LAYER_IDX_W'(STEP);
    end
  end

  // CORDIC ARRAY
  assign stage_valid[0] = rd_valid_r;
  assign stage_first[0] = rd_first_r;

  always_comb begin
    for (int row = 0; row < QR_ROWS; row++) begin
      stage_re[0][row] = array_in.rows[row].re;
      stage_im[0][row] = array_in.rows[row].im;
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int LEVEL = (stage == 0) ? 0 : (stage - 1) / NITER;
    localparam int ITER = (stage == 0) ? 0 : (stage - 1) % NITER;
    tbr_qr_cordic #(
        .LEVEL (LEVEL),
        .ITER  (ITER),
        .PREROT(stage == 0)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_adv  (i_adv),
        .i_valid(stage_valid[stage]),
        .i_first(stage_first[stage]),
        .i_re   (stage_re[stage]),
        .i_im   (stage_im[stage]),
        .o_valid(stage_valid[stage+1]),
        .o_first(stage_first[stage+1]),
        .o_re   (stage_re[stage+1]),
        .o_im   (stage_im[stage+1])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      tag_pipe_r <= {tag_pipe_r[STAGES-2:0], col_tag_t'({array_in.meta, array_in.side})};
    end
  end

  // RENORMALIZATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
      norm_first_r <= 1'b0;
    end else if (i_adv) begin
      norm_valid_r <= stage_valid[STAGES];
      norm_first_r <= stage_valid[STAGES] && stage_first[STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      norm_tag_r <= tag_pipe_r[STAGES-1];
      for (int row = 0; row < QR_ROWS; row++) begin
        norm_re_r[row] <= round_shift(stage_re[STAGES][row], 3);
        norm_im_r[row] <= round_shift(stage_im[STAGES][row], 3);
      end
    end
  end

  // SIDE VALUE AND ROW RETIREMENT
  always_comb begin
    out_nxt.meta = norm_tag_r.meta;
    out_nxt.side = norm_tag_r.side;
    out_nxt.side[STEP].re = sat16(round_side(norm_re_r[0], norm_tag_r.meta.scale));
    out_nxt.side[STEP].im = sat16(round_side(norm_im_r[0], norm_tag_r.meta.scale));
    for (int row = 0; row < QR_ROWS - 1; row++) begin
      out_nxt.rows[row].re = norm_re_r[row+1];
      out_nxt.rows[row].im = norm_im_r[row+1];
    end
    out_nxt.rows[QR_ROWS-1] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else if (i_adv) begin
      o_valid <= norm_valid_r;
      o_first <= norm_valid_r && norm_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      o_col <= out_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en && rd_en |-> wr_bank != rd_bank);
  a_group_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_r && i_adv |-> !seq_active_r || seq_slot_r == COL_W'(QR_COLS - 1));
  a_has_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r |-> |pair_cand_r);
  a_pivot_is_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_r |-> sel_pivot_r < COL_W'(MAX_LAYERS));
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
`endif

endmodule
