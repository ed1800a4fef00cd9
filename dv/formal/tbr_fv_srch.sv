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
    input logic [NUM_CARRIERS-1:0] i_abort,
    input logic i_load_valid,
    input search_t i_search,
    input logic i_result_ready,
    input logic [LIST_E-1:0][METRIC_W-1:0] i_free_inc,  // read by the stand-in expansion
    input logic [LIST_E-1:0][METRIC_W-1:0] i_free_exact
);

  logic    load_ready;
  logic    result_valid;
  result_t result;

  tbr_srch u_srch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_load_valid  (i_load_valid),
      .o_load_ready  (load_ready),
      .i_search      (i_search),
      .o_result_valid(result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (result)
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

  // ABORTS
  // A job is stale when it was loaded stale or its carrier was aborted in or after the cycle of
  // its load. Loads before the latest abort of a carrier have numbers below its mark. The last
  // load's own state is kept apart, because a job loaded stale has no mark.
  logic [NUM_CARRIERS-1:0][SC_W-1:0] abort_mark_r;
  logic                              last_fresh_r;
  logic [   CAR_IDX_W-1:0]           last_car_r;
  logic                              result_aborted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_mark_r <= '0;
      last_fresh_r <= 1'b0;
    end else begin
      for (int car = 0; car < NUM_CARRIERS; car++) begin
        if (i_abort[car]) begin
          abort_mark_r[car] <= loads_r + SC_W'(load);
        end
      end
      if (load) begin
        last_fresh_r <= !i_search.tag.stale && !i_abort[i_search.tag.carrier];
        last_car_r   <= i_search.tag.carrier;
      end else if (i_abort[last_car_r]) begin
        last_fresh_r <= 1'b0;
      end
    end
  end

  assign result_aborted = result.tag.sc < abort_mark_r[result.tag.carrier];

  // TRACKED JOB
  // The pick is never written, so the solver chooses which load to follow.
  logic [     SC_W-1:0] pick_r;
  logic                 loaded_r;  // the pick was loaded
  logic                 popped_r;  // and its result has left
  logic                 track_stale_r;  // loaded stale or aborted since
  logic                 track_in_stale_r;  // loaded stale
  logic [CAR_IDX_W-1:0] track_car_r;
  logic                 ready_all_r;  // result ready high since the pick was loaded
  logic [   WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    pick_r <= pick_r;
  end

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
  end

  always_ff @(posedge i_clk) begin
    if (load && loads_r == pick_r) begin
      track_car_r      <= i_search.tag.carrier;
      track_in_stale_r <= i_search.tag.stale;
      track_stale_r    <= i_search.tag.stale || i_abort[i_search.tag.carrier];
    end else if (i_abort[track_car_r]) begin
      track_stale_r <= 1'b1;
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
  assign start_ok = !u_srch.inject || (last_fresh_r && u_srch.pend_r.tag.sc == loads_r - 1'b1);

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
  a_srch_stale_result :
  assert property (@(posedge i_clk)
    !i_rst_n || wrapped_r || !pop || (result.tag.stale == result_aborted));
  a_srch_loaded_stale_dropped :
  assert property (@(posedge i_clk)
    !i_rst_n || wrapped_r || !pop || result.tag.sc != pick_r || !loaded_r ||
        !track_in_stale_r);
  c_srch_predecided :
  cover property (@(posedge i_clk) i_rst_n && predecided && u_srch.ctl1.next == 2'd1);
  c_srch_tracked :
  cover property (@(posedge i_clk) i_rst_n && pop && loaded_r && result.tag.sc == pick_r);
  c_srch_stale_result :
  cover property (@(posedge i_clk) i_rst_n && pop && result.tag.stale);
`else
  // Each check is taken into a register at the edge and asserted one cycle later, because
  // the simulator samples some of these expressions after the edge updates the counters.
  logic legal_r;
  logic once_r;
  logic result_r;
  logic stale_result_r;
  logic loaded_stale_r;
  logic progress_r;

  always_ff @(posedge i_clk) begin
    legal_r <= !i_rst_n || !i_load_valid || legal;
    once_r <= !i_rst_n || wrapped_r || !pop || result.tag.sc < loads_r;
    result_r <= !i_rst_n || wrapped_r || !pop || result.tag.sc != pick_r || (loaded_r && !popped_r);
    stale_result_r <= !i_rst_n || wrapped_r || !pop || (result.tag.stale == result_aborted);
    loaded_stale_r <= !i_rst_n || wrapped_r || !pop || result.tag.sc != pick_r || !loaded_r ||
        !track_in_stale_r;
    progress_r <= !i_rst_n || !loaded_r || popped_r || track_stale_r || !ready_all_r ||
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
  a_srch_stale_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_result_r);
  a_srch_loaded_stale_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded_stale_r);
  a_srch_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_r);
`endif

endmodule
