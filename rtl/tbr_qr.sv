// Sorted MMSE QR of [H; sigma I] on a pipelined CORDIC Givens array.
module tbr_qr
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_grp_valid,
    output logic     o_grp_ready,
    input  grp_rec_t i_grp,
    output logic     o_qr_valid,
    input  logic     i_qr_ready,
    output qr_rec_t  o_qr
);

  localparam int GROUP_CYCLES = 8;
  localparam int PAIRS_UP = MAX_LAYERS * (MAX_LAYERS - 1) / 2;  // entries above the diagonal

  // Record as stored in the output buffer, without the entries that are always zero
  typedef struct packed {
    job_t                                    job;
    logic [GROUP_ID_W-1:0]                   group_id;
    logic signed [MAX_LAYERS-1:0][LAT_W-1:0] r_diag;
    cplx_lat_t [PAIRS_UP-1:0]                r_up;
    cplx_lat_t [MAX_LAYERS-1:0][MAX_RX-1:0]  g;
    logic [G_SHIFT_W-1:0]                    shift;
    logic [MAX_LAYERS-1:0][LAYER_IDX_W-1:0]  perm;
    logic [MAX_LAYERS-1:0]                   rank;
  } stored_rec_t;

  function automatic stored_rec_t pack_record(input qr_rec_t rec);
    stored_rec_t stored;
    int          index;
    stored.job      = rec.job;
    stored.group_id = rec.group_id;
    stored.r_diag   = rec.r_diag;
    stored.g        = rec.g;
    stored.shift    = rec.shift;
    stored.perm     = rec.perm;
    stored.rank     = rec.rank;
    stored.r_up     = '0;
    index           = 0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        stored.r_up[index] = rec.r_off[row][col];
        index++;
      end
    end
    return stored;
  endfunction

  function automatic qr_rec_t unpack_record(input stored_rec_t stored);
    qr_rec_t rec;
    int      index;
    rec          = '0;
    rec.job      = stored.job;
    rec.group_id = stored.group_id;
    rec.r_diag   = stored.r_diag;
    rec.g        = stored.g;
    rec.shift    = stored.shift;
    rec.perm     = stored.perm;
    rec.rank     = stored.rank;
    index        = 0;
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        rec.r_off[row][col] = stored.r_up[index];
        index++;
      end
    end
    return rec;
  endfunction

  // ADMISSION
  logic                       accept;
  logic                       pop;
  logic                       ready_r;
  logic        [         2:0] gap_r;
  logic        [         2:0] gap_nxt;
  logic        [     SEQ_W:0] outstanding_r;
  logic        [     SEQ_W:0] outstanding_nxt;

  // SIDEBAND
  logic                       side_write;
  qr_side_t                   side_in;
  logic        [   SEQ_W-1:0] side_wr_seq_r;
  logic                       side_read;
  logic        [   SEQ_W-1:0] side_rd_seq_r;
  qr_side_t                   side_out;

  // COLUMNS BETWEEN STEPS
  logic        [MAX_LAYERS:0] col_valid;
  logic        [MAX_LAYERS:0] col_first;
  cplx_entry_t [ QR_ROWS-1:0] first_rows;
  col_meta_t                  first_meta;

  // OUTPUT BUFFER
  logic                       rec_valid;
  qr_rec_t                    rec;
  logic        [     SEQ_W:0] buf_wr_ptr_r;
  logic        [     SEQ_W:0] buf_rd_ptr_r;
  logic                       buf_read;
  logic                       buf_pending_r;
  stored_rec_t                buf_word;
  logic                       head_valid_r;
  qr_rec_t                    head_r;

  // ADMISSION
  // Credits cover every group from its acceptance until tbr_rot takes it, so
  // the pipeline never has to stop, and the ready leaves a flop.
  assign o_grp_ready     = i_rst_n && ready_r;
  assign accept          = i_grp_valid && o_grp_ready;
  assign pop             = o_qr_valid && i_qr_ready;
  assign gap_nxt         = accept ? 3'(GROUP_CYCLES - 1) : (gap_r != '0) ? gap_r - 1'b1 : '0;
  assign outstanding_nxt = outstanding_r + (SEQ_W + 1)'(accept) - (SEQ_W + 1)'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b1;
      gap_r         <= '0;
      outstanding_r <= '0;
    end else begin
      ready_r       <= (gap_nxt == '0) && (outstanding_nxt < (SEQ_W + 1)'(OUT_DEPTH));
      gap_r         <= gap_nxt;
      outstanding_r <= outstanding_nxt;
    end
  end

  // SCALING
  tbr_qr_scale u_scale (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (accept),
      .i_grp       (i_grp),
      .o_side_valid(side_write),
      .o_side      (side_in),
      .o_valid     (col_valid[0]),
      .o_first     (col_first[0]),
      .o_rows      (first_rows),
      .o_meta      (first_meta)
  );

  // SIDEBAND
  // Groups leave in order and credits bound them to OUT_DEPTH, so a group's
  // sequence number addresses its sideband until the output stage reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_wr_seq_r <= '0;
      side_rd_seq_r <= '0;
    end else begin
      if (side_write) begin
        side_wr_seq_r <= side_wr_seq_r + 1'b1;
      end
      if (side_read) begin
        side_rd_seq_r <= side_rd_seq_r + 1'b1;
      end
    end
  end

  tbr_ram_1r1w #(
      .WIDTH($bits(qr_side_t)),
      .DEPTH(OUT_DEPTH)
  ) u_side_ram (
      .i_clk    (i_clk),
      .i_wr_en  (side_write),
      .i_wr_addr(side_wr_seq_r),
      .i_wr_data(side_in),
      .i_rd_en  (side_read),
      .i_rd_addr(side_rd_seq_r),
      .o_rd_data(side_out)
  );

  // STEPS
  for (genvar step = 0; step < MAX_LAYERS; step++) begin : g_step
    localparam int ROWS = QR_ROWS - step;

    // Only the side values of the last step leave it, its rows are spent.
    /* verilator lint_off UNUSEDSIGNAL */
    cplx_entry_t [             ROWS-2:0] rows;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [tag_width(step+1)-1:0] tag;

    if (step == 0) begin : g_first
      tbr_qr_step #(
          .STEP(step)
      ) u_step (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(col_valid[step]),
          .i_first(col_first[step]),
          .i_rows (first_rows),
          .i_tag  (first_meta),
          .o_valid(col_valid[step+1]),
          .o_first(col_first[step+1]),
          .o_rows (rows),
          .o_tag  (tag)
      );
    end else begin : g_next
      tbr_qr_step #(
          .STEP(step)
      ) u_step (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(col_valid[step]),
          .i_first(col_first[step]),
          .i_rows (g_step[step-1].rows),
          .i_tag  (g_step[step-1].tag),
          .o_valid(col_valid[step+1]),
          .o_first(col_first[step+1]),
          .o_rows (rows),
          .o_tag  (tag)
      );
    end
  end

  // OUTPUT
  tbr_qr_out u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (col_valid[MAX_LAYERS]),
      .i_first    (col_first[MAX_LAYERS]),
      .i_tag      (g_step[MAX_LAYERS-1].tag),
      .i_side     (side_out),
      .o_side_read(side_read),
      .o_valid    (rec_valid),
      .o_qr       (rec)
  );

  // OUTPUT BUFFER
  // A record is read into the head register once it is written, never in
  // the cycle of its write.
  assign buf_read = (buf_rd_ptr_r != buf_wr_ptr_r) && !buf_pending_r && (!head_valid_r || pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_ptr_r  <= '0;
      buf_rd_ptr_r  <= '0;
      buf_pending_r <= 1'b0;
      head_valid_r  <= 1'b0;
    end else begin
      if (rec_valid) begin
        buf_wr_ptr_r <= buf_wr_ptr_r + 1'b1;
      end
      if (buf_read) begin
        buf_rd_ptr_r <= buf_rd_ptr_r + 1'b1;
      end
      buf_pending_r <= buf_read;
      if (buf_pending_r) begin
        head_valid_r <= 1'b1;
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  tbr_ram_1r1w #(
      .WIDTH($bits(stored_rec_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_ram (
      .i_clk    (i_clk),
      .i_wr_en  (rec_valid),
      .i_wr_addr(buf_wr_ptr_r[SEQ_W-1:0]),
      .i_wr_data(pack_record(rec)),
      .i_rd_en  (buf_read),
      .i_rd_addr(buf_rd_ptr_r[SEQ_W-1:0]),
      .o_rd_data(buf_word)
  );

  always_ff @(posedge i_clk) begin
    if (buf_pending_r) begin
      head_r <= unpack_record(buf_word);
    end
  end

  assign o_qr_valid = head_valid_r;
  assign o_qr       = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid && !o_grp_ready |=> i_grp_valid && $stable(
      i_grp
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_qr_valid && !i_qr_ready |=> o_qr_valid && $stable(
      o_qr
  ));
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= (SEQ_W + 1)'(OUT_DEPTH));
  a_no_pop_without_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> outstanding_r != '0);
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid |-> buf_wr_ptr_r - buf_rd_ptr_r < (SEQ_W + 1)'(OUT_DEPTH));
  a_side_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_read |-> side_rd_seq_r != side_wr_seq_r);
  a_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_pending_r |-> !head_valid_r);
  // One group every 8 cycles while credits remain.
  a_group_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept ##1 (outstanding_r < (SEQ_W + 1)'(OUT_DEPTH - 1)) [* GROUP_CYCLES - 1] |=> o_grp_ready);
`endif

endmodule
