module tbr_fv_cmd_flight_check
  import tbr_pkg::*;
#(
    localparam int PATH_RECORDS = 10 + 74 + 269,  // tbr_ing, tbr_irc and tbr_rot
    localparam int COUNT_W = $clog2(PATH_RECORDS + 1),
    localparam int SHADOW_W = COUNT_W + 2
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic       [             1:0]                          i_rec_count,
    input  logic       [   CAR_IDX_W-1:0]                          i_rec_carrier,
    input  logic       [     EPOCH_W-1:0]                          i_rec_epoch,
    input  logic                                                   i_lat_take,
    input  logic       [   CAR_IDX_W-1:0]                          i_lat_carrier,
    input  logic       [     EPOCH_W-1:0]                          i_lat_epoch,
    input  logic       [NUM_CARRIERS-1:0][EPOCHS-1:0][COUNT_W-1:0] i_count,
    input  epoch_set_t                                             i_held,
    output epoch_set_t                                             o_expect_held
);

  // SHADOW COUNTS
  // The shadow holds the records counted before this cycle. It is wider than the
  // design's count, so a wrap of the design's count shows as a difference.
  logic       [NUM_CARRIERS-1:0][EPOCHS-1:0][SHADOW_W-1:0] shadow_r;
  logic       [NUM_CARRIERS-1:0][EPOCHS-1:0][SHADOW_W-1:0] on_path;  // with this cycle's records
  logic       [NUM_CARRIERS-1:0][EPOCHS-1:0]               leave;
  epoch_set_t                                              path_held;
  epoch_set_t                                              expect_r;
  logic                                                    carrier_ok;
  logic                                                    take_ok;
  logic                                                    room_ok;
  logic                                                    count_ok;

  always_comb begin
    carrier_ok = i_rec_count == '0 || int'(i_rec_carrier) < NUM_CARRIERS;
    take_ok = !i_lat_take;
    room_ok = 1'b1;
    count_ok = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        on_path[c][e] = shadow_r[c][e];
        if (i_rec_carrier == CAR_IDX_W'(c) && i_rec_epoch == EPOCH_W'(e)) begin
          on_path[c][e] = shadow_r[c][e] + SHADOW_W'(i_rec_count);
        end
        leave[c][e] = i_lat_take && i_lat_carrier == CAR_IDX_W'(c) && i_lat_epoch == EPOCH_W'(e);
        if (leave[c][e] && shadow_r[c][e] != '0) begin
          take_ok = 1'b1;
        end
        path_held[c][e] = on_path[c][e] != '0;
        if (on_path[c][e] - SHADOW_W'(leave[c][e]) > SHADOW_W'(PATH_RECORDS)) begin
          room_ok = 1'b0;
        end
        if (SHADOW_W'(i_count[c][e]) != shadow_r[c][e]) begin
          count_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      expect_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        for (int e = 0; e < EPOCHS; e++) begin
          shadow_r[c][e] <= on_path[c][e] - SHADOW_W'(leave[c][e]);
        end
      end
      expect_r <= path_held;
    end
  end

  assign o_expect_held = expect_r;

  // ENVIRONMENT AND CHECKS
  // Records name a carrier of the build, only counted records are taken, and
  // the path holds at most PATH_RECORDS records of one carrier and epoch.
`ifdef FORMAL
  m_flight_carrier :
  assume property (@(posedge i_clk) !i_rst_n || carrier_ok);
  m_flight_taken :
  assume property (@(posedge i_clk) !i_rst_n || take_ok);
  m_flight_room :
  assume property (@(posedge i_clk) !i_rst_n || room_ok);

  a_flight_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_flight_held :
  assert property (@(posedge i_clk) !i_rst_n || i_held == expect_r);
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
  a_flight_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> i_held == $past(path_held));
`endif

endmodule
