// Exact rescoring of a finished leaf list and max-log LLRs, one RE a cycle.
module tbr_llr
  import tbr_pkg::*;
  import tbr_llr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic     [NUM_CARRIERS-1:0] i_abort,
    input  logic     [ NUM_ENGINES-1:0] i_result_valid,
    output logic     [ NUM_ENGINES-1:0] o_result_ready,
    input  result_t  [ NUM_ENGINES-1:0] i_result,
    input  logic                        i_bypass_valid,
    output logic                        o_bypass_ready,
    input  re_tag_t                     i_bypass,
    output logic                        o_refund_valid,
    output refund_t                     o_refund,
    output logic                        o_llr_valid,
    input  logic                        i_llr_ready,
    output llr_rec_t                    o_llr
);

  // CONSTANTS
  localparam int REQUESTERS = NUM_ENGINES + 1;  // engines, then the bypass
  localparam int REQ_W = $clog2(REQUESTERS);
  localparam int ROUND_W = DIFF_W + 1;
  localparam int MAG_W = 7;
  localparam int ATT_SHIFT = 2;
  localparam int LAST = 12;  // stage that feeds the output FIFO
  localparam int SIZE_W = LAYER_W + QAM_W;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef logic [MAX_LAYERS-1:0][MAX_QAM_BITS-1:0][DIFF_W-1:0] bit_diff_t;
  typedef logic [MAX_LAYERS-1:0][MAX_QAM_BITS-1:0][LLR_W-1:0] sorted_llr_t;

  // Sideband that travels with an RE through every stage
  typedef struct packed {
    re_tag_t tag;
    logic    cap_hit;
    logic    empty;    // erased, or no leaf: every byte is zero
  } head_t;

  // 2^16 c_M^2, rounded
  function automatic logic [K_W-1:0] norm_factor(input logic [QAM_W-1:0] qam);
    case (qam)
      QAM_W'(2): return K_W'(32768);
      QAM_W'(4): return K_W'(6554);
      QAM_W'(6): return K_W'(1560);
      QAM_W'(8): return K_W'(386);
      default:   return K_W'(96);
    endcase
  endfunction

  // PIPELINE CONTROL
  logic                                                         advance;
  logic                                                         fifo_ready;
  logic        [        LAST:0]                                 valid_r;
  logic        [        LAST:0]                                 stale_r;
  head_t       [      LAST-1:0]                                 head_r;

  // STAGE DATA
  logic        [LEAF_CNT_W-1:0]                                 count_r;
  logic        [       K_W-1:0]                                 factor_r;
  logic        [  LEAF_MAX-1:0][    LEAF_MAX-1:0]               before_r;
  rescore_t                                                     best_rescore_r;
  labels_t     [          10:7]                                 best_labels_r;
  sorted_llr_t                                                  sorted_llr_r;
  llr_rec_t                                                     packed_r;

  // LEAF AND BIT OUTPUTS
  logic        [  LEAF_MAX-1:0]                                 order_valid;  // stage 5
  rescore_t    [  LEAF_MAX-1:0]                                 order_rescore;
  logic        [  LEAF_MAX-1:0][       TIE_W-1:0]               order_tie;
  logic        [  LEAF_MAX-1:0]                                 select_valid;  // stage 6
  rescore_t    [  LEAF_MAX-1:0]                                 select_rescore;
  labels_t     [  LEAF_MAX-1:0]                                 select_labels;
  logic        [  LEAF_MAX-1:0][      DIFF_W-1:0]               leaf_diff;  // stage 8
  labels_t     [  LEAF_MAX-1:0]                                 leaf_differs;
  logic        [MAX_LAYERS-1:0][MAX_QAM_BITS-1:0][LEAF_MAX-1:0] bit_differs;
  bit_diff_t                                                    bit_min;  // stage 10

  assign advance = !valid_r[LAST] || fifo_ready;

  // ARBITRATION
  // The port owner is chosen a cycle ahead, so the readies and the record
  // select come from flops and no input reaches a ready combinationally.
  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] owner_r;  // one-hot, zero until the first choice
  logic [REQUESTERS-1:0] after_r;  // requesters after the owner in turn
  logic [     REQ_W-1:0] owner_index_r;
  logic [REQUESTERS-1:0] accept;
  logic [REQUESTERS-1:0] grant;  // transfers of this cycle
  logic [REQUESTERS-1:0] later;
  logic [REQUESTERS-1:0] earlier;
  logic [REQUESTERS-1:0] first_later;
  logic [REQUESTERS-1:0] first_earlier;
  logic [REQUESTERS-1:0] owner_nxt;
  logic [     REQ_W-1:0] owner_index_nxt;
  logic                  owner_requests;
  logic                  move;

  assign request        = {i_bypass_valid, i_result_valid};
  assign accept         = advance ? owner_r : '0;
  assign grant          = accept & request;

  assign o_result_ready = accept[NUM_ENGINES-1:0];
  assign o_bypass_ready = accept[NUM_ENGINES];

  // Next owner, round-robin from the one after the owner
  assign later          = request & after_r;
  assign earlier        = request & ~after_r & ~owner_r;
  assign first_later    = later & (~later + 1'b1);
  assign first_earlier  = earlier & (~earlier + 1'b1);
  assign owner_nxt      = (later != '0) ? first_later : first_earlier;
  assign owner_requests = (request & owner_r) != '0;

  always_comb begin
    owner_index_nxt = '0;
    for (int index = 0; index < REQUESTERS; index++) begin
      if (owner_nxt[index]) begin
        owner_index_nxt = owner_index_nxt | REQ_W'(index);
      end
    end
  end

  // An owner that is offering keeps the port until it transfers, and an
  // owner that streams alone keeps it after a transfer.
  assign move = (owner_nxt != '0) && (advance || !owner_requests);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r       <= '0;
      after_r       <= '0;
      owner_index_r <= REQ_W'(NUM_ENGINES);
    end else if (move) begin
      owner_r       <= owner_nxt;
      after_r       <= ~(owner_nxt | (owner_nxt - 1'b1));
      owner_index_r <= owner_index_nxt;
    end
  end

  // INPUT SELECTION
  // The cap and the approximate metrics of the result are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  result_t pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    from_bypass;
  logic    carrier_built;
  logic    stale;
  logic    take;

  assign from_bypass = (owner_index_r == REQ_W'(NUM_ENGINES));

  always_comb begin
    pick = i_result[owner_index_r[ENGINE_W-1:0]];
    if (from_bypass) begin
      pick     = '0;
      pick.tag = i_bypass;
    end
  end

  if (NUM_CARRIERS == 1) begin : g_one_carrier
    assign carrier_built = (pick.tag.carrier == '0);
  end else begin : g_carriers
    assign carrier_built = 1'b1;
  end

  assign stale = !carrier_built || pick.tag.stale;
  assign take  = (grant != '0) && i_rst_n && !stale;

  // REFUND
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_refund_valid <= 1'b0;
    end else begin
      o_refund_valid <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      o_refund.carrier <= pick.tag.carrier;
      o_refund.slot    <= pick.tag.slot;
      o_refund.used    <= from_bypass ? '0 : pick.used;
    end
  end

  // VALID AND SIDEBAND
  head_t head_nxt;

  always_comb begin
    head_nxt.tag       = pick.tag;
    head_nxt.tag.stale = 1'b0;  // kept in stale_r
    head_nxt.cap_hit   = from_bypass ? 1'b0 : pick.cap_hit;
    head_nxt.empty     = from_bypass || pick.tag.erased || (pick.count == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[LAST-1:0], take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      head_r[0] <= head_nxt;
      for (int stage = 1; stage < LAST; stage++) begin
        head_r[stage] <= head_r[stage-1];
      end
    end
  end

  // STALE FLAGS
  // An abort marks every record of its carrier that is in the unit at the end
  // of the pulse cycle, one taken in that cycle included. Such a record was
  // refunded when it was taken, so it is not dropped here. It leaves with
  // tag.stale set, and tbr_egr drops it.
  logic [2**CAR_IDX_W-1:0] carrier_abort;  // indexed by any carrier value
  logic [          LAST:0] stage_marked;

  assign carrier_abort = (2 ** CAR_IDX_W)'(i_abort);

  always_comb begin
    for (int stage = 0; stage < LAST; stage++) begin
      stage_marked[stage] = stale_r[stage] || carrier_abort[head_r[stage].tag.carrier];
    end
    stage_marked[LAST] = stale_r[LAST] || carrier_abort[packed_r.tag.carrier];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else if (advance) begin
      stale_r <= {stage_marked[LAST-1:0], pick.tag.stale || carrier_abort[pick.tag.carrier]};
    end else begin
      stale_r <= stage_marked;
    end
  end

  // STAGE 0: INPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (advance) begin
      count_r <= pick.count;
    end
  end

  // STAGE 1: NORM FACTOR
  always_ff @(posedge i_clk) begin
    if (advance) begin
      factor_r <= norm_factor(head_r[0].tag.qam);
    end
  end

  // LEAVES
  logic [LAYER_W:0] levels;

  assign levels = {head_r[0].tag.layers, 1'b0};

  for (genvar leaf = 0; leaf < LEAF_MAX; leaf++) begin : g_leaf
    tbr_llr_leaf u_leaf (
        .i_clk           (i_clk),
        .i_advance       (advance),
        .i_path          (pick.leaves[leaf].path),
        .i_exact         (pick.leaves[leaf].exact),
        .i_tie           (pick.leaves[leaf].tie),
        .i_present       (LEAF_CNT_W'(leaf) < count_r),
        .i_levels        (levels),
        .i_factor        (factor_r),
        .i_qam           (head_r[5].tag.qam),
        .i_best_rescore  (best_rescore_r),
        .i_best_labels   (best_labels_r[7]),
        .o_order_valid   (order_valid[leaf]),
        .o_order_rescore (order_rescore[leaf]),
        .o_order_tie     (order_tie[leaf]),
        .o_select_valid  (select_valid[leaf]),
        .o_select_rescore(select_rescore[leaf]),
        .o_select_labels (select_labels[leaf]),
        .o_diff          (leaf_diff[leaf]),
        .o_differs       (leaf_differs[leaf])
    );
  end

  // STAGE 6: PAIRWISE ORDER
  // before_r[i][j], for i < j only: leaf i comes ahead of leaf j. Invalid
  // leaves come after every valid one.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      before_r <= '0;
      for (int i = 0; i < LEAF_MAX; i++) begin
        for (int j = i + 1; j < LEAF_MAX; j++) begin
          before_r[i][j] <= order_valid[i] && (!order_valid[j] ||
                            (order_rescore[i] < order_rescore[j]) ||
                            ((order_rescore[i] == order_rescore[j]) &&
                             (order_tie[i] <= order_tie[j])));
        end
      end
    end
  end

  // STAGE 7: BEST LEAF
  logic [LEAF_MAX-1:0] is_best;

  always_comb begin
    for (int i = 0; i < LEAF_MAX; i++) begin
      is_best[i] = select_valid[i];
      for (int j = 0; j < LEAF_MAX; j++) begin
        if (j > i) begin
          is_best[i] = is_best[i] && before_r[i][j];
        end else if (j < i) begin
          is_best[i] = is_best[i] && !before_r[j][i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rescore_t best_rescore;
      labels_t  best_labels;
      best_rescore = '0;
      best_labels  = '0;
      for (int leaf = 0; leaf < LEAF_MAX; leaf++) begin
        best_rescore = best_rescore | (select_rescore[leaf] & {RESCORE_W{is_best[leaf]}});
        best_labels  = best_labels | (select_labels[leaf] & {$bits(labels_t) {is_best[leaf]}});
      end
      best_rescore_r   <= best_rescore;
      best_labels_r[7] <= best_labels;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int stage = 8; stage <= 10; stage++) begin
        best_labels_r[stage] <= best_labels_r[stage-1];
      end
    end
  end

  // BITS
  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int index = 0; index < MAX_QAM_BITS; index++) begin
        for (int leaf = 0; leaf < LEAF_MAX; leaf++) begin
          bit_differs[layer][index][leaf] = leaf_differs[leaf][layer][index];
        end
      end
    end
  end

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer
    for (genvar index = 0; index < MAX_QAM_BITS; index++) begin : g_bit
      tbr_llr_bit u_bit (
          .i_clk    (i_clk),
          .i_advance(advance),
          .i_diff   (leaf_diff),
          .i_differs(bit_differs[layer][index]),
          .o_min    (bit_min[layer][index])
      );
    end
  end

  // STAGE 11: SHIFT, SATURATION, ATTENUATION, SIGN, RANK
  logic [SHIFT_W:0] total_shift;

  assign total_shift = {1'b0, head_r[10].tag.llr_shift} + (SHIFT_W + 1)'(4);

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        for (int index = 0; index < MAX_QAM_BITS; index++) begin
          logic [ROUND_W-1:0] rounded;
          logic [  MAG_W-1:0] magnitude;
          rounded = ({1'b0, bit_min[layer][index]} +
                     (ROUND_W'(1) << (total_shift - (SHIFT_W + 1)'(1)))) >> total_shift;
          magnitude = (rounded > ROUND_W'(MAG_MAX)) ? MAG_MAX : MAG_W'(rounded);
          if (head_r[10].tag.sat) begin
            magnitude = magnitude >> ATT_SHIFT;
          end
          if (head_r[10].empty || head_r[10].tag.rank[layer]) begin
            sorted_llr_r[layer][index] <= '0;
          end else if (best_labels_r[10][layer][index]) begin
            sorted_llr_r[layer][index] <= -LLR_W'(magnitude);
          end else begin
            sorted_llr_r[layer][index] <= LLR_W'(magnitude);
          end
        end
      end
    end
  end

  // STAGE 12: PERMUTATION AND PACKING
  sorted_llr_t               by_layer;
  logic        [LAYER_W-1:0] out_layers;
  logic        [  QAM_W-1:0] out_qam;
  logic        [ SIZE_W-1:0] out_size;
  llr_rec_t                  packed_nxt;

  assign out_layers = head_r[11].tag.layers;
  assign out_qam    = head_r[11].tag.qam;
  assign out_size   = SIZE_W'(out_layers) * SIZE_W'(out_qam);

  always_comb begin
    by_layer = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int position = 0; position < MAX_LAYERS; position++) begin
        if ((LAYER_W'(position) < out_layers) &&
            (head_r[11].tag.perm[position] == LAYER_IDX_W'(layer))) begin
          by_layer[layer] = sorted_llr_r[position];
        end
      end
    end
  end

  always_comb begin
    packed_nxt.tag     = head_r[11].tag;
    packed_nxt.cap_hit = head_r[11].cap_hit;
    packed_nxt.nbytes  = LLR_CNT_W'(out_size);
    packed_nxt.llr     = '0;
    for (int position = 0; position < LLR_BYTES; position++) begin
      for (int qam = 2; qam <= MAX_QAM_BITS; qam += 2) begin
        if ((out_qam == QAM_W'(qam)) && (SIZE_W'(position) < out_size) &&
            (position / qam < MAX_LAYERS)) begin
          packed_nxt.llr[position] = by_layer[position/qam][position%qam];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      packed_r <= packed_nxt;
    end
  end

  // OUTPUT FIFO
  llr_rec_t       fifo_data;
  logic     [1:0] fifo_count;

  tbr_fifo #(
      .WIDTH($bits(llr_rec_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(valid_r[LAST]),
      .o_ready(fifo_ready),
      .i_data (packed_r),
      .o_valid(o_llr_valid),
      .i_ready(i_llr_ready),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  // FIFO STALE FLAGS
  // The entries cannot be rewritten in place, so their flags sit in flops
  // beside the FIFO. The head's carrier is read from the FIFO output, and the
  // carrier of the last record pushed is kept for the second entry.
  logic                 push;
  logic                 pop;
  logic [          1:0] remaining;  // entries left after this cycle's pop
  logic                 head_stale_r;
  logic                 tail_stale_r;
  logic [CAR_IDX_W-1:0] tail_carrier_r;
  logic                 head_marked;
  logic                 tail_marked;

  assign push        = valid_r[LAST] && fifo_ready;
  assign pop         = o_llr_valid && i_llr_ready;
  assign remaining   = fifo_count - 2'(pop);
  assign head_marked = head_stale_r || carrier_abort[fifo_data.tag.carrier];
  assign tail_marked = tail_stale_r || carrier_abort[tail_carrier_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_stale_r   <= 1'b0;
      tail_stale_r   <= 1'b0;
      tail_carrier_r <= '0;
    end else begin
      head_stale_r <= pop ? tail_marked : head_marked;
      tail_stale_r <= tail_marked;
      if (push && remaining == 2'd0) begin
        head_stale_r <= stage_marked[LAST];
      end
      if (push && remaining == 2'd1) begin
        tail_stale_r <= stage_marked[LAST];
      end
      if (push) begin
        tail_carrier_r <= packed_r.tag.carrier;
      end
    end
  end

  always_comb begin
    o_llr           = fifo_data;
    o_llr.tag.stale = head_stale_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [5:0] in_flight_r;
  logic [5:0] in_flight_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + 6'(take) - 6'(o_llr_valid && i_llr_ready);
    end
  end

  always_comb begin
    in_flight_expected = 6'(fifo_count);
    for (int stage = 0; stage <= LAST; stage++) begin
      in_flight_expected = in_flight_expected + 6'(valid_r[stage]);
    end
  end

  logic has_minimum_byte;

  always_comb begin
    has_minimum_byte = 1'b0;
    for (int position = 0; position < LLR_BYTES; position++) begin
      if (o_llr.llr[position] == 8'h80) begin
        has_minimum_byte = 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_bypass_ready, o_result_ready}
  ));
  a_owner_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (owner_r == '0) || (owner_r == (REQUESTERS'(1) << owner_index_r)));

  // A request left waiting, or an owner that offers again after its transfer,
  // is taken in the next cycle that advances.
  logic                  live_r;
  logic                  left_r;
  logic [REQUESTERS-1:0] granted_r;
  logic                  transfer_due;

  always_ff @(posedge i_clk) begin
    live_r    <= i_rst_n;
    left_r    <= (request & ~grant) != '0;
    granted_r <= grant;
  end

  assign transfer_due = live_r && advance && (left_r || ((request & granted_r) != '0));

  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) transfer_due |-> grant != '0);
  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r == in_flight_expected);
  a_refund_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> o_refund_valid);
  a_refund_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take |=> !o_refund_valid);
  // A waiting record is held, except that its stale flag can rise
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_valid && !i_llr_ready |=> o_llr_valid && $stable(
      fifo_data
  ) && ($past(
      o_llr.tag.stale
  ) -> o_llr.tag.stale));
  a_out_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_valid && !i_llr_ready && carrier_abort[o_llr.tag.carrier] |=> o_llr.tag.stale);
  a_erased_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_valid && o_llr.tag.erased |-> (o_llr.llr == '0) && !o_llr.cap_hit);
  a_no_minimum_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_valid |-> !has_minimum_byte);

  // A non-erased result must carry a permutation of its layers
  logic perm_ok;

  always_comb begin
    logic [MAX_LAYERS-1:0] seen;
    seen    = '0;
    perm_ok = 1'b1;
    for (int position = 0; position < MAX_LAYERS; position++) begin
      if (LAYER_W'(position) < pick.tag.layers) begin
        if ((LAYER_W'(pick.tag.perm[position]) >= pick.tag.layers) ||
            seen[pick.tag.perm[position]]) begin
          perm_ok = 1'b0;
        end
        seen[pick.tag.perm[position]] = 1'b1;
      end
    end
  end

  a_perm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !head_nxt.empty |-> perm_ok);
`endif

endmodule
