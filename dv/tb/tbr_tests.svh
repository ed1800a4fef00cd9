// SHARED SEQUENCES

// Pushes and sends count symbols per carrier with random configurations,
// interleaving the carriers at random
task automatic random_traffic(input int count, input int max_re, input bit errors_too = 1'b0);
  int pushed[CARRIERS];
  int symbol[CARRIERS];
  int left  [CARRIERS];
  for (int c = 0; c < CARRIERS; c++) begin
    pushed[c] = 0;
    symbol[c] = tb_stim_random(14);
    left[c]   = count;
  end
  while (left[0] > 0 || (CARRIERS > 1 && left[CARRIERS-1] > 0)) begin
    int c = tb_stim_random(CARRIERS);
    desc_s d;
    if (left[c] == 0) c = CARRIERS - 1 - c;
    d = random_desc(symbol[c], max_re);
    tb_stim_option("snr_db", real'(tb_stim_random(45)));
    tb_stim_option("exponent", real'(tb_stim_random(8) == 0 ? tb_stim_random(4) : 0));
    tb_stim_option("sat_frac", tb_stim_random(4) == 0 ? 0.1 : 0.0);
    tb_stim_option("interferer", d.irc != 0 && tb_stim_random(2) == 0 ? 2.0 : 0.0);
    wait_queue_room(c, pushed[c], DESC_DEPTH);
    push_ok(c, d);
    pushed[c]++;
    if (errors_too && tb_stim_random(5) == 0)
      send(c, d, 1 + tb_stim_random(2), 1 + tb_stim_random(2));
    else send(c, d);
    symbol[c] = (symbol[c] + 1) % 14;
    left[c]--;
  end
endtask

task automatic set_sink(input int rate, input int period = 0, input int stretch = 0);
  sink_rate = rate;
  sink_period = period;
  sink_stretch = stretch;
endtask

// SMOKE
task automatic test_smoke();
  desc_s d = make_desc(3, 16, SMALL ? 2 : 2, 2, 4, 4);
  push_ok(0, d);
  send(0, d);
  drain();
endtask

// RANDOM MIXES
task automatic test_random(input int count, input bit errors_too = 1'b0);
  set_sink(70);
  src_rate = 80;
  random_traffic(count, 48, errors_too);
  drain();
endtask

// SINK STALLS AT EVERY RATE, AND LONG STRETCHES
task automatic test_stall(input int symbols);
  int rates[5] = '{0, 10, 50, 90, 100};
  foreach (rates[k]) begin
    set_sink(rates[k]);
    if (rates[k] == 0) begin
      // Nothing leaves until the sink comes back
      random_traffic(1, 32);
      wait_source_empty();
      wait_cycles(600);
      set_sink(100);
    end else random_traffic(symbols, 32);
    drain();
  end
  set_sink(100, 500, 400);
  random_traffic(symbols, 48);
  drain();
  set_sink(50, 97, 60);
  random_traffic(symbols, 48);
  drain();
endtask

// R2: TWO FULL SYMBOLS ON ONE CARRIER
// Groups of 14 keep the channel beats few
task automatic test_full_symbols();
  desc_s d = make_desc(7, MAX_SC, 1, 2, 2, 14);
  d.cap = 8;
  push_ok(0, d);
  d.symbol = 8;
  push_ok(0, d);
  tb_stim_option("snr_db", 25.0);
  d.symbol = 7;
  send(0, d);
  d.symbol = 8;
  send(0, d);
  drain();
  for (int k = 0; k < packet_sizes[0].size(); k++)
    if (packet_sizes[0][k] != MAX_SC * 2)
      error($sformatf(
            "full symbol %0d carried %0d bytes, expected %0d", k, packet_sizes[0][k], MAX_SC * 2));
  if (packet_sizes[0].size() != 2)
    error($sformatf("%0d packets for two full symbols", packet_sizes[0].size()));
endtask

// R4: REJECTED MIDDLE DESCRIPTOR AND A SKIPPED SYMBOL
task automatic test_reject_middle();
  desc_s d6 = make_desc(6, 24, 2, 2, 4, 4);
  desc_s d7 = make_desc(7, 24, 2, 2, 4, 4);
  desc_s d8 = make_desc(8, 24, 2, 2, 4, 4);
  int status;
  d7.list = LEAF_MAX + 4;
  push_ok(0, d6);
  push(0, d7, status);
  if (status != 11)
    error($sformatf("list above the build maximum gave code %0d, expected 11", status));
  push_ok(0, d8);
  send(0, d6);
  send(0, d7);  // matches nothing, dropped
  send(0, d8);
  drain();

  // Symbol 10 is pushed and never sent, so 11 closes it out with erasures
  for (int s = 9; s <= 11; s++) begin
    desc_s d = make_desc(s, 16, 2, 3, 6, 2);
    push_ok(0, d);
  end
  send(0, make_desc(9, 16, 2, 3, 6, 2));
  send(0, make_desc(11, 16, 2, 3, 6, 2));
  drain();
endtask

// R5: MISSING TLAST, THEN THE OTHER CARRIER
task automatic test_missing_tlast();
  int c1 = CARRIERS - 1;
  desc_s a = make_desc(2, 20, 2, 4, 4, 4);
  desc_s b = make_desc(5, 32, 4 < MAX_LAYERS ? 4 : MAX_LAYERS, 4, 4, 2);
  desc_s a2 = make_desc(3, 20, 2, 4, 4, 4);
  push_ok(0, a);
  push_ok(c1, b);
  push_ok(0, a2);
  send(0, a, ERR_NO_TLAST);
  send(c1, b);
  send(0, a2);
  drain();
endtask

// EVERY DROP STATE ENDED BY A HEADER OF THE OTHER CARRIER
task automatic test_drop_states();
  int c1 = CARRIERS - 1;
  desc_s d;
  desc_s e;
  for (int state = 0; state < 5; state++) begin
    d = make_desc(state, 16, 2, 2, 4, 4);
    e = make_desc(state, 12, 1, 2, 2, 4);
    push_ok(c1, e);
    case (state)
      0: begin  // excess beats after a complete symbol
        push_ok(0, d);
        send(0, d, ERR_NO_TLAST);
        void'(tb_stim_junk(0, 3, 0));
      end
      1: begin  // sequence error
        push_ok(0, d);
        send(0, d, ERR_BAD_INDEX, 1, 1);
      end
      2: begin  // header with no descriptor
        d.symbol = 13;
        send(0, d, ERR_NONE, 0, 1);
      end
      3: begin  // aborted packet
        int seen = hdr_seen[0];
        push_ok(0, d);
        send(0, d, ERR_NONE, 0, 1);
        while (hdr_seen[0] == seen) tick();
        wait_cycles(3);
        apb_write(tb_reg_addr("ABORT", 0), 1);
      end
      4: begin  // beats after reset
        push_ok(0, d);
        send(0, d, ERR_NONE, 0, 1);
        wait_cycles(4);
        reset_dut(4);
        push_ok(c1, e);
      end
      default: ;
    endcase
    send(c1, e);
    wait_source_empty();
    d.symbol = 9;
    push_ok(0, d);
    send(0, d);
    drain();
  end
endtask

// FIRST CYCLE AFTER RESET
// Called in that cycle. TREADY must be high, so a beat presented then is
// accepted at its end.
task automatic first_cycle_check(input string what);
  longint accepted = s_accepted;
  bit offered = s_tvalid;
  if (!s_tready) error($sformatf("%s: o_s_tready low in the first cycle after reset", what));
  fork
    begin
      tick();
      if (offered && s_accepted != accepted + 1)
        error($sformatf("%s: beat presented in the first cycle after reset not accepted", what));
    end
  join_none
endtask

// A read started in the first cycle after reset must complete in the next
// cycle, its first access-phase cycle
task automatic first_access_check(input string what, input int addr, output int value);
  longint start = cycle;
  apb_read_mask(addr, -1, value);
  if (cycle != start + 2)
    error($sformatf("%s: read started in the first cycle after reset completed %0d cycles later",
                    what, cycle - start));
endtask

// R8: RESET IN MID-TRAFFIC
task automatic test_reset_mid();
  int value;
  desc_s d = make_desc(4, 64, 2, 2, 4, 4);
  desc_s e = make_desc(5, 64, 1, 2, 6, 2);
  set_sink(60);
  push_ok(0, d);
  push_ok(CARRIERS - 1, e);
  send(0, d);
  send(CARRIERS - 1, e);

  // Reset with an APB access and a packet in flight
  while (hdr_seen[CARRIERS-1] == 0) tick();
  wait_cycles(5);
  fork
    apb_write(tb_reg_addr("PUSH", 0), 1);
  join_none
  reset_dut(3);

  // First cycle after reset: an APB access, and the cut packet's tail
  if (!s_tvalid) error("no beat of the cut packet presented in the first cycle after reset");
  first_cycle_check("reset in mid-packet");
  first_access_check("reset in mid-packet", tb_reg_addr("ID", 0), value);
  if (value != tb_reg_id_value()) error($sformatf("ID after reset %08x", value));
  wait_source_empty();
  wait_cycles(20);
  apb_read_mask(tb_reg_addr("CNT_BLOCK", 0), -1, value);
  if (value != 1) error($sformatf("CNT_BLOCK %0d after a packet cut by reset, expected 1", value));

  // Traffic resumes normally
  d.symbol = 6;
  push_ok(0, d);
  send(0, d);
  drain();

  // Reset again with the block idle, then a header in its first cycle
  d.symbol = 7;
  send(0, d);
  src_enable = 1'b0;
  reset_request = 2;
  tick();
  src_enable = 1'b1;
  while (!rst_n || reset_request > 0) tick();
  if (!s_tvalid) error("no header presented in the first cycle after the idle reset");
  first_cycle_check("idle reset");
  first_access_check("idle reset", tb_reg_addr("QUEUE", 0), value);
  wait_source_empty();
  wait_cycles(20);
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, value);
  if (value != 1) error($sformatf("CNT_FRAMING %0d after a header with no descriptor", value));
  push_ok(0, d);
  send(0, d);
  drain();
endtask

// REGISTER ACCESS
task automatic test_regs();
  int value;
  bit slverr;
  re_count_check = 1'b0;

  // Reset values, compared in full with the model
  apb_read_mask(tb_reg_addr("ID", 0), -1, value);
  if (value != tb_reg_id_value()) error($sformatf("ID %08x", value));
  apb_read_mask(tb_reg_addr("BUILD", 0), -1, value);
  if (value != (SMALL ? 32'h1621_8204 : 32'h0A42_A410)) error($sformatf("BUILD %08x", value));
  // Every mapped address lies below 0x200. Above it a random sample.
  for (int k = 0; k < 192; k++) begin
    int addr = k < 128 ? 4 * k : 4 * tb_stim_random(1024);
    apb_access(1'b0, addr, 0, 4'h0, addr == tb_reg_addr("ABORT", 0) ? 0 : -1, value, slverr);
  end

  // Unaligned addresses
  for (int k = 0; k < 16; k++) begin
    int addr = tb_stim_random(4096) | 1 + tb_stim_random(3);
    apb_access(1'b0, addr, 0, 4'h0, -1, value, slverr);
  end

  // Writes to every address with random data and strobes, then reads back.
  // ABORT and PUSH are left to their own tests.
  for (int pass = 0; pass < 2; pass++)
    for (int k = 0; k < 160; k++) begin
      int addr = k < 128 ? 4 * k : 4 * tb_stim_random(1024);
      bit skip = addr == tb_reg_addr("ABORT", 0);
      for (int c = 0; c < 2; c++) if (addr == tb_reg_addr("PUSH", c)) skip = 1'b1;
      if (!skip) begin
        apb_write(addr, (tb_stim_random(65536) << 16) | tb_stim_random(65536), 4'(tb_stim_random(16
                  )));
        apb_read_mask(addr, addr == tb_reg_addr("IRQ_STATUS", 0) ? 'h0101 : -1, value);
      end
    end

  // IRQ: a rejected push raises cause 0, enable drives o_irq, W1C clears
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), 0);
  apb_write(tb_reg_addr("IRQ_STATUS", 0), -1);
  for (int c = 0; c < CARRIERS; c++) begin
    desc_s d = make_desc(14, 16, 1, 2, 2, 4);
    int status;
    push(c, d, status);
    wait_cycles(2);
    if (irq) error("o_irq high with no cause enabled");
    apb_write(tb_reg_addr("IRQ_ENABLE", 0), tb_reg_irq_bit(c, 0));
    wait_cycles(2);
    if (!irq) error($sformatf("o_irq low with the reject cause of carrier %0d enabled", c));
    apb_write(tb_reg_addr("IRQ_STATUS", 0), ~tb_reg_irq_bit(c, 0));
    wait_cycles(2);
    if (!irq) error("W1C of other bits cleared the reject cause");
    apb_write(tb_reg_addr("IRQ_STATUS", 0), tb_reg_irq_bit(c, 0), 4'(1 << c));
    wait_cycles(2);
    if (irq) error($sformatf("o_irq high after W1C of carrier %0d reject cause", c));
    apb_read_mask(tb_reg_addr("CNT_REJECT", c), -1, value);
    apb_write(tb_reg_addr("CNT_REJECT", c), 0, 4'h1);
    apb_read_mask(tb_reg_addr("CNT_REJECT", c), -1, value);
    if (value != 0) error($sformatf("CNT_REJECT %0d after clear", value));
  end
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), 0);
endtask

// EVERY REJECT CODE
task automatic test_reject_codes();
  for (int code = 2; code <= 12; code++) begin
    desc_s d = make_desc(1, 24, 2, 2, 4, 4);
    int status;
    case (code)
      2: d.symbol = 14 + tb_stim_random(2);
      3: d.num_re = tb_stim_random(2) != 0 ? 0 : MAX_SC + 1;
      4: begin
        d.first_sc = MAX_SC - 20;
        d.num_re   = 24;
      end
      5: d.layers = tb_stim_random(2) != 0 ? 0 : MAX_LAYERS + 1;
      6: begin
        d.layers = 1;
        d.rx = tb_stim_random(2) != 0 ? 1 : 5;
      end
      7: begin
        d.layers = MAX_LAYERS;
        d.rx = MAX_LAYERS - 1;
        if (d.rx < 2) begin
          d.layers = 2;
          d.rx = 2;  // no case in this build, checked below
        end
      end
      8: d.qam = tb_stim_random(2) != 0 ? 3 : MAX_QAM_BITS + 2;
      9: d.group = tb_stim_random(2) != 0 ? 0 : 17;
      10: d.group = 5;
      11: d.list = tb_stim_random(2) != 0 ? 0 : LEAF_MAX + 1;
      12: d.cap = tb_stim_random(2) != 0 ? 0 : 65;
      default: ;
    endcase
    push(0, d, status);
    if (!(code == 7 && d.rx == 2) && status != code)
      error($sformatf("reject code %0d, expected %0d", status, code));
  end

  // Rule order: the first failing rule gives the code
  begin
    desc_s d = make_desc(15, 0, 0, 1, 3, 0);
    int status;
    push(0, d, status);
    if (status != 2) error($sformatf("several failures gave code %0d, expected 2", status));
  end
endtask

// QUEUE FULL
task automatic test_queue_full();
  int status, value;
  desc_s d;
  for (int s = 0; s < DESC_DEPTH; s++) push_ok(0, make_desc(s, 8, 1, 2, 2, 4));
  apb_read_mask(tb_reg_addr("QUEUE", 0), -1, value);
  if (value != DESC_DEPTH) error($sformatf("QUEUE %0d after %0d pushes", value, DESC_DEPTH));
  d = make_desc(8, 8, 1, 2, 2, 4);
  push(0, d, status);
  if (status != 1) error($sformatf("push to a full queue gave code %0d", status));
  d.symbol = 14;
  push(0, d, status);
  if (status != 2)
    error($sformatf("invalid push to a full queue gave code %0d, expected 2", status));
  for (int s = 0; s < DESC_DEPTH; s++) send(0, make_desc(s, 8, 1, 2, 2, 4));
  drain();
  push_ok(0, make_desc(8, 8, 1, 2, 2, 4));
  send(0, make_desc(8, 8, 1, 2, 2, 4));
  drain();
endtask

// COUNTER CLEAR AND IRQ W1C IN THE CYCLE OF AN EVENT
// A stray beat is counted in CNT_BLOCK. A first run finds the cycle in which
// the block counts it from o_irq, which follows the status by one cycle. Later
// runs, from reset with the same timing, clear in that cycle and around it.
task automatic stray_beat_run(input int clear_offset, input bit clear_irq, output longint irq_cycle,
                              output int count, output int status, input bit [3:0] strb = 4'hF);
  longint start;
  reset_dut(4);
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), 32'h1_0000);
  start = cycle;
  void'(tb_stim_junk(0, 1, 1));
  irq_cycle = -1;
  for (int k = 0; k < 64; k++) begin
    if (clear_offset >= 0 && cycle - start == longint'(clear_offset)) begin
      // The access completes two cycles after it starts
      fork
        if (clear_irq) apb_write(tb_reg_addr("IRQ_STATUS", 0), 32'h1_0000);
        else apb_write(tb_reg_addr("CNT_BLOCK", 0), 0, strb);
      join_none
    end
    tick();
    if (irq && irq_cycle < 0) irq_cycle = cycle - start;
  end
  apb_read_mask(tb_reg_addr("CNT_BLOCK", 0), 0, count);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, status);
endtask

task automatic test_cnt_clear();
  longint irq_cycle, probe;
  int count, status, event_offset;
  stray_beat_run(-1, 1'b0, irq_cycle, count, status);
  if (irq_cycle < 0 || count != 1) begin
    error($sformatf("stray beat not counted (CNT_BLOCK %0d, o_irq cycle %0d)", count, irq_cycle));
    return;
  end
  // o_irq first seen in cycle irq_cycle + 1 puts the count in cycle
  // irq_cycle - 1. An access started at offset k completes in cycle k + 2.
  event_offset = int'(irq_cycle) - 1;
  $display("stray beat counted %0d cycles after it was queued", event_offset);

  // A clear in the event cycle keeps the event, one cycle later it clears it
  stray_beat_run(event_offset - 2, 1'b0, probe, count, status);
  if (probe != irq_cycle)
    error($sformatf("o_irq timing moved from %0d to %0d between runs", irq_cycle, probe));
  if (count != 1)
    error($sformatf("CNT_BLOCK %0d after a clear in the event cycle, expected 1", count));
  stray_beat_run(event_offset - 1, 1'b0, probe, count, status);
  if (count != 0) error($sformatf("CNT_BLOCK %0d after a clear one cycle after the event", count));
  stray_beat_run(event_offset - 2, 1'b1, probe, count, status);
  if (!status[16]) error("IRQ_STATUS block cause lost to a W1C in the event cycle");
  stray_beat_run(event_offset - 1, 1'b1, probe, count, status);
  if (status[16]) error("IRQ_STATUS block cause not cleared one cycle after the event");
endtask

// R7: ABORT WITH THREADS IN FLIGHT ON BOTH CARRIERS
// The same traffic runs twice from reset, with and without the abort, and the
// other carrier's output must be bit-identical between the runs.
// Polls ABORT until the bits of mask read zero, at most 4000 accesses
task automatic abort_wait(input int mask, input string what, inout int value);
  for (int k = 0; k < 4000 && (value & mask) != 0; k++)
    apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if ((value & mask) != 0)
    error($sformatf("%sABORT still reads %0x after 4000 accesses", what, value));
endtask

task automatic abort_pass(input bit do_abort, input int victim);
  int value;
  int other = CARRIERS - 1 - victim;
  desc_s d;
  tb_stim_seed(77);
  tb_stim_option("noise_only", 1.0);
  for (int s = 0; s < 3; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      d = make_desc(s, 96, MAX_LAYERS, 4, MAX_QAM_BITS, 4);
      d.cap = 64;
      push_ok(c, d);
      send(c, d);
    end
  set_sink(80);
  while (out_beats[victim] < 2 || out_beats[other] < 2) tick();
  if (do_abort) begin
    apb_write(tb_reg_addr("ABORT", 0), 1 << victim);
    apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
    if (!value[victim]) $display("note: abort finished within one access");
    abort_wait(-1, "", value);
    apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
    if (!value[8*victim+6]) error("abort-finished cause not set");

    // The aborted carrier carries on with a new job
    d = make_desc(9, 16, 1, 2, 4, 4);
    push_ok(victim, d);
    send(victim, d);
  end
  drain();
endtask

task automatic test_abort();
  beat_s first[$];
  int other = CARRIERS - 1;
  record_beats = 1'b1;
  abort_pass(1'b1, 0);
  if (CARRIERS < 2) return;
  final_checks();
  first = recorded[other];
  reset_dut(4);
  recorded[other].delete();
  abort_pass(1'b0, 0);
  if (first.size() != recorded[other].size())
    error($sformatf(
          "carrier %0d: %0d beats with the abort, %0d without",
          other,
          first.size(),
          recorded[other].size()
          ));
  foreach (first[k])
    if (k < recorded[other].size() && !beats_equal(first[k], recorded[other][k]))
      error($sformatf("carrier %0d beat %0d differs from the clean run", other, k));
endtask

// ROBUSTNESS MIX
task automatic test_robust();
  int c1 = CARRIERS - 1;
  int sizes[2][$];
  set_sink(85);
  for (int s = 0; s < 8; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = make_desc(s, 48, MAX_LAYERS, 4, 4, 4);
      int err = ERR_NONE;
      d.irc = s % 2;
      tb_stim_option("sat_frac", 0.02);
      tb_stim_option("rank2_frac", MAX_LAYERS == 4 ? 0.01 : 0.0);
      tb_stim_option("sigma2_zero", s == 3 ? 1.0 : 0.0);
      tb_stim_option("snr_db", 20.0);
      if (c == 0 && s == 2) err = ERR_TRUNCATE;
      if (c == c1 && s == 5) err = ERR_OVERLONG;
      push_ok(c, d);
      send(c, d, err, err == ERR_TRUNCATE ? 5 : 3);
      sizes[c].push_back(packet_bytes_of(d));
    end
  drain();
  for (int c = 0; c < CARRIERS; c++) check_all_sizes(c, sizes[c]);
endtask

// CORNER CASES: boundary ties, cap before any leaf, one layer, clipped bits
task automatic test_corner();
  desc_s d;
  int symbol = 0;
  tb_stim_option("boundary", 1.0);
  for (int layers = 1; layers <= MAX_LAYERS; layers++) begin
    d = make_desc(symbol++, 16, layers, 4, 4, 4);
    push_ok(0, d);
    send(0, d);
  end
  tb_stim_option("boundary", 0.0);

  // Rank-2 channels at 4 layers, so layers are flagged and erased
  // Rank-2 channels at 4 layers, so layers are flagged and erased. Every
  // group has two layers whose r/sigma is near 1, below the 1.25 threshold,
  // so each of the four groups counts once.
  if (MAX_LAYERS == 4) begin
    int rank_start, rank_end;
    drain();
    apb_read_mask(tb_reg_addr("CNT_RANK", 0), -1, rank_start);
    tb_stim_option("rank2_frac", 1.0);
    d = make_desc(symbol++, 16, 4, 4, 4, 4);
    push_ok(0, d);
    send(0, d);
    drain();
    tb_stim_option("rank2_frac", 0.0);
    apb_read_mask(tb_reg_addr("CNT_RANK", 0), -1, rank_end);
    if (rank_end - rank_start != 4)
      error($sformatf(
            "CNT_RANK rose by %0d over four rank-2 groups at 4 layers, expected 4",
            rank_end - rank_start
            ));
  end
  tb_stim_option("noise_only", 1.0);
  d = make_desc(symbol++, 32, MAX_LAYERS, 4, MAX_QAM_BITS, 2);
  d.cap = 1;
  push_ok(0, d);
  send(0, d);
  d = make_desc(symbol++, 32, MAX_LAYERS, 4, 6, 2);
  d.cap = 3;
  d.list = 1;
  push_ok(0, d);
  send(0, d);
  tb_stim_option("noise_only", 0.0);
  tb_stim_option("snr_db", 40.0);
  d = make_desc(symbol++, 32, 1, 2, 6, 4);
  push_ok(0, d);
  send(0, d);
  d = make_desc(symbol++, 32, 1, 2, MAX_QAM_BITS, 1);
  d.list = 2;
  push_ok(0, d);
  send(0, d);
  drain();
endtask

// THROUGHPUT AND LATENCY
// No sink stalls and a paced source. TREADY must stay high, and every RE's
// LLRs leave within the latency target of its last input beat. Packet k, in
// the order sent, is at snr_db[k mod size], where PURE_NOISE gives REs
// without signal.
localparam real PURE_NOISE = -1000.0;

task automatic perf_run(input int carriers, input int symbols, input int num_re, input int qam,
                        input real re_rate, input real snr_db[$], input int noise_from,
                        input int list = LEAF_MAX, input int irc = 0);
  int pushed[CARRIERS];
  longint worst = 0, total = 0, count = 0, first_in = -1, last_in = 0;
  int sat, rank, cap, pos, over = 0, cap_hits = 0;
  real in_rate;
  int group = 4;
  for (int c = 0; c < CARRIERS; c++) pushed[c] = 0;
  set_sink(100);
  // Channel, covariance and RE beats of a group, over its REs
  src_beat_rate = re_rate * real'(2 + 2 * irc + (group + 1) / 2) / real'(group);
  src_ready_low_cycles = 0;
  src_stall_cycles = 0;
  src_measure = 1'b1;
  engine_monitor_clear();
  engine_measure = 1'b1;
  for (int s = 0; s < symbols; s++)
    for (int c = 0; c < carriers; c++) begin
      desc_s d = make_desc(s % 14, num_re, MAX_LAYERS, 4, qam, group);
      real   snr = snr_db[(s*carriers+c)%snr_db.size()];
      d.cap  = 64;
      d.list = list;
      d.irc  = irc;
      void'($value$plusargs("LIST=%d", d.list));
      tb_stim_option("noise_only", snr <= PURE_NOISE ? 1.0 : 0.0);
      tb_stim_option("noise_from", real'(noise_from));
      tb_stim_option("snr_db", snr <= PURE_NOISE ? 40.0 : snr);
      wait_queue_room(c, pushed[c], 4);
      push_ok(c, d);
      pushed[c]++;
      send(c, d);
    end
  wait_source_empty();
  src_measure = 1'b0;
  drain();
  engine_measure = 1'b0;
  src_beat_rate  = 0.0;

  for (int c = 0; c < CARRIERS; c++)
    for (int i = 0; tbr_dpi_model_re_flags(model, c, i, sat, rank, cap, pos) != 0; i++) begin
      longint lat;
      if (i >= in_cycle[c].size() || pos >= out_cycle[c].size() || out_cycle[c][pos] < 0) begin
        error($sformatf("carrier %0d RE %0d has no input or output time", c, i));
        break;
      end
      lat = out_cycle[c][pos] - in_cycle[c][i];
      if (lat > worst) worst = lat;
      if (lat > longint'(LATENCY_TARGET)) over++;
      total += lat;
      count++;
      if (first_in < 0 || in_cycle[c][i] < first_in) first_in = in_cycle[c][i];
      if (in_cycle[c][i] > last_in) last_in = in_cycle[c][i];
    end
  in_rate = real'(count) / real'(last_in - first_in + 1);
  $display(
      "MEASURED %s: %0d REs, input rate %.3f RE/cycle, TREADY low %0d cycles, source stalled %0d cycles",
      test_name, count, in_rate, src_ready_low_cycles, src_stall_cycles);
  for (int c = 0; c < CARRIERS; c++) begin
    int s, r, h;
    re_counts(c, s, r, h);
    cap_hits += h;
  end
  $display("MEASURED %s: %0d REs hit their cap", test_name, cap_hits);
  $display("MEASURED %s: latency worst %0d cycles, mean %.1f cycles, %0d REs over %0d", test_name,
           worst, real'(total) / real'(count > 0 ? count : 1), over, LATENCY_TARGET);
  engine_report(test_name);
  if (in_rate < LINE_RATE)
    error($sformatf("input rate %.4f RE/cycle below the target of %.2f", in_rate, LINE_RATE));
  if (src_ready_low_cycles != 0)
    error($sformatf("TREADY low for %0d cycles at the target rate", src_ready_low_cycles));
  if (over != 0)
    error($sformatf(
          "%0d REs over the %0d-cycle latency target, worst %0d", over, LATENCY_TARGET, worst));
endtask

// R11: HEAD-OF-LINE DRAIN
// The sink stops while traffic keeps coming, then takes every beat. One RE
// fills one beat in the large build, so the drain rate in REs a cycle is
// the rate at which egress reads reorder slots.
task automatic test_hol_drain();
  longint bytes_before, drained;
  int re_bytes = MAX_LAYERS * 8;
  sink_hold = 1'b1;
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = make_desc(s, 96, MAX_LAYERS, 4, 8, 4);
      push_ok(c, d);
      send(c, d);
    end
  wait_cycles(1500);
  bytes_before = out_bytes;
  set_sink(100);
  sink_hold = 1'b0;
  wait_cycles(65);
  drained = (out_bytes - bytes_before) / longint'(re_bytes);
  $display(
      "MEASURED hol_drain: %0d REs in the first 64 cycles after the sink returned (%.2f a cycle)",
      drained, real'(drained) / 64.0);
  if (drained < 51)
    error($sformatf("head-of-line drain of %0d REs in 64 cycles, below 0.8 a cycle", drained));
  drain();
endtask

// PACKET SIZES OF ONE CARRIER, NEWEST LAST
function automatic void check_last_sizes(input int c, input int want[$]);
  int have = packet_sizes[c].size();
  if (have < want.size()) begin
    error($sformatf("carrier %0d: %0d packets out, at least %0d expected", c, have, want.size()));
    return;
  end
  foreach (want[k])
  if (packet_sizes[c][have-want.size()+k] != want[k])
    error($sformatf(
          "carrier %0d packet %0d: %0d bytes, descriptor gives %0d",
          c,
          have - want.size() + k,
          packet_sizes[c][have-want.size()+k],
          want[k]
          ));
endfunction

// PACKET SIZES OF ONE CARRIER, ALL OF THEM IN ORDER
function automatic void check_all_sizes(input int c, input int want[$]);
  if (packet_sizes[c].size() != want.size())
    error($sformatf(
          "carrier %0d: %0d packets out, %0d descriptors", c, packet_sizes[c].size(), want.size()));
  foreach (want[k])
  if (k < packet_sizes[c].size() && packet_sizes[c][k] != want[k])
    error(
        $sformatf(
        "carrier %0d packet %0d: %0d bytes, descriptor gives %0d", c, k, packet_sizes[c][k], want[k]
        ));
endfunction

function automatic int packet_bytes_of(desc_s d);
  return d.num_re * d.layers * d.qam;
endfunction

// R7: ABORT WHILE BOTH CARRIERS HAVE SEARCHES IN THE ENGINES
// Pure noise at the full cap keeps the engines busy, and the abort comes with
// the first output beat of carrier 1, while threads of both carriers search.
// Short symbols alternate between the carriers, because the engines take REs
// in input order and one long symbol would fill every thread with a single
// carrier.
task automatic test_abort_in_flight();
  int value;
  int victim = 0;
  int other = CARRIERS - 1;
  int pending[CARRIERS];
  desc_s d;
  if (CARRIERS < 2) begin
    error("abort_in_flight needs the two-carrier build");
    return;
  end
  tb_stim_option("noise_only", 1.0);
  set_sink(90);
  src_enable = 1'b0;
  for (int s = 0; s < 6; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      d = make_desc(s, 32, MAX_LAYERS, 4, MAX_QAM_BITS, 4);
      d.cap = 64;
      push_ok(c, d);
      send(c, d);
    end
  src_enable = 1'b1;

  phase = "abort point";
  while (hdr_seen[victim] == 0) tick();
  while (out_beats[other] == 0) tick();

  // Both carriers must still owe output, or the abort only meets queued beats
  for (int c = 0; c < CARRIERS; c++) begin
    pending[c] = 0;
    foreach (expected[c][k]) if (!expected[c][k].marker) pending[c]++;
    $display("abort at cycle %0d: carrier %0d has %0d REs in, %0d beats owed", cycle, c,
             in_cycle[c].size(), pending[c]);
    if (in_cycle[c].size() == 0 || pending[c] == 0)
      error($sformatf("carrier %0d has nothing in flight at the abort", c));
  end

  apb_write(tb_reg_addr("ABORT", 0), 1 << victim);
  value = 1 << victim;
  abort_wait(1 << victim, "", value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if (!value[8*victim+6]) error("abort-finished cause not set");

  // The aborted carrier takes a new job normally
  tb_stim_option("noise_only", 0.0);
  d = make_desc(9, 16, 1, 2, 4, 4);
  push_ok(victim, d);
  send(victim, d);
  drain();

  if (cut_beats[victim] == 0) error("the abort discarded no expected beat");
  if (abort_beats[victim] > 1)
    error($sformatf("carrier %0d sent %0d abort beats", victim, abort_beats[victim]));
  check_last_sizes(victim, '{packet_bytes_of(d)});
  if (packet_sizes[other].size() != 6)
    error($sformatf("carrier %0d: %0d packets for 6 descriptors", other, packet_sizes[other].size()
          ));
endtask

// HEADER CLOSING A TRUNCATED SYMBOL
// Carrier 0 stops three RE beats into a symbol without TLAST. The next header,
// of closer's carrier, must close it with erased REs and one framing error.
task automatic header_closes_case(input int symbol, input int closer);
  int framing_start[2];
  int framing_end[2];
  desc_s a = make_desc(symbol, 24, 2, 2, 4, 4);
  desc_s b = make_desc(symbol + 1, 16, 1, 2, 2, 2);
  for (int c = 0; c < CARRIERS; c++)
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing_start[c]);
  push_ok(0, a);
  push_ok(closer, b);
  send(0, a, ERR_TRUNCATE, 3, 1);
  send(closer, b);
  drain();
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing_end[c]);
    if (framing_end[c] - framing_start[c] != (c == 0 ? 1 : 0))
      error($sformatf(
            "carrier %0d CNT_FRAMING rose by %0d for a symbol closed by a header of carrier %0d",
            c,
            framing_end[c] - framing_start[c],
            closer
            ));
  end
  if (closer == 0) check_last_sizes(0, '{packet_bytes_of(a), packet_bytes_of(b)});
  else begin
    check_last_sizes(0, '{packet_bytes_of(a)});
    check_last_sizes(closer, '{packet_bytes_of(b)});
  end
endtask

task automatic test_header_closes();
  header_closes_case(2, 0);
  header_closes_case(6, CARRIERS - 1);
endtask

// HEADER BEAT WITH TLAST
// A matched header with TLAST ends its symbol at once, so all of its REs are
// erased. An unmatched one is a dropped packet of one beat.
task automatic test_header_tlast();
  int framing;
  desc_s a = make_desc(2, 16, 2, 2, 4, 4);
  desc_s b = make_desc(3, 16, 2, 2, 4, 4);
  push_ok(0, a);
  push_ok(0, b);
  void'(tb_stim_header(0, a.symbol, 1));
  send(0, b);
  drain();
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, framing);
  if (framing != 1) error($sformatf("CNT_FRAMING %0d after a matched header with TLAST", framing));
  check_last_sizes(0, '{packet_bytes_of(a), packet_bytes_of(b)});

  void'(tb_stim_header(0, 11, 1));
  b.symbol = 4;
  push_ok(0, b);
  send(0, b);
  drain();
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, framing);
  if (framing != 2)
    error($sformatf("CNT_FRAMING %0d after an unmatched header with TLAST", framing));
  check_last_sizes(0, '{packet_bytes_of(a), packet_bytes_of(b), packet_bytes_of(b)});
endtask

// HEADER OF A CARRIER NOT BUILT
// The carrier 1 header names a symbol queued on carrier 0, which it must not
// take.
task automatic test_unbuilt_carrier();
  int value;
  desc_s d = make_desc(6, 16, 1, 2, 4, 4);
  if (CARRIERS > 1) begin
    error("unbuilt_carrier needs the one-carrier build");
    return;
  end
  push_ok(0, d);
  send(1, d);
  send(0, d);
  drain();
  apb_read_mask(tb_reg_addr("CNT_BLOCK", 0), -1, value);
  if (value != 1) error($sformatf("CNT_BLOCK %0d after a carrier 1 packet, expected 1", value));
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, value);
  if (value != 0) error($sformatf("carrier 0 CNT_FRAMING %0d after a carrier 1 packet", value));
  check_last_sizes(0, '{packet_bytes_of(d)});
  if (packet_sizes[0].size() != 1)
    error($sformatf("%0d packets out for one descriptor", packet_sizes[0].size()));
endtask

// PUSH AND ABORT AGAIN WHILE AN ABORT IS IN PROGRESS
// The sink stops with an output packet of carrier 0 open, so the abort beat
// cannot leave and the abort stays in progress until the sink returns.
task automatic test_abort_overlap();
  int value;
  desc_s d = make_desc(1, 64, 2, 2, 4, 4);
  desc_s e = make_desc(2, 16, 1, 2, 4, 4);
  desc_s f = make_desc(3, 16, 1, 2, 4, 4);
  push_ok(0, d);
  push_ok(0, e);
  send(0, d);
  phase = "first output beat";
  while (out_beats[0] == 0) tick();
  sink_hold = 1'b1;
  wait_cycles(4);
  if (!out_open[0]) error("output packet of carrier 0 not open at the abort");

  apb_write(tb_reg_addr("ABORT", 0), 1);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("ABORT reads 0 while the abort beat is held by the sink");

  // Abort again, then push
  apb_write(tb_reg_addr("ABORT", 0), 1);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("ABORT reads 0 after a second abort, abort beat still held");
  push_ok(0, f);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("abort finished before the push, so the push was not during the abort");
  apb_read_mask(tb_reg_addr("QUEUE", 0), -1, value);
  if (value != 1) error($sformatf("QUEUE %0d after a push during the abort, expected 1", value));

  // The sink returns and the abort beat ends the abort
  sink_hold = 1'b0;
  value = 1;
  for (int k = 0; k < 1000 && value[0]; k++) apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (value[0]) error("ABORT still in progress 1000 accesses after the sink returned");
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if (!value[6]) error("abort-finished cause not set");

  send(0, f);
  drain();
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, value);
  if (value != 0) error($sformatf("CNT_FRAMING %0d after the aborts, expected 0", value));
  if (abort_beats[0] != 1) error($sformatf("%0d abort beats, expected 1", abort_beats[0]));
  check_last_sizes(0, '{packet_bytes_of(f)});
endtask

// ROBUSTNESS MIX AT LINE RATE OVER FULL SYMBOLS
// Carrier 0 takes the mix and carrier 1 clean traffic, both at line rate with
// no sink stalls. Every packet is drawn from its own seed, so the second pass
// can send carrier 1's packets alone and compare its output beat for beat.
// The second pass runs the source flat out, which also shows that the LLRs
// do not depend on timing.
task automatic robust_full_pass(input bit mixed, input int symbols, input int num_re,
                                output int sizes[2][$]);
  int pushed[CARRIERS];
  for (int c = 0; c < CARRIERS; c++) begin
    pushed[c] = 0;
    sizes[c].delete();
  end
  set_sink(100);
  closeout_watch = mixed;
  src_re_rate = mixed ? LINE_RATE : 0.0;
  src_tokens = 0.0;
  src_ready_low_cycles = 0;
  src_measure = 1'b1;
  for (int s = 0; s < symbols; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = make_desc(s, num_re, MAX_LAYERS, 4, 4, 4);
      int err = ERR_NONE, arg = 0;
      if (!mixed && c == 0) continue;
      // The symbol with sigma squared of zero has irc=0, so the header carries it
      d.irc = (s + 1) % 2;
      d.cap = 64;
      tb_stim_seed(64'(500 + 16 * c + s));
      tb_stim_option("snr_db", 20.0);
      if (c == 0) begin
        tb_stim_option("sat_frac", 0.02);
        tb_stim_option("rank2_frac", MAX_LAYERS == 4 ? 0.01 : 0.0);
        tb_stim_option("sigma2_zero", s == 1 ? 1.0 : 0.0);
        if (s == 0) begin
          err = ERR_TRUNCATE;
          arg = num_re / 4;  // half of the RE beats
        end
        if (s == 2) begin
          err = ERR_OVERLONG;
          arg = 3;
        end
      end
      wait_queue_room(c, pushed[c], 4);
      push_ok(c, d);
      pushed[c]++;
      send(c, d, err, arg);
      sizes[c].push_back(packet_bytes_of(d));
    end
  wait_source_empty();
  src_measure = 1'b0;
  drain();
  src_re_rate = 0.0;
  closeout_watch = 1'b0;
  $display("MEASURED %s: %s pass, TREADY low %0d cycles", test_name, mixed ? "mixed" : "clean",
           src_ready_low_cycles);
  for (int c = 0; c < CARRIERS; c++) begin
    if (packet_sizes[c].size() != sizes[c].size())
      error($sformatf(
            "carrier %0d: %0d packets out, %0d descriptors",
            c,
            packet_sizes[c].size(),
            sizes[c].size()
            ));
    foreach (packet_sizes[c][k])
    if (k < sizes[c].size() && packet_sizes[c][k] != sizes[c][k])
      error($sformatf(
            "carrier %0d packet %0d: %0d bytes, descriptor gives %0d",
            c,
            k,
            packet_sizes[c][k],
            sizes[c][k]
            ));
  end
endtask

task automatic test_robust_full();
  int other = CARRIERS - 1;
  beat_s first[$];
  int sizes[2][$];
  int symbols = plusarg_int("SYMBOLS", 3);
  int num_re = plusarg_int("RE", MAX_SC);
  int framing;
  if (CARRIERS < 2) begin
    error("robust_full needs the two-carrier build");
    return;
  end
  record_beats = 1'b1;
  robust_full_pass(1'b1, symbols, num_re, sizes);
  final_checks();
  closeout_check(1);
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, framing);
  if (symbols >= 3 && framing != 2)
    error($sformatf("carrier 0 CNT_FRAMING %0d, expected 2 (truncated and overlong)", framing));
  first = recorded[other];
  reset_dut(4);
  recorded[other].delete();
  robust_full_pass(1'b0, symbols, num_re, sizes);
  if (first.size() != recorded[other].size())
    error($sformatf(
          "carrier %0d: %0d beats beside the mix, %0d in the clean run",
          other,
          first.size(),
          recorded[other].size()
          ));
  foreach (first[k])
    if (k < recorded[other].size() && !beats_equal(first[k], recorded[other][k]))
      error($sformatf(
            "carrier %0d beat %0d differs from the clean run\n  mixed %s\n  clean %s",
            other,
            k,
            beat_text(
                first[k]
            ),
            beat_text(
                recorded[other][k]
            )
            ));
  $display("carrier %0d: %0d beats compared with the clean run", other, first.size());
endtask

// WHITENING
// The interferer sits inr dB above the white noise, and the covariance beats
// carry the true covariance of the two. Bit-exact comparison with the model
// is the check, together with the pivot cause of IRQ_STATUS.
function automatic desc_s irc_desc(int symbol, int num_re, int group, int irc);
  desc_s d = make_desc(symbol, num_re, 2, 4, 4, group);
  d.irc = irc;
  return d;
endfunction

task automatic pivot_cause(input int c, input bit want, input string what);
  int value;
  int bit_mask = tb_reg_irq_bit(c, 5);
  drain();
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), bit_mask, value);
  if (((value & bit_mask) != 0) != want)
    error(
        $sformatf(
        "carrier %0d pivot cause %0d after %s, expected %0d", c, (value & bit_mask) != 0, what, want
        ));
  apb_write(tb_reg_addr("IRQ_STATUS", 0), bit_mask);
endtask

task automatic test_irc_interferer();
  set_sink(80);
  for (int s = 0; s < 4; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = irc_desc(s, 96, s % 2 == 0 ? 4 : 12, 1);
      tb_stim_option("snr_db", 25.0);
      tb_stim_option("inr_db", 30.0);
      push_ok(c, d);
      send(c, d);
    end
  drain();
  tb_stim_option("inr_db", PURE_NOISE);
endtask

// A cleared covariance row gives an exactly zero pivot, loaded with the floor.
// White noise alone never reaches the floor.
task automatic pivot_case(input int c, inout int symbol, input int irc, input bit want,
                          input string what);
  desc_s d = irc_desc(symbol, 32, 4, irc);
  symbol = (symbol + 1) % 14;
  push_ok(c, d);
  send(c, d);
  pivot_cause(c, want, what);
endtask

task automatic test_irc_zero_pivot();
  int symbol = 0;
  tb_stim_option("snr_db", 25.0);
  for (int c = 0; c < CARRIERS; c++) begin
    pivot_case(c, symbol, 1, 1'b0, "white noise");
    for (int row = 0; row < 4; row++) begin
      tb_stim_option("zero_pivot", real'(row));
      tb_stim_option("inr_db", row % 2 == 0 ? 30.0 : PURE_NOISE);
      pivot_case(c, symbol, 1, 1'b1, $sformatf("a zero pivot at antenna %0d", row));
    end
    tb_stim_option("zero_pivot", -1.0);
    tb_stim_option("inr_db", PURE_NOISE);

    // An all-zero covariance, the degenerate case
    tb_stim_option("sigma2_zero", 1.0);
    pivot_case(c, symbol, 1, 1'b1, "an all-zero covariance");
    tb_stim_option("sigma2_zero", 0.0);

    // irc=0 never raises the cause, whatever the covariance would be
    tb_stim_option("zero_pivot", 1.0);
    pivot_case(c, symbol, 0, 1'b0, "an irc=0 symbol");
    tb_stim_option("zero_pivot", -1.0);
  end
endtask

// PIVOT CAUSE OF AN ABORTED JOB
// Every group of the job loads the pivot floor. The abort follows the
// packet's TLAST, finishes while the groups are still in the whitening
// factor, and both causes are cleared as soon as it has finished. The model
// raised cause 5 as the groups arrived, so it must stay clear from then on,
// and it does not in this RTL, whose pulse comes when a group's factor is
// combined.
longint irc_pulses[$];  // pivot pulses of tbr_irc on carrier 0

always @(posedge clk) if (rst_n && dut.pivot_flag[0]) irc_pulses.push_back(cycle);

task automatic test_irc_abort_pivot();
  int value;
  int model_value;
  int pivot_mask = tb_reg_irq_bit(0, 5);
  int status_addr = tb_reg_addr("IRQ_STATUS", 0);
  longint finished;
  desc_s d = irc_desc(0, 8, 4, 1);
  tb_stim_option("snr_db", 25.0);
  tb_stim_option("inr_db", PURE_NOISE);
  tb_stim_option("zero_pivot", 0.0);
  push_ok(0, d);
  send(0, d);
  wait_source_empty();
  irc_pulses.delete();
  apb_write(tb_reg_addr("ABORT", 0), 1);
  value = 1;
  abort_wait(1, "", value);
  finished = cycle;
  apb_read_mask(status_addr, 0, value);
  if (!value[6]) error("abort-finished cause not set");
  apb_write(status_addr, pivot_mask | tb_reg_irq_bit(0, 6));
  wait_cycles(400);
  apb_read_mask(status_addr, 0, value);
  void'(tbr_dpi_model_apb_read(model, status_addr, model_value));
  $write("abort finished at cycle %0d, tbr_irc pivot pulses of carrier 0 at cycles", finished);
  foreach (irc_pulses[k]) $write(" %0d", irc_pulses[k]);
  $display("");
  if ((value & pivot_mask) != (model_value & pivot_mask))
    error($sformatf("pivot cause %0d after the abort and the clear, model %0d",
                    (value & pivot_mask) != 0, (model_value & pivot_mask) != 0));

  // A new job ends the expected prefix of the aborted one
  tb_stim_option("zero_pivot", -1.0);
  d = make_desc(1, 16, 1, 2, 4, 4);
  push_ok(0, d);
  send(0, d);
  drain();
endtask

// irc is a descriptor field, so the modes alternate by symbol. The carriers
// run in opposite phase and the source never pauses, so consecutive packets
// on the stream alternate too.
task automatic test_irc_alternate();
  int pushed[CARRIERS];
  set_sink(75);
  for (int c = 0; c < CARRIERS; c++) pushed[c] = 0;
  tb_stim_option("snr_db", 25.0);
  tb_stim_option("inr_db", 20.0);
  for (int s = 0; s < 10; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = irc_desc(s, s % 3 == 0 ? 36 : 24, s % 3 == 0 ? 12 : 4, (s + c) % 2);
      wait_queue_room(c, pushed[c], DESC_DEPTH);
      push_ok(c, d);
      pushed[c]++;
      send(c, d);
    end
  drain();
  tb_stim_option("inr_db", PURE_NOISE);
endtask

// BACK-TO-BACK HEADERS
// A round queues all its descriptors before its first beat is offered, so at
// a source rate of 100% no beat of the round is idle. Each descriptor is sent
// whole, as a lone header that the next header closes, as a header with
// TLAST, or not at all, in which case a later header of its carrier closes it
// out. Every descriptor gives one packet of num_re REs in queue order, and
// each one not sent whole counts one framing error.
localparam int B2B_WHOLE = 0;
localparam int B2B_LONE = 1;
localparam int B2B_TLAST = 2;
localparam int B2B_SKIP = 3;

typedef struct {
  int    carrier;
  desc_s d;
  int    how;
} b2b_item_s;

b2b_item_s b2b_items[$];
int b2b_sizes[CARRIERS][$];
int b2b_framing[CARRIERS];
int b2b_pairs_sent;  // header beats queued right behind a header beat
bit b2b_header_last;  // the last beat queued was a header

// Input monitor
bit b2b_measure;
longint b2b_cycle;
longint b2b_prev_cycle;
bit [1:0] b2b_prev_kind;
bit b2b_prev_last;
int b2b_prev_carrier;
int b2b_header_pairs;  // header behind a header, in stream order
int b2b_after_header;  // header in the cycle after a header
int b2b_after_header_same;  // same, both of one carrier
int b2b_after_tlast;  // header in the cycle after a TLAST beat
int b2b_after_group;  // channel beat in the cycle after an RE beat

always @(posedge clk) begin
  b2b_cycle <= b2b_cycle + 1;
  if (!rst_n) begin
    b2b_cycle <= 1;
    b2b_prev_cycle <= 0;
    b2b_header_pairs <= 0;
    b2b_after_header <= 0;
    b2b_after_header_same <= 0;
    b2b_after_tlast <= 0;
    b2b_after_group <= 0;
  end else if (b2b_measure && s_tvalid && s_tready) begin
    if (b2b_prev_cycle > 0 && s_tuser[1:0] == 2'd0 && b2b_prev_kind == 2'd0)
      b2b_header_pairs <= b2b_header_pairs + 1;
    if (b2b_prev_cycle == b2b_cycle - 1) begin
      if (s_tuser[1:0] == 2'd0 && b2b_prev_kind == 2'd0) begin
        b2b_after_header <= b2b_after_header + 1;
        if (int'(s_tdata[0]) == b2b_prev_carrier)
          b2b_after_header_same <= b2b_after_header_same + 1;
      end
      if (s_tuser[1:0] == 2'd0 && b2b_prev_last) b2b_after_tlast <= b2b_after_tlast + 1;
      if (s_tuser[1:0] == 2'd1 && b2b_prev_kind == 2'd3 && !b2b_prev_last)
        b2b_after_group <= b2b_after_group + 1;
    end
    b2b_prev_cycle <= b2b_cycle;
    b2b_prev_kind  <= s_tuser[1:0];
    b2b_prev_last  <= s_tlast;
    if (s_tuser[1:0] == 2'd0) b2b_prev_carrier <= int'(s_tdata[0]);
  end
end

function automatic void b2b_add(int c, desc_s d, int how, int irc = 0);
  b2b_item_s item;
  item.carrier = c;
  item.d = d;
  item.d.irc = irc;
  item.how = how;
  b2b_items.push_back(item);
endfunction

// Descriptors first, then every beat of the round at once
task automatic b2b_round();
  src_enable = 1'b0;
  foreach (b2b_items[k]) push_ok(b2b_items[k].carrier, b2b_items[k].d);
  foreach (b2b_items[k]) begin
    int c = b2b_items[k].carrier;
    desc_s d = b2b_items[k].d;
    case (b2b_items[k].how)
      B2B_WHOLE: send(c, d);
      B2B_LONE:  void'(tb_stim_header(c, d.symbol, 0));
      B2B_TLAST: void'(tb_stim_header(c, d.symbol, 1));
      default:   ;
    endcase
    if (b2b_items[k].how != B2B_SKIP) begin
      if (b2b_header_last) b2b_pairs_sent++;
      b2b_header_last = b2b_items[k].how != B2B_WHOLE;
    end
    b2b_sizes[c].push_back(packet_bytes_of(d));
    if (b2b_items[k].how != B2B_WHOLE) b2b_framing[c]++;
  end
  b2b_items.delete();
  src_enable = 1'b1;
  wait_source_empty();
  wait_cycles(8);
endtask

function automatic desc_s b2b_random_desc(int symbol);
  desc_s d;
  int qams[5] = '{2, 4, 6, 8, 10};
  d.symbol = symbol;
  d.layers = 1 + tb_stim_random(MAX_LAYERS);
  d.rx = d.layers < 2 ? 2 + tb_stim_random(3) : d.layers + tb_stim_random(5 - d.layers);
  d.qam = qams[tb_stim_random(MAX_QAM_BITS/2)];
  d.group = 1 + tb_stim_random(4);
  d.num_re = d.group * (1 + tb_stim_random(3));
  d.first_sc = tb_stim_random(MAX_SC - d.num_re + 1);
  d.list = 1 + tb_stim_random(LEAF_MAX);
  d.cap = tb_stim_random(4) == 0 ? 1 + tb_stim_random(MAX_CAP) : 32;
  d.llr_shift = tb_stim_random(8);
  d.irc = tb_stim_random(2);
  return d;
endfunction

// Up to a full queue per carrier, carriers merged at random. A symbol is
// reused only right behind a descriptor that its header takes, so a skipped
// descriptor never matches a later header. The last descriptor of each
// carrier has a header, and the round ends with a whole packet.
task automatic b2b_random_round();
  b2b_item_s lists[CARRIERS][$];
  int next[CARRIERS];
  for (int c = 0; c < CARRIERS; c++) begin
    int symbols[14];
    int count = 1 + tb_stim_random(DESC_DEPTH);
    int symbol_index = 0;
    foreach (symbols[k]) symbols[k] = k;
    for (int k = 13; k > 0; k--) begin
      int j = tb_stim_random(k + 1);
      int t = symbols[k];
      symbols[k] = symbols[j];
      symbols[j] = t;
    end
    for (int k = 0; k < count; k++) begin
      b2b_item_s item;
      int symbol = symbols[symbol_index];
      if (k > 0 && lists[c][k-1].how != B2B_SKIP && tb_stim_random(4) == 0)
        symbol = lists[c][k-1].d.symbol;
      else symbol_index++;
      item.carrier = c;
      item.d = b2b_random_desc(symbol);
      item.how = tb_stim_random(k == count - 1 ? 3 : 4);
      lists[c].push_back(item);
    end
    next[c] = 0;
  end
  while (next[0] < lists[0].size() || next[CARRIERS-1] < lists[CARRIERS-1].size()) begin
    int c = tb_stim_random(CARRIERS);
    if (next[c] == lists[c].size()) c = CARRIERS - 1 - c;
    b2b_items.push_back(lists[c][next[c]]);
    next[c]++;
  end
  b2b_items[b2b_items.size()-1].how = B2B_WHOLE;
  b2b_round();
endtask

task automatic b2b_check(input string label);
  int value;
  drain();
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, value);
    if (value != b2b_framing[c])
      error($sformatf(
            "%s: carrier %0d CNT_FRAMING %0d, expected %0d", label, c, value, b2b_framing[c]));
    check_all_sizes(c, b2b_sizes[c]);
  end
endtask

task automatic test_b2b_headers(input bit stalls);
  int c1 = CARRIERS - 1;
  int rounds = plusarg_int("ROUNDS", 12);
  for (int c = 0; c < CARRIERS; c++) b2b_framing[c] = 0;
  b2b_pairs_sent  = 0;
  b2b_header_last = 1'b0;
  if (stalls) begin
    src_rate = 60;
    set_sink(70);
  end else begin
    src_rate = 100;
    set_sink(100);
  end
  tb_stim_option("snr_db", 25.0);
  tb_stim_option("inr_db", 20.0);
  b2b_measure = 1'b1;

  // Whole symbols, groups of one to three REs, each header behind a TLAST
  b2b_add(0, make_desc(0, 4, 1, 2, 4, 1), B2B_WHOLE);
  b2b_add(0, make_desc(1, 2, MAX_LAYERS, 4, MAX_QAM_BITS, 1), B2B_WHOLE, 1);
  b2b_add(0, make_desc(2, 3, 1, 2, 2, 3), B2B_WHOLE);
  b2b_add(0, make_desc(3, 4, 2, 3, 6, 2), B2B_WHOLE, 1);
  b2b_round();
  b2b_check("whole symbols");

  // Headers behind headers of one carrier, with a full queue
  b2b_add(0, make_desc(4, 2, 1, 2, 4, 1), B2B_LONE);
  b2b_add(0, make_desc(5, 2, 2, 2, 4, 2), B2B_LONE, 1);
  b2b_add(0, make_desc(5, 4, 1, 4, 6, 1), B2B_WHOLE, 1);
  b2b_add(0, make_desc(6, 3, 2, 2, 2, 3), B2B_TLAST);
  b2b_add(0, make_desc(7, 2, 1, 2, 4, 1), B2B_WHOLE);
  b2b_add(0, make_desc(8, 4, 2, 4, 4, 2), B2B_SKIP);
  b2b_add(0, make_desc(9, 1, 1, 2, 2, 1), B2B_LONE);
  b2b_add(0, make_desc(10, 2, MAX_LAYERS, 4, MAX_QAM_BITS, 2), B2B_WHOLE);
  b2b_round();
  b2b_check("headers behind headers");

  // Close-outs ahead of a lone header, then one symbol number twice in a row
  b2b_add(0, make_desc(11, 2, 1, 2, 4, 2), B2B_SKIP);
  b2b_add(0, make_desc(12, 3, 2, 2, 4, 1), B2B_SKIP, 1);
  b2b_add(0, make_desc(13, 2, 1, 3, 2, 1), B2B_LONE);
  b2b_add(0, make_desc(0, 2, 2, 2, 6, 2), B2B_TLAST, 1);
  b2b_add(0, make_desc(1, 2, 1, 2, 4, 1), B2B_LONE);
  b2b_add(0, make_desc(1, 4, 1, 2, 4, 2), B2B_WHOLE);
  b2b_round();
  b2b_check("close-outs");

  // The carriers alternate packet by packet
  if (CARRIERS > 1) begin
    b2b_add(0, make_desc(0, 2, 1, 2, 4, 1), B2B_WHOLE);
    b2b_add(c1, make_desc(0, 2, 2, 4, 4, 1), B2B_WHOLE, 1);
    b2b_add(0, make_desc(1, 2, 2, 2, 4, 2), B2B_LONE);
    b2b_add(c1, make_desc(1, 3, 1, 2, 2, 1), B2B_LONE);
    b2b_add(0, make_desc(2, 2, 1, 2, 2, 1), B2B_TLAST);
    b2b_add(c1, make_desc(2, 2, 1, 2, 4, 2), B2B_TLAST);
    b2b_add(0, make_desc(3, 4, 2, 4, 6, 2), B2B_SKIP);
    b2b_add(c1, make_desc(4, 2, 4, 4, 4, 1), B2B_LONE, 1);
    b2b_add(0, make_desc(4, 1, 1, 2, 4, 1), B2B_LONE);
    b2b_add(c1, make_desc(4, 2, 1, 2, 10, 2), B2B_WHOLE);
    b2b_add(0, make_desc(5, 3, 3, 4, 4, 3), B2B_WHOLE, 1);
    b2b_add(c1, make_desc(5, 2, 1, 2, 2, 1), B2B_SKIP);
    b2b_add(c1, make_desc(6, 2, 2, 3, 8, 1), B2B_WHOLE);
    b2b_round();
    b2b_check("alternating carriers");
  end

  // Random rounds, some REs saturated
  tb_stim_option("sat_frac", 0.05);
  tb_stim_option("rank2_frac", MAX_LAYERS == 4 ? 0.2 : 0.0);
  for (int k = 0; k < rounds; k++) b2b_random_round();
  b2b_check("random rounds");
  b2b_measure = 1'b0;

  $display(
      "MEASURED %s: %0d headers behind a header, %0d of them in the next cycle (same carrier %0d)",
      test_name, b2b_header_pairs, b2b_after_header, b2b_after_header_same);
  if (b2b_header_pairs != b2b_pairs_sent)
    error($sformatf(
          "%0d headers accepted right behind a header, the stimulus queued %0d",
          b2b_header_pairs,
          b2b_pairs_sent
          ));
  if (b2b_pairs_sent == 0) error("the stimulus queued no header behind a header");
  $display(
      "MEASURED %s: headers in the cycle after a TLAST %0d, channel beats after an RE beat %0d",
      test_name, b2b_after_tlast, b2b_after_group);
  if (!stalls && (b2b_after_header_same == 0 || b2b_after_tlast == 0 || b2b_after_group == 0))
    error("no header accepted right behind a header, a TLAST or a group's last beat");
endtask

// RESULT SELECTION IN TBR_LLR
// A round sends each carrier a truncated symbol closed out with 126 erased
// REs, a noise symbol at cap 64, a symbol of noise REs at cap 1, which all
// make the same four greedy expansions, and a second truncated symbol. The
// sink is held off until the erased REs hold every reorder slot, so the
// searched REs queue in tbr_disp. When the sink returns, tbr_disp loads them
// back to back as slots free, and the short searches finish within a few
// cycles of each other on many engines, together with the long ones loaded
// just before and the erased REs behind them in the bypass. Between the
// holds the sink stalls at random.
localparam int SELECT_GROUP = 8;
localparam int SELECT_RE = 64;

function automatic void llr_figures_clear();
  llr_takes = 0;
  llr_stale = 0;
  llr_busy_max = 0;
  llr_busy_cycles = 0;
  llr_mixed_cycles = 0;
  llr_backlog_cycles = 0;
  llr_backlog_takes = 0;
  llr_wait_max = 0;
  for (int c = 0; c < CARRIERS; c++) llr_records[c] = 0;
endfunction

// Four descriptors per carrier, the carriers alternating, so that both fill
// their reorder slots before the front end backs up
function automatic void select_kinds(input int symbol, output desc_s kinds[4]);
  kinds[0] = make_desc(symbol % 14, REORDER_DEPTH, 2, 2, MAX_QAM_BITS, SELECT_GROUP);
  kinds[1] = make_desc((symbol + 1) % 14, SELECT_RE, 2, 2, MAX_QAM_BITS, SELECT_GROUP);
  kinds[2] = make_desc((symbol + 2) % 14, SELECT_RE, 2, 2, 4, SELECT_GROUP);
  kinds[3] = make_desc((symbol + 3) % 14, 6 * SELECT_GROUP, 2, 2, MAX_QAM_BITS, SELECT_GROUP);
  kinds[1].cap = 64;
  kinds[2].cap = 1;
endfunction

task automatic select_push(input int symbol);
  desc_s kinds[4];
  select_kinds(symbol, kinds);
  for (int c = 0; c < CARRIERS; c++) foreach (kinds[k]) push_ok(c, kinds[k]);
endtask

task automatic select_send(input int symbol);
  desc_s kinds[4];
  select_kinds(symbol, kinds);
  tb_stim_option("noise_only", 1.0);
  foreach (kinds[k])
    for (int c = 0; c < CARRIERS; c++) begin
      if (k == 0 || k == 3) send(c, kinds[k], ERR_TRUNCATE, 1);
      else send(c, kinds[k]);
    end
endtask

task automatic select_round(input int symbol);
  select_push(symbol);
  select_send(symbol);
endtask

function automatic bit select_slots_full();
  for (int c = 0; c < CARRIERS; c++) if (slots_held[c] < REORDER_DEPTH) return 1'b0;
  return 1'b1;
endfunction

// Holds the sink off until every carrier holds all its reorder slots, as the
// engine monitor counts them
task automatic select_hold();
  longint start = cycle;
  bit full = 1'b0;
  phase = "sink held";
  sink_hold = 1'b1;
  while (!full && cycle - start < 4000) begin
    tick();
    full = select_slots_full();
  end
  if (!full) error("the reorder slots never filled while the sink was held");
  $display("sink held for %0d cycles", cycle - start);
  sink_hold = 1'b0;
  set_sink(55, 211, 90);
endtask

// Every RE the model gives a carrier left tbr_llr exactly once and reached
// the output
function automatic void select_re_check(input int c);
  int sat, rank, cap, pos, count = 0, missing = 0;
  for (int i = 0; tbr_dpi_model_re_flags(model, c, i, sat, rank, cap, pos) != 0; i++) begin
    count++;
    if (pos < 0 || pos >= out_cycle[c].size() || out_cycle[c][pos] < 0) missing++;
  end
  $display("carrier %0d: %0d REs from the model, %0d LLR records from tbr_llr", c, count,
           llr_records[c]);
  if (longint'(count) != llr_records[c])
    error($sformatf(
          "carrier %0d: tbr_llr sent %0d LLR records for %0d REs", c, llr_records[c], count));
  if (missing != 0) error($sformatf("carrier %0d: %0d REs never left the block", c, missing));
endfunction

function automatic void select_report(input int least_offering);
  $display(
      "MEASURED %s: %0d records taken (%0d stale), at most %0d engines offering at once, %0d cycles with half or more",
      test_name, llr_takes, llr_stale, llr_busy_max, llr_busy_cycles);
  $display(
      "MEASURED %s: %0d cycles with the bypass and an engine offering, %0d backlog cycles with %0d takes, longest wait %0d cycles",
      test_name, llr_mixed_cycles, llr_backlog_cycles, llr_backlog_takes, llr_wait_max);
  if (llr_busy_max < least_offering)
    error($sformatf("at most %0d of %0d engines offered a result at once", llr_busy_max, NUM_ENGINES
          ));
  if (llr_mixed_cycles == 0) error("the bypass never met an engine result");
  if (llr_backlog_cycles == 0) error("no record waited at tbr_llr");
endfunction

task automatic test_result_select(input int rounds);
  llr_figures_clear();
  engine_monitor_clear();
  engine_measure = 1'b1;
  tb_stim_option("noise_only", 1.0);
  for (int round = 0; round < rounds; round++) begin
    select_round(4 * round);
    select_hold();
    wait_source_empty();
  end
  drain();
  engine_measure = 1'b0;
  select_report(NUM_ENGINES / 2);
  for (int c = 0; c < CARRIERS; c++) begin
    int framing;
    select_re_check(c);
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing);
    if (framing != 2 * rounds)
      error($sformatf(
            "carrier %0d CNT_FRAMING %0d after %0d truncated symbols", c, framing, 2 * rounds));
  end
endtask

// Carrier 0 is aborted in the first cycle in which a quarter of the engines
// offer a result and three or more records of carrier 0 wait at tbr_llr, so some are
// taken stale. They must give no LLR record and no refund. The rounds run as
// in result_select, with every descriptor pushed ahead, so that no APB access
// is in progress when the abort comes.
task automatic select_abort(input int victim);
  int value;
  $display(
      "abort at cycle %0d: %0d engines offering, %0d records of carrier %0d waiting at tbr_llr",
      cycle, llr_offering, llr_waiting[victim], victim);
  apb_write(tb_reg_addr("ABORT", 0), 1 << victim);
  value = 1 << victim;
  abort_wait(1 << victim, "", value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if (!value[8*victim+6]) error("abort-finished cause not set");
endtask

task automatic abort_tick(input int victim, inout bit done);
  tick();
  if (!done && llr_waiting[victim] >= 3 && 4 * llr_offering >= NUM_ENGINES) begin
    done = 1'b1;
    sink_hold = 1'b0;
    select_abort(victim);
  end
endtask

task automatic test_result_select_abort();
  int victim = 0;
  int other = CARRIERS - 1;
  longint start;
  bit done = 1'b0;
  desc_s d;
  llr_figures_clear();
  engine_monitor_clear();
  engine_measure = 1'b1;
  for (int round = 0; round < 2; round++) select_push(4 * round);
  for (int round = 0; round < 2; round++) begin
    select_send(4 * round);
    phase = "sink held";
    start = cycle;
    sink_hold = 1'b1;
    while (!done && !select_slots_full() && cycle - start < 4000) abort_tick(victim, done);
    sink_hold = 1'b0;
    set_sink(55, 211, 90);
    phase = "source empty";
    while (!done && (tb_src_pending() > 0 || src_have || s_tvalid)) abort_tick(victim, done);
  end
  phase = "abort point";
  start = cycle;
  while (!done && cycle - start < 4000) abort_tick(victim, done);
  engine_measure = 1'b0;
  if (!done)
    error("never a quarter of the engines offering with three records of carrier 0 waiting");

  // The aborted carrier takes a new job normally
  tb_stim_option("noise_only", 0.0);
  d = make_desc(9, 16, 1, 2, 4, 4);
  push_ok(victim, d);
  send(victim, d);
  drain();

  select_report(NUM_ENGINES / 4);
  if (llr_stale == 0) error("no stale record reached tbr_llr");
  if (abort_beats[victim] > 1)
    error($sformatf("carrier %0d sent %0d abort beats", victim, abort_beats[victim]));
  check_last_sizes(victim, '{packet_bytes_of(d)});
  if (other != victim) begin
    if (packet_sizes[other].size() != 8)
      error($sformatf(
            "carrier %0d: %0d packets for 8 descriptors", other, packet_sizes[other].size()));
    select_re_check(other);
  end
endtask

// PUSH AND HEADER OF ONE CARRIER IN THE SAME CYCLE
// Each run starts from reset with the staging registers of carrier c set and
// a packet of the same symbol held back. The PUSH starts at a fixed cycle and
// the packet is released so that its header is accepted at a chosen distance
// from the cycle in which the PUSH completes. A header accepted up to that
// cycle must miss the new descriptor, so its packet is dropped with one
// framing error and the descriptor waits for the next header. A header one
// cycle later takes it.
localparam int COLLIDE_START = 2;  // cycles from the run's base to the APB access
localparam int COLLIDE_LIMIT = 2000;

// Releases the held source in cycle release_at after base and returns the
// cycle in which the next header of carrier c is accepted, or -1
task automatic release_header(input int c, input longint base, input int release_at,
                              output longint header_at);
  int seen = hdr_seen[c];
  header_at = -1;
  while (cycle < base + longint'(release_at)) tick();
  src_enable = 1'b1;
  for (int k = 0; k < COLLIDE_LIMIT && hdr_seen[c] == seen; k++) tick();
  if (hdr_seen[c] != seen) header_at = cycle;
endtask

task automatic push_header_run(input int c, input int release_at, output longint delta);
  desc_s d = make_desc(5, 8, 1, 2, 4, 4);
  longint base, done_at, header_at;
  int framing, queued, status;
  bit missed;
  reset_dut(4);
  staging_write(c, d);
  src_enable = 1'b0;
  send(c, d);
  base = cycle;
  fork
    release_header(c, base, release_at, header_at);
    begin
      wait_cycles(COLLIDE_START);
      apb_write(tb_reg_addr("PUSH", c), 1);
      done_at = cycle;
    end
  join
  delta = header_at < 0 ? longint'(COLLIDE_LIMIT) : header_at - done_at;
  if (header_at < 0) error($sformatf("carrier %0d header never accepted", c));
  apb_read_mask(tb_reg_addr("PUSH_STATUS", c), -1, status);
  drain();

  // Up to the completion cycle the header misses the new entry
  missed = delta <= 0;
  apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing);
  apb_read_mask(tb_reg_addr("QUEUE", c), -1, queued);
  $display("carrier %0d header %0d cycles after the PUSH completed: CNT_FRAMING %0d, QUEUE %0d",
           c, delta, framing, queued);
  if (framing != (missed ? 1 : 0) || queued != (missed ? 1 : 0) ||
      packet_sizes[c].size() != (missed ? 0 : 1))
    error($sformatf(
          "carrier %0d header %0d cycles after the PUSH completed: CNT_FRAMING %0d, QUEUE %0d, %0d packets, expected %0d, %0d and %0d",
          c,
          delta,
          framing,
          queued,
          packet_sizes[c].size(),
          missed ? 1 : 0,
          missed ? 1 : 0,
          missed ? 0 : 1
          ));

  // The entry left queued serves the next header
  if (missed) begin
    send(c, d);
    drain();
    check_last_sizes(c, '{packet_bytes_of(d)});
  end
endtask

task automatic test_push_header();
  for (int c = 0; c < CARRIERS; c++) begin
    longint span, delta;
    longint wants[$];
    bit seen_before = 1'b0, seen_same = 1'b0, seen_after = 1'b0;

    // A late header gives the length of the PUSH access
    push_header_run(c, 60, delta);
    span = 62 - delta;
    $display("carrier %0d PUSH completes %0d cycles after the run's base", c, span);
    wants = '{longint'(COLLIDE_START) - span, longint'(COLLIDE_START) + 1 - span, -1, 0, 1, 2};
    if (span > longint'(COLLIDE_START) + 4)
      wants.push_back((longint'(COLLIDE_START) + 1 - span) / 2);

    // The cycle before the access starts, its setup cycle, a wait state and
    // the cycles around its completion
    foreach (wants[k]) begin
      push_header_run(c, int'(span + wants[k] - 2), delta);
      if (delta < 0) seen_before = 1'b1;
      if (delta == 0) seen_same = 1'b1;
      if (delta == 1) seen_after = 1'b1;
    end
    if (!(seen_before && seen_same && seen_after))
      error($sformatf(
            "carrier %0d headers never met the PUSH before, in and after its completion cycle (%0d%0d%0d)",
            c,
            seen_before,
            seen_same,
            seen_after
            ));
  end
endtask

// ABORT AND HEADER IN THE SAME CYCLE
// As push_header with an ABORT write in place of the PUSH. The header's
// carrier has its descriptor queued. When the abort names that carrier, the
// packet of a header accepted up to the abort's completion cycle is dropped
// without a framing error, and a header one cycle later finds the queue empty
// and counts one. An abort of the other carrier leaves the packet alone.
// Either way the victim then takes a new job.
task automatic abort_header_run(input int victim, input int c, input int release_at,
                                output longint delta);
  desc_s d = make_desc(5, 8, 1, 2, 4, 4);
  desc_s e = make_desc(6, 8, 1, 2, 4, 4);
  longint base, done_at, header_at;
  int framing, value;
  bit hit = victim == c;
  reset_dut(4);
  push_ok(c, d);
  src_enable = 1'b0;
  send(c, d);
  base = cycle;
  fork
    release_header(c, base, release_at, header_at);
    begin
      wait_cycles(COLLIDE_START);
      apb_write(tb_reg_addr("ABORT", 0), 1 << victim);
      done_at = cycle;
    end
  join
  delta = header_at < 0 ? longint'(COLLIDE_LIMIT) : header_at - done_at;
  if (header_at < 0) error($sformatf("carrier %0d header never accepted", c));

  // The abort finishes and raises its cause
  value = 1 << victim;
  for (int k = 0; k < 1000 && value[victim]; k++)
    apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (value[victim]) error("ABORT still in progress after 1000 accesses");
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if (!value[8*victim+6]) error("abort-finished cause not set");
  drain();

  apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing);
  $display("abort of carrier %0d, header of carrier %0d %0d cycles after it: CNT_FRAMING %0d, %0d packets",
           victim, c, delta, framing, packet_sizes[c].size());
  if (framing != (hit && delta > 0 ? 1 : 0) || packet_sizes[c].size() != (hit ? 0 : 1))
    error($sformatf(
          "abort of carrier %0d, header of carrier %0d %0d cycles after it: CNT_FRAMING %0d and %0d packets, expected %0d and %0d",
          victim,
          c,
          delta,
          framing,
          packet_sizes[c].size(),
          hit && delta > 0 ? 1 : 0,
          hit ? 0 : 1
          ));

  // The victim carries on
  push_ok(victim, e);
  send(victim, e);
  drain();
  check_last_sizes(victim, '{packet_bytes_of(e)});
endtask

task automatic test_abort_header();
  for (int victim = 0; victim < CARRIERS; victim++)
    for (int c = 0; c < CARRIERS; c++) begin
      longint span, delta;
      bit seen_before = 1'b0, seen_same = 1'b0, seen_after = 1'b0;
      abort_header_run(victim, c, 60, delta);
      span = 62 - delta;
      for (longint want = -2; want <= 2; want++) begin
        abort_header_run(victim, c, int'(span + want - 2), delta);
        if (delta < 0) seen_before = 1'b1;
        if (delta == 0) seen_same = 1'b1;
        if (delta == 1) seen_after = 1'b1;
      end
      if (!(seen_before && seen_same && seen_after))
        error($sformatf(
              "headers of carrier %0d never met the abort of carrier %0d before, in and after its cycle (%0d%0d%0d)",
              c,
              victim,
              seen_before,
              seen_same,
              seen_after
              ));
    end
endtask

// RESET WITH EVERY REGISTER AWAY FROM ITS RESET VALUE
// Before the reset every register holds a value other than its reset value,
// both carriers have descriptors queued and an output packet open, the sink
// is held, carrier 0's abort waits for the sink and a PUSH is in progress. In
// the first cycle after reset a header is presented and a PUSH starts. The
// header must be accepted in that cycle, and the PUSH of the cleared staging
// registers must be rejected for num_re. Every register is then read against
// the model, with no access other than a PUSH holding PREADY low, and nothing
// of the jobs before the reset may leave.
task automatic test_reset_state();
  int c1 = CARRIERS - 1;
  int value, status;
  bit both_open = 1'b0;
  desc_s d;
  longint start;

  // Reject, framing, block framing and saturation events
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), -1);
  for (int c = 0; c < CARRIERS; c++) begin
    push(c, make_desc(14, 16, 1, 2, 4, 4), status);
    void'(tb_stim_header(c, 13, 1));
  end
  void'(tb_stim_junk(0, 1, 1));
  tb_stim_option("sat_frac", 0.3);
  set_sink(30);
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      d = make_desc(s, 96, MAX_LAYERS, 4, 4, 4);
      push_ok(c, d);
      send(c, d);
    end
  for (int c = 0; c < CARRIERS; c++) push_ok(c, make_desc(9, 16, 1, 2, 4, 4));

  // Both output packets open, then the sink stops
  phase = "output packets open";
  start = cycle;
  while (!both_open && cycle - start < 20000) begin
    tick();
    if (out_open[0] && out_open[c1]) begin
      sink_hold = 1'b1;
      wait_cycles(4);
      both_open = out_open[0] && out_open[c1];
      if (!both_open) sink_hold = 1'b0;
    end
  end
  sink_hold = 1'b1;
  if (!both_open) error("the output packets of both carriers were never open at once");

  // Carrier 0's abort cannot finish while its abort beat is held
  apb_write(tb_reg_addr("ABORT", 0), 1);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("ABORT reads 0 while the abort beat is held by the sink");
  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, make_desc(10, 16, 1, 2, 4, 4));
    push(c, make_desc(15, 16, 1, 2, 4, 4), status);
  end
  staging_write(0, make_desc(11, 24, 1, 2, 4, 4));
  apb_read_mask(tb_reg_addr("QUEUE", c1), -1, value);
  if (value == 0) error($sformatf("carrier %0d queue empty before the reset", c1));

  // Reset one cycle into a PUSH, with a header waiting to follow it
  fork
    apb_write(tb_reg_addr("PUSH", 0), 1);
  join_none
  tick();
  reset_request = 5;
  tick();
  if (rst_n) error("reset not asserted");
  tb_src_clear();
  src_have = 1'b0;
  tb_stim_option("sat_frac", 0.0);
  d = make_desc(3, 16, 1, 2, 4, 4);
  send(0, d);
  while (!rst_n || reset_request > 0) tick();

  // First cycle after reset
  if (!s_tvalid) error("no header presented in the first cycle after reset");
  if (!s_tready) error("o_s_tready low in the first cycle after reset");
  fork
    begin
      tick();
      if (hdr_seen[0] != 1) error("header presented in the first cycle after reset not accepted");
    end
  join_none
  apb_write(tb_reg_addr("PUSH", 0), 1);
  apb_read_mask(tb_reg_addr("PUSH_STATUS", 0), -1, status);
  if (status != 3)
    error($sformatf("PUSH of the cleared staging registers gave code %0d, expected 3", status));
  apb_read_mask(tb_reg_addr("ABORT", 0), -1, value);
  if (value != 0) error($sformatf("ABORT reads %08x after reset", value));
  if (irq) error("o_irq high after reset");

  // Every address against the model
  wait_source_empty();
  wait_cycles(32);
  for (int k = 0; k < 128; k++) begin
    bit slverr;
    apb_access(1'b0, 4 * k, 0, 4'h0, -1, value, slverr);
  end
  apb_read_mask(tb_reg_addr("CNT_FRAMING", 0), -1, value);
  if (value != 1) error($sformatf("CNT_FRAMING %0d after the header with no descriptor", value));

  // Nothing of the jobs before the reset leaves
  sink_hold = 1'b0;
  set_sink(100);
  wait_cycles(3000);
  for (int c = 0; c < CARRIERS; c++)
    if (out_beats[c] != 0)
      error($sformatf("carrier %0d sent %0d beats after the reset", c, out_beats[c]));

  // Traffic resumes
  d = make_desc(4, 24, MAX_LAYERS, 4, 6, 4);
  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, d);
    send(c, d);
  end
  drain();
  for (int c = 0; c < CARRIERS; c++) check_all_sizes(c, '{packet_bytes_of(d)});
endtask

// PER-CARRIER COUNTER CLEAR AND IRQ W1C IN THE CYCLE OF AN EVENT
// As cnt_clear, for a framing error, a saturated RE, a search that hits its
// cap and a rank-flagged group, and for the pivot and abort causes, which have
// no counter. Each run starts from reset with the same stimulus, so the event
// comes in the same cycle, found from o_irq with only its cause enabled.
localparam int EVENT_FRAMING = 0;
localparam int EVENT_SAT = 1;
localparam int EVENT_CAP = 2;
localparam int EVENT_RANK = 3;
localparam int EVENT_PIVOT = 4;
localparam int EVENT_ABORT = 5;
localparam int EVENT_WINDOW = 4000;
localparam int ABORT_RELEASE = 24;  // sink returns, so the abort beat can leave

function automatic string event_counter(int kind);
  case (kind)
    EVENT_FRAMING: return "CNT_FRAMING";
    EVENT_SAT: return "CNT_SAT";
    EVENT_CAP: return "CNT_CAP";
    EVENT_RANK: return "CNT_RANK";
    default: return "";
  endcase
endfunction

function automatic int event_cause(int kind);
  case (kind)
    EVENT_FRAMING: return 1;
    EVENT_SAT: return 2;
    EVENT_CAP: return 4;
    EVENT_RANK: return 3;
    EVENT_PIVOT: return 5;
    default: return 6;
  endcase
endfunction

task automatic carrier_event_run(input int c, input int kind, input int clear_offset,
                                 input bit clear_irq, output longint irq_cycle, output int count,
                                 output int status);
  int counter = event_counter(kind) == "" ? -1 : tb_reg_addr(event_counter(kind), c);
  int cause = tb_reg_irq_bit(c, event_cause(kind));
  desc_s d = make_desc(5, 1, MAX_LAYERS, 4, 4, 1);
  longint start;
  reset_dut(4);
  tb_stim_seed(91);
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), cause);
  case (kind)
    EVENT_FRAMING: void'(tb_stim_header(c, d.symbol, 1));
    EVENT_SAT: begin
      push_ok(c, d);
      tb_stim_option("sat_frac", 1.0);
      send(c, d);
    end
    EVENT_RANK: begin
      push_ok(c, d);
      tb_stim_option("low_rank", 1.0);
      send(c, d);
    end
    EVENT_PIVOT: begin
      d.irc = 1;
      push_ok(c, d);
      tb_stim_option("sigma2_zero", 1.0);
      send(c, d);
    end
    EVENT_ABORT: begin
      // An open output packet held by the sink keeps the abort in progress
      d = make_desc(5, 32, 2, 2, 4, 4);
      push_ok(c, d);
      send(c, d);
      phase = "first output beat";
      while (out_beats[c] == 0) tick();
      sink_hold = 1'b1;
    end
    default: begin
      d.cap = 1;
      push_ok(c, d);
      tb_stim_option("noise_only", 1.0);
      send(c, d);
    end
  endcase
  start = cycle;
  irq_cycle = -1;
  for (int k = 0; k < EVENT_WINDOW && (irq_cycle < 0 || k < clear_offset + 8); k++) begin
    if (kind == EVENT_ABORT && k == 0) fork apb_write(tb_reg_addr("ABORT", 0), 1 << c); join_none
    if (kind == EVENT_ABORT && k == ABORT_RELEASE) sink_hold = 1'b0;
    if (clear_offset >= 0 && cycle - start == longint'(clear_offset)) begin
      fork
        if (clear_irq) apb_write(tb_reg_addr("IRQ_STATUS", 0), cause);
        else apb_write(counter, 0);
      join_none
    end
    tick();
    if (irq && irq_cycle < 0) irq_cycle = cycle - start;
  end
  drain();
  count = 0;
  if (counter >= 0) apb_read_mask(counter, 0, count);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, status);
  status = status & cause;
endtask

// The event cycle is taken from o_irq, which rises two cycles after it. The
// clears around that cycle then check the lag and the collision rule together.
// A cause without a counter is checked by its W1C runs alone.
task automatic event_clear_check(input int c, input int kind);
  string counter = event_counter(kind);
  string name = $sformatf("carrier %0d %s", c, counter == "" ? $sformatf("cause %0d", event_cause(kind)) : counter);
  longint irq_cycle, probe;
  int count, events, status, event_offset;
  carrier_event_run(c, kind, -1, 1'b0, irq_cycle, events, status);
  if (counter == "" && (irq_cycle < 0 || status == 0)) begin
    error($sformatf("%s: event not seen (status %08x, o_irq cycle %0d)", name, status, irq_cycle));
    return;
  end
  if (counter != "" && (irq_cycle < 0 || events == 0 || events != model_counter(counter, c))) begin
    error($sformatf("%s: event not seen (count %0d, model %0d, o_irq cycle %0d)", name, events,
                    model_counter(counter, c), irq_cycle));
    return;
  end
  event_offset = int'(irq_cycle) - 1;
  if (counter == "")
    $display("%s: set %0d cycles after the stimulus was queued", name, event_offset);
  else
    $display("%s: %0d events counted %0d cycles after the stimulus was queued", name, events,
             event_offset);

  // A clear in the event cycle keeps the event, one cycle later it clears it
  if (counter != "") begin
    carrier_event_run(c, kind, event_offset - 2, 1'b0, probe, count, status);
    if (probe != irq_cycle)
      error($sformatf("%s: o_irq timing moved from %0d to %0d between runs", name, irq_cycle, probe));
    if (count != events)
      error($sformatf("%s: %0d after a clear in the event cycle, expected %0d", name, count, events));
    carrier_event_run(c, kind, event_offset - 1, 1'b0, probe, count, status);
    if (count != 0) error($sformatf("%s: %0d after a clear one cycle after the event", name, count));
  end
  carrier_event_run(c, kind, event_offset - 2, 1'b1, probe, count, status);
  if (counter == "" && probe != irq_cycle)
    error($sformatf("%s: o_irq timing moved from %0d to %0d between runs", name, irq_cycle, probe));
  if (status == 0) error($sformatf("%s: IRQ_STATUS cause lost to a W1C in the event cycle", name));
  carrier_event_run(c, kind, event_offset - 1, 1'b1, probe, count, status);
  if (status != 0)
    error($sformatf("%s: IRQ_STATUS cause not cleared one cycle after the event", name));
endtask

task automatic test_cnt_clear_carrier();
  re_count_check = 1'b0;
  for (int c = 0; c < CARRIERS; c++)
    for (int kind = EVENT_FRAMING; kind <= EVENT_CAP; kind++) event_clear_check(c, kind);
endtask

// IGNORED FIELDS
// Every field that the interface note declares ignored carries random bits:
// the header's other bits and group index, its noise variance at irc=1, the
// channel words beyond rx and layers, the covariance entries beyond rx, the
// samples beyond rx and the upper half of a group's last RE beat when the
// group is odd. Half of the ignored samples are full scale, and no other
// sample saturates, so every saturated-RE count must stay zero.
task automatic test_ignored_fields();
  int value;
  tb_stim_option("junk", 1.0);
  tb_stim_option("snr_db", 25.0);
  tb_stim_option("inr_db", 20.0);
  set_sink(80);
  for (int s = 0; s < 8; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      int layers = 1 + (s + c) % MAX_LAYERS;
      int rx = layers < 2 ? 2 : layers;
      desc_s d;
      if (rx < 4 && s % 4 != 3) rx++;
      d = make_desc(s, s % 2 == 0 ? 15 : 20, layers, rx, 4 + 2 * (s % 2), s % 2 == 0 ? 3 : 5);
      d.irc = (s / 2) % 2;
      push_ok(c, d);
      send(c, d);
    end
  drain();
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("CNT_SAT", c), -1, value);
    if (value != 0) error($sformatf("carrier %0d CNT_SAT %0d with full scale in ignored samples only", c, value));
  end
endtask

// ABORT OF BOTH CARRIERS IN ONE WRITE
// As abort_in_flight, with one ABORT write that names both carriers. Each one
// must end as if it had been aborted alone: a prefix of its output, at most one
// abort beat, an empty queue and its own abort cause. Both then take new jobs.
task automatic test_abort_both();
  int value;
  int pending[CARRIERS];
  desc_s d;
  if (CARRIERS < 2) begin
    error("abort_both needs the two-carrier build");
    return;
  end
  tb_stim_option("noise_only", 1.0);
  set_sink(90);
  src_enable = 1'b0;
  for (int s = 0; s < 3; s++)
    for (int c = 0; c < CARRIERS; c++) begin
      d = make_desc(s, 32, MAX_LAYERS, 4, MAX_QAM_BITS, 4);
      d.cap = 64;
      push_ok(c, d);
      send(c, d);
    end

  // Queued entries whose packets are never sent
  for (int c = 0; c < CARRIERS; c++) push_ok(c, make_desc(10, 16, 1, 2, 4, 4));
  src_enable = 1'b1;

  phase = "abort point";
  while (out_beats[0] == 0 || out_beats[CARRIERS-1] == 0) tick();
  for (int c = 0; c < CARRIERS; c++) begin
    pending[c] = 0;
    foreach (expected[c][k]) if (!expected[c][k].marker) pending[c]++;
    $display("abort at cycle %0d: carrier %0d has %0d REs in, %0d beats owed", cycle, c,
             in_cycle[c].size(), pending[c]);
    if (pending[c] == 0) error($sformatf("carrier %0d has nothing in flight at the abort", c));
  end

  apb_write(tb_reg_addr("ABORT", 0), 3);
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("QUEUE", c), -1, value);
    if (value != 0) error($sformatf("carrier %0d QUEUE %0d after the abort", c, value));
  end
  value = 3;
  abort_wait(3, "", value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  for (int c = 0; c < CARRIERS; c++)
    if (!value[8*c+6]) error($sformatf("carrier %0d abort-finished cause not set", c));

  // Both carriers take new jobs
  tb_stim_option("noise_only", 0.0);
  d = make_desc(9, 16, 1, 2, 4, 4);
  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, d);
    send(c, d);
  end
  drain();
  for (int c = 0; c < CARRIERS; c++) begin
    if (cut_beats[c] == 0) error($sformatf("the abort discarded no expected beat of carrier %0d", c));
    if (abort_beats[c] > 1)
      error($sformatf("carrier %0d sent %0d abort beats", c, abort_beats[c]));
    check_last_sizes(c, '{packet_bytes_of(d)});
  end
endtask

// ABORT DURING A CLOSE-OUT
// Carrier 0's symbol ends early, so its missing REs are issued as erased REs
// with TREADY low, and the abort comes at least 64 cycles into that stall.
// With the sink held the close-out stops once the erased REs hold every
// reorder slot. With the sink running it is paced by the output, and the abort
// waits for the first beat of the symbol, so the packet is open. The third case closes
// out a whole queued descriptor that a later header skips, with the sink held.
// In the large build a carrier 1 packet waits behind the stall and must come
// out whole. The aborted carrier must send a prefix of its output with at most
// one abort beat, and must then take a new job. The truncation or the skip is
// its only framing error. Where the sink was held nothing may leave, except a
// beat already presented at the abort. That beat must leave unchanged once the
// sink returns, followed by the abort beat if it left the packet open, and the
// abort finishes only after both.
localparam int CLOSEOUT_TRUNCATED = 0;
localparam int CLOSEOUT_RUNNING = 1;
localparam int CLOSEOUT_SKIPPED = 2;
localparam int CLOSEOUT_RE = 600;
localparam int CLOSEOUT_ABORT_AT = 64;  // TREADY-low cycles before the abort
localparam int CLOSEOUT_RESUME = 5000;

task automatic closeout_abort_case(input int how, input int symbol);
  int other = CARRIERS - 1;
  int framing_start[CARRIERS], framing_end[CARRIERS];
  int value, low = 0, headers, recorded_at, res_in, beats_in, next;
  bit held = how != CLOSEOUT_RUNNING;
  bit offered;
  beat_s presented;
  desc_s a = make_desc(symbol, CLOSEOUT_RE, 1, 2, 2, 4);
  desc_s b = make_desc(symbol + 1, 16, 1, 2, 4, 4);
  desc_s e = make_desc(symbol + 2, 16, 1, 2, 4, 4);
  desc_s f = make_desc(symbol, 16, 2, 2, 4, 4);
  phase = $sformatf("close-out case %0d", how);
  for (int c = 0; c < CARRIERS; c++)
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing_start[c]);
  sink_hold = held;
  set_sink(100);
  push_ok(0, a);
  if (how == CLOSEOUT_SKIPPED) push_ok(0, b);
  if (other != 0) push_ok(other, f);
  headers = hdr_seen[0];
  res_in = in_cycle[0].size();
  beats_in = out_beats[0];
  if (how == CLOSEOUT_SKIPPED) send(0, b);
  else send(0, a, ERR_TRUNCATE, 2);
  if (other != 0) send(other, f);

  // The packet's last beat, or the skipping header, then the stall
  if (how == CLOSEOUT_SKIPPED) while (hdr_seen[0] == headers) tick();
  else while (in_cycle[0].size() < res_in + 4) tick();
  for (int k = 0; k < 2000 && (low < CLOSEOUT_ABORT_AT || !held && out_beats[0] == beats_in); k++)
  begin
    tick();
    low = s_tready ? 0 : low + 1;
  end
  if (low < CLOSEOUT_ABORT_AT || !held && out_beats[0] == beats_in)
    error($sformatf("case %0d: no close-out stall to abort (TREADY low %0d cycles, %0d beats out)",
                    how, low, out_beats[0] - beats_in));
  $display("case %0d: abort %0d cycles into the stall with %0d beats of carrier 0 out", how, low,
           out_beats[0] - beats_in);
  recorded_at = recorded[0].size();
  apb_write(tb_reg_addr("ABORT", 0), 1);
  offered = held && abort_offered[0];
  presented = abort_offered_beat[0];
  if (offered) $display("case %0d: beat presented at the abort: %s", how, beat_text(presented));

  // A presented beat keeps the abort in progress while the sink is held
  if (offered) begin
    apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
    if (!value[0]) error($sformatf("case %0d: ABORT reads 0 with the presented beat held", how));
    apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
    if (value[6]) error($sformatf("case %0d: abort-finished cause set with the beat held", how));
    sink_hold = 1'b0;
  end

  value = 1;
  abort_wait(1, $sformatf("case %0d: ", how), value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if (!value[6]) error($sformatf("case %0d: abort-finished cause not set", how));
  apb_write(tb_reg_addr("IRQ_STATUS", 0), 32'h40);
  sink_hold = 1'b0;

  // The stall must end, far within the bound of a 600-RE close-out
  for (int k = 0; k < CLOSEOUT_RESUME && !s_tready; k++) tick();
  if (!s_tready)
    error($sformatf("case %0d: TREADY still low %0d cycles after the abort finished", how,
                    CLOSEOUT_RESUME));

  push_ok(0, e);
  send(0, e);
  drain();

  // Held sink: the presented beat, its abort beat, then the new job only
  next = recorded_at;
  if (offered) begin
    if (next >= recorded[0].size() || recorded[0][next].data != presented.data ||
        recorded[0][next].keep != presented.keep || recorded[0][next].last != presented.last ||
        recorded[0][next].user != presented.user)
      error($sformatf("case %0d: the beat presented at the abort did not leave first", how));
    next++;
    if (!presented.last) begin
      if (next >= recorded[0].size() || !recorded[0][next].user[22])
        error($sformatf("case %0d: no abort beat after the presented beat", how));
      next++;
    end
  end
  for (int k = next; k < recorded[0].size(); k++)
    if (held && (recorded[0][k].user[3:0] != 4'(e.symbol) || recorded[0][k].user[22]))
      error($sformatf("case %0d: carrier 0 beat of symbol %0d after an abort with the sink held",
                      how, recorded[0][k].user[3:0]));
  if (held && abort_beats[0] != int'(offered && !presented.last))
    error($sformatf("case %0d: %0d abort beats, %0d expected", how, abort_beats[0],
                    int'(offered && !presented.last)));
  if (abort_beats[0] > 1) error($sformatf("case %0d: %0d abort beats", how, abort_beats[0]));
  check_last_sizes(0, '{packet_bytes_of(e)});
  if (other != 0) check_last_sizes(other, '{packet_bytes_of(f)});
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing_end[c]);
    if (framing_end[c] - framing_start[c] != (c == 0 ? 1 : 0))
      error($sformatf("case %0d: carrier %0d CNT_FRAMING rose by %0d", how, c,
                      framing_end[c] - framing_start[c]));
  end
  abort_beats[0] = 0;
endtask

task automatic test_abort_closeout();
  record_beats = 1'b1;
  closeout_abort_case(CLOSEOUT_TRUNCATED, 0);
  closeout_abort_case(CLOSEOUT_RUNNING, 3);
  closeout_abort_case(CLOSEOUT_SKIPPED, 6);
endtask

// ABORT WRITES THAT NAME NO CARRIER
// With output of every carrier in flight, ABORT is written with zero data,
// with every PSTRB bit clear and with PSTRB[0] alone clear. A byte whose
// strobe is clear is not written, so none of these may abort anything: ABORT
// reads zero, no abort cause sets and every expected beat leaves. Writes with
// PSTRB[0] alone set then abort exactly the carriers that their low byte names.
task automatic strobe_abort_round(input int data, input bit [3:0] strb, input int want,
                                  inout int symbol);
  int value, seen[CARRIERS], cut[CARRIERS], closed[CARRIERS];
  desc_s d = make_desc(symbol, 48, MAX_LAYERS, 4, 4, 4);
  string what = $sformatf("ABORT write of %08x with PSTRB %04b", data, strb);
  d.cap = 64;
  tb_stim_option("snr_db", 5.0);
  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, d);
    send(c, d);
    seen[c] = out_beats[c];
    cut[c] = cut_beats[c];
    closed[c] = abort_beats[c];
  end
  symbol = (symbol + 1) % 14;

  phase = "output of every carrier in flight";
  for (int c = 0; c < CARRIERS; c++) while (out_beats[c] == seen[c]) tick();
  apb_write(tb_reg_addr("ABORT", 0), data, strb);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (want == 0 && value != 0) error($sformatf("%s: ABORT reads %08x", what, value));
  abort_wait(-1, {what, ": "}, value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  for (int c = 0; c < CARRIERS; c++)
    if (value[8*c+6] != want[c])
      error($sformatf("%s: carrier %0d abort cause %0d, expected %0d", what, c, value[8*c+6],
                      want[c]));
  apb_write(tb_reg_addr("IRQ_STATUS", 0), 32'h4040);

  // An aborted carrier needs a new job to end its expected output
  for (int c = 0; c < CARRIERS; c++)
    if (want[c]) begin
      d = make_desc(symbol, 16, 1, 2, 4, 4);
      push_ok(c, d);
      send(c, d);
    end
  symbol = (symbol + 1) % 14;
  drain();
  for (int c = 0; c < CARRIERS; c++)
    if (!want[c] && (cut_beats[c] != cut[c] || abort_beats[c] != closed[c]))
      error($sformatf("%s: carrier %0d lost %0d beats and sent %0d abort beats", what, c,
                      cut_beats[c] - cut[c], abort_beats[c] - closed[c]));
endtask

task automatic test_abort_strobe();
  int symbol = 0;
  set_sink(80);
  strobe_abort_round(0, 4'hF, 0, symbol);
  strobe_abort_round(-1, 4'h0, 0, symbol);
  strobe_abort_round(-1, 4'hE, 0, symbol);
  strobe_abort_round(SMALL ? 32'hFFFF_FFFE : 32'hFFFF_FFFC, 4'hF, 0, symbol);
  strobe_abort_round(32'hFFFF_FF01, 4'h1, 1, symbol);
  if (CARRIERS > 1) strobe_abort_round(32'hFFFF_FF02, 4'h1, 2, symbol);
endtask

// PARTIAL WRITES OF THE STAGING REGISTERS AND PUSH
// The staging registers are rewritten byte by byte. The bytes whose strobe is
// clear carry values that the checks would reject, so a byte written against
// its strobe shows up as a reject code. The testbench merges the bytes itself,
// reads each staging register back against that merge and sends packets for
// the merged descriptors. A PUSH write with any strobe set pushes, and one
// with none must neither push nor count a reject nor hold PREADY low.
localparam int DESC0_FIELDS = 32'h0FFF_FFFF;
localparam int DESC1_FIELDS = 32'hF1F1_FF77;
localparam int DESC2_FIELDS = 32'h0000_007F;

function automatic int strobe_merge(int old, int data, bit [3:0] strb);
  int keep = 0;
  for (int k = 0; k < 4; k++) if (strb[k]) keep |= 'hFF << (8 * k);
  return (old & ~keep) | (data & keep);
endfunction

task automatic staging_partial(input int c, input int index, input int data, input bit [3:0] strb,
                               inout int staging[3]);
  int fields[3] = '{DESC0_FIELDS, DESC1_FIELDS, DESC2_FIELDS};
  string names[3] = '{"DESC0", "DESC1", "DESC2"};
  int value;
  apb_write(tb_reg_addr(names[index], c), data, strb);
  staging[index] = strobe_merge(staging[index], data, strb);
  for (int k = 0; k < 3; k++) begin
    apb_read_mask(tb_reg_addr(names[k], c), -1, value);
    if ((value & fields[k]) != (staging[k] & fields[k]))
      error($sformatf("carrier %0d %s reads %08x after a write of %08x with PSTRB %04b, merge %08x",
                      c, names[k], value, data, strb, staging[k] & fields[k]));
  end
endtask

task automatic push_partial(input int c, input bit [3:0] strb, input int want_code,
                            input int want_queued, input int want_rejects);
  int status, queued, rejects;
  apb_write(tb_reg_addr("PUSH", c), strb == 0 ? -1 : 0, strb);
  apb_read_mask(tb_reg_addr("PUSH_STATUS", c), -1, status);
  apb_read_mask(tb_reg_addr("QUEUE", c), -1, queued);
  apb_read_mask(tb_reg_addr("CNT_REJECT", c), -1, rejects);
  if (status != want_code || queued != want_queued || rejects != want_rejects)
    error($sformatf(
          "carrier %0d PUSH with PSTRB %04b: code %0d, QUEUE %0d and CNT_REJECT %0d, expected %0d, %0d and %0d",
          c, strb, status, queued, rejects, want_code, want_queued, want_rejects));
endtask

task automatic test_push_strobe();
  for (int c = 0; c < CARRIERS; c++) begin
    desc_s d = make_desc(2, 24, 1, 2, 4, 4);
    desc_s first, second;
    int staging[3];
    staging_write(c, d);
    staging[0] = tb_reg_desc0(d.symbol, d.first_sc, d.num_re);
    staging[1] = tb_reg_desc1(d.layers, d.rx, d.qam, d.group, d.list, d.llr_shift, d.irc);
    staging[2] = tb_reg_desc2(d.cap);

    // num_re low byte to 48, symbol 15 and num_re 0xF30 left out
    staging_partial(c, 0, tb_reg_desc0(15, 4000, 'hF30), 4'b0100, staging);
    // qam 6 and group 4 in byte 1, out-of-range layers, rx and list left out
    staging_partial(c, 1, tb_reg_desc1(7, 7, 6, 4, 31, 7, 1), 4'b0010, staging);
    // cap 3, other bytes all ones
    staging_partial(c, 2, 32'hFFFF_FF03, 4'b0001, staging);
    push_partial(c, 4'b1000, 0, 1, 0);
    push_partial(c, 4'b0000, 0, 1, 0);
    first = d;
    first.num_re = 48;
    first.qam = 6;
    first.cap = 3;

    // num_re 50 breaks the group rule, then 52 and symbol 3 in two bytes
    staging_partial(c, 0, tb_reg_desc0(0, 0, 'hF32), 4'b0100, staging);
    push_partial(c, 4'b0001, 10, 1, 1);
    staging_partial(c, 0, tb_reg_desc0(3, 0, 'hF34), 4'b0101, staging);
    push_partial(c, 4'b0000, 10, 1, 1);
    push_partial(c, 4'b0110, 0, 2, 1);
    staging_partial(c, 1, tb_reg_desc1(7, 7, 6, 4, 31, 7, 1), 4'b0001, staging);
    push_partial(c, 4'b0000, 0, 2, 1);
    staging_partial(c, 1, tb_reg_desc1(1, 2, 6, 4, 31, 7, 1), 4'b0001, staging);
    second = first;
    second.symbol = 3;
    second.num_re = 52;

    send(c, first);
    send(c, second);
    drain();
    check_last_sizes(c, '{packet_bytes_of(first), packet_bytes_of(second)});
  end
endtask

// CNT_RANK CLEARED IN THE CYCLE OF ITS EVENT
// As cnt_clear_carrier for a group whose channel has rank one, so a layer is
// rank flagged and CNT_RANK counts the group at its first RE.
task automatic test_cnt_clear_rank();
  re_count_check = 1'b0;
  for (int c = 0; c < CARRIERS; c++) event_clear_check(c, EVENT_RANK);
endtask

// CNT_REJECT AND THE REJECT CAUSE AROUND A REJECTED PUSH
// Each run starts from reset and pushes a descriptor with symbol 14, with a
// clear of CNT_REJECT or a W1C of the cause before the PUSH or a set number
// of idle cycles after it. The event cycle is taken from o_irq, two cycles
// before it rises. A clear completing up to that cycle must keep the count or
// the cause, and a later one must remove it.
localparam int REJECT_CLEAR_NONE = 0;
localparam int REJECT_CLEAR_COUNTER = 1;
localparam int REJECT_CLEAR_CAUSE = 2;

task automatic reject_run(input int c, input int clear, input int gap, output longint push_done,
                          output longint clear_done, output longint irq_first, output int count,
                          output int status);
  int cause = tb_reg_irq_bit(c, 0);
  int target = clear == REJECT_CLEAR_CAUSE ? tb_reg_addr("IRQ_STATUS", 0) :
      tb_reg_addr("CNT_REJECT", c);
  int target_data = clear == REJECT_CLEAR_CAUSE ? cause : 0;
  longint rise = -1;
  reset_dut(4);
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), cause);
  staging_write(c, make_desc(14, 16, 1, 2, 4, 4));
  clear_done = -1;
  fork
    for (int k = 0; k < 64 && rise < 0; k++) begin
      tick();
      if (irq) rise = cycle + 1;
    end
  join_none
  if (clear != REJECT_CLEAR_NONE && gap < 0) begin
    apb_write(target, target_data);
    clear_done = cycle;
  end
  apb_write(tb_reg_addr("PUSH", c), 1);
  push_done = cycle;
  if (clear != REJECT_CLEAR_NONE && gap >= 0) begin
    wait_cycles(gap);
    apb_write(target, target_data);
    clear_done = cycle;
  end
  wait_cycles(64);
  irq_first = rise;
  apb_read_mask(tb_reg_addr("CNT_REJECT", c), 0, count);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, status);
  status &= cause;
endtask

task automatic test_cnt_clear_reject();
  for (int c = 0; c < CARRIERS; c++) begin
    longint push_done, clear_done, irq_first, event_at, lag;
    int count, status;
    reject_run(c, REJECT_CLEAR_NONE, 0, push_done, clear_done, irq_first, count, status);
    lag = irq_first - push_done;
    event_at = lag - 2;  // from the PUSH completion, as every cycle below
    $display("carrier %0d: rejected PUSH completed in cycle %0d, o_irq rose %0d cycles later", c,
             push_done, lag);
    if (irq_first < 0 || count != 1 || status == 0) begin
      error($sformatf("carrier %0d reject not seen (CNT_REJECT %0d, cause %0d, o_irq lag %0d)", c,
                      count, status != 0, lag));
      continue;
    end
    if (lag != 2)
      error($sformatf("carrier %0d o_irq rose %0d cycles after the rejected PUSH completed, expected 2",
                      c, lag));

    for (int clear = REJECT_CLEAR_COUNTER; clear <= REJECT_CLEAR_CAUSE; clear++)
      for (int gap = -1; gap <= 2; gap++) begin
        longint probe;
        bit keep;
        string what = clear == REJECT_CLEAR_CAUSE ? "cause 0" : "CNT_REJECT";
        reject_run(c, clear, gap, push_done, clear_done, probe, count, status);
        clear_done -= push_done;
        keep = clear_done <= event_at;
        if (clear == REJECT_CLEAR_COUNTER && count != (keep ? 1 : 0))
          error($sformatf("carrier %0d CNT_REJECT %0d after a clear %0d cycles after the event",
                          c, count, clear_done - event_at));
        if (clear == REJECT_CLEAR_CAUSE && (status != 0) != keep)
          error($sformatf("carrier %0d cause 0 is %0d after a W1C %0d cycles after the event", c,
                          status != 0, clear_done - event_at));
        if (clear == REJECT_CLEAR_COUNTER && probe - push_done != lag)
          error($sformatf("carrier %0d o_irq rose %0d cycles after the PUSH, %0d without the clear",
                          c, probe - push_done, lag));
        $display("carrier %0d %s cleared %0d cycles after the event: %s", c, what,
                 clear_done - event_at, keep ? "kept" : "removed");
      end
  end
endtask

// O_IRQ LAG
// o_irq follows IRQ_STATUS by one cycle. After a W1C that completes in cycle
// W the cause is clear from W + 1, so o_irq is still high in W + 1 and low in
// W + 2. The rising lag is checked for the pivot and abort causes, which have
// no counter, by W1C writes around the event cycle, as cnt_clear_carrier does
// for the counted causes. The lag after an IRQ_ENABLE write is printed only.
task automatic irq_fall_check(input int c);
  int cause = tb_reg_irq_bit(c, 0);
  int value;
  bit in_next, in_second;
  reset_dut(4);
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), cause);
  staging_write(c, make_desc(14, 16, 1, 2, 4, 4));
  apb_write(tb_reg_addr("PUSH", c), 1);
  wait_cycles(8);
  if (!irq) error($sformatf("carrier %0d o_irq low with the reject cause set and enabled", c));
  apb_write(tb_reg_addr("IRQ_STATUS", 0), cause);
  in_next = irq;
  tick();
  in_second = irq;
  if (!in_next || in_second)
    error($sformatf("carrier %0d o_irq %0d and %0d in the two cycles after the W1C, expected 1 and 0",
                    c, in_next, in_second));
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  if ((value & cause) != 0) error($sformatf("carrier %0d cause 0 set after its W1C", c));
endtask

task automatic irq_enable_lag(input int c);
  int cause = tb_reg_irq_bit(c, 0);
  int rise = -1, fall = -1;
  reset_dut(4);
  staging_write(c, make_desc(14, 16, 1, 2, 4, 4));
  apb_write(tb_reg_addr("PUSH", c), 1);
  wait_cycles(8);
  if (irq) error($sformatf("carrier %0d o_irq high with every cause disabled", c));
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), cause);
  for (int k = 1; k <= 4 && rise < 0; k++) begin
    if (irq) rise = k;
    tick();
  end
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), 0);
  for (int k = 1; k <= 4 && fall < 0; k++) begin
    if (!irq) fall = k;
    tick();
  end
  $display("carrier %0d: o_irq rose %0d and fell %0d cycles after the IRQ_ENABLE write", c, rise,
           fall);
  if (rise != 2 || fall != 2)
    error($sformatf("carrier %0d o_irq rose %0d and fell %0d cycles after an IRQ_ENABLE write, expected 2",
                    c, rise, fall));
endtask

task automatic test_irq_lag();
  re_count_check = 1'b0;
  for (int c = 0; c < CARRIERS; c++) begin
    irq_fall_check(c);
    irq_enable_lag(c);
    event_clear_check(c, EVENT_PIVOT);
    event_clear_check(c, EVENT_ABORT);
  end
endtask

// COUNTER WRITES WITH PARTIAL STROBES AND WITH NONE
// Each counter is run past one byte, then written with some strobes set,
// which must clear all of it whatever the data, or with none, which must
// leave it alone. Every read is compared with the model as well. A clear of
// CNT_BLOCK with partial strobes then meets a stray beat, as in cnt_clear.
task automatic counter_events(input string name, input int c, input int count);
  desc_s d;
  tb_stim_seed(53);
  phase = $sformatf("%0d events for %s of carrier %0d", count, name, c);
  case (name)
    "CNT_REJECT": begin
      staging_write(c, make_desc(14, 16, 1, 2, 4, 4));
      repeat (count) apb_write(tb_reg_addr("PUSH", c), 1);
    end
    "CNT_FRAMING": repeat (count) void'(tb_stim_header(c, 13, 1));
    "CNT_BLOCK": repeat (count) void'(tb_stim_junk(0, 1, 1));
    "CNT_SAT": begin
      d = make_desc(6, count, 1, 2, 2, 2);
      d.list = 1;
      d.cap = 4;
      tb_stim_option("sat_frac", 1.0);
    end
    "CNT_CAP": begin
      d = make_desc(7, count, MAX_LAYERS, 4, 4, 2);
      d.cap = 1;
      tb_stim_option("noise_only", 1.0);
    end
    default: begin  // one rank-flagged group per RE
      d = make_desc(8, count, MAX_LAYERS, 4, 4, 1);
      tb_stim_option("low_rank", 1.0);
    end
  endcase
  if (name == "CNT_SAT" || name == "CNT_CAP" || name == "CNT_RANK") begin
    push_ok(c, d);
    send(c, d);
  end
  drain();
endtask

task automatic strobe_clear_round(input string name, input int c, input int count,
                                  input bit [3:0] strobes[$]);
  int addr = tb_reg_addr(name, c);
  int value, held, want;
  counter_events(name, c, count);
  apb_read_mask(addr, -1, held);
  if (count > 256 && held <= 255)
    error($sformatf("carrier %0d %s reached only %0d, the round needs more than 255", c, name,
                    held));
  foreach (strobes[k]) begin
    int data = k % 2 == 0 ? -1 : 0;
    apb_write(addr, data, strobes[k]);
    apb_read_mask(addr, -1, value);
    want = strobes[k] == 0 ? held : 0;
    $display("carrier %0d %s %0d, written %08x with PSTRB %04b, reads %0d", c, name, held, data,
             strobes[k], value);
    if (value != want)
      error($sformatf("carrier %0d %s %0d, written %08x with PSTRB %04b, reads %0d, expected %0d",
                      c, name, held, data, strobes[k], value, want));
    held = value;
  end
endtask

task automatic test_cnt_strobe();
  string names[6] = '{"CNT_REJECT", "CNT_FRAMING", "CNT_BLOCK", "CNT_SAT", "CNT_CAP", "CNT_RANK"};
  longint irq_cycle, probe;
  int count, status, event_offset;
  re_count_check = 1'b0;

  // A partial clear and one with no strobe around a stray beat
  stray_beat_run(-1, 1'b0, irq_cycle, count, status);
  if (irq_cycle < 0 || count != 1) begin
    error($sformatf("stray beat not counted (CNT_BLOCK %0d, o_irq cycle %0d)", count, irq_cycle));
  end else begin
    event_offset = int'(irq_cycle) - 1;
    stray_beat_run(event_offset - 2, 1'b0, probe, count, status, 4'b0010);
    if (count != 1)
      error($sformatf("CNT_BLOCK %0d after a PSTRB 0010 clear in the event cycle, expected 1",
                      count));
    stray_beat_run(event_offset - 1, 1'b0, probe, count, status, 4'b0100);
    if (count != 0)
      error($sformatf("CNT_BLOCK %0d after a PSTRB 0100 clear one cycle after the event", count));
    stray_beat_run(event_offset - 1, 1'b0, probe, count, status, 4'b0000);
    if (count != 1)
      error($sformatf("CNT_BLOCK %0d after a write with no strobe one cycle after the event",
                      count));
  end
  reset_dut(4);

  // A count past one byte, then small counts with strobes off byte 0 only,
  // so a clear of the strobed bytes alone would leave them
  for (int c = 0; c < CARRIERS; c++)
    foreach (names[k]) begin
      if (names[k] == "CNT_BLOCK" && c > 0) continue;
      strobe_clear_round(names[k], c, 300, '{4'b0000, 4'b0001});
      strobe_clear_round(names[k], c, 20, '{4'b1000});
      strobe_clear_round(names[k], c, 20, '{4'b0010});
      strobe_clear_round(names[k], c, 20, '{4'b0000, 4'b0110});
    end
endtask

// PUSH TO A FULL QUEUE IN THE CYCLE A HEADER TAKES ITS OLDEST ENTRY
// Eight descriptors fill carrier c's queue, and a ninth is pushed while the
// header of the oldest is released at a set distance from the cycle in which
// the PUSH completes, as in push_header. The header claims its entry in the
// cycle it is accepted, and the full rule counts an entry claimed in the
// completion cycle itself. A header accepted before that cycle lets the push
// in, and one accepted in it or later leaves the push rejected with code 1.
task automatic full_pop_run(input int c, input int release_at, output longint delta);
  longint base, done_at, header_at;
  int status, queued, sent;
  bit taken;
  reset_dut(4);
  for (int s = 0; s < DESC_DEPTH; s++) push_ok(c, make_desc(s, 8, 1, 2, 2, 4));
  staging_write(c, make_desc(DESC_DEPTH, 8, 1, 2, 2, 4));
  src_enable = 1'b0;
  send(c, make_desc(0, 8, 1, 2, 2, 4));
  base = cycle;
  fork
    release_header(c, base, release_at, header_at);
    begin
      wait_cycles(COLLIDE_START);
      apb_write(tb_reg_addr("PUSH", c), 1);
      done_at = cycle;
    end
  join
  delta = header_at < 0 ? longint'(COLLIDE_LIMIT) : header_at - done_at;
  if (header_at < 0) error($sformatf("carrier %0d header never accepted", c));
  taken = delta < 0;
  apb_read_mask(tb_reg_addr("PUSH_STATUS", c), -1, status);
  apb_read_mask(tb_reg_addr("QUEUE", c), -1, queued);
  $display("carrier %0d header %0d cycles after the PUSH to a full queue completed: code %0d, QUEUE %0d",
           c, delta, status, queued);
  if (status != (taken ? 0 : 1) || queued != DESC_DEPTH - 1 + int'(taken))
    error($sformatf(
          "carrier %0d header %0d cycles after the PUSH to a full queue completed: code %0d and QUEUE %0d, expected %0d and %0d",
          c, delta, status, queued, taken ? 0 : 1, DESC_DEPTH - 1 + int'(taken)));

  // Every entry left gives its packet
  sent = taken ? DESC_DEPTH : DESC_DEPTH - 1;
  for (int s = 1; s <= sent; s++) send(c, make_desc(s, 8, 1, 2, 2, 4));
  drain();
  if (packet_sizes[c].size() != sent + 1)
    error($sformatf("carrier %0d: %0d packets, expected %0d", c, packet_sizes[c].size(), sent + 1));
endtask

task automatic test_queue_full_pop();
  for (int c = 0; c < CARRIERS; c++) begin
    longint span, delta;
    bit seen_before = 1'b0, seen_same = 1'b0, seen_after = 1'b0;
    full_pop_run(c, 60, delta);
    span = 62 - delta;
    $display("carrier %0d PUSH to a full queue completes %0d cycles after the run's base", c, span);
    for (longint want = -2; want <= 2; want++) begin
      full_pop_run(c, int'(span + want - 2), delta);
      if (delta == -1) seen_before = 1'b1;
      if (delta == 0) seen_same = 1'b1;
      if (delta == 1) seen_after = 1'b1;
    end
    if (!(seen_before && seen_same && seen_after))
      error($sformatf(
            "carrier %0d headers never met the PUSH to a full queue one cycle before, in and after its completion cycle (%0d%0d%0d)",
            c, seen_before, seen_same, seen_after));
  end
endtask

// ABORT AND A FRAMING ERROR OF ITS CARRIER IN ONE CYCLE
// A header is accepted at a set distance from the cycle in which an ABORT
// write of the victim completes, as in abort_header. In the first case the
// header belongs to the victim and matches no descriptor. In the second the
// victim's packet is open, four REs short, and a header of either carrier
// with its descriptor queued closes it. The victim counts no framing error
// for a beat accepted in the abort's cycle. One accepted before counts as
// usual, and one accepted after finds the packet dropped by the abort and the
// queue empty. A header of the other carrier always gives its packet. With
// the header far behind the abort, o_irq with the victim's framing cause
// alone enabled must rise three cycles after the header is accepted, because
// the error is counted in the cycle after it.
localparam int ABORT_NO_MATCH = 0;
localparam int ABORT_OPEN = 1;

task automatic abort_framing_run(input int how, input int victim, input int c, input int release_at,
                                 output longint delta);
  desc_s truncated = make_desc(4, 8, 1, 2, 4, 2);
  desc_s other = make_desc(5, 8, 1, 2, 4, 4);
  desc_s next = make_desc(6, 8, 1, 2, 4, 4);
  string what = $sformatf("%s: abort of carrier %0d, header of carrier %0d",
                          how == ABORT_OPEN ? "open packet" : "no descriptor", victim, c);
  longint base, done_at, header_at, irq_rise = -1;
  int framing, want, value;
  reset_dut(4);
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), tb_reg_irq_bit(victim, 1));
  if (how == ABORT_OPEN) begin
    push_ok(victim, truncated);
    send(victim, truncated, ERR_TRUNCATE, 2, 1);
    wait_source_empty();
    wait_cycles(8);
    push_ok(c, other);
  end
  src_enable = 1'b0;
  if (how == ABORT_OPEN) send(c, other);
  else void'(tb_stim_header(c, other.symbol, 1));
  base = cycle;
  fork
    release_header(c, base, release_at, header_at);
    begin
      wait_cycles(COLLIDE_START);
      apb_write(tb_reg_addr("ABORT", 0), 1 << victim);
      done_at = cycle;
    end
    for (int k = 0; k < release_at + 16 && irq_rise < 0; k++) begin
      tick();
      if (irq) irq_rise = cycle + 1;
    end
  join
  delta = header_at < 0 ? longint'(COLLIDE_LIMIT) : header_at - done_at;
  if (header_at < 0) error($sformatf("carrier %0d header never accepted", c));
  want = delta != 0 && (how == ABORT_NO_MATCH || c == victim || delta < 0) ? 1 : 0;
  if (delta > 4 && irq_rise != (want > 0 ? header_at + 3 : -1))
    error($sformatf("%s %0d cycles after it: o_irq rose %0d cycles after the header, expected %0d",
                    what, delta, irq_rise - header_at, want > 0 ? 3 : -1));
  value = 1 << victim;
  abort_wait(value, "", value);

  // The victim takes a new job, which also ends its expected output
  push_ok(victim, next);
  send(victim, next);
  drain();
  check_last_sizes(victim, '{packet_bytes_of(next)});
  if (c != victim) check_all_sizes(c, '{packet_bytes_of(other)});

  // Framing errors
  apb_read_mask(tb_reg_addr("CNT_FRAMING", victim), -1, framing);
  $display("%s %0d cycles after it: CNT_FRAMING %0d", what, delta, framing);
  if (framing != want)
    error($sformatf("%s %0d cycles after it: CNT_FRAMING %0d, expected %0d", what, delta, framing,
                    want));
  if (c != victim) begin
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, framing);
    if (framing != 0) error($sformatf("%s: carrier %0d CNT_FRAMING %0d", what, c, framing));
  end
endtask

task automatic test_abort_framing();
  for (int how = ABORT_NO_MATCH; how <= ABORT_OPEN; how++)
    for (int victim = 0; victim < CARRIERS; victim++)
      for (int c = 0; c < CARRIERS; c++) begin
        longint span, delta;
        bit seen_before = 1'b0, seen_same = 1'b0, seen_after = 1'b0;
        if (how == ABORT_NO_MATCH && c != victim) continue;
        abort_framing_run(how, victim, c, 60, delta);
        span = 62 - delta;
        for (longint want = -2; want <= 2; want++) begin
          abort_framing_run(how, victim, c, int'(span + want - 2), delta);
          if (delta == -1) seen_before = 1'b1;
          if (delta == 0) seen_same = 1'b1;
          if (delta == 1) seen_after = 1'b1;
        end
        if (!(seen_before && seen_same && seen_after))
          error($sformatf(
                "headers of carrier %0d never met the abort of carrier %0d one cycle before, in and after its cycle (%0d%0d%0d)",
                c, victim, seen_before, seen_same, seen_after));
      end
endtask

function automatic int plusarg_int(string name, int fallback);
  int value = fallback;
  void'($value$plusargs({name, "=%d"}, value));
  return value;
endfunction

// WHITENED SAMPLES THAT CLIP
// Review case W3 on every carrier. RE 0 of the first group and every RE of the
// second group clip in the whitening and nowhere else, so they must be counted
// in CNT_SAT, set cause 2 and leave attenuated. The model must mark exactly
// these REs, so the test cannot pass where the rule is missing from both.
localparam int CLAMP_GROUP = 4;

task automatic test_irc_clamp();
  int value, sat, rank, cap, pos;
  int cause_mask = 0;
  int bytes_per_re;
  desc_s d = make_desc(5, 2 * CLAMP_GROUP, 1, 2, 4, CLAMP_GROUP);
  d.irc = 1;
  d.llr_shift = 0;
  bytes_per_re = d.layers * d.qam;
  record_beats = 1'b1;
  tb_stim_option("snr_db", 25.0);
  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, d);
    void'(tb_stim_clamp_packet(c, d.symbol, d.qam, d.group));
    cause_mask |= tb_reg_irq_bit(c, 2);
  end
  drain();

  for (int c = 0; c < CARRIERS; c++) begin
    int byte_index = 0;
    int loudest[] = new[d.num_re];
    for (int i = 0; i < d.num_re; i++) begin
      bit want = i == 0 || i >= CLAMP_GROUP;
      if (tbr_dpi_model_re_flags(model, c, i, sat, rank, cap, pos) == 0)
        error($sformatf("carrier %0d: the model gave no RE %0d", c, i));
      else if (sat != int'(want))
        error($sformatf("carrier %0d RE %0d: model saturation %0d, expected %0d", c, i, sat, want));
    end
    apb_read_mask(tb_reg_addr("CNT_SAT", c), -1, value);
    if (value != 1 + CLAMP_GROUP)
      error($sformatf("carrier %0d CNT_SAT %0d, expected %0d", c, value, 1 + CLAMP_GROUP));

    // Attenuated bytes of the saturated REs as they left
    foreach (recorded[c][k])
      for (int b = 0; b < 32; b++)
        if (recorded[c][k].keep[b]) begin
          int re = byte_index / bytes_per_re;
          int llr = int'($signed(recorded[c][k].data[8*b+:8]));
          if (re < d.num_re && (llr < 0 ? -llr : llr) > loudest[re])
            loudest[re] = llr < 0 ? -llr : llr;
          byte_index++;
        end
    foreach (loudest[re])
      if ((re == 0 || re >= CLAMP_GROUP) && loudest[re] > 31)
        error($sformatf("carrier %0d RE %0d left with an LLR of magnitude %0d, above 31", c, re,
                        loudest[re]));
    if (byte_index != packet_bytes_of(d))
      error($sformatf("carrier %0d: %0d LLR bytes left, %0d expected", c, byte_index,
                      packet_bytes_of(d)));
  end
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), cause_mask, value);
  if ((value & cause_mask) != cause_mask)
    error($sformatf("saturation causes %08x, expected %08x", value & cause_mask, cause_mask));
endtask

// ABORTS BACK TO BACK ON A SCHEDULE
// Cycles are counted from sched_zero, the first rising edge after reset,
// which is cycle 0. An event seen by the monitor at an edge is given the
// number of that edge. The sampler keeps the completion cycle of every ABORT
// and PUSH write, the wait of each PUSH, the acceptance cycle of every header
// and the data beats of each carrier and symbol.
longint sched_zero = -1;
longint sched_aborts[$];
longint sched_abort_setup[$];  // setup cycle of each completed ABORT write
longint sched_pushes[CARRIERS][$];
longint sched_push_setup[CARRIERS][$];
int sched_push_wait[CARRIERS][$];
longint sched_headers[CARRIERS][$];
int sched_header_symbol[CARRIERS][$];
int sched_beats[CARRIERS][16];
longint sched_first_beat[CARRIERS][16];
longint sched_setup;
int sched_wait;

function automatic void sched_clear();
  sched_aborts.delete();
  sched_abort_setup.delete();
  for (int c = 0; c < CARRIERS; c++) begin
    sched_pushes[c].delete();
    sched_push_setup[c].delete();
    sched_push_wait[c].delete();
    sched_headers[c].delete();
    sched_header_symbol[c].delete();
    for (int s = 0; s < 16; s++) begin
      sched_beats[c][s] = 0;
      sched_first_beat[c][s] = -1;
    end
  end
endfunction

function automatic void sched_sample();
  longint now = ($time + 5) / 10 - sched_zero;  // the monitor's cycle count at this edge
  int c = int'(s_tdata[0]);
  if (psel && !penable) begin
    sched_setup = now;
    sched_wait  = 0;
  end
  if (psel && penable && !pready) sched_wait++;
  if (psel && penable && pready && pwrite) begin
    if (int'(paddr) == tb_reg_addr("ABORT", 0)) begin
      sched_aborts.push_back(now);
      sched_abort_setup.push_back(sched_setup);
    end
    for (int k = 0; k < CARRIERS; k++)
      if (int'(paddr) == tb_reg_addr("PUSH", k)) begin
        sched_pushes[k].push_back(now);
        sched_push_setup[k].push_back(sched_setup);
        sched_push_wait[k].push_back(sched_wait);
      end
  end
  if (s_tvalid && s_tready && s_tuser[1:0] == 2'd0 && c < CARRIERS) begin
    sched_headers[c].push_back(now);
    sched_header_symbol[c].push_back(int'(s_tdata[7:4]));
  end
  if (m_tvalid && m_tready && !m_tuser[22] && int'(m_tid) < CARRIERS) begin
    if (sched_first_beat[m_tid][m_tuser[3:0]] < 0) sched_first_beat[m_tid][m_tuser[3:0]] = now;
    sched_beats[m_tid][m_tuser[3:0]]++;
  end
endfunction

always @(posedge clk) if (rst_n && sched_zero >= 0) sched_sample();

// Returns just after the edge of cycle when
task automatic at_cycle(input longint when);
  if (cycle > sched_zero + when) error($sformatf("schedule: cycle %0d already passed", when));
  while (cycle < sched_zero + when) tick();
endtask

// Staging writes now and a PUSH that completes in cycle done when it waits
// the front-end note's 12 cycles. With let_go set the source is let go as
// PREADY rises, so the header is accepted in the cycle after the PUSH
// completes. PUSH_STATUS is read by the caller, where the schedule leaves
// room.
localparam int PUSH_WAIT = 12;

task automatic sched_push(input int c, input longint done, input desc_s d, input bit let_go);
  staging_write(c, d);
  at_cycle(done - longint'(PUSH_WAIT) - 2);
  fork
    apb_write(tb_reg_addr("PUSH", c), 1);
    begin
      do tick(); while (!(psel && penable && pready));
      if (let_go) src_enable = 1'b1;
    end
  join
endtask

task automatic sched_status(input int c, input int symbol);
  int status;
  apb_read(tb_reg_addr("PUSH_STATUS", c), status);
  if (status != 0)
    error($sformatf("carrier %0d push of symbol %0d rejected with code %0d", c, symbol, status));
endtask

// Holds the source once no more than left beats are queued
bit sched_held;

task automatic sched_hold_at(input int left);
  sched_held = 1'b0;
  fork
    begin
      while (tb_src_pending() > left) tick();
      src_enable = 1'b0;
      sched_held = 1'b1;
    end
  join_none
endtask

// Lets the held source go so that its next beat is accepted in cycle when.
// The hold may fall in the same cycle, so the release waits for it.
task automatic sched_release(input longint when);
  at_cycle(when - 2);
  wait (sched_held);
  src_enable = 1'b1;
endtask

function automatic void sched_expect(string what, longint seen, longint want);
  if (seen != want) error($sformatf("schedule: %s in cycle %0d, planned %0d", what, seen, want));
endfunction

// The n-th PUSH of carrier c, and the header of the given symbol, at the
// cycles planned
function automatic void sched_expect_push(int c, int n, longint done);
  if (sched_pushes[c].size() <= n) begin
    error($sformatf("schedule: carrier %0d PUSH %0d never completed", c, n));
    return;
  end
  sched_expect($sformatf("carrier %0d PUSH %0d completed", c, n), sched_pushes[c][n], done);
endfunction

function automatic void sched_expect_header(int c, int symbol, longint at);
  foreach (sched_headers[c][k])
    if (sched_header_symbol[c][k] == symbol) begin
      sched_expect($sformatf("carrier %0d header of symbol %0d accepted", c, symbol),
                   sched_headers[c][k], at);
      return;
    end
  error($sformatf("schedule: carrier %0d header of symbol %0d never accepted", c, symbol));
endfunction

// ABORT writes completing back to back from cycle first
function automatic void sched_expect_aborts(longint first, int count);
  if (sched_aborts.size() != count)
    error($sformatf("schedule: %0d ABORT writes completed, %0d planned", sched_aborts.size(), count
          ));
  foreach (sched_aborts[k])
    sched_expect($sformatf("ABORT write %0d completed", k + 1), sched_aborts[k],
                 first + 2 * longint'(k));
endfunction

// The job of 16 pure-noise REs at cap 64 on carrier c, whose searches run long
function automatic desc_s sched_noise_job(int symbol);
  desc_s d = make_desc(symbol, 16, 1, 2, MAX_QAM_BITS, 4);
  d.list = LEAF_MAX;
  d.cap = 64;
  d.llr_shift = 0;
  tb_stim_option("channel_lsb", 300.0);
  tb_stim_option("noise_only", 1.0);
  tb_stim_option("noise_lsb", 3000.0);
  tb_stim_option("sigma2", 18.0e6);
  return d;
endfunction

// ONE CARRIER ABORTED BY BACK-TO-BACK WRITES
// Carrier 0's noise job is pushed in cycle 25 and its packet is accepted from
// cycle 26. ABORT is written count times back to back, the first completing in
// cycle 71, while the job's REs are still in the front end. A job of 8 REs
// follows, pushed 21 cycles after the last write. No RE of the first job can
// have reached the output by cycle 71, so nothing of it may leave at all, and
// the new job's packet must follow whole. Every write cuts the beats carrier
// 0 owes (abort_exact).
task automatic test_abort_repeat(input int count);
  longint last_abort;
  longint tlast_cycle = -1;
  int value;
  desc_s first, second;
  abort_exact = 1'b1;
  sched_zero = cycle + 1;
  sched_clear();
  first = sched_noise_job(0);
  second = first;
  second.symbol = 1;
  second.num_re = 8;
  second.cap = 10;

  // Symbol 0, pushed in cycle 25
  src_enable = 1'b0;
  send(0, first);
  sched_push(0, 25, first, 1'b1);
  sched_status(0, 0);
  while (src_have || tb_src_pending() > 0 || s_tvalid) begin
    if (s_tvalid && s_tready && s_tlast) tlast_cycle = cycle + 1 - sched_zero;
    tick();
  end
  $display("symbol 0 TLAST accepted in cycle %0d", tlast_cycle);

  // ABORT writes back to back from cycle 71
  at_cycle(69);
  repeat (count) apb_write(tb_reg_addr("ABORT", 0), 1, 4'h1);
  last_abort = cycle - sched_zero;

  // Symbol 1, pushed 21 cycles after the last write
  src_enable = 1'b0;
  send(0, second);
  sched_push(0, last_abort + 21, second, 1'b1);
  sched_status(0, 1);
  drain();
  value = 1;
  abort_wait(1, "", value);

  sched_expect_push(0, 0, 25);
  sched_expect_header(0, 0, 26);
  sched_expect_aborts(71, count);
  sched_expect_push(0, 1, last_abort + 21);
  sched_expect_header(0, 1, last_abort + 22);
  $display("%0d ABORT writes completed in cycles %0d to %0d, symbol 1 pushed in cycle %0d",
           sched_aborts.size(), sched_aborts.size() > 0 ? sched_aborts[0] : -1, last_abort,
           last_abort + 21);
  if (sched_beats[0][0] != 0)
    error($sformatf("%0d beats of the aborted symbol 0 left, the first in cycle %0d",
                    sched_beats[0][0], sched_first_beat[0][0]));
  if (abort_beats[0] != 0)
    error($sformatf("%0d abort beats with no packet of carrier 0 open", abort_beats[0]));
  check_all_sizes(0, '{packet_bytes_of(second)});
  sched_zero = -1;
endtask

// ABORTS OF ONE CARRIER BESIDE A PUSH OF THE OTHER
// Carrier 0's noise job is pushed in cycle 25 with its packet from cycle 26,
// and carrier 1's symbol 2 in cycle 47 with its packet from cycle 49. Seven
// ABORT writes of carrier 0 complete back to back in cycles 89 to 101, and
// the eighth has its setup phase in cycle 102, while carrier 0's REs are
// still in the front end. Carrier 1's PUSH of symbol 3 starts in the next
// cycle, and its header is accepted in cycle 167. Every ABORT write and the
// PUSH must complete without waiting beyond the PUSH's own 12 cycles, so the
// header finds its descriptor. Nothing of carrier 0 may leave (abort_exact),
// and both packets of carrier 1 must leave whole, with no framing error.
localparam longint OTHER_PUSH_AT = 47;
localparam longint OTHER_PACKET_AT = 49;
localparam longint OTHER_ABORT_AT = 89;
localparam longint OTHER_HEADER_AT = 167;

task automatic test_abort_other_push();
  int other = CARRIERS - 1;
  int value, queued, second_beats, third_beats;
  longint eighth_done, push_setup;
  desc_s first, second, third;
  if (CARRIERS < 2) begin
    error("abort_other_push needs the two-carrier build");
    return;
  end
  abort_exact = 1'b1;
  sched_zero = cycle + 1;
  sched_clear();
  first  = sched_noise_job(0);
  second = make_desc(2, 32, 2, 4, 4, 4);
  third  = make_desc(3, 24, 2, 2, 6, 4);

  // Both packets of carrier 1 queue behind carrier 0's, and the source is
  // held after each of the first two
  src_enable = 1'b0;
  send(0, first);
  tb_stim_seed(101);
  queued = tb_src_pending();
  send(other, second);
  second_beats = tb_src_pending() - queued;
  send(other, third);
  third_beats = tb_src_pending() - queued - second_beats;
  sched_hold_at(second_beats + third_beats);

  // Carrier 0's job in cycle 25, carrier 1's symbol 2 in cycle 47
  sched_push(0, 25, first, 1'b1);
  sched_push(other, OTHER_PUSH_AT, second, 1'b0);
  sched_release(OTHER_PACKET_AT);
  sched_hold_at(third_beats);
  sched_status(0, 0);
  sched_status(other, 2);
  staging_write(other, third);

  // Eight ABORT writes of carrier 0, then carrier 1's PUSH. The header is
  // let go on its own schedule, whatever the APB port does.
  fork
    sched_release(OTHER_HEADER_AT);
  join_none
  at_cycle(OTHER_ABORT_AT - 2);
  repeat (8) apb_write(tb_reg_addr("ABORT", 0), 1, 4'h1);
  eighth_done = cycle - sched_zero;
  apb_write(tb_reg_addr("PUSH", other), 1);
  sched_status(other, 3);
  wait (src_enable);
  drain();
  value = 1;
  abort_wait(1, "", value);

  // Schedule as planned
  sched_expect_push(0, 0, 25);
  sched_expect_header(0, 0, 26);
  sched_expect_push(other, 0, OTHER_PUSH_AT);
  sched_expect_header(other, 2, OTHER_PACKET_AT);
  sched_expect_aborts(OTHER_ABORT_AT, 8);
  if (sched_abort_setup.size() == 8) sched_expect("ABORT write 8 setup", sched_abort_setup[7], 102);
  sched_expect_header(other, 3, OTHER_HEADER_AT);
  if (sched_pushes[other].size() == 2) begin
    push_setup = sched_push_setup[other][1];
    $display("carrier %0d PUSH of symbol 3: setup in cycle %0d, completed in cycle %0d after %0d wait cycles",
             other, push_setup, sched_pushes[other][1], sched_push_wait[other][1]);
    sched_expect("carrier 1 PUSH of symbol 3 setup", push_setup, eighth_done + 1);
    if (sched_push_wait[other][1] > PUSH_WAIT)
      error($sformatf("carrier %0d PUSH of symbol 3 waited %0d cycles, its own wait is %0d", other,
                      sched_push_wait[other][1], PUSH_WAIT));
    if (sched_pushes[other][1] >= OTHER_HEADER_AT)
      error($sformatf("carrier %0d PUSH of symbol 3 completed in cycle %0d, not before its header",
                      other, sched_pushes[other][1]));
  end else error($sformatf("carrier %0d: %0d PUSH writes completed, 2 planned", other,
                           sched_pushes[other].size()));

  // Output
  if (sched_beats[0][0] != 0 || out_beats[0] != 0)
    error($sformatf("%0d beats of carrier 0 left after its job was aborted, the first in cycle %0d",
                    out_beats[0], sched_first_beat[0][0]));
  check_all_sizes(other, '{packet_bytes_of(second), packet_bytes_of(third)});
  apb_read_mask(tb_reg_addr("CNT_FRAMING", other), -1, value);
  if (value != 0) error($sformatf("carrier %0d CNT_FRAMING %0d, expected 0", other, value));
  apb_read_mask(tb_reg_addr("QUEUE", other), -1, value);
  if (value != 0) error($sformatf("carrier %0d QUEUE %0d after its packets, expected 0", other, value));
  sched_zero = -1;
endtask

// ABORT STORMS UNDER TRAFFIC
// Both carriers run random jobs under random sink stalls while bursts of 1 to
// 20 ABORT writes hit one carrier or both. The writes come back to back or
// apart, with pushes of new jobs between them, beside a PUSH, while a held
// sink stalls the input, or timed to meet a header beat. Every ABORT cuts the
// beats its carriers owe except one held on the bus (abort_exact), so a record
// of an aborted job that leaves later fails the scoreboard. The plan is drawn
// ahead from the seed and each packet from its own seed. In the large build
// the second pass runs the plan of the first without its ABORT writes, and
// carrier 1, which the first pass never aborts, must match it beat for beat.
// The third pass aborts either carrier or both.
localparam int STORM_JOB = 0;
localparam int STORM_ABORT = 1;
localparam int STORM_GAP = 2;
localparam int STORM_SINK = 3;
localparam int STORM_HOLD = 4;
localparam int STORM_RELEASE = 5;
localparam int STORM_SETTLE = 6;
localparam int STORM_STALL = 7;

// Burst styles beside plain spacing (0)
localparam int STORM_HELD = 1;
localparam int STORM_HEADER = 2;
localparam int STORM_PUSH = 3;

localparam int PUSH_ALONE = 0;
localparam int PUSH_BEFORE = 1;  // the ABORT write follows the PUSH write
localparam int PUSH_AFTER = 2;  // the ABORT write comes between staging and PUSH

localparam int STORM_NO_AIM = -100;
localparam int STORM_LONG_BURST = 8;  // writes in a long burst
localparam int STORM_ROOM_HOLD = 1000;  // cycles waiting for queue room before a held sink is let go

typedef struct {
  int kind;
  int carrier;  // job carrier, or the ABORT and HOLD carrier mask
  int value;  // gap cycles, sink rate, or header offset of an ABORT
  int period;  // sink stretch period
  int place;  // PUSH placement
  int index;  // write within its burst
  int length;  // writes of the burst
  desc_s d;
  int seed;
  real snr;
  bit noise;
} storm_step_s;

storm_step_s storm_steps[$];
longint storm_starts[$];  // stimulus index of each unsent header
int storm_start_carrier[$];
int storm_sent[CARRIERS];
int storm_sizes[CARRIERS][$];  // packet bytes of every job sent
bit storm_hit[CARRIERS];  // aborted since the last settle
bit storm_ever[CARRIERS];  // aborted in this run
int storm_symbol[CARRIERS];
int storm_jobs;
int storm_seed;

// Figures of a run
int storm_writes, storm_bursts, storm_longest, storm_owed, storm_owed_runs;
int storm_input_low, storm_held, storm_held_other, storm_beside_push;
int storm_aims, storm_aim_hits, storm_aim_near, storm_aim_target;

function automatic void storm_figures_clear();
  storm_writes = 0;
  storm_bursts = 0;
  storm_longest = 0;
  storm_owed = 0;
  storm_owed_runs = 0;
  storm_input_low = 0;
  storm_held = 0;
  storm_held_other = 0;
  storm_beside_push = 0;
  storm_aims = 0;
  storm_aim_hits = 0;
  storm_aim_near = 0;
  storm_aim_target = 0;
endfunction

function automatic void storm_job(input int c, input int place, input int max_re = 48);
  storm_step_s step = '{default: 0};
  step.kind = STORM_JOB;
  step.carrier = c;
  step.place = place;
  step.d = random_desc(storm_symbol[c], max_re);
  if (tb_stim_random(2) == 0) step.d.cap = MAX_CAP;
  step.seed = storm_seed * 4096 + storm_jobs;
  step.snr = real'(tb_stim_random(45));
  step.noise = tb_stim_random(3) == 0;
  storm_symbol[c] = (storm_symbol[c] + 1) % 14;
  storm_jobs++;
  storm_steps.push_back(step);
endfunction

function automatic void storm_simple(input int kind, input int carrier, input int value,
                                    input int period = 0);
  storm_step_s step = '{default: 0};
  step.kind = kind;
  step.carrier = carrier;
  step.value = value;
  step.period = period;
  storm_steps.push_back(step);
endfunction

// Draws the whole plan before any packet, because each packet reseeds the
// stimulus generator
function automatic void storm_plan(input int seed, input int bursts, input bit either);
  int rates[4] = '{40, 70, 90, 100};
  int offsets[4] = '{-1, 0, 0, 1};  // header acceptance from the ABORT completion
  int first_style;
  storm_steps.delete();
  storm_jobs = 0;
  storm_seed = seed;
  tb_stim_seed(64'(seed));
  for (int c = 0; c < CARRIERS; c++) storm_symbol[c] = tb_stim_random(14);
  for (int c = 0; c < CARRIERS; c++) repeat (2) storm_job(c, PUSH_ALONE);
  first_style = tb_stim_random(4);

  for (int b = 0; b < bursts; b++) begin
    int targets = either ? 1 + tb_stim_random((1 << CARRIERS) - 1) : 1;
    int length = 1 + tb_stim_random(20);
    int style = (first_style + b) % 4;
    int aim_at = style == STORM_HEADER ? tb_stim_random(length) : -1;
    int push_at = style == STORM_PUSH ? tb_stim_random(length) : -1;
    int period = tb_stim_random(3) == 0 ? 150 + tb_stim_random(200) : 0;

    // Traffic ahead of the burst. In a held burst it is long enough to fill
    // the reorder slots, so that the input stalls.
    storm_simple(STORM_SINK, 0, rates[tb_stim_random(4)], period);
    storm_simple(STORM_GAP, 0, tb_stim_random(400));
    if (style == STORM_HELD) storm_simple(STORM_HOLD, 0, 0);
    repeat (style == STORM_HELD ? 3 : 1 + tb_stim_random(3))
      storm_job(tb_stim_random(CARRIERS), PUSH_ALONE, style == STORM_HELD ? 400 : 48);
    if (style == STORM_HELD) storm_simple(STORM_STALL, targets, 0);

    // The burst
    for (int i = 0; i < length; i++) begin
      storm_step_s step = '{default: 0};
      bit push_first = tb_stim_random(2) == 0;
      bit aim = i == aim_at || style == STORM_HEADER && tb_stim_random(3) == 0;
      if (i == push_at && push_first)
        storm_job(tb_stim_random(CARRIERS), PUSH_BEFORE);
      if (aim) storm_job(tb_stim_random(CARRIERS), PUSH_ALONE);
      step.kind = STORM_ABORT;
      step.carrier = targets;
      step.value = aim ? offsets[tb_stim_random(4)] : STORM_NO_AIM;
      step.index = i;
      step.length = length;
      storm_steps.push_back(step);
      if (i == push_at && !push_first)
        storm_job(tb_stim_random(CARRIERS), PUSH_AFTER);
      if (i < length - 1) begin
        int spacing = tb_stim_random(10);
        if (spacing >= 8) storm_simple(STORM_GAP, 0, 9 + tb_stim_random(60));
        else if (spacing >= 5) storm_simple(STORM_GAP, 0, 1 + tb_stim_random(8));
        if (tb_stim_random(5) == 0)
          storm_job(tb_stim_random(CARRIERS), PUSH_ALONE);
      end
    end
    if (style == STORM_HELD) begin
      storm_simple(STORM_GAP, 0, tb_stim_random(200));
      storm_simple(STORM_RELEASE, 0, 0);
    end
    if (tb_stim_random(3) == 0) storm_simple(STORM_SETTLE, 0, 0);
  end

  // Jobs after the last write
  storm_simple(STORM_SETTLE, 0, 0);
  for (int c = 0; c < CARRIERS; c++) storm_job(c, PUSH_ALONE);
endfunction

// Waits until a push cannot find the queue full and no two unsent headers of
// the carrier share a symbol
task automatic storm_room(input int c);
  int waited = 0;
  phase = $sformatf("storm queue room on carrier %0d", c);
  while (model_counter("QUEUE", c) > DESC_DEPTH - 2 || storm_sent[c] - hdr_seen[c] > 5) begin
    tick();
    waited++;
    if (waited == STORM_ROOM_HOLD) sink_hold = 1'b0;
  end
endtask

task automatic storm_send(input storm_step_s step);
  int status;
  apb_read(tb_reg_addr("PUSH_STATUS", step.carrier), status);
  if (status != 0)
    error($sformatf("carrier %0d push of symbol %0d rejected with code %0d", step.carrier,
                    step.d.symbol, status));
  storm_starts.push_back(src_popped + longint'(tb_src_pending()));
  storm_start_carrier.push_back(step.carrier);
  tb_stim_seed(64'(step.seed));
  tb_stim_option("snr_db", step.snr);
  tb_stim_option("noise_only", step.noise ? 1.0 : 0.0);
  send(step.carrier, step.d);
  storm_sent[step.carrier]++;
  storm_sizes[step.carrier].push_back(packet_bytes_of(step.d));
endtask

// Holds the source back with the next unsent header first in line, and gives
// its carrier
task automatic storm_hold_header(output bit ok, output int c);
  int waited = 0;
  ok = 1'b0;
  c  = 0;
  while (storm_starts.size() > 0 && storm_starts[0] < src_popped) begin
    void'(storm_starts.pop_front());
    void'(storm_start_carrier.pop_front());
  end
  if (storm_starts.size() == 0) return;
  c = storm_start_carrier[0];
  phase = "storm header held back";
  while (src_popped < storm_starts[0] && waited < 3000) begin
    tick();
    waited++;
  end
  if (src_popped != storm_starts[0]) return;
  src_enable = 1'b0;
  while (src_have && waited < 3000) begin
    tick();
    waited++;
  end
  if (src_have) src_enable = 1'b1;
  else ok = 1'b1;
endtask

task automatic storm_abort(input storm_step_s step, input bit push_after, input storm_step_s job);
  int owed = 0, c, saved;
  bit aimed = 1'b0;
  longint base, done_at, header_at;
  if (push_after) begin
    storm_room(job.carrier);
    staging_write(job.carrier, job.d);
  end
  if (step.value != STORM_NO_AIM) storm_hold_header(aimed, c);

  // Output owed and input held at the write
  for (int t = 0; t < CARRIERS; t++)
    if (step.carrier[t]) foreach (expected[t][k]) if (!expected[t][k].marker) owed++;
  storm_writes++;
  if (owed > 0) storm_owed++;
  if (step.index == 0) begin
    storm_bursts++;
    if (step.length > storm_longest) storm_longest = step.length;
    if (owed > 0 && step.length >= STORM_LONG_BURST) storm_owed_runs++;
  end
  if (!s_tready) storm_input_low++;
  for (int t = 0; t < CARRIERS; t++)
    if (step.carrier[t]) begin
      storm_hit[t]  = 1'b1;
      storm_ever[t] = 1'b1;
    end

  if (aimed) begin
    saved = src_rate;
    src_rate = 100;
    base = cycle;
    fork
      release_header(c, base, COLLIDE_START + step.value, header_at);
      begin
        wait_cycles(COLLIDE_START);
        apb_write(tb_reg_addr("ABORT", 0), step.carrier);
        done_at = cycle;
      end
    join
    src_rate = saved;
    storm_aims++;
    if (header_at == done_at) begin
      storm_aim_hits++;
      if (step.carrier[c]) storm_aim_target++;
    end
    if (header_at >= done_at - 1 && header_at <= done_at + 1) storm_aim_near++;
  end else apb_write(tb_reg_addr("ABORT", 0), step.carrier);

  if (push_after) begin
    apb_write(tb_reg_addr("PUSH", job.carrier), 1);
    storm_beside_push++;
    storm_send(job);
  end
endtask

task automatic storm_run(input bit aborts);
  int value;
  bit deferred = 1'b0;
  storm_step_s held_job;
  storm_starts.delete();
  storm_start_carrier.delete();
  for (int c = 0; c < CARRIERS; c++) begin
    storm_sent[c] = 0;
    storm_sizes[c].delete();
    storm_hit[c]  = 1'b0;
    storm_ever[c] = 1'b0;
  end
  storm_figures_clear();

  for (int k = 0; k < storm_steps.size(); k++) begin
    storm_step_s step = storm_steps[k];
    case (step.kind)
      STORM_JOB: begin
        storm_room(step.carrier);
        staging_write(step.carrier, step.d);
        apb_write(tb_reg_addr("PUSH", step.carrier), 1);
        if (aborts && step.place == PUSH_BEFORE) begin
          held_job = step;
          deferred = 1'b1;
        end else storm_send(step);
      end
      STORM_ABORT:
      if (aborts) begin
        bit after = k + 1 < storm_steps.size() && storm_steps[k+1].kind == STORM_JOB &&
            storm_steps[k+1].place == PUSH_AFTER;
        storm_abort(step, after, after ? storm_steps[k+1] : step);
        if (after) k++;
        if (deferred) begin
          storm_beside_push++;
          storm_send(held_job);
          deferred = 1'b0;
        end
      end
      STORM_GAP: wait_cycles(step.value);
      STORM_SINK: set_sink(step.value, step.period, step.period / 3);
      STORM_HOLD: sink_hold = aborts;
      STORM_STALL:
      if (aborts) begin
        int low = 0;
        phase = "storm input held";
        for (int t = 0; t < 3000 && low < 16; t++) begin
          tick();
          low = s_tready ? 0 : low + 1;
        end
        if (low >= 16) begin
          storm_held++;
          if (m_tvalid && !step.carrier[int'(m_tid)]) storm_held_other++;
        end
      end
      STORM_RELEASE: sink_hold = 1'b0;
      STORM_SETTLE: begin
        sink_hold = 1'b0;
        value = (1 << CARRIERS) - 1;
        abort_wait(-1, "storm: ", value);
        apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
        for (int c = 0; c < CARRIERS; c++)
          if (storm_hit[c] && !value[8*c+6])
            error($sformatf("carrier %0d abort-finished cause not set after a burst", c));
        apb_write(tb_reg_addr("IRQ_STATUS", 0), 32'h4040);
        foreach (storm_hit[c]) storm_hit[c] = 1'b0;
      end
      default: error($sformatf("storm step of kind %0d", step.kind));
    endcase
  end

  // Jobs pushed after the last write come out whole, and so does every job of
  // a carrier never aborted
  drain();
  for (int c = 0; c < CARRIERS; c++)
    if (storm_ever[c]) check_last_sizes(c, '{storm_sizes[c][$]});
    else check_all_sizes(c, storm_sizes[c]);
  $display(
      "MEASURED %s: %0d ABORT writes in %0d bursts (longest %0d), %0d with output owed, %0d bursts of %0d or more with output owed, %0d with the input stalled",
      test_name, storm_writes, storm_bursts, storm_longest, storm_owed, storm_owed_runs, STORM_LONG_BURST,
      storm_input_low);
  $display(
      "MEASURED %s: %0d bursts with the input held by the sink (%0d by a carrier not aborted), %0d writes beside a PUSH, %0d aimed at a header, %0d in its cycle (%0d of an aborted carrier), %0d within a cycle",
      test_name, storm_held, storm_held_other, storm_beside_push, storm_aims, storm_aim_hits,
      storm_aim_target, storm_aim_near);
endtask

task automatic test_abort_storm();
  int seed = plusarg_int("SEED", 1);
  int bursts = plusarg_int("BURSTS", 8);
  int passes = CARRIERS > 1 ? 3 : 1;
  int other = CARRIERS - 1;
  int hits = 0, held = 0, owed_runs = 0, beside = 0;
  beat_s first[$];
  abort_exact = 1'b1;
  record_beats = 1'b1;
  if (!$test$plusargs("MAX_CYCLES")) max_cycles = 100_000 + longint'(passes * bursts) * 8_000;

  for (int pass = 0; pass < passes; pass++) begin
    if (pass > 0) begin
      final_checks();
      reset_dut(4);
      recorded[other].delete();
    end
    if (pass != 1) storm_plan(seed + pass, bursts, pass == 2);
    phase = $sformatf("storm pass %0d", pass);
    $display("storm pass %0d: %s", pass, pass == 0 ? "carrier 0 aborted" : pass == 1 ?
             "no aborts" : "either carrier aborted");
    storm_run(pass != 1);
    hits += storm_aim_hits;
    held += storm_held;
    owed_runs += storm_owed_runs;
    beside += storm_beside_push;
    if (pass == 0) first = recorded[other];

    // Carrier 1 beside the storm against the run without it
    if (pass == 1) begin
      if (first.size() != recorded[other].size())
        error($sformatf("carrier %0d: %0d beats beside the aborts, %0d without", other,
                        first.size(), recorded[other].size()));
      foreach (first[k])
        if (k < recorded[other].size() && !beats_equal(first[k], recorded[other][k]))
          error($sformatf(
                "carrier %0d beat %0d differs from the run without aborts\n  aborts %s\n  clean  %s",
                other, k, beat_text(first[k]), beat_text(recorded[other][k])));
      $display("carrier %0d: %0d beats compared with the run without aborts", other, first.size());
    end
  end

  // The storm must have reached its races
  if (bursts >= 4 && (hits == 0 || held == 0 || owed_runs == 0 || beside == 0))
    error($sformatf(
          "storm missed a race: %0d header hits, %0d held inputs, %0d long bursts with output owed, %0d writes beside a PUSH",
          hits, held, owed_runs, beside));
endtask

// SATURATION CORNERS
// Jobs on the covariance of irc_clamp. tb_stim_corner_aim places part 1 of a
// whitened y or H column of antennas 0 and 1 on an exact value, from its own
// working of the whitening note. Each job names the REs that must leave
// saturated, and the model must flag exactly those, so a rule missing from
// both the model and the block still fails. The scoreboard holds every LLR to
// the model's, and CNT_SAT and cause 2 are read after every job.
localparam int CORNER_Y = 0;
localparam int CORNER_H = 1;
localparam int CORNER_REAL = 0;
localparam int CORNER_IMAG = 1;
localparam int CORNER_TOP = 32767;
localparam int CORNER_BOTTOM = -32768;
localparam int CORNER_CLIP = 20000;  // irc_clamp's vector, whitened part 1 of 35,266
localparam int CORNER_BOUNDARY_RES = 28;

int corner_first[CARRIERS];  // model index of the carrier's next RE
int corner_counted[CARRIERS];  // saturated REs the carrier has sent

function automatic void corner_start();
  tb_stim_corner_clear();
  for (int c = 0; c < CARRIERS; c++) begin
    corner_first[c]   = 0;
    corner_counted[c] = 0;
  end
endfunction

function automatic void corner_put(int channel, int index, int column, int antenna, int imag,
                                   int value);
  if (tb_stim_corner_put(channel, index, column, antenna, imag, value) == 0)
    error($sformatf("sample part %0d of antenna %0d could not be set to %0d", imag, antenna, value));
endfunction

function automatic void corner_aim(int channel, int index, int imag, int target);
  if (tb_stim_corner_aim(channel, index, 0, imag, target) == 0)
    error($sformatf("whitened part %0d of %s %0d could not be placed on %0d", imag,
                    channel == CORNER_H ? "group" : "RE", index, target));
endfunction

// irc_clamp's vector in the real parts of one antenna pair
function automatic void corner_clip(int channel, int index, int column, int pair);
  corner_put(channel, index, column, 2 * pair, CORNER_REAL, -CORNER_CLIP);
  corner_put(channel, index, column, 2 * pair + 1, CORNER_REAL, CORNER_CLIP);
endfunction

function automatic desc_s corner_desc(int symbol, int num_re, int layers, int rx, int qam,
                                      int irc);
  desc_s d = make_desc(symbol, num_re, layers, rx, qam, 4);
  d.irc = irc;
  d.llr_shift = 1;
  return d;
endfunction

// Seven groups of four REs, 1 layer on 2 antennas. Group 0 aims y and groups
// 1 to 4 aim H column 0, each on the largest or smallest s16 value or one LSB
// beyond it. Group 5 holds input samples next to and on the input rule, with
// the second antenna chosen so that whitening clamps nothing, and irc_clamp's
// vector as the y of RE 23. Group 6 has that vector in H column 0.
function automatic void corner_boundary(input int irc, output int want[$]);
  tb_stim_corner_clear();
  corner_aim(CORNER_Y, 0, CORNER_REAL, CORNER_TOP);
  corner_aim(CORNER_Y, 1, CORNER_REAL, CORNER_TOP + 1);
  corner_aim(CORNER_Y, 2, CORNER_IMAG, CORNER_BOTTOM);
  corner_aim(CORNER_Y, 3, CORNER_IMAG, CORNER_BOTTOM - 1);
  corner_aim(CORNER_H, 1, CORNER_REAL, CORNER_TOP);
  corner_aim(CORNER_H, 2, CORNER_REAL, CORNER_TOP + 1);
  corner_aim(CORNER_H, 3, CORNER_IMAG, CORNER_BOTTOM);
  corner_aim(CORNER_H, 4, CORNER_IMAG, CORNER_BOTTOM - 1);

  corner_put(CORNER_Y, 20, 0, 0, CORNER_REAL, -32767);
  corner_put(CORNER_Y, 20, 0, 1, CORNER_REAL, -30000);
  corner_put(CORNER_Y, 21, 0, 0, CORNER_REAL, -32768);
  corner_put(CORNER_Y, 21, 0, 1, CORNER_REAL, -30000);
  corner_put(CORNER_Y, 22, 0, 0, CORNER_IMAG, 30000);
  corner_put(CORNER_Y, 22, 0, 1, CORNER_IMAG, 32767);
  corner_clip(CORNER_Y, 23, 0, 0);
  corner_clip(CORNER_H, 6, 0, 0);

  if (irc != 0) want = '{1, 3, 8, 9, 10, 11, 16, 17, 18, 19, 21, 22, 23, 24, 25, 26, 27};
  else want = '{21, 22};
endfunction

// Pushes d on carrier c and queues its packet, drawn from seed with the
// samples set since the last clear
task automatic corner_send(input int c, input desc_s d, input int seed);
  push_ok(c, d);
  tb_stim_seed(64'(seed));
  tb_stim_option("snr_db", 30.0);
  void'(tb_stim_corner_packet(c, d.symbol, d.num_re, d.layers, d.rx, d.qam, d.group, d.irc));
endtask

// Run after a drain. Checks the model's flags of carrier c's next num_re REs
// against want, reads CNT_SAT and cause 2 against the model and the count,
// and clears the cause for the next job.
task automatic corner_check(input int c, input int num_re, input int want[$], input string what);
  int sat, rank, cap, pos, count, status;
  int cause = tb_reg_irq_bit(c, 2);
  for (int i = 0; i < num_re; i++) begin
    bit must = 1'b0;
    foreach (want[k]) if (want[k] == i) must = 1'b1;
    if (tbr_dpi_model_re_flags(model, c, corner_first[c] + i, sat, rank, cap, pos) == 0)
      error($sformatf("%s, carrier %0d: the model gave no RE %0d", what, c, i));
    else if (sat != int'(must))
      error($sformatf("%s, carrier %0d RE %0d: model saturation %0d, expected %0d", what, c, i,
                      sat, must));
  end
  corner_first[c] += num_re;
  corner_counted[c] += want.size();

  apb_read_mask(tb_reg_addr("CNT_SAT", c), -1, count);
  if (count != corner_counted[c])
    error($sformatf("%s, carrier %0d: CNT_SAT %0d, expected %0d", what, c, count,
                    corner_counted[c]));
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), cause, status);
  if (((status & cause) != 0) != (want.size() > 0))
    error($sformatf("%s, carrier %0d: saturation cause %0d after %0d saturated REs", what, c,
                    (status & cause) != 0, want.size()));
  apb_write(tb_reg_addr("IRQ_STATUS", 0), cause);
  $display("%s, carrier %0d: %0d of %0d REs saturated, CNT_SAT %0d", what, c, want.size(), num_re,
           count);
endtask

function automatic void corner_same(input int c, input beat_s first[$], input string what);
  if (first.size() != recorded[c].size())
    error($sformatf("%s, carrier %0d: %0d beats, %0d in the reference run", what, c,
                    recorded[c].size(), first.size()));
  foreach (first[k])
    if (k < recorded[c].size() && !beats_equal(recorded[c][k], first[k]))
      error($sformatf("%s, carrier %0d beat %0d differs\n  seen      %s\n  reference %s", what, c, k,
                      beat_text(recorded[c][k]), beat_text(first[k])));
endfunction

task automatic test_irc_sat_boundary();
  int want[$];
  desc_s d;
  corner_start();
  for (int c = 0; c < CARRIERS; c++) begin
    d = corner_desc(c, CORNER_BOUNDARY_RES, 1, 2, 2, 1);
    corner_boundary(1, want);
    corner_send(c, d, 11 + c);
  end
  drain();
  for (int c = 0; c < CARRIERS; c++) corner_check(c, d.num_re, want, "boundary");
endtask

// irc_clamp's vector in every H column from layers up, on every antenna pair.
// Those columns are ignored, so no RE is saturated and the output equals that
// of the same draw with the columns clear. The vector in column 0 then shows
// that it clamps where it is used.
task automatic test_irc_sat_unused();
  int shapes[2][2] = '{'{1, 2}, '{2, 4}};  // layers, rx
  int none[$];
  int every[$];
  beat_s first[$];
  corner_start();
  record_beats = 1'b1;
  foreach (shapes[s])
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = corner_desc(s, 8, shapes[s][0], shapes[s][1], 2, 1);
      string what = $sformatf("%0d layers on %0d antennas", d.layers, d.rx);
      every.delete();
      for (int i = 0; i < d.num_re; i++) every.push_back(i);

      tb_stim_corner_clear();
      for (int g = 0; g < d.num_re / d.group; g++)
        for (int column = d.layers; column < 4; column++)
          for (int pair = 0; pair < d.rx / 2; pair++) corner_clip(CORNER_H, g, column, pair);
      recorded[c].delete();
      corner_send(c, d, 21 + c);
      drain();
      corner_check(c, d.num_re, none, {what, ", unused columns"});
      first = recorded[c];

      tb_stim_corner_clear();
      recorded[c].delete();
      corner_send(c, d, 21 + c);
      drain();
      corner_check(c, d.num_re, none, {what, ", columns clear"});
      corner_same(c, first, {what, ", unused columns against clear"});

      for (int g = 0; g < d.num_re / d.group; g++) corner_clip(CORNER_H, g, 0, 0);
      corner_send(c, d, 21 + c);
      drain();
      corner_check(c, d.num_re, every, {what, ", column 0"});
    end
endtask

// The samples of the two tests above in irc=0 jobs. Without whitening only the
// input rule marks REs.
task automatic test_irc_sat_off();
  int want[$];
  int none[$];
  corner_start();
  for (int c = 0; c < CARRIERS; c++) begin
    desc_s d = corner_desc(c, CORNER_BOUNDARY_RES, 1, 2, 2, 0);
    corner_boundary(0, want);
    corner_send(c, d, 11 + c);
    drain();
    corner_check(c, d.num_re, want, "boundary samples, irc=0");

    d = corner_desc(2 + c, 8, 1, 2, 2, 0);
    tb_stim_corner_clear();
    for (int g = 0; g < 2; g++)
      for (int column = 0; column < 4; column++) corner_clip(CORNER_H, g, column, 0);
    corner_clip(CORNER_Y, 1, 0, 0);
    corner_send(c, d, 21 + c);
    drain();
    corner_check(c, d.num_re, none, "irc_clamp's vector in y and every column, irc=0");
  end
endtask

// Four layers on four antennas, both carriers at once. A carrier's job either
// clamps, in the y of RE 1 and in one H column of group 1 on the antenna pairs
// it names, or is the same draw without those samples. The four passes take
// every mix, and a carrier's output must be bit-identical in every pass in
// which its own job is the same.
task automatic test_irc_sat_wide();
  bit clamps[4][2] = '{'{1, 1}, '{1, 0}, '{0, 1}, '{0, 0}};  // by pass and carrier
  int clamped[$] = '{1, 4, 5, 6, 7};
  int none[$];
  beat_s first[2][2][$];  // by carrier and whether its job clamps
  bit seen[2][2] = '{'{0, 0}, '{0, 0}};
  int value;
  if (CARRIERS < 2) begin
    error("irc_sat_wide needs both carriers of the large build");
    return;
  end
  corner_start();
  record_beats = 1'b1;
  set_sink(80);
  for (int pass = 0; pass < 4; pass++) begin
    for (int c = 0; c < CARRIERS; c++) begin
      desc_s d = corner_desc(3 + c, 16, 4, 4, 4, 1);
      tb_stim_corner_clear();
      if (clamps[pass][c]) begin
        corner_clip(CORNER_Y, 1, 0, c);
        corner_clip(CORNER_H, 1, c == 0 ? 3 : 0, 1 - c);
      end
      recorded[c].delete();
      corner_send(c, d, 31 + c);
    end
    drain();

    for (int c = 0; c < CARRIERS; c++) begin
      bit own = clamps[pass][c];
      string what = $sformatf("pass %0d (%0d%0d)", pass, clamps[pass][0], clamps[pass][1]);
      if (own) corner_check(c, 16, clamped, what);
      else corner_check(c, 16, none, what);
      apb_read_mask(tb_reg_addr("CNT_RANK", c), -1, value);
      apb_read_mask(tb_reg_addr("CNT_CAP", c), -1, value);
      apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, value);
      if (seen[c][own]) corner_same(c, first[c][own], what);
      else begin
        first[c][own] = recorded[c];
        seen[c][own]  = 1'b1;
      end
    end
  end
endtask

// ABORT BURSTS AT THE TOP LEVEL
// Each test here gives carrier 0 eight ABORT writes back to back while its
// first job is inside, each of which must complete in its first access-phase
// cycle like every access but a PUSH. Every test cuts owed beats exactly
// (abort_exact), so a beat of an aborted job that leaves later fails the
// scoreboard.
localparam int BURST_WRITES = 8;
localparam int BURST_IN = 16;  // carrier 0 REs accepted before the first write
localparam int BURST_LIMIT = 20000;  // cycles allowed for a wait that must end

bit burst_on = 1'b0;
longint burst_out_last[CARRIERS];  // monitor cycle of the last data beat accepted

function automatic void burst_sample();
  longint now = ($time + 5) / 10;  // the monitor's cycle count at this edge
  if (m_tvalid && m_tready && !m_tuser[22] && int'(m_tid) < CARRIERS)
    burst_out_last[int'(m_tid)] = now;
endfunction

always @(posedge clk) if (rst_n && burst_on) burst_sample();

function automatic void burst_start();
  abort_exact = 1'b1;
  burst_on = 1'b1;
  foreach (burst_out_last[c]) burst_out_last[c] = -1;
endfunction

// Every packet draws from its own seed, so that a pass with other traffic
// between the packets sends the same samples
task automatic burst_send(input int c, input desc_s d, input int seed, input bit noise);
  tb_stim_seed(64'(seed));
  tb_stim_option("noise_only", noise ? 1.0 : 0.0);
  send(c, d);
endtask

// Pure noise at the largest cap keeps a job's searches long
function automatic desc_s burst_noise_desc(int symbol, int num_re);
  desc_s d = make_desc(symbol, num_re, MAX_LAYERS, 4, 4, 4);
  d.cap = MAX_CAP;
  return d;
endfunction

task automatic burst_wait_in(input int c, input int res);
  longint start = cycle;
  phase = $sformatf("%0d REs of carrier %0d in", res, c);
  while (in_cycle[c].size() < res && cycle - start < longint'(BURST_LIMIT)) tick();
  if (in_cycle[c].size() < res)
    error($sformatf("carrier %0d: %0d REs accepted, %0d awaited", c, in_cycle[c].size(), res));
endtask

// Writes back to back, each checked to complete in the cycle after its setup
task automatic burst_aborts(input int mask, input int count);
  repeat (count) begin
    longint start = cycle;
    apb_write(tb_reg_addr("ABORT", 0), mask);
    if (cycle != start + 2)
      error($sformatf("ABORT write of %0x started in cycle %0d completed %0d cycles later", mask,
                      start, cycle - start));
  end
endtask

task automatic burst_finish_abort(input int mask);
  int value = mask;
  abort_wait(mask, "", value);
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), 0, value);
  for (int c = 0; c < CARRIERS; c++)
    if (mask[c] && !value[8*c+6])
      error($sformatf("carrier %0d abort-finished cause not set", c));
endtask

function automatic void burst_compare(int c, beat_s reference[$], string what);
  if (reference.size() != recorded[c].size())
    error($sformatf("carrier %0d: %0d beats %s, %0d without", c, reference.size(), what,
                    recorded[c].size()));
  foreach (reference[k])
    if (k < recorded[c].size() && !beats_equal(reference[k], recorded[c][k]))
      error($sformatf("carrier %0d beat %0d %s differs from the run without it\n  with    %s\n  without %s",
                      c, k, what, beat_text(reference[k]), beat_text(recorded[c][k])));
  $display("carrier %0d: %0d beats %s compared with the run without it", c, reference.size(), what);
endfunction

// CARRIER 1 QUEUED BESIDE EIGHT ABORTS OF CARRIER 0
// Carrier 1 has four jobs queued and one in flight when carrier 0's first job
// is aborted eight times. A PUSH of each carrier follows the writes at once.
// Carrier 1's headers must take their queued descriptors with no framing
// error, and its beats must match a second pass without the aborts, every
// packet whole.
localparam int OTHER_JOBS = 6;

task automatic other_queue_pass(input bit aborts);
  int other = CARRIERS - 1;
  int queued, after, value;
  int sizes[$];
  desc_s jobs[OTHER_JOBS];
  desc_s first = burst_noise_desc(0, 96);
  desc_s next = make_desc(9, 16, 1, 2, 4, 4);
  phase = aborts ? "pass with aborts" : "pass without aborts";
  set_sink(90);
  src_enable = 1'b0;
  for (int k = 0; k < OTHER_JOBS; k++) begin
    jobs[k] = make_desc(k, 64, MAX_LAYERS, 4, 4, 4);
    sizes.push_back(packet_bytes_of(jobs[k]));
  end
  for (int k = 0; k < OTHER_JOBS - 1; k++) push_ok(other, jobs[k]);
  push_ok(0, first);
  burst_send(other, jobs[0], 100, 1'b0);
  burst_send(0, first, 200, 1'b1);
  for (int k = 1; k < OTHER_JOBS - 1; k++) burst_send(other, jobs[k], 100 + k, 1'b0);
  src_enable = 1'b1;
  burst_wait_in(0, BURST_IN);

  if (aborts) begin
    apb_read_mask(tb_reg_addr("QUEUE", other), -1, queued);
    if (queued < 2)
      error($sformatf("carrier %0d QUEUE %0d before the writes, 2 or more wanted", other, queued));
    burst_aborts(1, BURST_WRITES);
    apb_read_mask(tb_reg_addr("QUEUE", other), -1, after);
    $display("carrier %0d QUEUE %0d before the %0d ABORT writes and %0d after", other, queued,
             BURST_WRITES, after);
  end

  // Pushes right after the writes
  push_ok(other, jobs[OTHER_JOBS-1]);
  push_ok(0, next);
  burst_send(other, jobs[OTHER_JOBS-1], 100 + OTHER_JOBS - 1, 1'b0);
  burst_send(0, next, 300, 1'b0);
  if (aborts) burst_finish_abort(1);
  drain();
  check_all_sizes(other, sizes);
  if (aborts) check_last_sizes(0, '{packet_bytes_of(next)});
  else check_all_sizes(0, '{packet_bytes_of(first), packet_bytes_of(next)});
  apb_read_mask(tb_reg_addr("CNT_FRAMING", other), -1, value);
  if (value != 0) error($sformatf("carrier %0d CNT_FRAMING %0d, expected 0", other, value));
endtask

task automatic test_abort_other_queue();
  int other = CARRIERS - 1;
  beat_s reference[$];
  if (CARRIERS < 2) begin
    error("abort_other_queue needs the two-carrier build");
    return;
  end
  burst_start();
  record_beats = 1'b1;
  other_queue_pass(1'b1);
  final_checks();
  reference = recorded[other];
  reset_dut(4);
  recorded[other].delete();
  other_queue_pass(1'b0);
  burst_compare(other, reference, "beside the aborts");
endtask

// RESET IN THE ACCESS PHASE OF AN ABORT WRITE
// Carrier 0's first job is inside after seven ABORT writes, with a push
// rejected, a descriptor queued behind the seventh write and, in the large
// build, carrier 1 jobs queued and in flight with its output packet open.
// Reset comes in the access phase of the eighth write, so the write never
// completes and no abort beat may close carrier 1's packet. The write is
// given again in the first cycle after reset and must complete in the next
// cycle. Then every register must read its reset value (cause 6 of that
// write apart) and nothing of the old jobs may leave. A new job is then
// aborted eight times in a row like the first, and the job after it must
// leave whole.
localparam int RESET_QUIET = 2000;  // cycles with the sink open and no job

task automatic test_abort_reset_write();
  string counters[5] = '{"CNT_REJECT", "CNT_FRAMING", "CNT_SAT", "CNT_RANK", "CNT_CAP"};
  string staging[4] = '{"DESC0", "DESC1", "DESC2", "PUSH_STATUS"};
  int other = CARRIERS - 1;
  int value, status;
  longint done, start;
  desc_s jobs[3];
  desc_s first = burst_noise_desc(0, 64);
  desc_s second = burst_noise_desc(1, 64);
  desc_s last = make_desc(2, 16, 1, 2, 4, 4);
  burst_start();
  apb_write(tb_reg_addr("IRQ_ENABLE", 0), -1);
  push(0, make_desc(14, 16, 1, 2, 4, 4), status);
  set_sink(80);

  // Carrier 1's output packet open
  if (CARRIERS > 1) begin
    for (int k = 0; k < 3; k++) begin
      jobs[k] = make_desc(k, 192, MAX_LAYERS, 4, 4, 4);
      push_ok(other, jobs[k]);
    end
    burst_send(other, jobs[0], 100, 1'b0);
    phase = "carrier 1 output open";
    start = cycle;
    while (out_beats[other] == 0 && cycle - start < longint'(BURST_LIMIT)) tick();
  end

  push_ok(0, first);
  burst_send(0, first, 200, 1'b1);
  if (CARRIERS > 1) burst_send(other, jobs[1], 101, 1'b0);
  burst_wait_in(0, BURST_IN);
  burst_aborts(1, BURST_WRITES - 1);
  push_ok(0, make_desc(5, 16, 1, 2, 4, 4));
  if (!irq) error("o_irq low with causes set and enabled before the reset");
  if (CARRIERS > 1 && !out_open[other])
    error($sformatf("carrier %0d output packet not open at the reset", other));

  // The eighth write, with reset low from the end of its setup phase
  done = apb_done_count;
  fork
    apb_write(tb_reg_addr("ABORT", 0), 1);
  join_none
  reset_request = 4;
  tick();
  tb_src_clear();
  src_have = 1'b0;
  tick();
  if (rst_n) error("reset not asserted");
  if (apb_done_count != done) error("the eighth ABORT write completed with reset in its access phase");
  while (!rst_n || reset_request > 0) tick();

  // First cycle after reset
  start = cycle;
  apb_write(tb_reg_addr("ABORT", 0), 1);
  if (cycle != start + 2)
    error($sformatf("ABORT write started in the first cycle after reset completed %0d cycles later",
                    cycle - start));
  burst_finish_abort(1);

  // Registers as reset leaves them
  for (int c = 0; c < CARRIERS; c++) begin
    apb_read_mask(tb_reg_addr("QUEUE", c), -1, value);
    if (value != 0) error($sformatf("carrier %0d QUEUE %0d after reset", c, value));
    foreach (counters[k]) begin
      apb_read_mask(tb_reg_addr(counters[k], c), -1, value);
      if (value != 0) error($sformatf("carrier %0d %s %0d after reset", c, counters[k], value));
    end
    foreach (staging[k]) begin
      apb_read_mask(tb_reg_addr(staging[k], c), -1, value);
      if (value != 0) error($sformatf("carrier %0d %s %08x after reset", c, staging[k], value));
    end
  end
  apb_read_mask(tb_reg_addr("CNT_BLOCK", 0), -1, value);
  if (value != 0) error($sformatf("CNT_BLOCK %0d after reset", value));
  apb_read_mask(tb_reg_addr("IRQ_STATUS", 0), -1, status);
  if (status != tb_reg_irq_bit(0, 6))
    error($sformatf("IRQ_STATUS %08x after reset and one abort, expected %08x", status,
                    tb_reg_irq_bit(0, 6)));
  apb_read_mask(tb_reg_addr("IRQ_ENABLE", 0), -1, value);
  if (value != 0) error($sformatf("IRQ_ENABLE %08x after reset", value));
  if (irq) error("o_irq high after reset");
  for (int k = 0; k < 128; k++) begin
    bit slverr;
    apb_access(1'b0, 4 * k, 0, 4'h0, -1, value, slverr);
  end

  // Nothing of the old jobs leaves
  set_sink(100);
  wait_cycles(RESET_QUIET);
  for (int c = 0; c < CARRIERS; c++)
    if (out_beats[c] != 0)
      error($sformatf("carrier %0d sent %0d beats after the reset", c, out_beats[c]));

  // A new job aborted as the first
  push_ok(0, second);
  burst_send(0, second, 201, 1'b1);
  burst_wait_in(0, BURST_IN);
  burst_aborts(1, BURST_WRITES);
  burst_finish_abort(1);
  push_ok(0, last);
  burst_send(0, last, 202, 1'b0);
  drain();
  check_all_sizes(0, '{packet_bytes_of(last)});
endtask

// EIGHT ABORTS WITH A BEAT PRESENTED UNDER BACKPRESSURE
// Carrier 0's first job has one beat presented and the rest of its REs
// finished when the sink stops. The eight writes complete while the sink
// still stalls, and the presented beat stays on the bus as it is. ABORT reads
// 1 until the beat and the abort beat have gone, and a new job comes out
// whole.
localparam int SINK_SETTLE = 2000;  // cycles for every RE of the job to finish
localparam int SINK_HOLD = 300;

task automatic test_abort_presented_beat();
  desc_s first = make_desc(0, 64, 1, 2, 2, 4);
  desc_s next = make_desc(1, 16, 1, 2, 4, 4);
  longint done, start;
  int value;
  burst_start();
  sink_hold = 1'b1;
  push_ok(0, first);
  burst_send(0, first, 200, 1'b0);
  phase = "first beat presented";
  start = cycle;
  while (!(m_tvalid && m_tid == 0) && cycle - start < longint'(BURST_LIMIT)) tick();
  if (!m_tvalid) error("no beat of carrier 0 presented");
  wait_cycles(SINK_SETTLE);
  burst_aborts(1, BURST_WRITES);
  if (!m_tvalid || m_tid != 0) error("the presented beat of carrier 0 left while the sink stalls");
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("ABORT reads 0 while the presented beat is held by the sink");

  wait_cycles(SINK_HOLD);
  apb_read_mask(tb_reg_addr("ABORT", 0), 0, value);
  if (!value[0]) error("ABORT reads 0 after the sink stalled on the presented beat");
  done = cycle;
  sink_hold = 1'b0;
  set_sink(100);
  while (burst_out_last[0] < done && cycle - done < 100) tick();
  $display("presented beat accepted in cycle %0d, %0d cycles after the sink returned",
           burst_out_last[0], burst_out_last[0] - done);
  if (burst_out_last[0] < done) error("the presented beat never left");
  burst_finish_abort(1);

  push_ok(0, next);
  burst_send(0, next, 201, 1'b0);
  drain();
  if (abort_beats[0] != 1) error($sformatf("%0d abort beats, expected 1", abort_beats[0]));
  check_last_sizes(0, '{packet_bytes_of(next)});
endtask

// EIGHT ABORTS OF REs BEHIND THE OTHER CARRIER'S
// With the sink stopped, carrier 1 sends more REs than its reorder slots and
// dispatch queue hold (128 and 96 + 3), then carrier 0 sends a job. The front
// end passes REs in arrival order, so carrier 0's REs wait behind carrier 1's
// and stay in the front end while the sink is stopped. The eight writes come
// then, and the sink returns BEHIND_HOLD cycles after the first. Carrier 1
// must give its whole packet, nothing of carrier 0's job may leave, and a new
// job of carrier 0 follows whole.
localparam int BEHIND_RE = 320;
localparam int BEHIND_SETTLE = 400;
localparam int BEHIND_HOLD = 600;

task automatic test_abort_behind_other();
  int other = CARRIERS - 1;
  desc_s front = make_desc(0, BEHIND_RE, MAX_LAYERS, 4, 4, 4);
  desc_s first = make_desc(0, 32, 1, 2, 2, 4);
  desc_s next = make_desc(1, 16, 1, 2, 4, 4);
  longint start;
  if (CARRIERS < 2) begin
    error("abort_behind_other needs the two-carrier build");
    return;
  end
  burst_start();
  sink_hold = 1'b1;
  push_ok(other, front);
  push_ok(0, first);
  burst_send(other, front, 100, 1'b0);
  burst_send(0, first, 200, 1'b0);
  phase = "input behind a stopped sink";
  start = cycle;
  while ((tb_src_pending() > 0 || src_have) && cycle - start < 5000) tick();
  if (in_cycle[0].size() != first.num_re)
    error($sformatf("carrier 0: %0d of %0d REs accepted with the sink stopped",
                    in_cycle[0].size(), first.num_re));
  wait_cycles(BEHIND_SETTLE);
  fork
    begin
      wait_cycles(BEHIND_HOLD);
      sink_hold = 1'b0;
      set_sink(100);
    end
  join_none
  burst_aborts(1, BURST_WRITES);
  wait (!sink_hold);
  burst_finish_abort(1);

  push_ok(0, next);
  burst_send(0, next, 201, 1'b0);
  drain();
  check_all_sizes(other, '{packet_bytes_of(front)});
  check_all_sizes(0, '{packet_bytes_of(next)});
endtask

// ONE WRITE ABORTING BOTH CARRIERS AFTER SEVEN OF ONE
// Carrier 0's first job is inside and carrier 1 has one job in flight and one
// queued, with its output started. Seven writes abort carrier 0, and the
// eighth names both carriers and aborts both in its cycle. Carrier 1's queue
// is then empty, its packets are cut with no framing error, and no beat owed
// by either carrier leaves except one on the bus. Both carriers then take new
// jobs.
task automatic test_abort_both_eighth();
  int other = CARRIERS - 1;
  int value;
  longint start;
  desc_s first = burst_noise_desc(0, 64);
  desc_s jobs[2];
  desc_s next = make_desc(9, 16, 1, 2, 4, 4);
  if (CARRIERS < 2) begin
    error("abort_both_eighth needs the two-carrier build");
    return;
  end
  burst_start();
  set_sink(90);
  src_enable = 1'b0;
  for (int k = 0; k < 2; k++) begin
    jobs[k] = make_desc(k, 64, MAX_LAYERS, 4, 4, 4);
    push_ok(other, jobs[k]);
  end
  push_ok(0, first);
  burst_send(other, jobs[0], 100, 1'b0);
  burst_send(0, first, 200, 1'b1);
  burst_send(other, jobs[1], 101, 1'b0);
  src_enable = 1'b1;
  burst_wait_in(0, BURST_IN);
  burst_aborts(1, BURST_WRITES - 1);
  phase = "carrier 1 output started";
  start = cycle;
  while (out_beats[other] == 0 && cycle - start < longint'(BURST_LIMIT)) tick();
  if (out_beats[other] == 0) error($sformatf("no beat of carrier %0d before the eighth write", other));
  burst_aborts(3, 1);
  apb_read_mask(tb_reg_addr("QUEUE", other), -1, value);
  if (value != 0) error($sformatf("carrier %0d QUEUE %0d after the write", other, value));
  burst_finish_abort(3);

  for (int c = 0; c < CARRIERS; c++) begin
    push_ok(c, next);
    burst_send(c, next, 300 + c, 1'b0);
  end
  drain();
  for (int c = 0; c < CARRIERS; c++) begin
    check_last_sizes(c, '{packet_bytes_of(next)});
    apb_read_mask(tb_reg_addr("CNT_FRAMING", c), -1, value);
    if (value != 0) error($sformatf("carrier %0d CNT_FRAMING %0d, expected 0", c, value));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random(12);
    "random_long": test_random(200, 1'b1);
    "stall": test_stall(1);
    "stall_long": test_stall(4);
    "full_symbols": test_full_symbols();
    "reject_middle": test_reject_middle();
    "missing_tlast": test_missing_tlast();
    "drop_states": test_drop_states();
    "reset_mid": test_reset_mid();
    "regs": test_regs();
    "reject_codes": test_reject_codes();
    "queue_full": test_queue_full();
    "cnt_clear": test_cnt_clear();
    "abort": test_abort();
    "robust": test_robust();
    "corner": test_corner();
    "perf": perf_run(CARRIERS, 6, 256, MAX_QAM_BITS, LINE_RATE, '{PURE_NOISE}, 0);
    "perf_clean": perf_run(CARRIERS, 6, 256, MAX_QAM_BITS, LINE_RATE, '{40.0}, 0);
    // R9 and R10: 1,000 easy REs, then pure noise in the same symbol. A list
    // of one leaf lets the clean REs finish early and fill the surplus.
    "easy_noise": perf_run(1, 1, 3000, MAX_QAM_BITS, LINE_RATE, '{40.0}, 1000, 1);
    "easy_noise_full":
    perf_run(CARRIERS, 1, MAX_SC, MAX_QAM_BITS, LINE_RATE, '{40.0}, 1000, 1, plusarg_int("IRC", 0));
    "perf_full":
    perf_run(CARRIERS, plusarg_int("SYMBOLS", 4), MAX_SC, MAX_QAM_BITS, LINE_RATE, '{PURE_NOISE}, 0,
             LEAF_MAX, plusarg_int("IRC", 0));
    "snr_sweep":
    perf_run(CARRIERS, 10 / CARRIERS, plusarg_int("RE", MAX_SC), MAX_QAM_BITS, LINE_RATE,
             '{-5.0, 0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0, 35.0, 40.0}, 0, LEAF_MAX, plusarg_int(
             "IRC", 0));
    "hol_drain": test_hol_drain();
    "robust_full": test_robust_full();
    "irc_interferer": test_irc_interferer();
    "irc_zero_pivot": test_irc_zero_pivot();
    "irc_alternate": test_irc_alternate();
    "irc_abort_pivot": test_irc_abort_pivot();
    "abort_in_flight": test_abort_in_flight();
    "header_closes": test_header_closes();
    "header_tlast": test_header_tlast();
    "unbuilt_carrier": test_unbuilt_carrier();
    "abort_overlap": test_abort_overlap();
    "b2b_headers": test_b2b_headers(1'b0);
    "b2b_headers_stall": test_b2b_headers(1'b1);
    "result_select": test_result_select(plusarg_int("ROUNDS", 2));
    "result_select_abort": test_result_select_abort();
    "push_header": test_push_header();
    "abort_header": test_abort_header();
    "reset_state": test_reset_state();
    "cnt_clear_carrier": test_cnt_clear_carrier();
    "ignored_fields": test_ignored_fields();
    "abort_both": test_abort_both();
    "abort_closeout": test_abort_closeout();
    "abort_strobe": test_abort_strobe();
    "push_strobe": test_push_strobe();
    "cnt_clear_rank": test_cnt_clear_rank();
    "cnt_clear_reject": test_cnt_clear_reject();
    "irq_lag": test_irq_lag();
    "cnt_strobe": test_cnt_strobe();
    "queue_full_pop": test_queue_full_pop();
    "abort_framing": test_abort_framing();
    "irc_clamp": test_irc_clamp();
    "abort_repeat": test_abort_repeat(plusarg_int("ABORTS", 8));
    "abort_storm": test_abort_storm();
    "irc_sat_boundary": test_irc_sat_boundary();
    "irc_sat_unused": test_irc_sat_unused();
    "irc_sat_off": test_irc_sat_off();
    "irc_sat_wide": test_irc_sat_wide();
    "abort_other_push": test_abort_other_push();
    "abort_other_queue": test_abort_other_queue();
    "abort_reset_write": test_abort_reset_write();
    "abort_presented_beat": test_abort_presented_beat();
    "abort_behind_other": test_abort_behind_other();
    "abort_both_eighth": test_abort_both_eighth();
    default: error($sformatf("no test named %s", name));
  endcase
endtask
