module tbr_fv_flow
  import tbr_pkg::*;
#(
    parameter int CHANNEL = 3,  // REs in flight between dispatch and egress
    localparam int CH_IDX_W = $clog2(CHANNEL),
    localparam int SEQ_W = 8,
    localparam int DROP_W = 3
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_lat_valid,
    input lat_rec_t                    i_lat,
    input logic     [NUM_CARRIERS-1:0] i_abort,
    input logic     [      DROP_W-1:0] i_in_flight,    // records on their way to tbr_disp
    input logic     [ NUM_ENGINES-1:0] i_engine_free,  // engines that would take a job
    input logic                        i_bypass_free,
    input logic                        i_done,         // the channel completes an RE
    input logic     [    CH_IDX_W-1:0] i_done_pick,    // and which one
    input logic     [      USED_W-1:0] i_done_used,
    input logic                        i_m_tready
);

  // DROP COUNT
  // At an abort every record still on its way to tbr_disp is stale. The path is
  // not modelled, so their number is free, and each take of the carrier counts
  // one off, as tbr_cmd does.
  logic                                lat_ready;
  logic [NUM_CARRIERS-1:0]             lat_take;
  logic [NUM_CARRIERS-1:0]             lat_drop;
  logic [NUM_CARRIERS-1:0][DROP_W-1:0] drop_r;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_drop
    assign lat_take[c] = i_lat_valid && lat_ready && int'(i_lat.job.carrier) == c;
    assign lat_drop[c] = drop_r[c] != '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_r[c] <= '0;
      end else if (i_abort[c]) begin
        drop_r[c] <= i_in_flight;
      end else if (lat_take[c] && lat_drop[c]) begin
        drop_r[c] <= drop_r[c] - 1'b1;
      end
    end
  end

  function automatic logic abort_of(logic [CAR_IDX_W-1:0] carrier);
    abort_of = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (int'(carrier) == c) begin
        abort_of = i_abort[c];
      end
    end
  endfunction

  // DISPATCH
  search_t                    search;
  logic    [ NUM_ENGINES-1:0] load_valid;
  logic    [ NUM_ENGINES-1:0] load_ready;
  logic                       bypass_valid;
  logic                       bypass_ready;
  re_tag_t                    bypass;
  logic                       refund_valid;
  refund_t                    refund;
  logic    [NUM_CARRIERS-1:0] slot_free;

  tbr_disp u_disp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lat_valid   (i_lat_valid),
      .o_lat_ready   (lat_ready),
      .i_lat         (i_lat),
      .i_lat_drop    (lat_drop),
      .i_abort       (i_abort),
      .o_search      (search),
      .o_load_valid  (load_valid),
      .i_load_ready  (load_ready),
      .o_bypass_valid(bypass_valid),
      .i_bypass_ready(bypass_ready),
      .o_bypass      (bypass),
      .i_refund_valid(refund_valid),
      .i_refund      (refund),
      .i_slot_free   (slot_free)
  );

  // COMPLETION CHANNEL
  // Holds every RE handed to an engine or to the bypass. Any held RE can be completed in any
  // cycle: its LLR record goes to tbr_egr and, unless it is stale, its refund to tbr_disp in
  // the same cycle. An engine reports at most cap + levels expansions and the bypass none, so
  // the refund is clamped to that. A held tag turns stale on an abort of its carrier, as in
  // the engines and tbr_llr.
  logic     [CHANNEL-1:0]             held_r;
  re_tag_t  [CHANNEL-1:0]             tag_r;
  logic     [CHANNEL-1:0][USED_W-1:0] limit_r;
  logic     [ USED_W-1:0]             used;
  logic     [CHANNEL-1:0]             free_slot;
  logic     [ CH_IDX_W:0]             free_count;
  logic                               room;
  logic                               load_in;
  logic                               bypass_in;
  logic                               done;
  logic                               llr_ready;
  llr_rec_t                           llr;

  always_comb begin
    free_count = '0;
    for (int k = 0; k < CHANNEL; k++) begin
      free_count += (CH_IDX_W + 1)'(!held_r[k]);
    end
  end

  assign room = free_count >= (CH_IDX_W + 1)'(2);
  assign load_ready = room ? i_engine_free : '0;
  assign bypass_ready = room && i_bypass_free;
  assign load_in = load_valid != '0;
  assign bypass_in = bypass_valid && bypass_ready;
  assign done = i_done && int'(i_done_pick) < CHANNEL && held_r[i_done_pick];

  always_ff @(posedge i_clk) begin
    logic placed_load;
    logic placed_bypass;
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (done) begin
        held_r[i_done_pick] <= 1'b0;
      end
      placed_load   = !load_in;
      placed_bypass = !bypass_in;
      for (int k = 0; k < CHANNEL; k++) begin
        if (!held_r[k] && !placed_load) begin
          held_r[k]      <= 1'b1;
          tag_r[k]       <= search.tag;
          tag_r[k].stale <= search.tag.stale || abort_of(search.tag.carrier);
          limit_r[k]     <= USED_W'(search.cap) + USED_W'({search.tag.layers, 1'b0});
          placed_load = 1'b1;
        end else if (!held_r[k] && !placed_bypass) begin
          held_r[k]      <= 1'b1;
          tag_r[k]       <= bypass;
          tag_r[k].stale <= bypass.stale || abort_of(bypass.carrier);
          limit_r[k]     <= '0;
          placed_bypass = 1'b1;
        end else if (held_r[k]) begin
          tag_r[k].stale <= tag_r[k].stale || abort_of(tag_r[k].carrier);
        end
      end
    end
  end

  always_comb begin
    llr        = '0;
    llr.tag    = tag_r[i_done_pick];
    llr.nbytes = LLR_CNT_W'(int'(llr.tag.layers) * int'(llr.tag.qam));
  end

  assign refund_valid = done && !llr.tag.stale;
  assign used = (i_done_used > limit_r[i_done_pick]) ? limit_r[i_done_pick] : i_done_used;
  assign refund = '{carrier: llr.tag.carrier, slot: llr.tag.slot, used: used};

  // EGRESS
  logic                       abort_done_unused;
  events_t [NUM_CARRIERS-1:0] events;
  logic                       m_tvalid;
  logic    [      AXIS_W-1:0] m_tdata;
  logic    [  AXIS_BYTES-1:0] m_tkeep;
  logic                       m_tlast;
  logic    [   CAR_IDX_W-1:0] m_tid;
  logic    [  OUT_USER_W-1:0] m_tuser;
  logic    [NUM_CARRIERS-1:0] abort_done;

  tbr_egr u_egr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (done),
      .o_llr_ready (llr_ready),
      .i_llr       (llr),
      .i_abort     (i_abort),
      .o_abort_done(abort_done),
      .o_slot_free (slot_free),
      .o_events    (events),
      .o_m_tvalid  (m_tvalid),
      .i_m_tready  (i_m_tready),
      .o_m_tdata   (m_tdata),
      .o_m_tkeep   (m_tkeep),
      .o_m_tlast   (m_tlast),
      .o_m_tid     (m_tid),
      .o_m_tuser   (m_tuser)
  );

  // ORDER PER CARRIER
  // REs are numbered as tbr_disp takes them without the drop flag, as they leave its load
  // stage and as they leave the reorder buffer of their carrier. The followed RE must leave
  // the load stage and egress under its own number and with its own subcarrier, and no RE may
  // leave a point while none is outstanding there. An abort restarts only its own carrier's
  // numbering, and a record taken in the cycle of the pulse is already stale, so a stale record
  // that got through would break the numbering. Numbers are modulo 256, which is more than
  // the REs in flight.
  logic [NUM_CARRIERS-1:0] order_ok;
  logic [NUM_CARRIERS-1:0] count_ok;
  logic [NUM_CARRIERS-1:0] slot_ok;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic             entered;
    logic             sent;
    logic             taken;
    logic [ SC_W-1:0] sent_sc;
    logic [ SC_W-1:0] taken_sc;
    logic [SEQ_W-1:0] pick_r;  // never written, so the solver picks the RE to follow
    logic [SEQ_W-1:0] entered_r;
    logic [SEQ_W-1:0] sent_r;
    logic [SEQ_W-1:0] taken_r;
    logic             armed_r;
    logic [ SC_W-1:0] pick_sc_r;
    logic             twice;

    always_ff @(posedge i_clk) begin
      pick_r <= pick_r;
    end

    assign entered = lat_take[c] && !lat_drop[c];
    assign sent = u_disp.stage_fire[c];
    assign sent_sc = u_disp.stage_r[c].sc;
    assign taken = u_egr.g_carrier[c].u_lane.take;
    assign taken_sc = u_egr.g_carrier[c].u_lane.head.sc;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort[c]) begin
        entered_r <= '0;
        sent_r    <= '0;
        taken_r   <= '0;
        armed_r   <= 1'b0;
      end else begin
        entered_r <= entered_r + SEQ_W'(entered);
        sent_r    <= sent_r + SEQ_W'(sent);
        taken_r   <= taken_r + SEQ_W'(taken);
        if (entered && entered_r == pick_r) begin
          armed_r   <= 1'b1;
          pick_sc_r <= i_lat.pos.sc;
        end
      end
    end

    // No two current REs of the carrier hold one reorder slot in the channel.
    always_comb begin
      twice = 1'b0;
      for (int j = 0; j < CHANNEL; j++) begin
        for (int k = j + 1; k < CHANNEL; k++) begin
          if (held_r[j] && held_r[k] && int'(tag_r[j].carrier) == c &&
              int'(tag_r[k].carrier) == c && !tag_r[j].stale && !tag_r[k].stale &&
              tag_r[j].slot == tag_r[k].slot) begin
            twice = 1'b1;
          end
        end
      end
    end

    assign order_ok[c] = (!sent || sent_r != pick_r || (armed_r && sent_sc == pick_sc_r)) &&
        (!taken || taken_r != pick_r || (armed_r && taken_sc == pick_sc_r));
    assign count_ok[c] = (!sent || entered_r != sent_r) && (!taken || sent_r != taken_r);
    assign slot_ok[c] = !twice;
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
  assume property (@(posedge i_clk) !i_lat_valid ||
    (int'(i_lat.job.carrier) < NUM_CARRIERS && i_lat.job.desc.layers != '0 &&
     int'(i_lat.job.desc.layers) <= MAX_LAYERS && i_lat.job.desc.qam == QAM_W'(2) &&
     i_lat.job.desc.cap != '0));

  a_flow_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok == '1);
  a_flow_once :
  assert property (@(posedge i_clk) !i_rst_n || count_ok == '1);
  a_flow_slot :
  assert property (@(posedge i_clk) !i_rst_n || slot_ok == '1);

  c_flow_second :
  cover property (@(posedge i_clk) i_rst_n && g_carrier[0].taken && g_carrier[0].taken_r == 8'd1);
  c_flow_engine :
  cover property (@(posedge i_clk) i_rst_n && g_carrier[0].taken && g_carrier[0].armed_r &&
    g_carrier[0].taken_r == g_carrier[0].pick_r && !u_egr.g_carrier[0].u_lane.head.sat);
`else
  // The checks are registered at the edge and asserted a cycle later, because the simulator
  // samples some of these expressions after the edge updates the counters.
  logic checks_r;

  always_ff @(posedge i_clk) begin
    checks_r <= !i_rst_n || (order_ok == '1 && count_ok == '1 && slot_ok == '1);
  end

  m_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_lat_valid |->
    int'(i_lat.job.carrier) < NUM_CARRIERS && i_lat.job.desc.layers != '0 &&
    int'(i_lat.job.desc.layers) <= MAX_LAYERS && i_lat.job.desc.qam == QAM_W'(2) &&
    i_lat.job.desc.cap != '0);

  a_flow_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checks_r);
`endif

endmodule
