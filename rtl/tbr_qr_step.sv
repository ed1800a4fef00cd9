// One step of the sorted QR: pivot choice, CORDIC array and renormalization.
module tbr_qr_step
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
#(
    parameter  int STEP      = 0,
    localparam int ROWS      = QR_ROWS - STEP,      // live rows of this step
    localparam int TAG_IN_W  = tag_width(STEP),
    localparam int TAG_OUT_W = tag_width(STEP + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  cplx_entry_t [     ROWS-1:0] i_rows,
    input  logic        [ TAG_IN_W-1:0] i_tag,
    output logic                        o_valid,
    output logic                        o_first,
    output cplx_entry_t [     ROWS-2:0] o_rows,
    output logic        [TAG_OUT_W-1:0] o_tag
);

  localparam bit LAST = (STEP == MAX_LAYERS - 1);
  localparam int STAGES = ARRAY_STAGES;
  localparam logic [7:0] ALL_ROWS = 8'((1 << ROWS) - 1);

  // ROWS USED IN THE LAST STEP
  // Only row 0 leaves the last step, so a row is kept only while it still
  // reaches row 0 through the pairs of the levels ahead.
  function automatic logic [7:0] partner_rows(input logic [7:0] rows, input int level);
    int         stride;
    logic [7:0] needed;
    stride = 1 << (level - 1);
    needed = rows;
    for (int row = 0; row < ROWS; row++) begin
      if (rows[row] && row % (2 * stride) == 0 && row + stride < ROWS) begin
        needed[row+stride] = 1'b1;
      end
      if (rows[row] && row % (2 * stride) == stride) begin
        needed[row-stride] = 1'b1;
      end
    end
    return needed;
  endfunction

  // Rows needed at the input of a real level (1 to 3), or after level 3 (4)
  function automatic logic [7:0] level_rows(input int level);
    logic [7:0] needed;
    if (!LAST) return ALL_ROWS;
    needed = 8'd1;
    for (int back = 3; back >= level; back--) begin
      needed = partner_rows(needed, back);
    end
    return needed;
  endfunction

  function automatic logic [7:0] stage_keep(input int stage);
    int level;
    int iter;
    if (stage == 0) return level_rows(1);
    level = (stage - 1) / NITER;
    iter  = (stage - 1) % NITER;
    if (level == 0) return level_rows(1);
    return (iter == NITER - 1) ? level_rows(level + 1) : level_rows(level);
  endfunction

  function automatic int stage_width(input int stage);
    int level;
    if (stage < 0) return ENTRY_W;
    if (stage == 0) return ENTRY_W;
    level = (stage - 1) / NITER;
    if (level <= 1) return PHASE_W;
    if (level == 2) return LEVEL2_W;
    return LEVEL3_W;
  endfunction

  localparam logic [7:0] NORM_KEEP = level_rows(4);

  // PIVOT AND REORDER
  logic                                         array_valid;
  logic                                         array_first;
  logic        [    ROWS-1:0][1:0][ENTRY_W-1:0] array_in;
  logic        [TAG_IN_W-1:0]                   norm_tag;
  // Only the scale of the tag is needed to round the side value.
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                    norm_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // RENORMALIZATION AND RETIREMENT
  logic                                         norm_valid_r;
  logic                                         norm_first_r;
  // The last step uses row 0 only.
  /* verilator lint_off UNUSEDSIGNAL */
  cplx_entry_t [    ROWS-1:0]                   norm_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  SIDE_W-1:0]                   side_nxt;

  // PIVOT AND REORDER
  tbr_qr_pivot #(
      .STEP(STEP)
  ) u_pivot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_first   (i_first),
      .i_rows    (i_rows),
      .i_tag     (i_tag),
      .o_valid   (array_valid),
      .o_first   (array_first),
      .o_data    (array_in),
      .o_norm_tag(norm_tag)
  );

  // CORDIC ARRAY
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int LEVEL = (stage == 0) ? 0 : (stage - 1) / NITER;
    localparam int ITER = (stage == 0) ? 0 : (stage - 1) % NITER;
    localparam int IN_W = stage_width(stage - 1);
    localparam int OUT_W = stage_width(stage);

    logic                            valid;
    logic                            first;
    // Rows that no longer reach row 0 of the last step are left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][1:0][OUT_W-1:0] data;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_input
      tbr_qr_cordic #(
          .ROWS  (ROWS),
          .LEVEL (LEVEL),
          .ITER  (ITER),
          .PREROT(1'b1),
          .IN_W  (IN_W),
          .OUT_W (OUT_W),
          .KEEP  (stage_keep(stage))
      ) u_cordic (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(array_valid),
          .i_first(array_first),
          .i_data (array_in),
          .o_valid(valid),
          .o_first(first),
          .o_data (data)
      );
    end else begin : g_chain
      tbr_qr_cordic #(
          .ROWS  (ROWS),
          .LEVEL (LEVEL),
          .ITER  (ITER),
          .PREROT(1'b0),
          .IN_W  (IN_W),
          .OUT_W (OUT_W),
          .KEEP  (stage_keep(stage))
      ) u_cordic (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(g_stage[stage-1].valid),
          .i_first(g_stage[stage-1].first),
          .i_data (g_stage[stage-1].data),
          .o_valid(valid),
          .o_first(first),
          .o_data (data)
      );
    end
  end

  // RENORMALIZATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
      norm_first_r <= 1'b0;
    end else begin
      norm_valid_r <= g_stage[STAGES-1].valid;
      norm_first_r <= g_stage[STAGES-1].valid && g_stage[STAGES-1].first;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_norm
    if (NORM_KEEP[row]) begin : g_keep
      logic signed [LEVEL3_W:0] re_round;
      logic signed [LEVEL3_W:0] im_round;
      cplx_entry_t              entry_r;

      assign re_round = ($signed(g_stage[STAGES-1].data[row][0]) + 4) >>> 3;
      assign im_round = ($signed(g_stage[STAGES-1].data[row][1]) + 4) >>> 3;

      always_ff @(posedge i_clk) begin
        entry_r.re <= re_round[ENTRY_W-1:0];
        entry_r.im <= im_round[ENTRY_W-1:0];
      end

      assign norm_r[row] = entry_r;
    end else begin : g_drop
      assign norm_r[row] = '0;
    end
  end

  // SIDE VALUE AND ROW RETIREMENT
  assign norm_meta = col_meta_t'(norm_tag[META_W-1:0]);

  always_comb begin
    logic signed [LEVEL3_W-1:0] re_side;
    logic signed [LEVEL3_W-1:0] im_side;
    logic        [         4:0] amount;
    amount   = 5'd6 + 5'(norm_meta.scale);
    re_side  = (LEVEL3_W'(norm_r[0].re) + (LEVEL3_W'(1) <<< (amount - 5'd1))) >>> amount;
    im_side  = (LEVEL3_W'(norm_r[0].im) + (LEVEL3_W'(1) <<< (amount - 5'd1))) >>> amount;
    side_nxt = {sat16(im_side), sat16(re_side)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= norm_valid_r;
      o_first <= norm_valid_r && norm_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= {side_nxt, norm_tag};
  end

  if (LAST) begin : g_no_rows
    assign o_rows = '0;
  end else begin : g_rows
    always_ff @(posedge i_clk) begin
      for (int row = 0; row < ROWS - 1; row++) begin
        o_rows[row] <= norm_r[row+1];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The renormalized rows fit the width between steps.
  for (genvar row = 0; row < ROWS; row++) begin : g_norm_range
    if (NORM_KEEP[row]) begin : g_keep
      a_norm_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_stage[STAGES-1].valid |->
          g_norm[row].g_keep.re_round[LEVEL3_W:ENTRY_W-1] inside {'0, '1} &&
          g_norm[row].g_keep.im_round[LEVEL3_W:ENTRY_W-1] inside {'0, '1});
    end
  end
`endif

endmodule
