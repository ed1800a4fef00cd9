module tbr_fv_cmd_flight
  import tbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_CARRIERS-1:0] i_abort,
    input logic [             1:0] i_rec_count,
    input logic [   CAR_IDX_W-1:0] i_rec_carrier,
    input logic                    i_lat_take,
    input logic [   CAR_IDX_W-1:0] i_lat_carrier,
    input logic [             1:0] i_pick
);

  logic [NUM_CARRIERS-1:0] lat_drop;

  tbr_cmd_flight u_flight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_rec_count  (i_rec_count),
      .i_rec_carrier(i_rec_carrier),
      .i_lat_take   (i_lat_take),
      .i_lat_carrier(i_lat_carrier),
      .o_lat_drop   (lat_drop)
  );

  tbr_fv_cmd_flight_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_rec_count  (i_rec_count),
      .i_rec_carrier(i_rec_carrier),
      .i_lat_take   (i_lat_take),
      .i_lat_carrier(i_lat_carrier),
      .i_pick       (i_pick),
      .i_count      (u_flight.count_r),
      .i_drop       (u_flight.drop_r),
      .i_lat_drop   (lat_drop)
  );

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
`endif

endmodule
