// First-word-fall-through FIFO held in the RAM wrapper, one push and one pop a cycle.
module tbr_irc_buffer #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int OUT_DEPTH = 2;

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ CNT_W-1:0] stored_r;  // words in the RAM, not yet read
  logic              read_pending_r;
  logic              push;
  logic              read;
  logic [ WIDTH-1:0] read_data;
  logic              out_ready;
  logic [       1:0] out_count;

  assign o_ready = i_rst_n && (stored_r != CNT_W'(DEPTH));
  assign push = i_valid && o_ready;

  // A word is read only after the edge that wrote it, so the RAM never sees
  // a read of the address being written. The read counts the pop of this
  // cycle, so two output entries keep up with one pop a cycle.
  assign read = (stored_r != '0) &&
      ((out_count + 2'(read_pending_r) - 2'(o_valid && i_ready)) < 2'(OUT_DEPTH));

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r      <= '0;
      rd_addr_r      <= '0;
      stored_r       <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (push) begin
        wr_addr_r <= wr_addr_r + 1'b1;
      end
      if (read) begin
        rd_addr_r <= rd_addr_r + 1'b1;
      end
      stored_r       <= stored_r + CNT_W'(push) - CNT_W'(read);
      read_pending_r <= read;
    end
  end

  // STORAGE
  tbr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_data),
      .i_rd_en  (read),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(read_data)
  );

  // OUTPUT STAGE
  tbr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(read_pending_r),
      .o_ready(out_ready),
      .i_data (read_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(out_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $fatal(1, "tbr_irc_buffer: DEPTH must be a power of two");
  end

  a_read_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> out_ready);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= CNT_W'(DEPTH));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
