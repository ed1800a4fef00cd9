module tbr_fv_llr
  import tbr_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic    [NUM_CARRIERS-1:0][EPOCH_W-1:0] i_epoch,
    input logic    [ NUM_ENGINES-1:0]              i_result_valid,
    input result_t [ NUM_ENGINES-1:0]              i_result,
    input logic                                    i_bypass_valid,
    input re_tag_t                                 i_bypass,
    input logic                                    i_llr_ready
);

  logic     [NUM_ENGINES-1:0] result_ready;
  logic                       bypass_ready;
  logic                       refund_valid;
  refund_t                    refund;
  logic                       llr_valid;
  llr_rec_t                   llr;

  epoch_set_t held_epochs;  // read by tbr_cmd, not here

  tbr_llr u_llr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_epoch       (i_epoch),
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
      .o_llr         (llr),
      .o_held_epochs (held_epochs)
  );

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
`endif

endmodule
