module tbr_fv_llr
  import tbr_pkg::*;
#(
    localparam int LAST = 12,  // stage that feeds the output FIFO
    localparam int INSIDE_W = 5
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic    [NUM_CARRIERS-1:0] i_abort,
    input logic    [ NUM_ENGINES-1:0] i_result_valid,
    input result_t [ NUM_ENGINES-1:0] i_result,
    input logic                       i_bypass_valid,
    input re_tag_t                    i_bypass,
    input logic                       i_llr_ready
);

  logic     [NUM_ENGINES-1:0] result_ready;
  logic                       bypass_ready;
  logic                       refund_valid;
  refund_t                    refund;
  logic                       llr_valid;
  llr_rec_t                   llr;

  tbr_llr u_llr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_result_valid(i_result_valid),
      .o_result_ready(result_ready),
      .i_result      (i_result),
      .i_bypass_valid(i_bypass_valid),
      .o_bypass_ready(bypass_ready),
      .i_bypass      (i_bypass),
      .o_refund_valid(refund_valid),
      .o_refund      (refund),
      .o_llr_valid   (llr_valid),
      .i_llr_ready   (i_llr_ready),
      .o_llr         (llr)
  );

  // STALE MODEL
  // Records leave in the order they were taken. An abort of carrier c dooms
  // the records inside at the end of its cycle, and they are the next ones to
  // leave, so a count per carrier says whether the head was among them.
  logic    [2**CAR_IDX_W-1:0]               abort;  // indexed by any carrier value
  logic                                     transfer;
  re_tag_t                                  offer;
  logic                                     fresh;
  logic                                     pop;
  logic                                     fresh_r;
  logic    [    INSIDE_W-1:0]               inside_r;
  logic    [    INSIDE_W-1:0]               inside_nxt;
  logic    [2**CAR_IDX_W-1:0][INSIDE_W-1:0] doomed_r;

  function automatic logic built(input logic [CAR_IDX_W-1:0] carrier);
    return int'(carrier) < NUM_CARRIERS;
  endfunction

  assign abort = (2 ** CAR_IDX_W)'(i_abort);

  always_comb begin
    transfer = 1'b0;
    offer    = i_bypass;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_result_valid[e] && result_ready[e]) begin
        transfer = 1'b1;
        offer    = i_result[e].tag;
      end
    end
    if (i_bypass_valid && bypass_ready) begin
      transfer = 1'b1;
    end
  end

  assign fresh = i_rst_n && transfer && built(offer.carrier) && !offer.stale;
  assign pop = llr_valid && i_llr_ready;
  assign inside_nxt = inside_r + INSIDE_W'(fresh) - INSIDE_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r  <= 1'b0;
      inside_r <= '0;
      doomed_r <= '0;
    end else begin
      fresh_r  <= fresh;
      inside_r <= inside_nxt;
      for (int c = 0; c < 2 ** CAR_IDX_W; c++) begin
        if (abort[c]) begin
          doomed_r[c] <= inside_nxt;
        end else if (pop && doomed_r[c] != '0) begin
          doomed_r[c] <= doomed_r[c] - 1'b1;
        end
      end
    end
  end

  logic out_ok;

  assign out_ok = !llr_valid || (built(llr.tag.carrier) &&
                                 llr.tag.stale == (doomed_r[llr.tag.carrier] != '0));

  // INDUCTION STRENGTHENING
  // Every record inside is counted, and the flag of each equals the doom of
  // its carrier at its place in the leaving order. The FIFO's pointers agree
  // with its count, and the kept tail carrier is that of its second entry.
  logic     [LAST:0]                stage_valid;
  logic     [LAST:0]                stage_stale;
  logic     [LAST:0][CAR_IDX_W-1:0] stage_carrier;
  logic     [   1:0]                fifo_count;
  llr_rec_t                         second;
  logic                             count_ok;
  logic                             order_ok;
  logic                             fifo_ok;

  assign stage_valid = u_llr.valid_r;
  assign stage_stale = u_llr.stale_r;
  assign fifo_count  = u_llr.fifo_count;
  assign second      = u_llr.u_out_fifo.mem_r[!u_llr.u_out_fifo.rd_ptr_r];

  always_comb begin
    for (int stage = 0; stage < LAST; stage++) begin
      stage_carrier[stage] = u_llr.head_r[stage].tag.carrier;
    end
    stage_carrier[LAST] = u_llr.packed_r.tag.carrier;
  end

  always_comb begin
    logic [INSIDE_W-1:0] rank;
    rank     = INSIDE_W'(fifo_count);
    order_ok = 1'b1;
    for (int stage = LAST; stage >= 0; stage--) begin
      if (stage_valid[stage]) begin
        order_ok = order_ok && built(stage_carrier[stage]) &&
            (stage_stale[stage] == (rank < doomed_r[stage_carrier[stage]]));
        rank = rank + 1'b1;
      end
    end
    count_ok = (rank == inside_r);
    for (int c = 0; c < 2 ** CAR_IDX_W; c++) begin
      count_ok = count_ok && (doomed_r[c] <= inside_r);
    end
  end

  assign fifo_ok = (fifo_count <= 2'd2) &&
      ((u_llr.u_out_fifo.wr_ptr_r != u_llr.u_out_fifo.rd_ptr_r) == (fifo_count == 2'd1)) &&
      (fifo_count != 2'd2 || (built(u_llr.tail_carrier_r) &&
                             u_llr.tail_carrier_r == second.tag.carrier &&
                             u_llr.tail_stale_r == (1 < doomed_r[u_llr.tail_carrier_r])));

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Offers stay up until taken
  logic [NUM_ENGINES-1:0] result_held_r;
  logic                   bypass_held_r;

  always_ff @(posedge i_clk) begin
    result_held_r <= i_rst_n ? (i_result_valid & ~result_ready) : '0;
    bypass_held_r <= i_rst_n && i_bypass_valid && !bypass_ready;
  end

  m_result_hold :
  assume property (@(posedge i_clk) !i_rst_n || (result_held_r & ~i_result_valid) == '0);
  m_bypass_hold :
  assume property (@(posedge i_clk) !i_rst_n || !bypass_held_r || i_bypass_valid);

  a_llr_refund :
  assert property (@(posedge i_clk) !i_rst_n || refund_valid == fresh_r);
  a_llr_stale_out :
  assert property (@(posedge i_clk) !i_rst_n || out_ok);
  a_llr_inside :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_llr_stale_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);
  a_llr_fifo :
  assert property (@(posedge i_clk) !i_rst_n || fifo_ok);
`else
  a_llr_refund :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refund_valid == fresh_r);
  a_llr_stale_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_ok);
  a_llr_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_llr_stale_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  a_llr_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ok);
`endif

endmodule
