// Count of RE records per carrier and epoch between the parser's RE buffer and tbr_disp.
module tbr_cmd_flight
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RECORDS ENTERING THE PARSER'S RE BUFFER
    input logic [          1:0] i_rec_count,
    input logic [CAR_IDX_W-1:0] i_rec_carrier,
    input logic [  EPOCH_W-1:0] i_rec_epoch,

    // RECORDS TAKEN BY TBR_DISP
    input logic                 i_lat_take,
    input logic [CAR_IDX_W-1:0] i_lat_carrier,
    input logic [  EPOCH_W-1:0] i_lat_epoch,

    output epoch_set_t o_held_epochs
);

  // Records one carrier can have on the path: the parser's staged beat and RE
  // buffer, tbr_irc and tbr_rot.
  localparam int ING_RECORDS = 2 + 8;
  localparam int IRC_RECORDS = 64 + 2 + 6 + 2;
  localparam int ROT_RECORDS = 256 + 3 + 1 + 9;
  localparam int FLIGHT_MAX = ING_RECORDS + IRC_RECORDS + ROT_RECORDS;
  localparam int COUNT_W = $clog2(FLIGHT_MAX + 1);

  logic [NUM_CARRIERS-1:0][EPOCHS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_CARRIERS-1:0][EPOCHS-1:0][COUNT_W:0] count_nxt;  // one bit wider, so a wrap shows
  epoch_set_t held;
  epoch_set_t held_r;

  // COUNTS
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        logic add;
        logic remove;
        add = i_rec_carrier == CAR_IDX_W'(c) && i_rec_epoch == EPOCH_W'(e);
        remove = i_lat_take && i_lat_carrier == CAR_IDX_W'(c) && i_lat_epoch == EPOCH_W'(e);
        count_nxt[c][e] = {1'b0, count_r[c][e]} + (add ? (COUNT_W + 1)'(i_rec_count) : '0)
            - (COUNT_W + 1)'(remove);
        held[c][e] = (count_r[c][e] != '0) || (add && i_rec_count != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      held_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        for (int e = 0; e < EPOCHS; e++) begin
          count_r[c][e] <= COUNT_W'(count_nxt[c][e]);
        end
      end
      held_r <= held;
    end
  end

  assign o_held_epochs = held_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_carrier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rec_count == '0 || int'(i_rec_carrier) < NUM_CARRIERS) &&
      (!i_lat_take || int'(i_lat_carrier) < NUM_CARRIERS));

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_assert
    for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
      a_count_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_nxt[c][e] <= (COUNT_W + 1)'(FLIGHT_MAX));
      a_taken_counted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lat_take && i_lat_carrier == CAR_IDX_W'(c) && i_lat_epoch == EPOCH_W'(e)
          |-> count_r[c][e] != '0);
    end
  end
`endif

endmodule
