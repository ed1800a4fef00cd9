module tbr_fv_cmd
  import tbr_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_psel,
    input logic                          i_penable,
    input logic                          i_pwrite,
    input logic       [  APB_ADDR_W-1:0] i_paddr,
    input logic       [  APB_DATA_W-1:0] i_pwdata,
    input logic       [             3:0] i_pstrb,
    input logic       [NUM_CARRIERS-1:0] i_desc_pop,
    input logic       [NUM_CARRIERS-1:0] i_ing_abort_done,
    input logic       [NUM_CARRIERS-1:0] i_egr_abort_done,
    input logic       [NUM_CARRIERS-1:0] i_framing_inc,
    input logic                          i_block_framing_inc,
    input logic       [NUM_CARRIERS-1:0] i_pivot_flag,
    input events_t    [NUM_CARRIERS-1:0] i_events,
    input logic       [             1:0] i_rec_count,
    input logic       [   CAR_IDX_W-1:0] i_rec_carrier,
    input logic       [     EPOCH_W-1:0] i_rec_epoch,
    input logic                          i_lat_take,
    input logic       [   CAR_IDX_W-1:0] i_lat_carrier,
    input logic       [     EPOCH_W-1:0] i_lat_epoch,
    input epoch_set_t                    i_disp_held,
    input epoch_set_t [ NUM_ENGINES-1:0] i_srch_held,
    input epoch_set_t                    i_llr_held
);

  localparam int WAIT_W = 5;
  localparam int PUSH_BOUND = 16;

  logic       [  APB_DATA_W-1:0]              prdata;
  logic                                       pready;
  logic                                       pslverr;
  desc_view_t [NUM_CARRIERS-1:0]              desc_view;
  logic       [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic       [NUM_CARRIERS-1:0]              abort;
  logic                                       irq;

  tbr_cmd u_cmd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (3'b000),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_desc_view        (desc_view),
      .i_desc_pop         (i_desc_pop),
      .o_epoch            (epoch),
      .o_abort            (abort),
      .i_ing_abort_done   (i_ing_abort_done),
      .i_egr_abort_done   (i_egr_abort_done),
      .i_rec_count        (i_rec_count),
      .i_rec_carrier      (i_rec_carrier),
      .i_rec_epoch        (i_rec_epoch),
      .i_lat_take         (i_lat_take),
      .i_lat_carrier      (i_lat_carrier),
      .i_lat_epoch        (i_lat_epoch),
      .i_disp_held        (i_disp_held),
      .i_srch_held        (i_srch_held),
      .i_llr_held         (i_llr_held),
      .i_framing_inc      (i_framing_inc),
      .i_block_framing_inc(i_block_framing_inc),
      .i_pivot_flag       (i_pivot_flag),
      .i_events           (i_events),
      .o_irq              (irq)
  );

  // APB4 HISTORY
  logic                  setup_r;  // setup phase last cycle
  logic                  wait_r;  // access phase last cycle, not completed
  logic                  done_r;  // transfer completed last cycle
  logic                  pop_ok;
  logic                  apb_stable;
  logic                  in_access;
  logic [    WAIT_W-1:0] wait_cnt_r;
  logic                  psel_r;
  logic                  pwrite_r;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic [APB_DATA_W-1:0] pwdata_r;
  logic [           3:0] pstrb_r;

  assign in_access = i_psel && i_penable;

  // EPOCHS IN USE
  // The record counts see the streams of tbr_ing and tbr_disp, and the unit
  // sets stand in for tbr_disp, the engines and tbr_llr.
  epoch_set_t flight_expect;
  epoch_set_t unit_held;
  epoch_set_t held_all;

  tbr_fv_cmd_flight_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_count  (i_rec_count),
      .i_rec_carrier(i_rec_carrier),
      .i_rec_epoch  (i_rec_epoch),
      .i_lat_take   (i_lat_take),
      .i_lat_carrier(i_lat_carrier),
      .i_lat_epoch  (i_lat_epoch),
      .i_count      (u_cmd.u_flight.count_r),
      .i_held       (u_cmd.flight_held),
      .o_expect_held(flight_expect)
  );

  always_comb begin
    unit_held = i_disp_held | i_llr_held;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      unit_held = unit_held | i_srch_held[e];
    end
  end

  assign held_all = flight_expect | unit_held;

  // ABORT WRITES
  // A unit bit that was clear may only be set for an epoch the carrier had one
  // or two cycles before, because records are made with the current epoch and
  // reported two cycles later. A record enters the count with its carrier's
  // epoch of this cycle or one of the two before.
  logic                                       abort_write;
  logic                                       abort_done;
  logic                                       abort_blocked;
  logic                                       abort_free_r;  // unblocked ABORT write, not done
  logic                                       abort_held_r;  // blocked ABORT write, not done
  logic       [NUM_CARRIERS-1:0]              abort_named;
  logic       [NUM_CARRIERS-1:0]              abort_r;
  logic       [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_model_r;
  logic                                       held_ok;
  logic                                       rec_ok;
  logic                                       fresh_ok;
  epoch_set_t                                 unit_held_r;
  logic       [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_d1_r;
  logic       [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_d2_r;

  assign abort_write = i_pwrite && i_paddr == APB_ADDR_W'(12'h008) && i_pstrb[0] &&
      i_pwdata[NUM_CARRIERS-1:0] != '0;
  assign abort_done = in_access && pready && abort_write;
  assign abort_named = abort_done ? i_pwdata[NUM_CARRIERS-1:0] : '0;

  always_comb begin
    abort_blocked = 1'b0;
    held_ok = 1'b1;
    rec_ok = 1'b1;
    fresh_ok = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (i_pwdata[c] && held_all[c][EPOCH_W'(epoch_model_r[c]+1'b1)]) begin
        abort_blocked = 1'b1;
      end
      if (abort_r[c] && held_all[c][epoch_model_r[c]]) begin
        fresh_ok = 1'b0;
      end
      if (i_rec_count != '0 && i_rec_carrier == CAR_IDX_W'(c) && i_rec_epoch != epoch[c] &&
          i_rec_epoch != epoch_d1_r[c] && i_rec_epoch != epoch_d2_r[c]) begin
        rec_ok = 1'b0;
      end
      for (int e = 0; e < EPOCHS; e++) begin
        if (unit_held[c][e] && !unit_held_r[c][e] && EPOCH_W'(e) != epoch_d1_r[c] &&
            EPOCH_W'(e) != epoch_d2_r[c]) begin
          held_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_free_r  <= 1'b0;
      abort_held_r  <= 1'b0;
      abort_r       <= '0;
      epoch_model_r <= '0;
      unit_held_r   <= '0;
      epoch_d1_r    <= '0;
      epoch_d2_r    <= '0;
    end else begin
      abort_free_r <= i_psel && !pready && abort_write && !abort_blocked;
      abort_held_r <= i_psel && !pready && abort_write && abort_blocked;
      abort_r      <= abort;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        epoch_model_r[c] <= epoch_model_r[c] + EPOCH_W'(abort_named[c]);
      end
      unit_held_r <= unit_held;
      epoch_d1_r  <= epoch;
      epoch_d2_r  <= epoch_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r    <= 1'b0;
      wait_r     <= 1'b0;
      done_r     <= 1'b0;
      wait_cnt_r <= '0;
    end else begin
      setup_r    <= i_psel && !i_penable;
      wait_r     <= in_access && !pready;
      done_r     <= in_access && pready;
      wait_cnt_r <= (in_access && !pready && !abort_write) ? wait_cnt_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    psel_r   <= i_psel;
    pwrite_r <= i_pwrite;
    paddr_r  <= i_paddr;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  assign apb_stable = i_psel == psel_r && i_pwrite == pwrite_r && i_paddr == paddr_r &&
      i_pwdata == pwdata_r && i_pstrb == pstrb_r;

  always_comb begin
    pop_ok = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (i_desc_pop[c] && !desc_view[c].valid[0]) begin
        pop_ok = 1'b0;
      end
    end
  end

  // ENVIRONMENT AND PROGRESS
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_enable_alone :
  assume property (@(posedge i_clk) i_psel || !i_penable);
  m_setup_access :
  assume property (@(posedge i_clk) !setup_r || (in_access && apb_stable));
  m_access_hold :
  assume property (@(posedge i_clk) !wait_r || (in_access && apb_stable));
  m_access_end :
  assume property (@(posedge i_clk) !done_r || !i_penable);
  m_pop_valid :
  assume property (@(posedge i_clk) !i_rst_n || pop_ok);
  m_held_old :
  assume property (@(posedge i_clk) !i_rst_n || held_ok);
  m_rec_epoch :
  assume property (@(posedge i_clk) !i_rst_n || rec_ok);

  a_push_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_cnt_r < WAIT_W'(PUSH_BOUND));
  a_abort_bound :
  assert property (@(posedge i_clk) !i_rst_n || !abort_free_r || pready);
  a_abort_hold :
  assert property (@(posedge i_clk) !i_rst_n || !abort_held_r || !pready);
  a_abort_named :
  assert property (@(posedge i_clk) !i_rst_n || abort == abort_named);
  a_abort_epoch :
  assert property (@(posedge i_clk) !i_rst_n || epoch == epoch_model_r);
  a_abort_fresh :
  assert property (@(posedge i_clk) !i_rst_n || fresh_ok);
`else
  m_enable_alone :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  m_setup_access :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> in_access && apb_stable);
  m_access_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    in_access && !pready |=> in_access && apb_stable);
  m_access_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) in_access && pready |=> !i_penable);
  m_pop_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) pop_ok);
  m_held_old :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) held_ok);
  m_rec_epoch :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) rec_ok);

  a_push_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_access && !abort_write |-> ##[0:PUSH_BOUND-1] pready);
  a_abort_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_free_r |-> pready);
  a_abort_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !pready && abort_write && abort_blocked |=> !pready);
  a_abort_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort == abort_named);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_epoch
    a_abort_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> epoch[c] == $past(epoch[c]) + EPOCH_W'($past(abort_named[c])));
    a_abort_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) abort[c] |=> !held_all[c][epoch[c]]);
  end
`endif

endmodule
