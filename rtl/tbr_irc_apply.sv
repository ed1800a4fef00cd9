// Multiplication of one complex vector by a group's whitening matrix.
module tbr_irc_apply
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_enable,
    input  logic                 i_valid,
    input  logic                 i_whiten,
    input  logic    [  RX_W-1:0] i_rx,
    input  white_t               i_w,
    input  cplx16_t [MAX_RX-1:0] i_x,
    input  logic    [SIDE_W-1:0] i_side,
    output logic                 o_valid,
    output cplx16_t [MAX_RX-1:0] o_x,
    output logic                 o_clip,    // a whitened part was clamped
    output logic    [SIDE_W-1:0] o_side
);

  localparam int STAGES = 6;
  localparam int ACC_W = APPLY_ACC_W;
  localparam logic signed [ACC_W-WHITE_FRAC-1:0] SAMPLE_MAX = (ACC_W - WHITE_FRAC)'(32767);
  localparam logic signed [ACC_W-WHITE_FRAC-1:0] SAMPLE_MIN = -(ACC_W - WHITE_FRAC)'(32768);

  // Carried alongside the arithmetic
  typedef struct packed {
    logic                 whiten;
    logic [RX_W-1:0]      rx;
    cplx16_t [MAX_RX-1:0] x;
    logic [SIDE_W-1:0]    side;
  } carry_t;

  logic        [STAGES-1:0]                 valid_r;
  carry_t                                   carry_r [STAGES];

  // STAGES 1 TO 5: ROW OPERANDS, PRODUCTS AND SUMS
  // Row i takes the lower triangle of w, columns 0 to i.
  logic signed [MAX_RX-1:0][1:0][ACC_W-1:0] row_sum;

  for (genvar row = 0; row < MAX_RX; row++) begin : g_row
    tbr_irc_apply_row #(
        .ROW(row)
    ) u_row (
        .i_clk   (i_clk),
        .i_enable(i_enable),
        .i_w     (i_w[row][row:0]),
        .i_x     (i_x[row:0]),
        .o_sum   (row_sum[row])
    );
  end

  // STAGE 6: ROUNDING AND SATURATION
  function automatic logic [SAMPLE_W-1:0] round_sample(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W-WHITE_FRAC-1:0] value;
    value = (ACC_W - WHITE_FRAC)'(acc >>> WHITE_FRAC);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_W'(32767);
    end else if (value < SAMPLE_MIN) begin
      return SAMPLE_W'(-32768);
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic logic clamps(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W-WHITE_FRAC-1:0] value;
    value = (ACC_W - WHITE_FRAC)'(acc >>> WHITE_FRAC);
    return (value > SAMPLE_MAX) || (value < SAMPLE_MIN);
  endfunction

  logic    [MAX_RX-1:0] row_clip;
  cplx16_t [MAX_RX-1:0] out_r;
  logic                 clip_r;

  always_comb begin
    for (int i = 0; i < MAX_RX; i++) begin
      row_clip[i] = carry_r[STAGES-2].whiten && (RX_W'(i) < carry_r[STAGES-2].rx) &&
          (clamps(row_sum[i][0]) || clamps(row_sum[i][1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      clip_r <= |row_clip;
      for (int i = 0; i < MAX_RX; i++) begin
        if (carry_r[STAGES-2].whiten && (RX_W'(i) < carry_r[STAGES-2].rx)) begin
          out_r[i].re <= round_sample(row_sum[i][0]);
          out_r[i].im <= round_sample(row_sum[i][1]);
        end else begin
          out_r[i] <= carry_r[STAGES-2].x[i];
        end
      end
    end
  end

  // CONTROL AND CARRIED DATA
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      carry_r[0] <= '{whiten: i_whiten, rx: i_rx, x: i_x, side: i_side};
      for (int stage = 1; stage < STAGES; stage++) begin
        carry_r[stage] <= carry_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_x     = out_r;
  assign o_clip  = clip_r;
  assign o_side  = carry_r[STAGES-1].side;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_known_clip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_clip));
  a_triangular :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid && i_whiten |-> (i_w[0][1] == '0) && (i_w[0][2] == '0) &&
      (i_w[0][3] == '0) && (i_w[1][2] == '0) && (i_w[1][3] == '0) && (i_w[2][3] == '0));
`endif

endmodule
