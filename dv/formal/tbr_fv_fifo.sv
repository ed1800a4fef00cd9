module tbr_fv_fifo #(
    parameter  int WIDTH = 4,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int SEQ_W = $clog2(DEPTH) + 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic [SEQ_W-1:0] i_pick
);

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic [CNT_W-1:0] o_count;

  tbr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // TRACKING
  // Pushes and pops are numbered modulo at least 4 x DEPTH, which is unambiguous
  // because at most DEPTH entries are in flight. The pick is taken in reset
  // and held, so the solver chooses which entry to follow.
  logic             push;
  logic             pop;
  logic             watch_in;
  logic             watch_out;
  logic [SEQ_W-1:0] pick_r;
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [WIDTH-1:0] token_r;
  logic             armed_r;
  logic             held_r;
  logic [WIDTH-1:0] held_data_r;

  // Induction strengthening: the tracked entry sits at its age past the
  // read pointer, and the write pointer is the read pointer plus the count.
  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic [SEQ_W-1:0] pick_age;
  logic [  PTR_W:0] pick_index;
  logic [  PTR_W:0] write_index;
  logic             slot_ok;

  assign pick_age = pick_r - out_seq_r;
  assign pick_index = (PTR_W + 1)'(u_fifo.rd_ptr_r) + (PTR_W + 1)'(pick_age);
  assign write_index = (PTR_W + 1)'(u_fifo.rd_ptr_r) + (PTR_W + 1)'(o_count);
  assign slot_ok = (armed_r == (pick_age < SEQ_W'(o_count))) &&
      (!armed_r || u_fifo.mem_r[PTR_W'((pick_index >= (PTR_W + 1)'(DEPTH)) ?
          pick_index - (PTR_W + 1)'(DEPTH) : pick_index)] == token_r) &&
      (PTR_W + 1)'(u_fifo.wr_ptr_r) == ((write_index >= (PTR_W + 1)'(DEPTH)) ?
          write_index - (PTR_W + 1)'(DEPTH) : write_index) &&
      int'(u_fifo.rd_ptr_r) < DEPTH && int'(u_fifo.wr_ptr_r) < DEPTH && int'(o_count) <= DEPTH;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign watch_in = push && in_seq_r == pick_r;
  assign watch_out = pop && out_seq_r == pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
      armed_r   <= 1'b0;
      held_r    <= 1'b0;
    end else begin
      in_seq_r  <= in_seq_r + SEQ_W'(push);
      out_seq_r <= out_seq_r + SEQ_W'(pop);
      if (watch_in) begin
        armed_r <= 1'b1;
      end else if (watch_out) begin
        armed_r <= 1'b0;
      end
      held_r <= o_valid && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_in) begin
      token_r <= i_data;
    end
    held_data_r <= o_data;
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_fifo_order :
  assert property (@(posedge i_clk) !i_rst_n || !watch_out || (armed_r && o_data == token_r));
  a_fifo_count :
  assert property (@(posedge i_clk) !i_rst_n || SEQ_W'(o_count) == in_seq_r - out_seq_r);
  a_fifo_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !held_r || i_flush || (o_valid && o_data == held_data_r));
  a_fifo_slot :
  assert property (@(posedge i_clk) !i_rst_n || slot_ok);
`else
  a_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_out |-> armed_r && o_data == token_r);
  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SEQ_W'(o_count) == in_seq_r - out_seq_r);
  a_fifo_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_fifo_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok);
`endif

endmodule
