module tbr_fv_tb;
  import tbr_pkg::*, tbr_srch_pkg::*;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;

  // RESET
  // Reset is applied at the start and then in mid-traffic about every 4,000 cycles.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < 4) begin
      rst_n <= 1'b0;
    end else if (!rst_n) begin
      rst_n <= ($urandom_range(3) == 0);
    end else begin
      rst_n <= ($urandom_range(3999) != 0);
    end
  end

  // FIFO
  logic [3:0] fifo_pick;
  logic       fifo_flush;
  logic       fifo_valid;
  logic [3:0] fifo_data;
  logic       fifo_ready;
  logic [3:0] fifo3_pick;
  int         fifo_pops = 0;

  always @(posedge clk) begin
    fifo_pick  <= 4'($urandom);
    fifo3_pick <= 4'($urandom);
    fifo_flush <= ($urandom_range(199) == 0);
    fifo_valid <= ($urandom_range(2) != 0);
    fifo_data  <= 4'($urandom);
    fifo_ready <= ($urandom_range(2) != 0);
    if (rst_n && u_fifo4.watch_out) fifo_pops <= fifo_pops + 1;
  end

  tbr_fv_fifo #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(fifo_flush),
      .i_valid(fifo_valid),
      .i_data (fifo_data),
      .i_ready(fifo_ready),
      .i_pick (fifo_pick)
  );

  tbr_fv_fifo #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(fifo_flush),
      .i_valid(fifo_valid),
      .i_data (fifo_data),
      .i_ready(fifo_ready),
      .i_pick (fifo3_pick)
  );

  // APB4 DRIVER
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e                    apb_state = APB_IDLE;
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite;
  logic       [  APB_ADDR_W-1:0] paddr;
  logic       [  APB_DATA_W-1:0] pwdata;
  logic       [             3:0] pstrb;
  logic       [NUM_CARRIERS-1:0] desc_pop;
  logic       [NUM_CARRIERS-1:0] cmd_ing_done;
  logic       [NUM_CARRIERS-1:0] cmd_egr_done;
  logic       [NUM_CARRIERS-1:0] cmd_framing;
  logic                          cmd_block_framing;
  events_t    [NUM_CARRIERS-1:0] cmd_events;
  int                            cmd_pops = 0;
  int                            cmd_sat_holds = 0;
  int                            cmd_sat_clears = 0;

  // ABORT writes come in a burst once in every 5,000 cycles, while takes
  // wait, so that an abort reloads a drop count that is not yet zero.
  logic abort_burst;

  assign abort_burst = cycle % 5000 >= 3000 && cycle % 5000 < 3200;

  function automatic logic [APB_ADDR_W-1:0] apb_pick_addr();
    int roll;
    if (abort_burst) return 12'h008;
    roll = $urandom_range(99);
    if (roll < 20) return 12'h100;  // descriptor word 0
    if (roll < 40) return 12'h104;  // descriptor word 1
    if (roll < 50) return 12'h108;  // descriptor word 2
    if (roll < 85) return 12'h10C;  // push
    if (roll < 88) return 12'h008;  // abort
    if (roll < 92) return 12'h114;  // queue count
    if (roll < 94) return 12'h128;  // saturated-RE counter
    if (roll < 95) return 12'h018;  // block framing counter
    return 12'($urandom);
  endfunction

  // Descriptor fields stay mostly legal, so most pushes are queued
  function automatic logic [APB_DATA_W-1:0] apb_pick_data(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      12'h100:
      return {
        4'b0, 12'($urandom_range(1, 8)), 12'($urandom_range(0, 64)), 4'($urandom_range(0, 13))
      };
      12'h104:
      return {
        1'b0,
        3'($urandom),
        3'b0,
        5'($urandom_range(1, LEAF_MAX)),
        3'b0,
        5'd1,
        4'd4,
        1'b0,
        3'd2,
        1'b0,
        3'($urandom_range(1, MAX_LAYERS))
      };
      12'h108: return 32'($urandom_range(1, MAX_CAP));
      12'h008: return (abort_burst || $urandom_range(3) == 0) ? 32'h1 : 32'h0;
      default: return $urandom;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
      psel      <= 1'b0;
      penable   <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if ($urandom_range(3) == 0) begin
            apb_state <= APB_SETUP;
            psel      <= 1'b1;
            penable   <= 1'b0;
            paddr     <= apb_pick_addr();
            pwrite    <= ($urandom_range(4) != 0);
            pstrb     <= ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
          end
        end
        APB_SETUP: begin
          apb_state <= APB_ACCESS;
          penable   <= 1'b1;
        end
        default: begin
          if (u_cmd.pready) begin
            apb_state <= APB_IDLE;
            psel      <= 1'b0;
            penable   <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(negedge clk) begin
    if (apb_state == APB_SETUP && !penable) begin
      pwdata = apb_pick_data(paddr);
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      desc_pop[c] = rst_n && u_cmd.desc_view[c].valid[0] && ($urandom_range(19) == 0);
      cmd_ing_done[c] = ($urandom_range(7) == 0);
      cmd_egr_done[c] = ($urandom_range(7) == 0);
      cmd_framing[c] = ($urandom_range(3) == 0);
      cmd_events[c].sat = ($urandom_range(1) == 0) ? EVENT_W'($urandom) : '0;
      cmd_events[c].rank = ($urandom_range(7) == 0) ? EVENT_W'($urandom) : '0;
      cmd_events[c].cap = ($urandom_range(3) == 0) ? EVENT_W'($urandom) : '0;
    end
    cmd_block_framing = ($urandom_range(3) == 0);
  end

  // A counter cannot reach 0xFFFF_FFFF in a run, so two are moved close to it now and then.
  // The checker skips its step check on that cycle, and a saturated counter is left alone.
  always @(negedge clk) begin
    if (rst_n && cycle % 2000 == 1000 && u_cmd.u_cmd.cnt_sat_r[0] != '1 &&
        u_cmd.u_cmd.cnt_block_r != '1) begin
      force u_cmd.u_cmd.cnt_sat_r[0] = 32'hFFFF_FFC0;
      force u_cmd.u_cmd.cnt_block_r = 32'hFFFF_FFF8;
      force u_cmd.u_cmd.u_fv_count.valid_r = 1'b0;
      release u_cmd.u_cmd.cnt_sat_r[0];
      release u_cmd.u_cmd.cnt_block_r;
      release u_cmd.u_cmd.u_fv_count.valid_r;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_cmd.u_cmd.cnt_sat_r[0] == '1) begin
      if (u_cmd.u_cmd.u_fv_count.clear[2]) cmd_sat_clears <= cmd_sat_clears + 1;
      else if (cmd_events[0].sat != '0) cmd_sat_holds <= cmd_sat_holds + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_cmd.u_cmd.u_fv_check.g_carrier[0].watch_out) cmd_pops <= cmd_pops + 1;
  end

  // RECORDS IN FLIGHT
  // Takes stop for 200 cycles around the start of the abort burst, so the
  // burst meets records still counted. A record is followed whenever the
  // checker is free.
  logic [1:0] cmd_rec_count;
  logic       cmd_take;
  logic [1:0] cmd_pick;
  logic       take_stall;
  int         cmd_aborts = 0;
  int         cmd_stale_takes = 0;
  int         cmd_fresh_takes = 0;

  assign take_stall = cycle % 5000 >= 2900 && cycle % 5000 < 3100;

  always @(negedge clk) begin
    cmd_rec_count = ($urandom_range(1) == 0) ? 2'($urandom_range(1, 2)) : 2'd0;
    if (int'(u_cmd.u_check.shadow_r[0]) + int'(cmd_rec_count) > u_cmd.u_check.PATH_RECORDS) begin
      cmd_rec_count = 2'd0;
    end
    cmd_take = u_cmd.u_check.shadow_r[0] != '0 && !take_stall && ($urandom_range(7) != 0);
    cmd_pick = 2'($urandom_range(2));
  end

  always @(posedge clk) begin
    if (rst_n && u_cmd.abort_done) cmd_aborts <= cmd_aborts + 1;
    if (rst_n && u_cmd.u_check.follow_taken) begin
      if (u_cmd.u_check.ghost_r) cmd_stale_takes <= cmd_stale_takes + 1;
      else cmd_fresh_takes <= cmd_fresh_takes + 1;
    end
  end

  tbr_fv_cmd u_cmd (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_desc_pop         (desc_pop),
      .i_ing_abort_done   (cmd_ing_done),
      .i_egr_abort_done   (cmd_egr_done),
      .i_framing_inc      (cmd_framing),
      .i_block_framing_inc(cmd_block_framing),
      .i_pivot_flag       ('0),
      .i_events           (cmd_events),
      .i_rec_count        (cmd_rec_count),
      .i_rec_carrier      ('0),
      .i_lat_take         (cmd_take),
      .i_lat_carrier      ('0),
      .i_pick             (cmd_pick)
  );

  // RECORD COUNTS
  // Takes stop for 1,600 cycles in every 5,000, so a count fills to the
  // path's limit, and aborts come at random.
  logic [1:0] flight_rec_count;
  logic       flight_take;
  logic       flight_abort;
  logic [1:0] flight_pick;
  logic       flight_stall;
  int         flight_full = 0;
  int         flight_stale_takes = 0;
  int         flight_fresh_takes = 0;

  assign flight_stall = cycle % 5000 >= 2000 && cycle % 5000 < 3600;

  always @(negedge clk) begin
    flight_rec_count = 2'($urandom_range(3));
    if (int'(u_flight.u_check.shadow_r[0]) + int'(flight_rec_count) >
        u_flight.u_check.PATH_RECORDS) begin
      flight_rec_count = 2'd0;
    end
    flight_take = u_flight.u_check.shadow_r[0] != '0 && !flight_stall &&
        ($urandom_range(1) == 0);
    flight_abort = ($urandom_range(299) == 0);
    flight_pick = 2'($urandom_range(2));
  end

  always @(posedge clk) begin
    if (rst_n && int'(u_flight.u_check.shadow_r[0]) == u_flight.u_check.PATH_RECORDS) begin
      flight_full <= flight_full + 1;
    end
    if (rst_n && u_flight.u_check.follow_taken) begin
      if (u_flight.u_check.ghost_r) flight_stale_takes <= flight_stale_takes + 1;
      else flight_fresh_takes <= flight_fresh_takes + 1;
    end
  end

  tbr_fv_cmd_flight u_flight (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_abort      (NUM_CARRIERS'(flight_abort)),
      .i_rec_count  (flight_rec_count),
      .i_rec_carrier('0),
      .i_lat_take   (flight_take),
      .i_lat_carrier('0),
      .i_pick       (flight_pick)
  );

  // INPUT STREAM
  // Headers name symbols 0 to 3, as the queued entries do, so that matches,
  // close-outs and drops all occur.
  logic                     ing_tvalid;
  logic  [      AXIS_W-1:0] ing_tdata;
  logic                     ing_tlast;
  logic  [   IN_USER_W-1:0] ing_tuser;
  logic  [NUM_CARRIERS-1:0] ing_push;
  desc_t                    ing_desc;
  logic  [NUM_CARRIERS-1:0] ing_abort;
  int                       ing_pops = 0;
  int                       ing_cut_active = 0;
  int                       ing_cut_close = 0;
  int                       ing_cut_header = 0;

  always @(negedge clk) begin
    if (!(ing_tvalid && !u_ing.s_tready) || !rst_n) begin
      ing_tvalid = ($urandom_range(3) != 0);
      for (int w = 0; w < AXIS_W / 32; w++) ing_tdata[32*w+:32] = $urandom;
      ing_tdata[7:4] = 4'($urandom_range(3));
      ing_tdata[CAR_IDX_W-1:0] = '0;
      ing_tuser = {4'($urandom_range(1)), 2'($urandom)};
      ing_tlast = ($urandom_range(2) == 0);
    end
    ing_desc = '0;
    ing_desc.symbol = 4'($urandom_range(3));
    ing_desc.num_re = NUM_RE_W'($urandom_range(1, u_ing.MAX_FORMAL_RE));
    ing_desc.group = ($urandom_range(1) == 0) ? GROUP_W'(1) : GROUP_W'(ing_desc.num_re);
    ing_desc.layers = 3'd1;
    ing_desc.rx = 3'd2;
    ing_desc.qam = 4'd2;
    ing_desc.list = 5'd1;
    ing_desc.cap = 7'd8;
    ing_push = ($urandom_range(5) == 0) ? '1 : '0;
    ing_abort = ($urandom_range(499) == 0) ? '1 : '0;
  end

  // Pops, and aborts that end an open symbol, a close-out or a waiting header
  always @(posedge clk) begin
    if (rst_n && |u_ing.desc_pop) ing_pops <= ing_pops + 1;
    if (rst_n && u_ing.u_ing.job_abort) ing_cut_active <= ing_cut_active + 1;
    if (rst_n && u_ing.u_ing.close_abort) ing_cut_close <= ing_cut_close + 1;
    if (rst_n && u_ing.u_ing.step_go && u_ing.u_ing.step_drop && !u_ing.u_ing.accept) begin
      ing_cut_header <= ing_cut_header + 1;
    end
  end

  // The abort fence is exercised only by aborts that end open work, on each of its three paths
  always @(posedge clk) begin
    if (cycle == CYCLES - 1) begin
      $display("ingress aborts of an open symbol %0d, of a close-out %0d, of a waiting header %0d",
               ing_cut_active, ing_cut_close, ing_cut_header);
      if (ing_cut_active == 0 || ing_cut_close == 0 || ing_cut_header == 0) begin
        $display("TEST FAILED: an ingress abort path was never exercised");
        $fatal(1);
      end
    end
  end

  tbr_fv_ing u_ing (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_tvalid (ing_tvalid),
      .i_s_tdata  (ing_tdata),
      .i_s_tlast  (ing_tlast),
      .i_s_tuser  (ing_tuser),
      .i_push     (ing_push),
      .i_push_desc(ing_desc),
      .i_abort    (ing_abort)
  );

  // LLR ARBITRATION AND STALE RECORDS
  // Results are empty records, so the datapath idles while the grants and the
  // stale flags are checked. Some records are offered stale, and some carry a
  // carrier that the small build lacks.
  logic    [NUM_CARRIERS-1:0] llr_abort;
  logic    [ NUM_ENGINES-1:0] llr_valid;
  logic                       llr_bypass_valid;
  logic                       llr_out_ready;
  result_t [ NUM_ENGINES-1:0] llr_result;
  re_tag_t                    llr_bypass;
  int                         llr_grants = 0;
  int                         llr_stale_left = 0;

  function automatic re_tag_t llr_random_tag();
    re_tag_t tag;
    tag = '0;
    tag.erased = 1'b1;
    tag.carrier = CAR_IDX_W'((NUM_CARRIERS > 1 || $urandom_range(15) == 0) ? $urandom_range(1) : 0);
    tag.stale = ($urandom_range(7) == 0);
    return tag;
  endfunction

  always @(negedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!llr_valid[e] || !rst_n) begin
        llr_valid[e] = ($urandom_range(3) == 0);
      end
    end
    if (!llr_bypass_valid || !rst_n) begin
      llr_bypass_valid = ($urandom_range(3) == 0);
    end
    llr_out_ready = ($urandom_range(3) != 0);
    llr_abort = '0;
    if ($urandom_range(15) == 0) begin
      llr_abort = NUM_CARRIERS'($urandom_range(1, 2 ** NUM_CARRIERS - 1));
    end
    llr_result = '0;
    llr_bypass = llr_random_tag();
    for (int e = 0; e < NUM_ENGINES; e++) begin
      llr_result[e].tag = llr_random_tag();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      llr_valid <= llr_valid & ~u_llr.result_ready;
      llr_bypass_valid <= llr_bypass_valid && !u_llr.bypass_ready;
      if (u_llr.u_llr.u_fv_arb.wait_r == 3'(NUM_ENGINES) && |u_llr.u_llr.u_fv_arb.grant) begin
        llr_grants <= llr_grants + 1;
      end
      if (u_llr.pop && u_llr.llr.tag.stale) begin
        llr_stale_left <= llr_stale_left + 1;
      end
    end
  end

  // Checked a cycle before the end of the run, which stops the bench
  initial begin
    wait (cycle == CYCLES - 1);
    $display("stale LLR records left %0d", llr_stale_left);
    if (llr_stale_left == 0) begin
      $display("TEST FAILED: no LLR record left stale");
      $fatal(1);
    end
  end

  tbr_fv_llr u_llr (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_abort       (llr_abort),
      .i_result_valid(llr_valid),
      .i_result      (llr_result),
      .i_bypass_valid(llr_bypass_valid),
      .i_bypass      (llr_bypass),
      .i_llr_ready   (llr_out_ready)
  );

  // REORDER SLOTS
  // Every RE is refunded as its slot is freed, the oldest first, as tbr_llr
  // and tbr_egr do.
  logic               pool_flush;
  logic               pool_fire;
  logic               pool_free;
  logic               pool_refund;
  logic [ SLOT_W-1:0] pool_refund_slot;
  logic               pool_erased;
  logic               pool_last;
  logic [LAYER_W-1:0] pool_layers;
  logic [  CAP_W-1:0] pool_cap;
  int                 pool_held = 0;
  int                 pool_reuse = 0;

  always @(negedge clk) begin
    pool_flush = ($urandom_range(999) == 0);
    pool_fire = u_pool.slot_open && ($urandom_range(3) != 0);
    pool_free = (pool_held != 0) && ($urandom_range(4) == 0);
    pool_refund = pool_free;
    pool_refund_slot = SLOT_W'(u_pool.free_seq_r);
    pool_erased = ($urandom_range(3) == 0);
    pool_last = ($urandom_range(15) == 0);
    pool_layers = LAYER_W'($urandom_range(1, MAX_LAYERS));
    pool_cap = CAP_W'($urandom_range(1, MAX_CAP));
  end

  always @(posedge clk) begin
    if (!rst_n || pool_flush) begin
      pool_held <= 0;
    end else begin
      pool_held <= pool_held + int'(pool_fire) - int'(pool_free);
      if (pool_fire && u_pool.slot == u_pool.pick_r && int'(u_pool.alloc_seq_r) >= REORDER_DEPTH)
      begin
        pool_reuse <= pool_reuse + 1;
      end
    end
  end

  tbr_fv_disp_pool u_pool (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (pool_flush),
      .i_fire        (pool_fire),
      .i_erased      (pool_erased),
      .i_last        (pool_last),
      .i_layers      (pool_layers),
      .i_cap_desc    (pool_cap),
      .i_refund_valid(pool_refund),
      .i_refund_slot (pool_refund_slot),
      .i_refund_used ('0),
      .i_slot_free   (pool_free)
  );

  // ENGINE LOADING
  // REs arrive in subcarrier order, one symbol of 1 to 8 after another, and
  // engines and the bypass become ready at random. After a rare abort the next
  // 0 to 3 records are taken under the drop flag, as tbr_cmd counts them.
  logic                       disp_valid;
  lat_rec_t                   disp_lat;
  logic     [NUM_ENGINES-1:0] disp_ready;
  logic                       disp_bypass_ready;
  logic                       disp_free;
  logic                       disp_abort;
  int                         disp_sc = 0;
  int                         disp_left = 1;
  int                         disp_held = 0;
  int                         disp_loads = 0;
  int                         disp_drop = 0;
  int                         disp_drops = 0;

  always @(negedge clk) begin
    disp_abort = ($urandom_range(1999) == 0);
    if (!(disp_valid && !u_disp.lat_ready) || !rst_n) begin
      disp_valid = ($urandom_range(1) == 0);
      disp_lat = '0;
      disp_lat.job.desc.symbol = 4'd3;
      disp_lat.job.desc.layers = 3'd2;
      disp_lat.job.desc.qam = 4'd4;
      disp_lat.job.desc.list = 5'd4;
      disp_lat.job.desc.cap = 7'($urandom_range(1, 16));
      disp_lat.pos.sc = SC_W'(disp_sc);
      disp_lat.pos.last = (disp_left == 1);
      disp_lat.pos.erased = ($urandom_range(4) == 0);
    end
    disp_ready = NUM_ENGINES'($urandom) & NUM_ENGINES'($urandom);
    disp_bypass_ready = ($urandom_range(1) == 0);
    disp_held = int'(u_disp.u_disp.g_carrier[0].u_pool.held_r);
    disp_free = rst_n && (disp_held > 8) && ($urandom_range(2) == 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_sc   <= 0;
      disp_left <= 1;
      disp_drop <= 0;
    end else begin
      if (disp_valid && u_disp.lat_ready) begin
        disp_sc   <= (disp_left == 1) ? 0 : disp_sc + 1;
        disp_left <= (disp_left == 1) ? $urandom_range(1, 8) : disp_left - 1;
        if (disp_drop != 0) disp_drops <= disp_drops + 1;
      end
      if (disp_abort) disp_drop <= $urandom_range(0, 3);
      else if (disp_valid && u_disp.lat_ready && disp_drop != 0) disp_drop <= disp_drop - 1;
      if (u_disp.load_valid != '0) disp_loads <= disp_loads + 1;
    end
  end

  tbr_fv_disp u_disp (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lat_valid(disp_valid),
      .i_lat(disp_lat),
      .i_lat_drop(NUM_CARRIERS'(disp_drop != 0)),
      .i_abort(NUM_CARRIERS'(disp_abort)),
      .i_load_ready(disp_ready),
      .i_bypass_ready(disp_bypass_ready),
      .i_refund_valid(disp_free),
      .i_refund(
      '{
          carrier: '0,
          slot: u_disp.u_disp.g_carrier[0].u_pool.slot_r - SLOT_W'(disp_held),
          used: '0
      }
      ),
      .i_slot_free(disp_free)
  );

  // OUTPUT STREAM
  // Records arrive in slot order, one symbol of 1 to 8 REs after another. An
  // abort is followed by 0 to 3 stale records on old slots, and a new record
  // comes no sooner than the second cycle after the pulse, as from tbr_llr.
  logic                        egr_valid;
  llr_rec_t                    egr_rec;
  logic     [NUM_CARRIERS-1:0] egr_abort;
  logic                        egr_abort_r = 1'b0;
  logic                        egr_ready;
  int                          egr_seq = 0;
  int                          egr_sc = 0;
  int                          egr_left = 1;
  int                          egr_in_flight = 0;
  int                          egr_stalls = 0;
  int                          egr_stale_left = 0;
  int                          egr_stale = 0;

  always @(negedge clk) begin
    egr_ready = ($urandom_range(2) == 0);
    egr_abort = ($urandom_range(2999) == 0) ? '1 : '0;
    egr_valid = rst_n && !egr_abort[0] && (egr_stale_left != 0 || !egr_abort_r) &&
        (egr_in_flight < 100) && ($urandom_range(1) == 0);
    egr_rec = '0;
    egr_rec.tag.stale = (egr_stale_left != 0);
    egr_rec.tag.slot = (egr_stale_left != 0) ? SLOT_W'($urandom) : SLOT_W'(egr_seq);
    egr_rec.tag.sc = SC_W'(egr_sc);
    egr_rec.tag.symbol = 4'd2;
    egr_rec.tag.last = (egr_left == 1);
    egr_rec.tag.layers = 3'd2;
    egr_rec.tag.qam = 4'd4;
    egr_rec.nbytes = LLR_CNT_W'(8);
    for (int b = 0; b < LLR_BYTES; b++) egr_rec.llr[b] = 8'($urandom_range(1, 255));
  end

  always @(posedge clk) begin
    egr_abort_r <= rst_n && egr_abort[0];
    if (!rst_n || egr_abort[0]) begin
      egr_seq <= 0;
      egr_sc <= 0;
      egr_left <= 1;
      egr_in_flight <= 0;
      egr_stale_left <= rst_n ? $urandom_range(0, 3) : 0;
    end else if (egr_stale_left != 0) begin
      egr_in_flight <= egr_in_flight - int'(u_egr.slot_free[0]);
      if (egr_valid) begin
        egr_stale_left <= egr_stale_left - 1;
        egr_stale <= egr_stale + 1;
      end
      if (u_egr.stalled_r) egr_stalls <= egr_stalls + 1;
    end else begin
      egr_in_flight <= egr_in_flight + int'(egr_valid) - int'(u_egr.slot_free[0]);
      if (egr_valid) begin
        egr_seq  <= egr_seq + 1;
        egr_sc   <= (egr_left == 1) ? 0 : egr_sc + 1;
        egr_left <= (egr_left == 1) ? $urandom_range(1, 8) : egr_left - 1;
      end
      if (u_egr.stalled_r) egr_stalls <= egr_stalls + 1;
    end
  end

  tbr_fv_egr u_egr (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_llr_valid(egr_valid),
      .i_llr      (egr_rec),
      .i_abort    (egr_abort),
      .i_m_tready (egr_ready)
  );

  // LIST MERGES
  // Keys come from a small range, so ties, equal records and evictions are common.
  logic [         1:0]             list_sel;
  logic                            list_clear;
  logic                            list_fin;
  logic                            list_write;
  logic                            list_leaves;
  logic                            list_drop;
  logic [METRIC_W-1:0]             list_parent_exact;
  logic [  LIST_W-1:0]             list_length;
  logic [  LIST_E-1:0][CAND_W-1:0] list_child;
  int                              list_evictions = 0;
  int                              list_heads = 0;

  // Heads are selected only where they are strictly least of their merge, as the search does,
  // so that every pass is checked.
  function automatic logic list_head_least(cand_t [LIST_AB-1:0] list, cand_t first,
                                           cand_t second, logic from_e);
    cand_t head;
    cand_t other[LIST_AB+1];
    head = from_e ? first : list[0];
    for (int k = 0; k < LIST_AB; k++) begin
      other[k] = (from_e || k > 0) ? list[k] : first;
    end
    other[LIST_AB] = second;
    if (head.absent) return 1'b0;
    foreach (other[k]) begin
      if (!other[k].absent && {other[k].approx, other[k].tie} <= {head.approx, head.tie}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    cand_t              rec;
    cand_t [LIST_E-1:0] e_new;
    logic  [       4:0] approx;
    logic  [       1:0] iter;
    list_sel = 2'($urandom);
    list_clear = ($urandom_range(39) == 0);
    for (int idx = 0; idx < LIST_E; idx++) begin
      e_new[idx] = u_list.u_list.s1_e_r[idx];
      e_new[idx].absent = e_new[idx].absent || u_list.u_list.s1_e_leaves_r;
    end
    if (!list_clear && list_sel != 2'd0 && !list_head_least(
        (list_sel == 2'd2) ? u_list.u_list.g_ab[1].s1_r : u_list.u_list.g_ab[0].s1_r,
        (list_sel == 2'd2) ? e_new[1] : e_new[0], (list_sel == 2'd2) ? e_new[3] : e_new[2],
        list_sel == 2'd3)) begin
      list_sel = 2'd0;
    end
    list_fin = ($urandom_range(29) == 0);
    list_write = ($urandom_range(4) != 0);
    list_leaves = ($urandom_range(3) == 0);
    list_drop = ($urandom_range(99) == 0);
    list_parent_exact = METRIC_W'($urandom_range(40));
    list_length = LIST_W'($urandom_range(1, LEAF_MAX));
    approx = 5'($urandom_range(12));
    iter = 2'($urandom);
    for (int idx = 0; idx < LIST_E; idx++) begin
      rec = '0;
      approx = approx + 5'($urandom_range(2));
      rec.absent = ($urandom_range(5) == 0) && idx >= 2;
      rec.approx = METRIC_W'(approx);
      rec.tie = TIE_W'({iter, 2'(idx)});
      rec.exact = METRIC_W'($urandom_range(7));
      rec.path = PATH_W'($urandom_range(3));
      rec.depth = DEPTH_W'($urandom_range(1));
      list_child[idx] = rec;
    end
    if (list_child[2][CAND_W-1]) list_child[3][CAND_W-1] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && u_list.u_list.u_fv_list.clean_r[3] &&
        !u_list.u_list.g_ab[0].s1_r[LIST_AB-1].absent &&
        !u_list.u_list.u_fv_list.a_src_r[3][LIST_AB+1].absent) begin
      list_evictions <= list_evictions + 1;
    end
    if (rst_n && !list_clear && list_sel != 2'd0) begin
      list_heads <= list_heads + 1;
    end
  end

  tbr_fv_list u_list (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s1_sel         (list_sel),
      .i_s1_clear       (list_clear),
      .i_s3_list        (list_length),
      .i_s3_fin         (list_fin),
      .i_s4_write       (list_write),
      .i_s4_leaves      (list_leaves),
      .i_s4_parent_exact(list_parent_exact),
      .i_s4_child       (list_child),
      .i_s4_drop        (list_drop)
  );

  // ENGINE
  // Jobs are small lattices with a positive diagonal, and one in 16 is loaded
  // stale. Loads are numbered as the harness requires, and the tracked job is
  // the fifth after each reset.
  logic                    srch_valid;
  search_t                 srch_job;
  logic [NUM_CARRIERS-1:0] srch_abort;
  logic                    srch_ready;
  int                      srch_pops = 0;
  int                      srch_tracked = 0;

  initial force u_srch.pick_r = SC_W'(5);

  always @(negedge clk) begin
    srch_ready = ($urandom_range(9) != 0);
    if (!srch_valid || srch_job.tag.sc != u_srch.loads_r || !rst_n) begin
      srch_valid = ($urandom_range(2) == 0);
      srch_job = '0;
      srch_job.tag.sc = u_srch.loads_r;
      srch_job.tag.stale = ($urandom_range(15) == 0);
      srch_job.tag.layers = LAYER_W'($urandom_range(1, MAX_LAYERS));
      srch_job.tag.qam = QAM_W'(2 * $urandom_range(1, MAX_QAM_BITS / 2));
      srch_job.tag.list = LIST_W'($urandom_range(1, LEAF_MAX));
      srch_job.cap = CAP_W'($urandom_range(1, 2));
      for (int k = 0; k < MAX_LAYERS; k++) begin
        srch_job.y_hat[k].re = LAT_W'($urandom_range(0, 1200)) - LAT_W'(600);
        srch_job.y_hat[k].im = LAT_W'($urandom_range(0, 1200)) - LAT_W'(600);
        srch_job.r_diag[k]   = LAT_W'($urandom_range(32, 200));
        for (int j = 0; j < MAX_LAYERS; j++) begin
          srch_job.r_off[k][j].re = LAT_W'($urandom_range(0, 100)) - LAT_W'(50);
          srch_job.r_off[k][j].im = LAT_W'($urandom_range(0, 100)) - LAT_W'(50);
        end
      end
    end
  end

  always @(negedge clk) begin
    srch_abort = (rst_n && $urandom_range(199) == 0) ? '1 : '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_srch.pop) srch_pops <= srch_pops + 1;
      if (u_srch.pop && u_srch.result.tag.sc == u_srch.pick_r) srch_tracked <= srch_tracked + 1;
    end
  end

  // The list checker skips a pass whose head is not least of its merge. Outside greedy
  // completion the engine must not select such a head, or the skip would hide a loss.
  always @(negedge clk) begin
    if (rst_n && u_srch.u_srch.ctl1_r.mode != 2'd1) begin
      a_srch_head_least :
      assert (u_srch.u_srch.u_list.u_fv_list.a_least && u_srch.u_srch.u_list.u_fv_list.b_least);
    end
  end

  tbr_fv_srch u_srch (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_abort       (srch_abort),
      .i_load_valid  (srch_valid),
      .i_search      (srch_job),
      .i_result_ready(srch_ready),
      .i_free_inc    ('0),
      .i_free_exact  ('0)
  );

  // EXPANSION
  // Any node and lattice, so increments saturate as well.
  cand_t                                        expand_node;
  logic        [   LAYER_W-1:0]                 expand_layers;
  logic        [     QAM_W-1:0]                 expand_qam;
  cplx_lat_t   [MAX_LAYERS-1:0]                 expand_y_hat;
  logic signed [MAX_LAYERS-1:0][     LAT_W-1:0] expand_r_diag;
  cplx_lat_t   [   UPPER_N-1:0]                 expand_r_upper;
  logic        [    ITER_W-1:0]                 expand_iter;

  always @(negedge clk) begin
    expand_node = cand_t'({8{$urandom}});
    expand_node.depth = DEPTH_W'($urandom_range(2 * MAX_LAYERS - 1));
    if ($urandom_range(1) == 0) expand_node.approx = METRIC_W'($urandom_range(1000));
    expand_layers = LAYER_W'($urandom_range(1, MAX_LAYERS));
    expand_qam = QAM_W'(2 * $urandom_range(1, MAX_QAM_BITS / 2));
    expand_y_hat = {MAX_LAYERS{$urandom}};
    expand_r_diag = {MAX_LAYERS{LAT_W'($urandom_range(1, 400))}};
    expand_r_upper = {UPPER_N{$urandom}};
    expand_iter = ITER_W'($urandom);
  end

  tbr_fv_expand u_expand (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_node  (expand_node),
      .i_layers(expand_layers),
      .i_qam   (expand_qam),
      .i_y_hat (expand_y_hat),
      .i_r_diag(expand_r_diag),
      .i_r_upper(expand_r_upper),
      .i_iter  (expand_iter)
  );

  // DISPATCH TO EGRESS
  // One symbol of 1 to 8 REs after another, completed in random order.
  logic                       flow_valid;
  lat_rec_t                   flow_lat;
  logic                       flow_abort;
  logic     [            2:0] flow_in_flight;
  logic     [NUM_ENGINES-1:0] flow_engine_free;
  logic                       flow_bypass_free;
  logic                       flow_done;
  logic     [            1:0] flow_done_pick;
  logic     [     USED_W-1:0] flow_done_used;
  logic                       flow_tready;
  int                         flow_sc = 0;
  int                         flow_left = 1;
  int                         flow_checked = 0;
  int                         flow_drops = 0;
  int                         flow_stale = 0;

  initial force u_flow.g_carrier[0].pick_r = 8'd3;

  always @(negedge clk) begin
    flow_abort = ($urandom_range(2999) == 0);
    flow_in_flight = 3'($urandom_range(0, 3));
    flow_engine_free = NUM_ENGINES'($urandom);
    flow_bypass_free = 1'($urandom);
    flow_done = ($urandom_range(2) == 0);
    flow_done_pick = 2'($urandom);
    flow_done_used = USED_W'($urandom_range(0, 8));
    flow_tready = ($urandom_range(3) != 0);
    if (!(flow_valid && !u_flow.lat_ready) || !rst_n) begin
      flow_valid = ($urandom_range(1) == 0);
      flow_lat = '0;
      flow_lat.job.desc.symbol = 4'd1;
      flow_lat.job.desc.layers = 3'd2;
      flow_lat.job.desc.qam = 4'd2;
      flow_lat.job.desc.list = 5'd2;
      flow_lat.job.desc.cap = 7'($urandom_range(1, 16));
      flow_lat.pos.sc = SC_W'(flow_sc);
      flow_lat.pos.last = (flow_left == 1);
      flow_lat.pos.erased = ($urandom_range(3) == 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flow_abort) begin
      flow_sc   <= 0;
      flow_left <= 1;
    end else begin
      if (flow_valid && u_flow.lat_ready) begin
        flow_sc   <= (flow_left == 1) ? 0 : flow_sc + 1;
        flow_left <= (flow_left == 1) ? $urandom_range(1, 8) : flow_left - 1;
      end
      if (u_flow.g_carrier[0].taken && u_flow.g_carrier[0].taken_r == u_flow.g_carrier[0].pick_r)
      begin
        flow_checked <= flow_checked + 1;
      end
      if (u_flow.lat_take[0] && u_flow.lat_drop[0]) flow_drops <= flow_drops + 1;
      if (u_flow.done && u_flow.llr.tag.stale) flow_stale <= flow_stale + 1;
    end
  end

  tbr_fv_flow u_flow (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_lat_valid  (flow_valid),
      .i_lat        (flow_lat),
      .i_abort      (NUM_CARRIERS'(flow_abort)),
      .i_in_flight  (flow_in_flight),
      .i_engine_free(flow_engine_free),
      .i_bypass_free(flow_bypass_free),
      .i_done       (flow_done),
      .i_done_pick  (flow_done_pick),
      .i_done_used  (flow_done_used),
      .i_m_tready   (flow_tready)
  );

  // END OF RUN
  // Each harness must have reached the case its property speaks about.
  initial begin
    wait (cycle == CYCLES);
    $display("fifo tracked pops %0d, queue tracked pops %0d, ingress pops %0d", fifo_pops,
             cmd_pops, ing_pops);
    $display("late grants %0d, slot reuses %0d, engine loads %0d, output stalls %0d", llr_grants,
             pool_reuse, disp_loads, egr_stalls);
    $display("saturated counter holds %0d, clears %0d", cmd_sat_holds, cmd_sat_clears);
    $display("ABORT writes %0d, followed pops %0d stale and %0d fresh, full record counts %0d",
             cmd_aborts, cmd_stale_takes + flight_stale_takes, cmd_fresh_takes + flight_fresh_takes,
             flight_full);
    $display("list evictions %0d, heads removed %0d, engine pops %0d, tracked engine pops %0d",
             list_evictions, list_heads, srch_pops, srch_tracked);
    $display("tracked egress pops %0d", flow_checked);
    $display("dispatch drops %0d, stale egress records %0d, flow drops %0d, stale flow records %0d",
             disp_drops, egr_stale, flow_drops, flow_stale);
    if (fifo_pops == 0 || cmd_pops == 0 || ing_pops == 0 || llr_grants == 0 || pool_reuse == 0 ||
        disp_loads == 0 || egr_stalls == 0 || cmd_sat_holds == 0 || cmd_sat_clears == 0 ||
        cmd_aborts == 0 || cmd_stale_takes == 0 || cmd_fresh_takes == 0 ||
        flight_stale_takes == 0 || flight_fresh_takes == 0 || flight_full == 0 ||
        list_evictions == 0 || list_heads == 0 || srch_pops == 0 || srch_tracked == 0 ||
        flow_checked == 0 || disp_drops == 0 || egr_stale == 0 || flow_drops == 0 ||
        flow_stale == 0) begin
      $display("TEST FAILED: a property was never exercised");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
