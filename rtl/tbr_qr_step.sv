// One step of the sorted QR: column keys, pivot choice, reorder and CORDIC array.
module tbr_qr_step
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter  int STEP      = 0,
    localparam int ROWS      = QR_ROWS - STEP,      // live rows of this step
    localparam int TAG_IN_W  = tag_width(STEP),
    localparam int TAG_OUT_W = tag_width(STEP + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  cplx_entry_t [     ROWS-1:0] i_rows,
    input  logic        [ TAG_IN_W-1:0] i_tag,
    output logic                        o_valid,
    output logic                        o_first,
    output cplx_entry_t [     ROWS-2:0] o_rows,
    output logic        [TAG_OUT_W-1:0] o_tag
);

  localparam bit LAST = (STEP == MAX_LAYERS - 1);
  localparam int KEY_STAGES = 5;  // square, then four adder levels
  localparam int TOKEN_DELAY = LAST ? QR_COLS - 1 : MAX_LAYERS + KEY_STAGES;
  localparam int PAIRS = (MAX_LAYERS + 1) / 2;
  localparam int STAGES = 1 + LEVELS * NITER;
  localparam int RAM_DEPTH = BANKS * 8;
  localparam int RAM_ADDR_W = BANK_W + COL_W;
  localparam int WORD_W = $bits(cplx_entry_t) * ROWS + TAG_IN_W;
  localparam int TAG_DEPTH = 64;
  localparam int TAG_ADDR_W = 6;
  localparam int TAG_DELAY = STAGES;  // array input to the read of the renormalized column
  localparam logic [ALIGNED_KEY_W-1:0] KEY_MAX = '1;
  localparam logic [7:0] ALL_ROWS = 8'((1 << ROWS) - 1);
  localparam int SQUARES = 16;  // eight rows at most

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  id;
    logic              candidate;
    logic              unused;
    logic [3:0]        scale;
  } key_tag_t;

  // ROWS USED IN THE LAST STEP
  // Only row 0 leaves the last step, so a row is kept only while it still
  // reaches row 0 through the pairs of the levels ahead.
  function automatic logic [7:0] partner_rows(input logic [7:0] rows, input int level);
    int         stride;
    logic [7:0] needed;
    stride = 1 << (level - 1);
    needed = rows;
    for (int row = 0; row < ROWS; row++) begin
      if (rows[row] && row % (2 * stride) == 0 && row + stride < ROWS) begin
        needed[row+stride] = 1'b1;
      end
      if (rows[row] && row % (2 * stride) == stride) begin
        needed[row-stride] = 1'b1;
      end
    end
    return needed;
  endfunction

  // Rows needed at the input of a real level (1 to 3), or after level 3 (4)
  function automatic logic [7:0] level_rows(input int level);
    logic [7:0] needed;
    if (!LAST) return ALL_ROWS;
    needed = 8'd1;
    for (int back = 3; back >= level; back--) begin
      needed = partner_rows(needed, back);
    end
    return needed;
  endfunction

  function automatic logic [7:0] stage_keep(input int stage);
    int level;
    int iter;
    if (stage == 0) return level_rows(1);
    level = (stage - 1) / NITER;
    iter  = (stage - 1) % NITER;
    if (level == 0) return level_rows(1);
    return (iter == NITER - 1) ? level_rows(level + 1) : level_rows(level);
  endfunction

  function automatic int stage_width(input int stage);
    int level;
    if (stage < 0) return ENTRY_W;
    if (stage == 0) return ENTRY_W;
    level = (stage - 1) / NITER;
    if (level <= 1) return PHASE_W;
    if (level == 2) return LEVEL2_W;
    return LEVEL3_W;
  endfunction

  localparam logic [7:0] NORM_KEEP = level_rows(4);

  // WRITE SIDE
  logic        [     BANK_W-1:0]                          wr_bank_r;
  logic        [     BANK_W-1:0]                          wr_bank;
  logic        [ RAM_ADDR_W-1:0]                          wr_addr;
  // The sorted position is set by this step and read by the output stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                              in_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIVOT CHOICE
  logic        [TOKEN_DELAY-1:0]                          token_valid_r;
  logic        [TOKEN_DELAY-1:0][BANK_W-1:0]              token_bank_r;
  logic                                                   sel_valid_r;
  logic        [     BANK_W-1:0]                          sel_bank_r;
  logic        [      COL_W-1:0]                          sel_pivot_r;

  // READ SEQUENCER
  logic                                                   seq_active_r;
  logic        [      COL_W-1:0]                          seq_slot_r;
  logic        [      COL_W-1:0]                          seq_pivot_r;
  logic        [     BANK_W-1:0]                          seq_bank_r;
  logic                                                   rd_en;
  logic        [      COL_W-1:0]                          rd_slot;
  logic        [      COL_W-1:0]                          rd_pivot;
  logic        [     BANK_W-1:0]                          rd_bank;
  logic        [      COL_W-1:0]                          rd_col;
  logic                                                   rd_valid_r;
  logic                                                   rd_first_r;
  logic        [     WORD_W-1:0]                          rd_word;
  cplx_entry_t [       ROWS-1:0]                          rd_rows;
  logic        [   TAG_IN_W-1:0]                          rd_tag;
  logic        [   TAG_IN_W-1:0]                          array_tag;
  logic        [       ROWS-1:0][       1:0][ENTRY_W-1:0] array_in;

  // TAG DELAY LINE
  logic        [ TAG_ADDR_W-1:0]                          tag_ptr_r;
  logic        [   TAG_IN_W-1:0]                          norm_tag;
  // Only the scale of the tag is needed to round the side value.
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                              norm_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // RENORMALIZATION AND RETIREMENT
  logic                                                   norm_valid_r;
  logic                                                   norm_first_r;
  // The last step uses row 0 only.
  /* verilator lint_off UNUSEDSIGNAL */
  cplx_entry_t [       ROWS-1:0]                          norm_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SIDE_W-1:0]                          side_nxt;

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
      array_in[row][0] = rd_rows[row].re;
      array_in[row][1] = rd_rows[row].im;
    end
  end

  // CORDIC ARRAY
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int LEVEL = (stage == 0) ? 0 : (stage - 1) / NITER;
    localparam int ITER = (stage == 0) ? 0 : (stage - 1) % NITER;
    localparam int IN_W = stage_width(stage - 1);
    localparam int OUT_W = stage_width(stage);

    logic                            valid;
    logic                            first;
    // Rows that no longer reach row 0 of the last step are left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][1:0][OUT_W-1:0] data;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_input
      tbr_qr_cordic #(
          .ROWS  (ROWS),
          .LEVEL (LEVEL),
          .ITER  (ITER),
          .PREROT(1'b1),
          .IN_W  (IN_W),
          .OUT_W (OUT_W),
          .KEEP  (stage_keep(stage))
      ) u_cordic (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(rd_valid_r),
          .i_first(rd_first_r),
          .i_data (array_in),
          .o_valid(valid),
          .o_first(first),
          .o_data (data)
      );
    end else begin : g_chain
      tbr_qr_cordic #(
          .ROWS  (ROWS),
          .LEVEL (LEVEL),
          .ITER  (ITER),
          .PREROT(1'b0),
          .IN_W  (IN_W),
          .OUT_W (OUT_W),
          .KEEP  (stage_keep(stage))
      ) u_cordic (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(g_stage[stage-1].valid),
          .i_first(g_stage[stage-1].first),
          .i_data (g_stage[stage-1].data),
          .o_valid(valid),
          .o_first(first),
          .o_data (data)
      );
    end
  end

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
      .o_rd_data(norm_tag)
  );

  // RENORMALIZATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
      norm_first_r <= 1'b0;
    end else begin
      norm_valid_r <= g_stage[STAGES-1].valid;
      norm_first_r <= g_stage[STAGES-1].valid && g_stage[STAGES-1].first;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_norm
    if (NORM_KEEP[row]) begin : g_keep
      logic signed [LEVEL3_W:0] re_round;
      logic signed [LEVEL3_W:0] im_round;
      cplx_entry_t              entry_r;

      assign re_round = ($signed(g_stage[STAGES-1].data[row][0]) + 4) >>> 3;
      assign im_round = ($signed(g_stage[STAGES-1].data[row][1]) + 4) >>> 3;

      always_ff @(posedge i_clk) begin
        entry_r.re <= re_round[ENTRY_W-1:0];
        entry_r.im <= im_round[ENTRY_W-1:0];
      end

      assign norm_r[row] = entry_r;
    end else begin : g_drop
      assign norm_r[row] = '0;
    end
  end

  // SIDE VALUE AND ROW RETIREMENT
  assign norm_meta = col_meta_t'(norm_tag[META_W-1:0]);

  always_comb begin
    logic signed [LEVEL3_W-1:0] re_side;
    logic signed [LEVEL3_W-1:0] im_side;
    logic        [         4:0] amount;
    amount   = 5'd6 + 5'(norm_meta.scale);
    re_side  = (LEVEL3_W'(norm_r[0].re) + (LEVEL3_W'(1) <<< (amount - 5'd1))) >>> amount;
    im_side  = (LEVEL3_W'(norm_r[0].im) + (LEVEL3_W'(1) <<< (amount - 5'd1))) >>> amount;
    side_nxt = {sat16(im_side), sat16(re_side)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= norm_valid_r;
      o_first <= norm_valid_r && norm_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= {side_nxt, norm_tag};
  end

  if (LAST) begin : g_no_rows
    assign o_rows = '0;
  end else begin : g_rows
    always_ff @(posedge i_clk) begin
      for (int row = 0; row < ROWS - 1; row++) begin
        o_rows[row] <= norm_r[row+1];
      end
    end
  end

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

  // The renormalized rows fit the width between steps.
  for (genvar row = 0; row < ROWS; row++) begin : g_norm_range
    if (NORM_KEEP[row]) begin : g_keep
      a_norm_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_stage[STAGES-1].valid |->
          g_norm[row].g_keep.re_round[LEVEL3_W:ENTRY_W-1] inside {'0, '1} &&
          g_norm[row].g_keep.im_round[LEVEL3_W:ENTRY_W-1] inside {'0, '1});
    end
  end
`endif

endmodule
