// Cholesky factor of a group's noise covariance and its inverse, pipelined.
module tbr_irc_factor
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    output logic        o_ready,
    // H and sigma squared travel in the record store, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  grp_rec_t    i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_valid,
    input  logic        i_ready,
    output factor_out_t o_factor
);

  // FRONT FACTOR_STAGES
  function automatic front_context_t front_half_sums(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    c.front.half_sum[0] = (SUM_W - 1)'(c.front.diag_in[0]) + (SUM_W - 1)'(c.front.diag_in[1]);
    c.front.half_sum[1] = ((c.state.rx > RX_W'(2)) ? (SUM_W - 1)'(c.front.diag_in[2]) : '0) +
                    ((c.state.rx > RX_W'(3)) ? (SUM_W - 1)'(c.front.diag_in[3]) : '0);
    return c;
  endfunction

  function automatic front_context_t front_sum(input front_context_t c_in);
    front_context_t c;
    c                  = c_in;
    c.front.sum        = SUM_W'(c.front.half_sum[0]) + SUM_W'(c.front.half_sum[1]);
    c.state.degenerate = (c.front.sum == '0);
    return c;
  endfunction

  function automatic front_context_t front_exponent(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    c.front.shift = NORM_SHIFT_W'($signed({1'b0, floor_log2(c.front.sum)}) - 7'sd15);
    return c;
  endfunction

  function automatic front_context_t front_normalize(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    c.front.sum_n = 16'(normalize(s48_t'(c.front.sum), c.front.shift));
    for (int i = 0; i < MAX_RX; i++) begin
      c.front.diag_n[i] = (RX_W'(i) < c.state.rx) ?
          16'(normalize(s48_t'(c.front.diag_in[i]), c.front.shift)) : '0;
    end
    for (int i = 0; i < MAX_RX; i++) begin
      for (int j = i + 1; j < MAX_RX; j++) begin
        if (RX_W'(j) < c.state.rx) begin
          c.front.off_n[off_index(2'(i), 2'(j))][0] =
              sat16(normalize(s48_t'(c.front.off_in[off_index(2'(i), 2'(j))].re), c.front.shift));
          c.front.off_n[off_index(2'(i), 2'(j))][1] =
              sat16(normalize(s48_t'(c.front.off_in[off_index(2'(i), 2'(j))].im), c.front.shift));
        end else begin
          c.front.off_n[off_index(2'(i), 2'(j))] = '0;
        end
      end
    end
    return c;
  endfunction

  function automatic front_context_t front_level_seed(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    case (c.state.rx)
      RX_W'(2): c.front.level_product = 32'(c.front.sum_n) * 32'd32768;
      RX_W'(3): c.front.level_product = 32'(c.front.sum_n) * 32'd21846;
      default:  c.front.level_product = 32'(c.front.sum_n) * 32'd16384;
    endcase
    c.front.recip_seed = recip_seed(c.front.sum_n[15:9]);
    return c;
  endfunction

  function automatic front_context_t front_level(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    c.front.level = c.front.level_product[31:16];
    c.front.recip_t = 32'(c.front.sum_n) * 32'(c.front.recip_seed);
    return c;
  endfunction

  function automatic front_context_t front_sigma2(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    if (c.front.shift >= 0) begin
      logic [SUM_W+SIGMA2_W-1:0] scaled;
      scaled = (SUM_W + SIGMA2_W)'(c.front.level) << c.front.shift;
      c.state.sigma2_out = (scaled > (SUM_W + SIGMA2_W)'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF :
          SIGMA2_W'(scaled);
    end else begin
      c.state.sigma2_out = SIGMA2_W'(c.front.level >> (-c.front.shift));
    end
    c.front.recip_e = 16'((33'h1_0000_0000 - 33'(c.front.recip_t)) >> 16);
    return c;
  endfunction

  function automatic front_context_t front_reciprocal(input front_context_t c_in);
    front_context_t c;
    logic [16:0] quotient;
    c = c_in;
    quotient = 17'((32'(c.front.recip_seed) * 32'(c.front.recip_e)) >> 15);
    c.front.recip = (quotient > 17'd65535) ? 16'hFFFF : quotient[15:0];
    return c;
  endfunction

  function automatic front_context_t front_scale(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    for (int i = 0; i < MAX_RX; i++) begin
      c.front.diag_p[i] = 32'(c.front.diag_n[i]) * 32'(c.front.recip);
    end
    for (int o = 0; o < OFFS; o++) begin
      for (int part = 0; part < 2; part++) begin
        c.front.off_p[o][part] = s34_t'(c.front.off_n[o][part]) * s34_t'({1'b0, c.front.recip});
      end
    end
    return c;
  endfunction

  function automatic front_context_t front_times_rx(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    for (int i = 0; i < MAX_RX; i++) begin
      case (c.state.rx)
        RX_W'(2): c.front.diag_r[i] = 34'(c.front.diag_p[i]) << 1;
        RX_W'(3): c.front.diag_r[i] = 34'(c.front.diag_p[i]) + (34'(c.front.diag_p[i]) << 1);
        default:  c.front.diag_r[i] = 34'(c.front.diag_p[i]) << 2;
      endcase
    end
    for (int o = 0; o < OFFS; o++) begin
      for (int part = 0; part < 2; part++) begin
        case (c.state.rx)
          RX_W'(2): c.front.off_r[o][part] = s36_t'(c.front.off_p[o][part]) <<< 1;
          RX_W'(3):
          c.front.off_r[o][part] = s36_t'(c.front.off_p[o][part]) + (s36_t'(c.front.off_p[o][part]) <<< 1);
          default: c.front.off_r[o][part] = s36_t'(c.front.off_p[o][part]) <<< 2;
        endcase
      end
    end
    return c;
  endfunction

  function automatic front_context_t front_unit_mean(input front_context_t c_in);
    front_context_t c;
    c = c_in;
    for (int i = 0; i < MAX_RX; i++) begin
      c.state.c_diag[i] = (c.front.diag_r[i][33:17] > 17'd65535) ? 16'hFFFF : c.front.diag_r[i][32:17];
    end
    for (int o = 0; o < OFFS; o++) begin
      for (int part = 0; part < 2; part++) begin
        c.state.c_off[o][part] = sat16(s48_t'(c.front.off_r[o][part]) >>> 17);
      end
    end
    return c;
  endfunction

  // PIPELINE

  logic                               advance;
  logic                               fifo_ready;
  logic           [FACTOR_STAGES-1:0] valid_r;
  front_context_t                     front_in;

  assign advance = !valid_r[FACTOR_STAGES-1] || fifo_ready;
  assign o_ready = advance && i_rst_n;

  always_comb begin
    front_in                 = front_context_t'(0);
    front_in.state.irc       = i_grp.job.desc.irc;
    front_in.state.rx        = i_grp.job.desc.rx;
    front_in.state.carrier   = i_grp.job.carrier;
    front_in.state.group_id  = i_grp.group_id;
    front_in.state.sigma2_in = i_grp.sigma2;
    front_in.front.diag_in   = i_grp.cov.diag;
    front_in.front.off_in    = i_grp.cov.off;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[FACTOR_STAGES-2:0], i_valid};
    end
  end

  // Each part of the pipeline registers only its own working values, and the
  // state passes from one part to the next.
  for (genvar stage = 0; stage < FRONT; stage++) begin : g_front
    front_context_t previous;
    front_context_t next;
    // The last stage of each part hands on only its state.
    /* verilator lint_off UNUSEDSIGNAL */
    front_context_t stage_r;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_first
      assign previous = front_in;
    end else begin : g_next
      assign previous = g_front[stage-1].stage_r;
    end

    case (stage)
      0: begin : g_half_sums
        assign next = front_half_sums(previous);
      end
      1: begin : g_sum
        assign next = front_sum(previous);
      end
      2: begin : g_exponent
        assign next = front_exponent(previous);
      end
      3: begin : g_normalize
        assign next = front_normalize(previous);
      end
      4: begin : g_level_seed
        assign next = front_level_seed(previous);
      end
      5: begin : g_level
        assign next = front_level(previous);
      end
      6: begin : g_sigma2
        assign next = front_sigma2(previous);
      end
      7: begin : g_reciprocal
        assign next = front_reciprocal(previous);
      end
      8: begin : g_scale
        assign next = front_scale(previous);
      end
      9: begin : g_times_rx
        assign next = front_times_rx(previous);
      end
      10: begin : g_unit_mean
        assign next = front_unit_mean(previous);
      end
      default:
      ;
    endcase

    always_ff @(posedge i_clk) begin
      if (advance) begin
        stage_r <= next;
      end
    end
  end

  // CHOLESKY AND INVERSE
  state_t factor_state;
  state_t white_state;

  tbr_irc_cholesky u_cholesky (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_advance    (advance),
      .i_floor_valid(valid_r[FRONT+5]),
      .i_state      (g_front[FRONT-1].stage_r.state),
      .o_state      (factor_state)
  );

  tbr_irc_inverse u_inverse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(advance),
      .i_state  (factor_state),
      .o_state  (white_state)
  );

  // RESULT
  // The covariance and L are not needed past the last stage.
  /* verilator lint_off UNUSEDSIGNAL */
  state_t      last;
  /* verilator lint_on UNUSEDSIGNAL */
  factor_out_t result;

  assign last = white_state;

  always_comb begin
    result                 = '0;
    result.factor.irc      = last.irc;
    result.factor.rx       = last.rx;
    result.factor.carrier  = last.carrier;
    result.factor.group_id = last.group_id;
    if (!last.irc) begin
      result.sigma2 = last.sigma2_in;
    end else if (last.degenerate) begin
      result.pivot = 1'b1;
      for (int i = 0; i < MAX_RX; i++) begin
        if (RX_W'(i) < last.rx) begin
          result.factor.w[i][i].re = SAMPLE_W'(WHITE_ONE);
        end
      end
    end else begin
      result.sigma2 = last.sigma2_out;
      result.pivot  = last.floored;
      for (int i = 0; i < MAX_RX; i++) begin
        if (RX_W'(i) < last.rx) begin
          result.factor.w[i][i].re = last.r[i];
          for (int j = 0; j < i; j++) begin
            result.factor.w[i][j].re = last.v[i][j][0];
            result.factor.w[i][j].im = last.v[i][j][1];
          end
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tbr_fifo #(
      .WIDTH($bits(factor_out_t)),
      .DEPTH(2)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(valid_r[FACTOR_STAGES-1]),
      .o_ready(fifo_ready),
      .i_data (result),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_factor),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_ready && i_grp.job.desc.irc |-> (i_grp.job.desc.rx >= RX_W'(2)) &&
      (i_grp.job.desc.rx <= RX_W'(MAX_RX)));
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] && g_front[3].stage_r.state.irc && !g_front[3].stage_r.state.degenerate |->
      g_front[3].stage_r.front.sum_n[15]);
`endif

endmodule
