// Noise whitening of the channel estimates and received samples of irc=1 jobs.
module tbr_irc
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_grp_valid,
    output logic                        o_grp_ready,
    input  grp_rec_t                    i_grp,
    input  logic                        i_re_valid,
    output logic                        o_re_ready,
    input  re_rec_t                     i_re,
    output logic                        o_grp_valid,
    input  logic                        i_grp_ready,
    output grp_rec_t                    o_grp,
    output logic                        o_re_valid,
    input  logic                        i_re_ready,
    output re_rec_t                     o_re,
    output logic     [NUM_CARRIERS-1:0] o_pivot_flag
);

  localparam int GROUP_DEPTH = 32;
  localparam int RE_DEPTH = 64;
  localparam int FACTOR_DEPTH = 4;
  localparam int COLUMNS = MAX_LAYERS;
  localparam int COLUMN_W = $clog2(COLUMNS) > 0 ? $clog2(COLUMNS) : 1;

  // Column of H on its way through the group multiplier
  typedef struct packed {
    logic                last;
    logic [COLUMN_W-1:0] column;
  } column_tag_t;

  // GROUP INTAKE
  // A group enters the record store and the factor pipeline together.
  logic        store_ready;
  logic        store_valid;
  grp_rec_t    store_grp;
  logic        factor_in_ready;
  logic        factor_valid;
  factor_out_t factor_out;
  logic        combine;

  assign o_grp_ready = store_ready && factor_in_ready;

  tbr_irc_buffer #(
      .WIDTH($bits(grp_rec_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_grp_valid && factor_in_ready),
      .o_ready(store_ready),
      .i_data (i_grp),
      .o_valid(store_valid),
      .i_ready(combine),
      .o_data (store_grp)
  );

  tbr_irc_factor u_factor (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_grp_valid && store_ready),
      .o_ready (factor_in_ready),
      .i_grp   (i_grp),
      .o_valid (factor_valid),
      .i_ready (combine),
      .o_factor(factor_out)
  );

  // COMBINE
  // An irc=0 group goes straight to the output once no irc=1 group is ahead
  // of it. An irc=1 group sends its H columns through the multiplier, one a
  // cycle, and waits for them in the pending FIFO.
  logic                                    factor_fifo_ready;
  logic                                    factor_fifo_valid;
  factor_t                                 factor_head;
  logic                                    pending_ready;
  logic                                    pending_valid;
  grp_rec_t                                pending_grp;
  logic     [         1:0]                 pending_count;
  logic                                    out_ready;
  logic                                    out_push;
  grp_rec_t                                out_grp;
  logic                                    group_enable;
  logic                                    issue_busy_r;
  logic     [COLUMN_W-1:0]                 issue_column_r;
  cplx16_t  [  MAX_RX-1:0][MAX_LAYERS-1:0] issue_h_r;
  logic     [    RX_W-1:0]                 issue_rx_r;
  white_t                                  issue_w_r;
  logic                                    both_valid;
  logic                                    whiten_group;
  logic                                    direct;
  logic                                    start;
  grp_rec_t                                whitened_grp;

  assign both_valid = store_valid && factor_valid;
  assign whiten_group = factor_out.factor.irc;
  assign direct = both_valid && !whiten_group && factor_fifo_ready && out_ready &&
      !issue_busy_r && (pending_count == '0);
  assign start = both_valid && whiten_group && factor_fifo_ready && pending_ready && !issue_busy_r;
  assign combine = direct || start;

  always_comb begin
    whitened_grp        = store_grp;
    whitened_grp.sigma2 = store_grp.job.desc.irc ? factor_out.sigma2 : store_grp.sigma2;
  end

  // COLUMN ISSUE
  logic                     column_valid;
  cplx16_t     [MAX_RX-1:0] column_x;
  column_tag_t              column_tag;
  logic                     group_out_valid;
  cplx16_t     [MAX_RX-1:0] group_out_x;
  logic                     group_out_clip;
  column_tag_t              group_out_tag;

  assign column_valid = issue_busy_r && group_enable;

  always_comb begin
    for (int rx = 0; rx < MAX_RX; rx++) begin
      column_x[rx] = issue_h_r[rx][issue_column_r];
    end
    column_tag.last   = (issue_column_r == COLUMN_W'(COLUMNS - 1));
    column_tag.column = issue_column_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_busy_r   <= 1'b0;
      issue_column_r <= '0;
    end else if (start) begin
      issue_busy_r   <= 1'b1;
      issue_column_r <= '0;
    end else if (column_valid) begin
      issue_busy_r   <= !column_tag.last;
      issue_column_r <= issue_column_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      issue_h_r  <= store_grp.h;
      issue_rx_r <= factor_out.factor.rx;
      issue_w_r  <= factor_out.factor.w;
    end
  end

  tbr_irc_apply #(
      .SIDE_W($bits(column_tag_t))
  ) u_group_apply (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(group_enable),
      .i_valid (column_valid),
      .i_whiten(1'b1),
      .i_rx    (issue_rx_r),
      .i_w     (issue_w_r),
      .i_x     (column_x),
      .i_side  (column_tag),
      .o_valid (group_out_valid),
      .o_x     (group_out_x),
      .o_clip  (group_out_clip),
      .o_side  (group_out_tag)
  );

  // COLUMN COLLECTION
  cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] collect_h_r;
  cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] collect_h;
  logic                                 collect_last;

  assign group_enable = !(group_out_valid && group_out_tag.last && !out_ready);
  assign collect_last = group_out_valid && group_out_tag.last && group_enable;

  always_comb begin
    collect_h = collect_h_r;
    for (int rx = 0; rx < MAX_RX; rx++) begin
      collect_h[rx][group_out_tag.column] = group_out_x[rx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_out_valid && group_enable) begin
      collect_h_r <= collect_h;
    end
  end

  // H CLAMP FLAG
  // Only the group's first layers columns count. The flag of a group goes
  // into the clamp FIFO with its record, in the order of the factor FIFO.
  logic h_clip_r;  // a used column collected so far was clamped
  logic h_clip;
  logic column_used;

  assign column_used = LAYER_W'(group_out_tag.column) < pending_grp.job.desc.layers;
  assign h_clip = h_clip_r || (group_out_clip && column_used);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_clip_r <= 1'b0;
    end else if (group_out_valid && group_enable) begin
      h_clip_r <= h_clip && !group_out_tag.last;
    end
  end

  tbr_fifo #(
      .WIDTH($bits(grp_rec_t)),
      .DEPTH(2)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(start),
      .o_ready(pending_ready),
      .i_data (whitened_grp),
      .o_valid(pending_valid),
      .i_ready(collect_last),
      .o_data (pending_grp),
      .o_count(pending_count)
  );

  // GROUP OUTPUT
  always_comb begin
    out_push = direct || collect_last;
    out_grp  = whitened_grp;
    if (collect_last) begin
      out_grp   = pending_grp;
      out_grp.h = collect_h;
    end
  end

  // o_count is left open because the writer needs only o_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH($bits(grp_rec_t)),
      .DEPTH(2)
  ) u_group_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_grp),
      .o_valid(o_grp_valid),
      .i_ready(i_grp_ready),
      .o_data (o_grp),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PIVOT FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pivot_flag <= '0;
    end else begin
      o_pivot_flag <= '0;
      if (combine && factor_out.pivot) begin
        o_pivot_flag[store_grp.job.carrier] <= 1'b1;
      end
    end
  end

  // FACTORS FOR THE RE SIDE
  logic factor_pop;

  // o_count is left open because the writer needs only o_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH($bits(factor_t)),
      .DEPTH(FACTOR_DEPTH)
  ) u_factor_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(combine),
      .o_ready(factor_fifo_ready),
      .i_data (factor_out.factor),
      .o_valid(factor_fifo_valid),
      .i_ready(factor_pop),
      .o_data (factor_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A group's clamp flag is pushed after its factor and popped with it, so
  // this FIFO never holds more than the factor FIFO and always has room.
  logic clip_fifo_ready;
  logic clip_fifo_valid;
  logic clip_head;

  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH(1),
      .DEPTH(FACTOR_DEPTH)
  ) u_clip_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(out_push),
      .o_ready(clip_fifo_ready),
      .i_data (collect_last && h_clip),
      .o_valid(clip_fifo_valid),
      .i_ready(factor_pop),
      .o_data (clip_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RE WAIT BUFFER
  logic    wait_valid;
  re_rec_t wait_re;
  logic    re_enable;
  logic    needs_factor;
  logic    factor_known;
  logic    release_re;
  logic    current_whiten_r;
  logic [RX_W-1:0] current_rx_r;
  white_t  current_w_r;
  logic    current_clip_r;
  logic    re_whiten;
  logic [RX_W-1:0] re_rx;
  white_t  re_w;
  logic    re_h_clip;
  re_rec_t re_in_side;
  logic    re_out_valid;
  re_rec_t re_out_side;
  cplx16_t [MAX_RX-1:0] re_out_y;
  logic    re_out_clip;
  logic    re_fifo_ready;
  re_rec_t re_out;

  tbr_irc_buffer #(
      .WIDTH($bits(re_rec_t)),
      .DEPTH(RE_DEPTH)
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_re_valid),
      .o_ready(o_re_ready),
      .i_data (i_re),
      .o_valid(wait_valid),
      .i_ready(release_re),
      .o_data (wait_re)
  );

  // PAIRING
  // The first non-erased RE of a group takes the next factor and clamp flag.
  // Erased REs use neither and pass unchanged.
  assign needs_factor = wait_re.pos.grp_first && !wait_re.pos.erased;
  assign factor_known = factor_fifo_valid && clip_fifo_valid;
  assign re_enable    = !re_out_valid || re_fifo_ready;
  assign release_re   = wait_valid && re_enable && (!needs_factor || factor_known);
  assign factor_pop   = release_re && needs_factor;
  assign re_whiten    = needs_factor ? factor_head.irc : current_whiten_r;
  assign re_rx        = needs_factor ? factor_head.rx : current_rx_r;
  assign re_w         = needs_factor ? factor_head.w : current_w_r;
  assign re_h_clip    = needs_factor ? clip_head : current_clip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_whiten_r <= 1'b0;
      current_clip_r   <= 1'b0;
    end else if (factor_pop) begin
      current_whiten_r <= factor_head.irc;
      current_clip_r   <= clip_head;
    end
  end

  // SATURATION
  // A clamped H column marks every non-erased RE of its group, and a clamped
  // y marks its own RE as it leaves the multiplier.
  always_comb begin
    re_in_side         = wait_re;
    re_in_side.pos.sat = wait_re.pos.sat || (re_h_clip && !wait_re.pos.erased);
  end

  always_ff @(posedge i_clk) begin
    if (factor_pop) begin
      current_rx_r <= factor_head.rx;
      current_w_r  <= factor_head.w;
    end
  end

  tbr_irc_apply #(
      .SIDE_W($bits(re_rec_t))
  ) u_re_apply (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(re_enable),
      .i_valid (release_re),
      .i_whiten(re_whiten && !wait_re.pos.erased),
      .i_rx    (re_rx),
      .i_w     (re_w),
      .i_x     (wait_re.y),
      .i_side  (re_in_side),
      .o_valid (re_out_valid),
      .o_x     (re_out_y),
      .o_clip  (re_out_clip),
      .o_side  (re_out_side)
  );

  always_comb begin
    re_out         = re_out_side;
    re_out.y       = re_out_y;
    re_out.pos.sat = re_out_side.pos.sat || re_out_clip;
  end

  // o_count is left open because the writer needs only o_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH($bits(re_rec_t)),
      .DEPTH(2)
  ) u_re_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(re_out_valid),
      .o_ready(re_fifo_ready),
      .i_data (re_out),
      .o_valid(o_re_valid),
      .i_ready(i_re_ready),
      .o_data (o_re),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  // Records inside the unit: never an output from an empty unit, and never
  // more than the buffers hold.
  localparam int RE_CAPACITY = RE_DEPTH + 2 + 6 + 2;
  localparam int GROUP_CAPACITY = GROUP_DEPTH + 2 + 2 + 2;

  logic [7:0] re_inside_r;
  logic [7:0] group_inside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      re_inside_r    <= '0;
      group_inside_r <= '0;
    end else begin
      re_inside_r <= re_inside_r + 8'(i_re_valid && o_re_ready) - 8'(o_re_valid && i_re_ready);
      group_inside_r <= group_inside_r + 8'(i_grp_valid && o_grp_ready) -
          8'(o_grp_valid && i_grp_ready);
    end
  end

  a_re_from_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_re_valid |-> (re_inside_r != '0));
  a_re_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) re_inside_r <= 8'(RE_CAPACITY));
  a_group_from_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grp_valid |-> (group_inside_r != '0));
  a_group_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_inside_r <= 8'(GROUP_CAPACITY));
  a_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    factor_pop |-> (factor_head.carrier == wait_re.job.carrier) &&
      (factor_head.group_id == wait_re.pos.group_id));
  a_factor_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    combine |-> (factor_out.factor.carrier == store_grp.job.carrier) &&
      (factor_out.factor.group_id == store_grp.group_id));
  a_one_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && start));
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && collect_last));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);
  a_collect_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) collect_last |-> pending_valid);
  a_clip_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> clip_fifo_ready);
  a_clip_behind_factor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clip_fifo_valid |-> factor_fifo_valid);
  a_erased_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_re_valid && o_re.pos.erased |-> !o_re.pos.sat);
  a_re_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_re_valid && !i_re_ready |=> o_re_valid && $stable(
      o_re
  ));
  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp
  ));
  a_flag_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pivot_flag));
`endif

endmodule
