// One-write one-read RAM wrapper with registered read data.
module tbr_ram_1r1w #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 128,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  // BEHAVIORAL MODEL
  // A read of the address being written in the same cycle returns the old
  // word, as the fakeregfile macros do.
  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_known : assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
  a_rd_known : assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
`endif

endmodule
