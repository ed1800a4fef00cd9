// Flop-based synchronous FIFO with valid/ready on both sides.
module tbr_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [CNT_W-1:0]            count_r;
  logic [  CNT_W:0]            count_nxt;  // one bit wider, so a wrap shows
  logic                        push;
  logic                        pop;

  assign o_ready   = (count_r != CNT_W'(DEPTH));
  assign o_valid   = (count_r != '0);
  assign o_data    = mem_r[rd_ptr_r];
  assign o_count   = count_r;
  assign push      = i_valid && o_ready;
  assign pop       = o_valid && i_ready;

  assign count_nxt = {1'b0, count_r} + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= CNT_W'(count_nxt);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The count is checked before it is stored. At a depth of 2^k - 1 every
  // value of count_r is in range, and only the wider sum shows a wrap.
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= (CNT_W + 1)'(DEPTH));
  a_stable_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
