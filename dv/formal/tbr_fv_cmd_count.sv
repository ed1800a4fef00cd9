module tbr_fv_cmd_count
  import tbr_pkg::*;
#(
    localparam int CNT_W = 32,
    localparam int COUNTERS = 5 * NUM_CARRIERS + 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_psel,
    input logic                                  i_penable,
    input logic                                  i_pwrite,
    input logic    [  APB_ADDR_W-1:0]            i_paddr,
    input logic    [             3:0]            i_pstrb,
    input logic                                  o_pready,
    input logic    [NUM_CARRIERS-1:0]            push_done,
    input logic    [NUM_CARRIERS-1:0]            push_queue,
    input logic    [NUM_CARRIERS-1:0]            i_framing_inc,
    input logic                                  i_block_framing_inc,
    input events_t [NUM_CARRIERS-1:0]            i_events,
    input logic    [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_reject_r,
    input logic    [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_framing_r,
    input logic    [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_sat_r,
    input logic    [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_rank_r,
    input logic    [NUM_CARRIERS-1:0][CNT_W-1:0] cnt_cap_r,
    input logic    [       CNT_W-1:0]            cnt_block_r
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [APB_ADDR_W-1:0] ADDR_BLOCK = 12'h018;

  // Counter number k: 5 per carrier (reject, framing, sat, rank, cap), then the block counter
  function automatic logic [APB_ADDR_W-1:0] counter_addr(int k);
    if (k == COUNTERS - 1) return ADDR_BLOCK;
    return APB_ADDR_W'(256 + 64 * (k / 5) + 32 + 4 * (k % 5));
  endfunction

  logic [COUNTERS-1:0][  CNT_W-1:0] value;
  logic [COUNTERS-1:0][EVENT_W-1:0] event_inc;
  logic [COUNTERS-1:0]              clear;
  logic                             write_done;

  assign write_done = i_psel && i_penable && i_pwrite && o_pready && i_pstrb != '0;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      value[5*c]       = cnt_reject_r[c];
      value[5*c+1]     = cnt_framing_r[c];
      value[5*c+2]     = cnt_sat_r[c];
      value[5*c+3]     = cnt_rank_r[c];
      value[5*c+4]     = cnt_cap_r[c];
      event_inc[5*c]   = EVENT_W'(push_done[c] && !push_queue[c]);
      event_inc[5*c+1] = EVENT_W'(i_framing_inc[c]);
      event_inc[5*c+2] = i_events[c].sat;
      event_inc[5*c+3] = i_events[c].rank;
      event_inc[5*c+4] = i_events[c].cap;
    end
    value[COUNTERS-1]     = cnt_block_r;
    event_inc[COUNTERS-1] = EVENT_W'(i_block_framing_inc);
    for (int k = 0; k < COUNTERS; k++) begin
      clear[k] = write_done && i_paddr == counter_addr(k);
    end
  end

  // PREVIOUS CYCLE
  logic                             valid_r;
  logic [COUNTERS-1:0][  CNT_W-1:0] value_r;
  logic [COUNTERS-1:0][EVENT_W-1:0] event_r;
  logic [COUNTERS-1:0]              clear_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    value_r <= value;
    event_r <= event_inc;
    clear_r <= clear;
  end

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    logic [CNT_W:0] sum;
    logic [CNT_W-1:0] expected;
    logic saturated_r;

    assign sum = (clear_r[k] ? '0 : {1'b0, value_r[k]}) + (CNT_W + 1)'(event_r[k]);
    assign expected = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    assign saturated_r = value_r[k] == CNT_MAX;

`ifdef FORMAL
    a_cnt_step :
    assert property (@(posedge i_clk) !i_rst_n || !valid_r || value[k] == expected);
    a_cnt_hold :
    assert property (@(posedge i_clk)
      !i_rst_n || !valid_r || !saturated_r || clear_r[k] || value[k] == CNT_MAX);
    a_cnt_clear :
    assert property (@(posedge i_clk)
      !i_rst_n || !valid_r || !saturated_r || !clear_r[k] || value[k] == CNT_W'(event_r[k]));
`else
    a_cnt_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> value[k] == expected);
    a_cnt_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      value[k] == CNT_MAX && !clear[k] |=> value[k] == CNT_MAX);
    a_cnt_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      value[k] == CNT_MAX && clear[k] |=> value[k] == CNT_W'($past(
        event_inc[k]
    )));
`endif
  end

endmodule

bind tbr_cmd tbr_fv_cmd_count u_fv_count (.*);
