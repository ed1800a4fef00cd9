// Sorted MMSE QR of [H; sigma I] on a pipelined CORDIC Givens array.
module tbr_qr
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_grp_valid,
    output logic     o_grp_ready,
    input  grp_rec_t i_grp,
    output logic     o_qr_valid,
    input  logic     i_qr_ready,
    output qr_rec_t  o_qr
);

  localparam int GROUP_CYCLES = 8;
  localparam int SIDE_DEPTH = 48;  // groups in flight, latency / 8 plus margin
  localparam int OUT_DEPTH = 2;

  logic                                adv;
  logic                                accept;
  logic     [                     2:0] gap_r;

  logic                                side_push;
  qr_side_t                            side_in;
  logic                                side_ready;
  logic                                side_valid;
  qr_side_t                            side_head;
  logic                                side_pop;

  logic     [            MAX_LAYERS:0] col_valid;
  logic     [            MAX_LAYERS:0] col_first;
  col_t     [            MAX_LAYERS:0] col;

  logic     [$clog2(SIDE_DEPTH+1)-1:0] side_count;
  logic     [ $clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                rec_valid;
  qr_rec_t                             rec;
  logic                                out_ready;

  // PACING
  // The whole pipeline moves only while the output FIFO has room, so a
  // stalled tbr_rot freezes every group in flight instead of losing one.
  assign adv         = out_ready;
  assign o_grp_ready = i_rst_n && adv && (gap_r == '0);
  assign accept      = i_grp_valid && o_grp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (accept) begin
      gap_r <= 3'(GROUP_CYCLES - 1);
    end else if (adv && gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // SCALING
  tbr_qr_scale u_scale (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv),
      .i_start     (accept),
      .i_grp       (i_grp),
      .o_side_valid(side_push),
      .o_side      (side_in),
      .o_valid     (col_valid[0]),
      .o_first     (col_first[0]),
      .o_col       (col[0])
  );

  tbr_fifo #(
      .WIDTH($bits(qr_side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(side_push),
      .o_ready(side_ready),
      .i_data (side_in),
      .o_valid(side_valid),
      .i_ready(side_pop),
      .o_data (side_head),
      .o_count(side_count)
  );

  // STEPS
  for (genvar step = 0; step < MAX_LAYERS; step++) begin : g_step
    tbr_qr_step #(
        .STEP(step)
    ) u_step (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_adv  (adv),
        .i_valid(col_valid[step]),
        .i_first(col_first[step]),
        .i_col  (col[step]),
        .o_valid(col_valid[step+1]),
        .o_first(col_first[step+1]),
        .o_col  (col[step+1])
    );
  end

  // OUTPUT
  tbr_qr_out u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_adv     (adv),
      .i_valid   (col_valid[MAX_LAYERS]),
      .i_first   (col_first[MAX_LAYERS]),
      .i_col     (col[MAX_LAYERS]),
      .i_side    (side_head),
      .o_side_pop(side_pop),
      .o_valid   (rec_valid),
      .o_qr      (rec)
  );

  tbr_fifo #(
      .WIDTH($bits(qr_rec_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(rec_valid),
      .o_ready(out_ready),
      .i_data (rec),
      .o_valid(o_qr_valid),
      .i_ready(i_qr_ready),
      .o_data (o_qr),
      .o_count(out_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid && !o_grp_ready |=> i_grp_valid && $stable(
      i_grp
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_qr_valid && !i_qr_ready |=> o_qr_valid && $stable(
      o_qr
  ));
  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_push |-> side_ready);
  a_side_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_pop |-> side_valid);
  a_side_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_count <= $bits(
      side_count
  )'(SIDE_DEPTH - 1));
  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count <= $bits(
      out_count
  )'(OUT_DEPTH));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid |-> out_ready);
  // One group every 8 cycles while the output moves.
  a_group_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept ##1 adv [* GROUP_CYCLES - 1] |=> adv |-> o_grp_ready);
`endif

endmodule
