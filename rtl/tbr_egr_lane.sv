// Reorder buffer and byte packer of one carrier.
module tbr_egr_lane
  import tbr_pkg::*;
#(
    localparam int BYTE_IDX_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // WRITE
    input logic     i_wr_valid,
    input llr_rec_t i_wr,

    // BEAT OFFERED
    output logic                     o_beat_valid,
    input  logic                     i_beat_take,
    output logic    [    AXIS_W-1:0] o_beat_data,
    output logic    [AXIS_BYTES-1:0] o_beat_keep,
    output logic                     o_beat_last,
    output logic    [  SYMBOL_W-1:0] o_beat_symbol,
    output logic    [      SC_W-1:0] o_beat_sc,
    output logic    [BYTE_IDX_W-1:0] o_beat_byte,
    output logic    [   EVENT_W-1:0] o_beat_res,     // REs whose last byte is in the beat
    output events_t                  o_beat_events
);

  localparam int ACC_BYTES = AXIS_BYTES + LLR_BYTES;
  localparam int ACC_CNT_W = $clog2(ACC_BYTES + 1);
  localparam int FINE_W = $clog2(AXIS_BYTES);
  localparam int COARSE_W = ACC_CNT_W - FINE_W;
  localparam int REGIONS = (ACC_BYTES + AXIS_BYTES - 1) / AXIS_BYTES;
  localparam int AHEAD = 2;
  localparam int AHEAD_CNT_W = $clog2(AHEAD + 1);

  // One reorder entry
  typedef struct packed {
    logic [LLR_BYTES-1:0][LLR_W-1:0] llr;
    logic [LLR_CNT_W-1:0]            nbytes;
    logic [SYMBOL_W-1:0]             symbol;
    logic [SC_W-1:0]                 sc;
    logic                            last;
    logic                            sat;
    logic                            rank;
    logic                            cap;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Lead byte of one 32-byte region of the packer
  typedef struct packed {
    logic [SC_W-1:0]       sc;
    logic [BYTE_IDX_W-1:0] index;
  } lead_t;

  typedef struct packed {
    logic [EVENT_W-1:0] res;
    events_t            events;
  } tally_t;

  // REORDER BUFFER
  entry_t                          wr_entry;
  logic   [REORDER_DEPTH-1:0]      filled_r;
  logic   [       SLOT_W-1:0]      rd_ptr_r;
  logic                            reading_r;
  logic                            read;
  logic   [      ENTRY_W-1:0]      rd_word;
  logic                            ahead_ready;
  logic                            ahead_valid;
  logic   [      ENTRY_W-1:0]      ahead_data;
  logic   [  AHEAD_CNT_W-1:0]      ahead_count;
  entry_t                          head;
  logic                            take;

  // PACKER
  logic   [    ACC_BYTES-1:0][7:0] acc_r;
  logic   [    ACC_CNT_W-1:0]      count_r;
  logic                            closing_r;
  logic   [     SYMBOL_W-1:0]      symbol_r;
  lead_t  [      REGIONS-1:0]      lead_r;
  tally_t [      REGIONS-1:0]      tally_r;

  logic   [    ACC_BYTES-1:0][7:0] acc_nxt;
  logic   [    ACC_CNT_W-1:0]      count_nxt;
  logic                            closing_nxt;
  lead_t  [      REGIONS-1:0]      lead_nxt;
  tally_t [      REGIONS-1:0]      tally_nxt;

  logic   [    ACC_CNT_W-1:0]      base;  // fill after this cycle's beat
  logic                            closing_left;
  logic   [       FINE_W-1:0]      fine_shift;
  logic   [     COARSE_W-1:0]      coarse;
  logic   [    ACC_BYTES-1:0][7:0] shifted;
  logic   [    ACC_BYTES-1:0][7:0] acc_left;
  logic   [    ACC_BYTES-1:0][7:0] placed;
  logic   [    LLR_BYTES-1:0][7:0] head_bytes;
  logic   [    ACC_CNT_W-1:0]      end_byte;

  // WRITE
  always_comb begin
    wr_entry        = '0;
    wr_entry.llr    = i_wr.llr;
    wr_entry.nbytes = i_wr.nbytes;
    wr_entry.symbol = i_wr.tag.symbol;
    wr_entry.sc     = i_wr.tag.sc;
    wr_entry.last   = i_wr.tag.last;
    wr_entry.sat    = i_wr.tag.sat && !i_wr.tag.erased;
    wr_entry.cap    = i_wr.cap_hit && !i_wr.tag.erased;
    wr_entry.rank   = 1'b0;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      if (i_wr.tag.rank[k] && (LAYER_W'(k) < i_wr.tag.layers)) begin
        wr_entry.rank = i_wr.tag.grp_first && !i_wr.tag.erased;
      end
    end
  end

  // Six 64-bit macro columns in the large build, three in the small build
  tbr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(REORDER_DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr.tag.slot),
      .i_wr_data(wr_entry),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_word)
  );

  // READ IN ORDER
  assign read = filled_r[rd_ptr_r] && !i_flush
      && ((AHEAD_CNT_W + 1)'(ahead_count) + (AHEAD_CNT_W + 1)'(reading_r)
          < (AHEAD_CNT_W + 1)'(AHEAD) + (AHEAD_CNT_W + 1)'(take));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      filled_r  <= '0;
      rd_ptr_r  <= '0;
      reading_r <= 1'b0;
    end else begin
      if (i_wr_valid) begin
        filled_r[i_wr.tag.slot] <= 1'b1;
      end
      if (read) begin
        filled_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      reading_r <= read;
    end
  end

  tbr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(AHEAD)
  ) u_ahead (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(reading_r),
      .o_ready(ahead_ready),
      .i_data (rd_word),
      .o_valid(ahead_valid),
      .i_ready(take),
      .o_data (ahead_data),
      .o_count(ahead_count)
  );

  assign head = ahead_data;

  // BEAT
  assign o_beat_valid = !i_flush && ((count_r >= ACC_CNT_W'(AXIS_BYTES))
      || (closing_r && (count_r != '0)));
  assign o_beat_last = closing_r && (count_r <= ACC_CNT_W'(AXIS_BYTES));
  assign o_beat_data = acc_r[AXIS_BYTES-1:0];
  assign o_beat_symbol = symbol_r;
  assign o_beat_sc = lead_r[0].sc;
  assign o_beat_byte = lead_r[0].index;
  assign o_beat_res = tally_r[0].res;
  assign o_beat_events = tally_r[0].events;

  always_comb begin
    for (int b = 0; b < AXIS_BYTES; b++) begin
      o_beat_keep[b] = (ACC_CNT_W'(b) < count_r);
    end
  end

  // PACKER
  // The head RE goes right after the bytes left by this cycle's beat. It is
  // shifted by the fill modulo 32 ahead of the beat decision, so the output
  // ready only picks between two whole-beat offsets. No RE is taken while a job
  // is closing, which keeps the TLAST beat from moving the offset to zero.
  assign fine_shift = count_r[FINE_W-1:0];
  assign coarse = count_r[ACC_CNT_W-1:FINE_W];

  always_comb begin
    for (int b = 0; b < LLR_BYTES; b++) begin
      head_bytes[b] = (LLR_CNT_W'(b) < head.nbytes) ? head.llr[b] : '0;
    end
    shifted = (8 * ACC_BYTES)'(head_bytes) << {fine_shift, 3'b000};
  end

  always_comb begin
    base = count_r;
    closing_left = closing_r;
    acc_left = acc_r;
    lead_nxt = lead_r;
    tally_nxt = tally_r;
    placed = (coarse == '0) ? shifted : shifted << (8 * AXIS_BYTES);
    if (i_beat_take) begin
      base = o_beat_last ? '0 : count_r - ACC_CNT_W'(AXIS_BYTES);
      closing_left = closing_r && !o_beat_last;
      acc_left = acc_r >> (8 * AXIS_BYTES);
      placed = (coarse == COARSE_W'(1)) ? shifted : shifted << (8 * AXIS_BYTES);
      for (int r = 0; r < REGIONS - 1; r++) begin
        lead_nxt[r]  = lead_r[r+1];
        tally_nxt[r] = tally_r[r+1];
      end
      lead_nxt[REGIONS-1]  = '0;
      tally_nxt[REGIONS-1] = '0;
    end

    take = ahead_valid && !i_flush && !closing_r && (base <= ACC_CNT_W'(AXIS_BYTES));
    end_byte = base + ACC_CNT_W'(head.nbytes) - 1'b1;

    acc_nxt = acc_left;
    count_nxt = base;
    closing_nxt = closing_left;
    if (take) begin
      acc_nxt = acc_left | placed;
      count_nxt = base + ACC_CNT_W'(head.nbytes);
      closing_nxt = head.last;
      for (int r = 0; r < REGIONS; r++) begin
        if ((ACC_CNT_W'(r * AXIS_BYTES) >= base) && (ACC_CNT_W'(r * AXIS_BYTES) < count_nxt)) begin
          lead_nxt[r].sc = head.sc;
          lead_nxt[r].index = BYTE_IDX_W'(ACC_CNT_W'(r * AXIS_BYTES) - base);
        end
        if ((end_byte >> $clog2(AXIS_BYTES)) == ACC_CNT_W'(r)) begin
          tally_nxt[r].res = tally_nxt[r].res + 1'b1;
          tally_nxt[r].events.sat = tally_nxt[r].events.sat + EVENT_W'(head.sat);
          tally_nxt[r].events.rank = tally_nxt[r].events.rank + EVENT_W'(head.rank);
          tally_nxt[r].events.cap = tally_nxt[r].events.cap + EVENT_W'(head.cap);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_r     <= '0;
      count_r   <= '0;
      closing_r <= 1'b0;
      symbol_r  <= '0;
      lead_r    <= '0;
      tally_r   <= '0;
    end else begin
      acc_r     <= acc_nxt;
      count_r   <= count_nxt;
      closing_r <= closing_nxt;
      lead_r    <= lead_nxt;
      tally_r   <= tally_nxt;
      if (take) begin
        symbol_r <= head.symbol;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SC_W-1:0] expect_sc_r;
  logic            in_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      expect_sc_r <= '0;
      in_job_r    <= 1'b0;
    end else if (take) begin
      expect_sc_r <= head.sc + 1'b1;
      in_job_r    <= !head.last;
    end
  end

  a_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_valid |-> !filled_r[i_wr.tag.slot]);
  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) reading_r |-> ahead_ready);
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_beat_take |-> o_beat_valid);
  a_re_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take && in_job_r |-> head.sc == expect_sc_r);
  a_re_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take |-> head.nbytes != '0 && int'(head.nbytes) <= LLR_BYTES);
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= ACC_BYTES);
  a_same_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take && count_r != '0 && !(i_beat_take && o_beat_last) |-> head.symbol == symbol_r);
`endif

endmodule
