// RE records per carrier between the parser's RE buffer and tbr_disp, and how many are stale.
module tbr_cmd_flight
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CARRIERS-1:0] i_abort,

    // RECORDS ENTERING THE PARSER'S RE BUFFER
    input logic [          1:0] i_rec_count,
    input logic [CAR_IDX_W-1:0] i_rec_carrier,

    // RECORDS TAKEN BY TBR_DISP
    input  logic                    i_lat_take,
    input  logic [   CAR_IDX_W-1:0] i_lat_carrier,
    output logic [NUM_CARRIERS-1:0] o_lat_drop
);

  // Records one carrier can have on the path: the parser's staged beat and RE
  // buffer, tbr_irc and tbr_rot.
  localparam int ING_RECORDS = 2 + 8;
  localparam int IRC_RECORDS = 64 + 2 + 6 + 2;
  localparam int ROT_RECORDS = 256 + 3 + 1 + 9;
  localparam int FLIGHT_MAX = ING_RECORDS + IRC_RECORDS + ROT_RECORDS;
  localparam int COUNT_W = $clog2(FLIGHT_MAX + 1);

  logic [NUM_CARRIERS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_CARRIERS-1:0][  COUNT_W:0] count_nxt;  // one bit wider, so a wrap shows
  logic [NUM_CARRIERS-1:0][COUNT_W-1:0] drop_r;  // oldest records of the carrier that are stale
  logic [NUM_CARRIERS-1:0][COUNT_W-1:0] drop_nxt;
  logic [NUM_CARRIERS-1:0]              take;
  logic [NUM_CARRIERS-1:0]              lat_drop_r;

  // COUNTS
  // The path keeps each carrier's order, so the records in flight at an abort
  // are the next ones of that carrier that tbr_disp takes.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic add;
      add = i_rec_carrier == CAR_IDX_W'(c);
      take[c] = i_lat_take && i_lat_carrier == CAR_IDX_W'(c);
      count_nxt[c] = {1'b0, count_r[c]} + (add ? (COUNT_W + 1)'(i_rec_count) : '0)
          - (COUNT_W + 1)'(take[c]);
      if (i_abort[c]) begin
        drop_nxt[c] = COUNT_W'(count_nxt[c]);
      end else if (take[c] && drop_r[c] != '0) begin
        drop_nxt[c] = drop_r[c] - 1'b1;
      end else begin
        drop_nxt[c] = drop_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      drop_r     <= '0;
      lat_drop_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        count_r[c]    <= COUNT_W'(count_nxt[c]);
        drop_r[c]     <= drop_nxt[c];
        lat_drop_r[c] <= drop_nxt[c] != '0;
      end
    end
  end

  assign o_lat_drop = lat_drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_carrier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rec_count == '0 || int'(i_rec_carrier) < NUM_CARRIERS) &&
      (!i_lat_take || int'(i_lat_carrier) < NUM_CARRIERS));

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_assert
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_nxt[c] <= (COUNT_W + 1)'(FLIGHT_MAX));
    a_drop_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r[c] <= count_r[c]);
    a_taken_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[c] |-> count_r[c] != '0);
  end
`endif

endmodule
