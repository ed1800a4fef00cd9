// Expansion pool and reorder slot numbering of one carrier.
module tbr_disp_pool
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // POOL STAGE
    input  logic               i_fire,
    input  logic               i_erased,
    input  logic               i_last,
    input  logic [LAYER_W-1:0] i_layers,
    input  logic [  CAP_W-1:0] i_cap_desc,
    output logic               o_slot_open,
    output logic [ SLOT_W-1:0] o_slot,
    output logic [  CAP_W-1:0] o_cap,

    // RETURNS
    input logic              i_refund_valid,
    input logic [SLOT_W-1:0] i_refund_slot,
    input logic [USED_W-1:0] i_refund_used,
    input logic              i_slot_free
);

  localparam int SURPLUS_W = $clog2(POOL_S_MAX + 1);
  localparam int SUM_W = SURPLUS_W + 2;
  localparam int RES_W = $clog2(POOL_BASE + POOL_X_MAX + 1);
  localparam int HELD_W = SLOT_W + 1;
  localparam int INDEX_W = SLOT_W + 1;
  localparam int LEVEL_W = LAYER_W + 1;

  // STATE
  logic [    SURPLUS_W-1:0]             surplus_r;
  logic [       SLOT_W-1:0]             slot_r;  // running RE count, modulo 128
  logic [      INDEX_W-1:0]             index_r;  // RE index in the job, held at 128
  logic [       HELD_W-1:0]             held_r;
  logic [        RES_W-1:0]             unused_r;  // unused part of the reservation at slot_r
  logic [REORDER_DEPTH-1:0][ RES_W-1:0] reserve_r;
  logic [REORDER_DEPTH-1:0][USED_W-1:0] used_r;

  logic [    SURPLUS_W-1:0]             surplus_nxt;
  logic [       SLOT_W-1:0]             slot_nxt;
  logic [      INDEX_W-1:0]             index_nxt;
  logic [       HELD_W-1:0]             held_nxt;
  logic [        RES_W-1:0]             unused_nxt;

  // POOL ARITHMETIC
  logic [      LEVEL_W-1:0]             levels;
  logic [    SURPLUS_W-1:0]             share;
  logic [        CAP_W-1:0]             bonus;
  logic [        CAP_W-1:0]             cap_base;
  logic [        CAP_W-1:0]             cap_grant;
  logic [        CAP_W-1:0]             cap;
  logic [        RES_W-1:0]             reserve;
  logic [        RES_W-1:0]             refund;
  logic [        SUM_W-1:0]             credit;
  logic [        SUM_W-1:0]             surplus_sum;

  // REFUND TRACKING
  logic [       SLOT_W-1:0]             refund_age;
  logic                                 refund_take;
  logic                                 store_r;
  logic [       SLOT_W-1:0]             store_slot_r;
  logic [        RES_W-1:0]             store_reserve_r;
  logic [        RES_W-1:0]             unused_stay;
  logic [        RES_W-1:0]             unused_move;

  assign o_slot_open = (held_r != HELD_W'(REORDER_DEPTH));
  assign o_slot = slot_r;
  assign o_cap = cap;

  // CAP
  assign levels = LEVEL_W'({i_layers, 1'b0});
  assign share = surplus_r >> POOL_SHARE;
  assign bonus = (share > SURPLUS_W'(POOL_X_MAX)) ? CAP_W'(POOL_X_MAX) : CAP_W'(share);
  assign cap_base = CAP_W'(POOL_BASE - 1) - CAP_W'(levels);
  assign cap_grant = cap_base + bonus;
  assign cap = (i_cap_desc < cap_grant) ? i_cap_desc : cap_grant;
  assign reserve = i_erased ? '0 : RES_W'(cap) + RES_W'(levels) + RES_W'(1);

  // SURPLUS
  // The refund only counts when the previous holder of the slot is in the same job.
  assign refund = index_r[INDEX_W-1] ? unused_r : '0;
  assign credit = SUM_W'(surplus_r) + SUM_W'(POOL_BASE) + SUM_W'(refund);
  assign surplus_sum = credit - SUM_W'(reserve);

  always_comb begin
    surplus_nxt = surplus_r;
    if (i_fire) begin
      if (i_last) begin
        surplus_nxt = '0;
      end else if (!i_erased) begin
        surplus_nxt = (surplus_sum > SUM_W'(POOL_S_MAX)) ? SURPLUS_W'(POOL_S_MAX)
            : SURPLUS_W'(surplus_sum);
      end
    end
  end

  // SLOTS
  assign slot_nxt = i_fire ? slot_r + 1'b1 : slot_r;
  assign held_nxt = held_r + HELD_W'(i_fire) - HELD_W'(i_slot_free);

  always_comb begin
    index_nxt = index_r;
    if (i_fire) begin
      if (i_last) begin
        index_nxt = '0;
      end else if (!index_r[INDEX_W-1]) begin
        index_nxt = index_r + 1'b1;
      end
    end
  end

  // REFUND STORE
  // A refund is kept only for a slot that is held, so a late one from before an
  // abort cannot land on a slot of the new numbering.
  assign refund_age  = slot_r - i_refund_slot - 1'b1;
  assign refund_take = i_refund_valid && (HELD_W'(refund_age) < held_r);

  // The reservation is stored a cycle late to keep the 128-way write off the
  // surplus loop. That slot is next read 128 REs later, so nothing forwards.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r <= 1'b0;
    end else begin
      store_r <= i_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      store_slot_r    <= slot_r;
      store_reserve_r <= reserve;
    end
    if (store_r) begin
      reserve_r[store_slot_r] <= store_reserve_r;
    end
    if (refund_take) begin
      used_r[i_refund_slot] <= i_refund_used;
    end
  end

  // Read one cycle ahead with the refund of this cycle forwarded. Both the
  // current and the next slot are read, so the pool stage's fire only picks
  // between them and does not steer the 128-way read.
  function automatic logic [RES_W-1:0] unused_at(input logic [SLOT_W-1:0] slot);
    logic [    USED_W-1:0] used;
    logic [RES_W+USED_W:0] diff;
    used = (refund_take && (i_refund_slot == slot)) ? i_refund_used : used_r[slot];
    diff = (RES_W + USED_W + 1)'(reserve_r[slot]) - (RES_W + USED_W + 1)'(used) - 1'b1;
    return diff[RES_W+USED_W] ? '0 : RES_W'(diff);
  endfunction

  assign unused_stay = unused_at(slot_r);
  assign unused_move = unused_at(slot_r + 1'b1);
  assign unused_nxt  = i_fire ? unused_move : unused_stay;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      surplus_r <= '0;
      slot_r    <= '0;
      index_r   <= '0;
      held_r    <= '0;
      unused_r  <= '0;
    end else begin
      surplus_r <= surplus_nxt;
      slot_r    <= slot_nxt;
      index_r   <= index_nxt;
      held_r    <= held_nxt;
      unused_r  <= unused_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [REORDER_DEPTH-1:0] refunded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      refunded_r <= '0;
    end else begin
      if (i_fire) begin
        refunded_r[slot_r] <= 1'b0;
      end
      if (refund_take) begin
        refunded_r[i_refund_slot] <= 1'b1;
      end
    end
  end

  a_fire_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fire |-> o_slot_open);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_slot_free |-> held_r != '0);
  a_surplus_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && !i_erased |-> credit >= SUM_W'(reserve));
  a_surplus_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) surplus_r <= SURPLUS_W'(POOL_S_MAX));
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && !i_erased |-> SUM_W'(reserve) <= SUM_W'(POOL_BASE) + SUM_W'(surplus_r));
  a_cap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && !i_erased |-> cap != '0
        && cap + CAP_W'(levels) <= CAP_W'(POOL_BASE - 1 + POOL_X_MAX));
  a_refund_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && index_r[INDEX_W-1] |-> refunded_r[slot_r]);
  a_refund_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    refund_take |-> int'(i_refund_used) < int'(reserve_r[i_refund_slot])
                    || reserve_r[i_refund_slot] == '0);
`endif

endmodule
