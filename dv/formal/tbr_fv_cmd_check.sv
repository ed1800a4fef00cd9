module tbr_fv_cmd_check
  import tbr_pkg::*;
#(
    localparam int QCOUNT_W = $clog2(DESC_DEPTH + 1),
    localparam int SEQ_W = $clog2(DESC_DEPTH) + 2,
    localparam int QIDX_W = $clog2(DESC_DEPTH),
    localparam int PUSH_CNT_W = $clog2(NUM_RE_W + 1)
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic       [NUM_CARRIERS-1:0]               push_queue,
    input desc_t                                       push_desc_r,
    input logic       [NUM_CARRIERS-1:0]               i_desc_pop,
    input logic       [NUM_CARRIERS-1:0]               o_abort,
    input desc_view_t [NUM_CARRIERS-1:0]               o_desc_view,
    input logic       [NUM_CARRIERS-1:0][QCOUNT_W-1:0] count_r,
    input logic       [  PUSH_CNT_W-1:0]               push_cnt_r,
    input logic                                        i_psel,
    input logic                                        i_penable,
    input logic                                        i_pwrite,
    input logic       [             3:0]               i_pstrb,
    input logic                                        pending_r,
    input logic                                        sel_match,
    input logic       [NUM_CARRIERS-1:0]               car_hit_r,
    input logic       [NUM_CARRIERS-1:0]               addr_car,
    input logic                                        write_r,
    input logic                                        write_bytes_r,
    input logic       [NUM_CARRIERS-1:0]               abort_fire_r,
    input logic       [NUM_CARRIERS-1:0]               addr_abort
);

  // One remainder bit per wait cycle, as in tbr_cmd
  localparam int PUSH_WAIT = NUM_RE_W;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic  [SEQ_W-1:0] pick_r;
    logic  [SEQ_W-1:0] in_seq_r;
    logic  [SEQ_W-1:0] out_seq_r;
    logic              armed_r;
    desc_t             token_r;
    logic              watch_in;
    logic              watch_out;
    logic              order_ok;
    logic              view_ok;
    logic  [SEQ_W-1:0] in_flight;
    logic  [SEQ_W-1:0] pick_age;  // pops still due before the pick leaves
    logic              slot_ok;

    // The pick is never written, so it starts anywhere and stays there.
    always_ff @(posedge i_clk) begin
      pick_r <= pick_r;
    end

    assign watch_in = push_queue[c] && in_seq_r == pick_r;
    assign watch_out = i_desc_pop[c] && out_seq_r == pick_r;
    assign in_flight = in_seq_r - out_seq_r;
    assign pick_age = pick_r - out_seq_r;

    // Induction strengthening: the tracked entry sits at its age in the queue
    assign slot_ok = (armed_r == (pick_age < in_flight)) &&
        (!armed_r || o_desc_view[c].entry[QIDX_W'(pick_age)] == token_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || o_abort[c]) begin
        in_seq_r  <= '0;
        out_seq_r <= '0;
        armed_r   <= 1'b0;
      end else begin
        in_seq_r  <= in_seq_r + SEQ_W'(push_queue[c]);
        out_seq_r <= out_seq_r + SEQ_W'(i_desc_pop[c]);
        if (watch_in) begin
          armed_r <= 1'b1;
        end else if (watch_out) begin
          armed_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (watch_in) begin
        token_r <= push_desc_r;
      end
    end

    assign order_ok = !watch_out || (armed_r && o_desc_view[c].entry[0] == token_r);

    always_comb begin
      view_ok = 1'b1;
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (o_desc_view[c].valid[i] != (count_r[c] > QCOUNT_W'(i))) begin
          view_ok = 1'b0;
        end
      end
    end

`ifdef FORMAL
    a_cmd_order :
    assert property (@(posedge i_clk) !i_rst_n || order_ok);
    a_cmd_count :
    assert property (@(posedge i_clk) !i_rst_n || SEQ_W'(count_r[c]) == in_flight);
    a_cmd_depth :
    assert property (@(posedge i_clk) !i_rst_n || count_r[c] <= QCOUNT_W'(DESC_DEPTH));
    a_cmd_view :
    assert property (@(posedge i_clk) !i_rst_n || view_ok);
    a_cmd_slot :
    assert property (@(posedge i_clk) !i_rst_n || slot_ok);
`else
    a_cmd_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_out |-> armed_r && o_desc_view[c].entry[0] == token_r);
    a_cmd_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) SEQ_W'(count_r[c]) == in_flight);
    a_cmd_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= QCOUNT_W'(DESC_DEPTH));
    a_cmd_view :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) view_ok);
    a_cmd_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r |-> o_desc_view[c].entry[QIDX_W'(pick_age)] == token_r);
`endif
  end

  // PUSH WAIT AND ABORT WRITE
  // The decode of a pending transfer is tied to the stable APB inputs, and
  // the abort bits are set only in the first access cycle of their write.
  logic decode_ok;
  logic abort_fire_ok;

  assign decode_ok = !(pending_r && i_psel) || (sel_match && car_hit_r == addr_car &&
      write_r == i_pwrite && write_bytes_r == (i_pwrite && i_pstrb != '0));
  assign abort_fire_ok = abort_fire_r == '0 ||
      (pending_r && i_psel && i_penable && abort_fire_r == addr_abort);

`ifdef FORMAL
  a_cmd_push_count :
  assert property (@(posedge i_clk) !i_rst_n || push_cnt_r <= PUSH_CNT_W'(PUSH_WAIT));
  a_cmd_decode :
  assert property (@(posedge i_clk) !i_rst_n || decode_ok);
  a_cmd_abort_fire :
  assert property (@(posedge i_clk) !i_rst_n || abort_fire_ok);
`else
  a_cmd_push_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_cnt_r <= PUSH_CNT_W'(PUSH_WAIT));
  a_cmd_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode_ok);
  a_cmd_abort_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_fire_ok);
`endif

endmodule

bind tbr_cmd tbr_fv_cmd_check u_fv_check (
    .*,
    .sel_match(sel_r == addr_sel)
);
