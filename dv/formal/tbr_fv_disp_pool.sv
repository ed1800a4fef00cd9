module tbr_fv_disp_pool
  import tbr_pkg::*;
#(
    localparam int SEQ_W = SLOT_W + 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_flush,
    input logic               i_fire,
    input logic               i_erased,
    input logic               i_last,
    input logic [LAYER_W-1:0] i_layers,
    input logic [  CAP_W-1:0] i_cap_desc,
    input logic               i_refund_valid,
    input logic [ SLOT_W-1:0] i_refund_slot,
    input logic [ USED_W-1:0] i_refund_used,
    input logic               i_slot_free
);

  logic              slot_open;
  logic [SLOT_W-1:0] slot;
  logic [ CAP_W-1:0] cap;

  tbr_disp_pool u_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_fire        (i_fire),
      .i_erased      (i_erased),
      .i_last        (i_last),
      .i_layers      (i_layers),
      .i_cap_desc    (i_cap_desc),
      .o_slot_open   (slot_open),
      .o_slot        (slot),
      .o_cap         (cap),
      .i_refund_valid(i_refund_valid),
      .i_refund_slot (i_refund_slot),
      .i_refund_used (i_refund_used),
      .i_slot_free   (i_slot_free)
  );

  // OWNERSHIP MODEL
  // tbr_egr frees slots in the order they were handed out, one per pulse, so
  // the oldest holder is known from the count of frees.
  logic [SLOT_W-1:0] pick_r;
  logic [ SEQ_W-1:0] alloc_seq_r;
  logic [ SEQ_W-1:0] free_seq_r;
  logic [ SEQ_W-1:0] held;
  logic              owned_r;  // the pick is held by an RE in flight
  logic              take_pick;
  logic              free_pick;
  logic              free_ok;
  logic              fire_ok;

  always_ff @(posedge i_clk) begin
    pick_r <= pick_r;
  end

  assign held      = alloc_seq_r - free_seq_r;
  assign take_pick = i_fire && slot == pick_r;
  assign free_pick = i_slot_free && SLOT_W'(free_seq_r) == pick_r;
  assign free_ok   = !i_slot_free || held != '0;
  assign fire_ok   = !i_fire || slot_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alloc_seq_r <= '0;
      free_seq_r  <= '0;
      owned_r     <= 1'b0;
    end else begin
      alloc_seq_r <= alloc_seq_r + SEQ_W'(i_fire);
      free_seq_r  <= free_seq_r + SEQ_W'(i_slot_free);
      if (take_pick) begin
        owned_r <= 1'b1;
      end else if (free_pick) begin
        owned_r <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_fire_open :
  assume property (@(posedge i_clk) !i_rst_n || i_flush || fire_ok);
  m_free_held :
  assume property (@(posedge i_clk) !i_rst_n || i_flush || free_ok);

  a_pool_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !take_pick || !owned_r);
  a_pool_in_order :
  assert property (@(posedge i_clk) !i_rst_n || slot == SLOT_W'(alloc_seq_r));
  a_pool_count :
  assert property (@(posedge i_clk) !i_rst_n || SEQ_W'(u_pool.held_r) == held);
  a_pool_held :
  assert property (@(posedge i_clk) !i_rst_n || held <= SEQ_W'(REORDER_DEPTH));
  a_pool_owned :
  assert property (@(posedge i_clk) !i_rst_n ||
    owned_r == (SEQ_W'(SLOT_W'(pick_r - SLOT_W'(free_seq_r))) < held));
`else
  m_fire_open :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fire_ok);
  m_free_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) free_ok);

  a_pool_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) take_pick |-> !owned_r);
  a_pool_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot == SLOT_W'(alloc_seq_r));
  a_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SEQ_W'(u_pool.held_r) == held);
  a_pool_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= SEQ_W'(REORDER_DEPTH));
  a_pool_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned_r == (SEQ_W'(SLOT_W'(pick_r - SLOT_W'(free_seq_r))) < held));
`endif

endmodule
