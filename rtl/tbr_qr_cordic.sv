// One CORDIC stage of a QR step: pre-rotation or one micro-rotation of a level.
module tbr_qr_cordic
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter int LEVEL  = 0,    // 0 phase level, 1 to 3 real levels
    parameter int ITER   = 0,    // micro-rotation index
    parameter bit PREROT = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_adv,
    input  logic                     i_valid,
    input  logic                     i_first,           // pivot column, sets the directions
    input  logic signed [DATA_W-1:0] i_re   [QR_ROWS],
    input  logic signed [DATA_W-1:0] i_im   [QR_ROWS],
    output logic                     o_valid,
    output logic                     o_first,
    output logic signed [DATA_W-1:0] o_re   [QR_ROWS],
    output logic signed [DATA_W-1:0] o_im   [QR_ROWS]
);

  localparam int STRIDE = (LEVEL == 0) ? 1 : (1 << (LEVEL - 1));

  logic        [QR_ROWS-1:0][1:0] quad_now;
  logic        [QR_ROWS-1:0][1:0] quad_r;
  logic        [QR_ROWS-1:0][1:0] quad;
  logic        [QR_ROWS-1:0]      dir_now;
  logic        [QR_ROWS-1:0]      dir_r;
  logic        [QR_ROWS-1:0]      dir;
  logic signed [ DATA_W-1:0]      re_nxt   [QR_ROWS];
  logic signed [ DATA_W-1:0]      im_nxt   [QR_ROWS];

  // DIRECTIONS
  always_comb begin
    for (int row = 0; row < QR_ROWS; row++) begin
      quad_now[row] = 2'd0;
      if (i_re[row] < 0) begin
        quad_now[row] = (i_im[row] >= 0) ? 2'd1 : 2'd2;
      end
      if (LEVEL == 0) begin
        dir_now[row] = (i_im[row] >= 0);
      end else if ((row & STRIDE) == 0) begin
        dir_now[row] = (i_re[(row+STRIDE)%QR_ROWS] >= 0);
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
    end else if (i_adv && i_valid && i_first) begin
      quad_r <= quad_now;
      dir_r  <= dir_now;
    end
  end

  // ROTATION
  always_comb begin
    for (int row = 0; row < QR_ROWS; row++) begin
      re_nxt[row] = i_re[row];
      im_nxt[row] = i_im[row];
    end
    for (int row = 0; row < QR_ROWS; row++) begin
      if (PREROT) begin
        unique case (quad[row])
          2'd1: begin
            re_nxt[row] = i_im[row];
            im_nxt[row] = -i_re[row];
          end
          2'd2: begin
            re_nxt[row] = -i_im[row];
            im_nxt[row] = i_re[row];
          end
          default: ;
        endcase
      end else if (LEVEL == 0) begin
        if (dir[row]) begin
          re_nxt[row] = i_re[row] + (i_im[row] >>> ITER);
          im_nxt[row] = i_im[row] - (i_re[row] >>> ITER);
        end else begin
          re_nxt[row] = i_re[row] - (i_im[row] >>> ITER);
          im_nxt[row] = i_im[row] + (i_re[row] >>> ITER);
        end
      end else if ((row & STRIDE) == 0) begin
        if (dir[row]) begin
          re_nxt[row]                  = i_re[row] + (i_re[(row+STRIDE)%QR_ROWS] >>> ITER);
          re_nxt[(row+STRIDE)%QR_ROWS] = i_re[(row+STRIDE)%QR_ROWS] - (i_re[row] >>> ITER);
          im_nxt[row]                  = i_im[row] + (i_im[(row+STRIDE)%QR_ROWS] >>> ITER);
          im_nxt[(row+STRIDE)%QR_ROWS] = i_im[(row+STRIDE)%QR_ROWS] - (i_im[row] >>> ITER);
        end else begin
          re_nxt[row]                  = i_re[row] - (i_re[(row+STRIDE)%QR_ROWS] >>> ITER);
          re_nxt[(row+STRIDE)%QR_ROWS] = i_re[(row+STRIDE)%QR_ROWS] + (i_re[row] >>> ITER);
          im_nxt[row]                  = i_im[row] - (i_im[(row+STRIDE)%QR_ROWS] >>> ITER);
          im_nxt[(row+STRIDE)%QR_ROWS] = i_im[(row+STRIDE)%QR_ROWS] + (i_im[row] >>> ITER);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else if (i_adv) begin
      o_valid <= i_valid;
      o_first <= i_valid && i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      o_re <= re_nxt;
      o_im <= im_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid);
`endif

endmodule
