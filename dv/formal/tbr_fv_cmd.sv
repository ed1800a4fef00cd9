module tbr_fv_cmd
  import tbr_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_psel,
    input logic                       i_penable,
    input logic                       i_pwrite,
    input logic    [  APB_ADDR_W-1:0] i_paddr,
    input logic    [  APB_DATA_W-1:0] i_pwdata,
    input logic    [             3:0] i_pstrb,
    input logic    [NUM_CARRIERS-1:0] i_desc_pop,
    input logic    [NUM_CARRIERS-1:0] i_ing_abort_done,
    input logic    [NUM_CARRIERS-1:0] i_egr_abort_done,
    input logic    [NUM_CARRIERS-1:0] i_framing_inc,
    input logic                       i_block_framing_inc,
    input logic    [NUM_CARRIERS-1:0] i_pivot_flag,
    input events_t [NUM_CARRIERS-1:0] i_events,
    input logic    [             1:0] i_rec_count,
    input logic    [   CAR_IDX_W-1:0] i_rec_carrier,
    input logic                       i_lat_take,
    input logic    [   CAR_IDX_W-1:0] i_lat_carrier,
    input logic    [             1:0] i_pick
);

  localparam int WAIT_W = 5;
  localparam int PUSH_BOUND = 16;

  logic       [  APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  desc_view_t [NUM_CARRIERS-1:0] desc_view;
  logic       [NUM_CARRIERS-1:0] abort;
  logic       [NUM_CARRIERS-1:0] lat_drop;
  logic                          irq;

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
      .o_abort            (abort),
      .i_ing_abort_done   (i_ing_abort_done),
      .i_egr_abort_done   (i_egr_abort_done),
      .i_rec_count        (i_rec_count),
      .i_rec_carrier      (i_rec_carrier),
      .i_lat_take         (i_lat_take),
      .i_lat_carrier      (i_lat_carrier),
      .o_lat_drop         (lat_drop),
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

  // RECORDS IN FLIGHT
  // The record counts and the drop flags see the streams of tbr_ing and
  // tbr_disp and the aborts of the APB writes.
  tbr_fv_cmd_flight_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (abort),
      .i_rec_count  (i_rec_count),
      .i_rec_carrier(i_rec_carrier),
      .i_lat_take   (i_lat_take),
      .i_lat_carrier(i_lat_carrier),
      .i_pick       (i_pick),
      .i_count      (u_cmd.u_flight.count_r),
      .i_drop       (u_cmd.u_flight.drop_r),
      .i_lat_drop   (lat_drop)
  );

  // ABORT AND PUSH WRITES
  logic                    abort_write;
  logic                    abort_done;
  logic [NUM_CARRIERS-1:0] abort_named;
  logic                    push_write;

  assign abort_write = i_pwrite && i_paddr == APB_ADDR_W'(12'h008) && i_pstrb[0] &&
      i_pwdata[NUM_CARRIERS-1:0] != '0;
  assign abort_done = in_access && pready && abort_write;
  assign abort_named = abort_done ? i_pwdata[NUM_CARRIERS-1:0] : '0;

  always_comb begin
    push_write = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (i_pwrite && i_pstrb != '0 && i_paddr == APB_ADDR_W'(12'h10C + 64 * c)) begin
        push_write = 1'b1;
      end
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
      wait_cnt_r <= (in_access && !pready) ? wait_cnt_r + 1'b1 : '0;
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
  // Every access but a PUSH write with a strobe completes in the first
  // access-phase cycle after a setup phase outside reset.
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

  a_push_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_cnt_r < WAIT_W'(PUSH_BOUND));
  a_first_access :
  assert property (@(posedge i_clk) !i_rst_n || !setup_r || push_write || pready);
  a_abort_named :
  assert property (@(posedge i_clk) !i_rst_n || abort == abort_named);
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

  a_push_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_access |-> ##[0:PUSH_BOUND-1] pready);
  a_first_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable ##1 !push_write |-> pready);
  a_abort_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort == abort_named);
`endif

endmodule
