// One elimination update, (p x - a b) >> s, with exact products from 16x16 partials.
module tbr_irc_lane
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_valid,
    input  op_t                         i_op,
    input  logic    [      PIVOT_W-1:0] i_pivot,
    input  logic    [PIVOT_SHIFT_W-1:0] i_shift,
    input  work_c_t                     i_x,
    input  work_c_t                     i_a,
    input  work_c_t                     i_b,
    output logic                        o_valid,
    output op_t                         o_op,
    output work_c_t                     o_value
);

  localparam int STAGES = 8;

  logic    [STAGES-1:0] valid_r;
  op_t                  op_r    [STAGES];

  // STAGES 0 TO 7: REAL AND IMAGINARY PARTS
  work_c_t              value;

  tbr_irc_lane_half #(
      .PART(0)
  ) u_real (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_pivot (i_pivot),
      .i_shift (i_shift),
      .i_x     (i_x.re),
      .i_a     (i_a),
      .i_b     (i_b),
      .o_value (value.re)
  );

  tbr_irc_lane_half #(
      .PART(1)
  ) u_imag (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_pivot (i_pivot),
      .i_shift (i_shift),
      .i_x     (i_x.im),
      .i_a     (i_a),
      .i_b     (i_b),
      .o_value (value.im)
  );

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      op_r[0] <= i_op;
      for (int stage = 1; stage < STAGES; stage++) begin
        op_r[stage] <= op_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_op    = op_r[STAGES-1];
  assign o_value = value;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid |-> (i_shift >= PIVOT_SHIFT_W'(1)) && (i_shift <= PIVOT_SHIFT_W'(PIVOT_W)));
`endif

endmodule
