module tbr_tb;
  import tbr_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function chandle tbr_dpi_model_new(input int is_small);
  import "DPI-C" function void tbr_dpi_model_reset(input chandle m);
  import "DPI-C" function int tbr_dpi_model_apb_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int tbr_dpi_model_apb_read(
    input chandle m,
    input int addr,
    output int rdata
  );
  import "DPI-C" function void tbr_dpi_model_in_beat(
    input chandle m,
    input bit [255:0] tdata,
    input int tlast,
    input int tuser
  );
  import "DPI-C" function void tbr_dpi_model_clock(input chandle m);
  import "DPI-C" function int tbr_dpi_model_out_pop(
    input chandle m,
    input int carrier,
    output bit [255:0] tdata,
    output int tkeep,
    output int tlast,
    output int tuser
  );
  import "DPI-C" function int tbr_dpi_model_re_flags(
    input chandle m,
    input int carrier,
    input int index,
    output int sat,
    output int rank_first,
    output int cap_hit,
    output int last_byte_beat
  );

  // STIMULUS AND REGISTER HEADER
  import "DPI-C" function void tb_stim_seed(input longint seed);
  import "DPI-C" function void tb_stim_option(
    input string name,
    input real   value
  );
  import "DPI-C" function int tb_stim_packet(
    input int carrier,
    input int symbol,
    input int num_re,
    input int layers,
    input int rx,
    input int qam,
    input int group,
    input int irc,
    input int err,
    input int err_arg,
    input int no_tlast
  );
  import "DPI-C" function int tb_stim_junk(
    input int carrier,
    input int beats,
    input int tlast
  );
  import "DPI-C" function int tb_stim_header(
    input int carrier,
    input int symbol,
    input int tlast
  );
  import "DPI-C" function int tb_stim_clamp_packet(
    input int carrier,
    input int symbol,
    input int qam,
    input int group
  );
  import "DPI-C" function void tb_stim_corner_clear();
  import "DPI-C" function int tb_stim_corner_put(
    input int channel,
    input int index,
    input int column,
    input int antenna,
    input int imag,
    input int value
  );
  import "DPI-C" function int tb_stim_corner_aim(
    input int channel,
    input int index,
    input int column,
    input int imag,
    input int target
  );
  import "DPI-C" function int tb_stim_corner_packet(
    input int carrier,
    input int symbol,
    input int num_re,
    input int layers,
    input int rx,
    input int qam,
    input int group,
    input int irc
  );
  import "DPI-C" function int tb_stim_random(input int range);
  import "DPI-C" function int tb_timing_random(input int range);
  import "DPI-C" function void tb_timing_seed(input longint seed);
  import "DPI-C" function int tb_src_pending();
  import "DPI-C" function int tb_src_pop(
    output bit [255:0] data,
    output int last,
    output int user,
    output int carrier,
    output int res
  );
  import "DPI-C" function void tb_src_clear();
  import "DPI-C" function int tb_reg_addr(
    input string name,
    input int c
  );
  import "DPI-C" function int tb_reg_desc0(
    input int symbol,
    input int first_sc,
    input int num_re
  );
  import "DPI-C" function int tb_reg_desc1(
    input int layers,
    input int rx,
    input int qam,
    input int group,
    input int list,
    input int llr_shift,
    input int irc
  );
  import "DPI-C" function int tb_reg_desc2(input int cap);
  import "DPI-C" function int tb_reg_irq_bit(
    input int c,
    input int cause
  );
  import "DPI-C" function int tb_reg_id_value();

  localparam bit SMALL = BUILD_ID == 1;
  localparam int CARRIERS = NUM_CARRIERS;
  localparam int PREADY_WAIT_MAX = 16;
  localparam int LATENCY_TARGET = 1024;
  localparam real LINE_RATE = SMALL ? 0.25 : 0.5;  // REs a cycle

  // Packet errors, as in the stimulus generator
  localparam int ERR_NONE = 0;
  localparam int ERR_TRUNCATE = 1;
  localparam int ERR_OVERLONG = 2;
  localparam int ERR_NO_TLAST = 3;
  localparam int ERR_BAD_INDEX = 4;
  localparam int ERR_BAD_KIND = 5;
  localparam int ERR_NO_HEADER = 6;

  typedef struct {
    int symbol;
    int first_sc;
    int num_re;
    int layers;
    int rx;
    int qam;
    int group;
    int list;
    int cap;
    int irc;
    int llr_shift;
  } desc_s;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  keep;
    bit         last;
    bit [22:0]  user;
    bit         marker;
    int         pos;
  } beat_s;

  // CLOCK, RESET AND DUT
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  s_tvalid;
  logic                  s_tready;
  logic [    AXIS_W-1:0] s_tdata;
  logic                  s_tlast;
  logic [ IN_USER_W-1:0] s_tuser;
  logic                  m_tvalid;
  logic                  m_tready;
  logic [    AXIS_W-1:0] m_tdata;
  logic [AXIS_BYTES-1:0] m_tkeep;
  logic                  m_tlast;
  logic [ CAR_IDX_W-1:0] m_tid;
  logic [OUT_USER_W-1:0] m_tuser;
  logic                  irq;

  always #5 clk = ~clk;

  tbr_top dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pstrb   (pstrb),
      .i_pprot   (pprot),
      .o_prdata  (prdata),
      .o_pready  (pready),
      .o_pslverr (pslverr),
      .i_s_tvalid(s_tvalid),
      .o_s_tready(s_tready),
      .i_s_tdata (s_tdata),
      .i_s_tlast (s_tlast),
      .i_s_tuser (s_tuser),
      .o_m_tvalid(m_tvalid),
      .i_m_tready(m_tready),
      .o_m_tdata (m_tdata),
      .o_m_tkeep (m_tkeep),
      .o_m_tlast (m_tlast),
      .o_m_tid   (m_tid),
      .o_m_tuser (m_tuser),
      .o_irq     (irq)
  );

  // TESTBENCH STATE
  chandle model;
  string test_name;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles = 400_000;
  string phase = "start";
  bit trace = 1'b0;
  bit in_reset = 1'b1;

  // APB driver to monitor
  int apb_mask = -1;
  int apb_wait = 0;
  int apb_last_rdata;
  bit apb_last_slverr;
  longint apb_done_count = 0;
  int reset_request = 8;
  bit apb_may_wait = 1'b0;  // the access on the bus is a PUSH write with a strobe
  int abort_wait_max = 0;  // longest wait of an ABORT write in the test, resets included
  int abort_done_count = 0;  // ABORT writes completed in the test

  // Source
  int src_rate = 100;  // percent of cycles a ready beat is offered
  real src_beat_rate = 0.0;  // beats a cycle when pacing, 0 for none
  real src_re_rate = 0.0;  // REs a cycle when pacing by RE, 0 for none
  real src_tokens = 0.0;
  bit src_enable = 1'b1;
  bit src_have = 1'b0;
  bit [255:0] src_data;
  int src_last;
  int src_user;
  int src_carrier;
  int src_res;
  longint src_stall_cycles = 0;  // offered and not accepted
  longint src_ready_low_cycles = 0;  // TREADY low while measuring
  bit src_measure = 1'b0;
  int hdr_seen[CARRIERS];
  longint src_popped = 0;  // beats taken from the stimulus queue
  longint s_accepted = 0;  // input beats accepted since power-up

  // Close-out stalls. While closeout_watch is set, send marks the last beat
  // of every truncated packet, and the monitor times the TREADY-low stretch
  // that follows its acceptance.
  typedef struct {
    int carrier;
    longint beat;  // stimulus queue index of the packet's last beat
    int missing;
    int re_bytes;
    longint start;  // cycle the last beat was accepted
    longint stall;
    int ahead;  // REs of the carrier in output order up to the last beat
    int other_in;  // REs of the other carrier by then
    int other_beats;  // other carrier's beats during the stall
    int sink_low;  // stall cycles with the output TREADY low
  } closeout_s;
  bit closeout_watch = 1'b0;
  closeout_s closeout_armed[$];
  closeout_s closeout_seen[$];
  closeout_s closeout_now;
  bit closeout_timing = 1'b0;
  bit src_closes = 1'b0;  // the source beat ends an armed packet
  int closeout_erased[CARRIERS];  // REs erased by the close-outs timed since reset
  closeout_s src_closeout;

  // Sink
  int sink_rate = 100;
  int sink_period = 0;  // long stall stretches, 0 for none
  int sink_stretch = 0;
  bit sink_hold = 1'b0;  // force TREADY low

  // Scoreboard
  beat_s expected[CARRIERS][$];
  int model_pos[CARRIERS];
  bit out_open[CARRIERS];
  int out_symbol[CARRIERS];
  bit aborted[CARRIERS];
  longint out_cycle[CARRIERS][$];  // acceptance cycle by model position
  longint in_cycle[CARRIERS][$];  // acceptance cycle of each input RE
  int out_beats[CARRIERS];
  int packet_bytes[CARRIERS];
  int packet_sizes[CARRIERS][$];
  bit record_beats = 1'b0;
  beat_s recorded[CARRIERS][$];
  longint last_progress = 0;
  longint out_bytes = 0;
  int abort_beats[CARRIERS];
  int cut_beats[CARRIERS];
  bit abort_offered[CARRIERS];  // carrier's beat on the bus as ABORT was written
  beat_s abort_offered_beat[CARRIERS];
  bit abort_exact = 1'b0;  // an ABORT cuts every owed beat but the one held on the bus
  bit re_count_check = 1'b1;  // cleared by tests that clear counters

  // tbr_llr figures, kept by tbr_llr_watch
  longint llr_takes = 0;
  longint llr_stale = 0;
  longint llr_records[CARRIERS];  // LLR records that left tbr_llr
  int llr_waiting[CARRIERS];  // records offered and not taken in this cycle
  int llr_offering = 0;  // engines offering a result in this cycle
  int llr_busy_max = 0;  // most engines offering a result in one cycle
  longint llr_busy_cycles = 0;  // half the engines or more offering
  longint llr_mixed_cycles = 0;  // the bypass and an engine offering together
  longint llr_backlog_cycles = 0;  // a record left waiting from the cycle before
  longint llr_backlog_takes = 0;
  int llr_wait_max = 0;  // cycles one record waited to be taken

  // Held output beat, for the stability rule
  bit m_held = 1'b0;
  bit [255:0] m_held_data;
  bit [31:0] m_held_keep;
  bit m_held_last;
  bit m_held_tid;
  bit [22:0] m_held_user;

  // REPORTING
  function automatic void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR %0d: %s", cycle, msg);
    if (errors == 30) begin
      $display("TEST FAILED %s: too many errors", test_name);
      $finish;
    end
  endfunction

  function automatic string beat_text(beat_s b);
    return $sformatf(
        "keep=%08x last=%0d user=%06x (sym %0d sc %0d byte %0d abort %0d) data=%064x",
        b.keep,
        b.last,
        b.user,
        b.user[3:0],
        b.user[15:4],
        b.user[21:16],
        b.user[22],
        b.data
    );
  endfunction

  // SCOREBOARD
  function automatic bit beats_equal(beat_s a, beat_s b);
    bit [255:0] mask = '0;
    for (int k = 0; k < 32; k++) if (b.keep[k]) mask[8*k+:8] = 8'hFF;
    return a.keep == b.keep && a.last == b.last && a.user == b.user &&
        (a.data & mask) == (b.data & mask);
  endfunction

  function automatic void match(int c, beat_s b);
    int pos = expected[c][0].pos;
    void'(expected[c].pop_front());
    out_cycle[c][pos] = cycle;
  endfunction

  // Drops the beats ahead of carrier c's first abort marker, and the marker.
  function automatic void cut_at_marker(int c);
    while (expected[c].size() > 0) begin
      bit marker = expected[c][0].marker;
      void'(expected[c].pop_front());
      if (marker) break;
      cut_beats[c]++;
    end
  endfunction

  // Cuts the beats that carrier c owes as its ABORT write completes, ahead of
  // the marker that the model queues at the end of the cycle. A beat held on
  // the bus keeps its place, and earlier markers stay, so that at most one
  // abort beat closes the packet.
  function automatic void cut_owed(int c, bit held);
    beat_s kept[$];
    bit keep_next = held;
    foreach (expected[c][k]) begin
      if (expected[c][k].marker) kept.push_back(expected[c][k]);
      else if (keep_next) begin
        kept.push_back(expected[c][k]);
        keep_next = 1'b0;
      end else cut_beats[c]++;
    end
    expected[c] = kept;
  endfunction

  function automatic bit has_marker(int c);
    foreach (expected[c][k]) if (expected[c][k].marker) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_out_beat(beat_s b, int c);
    bit done = 1'b0;
    if (c >= CARRIERS) begin
      error($sformatf("output beat with TID %0d, carrier not built", c));
      return;
    end
    if (record_beats) recorded[c].push_back(b);
    if (trace) $display("%0d out c%0d %s", cycle, c, beat_text(b));

    // Independent checks of the format
    for (int k = 1; k < 32; k++)
    if (b.keep[k] && !b.keep[k-1])
      error($sformatf("carrier %0d TKEEP not low bytes: %08x", c, b.keep));

    while (!done) begin
      done = 1'b1;
      if (has_marker(c)) begin
        if (b.user[22]) begin
          // Abort beat of the hardware: closes an open packet only
          if (!out_open[c]) error($sformatf("carrier %0d abort beat with no open packet", c));
          if (b.keep != 0 || b.data != 0 || !b.last || b.user != (23'h400000 | 23'(out_symbol[c])))
            error($sformatf("carrier %0d malformed abort beat: %s", c, beat_text(b)));
          cut_at_marker(c);
          abort_beats[c]++;
        end else if (!expected[c][0].marker && beats_equal(b, expected[c][0])) begin
          match(c, b);
        end else if (!out_open[c]) begin
          // The prefix ended at a packet boundary
          cut_at_marker(c);
          done = 1'b0;
        end else begin
          error($sformatf(
                "carrier %0d after abort, beat not in the expected prefix\n  seen     %s\n  expected %s",
                c,
                beat_text(
                    b
                ),
                expected[c][0].marker ? "abort beat" : beat_text(
                    expected[c][0]
                )
                ));
          void'(expected[c].pop_front());
        end
      end else if (expected[c].size() == 0) begin
        error($sformatf("carrier %0d unexpected beat %s", c, beat_text(b)));
      end else if (!beats_equal(b, expected[c][0])) begin
        error($sformatf(
              "carrier %0d beat %0d mismatch\n  seen     %s\n  expected %s",
              c,
              expected[c][0].pos,
              beat_text(
                  b
              ),
              beat_text(
                  expected[c][0]
              )
              ));
        void'(expected[c].pop_front());
      end else begin
        match(c, b);
      end
    end

    out_open[c]   = !b.last;
    out_symbol[c] = int'(b.user[3:0]);
    packet_bytes[c] += $countones(b.keep);
    if (b.last) begin
      packet_sizes[c].push_back(packet_bytes[c]);
      packet_bytes[c] = 0;
    end
    out_beats[c]++;
    out_bytes += $countones(b.keep);
    last_progress = cycle;
  endfunction

  function automatic void pop_model();
    for (int c = 0; c < CARRIERS; c++) begin
      bit [255:0] data;
      int keep, last, user;
      while (tbr_dpi_model_out_pop(
          model, c, data, keep, last, user
      ) != 0) begin
        beat_s b;
        b.data = data;
        b.keep = keep;
        b.last = last[0];
        b.user = user[22:0];
        b.marker = user[22];
        b.pos = model_pos[c]++;
        expected[c].push_back(b);
        out_cycle[c].push_back(-1);
      end
    end
  endfunction

  function automatic void scoreboard_reset();
    for (int c = 0; c < CARRIERS; c++) begin
      expected[c].delete();
      out_cycle[c].delete();
      in_cycle[c].delete();
      model_pos[c] = 0;
      out_open[c] = 1'b0;
      aborted[c] = 1'b0;
      packet_bytes[c] = 0;
      packet_sizes[c].delete();
      out_beats[c] = 0;
      hdr_seen[c] = 0;
      abort_beats[c] = 0;
      cut_beats[c] = 0;
    end
  endfunction

  function automatic int pending_beats();
    int n = 0;
    for (int c = 0; c < CARRIERS; c++) foreach (expected[c][k]) if (!expected[c][k].marker) n++;
    return n;
  endfunction

  // Register reads compared with the model, except fields whose timing the
  // transaction-level model cannot know
  function automatic int timing_free_mask(int addr);
    if (addr == tb_reg_addr("ABORT", 0)) return 0;
    if (addr == tb_reg_addr("IRQ_STATUS", 0)) return tb_reg_irq_bit(0, 0) | tb_reg_irq_bit(1, 0);
    if (addr == tb_reg_addr("CNT_BLOCK", 0)) return 0;
    for (int c = 0; c < 2; c++)
    if (addr == tb_reg_addr(
            "CNT_FRAMING", c
        ) || addr == tb_reg_addr(
            "CNT_SAT", c
        ) || addr == tb_reg_addr(
            "CNT_RANK", c
        ) || addr == tb_reg_addr(
            "CNT_CAP", c
        ))
      return 0;
    return -1;
  endfunction

  function automatic bit is_push_addr(int addr);
    for (int c = 0; c < 2; c++) if (addr == tb_reg_addr("PUSH", c)) return 1'b1;
    return 1'b0;
  endfunction

  // Only a PUSH write with a strobe may hold PREADY low
  function automatic bit may_wait();
    return psel && pwrite && pstrb != 0 && is_push_addr(int'(paddr));
  endfunction

  // MONITOR, MODEL CALLS AND DRIVERS
  always @(posedge clk) begin
    bit apb_done, apb_abort, s_accept, m_accept;
    bit releasing;
    int rdata, slverr;
    cycle++;

    if (cycle > max_cycles) begin
      error($sformatf(
            "watchdog: %0d cycles in phase '%s', %0d source beats left, %0d beats expected",
            cycle,
            phase,
            tb_src_pending() + int'(src_have),
            pending_beats()
            ));
      $display("TEST FAILED %s", test_name);
      $finish;
    end

    releasing = reset_request == 0;
    rst_n <= releasing;
    if (reset_request > 0) reset_request--;

    if (!rst_n) begin
      // Outputs must be low in every reset cycle. The first cycle after
      // power-up is left out, because no edge has yet sampled the reset.
      if ((s_tready || pready || m_tvalid || irq) && cycle > 1)
        error($sformatf(
              "in reset: TREADY %0d PREADY %0d TVALID %0d IRQ %0d", s_tready, pready, m_tvalid, irq
              ));
      if (!in_reset) begin
        tbr_dpi_model_reset(model);
        scoreboard_reset();
      end
      in_reset = 1'b1;
      m_held = 1'b0;
      closeout_timing = 1'b0;
      foreach (closeout_erased[c]) closeout_erased[c] = 0;
      apb_wait = 0;
      apb_may_wait = 1'b0;
      tbr_dpi_model_clock(model);
      // The source offers a beat in the first cycle after reset
      if (releasing && !src_have && src_enable && tb_src_pending() > 0) src_take();
      s_tvalid <= src_have && src_enable && releasing;
      s_tdata  <= src_data;
      s_tlast  <= src_last[0];
      s_tuser  <= src_user[IN_USER_W-1:0];
      m_tready <= 1'b0;
    end else begin
      in_reset  = 1'b0;
      apb_done  = psel && penable && pready;
      apb_abort = apb_done && pwrite && int'(paddr) == tb_reg_addr("ABORT", 0);
      s_accept  = s_tvalid && s_tready;
      m_accept  = m_tvalid && m_tready;

      // APB protocol. A wait is reported once, in its first cycle, and its
      // length as the access completes.
      if (psel && penable && !pready) begin
        apb_wait++;
        if (pwrite && int'(paddr) == tb_reg_addr("ABORT", 0) && apb_wait > abort_wait_max)
          abort_wait_max = apb_wait;
        if (may_wait()) begin
          if (apb_wait == PREADY_WAIT_MAX + 1)
            error($sformatf("PREADY low for more than %0d cycles", PREADY_WAIT_MAX));
        end else if (apb_wait == 1)
          error($sformatf(
                "%s %03x data %08x PSTRB %04b held PREADY low in its first access-phase cycle",
                pwrite ? "write" : "read",
                paddr,
                pwdata,
                pstrb
                ));
      end else begin
        if (apb_done && apb_wait > 0 && !may_wait())
          $display("%0d %s %03x completed after a wait of %0d cycles", cycle,
                   pwrite ? "write" : "read", paddr, apb_wait);
        apb_wait = 0;
      end

      // Output stream
      if (m_held && !(m_tvalid && m_tdata == m_held_data && m_tkeep == m_held_keep &&
                      m_tlast == m_held_last && m_tid == m_held_tid && m_tuser == m_held_user))
        error("output beat changed or withdrawn under backpressure");
      m_held = m_tvalid && !m_tready;
      m_held_data = m_tdata;
      m_held_keep = m_tkeep;
      m_held_last = m_tlast;
      m_held_tid = m_tid;
      m_held_user = m_tuser;
      if (m_accept) begin
        beat_s b;
        b.data = m_tdata;
        b.keep = m_tkeep;
        b.last = m_tlast;
        b.user = m_tuser;
        b.marker = 1'b0;
        b.pos = 0;
        check_out_beat(b, int'(m_tid));
      end

      if (trace && apb_done)
        $display("%0d apb %s %03x %08x strb %04b", cycle, pwrite ? "write" : "read", paddr,
                 pwrite ? pwdata : prdata, pstrb);

      // Model calls in the order of the specification
      if (apb_abort) begin
        pop_model();
        slverr = tbr_dpi_model_apb_write(model, int'(paddr), int'(pwdata), int'(pstrb));
        if (slverr != int'(pslverr))
          error($sformatf("ABORT write PSLVERR %0d, model %0d", pslverr, slverr));
        abort_done_count++;
        for (int c = 0; c < CARRIERS; c++)
          if (pwdata[c] && pstrb[0]) begin
            aborted[c] = 1'b1;
            if (abort_exact) cut_owed(c, m_tvalid && !m_tready && int'(m_tid) == c);
          end
        for (int c = 0; c < CARRIERS; c++) begin
          abort_offered[c] = m_tvalid && int'(m_tid) == c;
          abort_offered_beat[c].data = m_tdata;
          abort_offered_beat[c].keep = m_tkeep;
          abort_offered_beat[c].last = m_tlast;
          abort_offered_beat[c].user = m_tuser;
        end
        apb_last_rdata  = 0;
        apb_last_slverr = pslverr;
        apb_done_count++;
      end
      // Close-out stall, from the cycle after the packet's last beat
      if (closeout_timing) begin
        if (!s_tready) begin
          closeout_now.stall++;
          if (!m_tready) closeout_now.sink_low++;
          if (m_accept && int'(m_tid) != closeout_now.carrier) closeout_now.other_beats++;
        end else begin
          closeout_seen.push_back(closeout_now);
          closeout_timing = 1'b0;
        end
      end

      // A read returns the registers as they were before the beat of its
      // own cycle, so the model is read first
      if (apb_done && !pwrite) begin
        slverr = tbr_dpi_model_apb_read(model, int'(paddr), rdata);
        if (slverr != int'(pslverr))
          error($sformatf("read %03x PSLVERR %0d, model %0d", paddr, pslverr, slverr));
        if ((int'(prdata) & apb_mask) != (rdata & apb_mask))
          error($sformatf("read %03x: %08x, model %08x (mask %08x)", paddr, prdata, rdata, apb_mask));
      end

      if (s_accept) begin
        s_accepted++;
        if (trace)
          $display(
              "%0d in  kind %0d last %0d word0 %08x", cycle, s_tuser[1:0], s_tlast, s_tdata[31:0]
          );
        tbr_dpi_model_in_beat(model, s_tdata, int'(s_tlast), int'(s_tuser));
        if (s_tuser[1:0] == 2'd0 && int'(s_tdata[0]) < CARRIERS) hdr_seen[int'(s_tdata[0])]++;
        if (src_res > 0 && src_carrier < CARRIERS)
          for (int k = 0; k < src_res; k++) in_cycle[src_carrier].push_back(cycle);
        // Output order counts the REs erased before, so only timed
        // close-outs may come ahead of one
        if (src_closes) begin
          automatic int c = src_closeout.carrier;
          automatic int other = CARRIERS - 1 - c;
          closeout_now = src_closeout;
          closeout_now.start = cycle;
          closeout_now.ahead = in_cycle[c].size() + closeout_erased[c];
          closeout_now.other_in = in_cycle[other].size() + closeout_erased[other];
          closeout_erased[c] += src_closeout.missing;
          closeout_timing = 1'b1;
          src_closes = 1'b0;
        end
        src_have = 1'b0;
      end
      if (apb_done && !apb_abort) begin
        if (pwrite) begin
          slverr = tbr_dpi_model_apb_write(model, int'(paddr), int'(pwdata), int'(pstrb));
          if (slverr != int'(pslverr))
            error($sformatf("write %03x PSLVERR %0d, model %0d", paddr, pslverr, slverr));
        end
        apb_last_rdata  = int'(prdata);
        apb_last_slverr = pslverr;
        apb_done_count++;
      end
      tbr_dpi_model_clock(model);
      pop_model();
      apb_may_wait = may_wait();

      // Source, next cycle
      if (src_measure && !s_tready) src_ready_low_cycles++;
      if (s_tvalid && !s_tready) src_stall_cycles++;
      if (src_beat_rate > 0.0 && src_tokens < 4.0) src_tokens += src_beat_rate;
      if (src_re_rate > 0.0 && src_tokens < 4.0) src_tokens += src_re_rate;
      if (!src_have && src_enable && tb_src_pending() > 0 &&
          (src_beat_rate > 0.0 || src_re_rate > 0.0 ? src_tokens >= 1.0 : tb_timing_random(
              100
          ) < src_rate)) begin
        src_take();
        // Header beats are free, so the paced rate counts REs only. Paced by
        // RE, channel and covariance beats are free as well.
        if (src_beat_rate > 0.0 && src_user[1:0] != 0) src_tokens -= 1.0;
        if (src_re_rate > 0.0) src_tokens -= real'(src_res);
      end
      s_tvalid <= src_have;
      s_tdata  <= src_data;
      s_tlast  <= src_last[0];
      s_tuser  <= src_user[IN_USER_W-1:0];

      // Sink, next cycle
      if (sink_hold) m_tready <= 1'b0;
      else if (sink_period > 0 && (cycle % longint'(sink_period)) < longint'(sink_stretch))
        m_tready <= 1'b0;
      else m_tready <= tb_timing_random(100) < sink_rate;
    end
  end

  // ENGINE MONITOR
  // While engine_measure is set, every cycle records the engines that are
  // ready and not loaded, and every RE's entry into tbr_disp and its load.
  // The RE ports of tbr_disp carry one RE per record, and REs of one carrier
  // leave in the order they came.
  logic [NUM_ENGINES-1:0] result_wait;
  bit engine_measure = 1'b0;
  int engine_idle[$];  // ready engines left unloaded, by measured cycle
  int disp_enter[CARRIERS][$];
  int disp_span_enter[$];
  int disp_span_leave[$];
  longint result_wait_passes = 0;
  int slots_held[CARRIERS];  // loaded or bypassed, less the slots tbr_egr freed
  int slots_held_max[CARRIERS];
  bit window_full[$];  // a carrier held every reorder slot but one, by measured cycle
  bit engine_loaded[$];  // an engine was loaded, by measured cycle

  // An engine netlist has no such net, so the figure reads zero there
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_probe
`ifdef TBR_GATE_TBR_SRCH
    assign result_wait[e] = 1'b0;
`else
    assign result_wait[e] = dut.g_engine[e].u_srch.result_wait;
`endif
  end

  function automatic void disp_leave(int c, int now);
    if (c >= CARRIERS || disp_enter[c].size() == 0) begin
      error($sformatf("carrier %0d RE left tbr_disp without entering it", c));
      return;
    end
    disp_span_enter.push_back(disp_enter[c].pop_front());
    disp_span_leave.push_back(now);
    slots_held[c]++;
  endfunction

  always @(posedge clk) begin
    int now;
    bit full;
    if (rst_n && engine_measure) begin
      now  = engine_idle.size();
      full = 1'b0;
      for (int c = 0; c < CARRIERS; c++) begin
        if (dut.slot_free[c]) slots_held[c]--;
        if (slots_held[c] > slots_held_max[c]) slots_held_max[c] = slots_held[c];
        if (slots_held[c] >= REORDER_DEPTH - 1) full = 1'b1;
      end
      window_full.push_back(full);
      engine_loaded.push_back(dut.load_valid != '0);
      engine_idle.push_back($countones(dut.load_ready & ~dut.load_valid));
      result_wait_passes += longint'($countones(result_wait));
      if (dut.lat_valid && dut.lat_ready) begin
        if (int'(dut.lat.job.carrier) < CARRIERS)
          disp_enter[int'(dut.lat.job.carrier)].push_back(now);
        else error("RE record of a carrier not built");
      end
      if (dut.load_valid != '0) disp_leave(int'(dut.search.tag.carrier), now);
      if (dut.bypass_valid && dut.bypass_ready) disp_leave(int'(dut.bypass.carrier), now);
    end
  end

  function automatic void engine_monitor_clear();
    engine_idle.delete();
    disp_span_enter.delete();
    disp_span_leave.delete();
    window_full.delete();
    engine_loaded.delete();
    for (int c = 0; c < CARRIERS; c++) begin
      disp_enter[c].delete();
      slots_held[c] = 0;
      slots_held_max[c] = 0;
    end
    result_wait_passes = 0;
  endfunction

  // An RE waits from the cycle in which the fastest RE of the run would have
  // been loaded until its own load. Slots lost are the ready engines left
  // unloaded in cycles where at least one RE waits.
  function automatic void engine_report(string label);
    int cycles = engine_idle.size();
    int fastest = -1, worst = 0, waiting = 0, wait_cycles = 0, wait_full = 0, held_max = 0;
    longint lost = 0, lost_unloaded = 0, idle_total = 0, extra_total = 0;
    int delta[] = new[cycles + 1];
    foreach (delta[k]) delta[k] = 0;
    foreach (disp_span_enter[k])
    if (fastest < 0 || disp_span_leave[k] - disp_span_enter[k] < fastest)
      fastest = disp_span_leave[k] - disp_span_enter[k];
    foreach (disp_span_enter[k]) begin
      int start = disp_span_enter[k] + fastest;
      int extra = disp_span_leave[k] - start;
      if (extra > worst) worst = extra;
      extra_total += longint'(extra);
      if (extra > 0) begin
        delta[start]++;
        delta[disp_span_leave[k]]--;
      end
    end
    for (int t = 0; t < cycles; t++) begin
      waiting += delta[t];
      idle_total += longint'(engine_idle[t]);
      if (waiting > 0) begin
        wait_cycles++;
        lost += longint'(engine_idle[t]);
        if (window_full[t]) wait_full++;
        if (!engine_loaded[t]) lost_unloaded += longint'(engine_idle[t]);
      end
    end
    for (int c = 0; c < CARRIERS; c++)
    if (disp_enter[c].size() != 0)
      error($sformatf("carrier %0d: %0d REs never left tbr_disp", c, disp_enter[c].size()));
    $display(
        "MEASURED %s: %0d REs through tbr_disp, fastest %0d cycles, wait beyond it worst %0d mean %.2f cycles",
        label, disp_span_enter.size(), fastest, worst,
        real'(extra_total) / real'(disp_span_enter.size() > 0 ? disp_span_enter.size() : 1));
    $display(
        "MEASURED %s: %0d engine slots lost in %0d cycles with an RE waiting, %0d idle engine slots in %0d cycles",
        label, lost, wait_cycles, idle_total, cycles);
    $display("MEASURED %s: %0d of the lost slots in cycles that loaded no engine", label,
             lost_unloaded);
    $display("MEASURED %s: %0d thread passes waited on a full result buffer", label,
             result_wait_passes);
    for (int c = 0; c < CARRIERS; c++)
    if (slots_held_max[c] > held_max) held_max = slots_held_max[c];
    $display(
        "MEASURED %s: at most %0d reorder slots held, %0d waiting cycles with %0d or more held",
        label, held_max, wait_full, REORDER_DEPTH - 1);
  endfunction

  // APB DRIVER
  // Tasks start and end one time unit after a rising edge, so that their
  // blocking assignments never race the edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) tick();
  endtask

  task automatic apb_access(input bit write, input int addr, input int data, input bit [3:0] strb,
                            input int mask, output int rdata, output bit slverr);
    longint start = apb_done_count;
    phase = $sformatf("APB access to %03x", addr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[APB_ADDR_W-1:0];
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'(tb_timing_random(8));
    apb_mask = mask;
    tick();
    penable = 1'b1;
    do tick(); while (apb_done_count == start && !in_reset);
    rdata = apb_last_rdata;
    slverr = apb_last_slverr;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input int addr, input int data, input bit [3:0] strb = 4'hF);
    int rdata;
    bit slverr;
    apb_access(1'b1, addr, data, strb, -1, rdata, slverr);
  endtask

  task automatic apb_read(input int addr, output int data);
    bit slverr;
    apb_access(1'b0, addr, 0, 4'h0, timing_free_mask(addr), data, slverr);
  endtask

  task automatic apb_read_mask(input int addr, input int mask, output int data);
    bit slverr;
    apb_access(1'b0, addr, 0, 4'h0, mask, data, slverr);
  endtask

  // Holds reset for the given cycles and returns in the first cycle after it
  task automatic reset_dut(input int cycles);
    reset_request = cycles;
    tick();
    while (!rst_n || reset_request > 0) tick();
  endtask

  // DESCRIPTORS AND PACKETS
  function automatic desc_s make_desc(int symbol, int num_re, int layers, int rx, int qam,
                                      int group);
    desc_s d;
    d.symbol = symbol;
    d.first_sc = 0;
    d.num_re = num_re;
    d.layers = layers;
    d.rx = rx;
    d.qam = qam;
    d.group = group;
    d.list = SMALL ? 8 : 16;
    d.cap = 32;
    d.irc = 0;
    d.llr_shift = 2;
    return d;
  endfunction

  function automatic desc_s random_desc(int symbol, int max_re);
    desc_s d;
    int qams[5] = '{2, 4, 6, 8, 10};
    int groups;
    d.symbol = symbol;
    d.layers = 1 + tb_stim_random(MAX_LAYERS);
    d.rx = d.layers < 2 ? 2 + tb_stim_random(3) : d.layers + tb_stim_random(5 - d.layers);
    d.qam = qams[tb_stim_random(MAX_QAM_BITS/2)];
    d.group = 1 + tb_stim_random(MAX_GROUP);
    groups = 1 + tb_stim_random((max_re + d.group - 1) / d.group);
    d.num_re = d.group * groups;
    d.first_sc = tb_stim_random(MAX_SC - d.num_re + 1);
    d.list = 1 + tb_stim_random(LEAF_MAX);
    d.cap = tb_stim_random(4) == 0 ? 1 + tb_stim_random(MAX_CAP) : 32;
    d.irc = tb_stim_random(2);
    d.llr_shift = tb_stim_random(8);
    return d;
  endfunction

  task automatic staging_write(input int c, input desc_s d);
    apb_write(tb_reg_addr("DESC0", c), tb_reg_desc0(d.symbol, d.first_sc, d.num_re));
    apb_write(tb_reg_addr("DESC1", c), tb_reg_desc1(
              d.layers, d.rx, d.qam, d.group, d.list, d.llr_shift, d.irc));
    apb_write(tb_reg_addr("DESC2", c), tb_reg_desc2(d.cap));
  endtask

  task automatic push(input int c, input desc_s d, output int status);
    staging_write(c, d);
    apb_write(tb_reg_addr("PUSH", c), 1);
    apb_read(tb_reg_addr("PUSH_STATUS", c), status);
  endtask

  task automatic push_ok(input int c, input desc_s d);
    int status;
    push(c, d, status);
    if (status != 0)
      error($sformatf("carrier %0d push of symbol %0d rejected with code %0d", c, d.symbol, status
            ));
  endtask

  task automatic send(input int c, input desc_s d, input int err = ERR_NONE, input int arg = 0,
                      input int no_tlast = 0);
    longint next_beat = src_popped + longint'(tb_src_pending());
    int beats = tb_stim_packet(
        c, d.symbol, d.num_re, d.layers, d.rx, d.qam, d.group, d.irc, err, arg, no_tlast
    );
    int group_beats = (d.group + 1) / 2;
    int sent = (arg / group_beats) * d.group + 2 * (arg % group_beats);
    if (closeout_watch && err == ERR_TRUNCATE && no_tlast == 0 && sent < d.num_re) begin
      closeout_s armed;
      armed = '{default: 0};
      armed.carrier = c;
      armed.beat = next_beat + longint'(beats) - 1;
      armed.missing = d.num_re - sent;
      armed.re_bytes = d.layers * d.qam;
      closeout_armed.push_back(armed);
    end
  endtask

  // Takes the next stimulus beat and notes whether it ends an armed packet
  function automatic void src_take();
    void'(tb_src_pop(src_data, src_last, src_user, src_carrier, src_res));
    src_have   = 1'b1;
    src_closes = closeout_armed.size() > 0 && closeout_armed[0].beat == src_popped;
    if (src_closes) src_closeout = closeout_armed.pop_front();
    src_popped++;
  endfunction

  // Keeps at most depth descriptors of carrier c ahead of its headers
  task automatic wait_queue_room(input int c, input int pushed, input int depth);
    phase = $sformatf("queue room on carrier %0d", c);
    while (pushed - hdr_seen[c] >= depth) tick();
  endtask

  task automatic wait_source_empty();
    phase = "source empty";
    while (tb_src_pending() > 0 || src_have || s_tvalid) tick();
  endtask

  // Waits until every expected beat has left, with a progress watchdog
  task automatic drain(input int idle_limit = 20000);
    wait_source_empty();
    phase = "drain";
    last_progress = cycle;
    while (pending_beats() > 0 || out_open_any()) begin
      tick();
      if (cycle - last_progress > longint'(idle_limit)) begin
        error($sformatf("no output for %0d cycles, %0d beats expected", idle_limit, pending_beats()
              ));
        for (int c = 0; c < CARRIERS; c++)
        if (expected[c].size() > 0) $display("  carrier %0d next %s", c, beat_text(expected[c][0]));
        return;
      end
    end
    wait_cycles(64);
  endtask

  function automatic bit out_open_any();
    for (int c = 0; c < CARRIERS; c++) if (out_open[c]) return 1'b1;
    return 1'b0;
  endfunction

  // END OF TEST CHECKS
  function automatic int model_counter(string name, int c);
    int value;
    void'(tbr_dpi_model_apb_read(model, tb_reg_addr(name, c), value));
    return value;
  endfunction

  // RE-level counts of the REs that left, from the model's per-RE flags
  function automatic void re_counts(int c, output int sat, output int rank, output int cap);
    int s, r, h, pos;
    sat  = 0;
    rank = 0;
    cap  = 0;
    for (int i = 0; tbr_dpi_model_re_flags(model, c, i, s, r, h, pos) != 0; i++)
    if (pos >= 0 && pos < out_cycle[c].size() && out_cycle[c][pos] >= 0) begin
      sat += s;
      rank += r;
      cap += h;
    end
  endfunction

  // Cycle in which RE index of carrier c left, or -1
  function automatic longint leave_cycle(int c, int index);
    int s, r, h, pos;
    if (tbr_dpi_model_re_flags(model, c, index, s, r, h, pos) == 0) return -1;
    if (pos < 0 || pos >= out_cycle[c].size()) return -1;
    return out_cycle[c][pos];
  endfunction

  // INPUT STALL AFTER A CLOSE-OUT
  // Bound of the interface specification. Every term comes from the stimulus
  // or from the ports, and none from inside the block.
  localparam int CLOSEOUT_LAG = 32;

  function automatic void closeout_check(int want);
    if (closeout_timing) error("close-out stall still open at the end of the run");
    if (closeout_armed.size() != 0)
      error($sformatf(
            "%0d truncated packets never had their last beat accepted", closeout_armed.size()));
    if (closeout_seen.size() != want)
      error($sformatf(
            "%0d close-out stalls timed, %0d truncated packets sent", closeout_seen.size(), want));
    foreach (closeout_seen[k]) begin
      closeout_s co = closeout_seen[k];
      int other = CARRIERS - 1 - co.carrier;
      longint other_flight = 0;
      longint ahead_left = co.ahead > 0 ? leave_cycle(co.carrier, co.ahead - 1) : co.start;
      longint ahead_wait, drain_cycles, bound;
      if (ahead_left < 0) begin
        error($sformatf(
              "carrier %0d RE %0d, the last before the close-out, never left",
              co.carrier,
              co.ahead - 1
              ));
        continue;
      end
      ahead_wait = ahead_left > co.start ? ahead_left - co.start : 0;
      for (int i = 0; i < co.other_in && other != co.carrier; i++) begin
        longint left = leave_cycle(other, i);
        if (left > co.start && left <= co.start + co.stall) other_flight++;
      end
      drain_cycles = (longint'(co.missing) * co.re_bytes + 31) / 32;
      if (drain_cycles < longint'(co.missing)) drain_cycles = longint'(co.missing);
      bound = ahead_wait + drain_cycles + other_flight + longint'(co.other_beats) +
          longint'(co.sink_low) + longint'(CLOSEOUT_LAG);
      $display(
          "MEASURED %s: close-out of %0d REs on carrier %0d, TREADY low %0d cycles, bound %0d (REs ahead left after %0d, other carrier %0d REs in flight and %0d beats, sink low %0d)",
          test_name, co.missing, co.carrier, co.stall, bound, ahead_wait, other_flight,
          co.other_beats, co.sink_low);
      if (co.stall < longint'(co.missing))
        error($sformatf(
              "carrier %0d close-out of %0d REs held TREADY low only %0d cycles",
              co.carrier,
              co.missing,
              co.stall
              ));
      if (co.stall > bound)
        error($sformatf(
              "carrier %0d close-out of %0d REs held TREADY low %0d cycles, bound %0d",
              co.carrier,
              co.missing,
              co.stall,
              bound
              ));
    end
    closeout_seen.delete();
  endfunction

  task automatic final_checks();
    string staging_names[3] = '{"DESC0", "DESC1", "DESC2"};
    int value, status, enable, sat, rank, cap;
    drain();
    for (int c = 0; c < CARRIERS; c++)
      if (aborted[c])
        $display(
            "carrier %0d aborted: %0d beats compared, %0d expected beats cut, %0d abort beats",
            c,
            out_beats[c],
            cut_beats[c],
            abort_beats[c]
        );
    phase = "final checks";
    wait_cycles(200);

    // Writing the staging registers back must leave every counter alone
    for (int c = 0; c < CARRIERS; c++)
      foreach (staging_names[k]) begin
        apb_read_mask(tb_reg_addr(staging_names[k], c), 0, value);
        apb_write(tb_reg_addr(staging_names[k], c), value);
      end

    for (int c = 0; c < CARRIERS; c++) begin
      foreach (expected[c][k])
      if (!expected[c][k].marker && !has_marker(c))
        error($sformatf("carrier %0d beat never seen: %s", c, beat_text(expected[c][k])));
      if (out_open[c]) error($sformatf("carrier %0d output packet left open", c));
    end

    // Counters, with every field compared now that the block is idle
    apb_read_mask(tb_reg_addr("CNT_BLOCK", 0), -1, value);
    for (int c = 0; c < CARRIERS; c++) begin
      apb_read_mask(tb_reg_addr("CNT_REJECT", c), -1, value);
      apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, value);
      apb_read_mask(tb_reg_addr("QUEUE", c), -1, value);
      re_counts(c, sat, rank, cap);
      apb_read_mask(tb_reg_addr("CNT_SAT", c), aborted[c] ? 0 : -1, value);
      if (re_count_check && value != sat)
        error($sformatf("carrier %0d CNT_SAT %0d, REs that left %0d", c, value, sat));
      apb_read_mask(tb_reg_addr("CNT_RANK", c), aborted[c] ? 0 : -1, value);
      if (re_count_check && value != rank)
        error($sformatf("carrier %0d CNT_RANK %0d, REs that left %0d", c, value, rank));
      apb_read_mask(tb_reg_addr("CNT_CAP", c), aborted[c] ? 0 : -1, value);
      if (re_count_check && value != cap)
        error($sformatf("carrier %0d CNT_CAP %0d, REs that left %0d", c, value, cap));
      $display("carrier %0d counters: REJECT %0d FRAMING %0d SAT %0d RANK %0d CAP %0d", c,
               model_counter("CNT_REJECT", c), model_counter("CNT_FRAMING", c), sat, rank, cap);
    end
    apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
    if (value != 0) error($sformatf("ABORT reads %08x when idle", value));
    value = 0;
    for (int c = 0; c < CARRIERS; c++) if (aborted[c] || !re_count_check) value |= 'h1C << (8 * c);
    apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), ~value, status);
    apb_read(tb_reg_addr("IRQ_ENABLE", 0), enable);
    wait_cycles(2);
    if (irq != |(status & enable))
      error($sformatf("o_irq %0d with status %08x enable %08x", irq, status, enable));
  endtask

  task automatic finish_test();
    final_checks();
    $display("MEASURED %s: %0d ABORT writes, the longest wait %0d cycles", test_name,
             abort_done_count, abort_wait_max);
    if (abort_wait_max != 0)
      error($sformatf("an ABORT write held PREADY low for %0d cycles, none may wait", abort_wait_max
            ));
    for (int c = 0; c < CARRIERS; c++)
      $display(
          "carrier %0d: %0d beats compared, %0d packets, %0d REs in",
          c,
          out_beats[c],
          packet_sizes[c].size(),
          in_cycle[c].size()
      );
    if (errors == 0) $display("TEST PASSED %s (%0d cycles)", test_name, cycle);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  endtask

  // TESTS
  `include "tbr_tests.svh"

  initial begin
    longint seed;
    seed = 1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    m_tready = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    trace = $test$plusargs("TRACE");
    model = tbr_dpi_model_new(SMALL ? 1 : 0);
    tb_stim_seed(seed);
    tb_timing_seed(seed);
    scoreboard_reset();
    $display("TEST %s on the %s build, seed %0d", test_name, SMALL ? "small" : "large", seed);
    reset_dut(8);
    run_test(test_name);
    finish_test();
  end

  // ASSERTIONS
  // Failures count as test errors, so that a run reports every check
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=>
                   m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tid
  ) && $stable(
      m_tuser
  ))
  else error("a_out_stable: output beat changed under backpressure");
  a_pready_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(
      psel && !penable
  ) && !apb_may_wait |-> pready)
  else error("a_pready_first: access other than a PUSH write with a strobe waited");
  a_pready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(
      psel && !penable
  ) && !pready |-> ##[1:PREADY_WAIT_MAX] pready)
  else error("a_pready_bound: PREADY low too long");

endmodule

// TBR_LLR PORT CHECKER
// Bound into tbr_llr, so it needs the unit's ports only. Every record taken
// that is not stale gives one refund in the next cycle and one LLR record in
// take order, equal to the model's for the result taken. A stale record gives
// neither. A requester held valid is served before any other is served twice,
// and once tbr_egr has been ready for four cycles a record left waiting from
// the cycle before must see a record taken. From the second cycle of reset no
// ready meets a valid.
module tbr_llr_watch
  import tbr_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic    [NUM_CARRIERS-1:0] i_abort,
    input logic    [ NUM_ENGINES-1:0] i_result_valid,
    input logic    [ NUM_ENGINES-1:0] i_result_ready,
    input result_t [ NUM_ENGINES-1:0] i_result,
    input logic                       i_bypass_valid,
    input logic                       i_bypass_ready,
    input re_tag_t                    i_bypass,
    input logic                       i_refund_valid,
    input refund_t                    i_refund,
    input logic                       i_llr_valid,
    input logic                       i_llr_ready,
    input llr_rec_t                   i_llr
);
  import "DPI-C" function void tbr_dpi_llr(
    input int build_small,
    input bit [$bits(result_t)-1:0] res,
    output bit [$bits(llr_rec_t)-1:0] llr
  );

  localparam int SMALL = BUILD_ID == 1 ? 1 : 0;
  localparam int REQUESTERS = NUM_ENGINES + 1;  // the bypass is the last

  llr_rec_t expected[$];
  bit refund_due = 1'b0;
  refund_t refund_want;
  bit [REQUESTERS-1:0] left_waiting = '0;
  int passed_over[REQUESTERS];  // records taken from others meanwhile
  int waited[REQUESTERS];
  int ready_run = 0;
  bit reset_seen = 1'b0;  // reset was low in the cycle before

  // The flag of the register the tag leaves from
  function automatic bit stale(re_tag_t tag);
    if (int'(tag.carrier) >= NUM_CARRIERS) return 1'b1;
    return tag.stale;
  endfunction

  function automatic int carrier_of(int r);
    if (r == NUM_ENGINES) return int'(i_bypass.carrier);
    return int'(i_result[r].tag.carrier);
  endfunction

  always @(posedge i_clk) begin
    logic [REQUESTERS-1:0] valid, take;
    result_t taken;
    llr_rec_t want;
    bit [$bits(llr_rec_t)-1:0] model_out;
    int engines_valid;
    valid = {i_bypass_valid, i_result_valid};
    take  = valid & {i_bypass_ready, i_result_ready};
    for (int c = 0; c < NUM_CARRIERS; c++) tbr_tb.llr_waiting[c] = 0;
    tbr_tb.llr_offering = 0;

    if (!i_rst_n) begin
      // A ready from a flop can still be high in the first cycle of reset
      if (take != '0 && reset_seen) tbr_tb.error("tbr_llr ready met a valid in reset");
      reset_seen = 1'b1;
      expected.delete();
      refund_due = 1'b0;
      left_waiting = '0;
      ready_run = 0;
      foreach (waited[r]) begin
        waited[r] = 0;
        passed_over[r] = 0;
      end
    end else begin
      reset_seen = 1'b0;

      // Record taken
      if ($countones(take) > 1)
        tbr_tb.error($sformatf("tbr_llr took %0d records in one cycle (%b)", $countones(take), take
                     ));
      taken = '0;
      for (int e = 0; e < NUM_ENGINES; e++) if (take[e]) taken = i_result[e];
      if (take[NUM_ENGINES]) begin
        taken = '0;
        taken.tag = i_bypass;
      end

      // Refund of the record taken in the cycle before
      if (i_refund_valid != refund_due)
        tbr_tb.error($sformatf("tbr_llr refund valid %0d, expected %0d", i_refund_valid, refund_due
                     ));
      else if (i_refund_valid && i_refund != refund_want)
        tbr_tb.error($sformatf("tbr_llr refund %h, expected %h", i_refund, refund_want));

      refund_due = 1'b0;
      if (take != '0) begin
        tbr_tb.llr_takes++;
        if (stale(taken.tag)) tbr_tb.llr_stale++;
        else begin
          tbr_dpi_llr(SMALL, taken, model_out);
          expected.push_back(llr_rec_t'(model_out));
          refund_due = 1'b1;
          refund_want = '0;
          refund_want.carrier = taken.tag.carrier;
          refund_want.slot = taken.tag.slot;
          refund_want.used = take[NUM_ENGINES] ? '0 : taken.used;
        end
      end

      // LLR records in take order. A record becomes stale inside tbr_llr
      // when its carrier is aborted in its take cycle or while it waits, and
      // it leaves with the flag set.
      if (i_llr_valid && i_llr_ready) begin
        if (expected.size() == 0)
          tbr_tb.error($sformatf(
                       "tbr_llr sent an LLR record with none owed: carrier %0d symbol %0d sc %0d",
                       i_llr.tag.carrier,
                       i_llr.tag.symbol,
                       i_llr.tag.sc
                       ));
        else begin
          want = expected.pop_front();
          if (i_llr != want)
            tbr_tb.error($sformatf(
                         "tbr_llr LLR record differs\n  seen     carrier %0d symbol %0d sc %0d %h\n  expected carrier %0d symbol %0d sc %0d %h",
                         i_llr.tag.carrier,
                         i_llr.tag.symbol,
                         i_llr.tag.sc,
                         i_llr,
                         want.tag.carrier,
                         want.tag.symbol,
                         want.tag.sc,
                         want
                         ));
        end
        if (int'(i_llr.tag.carrier) < NUM_CARRIERS) tbr_tb.llr_records[i_llr.tag.carrier]++;
      end
      foreach (expected[k]) if (i_abort[expected[k].tag.carrier]) expected[k].tag.stale = 1'b1;

      // Fairness and rate
      if (i_llr_ready) ready_run++;
      else ready_run = 0;
      if ((left_waiting & valid) != '0) begin
        tbr_tb.llr_backlog_cycles++;
        if (take != '0) tbr_tb.llr_backlog_takes++;
        else if (ready_run >= 4)
          tbr_tb.error($sformatf(
                       "tbr_llr took nothing with requesters %b waiting", left_waiting & valid));
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (left_waiting[r] && !valid[r])
          tbr_tb.error($sformatf("requester %0d of tbr_llr withdrew its record", r));
        if (valid[r] && !take[r]) begin
          waited[r]++;
          if (take != '0) passed_over[r]++;
          if (passed_over[r] == NUM_ENGINES + 1)
            tbr_tb.error(
                $sformatf(
                "requester %0d of tbr_llr passed over %0d times while valid", r, passed_over[r]));
          if (waited[r] > tbr_tb.llr_wait_max) tbr_tb.llr_wait_max = waited[r];
          if (carrier_of(r) < NUM_CARRIERS) tbr_tb.llr_waiting[carrier_of(r)]++;
        end else begin
          waited[r] = 0;
          passed_over[r] = 0;
        end
      end
      left_waiting = valid & ~take;

      // Figures
      engines_valid = $countones(i_result_valid);
      tbr_tb.llr_offering = engines_valid;
      if (engines_valid > tbr_tb.llr_busy_max) tbr_tb.llr_busy_max = engines_valid;
      if (2 * engines_valid >= NUM_ENGINES) tbr_tb.llr_busy_cycles++;
      if (i_bypass_valid && engines_valid > 0) tbr_tb.llr_mixed_cycles++;
    end
  end
endmodule

bind tbr_llr tbr_llr_watch u_watch (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_abort       (i_abort),
    .i_result_valid(i_result_valid),
    .i_result_ready(o_result_ready),
    .i_result      (i_result),
    .i_bypass_valid(i_bypass_valid),
    .i_bypass_ready(o_bypass_ready),
    .i_bypass      (i_bypass),
    .i_refund_valid(o_refund_valid),
    .i_refund      (o_refund),
    .i_llr_valid   (o_llr_valid),
    .i_llr_ready   (i_llr_ready),
    .i_llr         (o_llr)
);
