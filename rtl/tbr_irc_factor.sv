// Whitening factor of a group's noise covariance, one group every 8 cycles.
module tbr_irc_factor
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    output logic        o_ready,
    // H and sigma squared travel in the record store, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  grp_rec_t    i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_valid,
    input  logic        i_ready,
    output factor_out_t o_factor
);

  localparam int SPACING = 8;
  localparam int FRONT = 4;

  // PIPELINE CONTROL
  // The whole factor advances together and stops only when its output FIFO
  // is full and a result is due. Groups are taken at least 8 advancing
  // cycles apart, which the shared lanes of each step rely on.
  logic             advance;
  logic             fifo_ready;
  logic             scale_valid;
  logic [      2:0] gap_r;
  logic             take;
  logic [FRONT-1:0] front_valid_r;

  assign advance = !scale_valid || fifo_ready;
  assign o_ready = i_rst_n && advance && (gap_r == '0);
  assign take    = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r         <= '0;
      front_valid_r <= '0;
    end else if (advance) begin
      if (take) begin
        gap_r <= 3'(SPACING - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
      front_valid_r <= {front_valid_r[FRONT-2:0], take};
    end
  end

  // FRONT 0: USED ENTRIES
  side_t                             side_r [FRONT];
  logic      [MAX_RX-1:0][COV_W-1:0] diag_r;
  cplx_cov_t [       5:0]            off_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      side_r[0]          <= '0;
      side_r[0].irc      <= i_grp.job.desc.irc;
      side_r[0].rx       <= i_grp.job.desc.rx;
      side_r[0].carrier  <= i_grp.job.carrier;
      side_r[0].group_id <= i_grp.group_id;
      for (int i = 0; i < MAX_RX; i++) begin
        diag_r[i] <= (RX_W'(i) < i_grp.job.desc.rx) ? i_grp.cov.diag[i] : '0;
      end
      for (int i = 0; i < MAX_RX; i++) begin
        for (int j = i + 1; j < MAX_RX; j++) begin
          off_r[off_index(2'(i), 2'(j))] <= (RX_W'(j) < i_grp.job.desc.rx) ?
              i_grp.cov.off[off_index(2'(i), 2'(j))] : '0;
        end
      end
      for (int stage = 1; stage < FRONT; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  // FRONT 1: LARGEST AND SMALLEST DIAGONAL
  logic      [ COV_W-1:0]            largest_r;
  logic      [ COV_W-1:0]            smallest_r;
  logic      [MAX_RX-1:0][COV_W-1:0] diag_1_r;
  cplx_cov_t [       5:0]            off_1_r;
  logic      [ COV_W-1:0]            largest;
  logic      [ COV_W-1:0]            smallest;

  // Pairs first, so the compares form a tree. Unused entries are zero, which
  // leaves the largest alone, and count as all ones for the smallest.
  function automatic logic [COV_W-1:0] larger(input logic [COV_W-1:0] a, input logic [COV_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  function automatic logic [COV_W-1:0] smaller(input logic [COV_W-1:0] a,
                                               input logic [COV_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  logic [MAX_RX-1:0][COV_W-1:0] diag_or_top;

  always_comb begin
    for (int i = 0; i < MAX_RX; i++) begin
      diag_or_top[i] = (RX_W'(i) < side_r[0].rx) ? diag_r[i] : '1;
    end
    largest = larger(larger(diag_r[0], diag_r[1]), larger(diag_r[2], diag_r[3]));
    smallest =
        smaller(smaller(diag_or_top[0], diag_or_top[1]), smaller(diag_or_top[2], diag_or_top[3]));
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      largest_r  <= largest;
      smallest_r <= smallest;
      diag_1_r   <= diag_r;
      off_1_r    <= off_r;
    end
  end

  // FRONT 2: EXPONENT
  logic signed [TURN_W-1:0]            turn;
  logic        [ COV_W-1:0]            smallest_2_r;
  logic        [MAX_RX-1:0][COV_W-1:0] diag_2_r;
  cplx_cov_t   [       5:0]            off_2_r;
  logic                                degenerate_r;
  logic signed [TURN_W-1:0]            turn_r;

  // t = floor((z - 28) / 2), with z the top bit of the largest diagonal
  always_comb begin
    turn = TURN_W'(($signed(7'(bit_length(64'(largest_r)))) - 7'sd1 - 7'(TARGET_Z)) >>> 1);
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      turn_r       <= turn;
      degenerate_r <= (largest_r == '0);
      smallest_2_r <= smallest_r;
      diag_2_r     <= diag_1_r;
      off_2_r      <= off_1_r;
    end
  end

  // FRONT 3: NORMALIZATION
  function automatic logic signed [63:0] normalize(input logic signed [63:0] value,
                                                   input logic signed [TURN_W-1:0] turn_value);
    if (turn_value >= 0) begin
      return value >>> (2 * turn_value);
    end
    return value <<< (-2 * turn_value);
  endfunction

  function automatic logic [PIVOT_W-1:0] clamp_floor(input logic signed [63:0] value);
    return (value < 64'sd1) ? PIVOT_W'(1) : PIVOT_W'(value);
  endfunction

  work_t work_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      work_r <= '0;
      work_r.side <= side_r[2];
      work_r.side.degenerate <= degenerate_r;
      work_r.side.turn <= turn_r;
      work_r.floor_level <= PIVOT_W'(clamp_floor(
          normalize(64'($signed({1'b0, smallest_2_r})), turn_r) >>> FLOOR_BITS
      ));
      for (int i = 0; i < MAX_RX; i++) begin
        work_r.a[i][i].re <= WORK_W'(normalize(64'($signed({1'b0, diag_2_r[i]})), turn_r));
        work_r.e[i][i].re <= WORK_W'(1 << E_ONE_BITS);
        for (int j = 0; j < i; j++) begin
          work_r.a[i][j].re <= clamp_work(
              70'(normalize(64'($signed(off_2_r[off_index(2'(j), 2'(i))].re)), turn_r))
          );
          // The clamp is symmetric, so negating after it gives the same
          // value and keeps the negation to 31 bits.
          work_r.a[i][j].im <= -clamp_work(
              70'(normalize(64'($signed(off_2_r[off_index(2'(j), 2'(i))].im)), turn_r))
          );
        end
      end
    end
  end

  // ELIMINATION
  logic  step_valid[STEPS+1];
  work_t step_work [STEPS+1];

  assign step_valid[0] = front_valid_r[FRONT-1];
  assign step_work[0]  = work_r;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    tbr_irc_step #(
        .STEP(step)
    ) u_step (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_enable(advance),
        .i_valid (step_valid[step]),
        .i_work  (step_work[step]),
        .o_valid (step_valid[step+1]),
        .o_work  (step_work[step+1])
    );
  end

  // ROW SCALING
  factor_out_t result;

  tbr_irc_scale u_scale (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(advance),
      .i_valid (step_valid[STEPS]),
      .i_work  (step_work[STEPS]),
      .o_valid (scale_valid),
      .o_factor(result)
  );

  // o_count is left open because the writer needs only o_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH($bits(factor_out_t)),
      .DEPTH(2)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(scale_valid),
      .o_ready(fifo_ready),
      .i_data (result),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_factor),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_grp.job.desc.irc |-> (i_grp.job.desc.rx >= RX_W'(2)) &&
      (i_grp.job.desc.rx <= RX_W'(MAX_RX)));
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid[0] && !work_r.side.degenerate |->
      (work_r.a[0][0].re[29:28] != 2'b00) || (work_r.a[1][1].re[29:28] != 2'b00) ||
      (work_r.a[2][2].re[29:28] != 2'b00) || (work_r.a[3][3].re[29:28] != 2'b00));
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (front_valid_r == '0) && !step_valid[0]);
`endif

endmodule
