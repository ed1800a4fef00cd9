// Soft-output MIMO detector top level: APB4 registers, input and output AXI4-Streams.
module tbr_top
  import tbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 SLAVE
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // INPUT STREAM
    input  logic                 i_s_tvalid,
    output logic                 o_s_tready,
    input  logic [   AXIS_W-1:0] i_s_tdata,
    input  logic                 i_s_tlast,
    input  logic [IN_USER_W-1:0] i_s_tuser,

    // OUTPUT STREAM
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    AXIS_W-1:0] o_m_tdata,
    output logic [AXIS_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic [ CAR_IDX_W-1:0] o_m_tid,
    output logic [OUT_USER_W-1:0] o_m_tuser,

    output logic o_irq
);

  // CONTROL
  desc_view_t [NUM_CARRIERS-1:0] desc_view;
  logic       [NUM_CARRIERS-1:0] desc_pop;
  logic       [NUM_CARRIERS-1:0] abort;
  logic       [NUM_CARRIERS-1:0] ing_abort_done;
  logic       [NUM_CARRIERS-1:0] egr_abort_done;
  logic       [NUM_CARRIERS-1:0] framing_inc;
  logic                          block_framing_inc;
  logic       [NUM_CARRIERS-1:0] pivot_flag;
  events_t    [NUM_CARRIERS-1:0] events;

  // RE RECORDS BETWEEN THE PARSER AND TBR_DISP
  logic       [             1:0] rec_count;
  logic       [   CAR_IDX_W-1:0] rec_carrier;
  logic                          lat_take;
  logic       [NUM_CARRIERS-1:0] lat_drop;

  // FRONT END
  logic                          ing_grp_valid;
  logic                          ing_grp_ready;
  grp_rec_t                      ing_grp;
  logic                          ing_re_valid;
  logic                          ing_re_ready;
  re_rec_t                       ing_re;
  logic                          irc_grp_valid;
  logic                          irc_grp_ready;
  grp_rec_t                      irc_grp;
  logic                          irc_re_valid;
  logic                          irc_re_ready;
  re_rec_t                       irc_re;
  logic                          qr_valid;
  logic                          qr_ready;
  qr_rec_t                       qr;
  logic                          lat_valid;
  logic                          lat_ready;
  lat_rec_t                      lat;

  // SEARCH AND BACK END
  search_t                       search;
  logic       [ NUM_ENGINES-1:0] load_valid;
  logic       [ NUM_ENGINES-1:0] load_ready;
  logic       [ NUM_ENGINES-1:0] result_valid;
  logic       [ NUM_ENGINES-1:0] result_ready;
  result_t    [ NUM_ENGINES-1:0] result;
  logic                          bypass_valid;
  logic                          bypass_ready;
  re_tag_t                       bypass;
  logic                          refund_valid;
  refund_t                       refund;
  logic                          llr_valid;
  logic                          llr_ready;
  llr_rec_t                      llr;
  logic       [NUM_CARRIERS-1:0] slot_free;

  assign lat_take = lat_valid && lat_ready;

  tbr_cmd u_cmd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_desc_view        (desc_view),
      .i_desc_pop         (desc_pop),
      .o_abort            (abort),
      .i_ing_abort_done   (ing_abort_done),
      .i_egr_abort_done   (egr_abort_done),
      .i_rec_count        (rec_count),
      .i_rec_carrier      (rec_carrier),
      .i_lat_take         (lat_take),
      .i_lat_carrier      (lat.job.carrier),
      .o_lat_drop         (lat_drop),
      .i_framing_inc      (framing_inc),
      .i_block_framing_inc(block_framing_inc),
      .i_pivot_flag       (pivot_flag),
      .i_events           (events),
      .o_irq              (o_irq)
  );

  tbr_ing u_ing (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_tvalid         (i_s_tvalid),
      .o_s_tready         (o_s_tready),
      .i_s_tdata          (i_s_tdata),
      .i_s_tlast          (i_s_tlast),
      .i_s_tuser          (i_s_tuser),
      .i_desc_view        (desc_view),
      .o_desc_pop         (desc_pop),
      .i_abort            (abort),
      .o_abort_done       (ing_abort_done),
      .o_framing_inc      (framing_inc),
      .o_block_framing_inc(block_framing_inc),
      .o_grp_valid        (ing_grp_valid),
      .i_grp_ready        (ing_grp_ready),
      .o_grp              (ing_grp),
      .o_re_valid         (ing_re_valid),
      .i_re_ready         (ing_re_ready),
      .o_re               (ing_re),
      .o_rec_count        (rec_count),
      .o_rec_carrier      (rec_carrier)
  );

  tbr_irc u_irc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_grp_valid (ing_grp_valid),
      .o_grp_ready (ing_grp_ready),
      .i_grp       (ing_grp),
      .i_re_valid  (ing_re_valid),
      .o_re_ready  (ing_re_ready),
      .i_re        (ing_re),
      .o_grp_valid (irc_grp_valid),
      .i_grp_ready (irc_grp_ready),
      .o_grp       (irc_grp),
      .o_re_valid  (irc_re_valid),
      .i_re_ready  (irc_re_ready),
      .o_re        (irc_re),
      .o_pivot_flag(pivot_flag)
  );

  tbr_qr u_qr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_grp_valid(irc_grp_valid),
      .o_grp_ready(irc_grp_ready),
      .i_grp      (irc_grp),
      .o_qr_valid (qr_valid),
      .i_qr_ready (qr_ready),
      .o_qr       (qr)
  );

  tbr_rot u_rot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_qr_valid (qr_valid),
      .o_qr_ready (qr_ready),
      .i_qr       (qr),
      .i_re_valid (irc_re_valid),
      .o_re_ready (irc_re_ready),
      .i_re       (irc_re),
      .o_lat_valid(lat_valid),
      .i_lat_ready(lat_ready),
      .o_lat      (lat)
  );

  tbr_disp u_disp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lat_valid   (lat_valid),
      .o_lat_ready   (lat_ready),
      .i_lat         (lat),
      .i_lat_drop    (lat_drop),
      .i_abort       (abort),
      .o_search      (search),
      .o_load_valid  (load_valid),
      .i_load_ready  (load_ready),
      .o_bypass_valid(bypass_valid),
      .i_bypass_ready(bypass_ready),
      .o_bypass      (bypass),
      .i_refund_valid(refund_valid),
      .i_refund      (refund),
      .i_slot_free   (slot_free)
  );

  // SEARCH ENGINES
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    tbr_srch u_srch (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_abort       (abort),
        .i_load_valid  (load_valid[engine]),
        .o_load_ready  (load_ready[engine]),
        .i_search      (search),
        .o_result_valid(result_valid[engine]),
        .i_result_ready(result_ready[engine]),
        .o_result      (result[engine])
    );
  end

  tbr_llr u_llr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort),
      .i_result_valid(result_valid),
      .o_result_ready(result_ready),
      .i_result      (result),
      .i_bypass_valid(bypass_valid),
      .o_bypass_ready(bypass_ready),
      .i_bypass      (bypass),
      .o_refund_valid(refund_valid),
      .o_refund      (refund),
      .o_llr_valid   (llr_valid),
      .i_llr_ready   (llr_ready),
      .o_llr         (llr)
  );

  tbr_egr u_egr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr       (llr),
      .i_abort     (abort),
      .o_abort_done(egr_abort_done),
      .o_slot_free (slot_free),
      .o_events    (events),
      .o_m_tvalid  (o_m_tvalid),
      .i_m_tready  (i_m_tready),
      .o_m_tdata   (o_m_tdata),
      .o_m_tkeep   (o_m_tkeep),
      .o_m_tlast   (o_m_tlast),
      .o_m_tid     (o_m_tid),
      .o_m_tuser   (o_m_tuser)
  );

endmodule
