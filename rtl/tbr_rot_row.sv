// One row of the rotation array: a row of G times the received vector.
module tbr_rot_row
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
  import tbr_rot_pkg::*;
(
    input  logic                     i_clk,
    input  cplx16_t  [   MAX_RX-1:0] i_g,
    input  cplx16_t  [   MAX_RX-1:0] i_y,
    input  logic     [G_SHIFT_W-1:0] i_shift,  // of the RE in the sum stage
    output rot_acc_t [          1:0] o_half    // re, im
);

  cplx16_t   [MAX_RX-1:0]             op_g_r;
  cplx16_t   [MAX_RX-1:0]             op_y_r;
  rot_prod_t [MAX_RX-1:0][       3:0] prod_r;  // rr, ii, ri, ir
  rot_acc_t  [       1:0][MAX_RX-1:0] sum4_r;  // re, im terms
  rot_acc_t  [       1:0][       1:0] sum2_r;
  rot_acc_t  [       1:0]             acc_r;
  rot_acc_t  [       1:0]             half_r;

  // Each row keeps its own copy of the y operand, so that no multiplier is
  // fed from a port of the row.
  always_ff @(posedge i_clk) begin
    op_g_r <= i_g;
    op_y_r <= i_y;
    for (int rx = 0; rx < MAX_RX; rx++) begin
      prod_r[rx][0] <= ROT_PROD_W'(op_g_r[rx].re) * ROT_PROD_W'(op_y_r[rx].re);
      prod_r[rx][1] <= ROT_PROD_W'(op_g_r[rx].im) * ROT_PROD_W'(op_y_r[rx].im);
      prod_r[rx][2] <= ROT_PROD_W'(op_g_r[rx].re) * ROT_PROD_W'(op_y_r[rx].im);
      prod_r[rx][3] <= ROT_PROD_W'(op_g_r[rx].im) * ROT_PROD_W'(op_y_r[rx].re);
      sum4_r[0][rx] <= ROT_ACC_W'(prod_r[rx][0]) - ROT_ACC_W'(prod_r[rx][1]);
      sum4_r[1][rx] <= ROT_ACC_W'(prod_r[rx][2]) + ROT_ACC_W'(prod_r[rx][3]);
    end
    for (int part = 0; part < 2; part++) begin
      for (int term = 0; term < 2; term++) begin
        sum2_r[part][term] <= sum4_r[part][2*term] + sum4_r[part][2*term+1];
      end
      acc_r[part]  <= sum2_r[part][0] + sum2_r[part][1];
      half_r[part] <= acc_r[part] + (ROT_ACC_W'(1) <<< (5'd22 - 5'(i_shift)));
    end
  end

  assign o_half = half_r;

endmodule
