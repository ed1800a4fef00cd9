// Rotation of received vectors by the group's G, with group store and RE wait buffer.
module tbr_rot
  import tbr_pkg::*;
  import tbr_qr_pkg::*;
  import tbr_rot_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_qr_valid,
    output logic     o_qr_ready,
    input  qr_rec_t  i_qr,
    input  logic     i_re_valid,
    output logic     o_re_ready,
    input  re_rec_t  i_re,
    output logic     o_lat_valid,
    input  logic     i_lat_ready,
    output lat_rec_t o_lat
);

  localparam int MACS = 8;  // complex multiply-accumulates per cycle
  localparam int ROWS_PER_PASS = MACS / MAX_RX;
  localparam int PASSES = MAX_LAYERS / ROWS_PER_PASS;
  localparam int PASS_W = PASSES > 1 ? $clog2(PASSES) : 1;
  localparam int WAIT_DEPTH = 256;
  localparam int WAIT_W = $clog2(WAIT_DEPTH);
  localparam int HEAD_DEPTH = 3;
  localparam int PIPE = 7;  // operand, product, three sums, round, shift
  localparam int LAT_DEPTH = PIPE + 2;  // the 9-cycle credit round trip
  localparam int ACC_W = ROT_ACC_W;

  typedef struct packed {
    logic                 erased;
    logic                 last;
    logic [PASS_W-1:0]    pass;
    logic [G_SHIFT_W-1:0] shift;
    lat_rec_t             rec;     // everything but y-hat
  } ctl_t;

  // GROUP STORE
  qr_rec_t                                          cur_r;
  logic                                             cur_valid_r;
  qr_rec_t                                          next_r;
  logic                                             next_valid_r;
  logic                                             take;
  qr_rec_t                                          group;

  // RE WAIT BUFFER
  logic                                             wr_en;
  logic      [              WAIT_W-1:0]             wr_ptr_r;
  logic      [              WAIT_W-1:0]             rd_ptr_r;
  logic      [                WAIT_W:0]             wait_count_r;
  logic                                             rd_en;
  logic                                             rd_pending_r;
  re_rec_t                                          rd_data;
  logic                                             head_room;
  logic                                             head_valid;
  logic                                             head_ready;
  re_rec_t                                          head;
  logic      [$clog2(HEAD_DEPTH+1)-1:0]             head_count;

  // ISSUE
  logic      [              PASS_W-1:0]             pass_r;
  logic                                             issue;
  logic                                             issue_ready;  // head RE and its group are there
  logic                                             credit_free;
  logic                                             issue_last;
  logic                                             need_group;
  logic      [ $clog2(LAT_DEPTH+1)-1:0]             inflight_r;
  logic      [ $clog2(LAT_DEPTH+1)-1:0]             lat_count;
  ctl_t                                             issue_ctl;
  cplx16_t   [       ROWS_PER_PASS-1:0][MAX_RX-1:0] issue_g;

  // MAC PIPELINE
  logic      [                PIPE-1:0]             pipe_valid_r;
  ctl_t      [                PIPE-1:0]             pipe_ctl_r;
  rot_acc_t  [       ROWS_PER_PASS-1:0][       1:0] half;
  cplx_lat_t [          MAX_LAYERS-1:0]             y_hat_r;
  cplx_lat_t [          MAX_LAYERS-1:0]             y_hat_nxt;
  logic                                             push;
  logic                                             lat_room;
  lat_rec_t                                         push_rec;

  // GROUP STORE
  assign o_qr_ready = i_rst_n && !next_valid_r;
  assign group      = take ? next_r : cur_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
    end else begin
      if (i_qr_valid && o_qr_ready) begin
        next_valid_r <= 1'b1;
      end else if (take) begin
        next_valid_r <= 1'b0;
      end
      if (take) begin
        cur_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_qr_valid && o_qr_ready) begin
      next_r <= i_qr;
    end
    if (take) begin
      cur_r <= next_r;
    end
  end

  // RE WAIT BUFFER
  assign o_re_ready = i_rst_n && (wait_count_r != (WAIT_W + 1)'(WAIT_DEPTH));
  assign wr_en      = i_re_valid && o_re_ready;
  assign rd_en      = (wait_count_r != '0) && (32'(head_count) + 32'(rd_pending_r) < HEAD_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      wait_count_r <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      wait_count_r <= wait_count_r + (WAIT_W + 1)'(wr_en) - (WAIT_W + 1)'(rd_en);
      rd_pending_r <= rd_en;
    end
  end

  tbr_ram_1r1w #(
      .WIDTH($bits(re_rec_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_wait (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_re),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  // A read reaches the head FIFO two cycles after it is issued, so three entries
  // carry one read a cycle.
  tbr_fifo #(
      .WIDTH($bits(re_rec_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(rd_pending_r),
      .o_ready(head_room),
      .i_data (rd_data),
      .o_valid(head_valid),
      .i_ready(head_ready),
      .o_data (head),
      .o_count(head_count)
  );

  // ISSUE
  // A non-erased RE takes PASSES cycles of the multiplier array, an erased one
  // takes one. Only its first pass waits for its group and a credit, and with
  // grp_first that pass takes the next group.
  assign need_group = !head.pos.erased && (pass_r == '0) && head.pos.grp_first;
  assign issue_ready = head_valid &&
                       (pass_r != '0 || head.pos.erased || (need_group ? next_valid_r : cur_valid_r));
  assign credit_free = 32'(inflight_r) + 32'(lat_count) < LAT_DEPTH;
  assign issue = issue_ready && (pass_r != '0 || credit_free);
  assign issue_last = head.pos.erased || (pass_r == PASS_W'(PASSES - 1));
  assign take = issue && need_group;
  assign head_ready = issue && issue_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else if (issue) begin
      pass_r <= issue_last ? '0 : pass_r + 1'b1;
    end
  end

  always_comb begin
    issue_ctl = '0;
    issue_ctl.erased = head.pos.erased;
    issue_ctl.last = issue_last;
    issue_ctl.pass = pass_r;
    issue_ctl.shift = group.shift;
    issue_ctl.rec.job = head.job;
    issue_ctl.rec.pos = head.pos;
    if (!head.pos.erased) begin
      issue_ctl.rec.r_diag = group.r_diag;
      issue_ctl.rec.r_off  = group.r_off;
      issue_ctl.rec.perm   = group.perm;
      issue_ctl.rec.rank   = group.rank;
    end
    for (int row = 0; row < ROWS_PER_PASS; row++) begin
      for (int rx = 0; rx < MAX_RX; rx++) begin
        issue_g[row][rx] = '0;
        for (int pass = 0; pass < PASSES; pass++) begin
          if (pass_r == PASS_W'(pass)) begin
            issue_g[row][rx] = group.g[pass*ROWS_PER_PASS+row][rx];
          end
        end
        if (head.pos.erased) begin
          issue_g[row][rx] = '0;
        end
      end
    end
  end

  // MAC PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_ctl_r <= {pipe_ctl_r[PIPE-2:0], issue_ctl};
  end

  for (genvar row = 0; row < ROWS_PER_PASS; row++) begin : g_row
    tbr_rot_row u_row (
        .i_clk  (i_clk),
        .i_g    (issue_g[row]),
        .i_y    (head.y),
        .i_shift(pipe_ctl_r[4].shift),
        .o_half (half[row])
    );
  end

  // ROUNDING AND ASSEMBLY
  function automatic logic signed [LAT_W-1:0] shift_sat(input rot_acc_t value,
                                                        input logic [G_SHIFT_W-1:0] shift);
    rot_acc_t shifted;
    shifted = value >>> (5'd23 - 5'(shift));
    if (shifted > ACC_W'(32767)) return 16'sd32767;
    if (shifted < -ACC_W'(32768)) return -16'sd32768;
    return shifted[LAT_W-1:0];
  endfunction

  always_comb begin
    y_hat_nxt = y_hat_r;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pipe_ctl_r[PIPE-2].pass == PASS_W'(pass)) begin
        for (int row = 0; row < ROWS_PER_PASS; row++) begin
          y_hat_nxt[pass*ROWS_PER_PASS+row].re = shift_sat(half[row][0], pipe_ctl_r[PIPE-2].shift);
          y_hat_nxt[pass*ROWS_PER_PASS+row].im = shift_sat(half[row][1], pipe_ctl_r[PIPE-2].shift);
        end
      end
    end
    if (pipe_ctl_r[PIPE-2].erased) begin
      y_hat_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_valid_r[PIPE-2]) begin
      y_hat_r <= y_hat_nxt;
    end
  end

  assign push = pipe_valid_r[PIPE-1] && pipe_ctl_r[PIPE-1].last;
  assign push_rec = '{
          job: pipe_ctl_r[PIPE-1].rec.job,
          pos: pipe_ctl_r[PIPE-1].rec.pos,
          y_hat: y_hat_r,
          r_diag: pipe_ctl_r[PIPE-1].rec.r_diag,
          r_off: pipe_ctl_r[PIPE-1].rec.r_off,
          perm: pipe_ctl_r[PIPE-1].rec.perm,
          rank: pipe_ctl_r[PIPE-1].rec.rank
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + $bits(inflight_r)'(issue && issue_last) - $bits(inflight_r)'(push);
    end
  end

  tbr_fifo #(
      .WIDTH($bits(lat_rec_t)),
      .DEPTH(LAT_DEPTH)
  ) u_lat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push),
      .o_ready(lat_room),
      .i_data (push_rec),
      .o_valid(o_lat_valid),
      .i_ready(i_lat_ready),
      .o_data (o_lat),
      .o_count(lat_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_qr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_qr_valid && !o_qr_ready |=> i_qr_valid && $stable(
      i_qr
  ));
  a_re_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_re_valid && !o_re_ready |=> i_re_valid && $stable(
      i_re
  ));
  a_lat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lat_valid && !i_lat_ready |=> o_lat_valid && $stable(
      o_lat
  ));
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_count_r <= (WAIT_W + 1)'(WAIT_DEPTH));
  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> head_room);
  a_lat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> lat_room);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(inflight_r) + 32'(lat_count) <= LAT_DEPTH);
  // Every rotated RE uses the decomposition of its own group.
  a_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !head.pos.erased |->
      group.group_id == head.pos.group_id && group.job.carrier == head.job.carrier &&
      group.job.job == head.job.job);
  a_pass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_r != '0 |-> head_valid && !head.pos.erased);
  // The head is refilled whenever REs wait, so the array is never starved.
  a_head_fed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_count_r != '0 && head_count == '0 && !rd_pending_r |-> rd_en);
  // RATE
  // Once two REs are read ahead, taking the head every cycle keeps it valid.
  a_head_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_ready && wait_count_r != '0 && 32'(head_count) + 32'(rd_pending_r) >= 2 |=>
      head_valid && 32'(head_count) + 32'(rd_pending_r) >= 2);
  // An output that takes every record holds at most one, and the credits must
  // then let an RE issue every cycle that its head and group are ready.
  a_issue_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_ready && lat_count <= 1 |-> issue);
`endif

endmodule
