// One-write one-read RAM wrapper with registered read data.
module tbr_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef TBR_ASAP7_MACROS
  // ASAP7 REGISTER-FILE MACROS
  // Banks of fakeregfile_64x64 or fakeregfile_128x64 side by side, with the
  // bank of each read registered to select the macro output a cycle later.
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_WIDTH = 64;
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [        PAD_WIDTH-1:0]                wr_data_pad;
  logic [            BANKS-1:0][PAD_WIDTH-1:0] rd_data_bank;
  logic [           BANK_W-1:0]                rd_bank_r;
  logic [ADDR_W+MACRO_ADDR_W:0]                wr_addr_ext;
  logic [ADDR_W+MACRO_ADDR_W:0]                rd_addr_ext;
  logic [           BANK_W-1:0]                wr_bank;
  logic [           BANK_W-1:0]                rd_bank;
  logic [     MACRO_ADDR_W-1:0]                wr_row;
  logic [     MACRO_ADDR_W-1:0]                rd_row;

  assign wr_data_pad = PAD_WIDTH'(i_wr_data);
  assign wr_addr_ext = (ADDR_W + MACRO_ADDR_W + 1)'(i_wr_addr);
  assign rd_addr_ext = (ADDR_W + MACRO_ADDR_W + 1)'(i_rd_addr);
  assign wr_row      = wr_addr_ext[MACRO_ADDR_W-1:0];
  assign rd_row      = rd_addr_ext[MACRO_ADDR_W-1:0];
  assign wr_bank     = BANK_W'(wr_addr_ext >> MACRO_ADDR_W);
  assign rd_bank     = BANK_W'(rd_addr_ext >> MACRO_ADDR_W);

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_bank_r <= rd_bank;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [MACRO_WIDTH-1:0] rd_word;

      if (MACRO_DEPTH == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (i_wr_en && (wr_bank == BANK_W'(bank))),
            .waddr_in (wr_row),
            .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_bank == BANK_W'(bank))),
            .raddr_in (rd_row),
            .rdata_out(rd_word)
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (i_wr_en && (wr_bank == BANK_W'(bank))),
            .waddr_in (wr_row),
            .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_bank == BANK_W'(bank))),
            .raddr_in (rd_row),
            .rdata_out(rd_word)
        );
      end

      assign rd_data_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rd_word;
    end
  end

  assign o_rd_data = WIDTH'(rd_data_bank[rd_bank_r]);

`else
  // BEHAVIORAL MODEL
  // A read of the address being written in the same cycle returns the old
  // word. Users must not rely on it, because the macros leave it open.
  logic [WIDTH-1:0] mem_r[DEPTH];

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
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
  a_rd_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
`endif

endmodule
