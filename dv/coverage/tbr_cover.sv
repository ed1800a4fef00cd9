// TOP LEVEL
module tbr_cover_top
  import tbr_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_psel,
    input logic                        i_s_tvalid,
    input logic                        i_s_tready,
    input logic                        i_m_tvalid,
    input logic                        i_m_tready,
    input logic                        i_m_tlast,
    input logic     [  OUT_USER_W-1:0] i_m_tuser,
    input logic                        i_irq,
    input logic     [NUM_CARRIERS-1:0] i_abort,
    input logic     [NUM_CARRIERS-1:0] i_lat_drop,
    input logic     [NUM_CARRIERS-1:0] i_framing_inc,
    input logic                        i_block_framing_inc,
    input logic     [NUM_CARRIERS-1:0] i_pivot_flag,
    input logic                        i_lat_take,
    input lat_rec_t                    i_lat,
    input logic     [ NUM_ENGINES-1:0] i_load_take,
    input search_t                     i_search,
    input logic     [ NUM_ENGINES-1:0] i_result_take,
    input result_t  [ NUM_ENGINES-1:0] i_result
);
  localparam int ABORT_FLAG = 22;

  // Two best leaves of one result with the same approximate metric. A
  // saturated metric is left out, so only a true tie counts.
  logic leaf_tie;

  always_comb begin
    leaf_tie = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (i_result_take[engine] && int'(i_result[engine].count) >= 2 &&
          i_result[engine].leaves[0].approx == i_result[engine].leaves[1].approx &&
          i_result[engine].leaves[0].approx != '1) begin
        leaf_tie = 1'b1;
      end
    end
  end

  // RESET
  c_reset_mid_traffic :
  cover property (@(posedge i_clk) i_rst_n && (i_s_tvalid || i_m_tvalid) ##1 !i_rst_n);
  c_apb_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_psel);
  c_beat_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_s_tvalid);

  // STREAMS
  c_out_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_tvalid && !i_m_tready);
  c_out_stall_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_m_tvalid && !i_m_tready) [* 64] ##1 (i_m_tvalid && i_m_tready) [* 32]);
  c_in_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !i_s_tready);
  c_abort_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_tvalid && i_m_tready && i_m_tlast && i_m_tuser[ABORT_FLAG]);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_irq));

  // ERRORS AND EVENTS
  c_block_framing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_block_framing_inc);
  c_sat_re :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lat_take && i_lat.pos.sat);
  c_erased_re :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lat_take && i_lat.pos.erased);
  c_rank_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lat_take && (i_lat.rank != '0));

  // SEARCH INPUTS AND RESULTS
  c_leaf_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leaf_tie);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    c_abort :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort[c]);
    c_lat_drop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lat_take && int'(i_lat.job.carrier) == c && i_lat_drop[c]);
    c_abort_during_drop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort[c] && i_lat_drop[c]);
    c_framing :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_framing_inc[c]);
    c_pivot_floor :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pivot_flag[c]);
  end

  // Layer counts and constellations reaching the engines
  c_layers_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.layers) == 1);
  c_layers_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.layers) == 2);
  c_layers_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.layers) == 3);
  c_layers_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.layers) == 4);
  c_qam_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.qam) == 2);
  c_qam_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.qam) == 4);
  c_qam_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.qam) == 6);
  c_qam_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.qam) == 8);
  c_qam_10 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_take != '0) && int'(i_search.tag.qam) == 10);

endmodule

// REGISTERS AND DESCRIPTOR QUEUES
module tbr_cover_cmd
  import tbr_pkg::*;
#(
    parameter int QCOUNT_W = 4
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic    [NUM_CARRIERS-1:0]               i_push_done,
    input reject_e                                  i_push_code,
    input logic    [NUM_CARRIERS-1:0][QCOUNT_W-1:0] i_count,
    input logic    [NUM_CARRIERS-1:0]               i_desc_pop,
    input logic    [NUM_CARRIERS-1:0]               i_abort_busy,
    input logic    [NUM_CARRIERS-1:0]               i_abort
);
  // Every reject code
  c_reject_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_QUEUE_FULL);
  c_reject_symbol :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_SYMBOL);
  c_reject_num_re :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_NUM_RE);
  c_reject_sc_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_SC_RANGE);
  c_reject_layers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_LAYERS);
  c_reject_rx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_RX);
  c_reject_layers_rx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_LAYERS_RX);
  c_reject_qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_QAM);
  c_reject_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_GROUP);
  c_reject_group_div :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_GROUP_DIV);
  c_reject_list :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_LIST);
  c_reject_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_done != '0) && i_push_code == REJ_CAP);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    c_queue_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_count[c]) == DESC_DEPTH);
    c_pop_from_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_count[c]) == DESC_DEPTH && i_desc_pop[c]);
    c_push_during_abort :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_busy[c] && i_push_done[c]);
    c_abort_again :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_busy[c] && i_abort[c]);
  end

endmodule

// INPUT PARSER
module tbr_cover_ing
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_header_closes,  // header arrives in an open symbol
    input logic i_truncated,      // TLAST before the last RE
    input logic i_overlong,       // symbol complete without TLAST
    input logic i_excess_beat,    // beat dropped after a complete symbol
    input logic i_sequence,       // wrong beat kind or group index
    input logic i_orphan,         // beat with no open packet
    input logic i_no_match,       // header matches no queued descriptor
    input logic i_skipped,        // queued entry ahead of the match closed out
    input logic i_unbuilt,        // header of a carrier not built
    input logic i_header_tlast,   // header carries TLAST
    input logic i_abort_active,   // abort of the open packet
    input logic i_full_symbol     // last RE of a 3276-RE symbol
);
  c_header_closes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_header_closes);
  c_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_truncated);
  c_overlong :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overlong);
  c_excess_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_excess_beat);
  c_sequence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sequence);
  c_orphan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_orphan);
  c_no_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_no_match);
  c_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_skipped);
  c_header_tlast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_header_tlast);
  c_abort_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_active);
  c_full_symbols :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full_symbol ##[1:8000] i_full_symbol);

  // A header of carrier 1 reaches the small build only through a faulty source
  if (NUM_CARRIERS < 2) begin : g_small
    c_unbuilt :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_unbuilt);
  end

endmodule

// SEARCH ENGINE
module tbr_cover_srch
  import tbr_pkg::*;
#(
    parameter int TID_W = 2
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_expand4,
    input logic                                   i_normal4,
    input logic [             1:0]                i_child_absent,    // two nearest children
    input logic [             1:0][ METRIC_W-1:0] i_child_approx,
    input logic                                   i_greedy_start,
    input logic                                   i_leaf_stop,
    input logic                                   i_no_candidate,
    input logic                                   i_stale4,
    input logic [   CAR_IDX_W-1:0]                i_carrier4,
    input logic [     THREADS-1:0]                i_ctx_busy,
    input logic [     THREADS-1:0][    TID_W-1:0] i_ctx_tid,
    input logic [     THREADS-1:0][CAR_IDX_W-1:0] i_thread_carrier,
    input logic [     THREADS-1:0]                i_thread_stale
);
  // A live thread of the carrier other than the one being dropped
  logic other_live;

  always_comb begin
    other_live = 1'b0;
    for (int ctx = 0; ctx < THREADS; ctx++) begin
      logic [CAR_IDX_W-1:0] carrier;
      carrier = i_thread_carrier[i_ctx_tid[ctx]];
      if (i_ctx_busy[ctx] && carrier != i_carrier4 && int'(carrier) < NUM_CARRIERS &&
          !i_thread_stale[i_ctx_tid[ctx]]) begin
        other_live = 1'b1;
      end
    end
  end

  c_child_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_expand4 && i_normal4 && !i_child_absent[0] && !i_child_absent[1] &&
    i_child_approx[0] == i_child_approx[1] && i_child_approx[0] != '1);
  c_cap_before_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_greedy_start && !i_stale4);
  c_leaf_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf_stop && !i_stale4);
  c_no_candidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_no_candidate && !i_stale4);
  c_abort_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stale4);

  if (NUM_CARRIERS > 1) begin : g_two
    c_abort_both_in_flight :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stale4 && other_live);
  end

endmodule

// LLR UNIT
module tbr_cover_llr
  import tbr_pkg::*;
#(
    parameter int DIFF_W = 18
) (
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                i_stage_valid,
    input logic                                                i_empty,
    input logic                                                i_sat,
    input logic [MAX_LAYERS-1:0]                               i_rank,
    input logic [   LAYER_W-1:0]                               i_layers,
    input logic [     QAM_W-1:0]                               i_qam,
    input logic [MAX_LAYERS-1:0][MAX_QAM_BITS-1:0][DIFF_W-1:0] i_bit_min
);
  localparam logic [DIFF_W-1:0] DIFF_MAX = '1;

  // A layer in which no bit has a counter-hypothesis, and one with any bit
  logic layer_clipped;
  logic bit_clipped;
  logic all_max;

  always_comb begin
    layer_clipped = 1'b0;
    bit_clipped   = 1'b0;
    all_max       = 1'b0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (layer < int'(i_layers) && !i_rank[layer]) begin
        all_max = 1'b1;
        for (int index = 0; index < MAX_QAM_BITS; index++) begin
          if (index < int'(i_qam)) begin
            if (i_bit_min[layer][index] == DIFF_MAX) bit_clipped = 1'b1;
            else all_max = 1'b0;
          end
        end
        if (all_max) layer_clipped = 1'b1;
      end
    end
  end

  c_layer_no_counter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stage_valid && !i_empty && layer_clipped);
  c_bit_no_counter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_valid && !i_empty && bit_clipped);
  c_sat_attenuated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_valid && !i_empty && i_sat);
  c_rank_erased :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stage_valid && !i_empty && (i_rank != '0));

endmodule

// EXPANSION POOL
module tbr_cover_pool
  import tbr_pkg::*;
#(
    parameter int SURPLUS_W = 11,
    parameter int HELD_W = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_fire,
    input logic                 i_erased,
    input logic [    CAP_W-1:0] i_cap_desc,
    input logic [    CAP_W-1:0] i_cap,
    input logic [    CAP_W-1:0] i_bonus,
    input logic [SURPLUS_W-1:0] i_surplus,
    input logic [   HELD_W-1:0] i_held
);
  c_surplus_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_surplus) == POOL_S_MAX);
  c_cap_shrunk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && !i_erased && i_cap < i_cap_desc && i_bonus == '0);
  c_bonus_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && !i_erased && int'(i_bonus) == POOL_X_MAX);
  c_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_held) == REORDER_DEPTH);

endmodule

// REORDER LANE
module tbr_cover_lane
  import tbr_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic [SLOT_W-1:0] i_rd_ptr
);
  c_slot_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_ptr == '1 ##1 i_rd_ptr == '0);
  c_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush);

endmodule

// BINDINGS
bind tbr_top tbr_cover_top u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_psel             (i_psel),
    .i_s_tvalid         (i_s_tvalid),
    .i_s_tready         (o_s_tready),
    .i_m_tvalid         (o_m_tvalid),
    .i_m_tready         (i_m_tready),
    .i_m_tlast          (o_m_tlast),
    .i_m_tuser          (o_m_tuser),
    .i_irq              (o_irq),
    .i_abort            (abort),
    .i_lat_drop         (lat_drop),
    .i_framing_inc      (framing_inc),
    .i_block_framing_inc(block_framing_inc),
    .i_pivot_flag       (pivot_flag),
    .i_lat_take         (lat_valid && lat_ready),
    .i_lat              (lat),
    .i_load_take        (load_valid & load_ready),
    .i_search           (search),
    .i_result_take      (result_valid & result_ready),
    .i_result           (result)
);

bind tbr_cmd tbr_cover_cmd #(
    .QCOUNT_W(QCOUNT_W)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_done (push_done),
    .i_push_code (push_code),
    .i_count     (count_r),
    .i_desc_pop  (i_desc_pop),
    .i_abort_busy(abort_busy_r),
    .i_abort     (o_abort)
);

bind tbr_ing tbr_cover_ing u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_header_closes(accept && is_header && state_r == ST_ACTIVE && !job_abort),
    .i_truncated    (accept && !is_header && state_r == ST_ACTIVE && !job_abort &&
                     beat_kind == expect_kind && beat_group == grp_idx_r &&
                     !symbol_done && i_s_tlast),
    .i_overlong(accept && !is_header && state_r == ST_ACTIVE && state_nxt == ST_EXCESS),
    .i_excess_beat(accept && !is_header && state_r == ST_EXCESS),
    .i_sequence     (accept && !is_header && state_r == ST_ACTIVE && !job_abort &&
                     (beat_kind != expect_kind || beat_group != grp_idx_r)),
    .i_orphan(accept && !is_header && state_r == ST_IDLE),
    .i_no_match(step_go && !step_drop && step_built && !step_found),
    .i_skipped(step_go && !step_drop && step_built && step_found && step_ahead != '0),
    .i_unbuilt(step_go && !step_drop && !step_built),
    .i_header_tlast (step_go && !step_drop && step_built && step_found && step_ahead == '0 &&
                     step_tlast),
    .i_abort_active(accept && !is_header && state_r == ST_ACTIVE && job_abort),
    .i_full_symbol  (accept && !is_header && state_r == ST_ACTIVE && symbol_done &&
                     int'(job_r.desc.num_re) == MAX_SC)
);

bind tbr_srch tbr_cover_srch #(
    .TID_W(TID_W)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_expand4(expand4),
    .i_normal4(ctl4_r.mode == MODE_NORMAL),
    .i_child_absent({child[1][CAND_W-1], child[0][CAND_W-1]}),
    .i_child_approx({child[1][CAND_W-2-:METRIC_W], child[0][CAND_W-2-:METRIC_W]}),
    .i_greedy_start(greedy_start),
    .i_leaf_stop(ctl4_r.busy && ctl4_r.mode == MODE_NORMAL && leaf_stop),
    .i_no_candidate(ctl4_r.busy && ctl4_r.mode == MODE_NORMAL && no_candidate),
    .i_stale4(stale4),
    .i_carrier4(job4_tag_r.carrier),
    .i_ctx_busy({ctl4_r.busy, ctl3_r.busy, ctl2_r.busy, ctl1_r.busy}),
    .i_ctx_tid({ctl4_r.tid, ctl3_r.tid, ctl2_r.tid, ctl1_r.tid}),
    .i_thread_carrier({
      job_r[3].tag.carrier, job_r[2].tag.carrier, job_r[1].tag.carrier, job_r[0].tag.carrier
    }),
    .i_thread_stale({
      job_r[3].tag.stale, job_r[2].tag.stale, job_r[1].tag.stale, job_r[0].tag.stale
    })
);

bind tbr_llr tbr_cover_llr #(
    .DIFF_W(DIFF_W)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_stage_valid(valid_r[10] && advance),
    .i_empty      (head_r[10].empty),
    .i_sat        (head_r[10].tag.sat),
    .i_rank       (head_r[10].tag.rank),
    .i_layers     (head_r[10].tag.layers),
    .i_qam        (head_r[10].tag.qam),
    .i_bit_min    (bit_min)
);

bind tbr_disp_pool tbr_cover_pool #(
    .SURPLUS_W(SURPLUS_W),
    .HELD_W   (HELD_W)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_fire    (i_fire),
    .i_erased  (i_erased),
    .i_cap_desc(i_cap_desc),
    .i_cap     (cap),
    .i_bonus   (bonus),
    .i_surplus (surplus_r),
    .i_held    (held_r)
);

bind tbr_egr_lane tbr_cover_lane u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_rd_ptr(rd_ptr_r)
);
