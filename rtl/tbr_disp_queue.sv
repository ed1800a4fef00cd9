// RE queue of one carrier: a RAM FIFO with two prefetch registers at its head.
module tbr_disp_queue #(
    parameter  int WIDTH = 64,
    parameter  int DEPTH = 96,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // WRITE SIDE
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,

    // HEAD
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop
);

  localparam int AHEAD = 2;
  localparam int AHEAD_CNT_W = $clog2(AHEAD + 1);

  logic [      PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W-1:0] rd_ptr_r;
  logic [      CNT_W-1:0] stored_r;
  logic                   reading_r;  // read data arrives this cycle
  logic                   read;
  logic [      WIDTH-1:0] read_data;
  logic [AHEAD_CNT_W-1:0] ahead_count;
  logic                   ahead_ready;

  // READ ISSUE
  // Count the entry read last cycle and the pop of this cycle so the prefetch
  // registers stay full while the head moves every cycle.
  assign read = (stored_r != '0) && !i_flush
      && ((AHEAD_CNT_W + 1)'(ahead_count) + (AHEAD_CNT_W + 1)'(reading_r)
          < (AHEAD_CNT_W + 1)'(AHEAD) + (AHEAD_CNT_W + 1)'(i_pop));

  assign o_full = (stored_r == CNT_W'(DEPTH));

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      stored_r  <= '0;
      reading_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (read) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      stored_r  <= stored_r + CNT_W'(i_push) - CNT_W'(read);
      reading_r <= read;
    end
  end

  // STORAGE
  tbr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data)
  );

  // PREFETCH
  tbr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(AHEAD)
  ) u_ahead (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(reading_r),
      .o_ready(ahead_ready),
      .i_data (read_data),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (o_data),
      .o_count(ahead_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> !o_full);
  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) reading_r |-> ahead_ready);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> o_valid);
`endif

endmodule
