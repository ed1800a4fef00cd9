// APB4 registers, descriptor checks and queues, abort, counters and interrupt.
module tbr_cmd
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 SLAVE
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // DESCRIPTOR QUEUES AND ABORT
    output desc_view_t [NUM_CARRIERS-1:0] o_desc_view,
    input  logic       [NUM_CARRIERS-1:0] i_desc_pop,
    output logic       [NUM_CARRIERS-1:0] o_abort,
    input  logic       [NUM_CARRIERS-1:0] i_ing_abort_done,
    input  logic       [NUM_CARRIERS-1:0] i_egr_abort_done,

    // RECORDS IN FLIGHT
    input  logic [             1:0] i_rec_count,
    input  logic [   CAR_IDX_W-1:0] i_rec_carrier,
    input  logic                    i_lat_take,
    input  logic [   CAR_IDX_W-1:0] i_lat_carrier,
    output logic [NUM_CARRIERS-1:0] o_lat_drop,

    // EVENTS
    input  logic    [NUM_CARRIERS-1:0] i_framing_inc,
    input  logic                       i_block_framing_inc,
    input  logic    [NUM_CARRIERS-1:0] i_pivot_flag,
    input  events_t [NUM_CARRIERS-1:0] i_events,
    output logic                       o_irq
);

  // CONSTANTS
  localparam int CNT_W = 32;
  localparam int QCOUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int QIDX_W = $clog2(DESC_DEPTH);
  localparam int PUSH_WAIT = NUM_RE_W;  // one remainder bit per wait cycle
  localparam int PUSH_CNT_W = $clog2(PUSH_WAIT + 1);
  localparam int REM_W = GROUP_W;
  localparam int MAX_SYMBOL = 13;
  localparam int MIN_RX = 2;
  localparam int CAUSE_STRIDE = 8;
  localparam int BLOCK_CAUSE = 16;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5442_5231;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    4'(BUILD_ID),
    4'(LIST_AB),
    1'b0,
    5'(LEAF_MAX),
    2'(NUM_CARRIERS),
    4'(MAX_QAM_BITS),
    1'b0,
    3'(MAX_LAYERS),
    8'(NUM_ENGINES)
  };

  localparam int CAUSE_REJECT = 0;
  localparam int CAUSE_FRAMING = 1;
  localparam int CAUSE_SAT = 2;
  localparam int CAUSE_RANK = 3;
  localparam int CAUSE_CAP = 4;
  localparam int CAUSE_PIVOT = 5;
  localparam int CAUSE_ABORT = 6;

  function automatic logic [APB_DATA_W-1:0] irq_mask();
    logic [APB_DATA_W-1:0] mask;
    mask = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      mask[CAUSE_STRIDE*c+:7] = 7'h7F;
    end
    mask[BLOCK_CAUSE] = 1'b1;
    return mask;
  endfunction

  localparam logic [APB_DATA_W-1:0] IRQ_MASK = irq_mask();

  // Register decode, latched in the setup phase
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_ABORT,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_CNT_BLOCK,
    SEL_DESC0,
    SEL_DESC1,
    SEL_DESC2,
    SEL_PUSH,
    SEL_PUSH_STATUS,
    SEL_QUEUE,
    SEL_CNT_REJECT,
    SEL_CNT_FRAMING,
    SEL_CNT_SAT,
    SEL_CNT_RANK,
    SEL_CNT_CAP
  } reg_sel_e;

  // FIELD PACKING
  function automatic logic [APB_DATA_W-1:0] merge_bytes(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] base, logic [EVENT_W-1:0] inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, base} + (CNT_W + 1)'(inc);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // APB STATE
  logic pending_r;
  reg_sel_e sel_r;
  logic [NUM_CARRIERS-1:0] car_hit_r;
  logic write_r;
  logic write_bytes_r;  // write with a PSTRB bit set
  logic [NUM_CARRIERS-1:0] abort_fire_r;  // the ABORT write completes next cycle
  logic [PUSH_CNT_W-1:0] push_cnt_r;
  desc_t push_desc_r;
  logic [NUM_RE_W-1:0] div_num_r;
  logic [REM_W-1:0] div_rem_r;
  logic [9:0] rule_fail_r;  // reject table order, without GROUP_DIV

  reg_sel_e addr_sel;
  logic [NUM_CARRIERS-1:0] addr_car;
  desc_t addr_stage;
  logic capture;
  logic access;
  logic is_push;
  logic push_ready;
  logic [NUM_CARRIERS-1:0] addr_abort;
  logic complete;
  logic reg_write;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] read_data;
  reject_e push_code;
  logic [NUM_CARRIERS-1:0] push_done;
  logic [NUM_CARRIERS-1:0] push_queue;
  logic [REM_W:0] rem_shift;
  logic queue_full;

  // PER-CARRIER STATE
  desc_t [NUM_CARRIERS-1:0] stage_r;
  logic [NUM_CARRIERS-1:0][APB_DATA_W-1:0] desc0_read;
  logic [NUM_CARRIERS-1:0][APB_DATA_W-1:0] desc1_read;
  logic [NUM_CARRIERS-1:0][APB_DATA_W-1:0] desc2_read;
  desc_t [NUM_CARRIERS-1:0][DESC_DEPTH-1:0] entry_r;
  logic [NUM_CARRIERS-1:0][QCOUNT_W-1:0] count_r;
  logic [NUM_CARRIERS-1:0][QCOUNT_W-1:0] queue_count;  // entries not yet claimed by a header
  logic [NUM_CARRIERS-1:0] job_r;
  reject_e [NUM_CARRIERS-1:0] push_status_r;
  logic [NUM_CARRIERS-1:0] abort_busy_r;
  logic [NUM_CARRIERS-1:0] ing_seen_r;
  logic [NUM_CARRIERS-1:0] egr_seen_r;
  logic [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_reject_r;
  logic [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_framing_r;
  logic [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_sat_r;
  logic [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_rank_r;
  logic [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_cap_r;
  logic [CNT_W-1:0] cnt_block_r;
  logic [APB_DATA_W-1:0] irq_status_r;
  logic [APB_DATA_W-1:0] irq_enable_r;
  logic irq_r;

  logic [NUM_CARRIERS-1:0] abort_finish;
  logic [APB_DATA_W-1:0] irq_set;

  // ADDRESS DECODE
  always_comb begin
    addr_sel   = SEL_NONE;
    addr_car   = '0;
    addr_stage = stage_r[0];
    if (i_paddr[1:0] == 2'b00) begin
      if (i_paddr[11:8] == 4'h0) begin
        case (i_paddr[7:0])
          8'h00:   addr_sel = SEL_ID;
          8'h04:   addr_sel = SEL_BUILD;
          8'h08:   addr_sel = SEL_ABORT;
          8'h10:   addr_sel = SEL_IRQ_STATUS;
          8'h14:   addr_sel = SEL_IRQ_ENABLE;
          8'h18:   addr_sel = SEL_CNT_BLOCK;
          default: addr_sel = SEL_NONE;
        endcase
      end else if (i_paddr[11:8] == 4'h1 && !i_paddr[7]) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          if (i_paddr[6] == 1'(c)) begin
            addr_car[c] = 1'b1;
            addr_stage  = stage_r[c];
            case (i_paddr[5:0])
              6'h00:   addr_sel = SEL_DESC0;
              6'h04:   addr_sel = SEL_DESC1;
              6'h08:   addr_sel = SEL_DESC2;
              6'h0C:   addr_sel = SEL_PUSH;
              6'h10:   addr_sel = SEL_PUSH_STATUS;
              6'h14:   addr_sel = SEL_QUEUE;
              6'h20:   addr_sel = SEL_CNT_REJECT;
              6'h24:   addr_sel = SEL_CNT_FRAMING;
              6'h28:   addr_sel = SEL_CNT_SAT;
              6'h2C:   addr_sel = SEL_CNT_RANK;
              6'h30:   addr_sel = SEL_CNT_CAP;
              default: addr_sel = SEL_NONE;
            endcase
          end
        end
      end
    end
  end

  // TRANSFER CONTROL
  // A transfer is decoded in its setup phase. An access phase that arrives
  // without a decoded setup (setup phase during reset) is decoded in its
  // first cycle and completes one cycle later.
  // A write with every strobe clear writes no byte, so it neither pushes nor
  // clears a counter.
  assign capture     = i_psel && !pending_r;
  assign access      = i_psel && i_penable && pending_r;
  assign is_push     = write_bytes_r && (sel_r == SEL_PUSH);
  assign push_ready  = !is_push || push_cnt_r == PUSH_CNT_W'(PUSH_WAIT);
  assign complete    = i_rst_n && access && push_ready;
  assign reg_write   = complete && write_bytes_r;
  assign o_pready    = complete;
  assign o_pslverr   = complete && (sel_r == SEL_NONE);
  assign o_prdata    = (complete && !write_r) ? read_data : '0;
  assign strobe_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= 1'b0;
      sel_r         <= SEL_NONE;
      car_hit_r     <= '0;
      write_r       <= 1'b0;
      write_bytes_r <= 1'b0;
    end else if (capture) begin
      pending_r     <= 1'b1;
      sel_r         <= addr_sel;
      car_hit_r     <= addr_car;
      write_r       <= i_pwrite;
      write_bytes_r <= i_pwrite && i_pstrb != '0;
    end else if (complete || !i_psel) begin
      pending_r <= 1'b0;
    end
  end

  // ABORT WRITE
  // The abort bits are registered in the setup phase, so o_abort leaves from
  // a register in the first access cycle, which is also the completing one.
  // APB4 keeps the address, data and strobes stable from the setup phase on.
  assign addr_abort = (i_pwrite && addr_sel == SEL_ABORT && i_pstrb[0]) ?
      i_pwdata[NUM_CARRIERS-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_fire_r <= '0;
    end else begin
      abort_fire_r <= capture ? addr_abort : '0;
    end
  end

  assign o_abort = abort_fire_r;

  // RECORDS IN FLIGHT
  tbr_cmd_flight u_flight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (abort_fire_r),
      .i_rec_count  (i_rec_count),
      .i_rec_carrier(i_rec_carrier),
      .i_lat_take   (i_lat_take),
      .i_lat_carrier(i_lat_carrier),
      .o_lat_drop   (o_lat_drop)
  );

  // PUSH CHECKS
  // The remainder of num_re by group is formed one bit a cycle while PREADY
  // is low, so the divisibility rule needs no divider.
  assign rem_shift = {div_rem_r, div_num_r[NUM_RE_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_cnt_r <= '0;
    end else if (capture) begin
      push_cnt_r <= '0;
    end else if (pending_r && is_push && push_cnt_r != PUSH_CNT_W'(PUSH_WAIT)) begin
      push_cnt_r <= push_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      push_desc_r <= addr_stage;
      div_num_r   <= addr_stage.num_re;
      div_rem_r   <= '0;
    end else if (pending_r && is_push && push_cnt_r != PUSH_CNT_W'(PUSH_WAIT)) begin
      div_num_r <= div_num_r << 1;
      div_rem_r <= (rem_shift >= {1'b0, push_desc_r.group}) ?
          REM_W'(rem_shift - {1'b0, push_desc_r.group}) : rem_shift[REM_W-1:0];
    end
  end

  // Field rules, registered from the captured staging copy
  always_ff @(posedge i_clk) begin
    rule_fail_r[0] <= push_desc_r.symbol > SYMBOL_W'(MAX_SYMBOL);
    rule_fail_r[1] <= push_desc_r.num_re == '0 || push_desc_r.num_re > NUM_RE_W'(MAX_SC);
    rule_fail_r[2]  <= ({1'b0, push_desc_r.first_sc} + {1'b0, push_desc_r.num_re}) >
        (SC_W + 1)'(MAX_SC);
    rule_fail_r[3] <= push_desc_r.layers == '0 || push_desc_r.layers > LAYER_W'(MAX_LAYERS);
    rule_fail_r[4] <= push_desc_r.rx < RX_W'(MIN_RX) || push_desc_r.rx > RX_W'(MAX_RX);
    rule_fail_r[5] <= push_desc_r.layers > push_desc_r.rx;
    rule_fail_r[6]  <= push_desc_r.qam[0] || push_desc_r.qam < QAM_W'(2) ||
        push_desc_r.qam > QAM_W'(MAX_QAM_BITS);
    rule_fail_r[7] <= push_desc_r.group == '0 || push_desc_r.group > GROUP_W'(MAX_GROUP);
    rule_fail_r[8] <= push_desc_r.list == '0 || push_desc_r.list > LIST_W'(LEAF_MAX);
    rule_fail_r[9] <= push_desc_r.cap == '0 || push_desc_r.cap > CAP_W'(MAX_CAP);
  end

  // First failing rule in the order of the reject table
  always_comb begin
    queue_full = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (car_hit_r[c] && queue_count[c] == QCOUNT_W'(DESC_DEPTH)) begin
        queue_full = 1'b1;
      end
    end
    if (rule_fail_r[0]) push_code = REJ_SYMBOL;
    else if (rule_fail_r[1]) push_code = REJ_NUM_RE;
    else if (rule_fail_r[2]) push_code = REJ_SC_RANGE;
    else if (rule_fail_r[3]) push_code = REJ_LAYERS;
    else if (rule_fail_r[4]) push_code = REJ_RX;
    else if (rule_fail_r[5]) push_code = REJ_LAYERS_RX;
    else if (rule_fail_r[6]) push_code = REJ_QAM;
    else if (rule_fail_r[7]) push_code = REJ_GROUP;
    else if (div_rem_r != '0) push_code = REJ_GROUP_DIV;
    else if (rule_fail_r[8]) push_code = REJ_LIST;
    else if (rule_fail_r[9]) push_code = REJ_CAP;
    else if (queue_full) push_code = REJ_QUEUE_FULL;
    else push_code = REJ_NONE;
  end

  assign push_done  = car_hit_r & {NUM_CARRIERS{reg_write && sel_r == SEL_PUSH}};
  assign push_queue = push_done & {NUM_CARRIERS{push_code == REJ_NONE}};

  // DESCRIPTOR QUEUES
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_queue
    logic [QIDX_W-1:0] write_index;

    // tbr_ing registers its pop, so a pop arrives in the cycle after the
    // header that claimed the entry. The full rule and the QUEUE register
    // count the entry as gone from the cycle of the pop on.
    assign queue_count[c] = count_r[c] - QCOUNT_W'(i_desc_pop[c]);
    assign write_index    = QIDX_W'(queue_count[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
        job_r[c]   <= 1'b0;
      end else begin
        if (o_abort[c]) begin
          count_r[c] <= '0;
        end else begin
          count_r[c] <= count_r[c] + QCOUNT_W'(push_queue[c]) - QCOUNT_W'(i_desc_pop[c]);
        end
        if (i_desc_pop[c]) begin
          job_r[c] <= !job_r[c];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (push_queue[c] && write_index == QIDX_W'(i)) begin
          entry_r[c][i] <= push_desc_r;
        end else if (i_desc_pop[c] && i < DESC_DEPTH - 1) begin
          entry_r[c][i] <= entry_r[c][i+1];
        end
      end
    end

    always_comb begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        o_desc_view[c].valid[i] = count_r[c] > QCOUNT_W'(i);
      end
      o_desc_view[c].entry = entry_r[c];
      o_desc_view[c].job   = job_r[c];
    end
  end

  // STAGING AND STATUS REGISTERS
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_staging
    // Reserved bits of the merged words are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    logic [APB_DATA_W-1:0] desc0_value;
    logic [APB_DATA_W-1:0] desc1_value;
    logic [APB_DATA_W-1:0] desc2_value;
    /* verilator lint_on UNUSEDSIGNAL */

    assign desc0_read[c] = {4'b0, stage_r[c].num_re, stage_r[c].first_sc, stage_r[c].symbol};
    assign desc1_read[c] = {
      stage_r[c].irc,
      stage_r[c].llr_shift,
      3'b0,
      stage_r[c].list,
      3'b0,
      stage_r[c].group,
      stage_r[c].qam,
      1'b0,
      stage_r[c].rx,
      1'b0,
      stage_r[c].layers
    };
    assign desc2_read[c] = {25'b0, stage_r[c].cap};
    assign desc0_value = merge_bytes(desc0_read[c], i_pwdata, i_pstrb);
    assign desc1_value = merge_bytes(desc1_read[c], i_pwdata, i_pstrb);
    assign desc2_value = merge_bytes(desc2_read[c], i_pwdata, i_pstrb);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r[c]       <= '0;
        push_status_r[c] <= REJ_NONE;
      end else begin
        if (reg_write && car_hit_r[c]) begin
          case (sel_r)
            SEL_DESC0: begin
              stage_r[c].symbol   <= desc0_value[3:0];
              stage_r[c].first_sc <= desc0_value[15:4];
              stage_r[c].num_re   <= desc0_value[27:16];
            end
            SEL_DESC1: begin
              stage_r[c].layers    <= desc1_value[2:0];
              stage_r[c].rx        <= desc1_value[6:4];
              stage_r[c].qam       <= desc1_value[11:8];
              stage_r[c].group     <= desc1_value[16:12];
              stage_r[c].list      <= desc1_value[24:20];
              stage_r[c].llr_shift <= desc1_value[30:28];
              stage_r[c].irc       <= desc1_value[31];
            end
            SEL_DESC2: begin
              stage_r[c].cap <= desc2_value[6:0];
            end
            default: ;
          endcase
        end
        if (push_done[c]) begin
          push_status_r[c] <= push_code;
        end
      end
    end
  end

  // ABORT TRACKING
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_abort
    logic ing_ok;
    logic egr_ok;

    assign ing_ok          = ing_seen_r[c] || i_ing_abort_done[c];
    assign egr_ok          = egr_seen_r[c] || i_egr_abort_done[c];
    assign abort_finish[c] = abort_busy_r[c] && !o_abort[c] && ing_ok && egr_ok;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        abort_busy_r[c] <= 1'b0;
        ing_seen_r[c]   <= 1'b0;
        egr_seen_r[c]   <= 1'b0;
      end else if (o_abort[c]) begin
        abort_busy_r[c] <= 1'b1;
        ing_seen_r[c]   <= i_ing_abort_done[c];
        egr_seen_r[c]   <= i_egr_abort_done[c];
      end else if (abort_busy_r[c]) begin
        abort_busy_r[c] <= !abort_finish[c];
        ing_seen_r[c]   <= ing_ok && !abort_finish[c];
        egr_seen_r[c]   <= egr_ok && !abort_finish[c];
      end
    end
  end

  // COUNTERS
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_count
    logic clear_reject;
    logic clear_framing;
    logic clear_sat;
    logic clear_rank;
    logic clear_cap;

    assign clear_reject  = reg_write && car_hit_r[c] && sel_r == SEL_CNT_REJECT;
    assign clear_framing = reg_write && car_hit_r[c] && sel_r == SEL_CNT_FRAMING;
    assign clear_sat     = reg_write && car_hit_r[c] && sel_r == SEL_CNT_SAT;
    assign clear_rank    = reg_write && car_hit_r[c] && sel_r == SEL_CNT_RANK;
    assign clear_cap     = reg_write && car_hit_r[c] && sel_r == SEL_CNT_CAP;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_reject_r[c]  <= '0;
        cnt_framing_r[c] <= '0;
        cnt_sat_r[c]     <= '0;
        cnt_rank_r[c]    <= '0;
        cnt_cap_r[c]     <= '0;
      end else begin
        cnt_reject_r[c] <= sat_add(
            clear_reject ? '0 : cnt_reject_r[c], EVENT_W'(push_done[c] && !push_queue[c])
        );
        cnt_framing_r[c] <= sat_add(
            clear_framing ? '0 : cnt_framing_r[c], EVENT_W'(i_framing_inc[c])
        );
        cnt_sat_r[c] <= sat_add(clear_sat ? '0 : cnt_sat_r[c], i_events[c].sat);
        cnt_rank_r[c] <= sat_add(clear_rank ? '0 : cnt_rank_r[c], i_events[c].rank);
        cnt_cap_r[c] <= sat_add(clear_cap ? '0 : cnt_cap_r[c], i_events[c].cap);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_block_r <= '0;
    end else begin
      cnt_block_r <= sat_add((reg_write && sel_r == SEL_CNT_BLOCK) ? '0 : cnt_block_r,
                             EVENT_W'(i_block_framing_inc));
    end
  end

  // INTERRUPT
  always_comb begin
    irq_set = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      irq_set[CAUSE_STRIDE*c+CAUSE_REJECT]  = push_done[c] && !push_queue[c];
      irq_set[CAUSE_STRIDE*c+CAUSE_FRAMING] = i_framing_inc[c];
      irq_set[CAUSE_STRIDE*c+CAUSE_SAT]     = i_events[c].sat != '0;
      irq_set[CAUSE_STRIDE*c+CAUSE_RANK]    = i_events[c].rank != '0;
      irq_set[CAUSE_STRIDE*c+CAUSE_CAP]     = i_events[c].cap != '0;
      irq_set[CAUSE_STRIDE*c+CAUSE_PIVOT]   = i_pivot_flag[c];
      irq_set[CAUSE_STRIDE*c+CAUSE_ABORT]   = abort_finish[c];
    end
    irq_set[BLOCK_CAUSE] = i_block_framing_inc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      // Set wins over a clear in the same cycle
      if (reg_write && sel_r == SEL_IRQ_STATUS) begin
        irq_status_r <= ((irq_status_r & ~(i_pwdata & strobe_mask)) | irq_set) & IRQ_MASK;
      end else begin
        irq_status_r <= (irq_status_r | irq_set) & IRQ_MASK;
      end
      if (reg_write && sel_r == SEL_IRQ_ENABLE) begin
        irq_enable_r <= merge_bytes(irq_enable_r, i_pwdata, i_pstrb) & IRQ_MASK;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Gated so the line is low from the first reset cycle, before the flop is reset
  assign o_irq = irq_r && i_rst_n;

  // READ DATA
  always_comb begin
    read_data = '0;
    case (sel_r)
      SEL_ID:         read_data = ID_VALUE;
      SEL_BUILD:      read_data = BUILD_VALUE;
      SEL_ABORT:      read_data = APB_DATA_W'(abort_busy_r);
      SEL_IRQ_STATUS: read_data = irq_status_r;
      SEL_IRQ_ENABLE: read_data = irq_enable_r;
      SEL_CNT_BLOCK:  read_data = cnt_block_r;
      default: begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          if (car_hit_r[c]) begin
            case (sel_r)
              SEL_DESC0:       read_data = desc0_read[c];
              SEL_DESC1:       read_data = desc1_read[c];
              SEL_DESC2:       read_data = desc2_read[c];
              SEL_PUSH_STATUS: read_data = APB_DATA_W'(push_status_r[c]);
              SEL_QUEUE:       read_data = APB_DATA_W'(queue_count[c]);
              SEL_CNT_REJECT:  read_data = cnt_reject_r[c];
              SEL_CNT_FRAMING: read_data = cnt_framing_r[c];
              SEL_CNT_SAT:     read_data = cnt_sat_r[c];
              SEL_CNT_RANK:    read_data = cnt_rank_r[c];
              SEL_CNT_CAP:     read_data = cnt_cap_r[c];
              default:         read_data = '0;
            endcase
          end
        end
      end
    endcase
  end

  // Protection attributes carry no meaning here
  logic unused_prot;
  assign unused_prot = ^i_pprot;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [4:0] wait_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(i_psel && i_penable) || o_pready) begin
      wait_cnt_r <= '0;
    end else if (wait_cnt_r != '1) begin
      wait_cnt_r <= wait_cnt_r + 1'b1;
    end
  end

  a_ready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  a_single_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable ##1 i_psel && i_penable && !(write_bytes_r && sel_r == SEL_PUSH)
      |-> o_pready);
  a_abort_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort != '0 |-> o_pready);
  a_push_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cnt_r < 5'd16);
  a_build_value :
  assert property (@(posedge i_clk)
    BUILD_VALUE == ((BUILD_ID != 0) ? 32'h1621_8204 : 32'h0A42_A410));
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort != '0 |=> o_abort == '0);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_assert
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= QCOUNT_W'(DESC_DEPTH));
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_queue[c] |-> queue_count[c] < QCOUNT_W'(DESC_DEPTH));
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop[c] |-> count_r[c] != '0);
  end
`endif

endmodule
