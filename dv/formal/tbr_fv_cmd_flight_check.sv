module tbr_fv_cmd_flight_check
  import tbr_pkg::*;
#(
    localparam int PATH_RECORDS = 10 + 74 + 269,  // tbr_ing, tbr_irc and tbr_rot
    localparam int COUNT_W = $clog2(PATH_RECORDS + 1),
    localparam int SHADOW_W = COUNT_W + 2
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [NUM_CARRIERS-1:0]              i_abort,
    input logic [             1:0]              i_rec_count,
    input logic [   CAR_IDX_W-1:0]              i_rec_carrier,
    input logic                                 i_lat_take,
    input logic [   CAR_IDX_W-1:0]              i_lat_carrier,
    input logic [             1:0]              i_pick,         // entering record to follow
    input logic [NUM_CARRIERS-1:0][COUNT_W-1:0] i_count,
    input logic [NUM_CARRIERS-1:0][COUNT_W-1:0] i_drop,
    input logic [NUM_CARRIERS-1:0]              i_lat_drop
);

  // SHADOW COUNTS
  // The shadow holds the records counted before this cycle. It is wider than the
  // design's count, so a wrap of the design's count shows as a difference.
  logic [NUM_CARRIERS-1:0][SHADOW_W-1:0] shadow_r;
  logic [NUM_CARRIERS-1:0][SHADOW_W-1:0] on_path;  // with this cycle's records
  logic [NUM_CARRIERS-1:0]               leave;
  logic                                  carrier_ok;
  logic                                  take_ok;
  logic                                  room_ok;
  logic                                  count_ok;
  logic                                  drop_ok;

  always_comb begin
    carrier_ok = i_rec_count == '0 || int'(i_rec_carrier) < NUM_CARRIERS;
    take_ok = !i_lat_take;
    room_ok = 1'b1;
    count_ok = 1'b1;
    drop_ok = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      on_path[c] = shadow_r[c];
      if (i_rec_carrier == CAR_IDX_W'(c)) begin
        on_path[c] = shadow_r[c] + SHADOW_W'(i_rec_count);
      end
      leave[c] = i_lat_take && i_lat_carrier == CAR_IDX_W'(c);
      if (leave[c] && shadow_r[c] != '0) begin
        take_ok = 1'b1;
      end
      if (on_path[c] - SHADOW_W'(leave[c]) > SHADOW_W'(PATH_RECORDS)) begin
        room_ok = 1'b0;
      end
      if (SHADOW_W'(i_count[c]) != shadow_r[c]) begin
        count_ok = 1'b0;
      end
      if (SHADOW_W'(i_drop[c]) > shadow_r[c] || i_lat_drop[c] != (i_drop[c] != '0)) begin
        drop_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow_r[c] <= on_path[c] - SHADOW_W'(leave[c]);
      end
    end
  end

  // FOLLOWED RECORD
  // One record of the entering ones is followed to its take, with the count
  // of its carrier's records ahead of it. The ghost bit is set by an abort of
  // its carrier in the cycle it enters or in a later cycle before its take.
  logic                 follow_r;
  logic [CAR_IDX_W-1:0] follow_carrier_r;
  logic [ SHADOW_W-1:0] ahead_r;
  logic                 ghost_r;
  logic                 start;
  logic                 follow_leave;
  logic                 follow_abort;
  logic                 follow_drop;  // o_lat_drop of the followed carrier
  logic [ SHADOW_W-1:0] follow_shadow;
  logic [ SHADOW_W-1:0] follow_drop_count;
  logic [ SHADOW_W-1:0] start_ahead;
  logic                 start_abort;
  logic                 follow_taken;
  logic                 follow_ok;

  assign start = !follow_r && i_pick != '0 && i_pick <= i_rec_count && carrier_ok;

  always_comb begin
    follow_leave = 1'b0;
    follow_abort = 1'b0;
    follow_drop = 1'b0;
    follow_shadow = '0;
    follow_drop_count = '0;
    start_ahead = '0;
    start_abort = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (follow_carrier_r == CAR_IDX_W'(c)) begin
        follow_leave = leave[c];
        follow_abort = i_abort[c];
        follow_drop = i_lat_drop[c];
        follow_shadow = shadow_r[c];
        follow_drop_count = SHADOW_W'(i_drop[c]);
      end
      if (i_rec_carrier == CAR_IDX_W'(c)) begin
        start_ahead = shadow_r[c] - SHADOW_W'(leave[c]) + SHADOW_W'(i_pick - 1'b1);
        start_abort = i_abort[c];
      end
    end
  end

  assign follow_taken = follow_r && follow_leave && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r <= 1'b0;
    end else if (start) begin
      follow_r         <= 1'b1;
      follow_carrier_r <= i_rec_carrier;
      ahead_r          <= start_ahead;
      ghost_r          <= start_abort;
    end else if (follow_taken) begin
      follow_r <= 1'b0;
    end else if (follow_r) begin
      ahead_r <= ahead_r - SHADOW_W'(follow_leave);
      ghost_r <= ghost_r || follow_abort;
    end
  end

  // Induction strengthening: the followed record is counted, and it lies
  // within the drop count exactly when its ghost bit is set.
  assign follow_ok = !follow_r || (int'(follow_carrier_r) < NUM_CARRIERS &&
      ahead_r < follow_shadow && ghost_r == (follow_drop_count > ahead_r));

  // ENVIRONMENT AND CHECKS
  // Records name a carrier of the build, only counted records are taken, and
  // the path holds at most PATH_RECORDS records of one carrier.
`ifdef FORMAL
  m_flight_carrier :
  assume property (@(posedge i_clk) !i_rst_n || carrier_ok);
  m_flight_taken :
  assume property (@(posedge i_clk) !i_rst_n || take_ok);
  m_flight_room :
  assume property (@(posedge i_clk) !i_rst_n || room_ok);

  a_flight_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_flight_drop_count :
  assert property (@(posedge i_clk) !i_rst_n || drop_ok);
  a_flight_follow :
  assert property (@(posedge i_clk) !i_rst_n || follow_ok);
  a_flight_drop :
  assert property (@(posedge i_clk) !i_rst_n || !follow_taken || follow_drop == ghost_r);
`else
  m_flight_carrier :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_count != '0 |->
    int'(i_rec_carrier) < NUM_CARRIERS);
  m_flight_taken :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_lat_take |-> take_ok);
  m_flight_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) room_ok);

  a_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_flight_drop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_ok);
  a_flight_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) follow_ok);
  a_flight_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) follow_taken |-> follow_drop == ghost_r);
`endif

endmodule
