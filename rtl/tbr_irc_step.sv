// One elimination step of the whitening factor, its updates shared over two lanes.
module tbr_irc_step
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
#(
    parameter int STEP = 0
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_enable,
    input  logic  i_valid,
    input  work_t i_work,
    output logic  o_valid,
    output work_t o_work
);

  localparam int OPS = ops_of_step(STEP);
  localparam int CYCLES = (OPS + LANES - 1) / LANES;
  localparam int COUNT_W = $clog2(CYCLES + 1);
  localparam int LANE_STAGES = 8;
  localparam int LATENCY = CYCLES + LANE_STAGES + 1;

  // Entries this step reads, and entries it writes
  function automatic logic a_read(input int i, input int k);
    return (i > STEP) && (k >= STEP) && (k <= i);
  endfunction

  function automatic logic a_written(input int i, input int k);
    return (i > STEP) && (k > STEP) && (k <= i);
  endfunction

  function automatic logic e_read(input int i, input int k);
    return (k <= i) && ((k <= STEP) || (k == i));
  endfunction

  function automatic logic e_written(input int i, input int k);
    return (i > STEP) && ((k <= STEP) || (k == i));
  endfunction

  // PIVOT
  // The pivot is floored as the group is taken, so the lanes see it from
  // their first update.
  logic [      PIVOT_W-1:0] pivot_in;
  logic                     pivot_low;
  logic [PIVOT_SHIFT_W-1:0] shift_in;

  always_comb begin
    pivot_low = ($signed(i_work.a[STEP][STEP].re) < work_s_t'({1'b0, i_work.floor_level}));
    pivot_in  = pivot_low ? i_work.floor_level : PIVOT_W'(i_work.a[STEP][STEP].re);
    shift_in  = PIVOT_SHIFT_W'(bit_length(64'(pivot_in)));
  end

  // GROUP BANKS
  // Two banks alternate between groups, so a group's carried values are
  // still in place when its last update leaves the lanes.
  work_t                     bank_r        [2];
  logic  [PIVOT_SHIFT_W-1:0] shift_r       [2];
  logic                      fill_slot_r;
  logic                      issue_slot_r;
  logic  [      COUNT_W-1:0] issue_count_r;
  logic                      issuing;
  logic  [      LATENCY-1:0] start_r;
  logic  [      LATENCY-1:0] slot_pipe_r;

  assign issuing = (issue_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r   <= 1'b0;
      issue_slot_r  <= 1'b0;
      issue_count_r <= '0;
      start_r       <= '0;
    end else if (i_enable) begin
      if (i_valid) begin
        fill_slot_r   <= !fill_slot_r;
        issue_slot_r  <= fill_slot_r;
        issue_count_r <= COUNT_W'(CYCLES);
      end else if (issuing) begin
        issue_count_r <= issue_count_r - 1'b1;
      end
      start_r <= {start_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      slot_pipe_r <= {slot_pipe_r[LATENCY-2:0], fill_slot_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      bank_r[fill_slot_r].side <= i_work.side;
      bank_r[fill_slot_r].side.floored <= i_work.side.floored ||
          (pivot_low && (RX_W'(STEP) < i_work.side.rx));
      bank_r[fill_slot_r].floor_level <= i_work.floor_level;
      for (int j = 0; j < STEP; j++) begin
        bank_r[fill_slot_r].pivot[j] <= i_work.pivot[j];
      end
      bank_r[fill_slot_r].pivot[STEP] <= pivot_in;
      shift_r[fill_slot_r] <= shift_in;
      for (int i = 0; i < MAX_RX; i++) begin
        for (int k = 0; k < MAX_RX; k++) begin
          if (a_read(i, k)) begin
            bank_r[fill_slot_r].a[i][k] <= i_work.a[i][k];
          end
          if (e_read(i, k)) begin
            bank_r[fill_slot_r].e[i][k] <= i_work.e[i][k];
          end
        end
      end
    end
  end

  // ISSUE
  // Update n goes to lane n mod 2 in cycle n / 2 of the group.
  logic    [COUNT_W-1:0] issue_index;
  op_t                   lane_op     [LANES];
  work_c_t               lane_x      [LANES];
  work_c_t               lane_a      [LANES];
  work_c_t               lane_b      [LANES];

  assign issue_index = COUNT_W'(CYCLES) - issue_count_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_op[lane] = '0;
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        if (issuing && (issue_index == COUNT_W'(cycle))) begin
          lane_op[lane] = op_of_step(STEP, LANES * cycle + lane);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_op[lane].to_e) begin
        lane_x[lane] = bank_r[issue_slot_r].e[lane_op[lane].row][lane_op[lane].column];
        lane_b[lane] = bank_r[issue_slot_r].e[STEP][lane_op[lane].column];
      end else begin
        lane_x[lane]    = bank_r[issue_slot_r].a[lane_op[lane].row][lane_op[lane].column];
        lane_b[lane].re = bank_r[issue_slot_r].a[lane_op[lane].column][STEP].re;
        lane_b[lane].im = -bank_r[issue_slot_r].a[lane_op[lane].column][STEP].im;
      end
      lane_a[lane] = bank_r[issue_slot_r].a[lane_op[lane].row][STEP];
      if (lane_op[lane].to_e && (lane_op[lane].row == lane_op[lane].column)) begin
        lane_a[lane] = '0;
        lane_b[lane] = '0;
      end
    end
  end

  // LANES
  logic    result_valid[LANES];
  op_t     result_op   [LANES];
  work_c_t result_value[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tbr_irc_lane u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_enable(i_enable),
        .i_valid (lane_op[lane].valid),
        .i_op    (lane_op[lane]),
        .i_pivot (bank_r[issue_slot_r].pivot[STEP]),
        .i_shift (shift_r[issue_slot_r]),
        .i_x     (lane_x[lane]),
        .i_a     (lane_a[lane]),
        .i_b     (lane_b[lane]),
        .o_valid (result_valid[lane]),
        .o_op    (result_op[lane]),
        .o_value (result_value[lane])
    );
  end

  // RESULTS
  work_c_t [MAX_RX-1:0][MAX_RX-1:0] a_out_r;
  work_c_t [MAX_RX-1:0][MAX_RX-1:0] e_out_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int i = 0; i < MAX_RX; i++) begin
          for (int k = 0; k < MAX_RX; k++) begin
            if (result_valid[lane] && (result_op[lane].row == 2'(i)) &&
                (result_op[lane].column == 2'(k))) begin
              if (result_op[lane].to_e && e_written(i, k)) begin
                e_out_r[i][k] <= result_value[lane];
              end
              if (!result_op[lane].to_e && a_written(i, k)) begin
                a_out_r[i][k] <= result_value[lane];
              end
            end
          end
        end
      end
    end
  end

  // OUTPUT
  logic out_slot;

  assign out_slot = slot_pipe_r[LATENCY-1];

  always_comb begin
    o_work             = '0;
    o_work.side        = bank_r[out_slot].side;
    o_work.floor_level = bank_r[out_slot].floor_level;
    for (int j = 0; j <= STEP; j++) begin
      o_work.pivot[j] = bank_r[out_slot].pivot[j];
    end
    for (int i = 0; i < MAX_RX; i++) begin
      for (int k = 0; k < MAX_RX; k++) begin
        if (a_written(i, k)) begin
          o_work.a[i][k] = a_out_r[i][k];
        end
        if (e_written(i, k)) begin
          o_work.e[i][k] = e_out_r[i][k];
        end else if ((i <= STEP) && (k <= i)) begin
          o_work.e[i][k] = bank_r[out_slot].e[i][k];
        end
      end
    end
  end

  assign o_valid = start_r[LATENCY-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Groups come at least 8 cycles apart. A bank is then refilled 16 cycles
  // after it was filled, once its group has left.
  initial begin
    assert (CYCLES < 8 && LATENCY <= 16)
    else $fatal(1, "tbr_irc_step: the schedule does not fit two banks");
  end

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid |-> !issuing && (start_r[6:0] == '0));
  a_results_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !result_valid[0] && !result_valid[1]);
`endif

endmodule
