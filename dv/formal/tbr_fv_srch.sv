module tbr_fv_srch
  import tbr_pkg::*, tbr_srch_pkg::*;
#(
    parameter int CAP_LIMIT = 6,  // largest cap the solver may load
    localparam int PASSES = CAP_LIMIT + 2 * MAX_LAYERS + 2,  // passes of one job, with its retire
    localparam int PROGRESS_BOUND = 8 * PASSES + 8,  // cycles from load to result, queued job first
    localparam int WAIT_W = $clog2(PROGRESS_BOUND + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] i_epoch,
    input logic i_load_valid,
    input search_t i_search,
    input logic i_result_ready,
    input logic [LIST_E-1:0][METRIC_W-1:0] i_free_inc,  // read by the stand-in expansion
    input logic [LIST_E-1:0][METRIC_W-1:0] i_free_exact
);

  logic    load_ready;
  logic    result_valid;
  result_t result;

  epoch_set_t held_epochs;  // read by tbr_cmd, not here

  tbr_srch u_srch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_epoch       (i_epoch),
      .i_load_valid  (i_load_valid),
      .o_load_ready  (load_ready),
      .i_search      (i_search),
      .o_result_valid(result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (result),
      .o_held_epochs (held_epochs)
  );

  // LEGAL JOBS
  // Every load carries its own load number in the subcarrier field, so each job has a unique
  // tag while fewer than 4,096 are loaded.
  logic               load;
  logic               pop;
  logic    [SC_W-1:0] loads_r;
  logic               legal;
  logic               held_r;
  logic               wrapped_r;  // load numbers have wrapped, and tags repeat
  search_t            search_r;

  assign load = i_load_valid && load_ready;
  assign pop = result_valid && i_result_ready;
  assign legal = i_search.tag.layers != '0 && int'(i_search.tag.layers) <= MAX_LAYERS &&
      i_search.tag.qam >= QAM_W'(2) && int'(i_search.tag.qam) <= MAX_QAM_BITS &&
      !i_search.tag.qam[0] && i_search.tag.list != '0 && int'(i_search.tag.list) <= LEAF_MAX &&
      i_search.cap != '0 && int'(i_search.cap) <= CAP_LIMIT &&
      int'(i_search.tag.carrier) < NUM_CARRIERS && i_search.tag.sc == loads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_r   <= '0;
      held_r    <= 1'b0;
      wrapped_r <= 1'b0;
    end else begin
      loads_r   <= loads_r + SC_W'(load);
      held_r    <= i_load_valid && !load_ready;
      wrapped_r <= wrapped_r || (load && loads_r == '1);
    end
    search_r <= i_search;
  end

  // TRACKED JOB
  // The pick is never written, so the solver chooses which load to follow.
  logic [     SC_W-1:0] pick_r;
  logic                 loaded_r;  // the pick was loaded
  logic                 popped_r;  // and its result has left
  logic                 tracked_stale;
  logic [CAR_IDX_W-1:0] track_car_r;
  logic [  EPOCH_W-1:0] track_epoch_r;
  logic                 ready_all_r;  // result ready high since the pick was loaded
  logic [   WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    pick_r <= pick_r;
  end

  assign tracked_stale = i_epoch[track_car_r] != track_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !loaded_r) begin
      ready_all_r <= 1'b1;
      wait_r      <= '0;
    end else begin
      ready_all_r <= ready_all_r && i_result_ready;
      if (!popped_r && wait_r != WAIT_W'(PROGRESS_BOUND)) begin
        wait_r <= wait_r + 1'b1;
      end
    end
    if (load && loads_r == pick_r) begin
      track_car_r   <= i_search.tag.carrier;
      track_epoch_r <= i_search.tag.epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
      popped_r <= 1'b0;
    end else begin
      if (load && loads_r == pick_r) begin
        loaded_r <= 1'b1;
      end
      if (pop && result.tag.sc == pick_r) begin
        popped_r <= 1'b1;
      end
    end
  end

  // THREAD BOUND AND PRE-DECISION
  // Read from the engine's stage 1 and stage 4 context, as its own assertions do.
  logic bound_ok;
  logic start_ok;

  assign bound_ok = !u_srch.expand4 || ({1'b0, u_srch.ctl4_r.iter} + 1'b1) <=
      (ITER_W + 1)'(u_srch.job4_cap_r) + (ITER_W + 1)'({u_srch.job4_tag_r.layers, 1'b0});
  assign start_ok = !u_srch.inject || (u_srch.pend_r.tag.epoch == i_epoch[u_srch.pend_r.tag.carrier]);

  logic predecided;
  logic least_ok;

  assign predecided = u_srch.expand1 && u_srch.ctl1.mode == 2'd0 && u_srch.ctl1.next != 2'd0;

  always_comb begin
    cand_t least;
    least = cand_t'(u_srch.a1);
    if (!u_srch.b1.absent && (least.absent || {u_srch.b1.approx, u_srch.b1.tie} <
                                              {least.approx, least.tie})) begin
      least = cand_t'(u_srch.b1);
    end
    if (!u_srch.e1.absent && (least.absent || {u_srch.e1.approx, u_srch.e1.tie} <
                                              {least.approx, least.tie})) begin
      least = cand_t'(u_srch.e1);
    end
    least_ok = !u_srch.node1.absent && !least.absent &&
        {u_srch.node1.approx, u_srch.node1.tie} == {least.approx, least.tie};
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_legal :
  assume property (@(posedge i_clk) !i_load_valid || legal);
  m_load_stable :
  assume property (@(posedge i_clk) !i_rst_n || !held_r || (i_load_valid && i_search == search_r));

  a_srch_bound :
  assert property (@(posedge i_clk) !i_rst_n || bound_ok);
  a_srch_fresh_start :
  assert property (@(posedge i_clk) !i_rst_n || start_ok);
  a_srch_predecision :
  assert property (@(posedge i_clk) !i_rst_n || !predecided || least_ok);
  a_srch_loaded_once :
  assert property (@(posedge i_clk) !i_rst_n || wrapped_r || !pop || result.tag.sc < loads_r);
  a_srch_result_once :
  assert property (@(posedge i_clk)
    !i_rst_n || wrapped_r || !pop || result.tag.sc != pick_r || (loaded_r && !popped_r));
  c_srch_predecided :
  cover property (@(posedge i_clk) i_rst_n && predecided && u_srch.ctl1.next == 2'd1);
  c_srch_tracked :
  cover property (@(posedge i_clk) i_rst_n && pop && loaded_r && result.tag.sc == pick_r);
`else
  // Each check is taken into a register at the edge and asserted one cycle later, because
  // the simulator samples some of these expressions after the edge updates the counters.
  logic legal_r;
  logic once_r;
  logic result_r;
  logic progress_r;

  always_ff @(posedge i_clk) begin
    legal_r <= !i_rst_n || !i_load_valid || legal;
    once_r <= !i_rst_n || wrapped_r || !pop || result.tag.sc < loads_r;
    result_r <= !i_rst_n || wrapped_r || !pop || result.tag.sc != pick_r || (loaded_r && !popped_r);
    progress_r <= !i_rst_n || !loaded_r || popped_r || tracked_stale || !ready_all_r ||
        wait_r != WAIT_W'(PROGRESS_BOUND);
  end

  m_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) legal_r);
  m_load_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && !load_ready |=> i_load_valid && $stable(
      i_search
  ));

  a_srch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok);
  a_srch_fresh_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok);
  a_srch_predecision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) predecided |-> least_ok);
  a_srch_loaded_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_r);
  a_srch_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_r);
  a_srch_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_r);
`endif

endmodule
