// Column keys, pivot choice and reorder RAM of one QR step, ahead of its CORDIC array.
module tbr_qr_pivot
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter  int STEP     = 0,
    localparam int ROWS     = QR_ROWS - STEP,  // live rows of this step
    localparam int TAG_IN_W = tag_width(STEP)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  logic                                         i_first,
    input  cplx_entry_t [    ROWS-1:0]                   i_rows,
    input  logic        [TAG_IN_W-1:0]                   i_tag,
    output logic                                         o_valid,
    output logic                                         o_first,
    output logic        [    ROWS-1:0][1:0][ENTRY_W-1:0] o_data,
    output logic        [TAG_IN_W-1:0]                   o_norm_tag
);

  localparam bit LAST = (STEP == MAX_LAYERS - 1);
  localparam int KEY_STAGES = 5;  // square, then four adder levels
  localparam int TOKEN_DELAY = LAST ? QR_COLS - 1 : MAX_LAYERS + KEY_STAGES;
  localparam int PAIRS = (MAX_LAYERS + 1) / 2;
  localparam int RAM_DEPTH = BANKS * 8;
  localparam int RAM_ADDR_W = BANK_W + COL_W;
  localparam int WORD_W = $bits(cplx_entry_t) * ROWS + TAG_IN_W;
  localparam int TAG_DEPTH = 64;
  localparam int TAG_ADDR_W = 6;
  localparam int TAG_DELAY = ARRAY_STAGES;  // array input to the read of the renormalized column
  localparam logic [ALIGNED_KEY_W-1:0] KEY_MAX = '1;
  localparam int SQUARES = 16;  // eight rows at most

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  id;
    logic              candidate;
    logic              unused;
    logic [3:0]        scale;
  } key_tag_t;

  // WRITE SIDE
  logic        [     BANK_W-1:0]             wr_bank_r;
  logic        [     BANK_W-1:0]             wr_bank;
  logic        [ RAM_ADDR_W-1:0]             wr_addr;
  // The sorted position is set by this step and read by the output stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                 in_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIVOT CHOICE
  logic        [TOKEN_DELAY-1:0]             token_valid_r;
  logic        [TOKEN_DELAY-1:0][BANK_W-1:0] token_bank_r;
  logic                                      sel_valid_r;
  logic        [     BANK_W-1:0]             sel_bank_r;
  logic        [      COL_W-1:0]             sel_pivot_r;

  // READ SEQUENCER
  logic                                      seq_active_r;
  logic        [      COL_W-1:0]             seq_slot_r;
  logic        [      COL_W-1:0]             seq_pivot_r;
  logic        [     BANK_W-1:0]             seq_bank_r;
  logic                                      rd_en;
  logic        [      COL_W-1:0]             rd_slot;
  logic        [      COL_W-1:0]             rd_pivot;
  logic        [     BANK_W-1:0]             rd_bank;
  logic        [      COL_W-1:0]             rd_col;
  logic                                      rd_valid_r;
  logic                                      rd_first_r;
  logic        [     WORD_W-1:0]             rd_word;
  cplx_entry_t [       ROWS-1:0]             rd_rows;
  logic        [   TAG_IN_W-1:0]             rd_tag;
  logic        [   TAG_IN_W-1:0]             array_tag;

  // TAG DELAY LINE
  logic        [ TAG_ADDR_W-1:0]             tag_ptr_r;

  // WRITE SIDE
  assign in_meta = col_meta_t'(i_tag[META_W-1:0]);
  assign wr_bank = i_first ? wr_bank_r + 1'b1 : wr_bank_r;
  assign wr_addr = {wr_bank, in_meta.id};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= '0;
    end else if (i_valid) begin
      wr_bank_r <= wr_bank;
    end
  end

  tbr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_reorder (
      .i_clk    (i_clk),
      .i_wr_en  (i_valid),
      .i_wr_addr(wr_addr),
      .i_wr_data({i_tag, i_rows}),
      .i_rd_en  (rd_en),
      .i_rd_addr({rd_bank, rd_col}),
      .o_rd_data(rd_word)
  );

  // PIVOT CHOICE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= '0;
    end else begin
      token_valid_r <= {token_valid_r[TOKEN_DELAY-2:0], i_valid && i_first};
    end
  end

  always_ff @(posedge i_clk) begin
    token_bank_r <= {token_bank_r[TOKEN_DELAY-2:0], wr_bank};
  end

  if (LAST) begin : g_single
    // One candidate is left, and it is the pivot once the group is written.
    logic [COL_W-1:0] pivot_r;
    logic [COL_W-1:0] pivot_nxt;

    assign pivot_nxt = (i_valid && in_meta.id < COL_W'(MAX_LAYERS) && !in_meta.done) ?
        in_meta.id : pivot_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pivot_r     <= '0;
        sel_valid_r <= 1'b0;
      end else begin
        pivot_r     <= pivot_nxt;
        sel_valid_r <= token_valid_r[TOKEN_DELAY-1];
      end
    end

    always_ff @(posedge i_clk) begin
      sel_bank_r  <= token_bank_r[TOKEN_DELAY-1];
      sel_pivot_r <= pivot_nxt;
    end
  end else begin : g_keys
    logic                                                         sq_valid_r;
    key_tag_t                                                     sq_tag_r;
    logic     [SQUARES-1:0][     SQUARE_W-1:0]                    sq_r;
    key_tag_t                                                     sum8_tag_r;
    logic     [        7:0][        KEY_W-1:0]                    sum8_r;
    key_tag_t                                                     sum4_tag_r;
    logic     [        3:0][        KEY_W-1:0]                    sum4_r;
    key_tag_t                                                     sum2_tag_r;
    logic     [        1:0][        KEY_W-1:0]                    sum2_r;
    logic     [        2:0]                                       sum_valid_r;
    logic                                                         key_valid_r;
    key_tag_t                                                     key_tag_r;
    logic     [  KEY_W-1:0]                                       key_r;
    logic     [  BANKS-1:0][   MAX_LAYERS-1:0][ALIGNED_KEY_W-1:0] key_store_r;
    logic     [  BANKS-1:0][   MAX_LAYERS-1:0]                    cand_store_r;
    logic                                                         pair_valid_r;
    logic     [ BANK_W-1:0]                                       pair_bank_r;
    logic     [  PAIRS-1:0]                                       pair_cand_r;
    logic     [  PAIRS-1:0][ALIGNED_KEY_W-1:0]                    pair_key_r;
    logic     [  PAIRS-1:0][        COL_W-1:0]                    pair_idx_r;
    logic     [  COL_W-1:0]                                       sel_pivot_nxt;

    // Each key is summed in its column's own scale and aligned to the common
    // scale only when it is stored.
    function automatic logic signed [15:0] key_operand(input logic signed [ENTRY_W-1:0] value);
      logic signed [ENTRY_W-1:0] scaled;
      scaled = value >>> 9;
      if (scaled < -ENTRY_W'(32767)) return -16'sd32767;
      return scaled[15:0];
    endfunction

    function automatic logic [SQUARE_W-1:0] square(input logic signed [15:0] value);
      logic signed [31:0] wide;
      wide = 32'(value);
      return SQUARE_W'(wide * wide);
    endfunction

    // KEY PIPELINE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sq_valid_r  <= 1'b0;
        sum_valid_r <= '0;
        key_valid_r <= 1'b0;
      end else begin
        sq_valid_r  <= i_valid;
        sum_valid_r <= {sum_valid_r[1:0], sq_valid_r};
        key_valid_r <= sum_valid_r[2];
      end
    end

    always_ff @(posedge i_clk) begin
      sq_tag_r.bank      <= wr_bank;
      sq_tag_r.id        <= in_meta.id;
      sq_tag_r.candidate <= (in_meta.id < COL_W'(MAX_LAYERS)) && !in_meta.done;
      sq_tag_r.unused    <= in_meta.unused;
      sq_tag_r.scale     <= in_meta.scale;
      sq_r               <= '0;
      for (int row = 0; row < ROWS; row++) begin
        sq_r[2*row]   <= square(key_operand(i_rows[row].re));
        sq_r[2*row+1] <= square(key_operand(i_rows[row].im));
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

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cand_store_r <= '0;
      end else if (key_valid_r) begin
        for (int col = 0; col < MAX_LAYERS; col++) begin
          if (key_tag_r.id == COL_W'(col)) begin
            cand_store_r[key_tag_r.bank][col] <= key_tag_r.candidate;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (key_valid_r) begin
        for (int col = 0; col < MAX_LAYERS; col++) begin
          if (key_tag_r.id == COL_W'(col)) begin
            key_store_r[key_tag_r.bank][col] <= key_tag_r.unused ? KEY_MAX :
                ALIGNED_KEY_W'(key_r) << {5'd10 - 5'(key_tag_r.scale), 1'b0};
          end
        end
      end
    end

    // PIVOT
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pair_valid_r <= 1'b0;
        sel_valid_r  <= 1'b0;
      end else begin
        pair_valid_r <= token_valid_r[TOKEN_DELAY-1];
        sel_valid_r  <= pair_valid_r;
      end
    end

    // Lower index wins on equal keys, in both levels.
    always_ff @(posedge i_clk) begin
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
      sel_bank_r  <= pair_bank_r;
      sel_pivot_r <= sel_pivot_nxt;
    end

`ifndef SYNTHESIS
    a_has_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r |-> |pair_cand_r);
`endif
  end

  // READ SEQUENCER
  // The pivot is read first, then every other column in index order.
  assign rd_en = sel_valid_r || seq_active_r;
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
    end else begin
      if (sel_valid_r) begin
        seq_active_r <= 1'b1;
        seq_slot_r   <= COL_W'(1);
      end else if (seq_active_r) begin
        seq_active_r <= (seq_slot_r != COL_W'(QR_COLS - 1));
        seq_slot_r   <= seq_slot_r + 1'b1;
      end
      rd_valid_r <= rd_en;
      rd_first_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      seq_pivot_r <= sel_pivot_r;
      seq_bank_r  <= sel_bank_r;
    end
  end

  assign rd_rows = rd_word[$bits(cplx_entry_t)*ROWS-1:0];
  assign rd_tag  = rd_word[WORD_W-1-:TAG_IN_W];

  always_comb begin
    col_meta_t meta;
    meta      = col_meta_t'(rd_tag[META_W-1:0]);
    array_tag = rd_tag;
    if (rd_first_r) begin
      meta.done = 1'b1;
      meta.pos  = LAYER_IDX_W'(STEP);
    end
    array_tag[META_W-1:0] = meta;
    for (int row = 0; row < ROWS; row++) begin
      o_data[row][0] = rd_rows[row].re;
      o_data[row][1] = rd_rows[row].im;
    end
  end

  assign o_valid = rd_valid_r;
  assign o_first = rd_first_r;

  // TAG DELAY LINE
  // No stage reads the tag, so it waits in a RAM and rejoins its column at
  // the renormalized rows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_ptr_r <= '0;
    end else begin
      tag_ptr_r <= tag_ptr_r + 1'b1;
    end
  end

  tbr_ram_1r1w #(
      .WIDTH(TAG_IN_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_delay (
      .i_clk    (i_clk),
      .i_wr_en  (1'b1),
      .i_wr_addr(tag_ptr_r),
      .i_wr_data(array_tag),
      .i_rd_en  (1'b1),
      .i_rd_addr(tag_ptr_r - TAG_ADDR_W'(TAG_DELAY)),
      .o_rd_data(o_norm_tag)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && rd_en |-> wr_bank != rd_bank);
  a_group_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_r |-> !seq_active_r || seq_slot_r == COL_W'(QR_COLS - 1));
  a_pivot_is_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_r |-> sel_pivot_r < COL_W'(MAX_LAYERS));
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
`endif

endmodule
