// One row of the whitening product, from its operands to its unrounded sum.
module tbr_irc_apply_row
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
#(
    parameter  int ROW   = 0,
    localparam int ACC_W = APPLY_ACC_W
) (
    input  logic                           i_clk,
    input  logic                           i_enable,
    input  cplx16_t     [ROW:0]            i_w,       // w[ROW][j]
    input  cplx16_t     [ROW:0]            i_x,
    output logic signed [  1:0][ACC_W-1:0] o_sum      // re, im
);

  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int HALF_W = PROD_W + 2;
  localparam logic signed [ACC_W-1:0] HALF_LSB = ACC_W'(1) <<< (WHITE_FRAC - 1);

  typedef logic signed [PROD_W-1:0] prod_t;

  // STAGE 1: OPERANDS
  // Registered here because tbr_irc drives the ports through its column and
  // FIFO read muxes, which must not share a stage with the multiply.
  cplx16_t [ROW:0] w_r;
  cplx16_t [ROW:0] x_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      w_r <= i_w;
      x_r <= i_x;
    end
  end

  // STAGE 2: PRODUCTS
  // rr, ii, ri and ir products of w[ROW][j] and x[j]. The columns past the
  // diagonal hold zero.
  prod_t [MAX_RX-1:0][3:0] prod_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int j = 0; j <= ROW; j++) begin
        prod_r[j][0] <= w_r[j].re * x_r[j].re;
        prod_r[j][1] <= w_r[j].im * x_r[j].im;
        prod_r[j][2] <= w_r[j].re * x_r[j].im;
        prod_r[j][3] <= w_r[j].im * x_r[j].re;
      end
      for (int j = ROW + 1; j < MAX_RX; j++) begin
        prod_r[j] <= '0;
      end
    end
  end

  // STAGE 3: COMPLEX TERMS
  logic signed [MAX_RX-1:0][1:0][TERM_W-1:0] term_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int j = 0; j < MAX_RX; j++) begin
        term_r[j][0] <= TERM_W'(prod_r[j][0]) - TERM_W'(prod_r[j][1]);
        term_r[j][1] <= TERM_W'(prod_r[j][2]) + TERM_W'(prod_r[j][3]);
      end
    end
  end

  // STAGE 4: PAIR SUMS
  logic signed [1:0][1:0][HALF_W-1:0] half_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        half_r[0][part] <= HALF_W'($signed(term_r[0][part])) + HALF_W'($signed(term_r[1][part]));
        half_r[1][part] <= HALF_W'($signed(term_r[2][part])) + HALF_W'($signed(term_r[3][part]));
      end
    end
  end

  // STAGE 5: ROW SUM
  logic signed [1:0][ACC_W-1:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < 2; part++) begin
        acc_r[part] <= ACC_W'($signed(half_r[0][part])) + ACC_W'($signed(half_r[1][part])) +
            HALF_LSB;
      end
    end
  end

  assign o_sum = acc_r;

endmodule
