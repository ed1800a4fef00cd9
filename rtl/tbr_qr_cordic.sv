// One CORDIC stage of a QR step: pre-rotation or one micro-rotation of a level.
module tbr_qr_cordic
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter int         ROWS   = 8,     // live rows of the step
    parameter int         LEVEL  = 0,     // 0 phase level, 1 to 3 real levels
    parameter int         ITER   = 0,     // micro-rotation index
    parameter bit         PREROT = 1'b0,
    parameter int         IN_W   = 25,
    parameter int         OUT_W  = 26,
    parameter logic [7:0] KEEP   = '1     // rows whose result is used later
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic                            i_first,  // pivot column, sets the directions
    input  logic [ROWS-1:0][1:0][ IN_W-1:0] i_data,   // row, then real and imaginary part
    output logic                            o_valid,
    output logic                            o_first,
    output logic [ROWS-1:0][1:0][OUT_W-1:0] o_data
);

  localparam int STRIDE = (LEVEL == 0) ? 1 : (1 << (LEVEL - 1));
  localparam int WIDE_W = OUT_W + 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Every shifted term is rounded half up, and a subtraction adds the
  // inverted term with the inverted rounding bit. The rounding bit is then
  // the adder's carry-in, so each update stays one add. A separate add and
  // subtraction behind a mux map about a third larger with the area script.
  function automatic wide_t shift_add(input wide_t base, input wide_t value, input int shift,
                                      input logic subtract);
    logic signed [WIDE_W:0] halves;  // value >>> shift, then the rounding bit
    wide_t                  term;
    logic                   carry;
    halves = $signed({value, 1'b0}) >>> shift;
    term   = halves[WIDE_W:1] ^ {WIDE_W{subtract}};
    carry  = halves[0] ^ subtract;
    return base + term + carry;
  endfunction

  // Row roles of a real level: the upper row of a pair, the lower row, or a row that sits out
  function automatic bit is_upper(input int row);
    return (row % (2 * STRIDE) == 0) && (row + STRIDE < ROWS);
  endfunction

  function automatic bit is_lower(input int row);
    return row % (2 * STRIDE) == STRIDE;
  endfunction

  wide_t [ROWS-1:0]      re;
  wide_t [ROWS-1:0]      im;
  logic  [ROWS-1:0][1:0] quad_now;
  logic  [ROWS-1:0][1:0] quad_r;
  logic  [ROWS-1:0][1:0] quad;
  logic  [ROWS-1:0]      dir_now;
  logic  [ROWS-1:0]      dir_r;
  logic  [ROWS-1:0]      dir;
  // The rows that KEEP drops are computed here but never registered.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t [ROWS-1:0]      re_nxt;
  wide_t [ROWS-1:0]      im_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      re[row] = WIDE_W'($signed(i_data[row][0]));
      im[row] = WIDE_W'($signed(i_data[row][1]));
    end
  end

  // DIRECTIONS
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      quad_now[row] = 2'd0;
      if (re[row] < 0) begin
        quad_now[row] = (im[row] >= 0) ? 2'd1 : 2'd2;
      end
      if (LEVEL == 0) begin
        dir_now[row] = (im[row] >= 0);
      end else if (is_upper(row)) begin
        dir_now[row] = (re[(row+STRIDE)%ROWS] >= 0);
      end else begin
        dir_now[row] = 1'b0;
      end
    end
  end

  assign quad = i_first ? quad_now : quad_r;
  assign dir  = i_first ? dir_now : dir_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_r <= '0;
      dir_r  <= '0;
    end else if (i_valid && i_first) begin
      quad_r <= quad_now;
      dir_r  <= dir_now;
    end
  end

  // ROTATION
  always_comb begin
    re_nxt = re;
    im_nxt = im;
    for (int row = 0; row < ROWS; row++) begin
      if (PREROT) begin
        unique case (quad[row])
          2'd1: begin
            re_nxt[row] = im[row];
            im_nxt[row] = -re[row];
          end
          2'd2: begin
            re_nxt[row] = -im[row];
            im_nxt[row] = re[row];
          end
          default: ;
        endcase
      end else if (LEVEL == 0) begin
        re_nxt[row] = shift_add(re[row], im[row], ITER, !dir[row]);
        im_nxt[row] = shift_add(im[row], re[row], ITER, dir[row]);
      end else if (is_upper(row)) begin
        re_nxt[row]               = shift_add(re[row], re[(row+STRIDE)%ROWS], ITER, !dir[row]);
        re_nxt[(row+STRIDE)%ROWS] = shift_add(re[(row+STRIDE)%ROWS], re[row], ITER, dir[row]);
        im_nxt[row]               = shift_add(im[row], im[(row+STRIDE)%ROWS], ITER, !dir[row]);
        im_nxt[(row+STRIDE)%ROWS] = shift_add(im[(row+STRIDE)%ROWS], im[row], ITER, dir[row]);
      end else if (!is_lower(row) && ITER < FACTORS) begin
        // Sitting out: the constant gain factor keeps the row at the level's scale.
        re_nxt[row] = shift_add(re[row], re[row], factor_shift(ITER), 1'b0);
        im_nxt[row] = shift_add(im[row], im[row], factor_shift(ITER), 1'b0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= i_valid;
      o_first <= i_valid && i_first;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    if (KEEP[row]) begin : g_keep
      logic [1:0][OUT_W-1:0] data_r;

      always_ff @(posedge i_clk) begin
        data_r[0] <= re_nxt[row][OUT_W-1:0];
        data_r[1] <= im_nxt[row][OUT_W-1:0];
      end

      assign o_data[row] = data_r;
    end else begin : g_drop
      assign o_data[row] = '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);

  // Every result fits the level's width, so the register never wraps.
  for (genvar row = 0; row < ROWS; row++) begin : g_range
    if (KEEP[row]) begin : g_keep
      a_re_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> re_nxt[row][OUT_W] == re_nxt[row][OUT_W-1]);
      a_im_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> im_nxt[row][OUT_W] == im_nxt[row][OUT_W-1]);
    end
  end
`endif

endmodule
