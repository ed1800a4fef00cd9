module tbr_fv_disp
  import tbr_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_lat_valid,
    input lat_rec_t                    i_lat,
    input logic     [NUM_CARRIERS-1:0] i_lat_drop,
    input logic     [NUM_CARRIERS-1:0] i_abort,
    input logic     [ NUM_ENGINES-1:0] i_load_ready,
    input logic                        i_bypass_ready,
    input logic                        i_refund_valid,
    input refund_t                     i_refund,
    input logic     [NUM_CARRIERS-1:0] i_slot_free
);

  logic                      lat_ready;
  search_t                   search;
  logic    [NUM_ENGINES-1:0] load_valid;
  logic                      bypass_valid;
  re_tag_t                   bypass;

  tbr_disp u_disp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lat_valid   (i_lat_valid),
      .o_lat_ready   (lat_ready),
      .i_lat         (i_lat),
      .i_lat_drop    (i_lat_drop),
      .i_abort       (i_abort),
      .o_search      (search),
      .o_load_valid  (load_valid),
      .i_load_ready  (i_load_ready),
      .o_bypass_valid(bypass_valid),
      .i_bypass_ready(i_bypass_ready),
      .o_bypass      (bypass),
      .i_refund_valid(i_refund_valid),
      .i_refund      (i_refund),
      .i_slot_free   (i_slot_free)
  );

  // ROUTES OF ONE RE
  logic one_engine;
  logic engine_ready;
  logic one_route;
  logic route_taken;

  assign one_engine   = (load_valid & (load_valid - 1'b1)) == '0;
  assign engine_ready = (load_valid & ~i_load_ready) == '0;
  assign one_route    = !(load_valid != '0 && u_disp.bypass_load);
  assign route_taken  = (u_disp.stage_fire == '0) || load_valid != '0 || u_disp.bypass_load;

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_disp_one_engine :
  assert property (@(posedge i_clk) !i_rst_n || one_engine);
  a_disp_engine_ready :
  assert property (@(posedge i_clk) !i_rst_n || engine_ready);
  a_disp_one_route :
  assert property (@(posedge i_clk) !i_rst_n || one_route);
  a_disp_route_taken :
  assert property (@(posedge i_clk) !i_rst_n || route_taken);
`else
  a_disp_one_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_valid != '0 |-> one_engine);
  a_disp_engine_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_valid != '0 |-> engine_ready);
  a_disp_one_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_disp.bypass_load |-> load_valid == '0);
  a_disp_route_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_disp.stage_fire != '0 |-> load_valid != '0 || u_disp.bypass_load);
`endif

endmodule
