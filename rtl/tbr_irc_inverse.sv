// Rows of the inverse of the Cholesky factor, one pipeline stage per step.
module tbr_irc_inverse
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_advance,
    input  state_t i_state,
    output state_t o_state
);

  // INVERSE ROW
  // Row i of W for every column j < i. W[j][j] is r[j], real.
  function automatic row_context_t row_products(input int i, input row_context_t c_in);
    row_context_t c;
    c = c_in;
    c.row.v_p = '0;
    for (int j = 0; j < i; j++) begin
      for (int k = j; k < i; k++) begin
        c16_t factor;
        factor[0] = (k == j) ? $signed(c.state.r[j]) : c.state.v[k][j][0];
        factor[1] = (k == j) ? '0 : c.state.v[k][j][1];
        c.row.v_p[j][k-j][0] = c.state.l[i][k][0] * factor[0];
        c.row.v_p[j][k-j][1] = c.state.l[i][k][1] * factor[1];
        c.row.v_p[j][k-j][2] = c.state.l[i][k][0] * factor[1];
        c.row.v_p[j][k-j][3] = c.state.l[i][k][1] * factor[0];
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_terms(input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < MAX_RX; j++) begin
      for (int term = 0; term < MAX_RX - 1; term++) begin
        c.row.v_t[j][term][0] = s34_t'(c.row.v_p[j][term][0]) - s34_t'(c.row.v_p[j][term][1]);
        c.row.v_t[j][term][1] = s34_t'(c.row.v_p[j][term][2]) + s34_t'(c.row.v_p[j][term][3]);
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_pairs(input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < MAX_RX; j++) begin
      for (int part = 0; part < 2; part++) begin
        c.row.v_pair[j][part] = c.row.v_t[j][0][part] + c.row.v_t[j][1][part];
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_sums(input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < MAX_RX; j++) begin
      for (int part = 0; part < 2; part++) begin
        c.row.v_sum[j][part] = c.row.v_pair[j][part] + c.row.v_t[j][2][part];
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_round(input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < MAX_RX; j++) begin
      for (int part = 0; part < 2; part++) begin
        c.row.v_q10[j][part] = sat16((s48_t'(c.row.v_sum[j][part]) + 48'sd8192) >>> 14);
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_scale(input int i, input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < MAX_RX; j++) begin
      for (int part = 0; part < 2; part++) begin
        c.row.v_rp[j][part] = $signed(c.state.r[i]) * c.row.v_q10[j][part];
      end
    end
    return c;
  endfunction

  function automatic row_context_t row_result(input int i, input row_context_t c_in);
    row_context_t c;
    c = c_in;
    for (int j = 0; j < i; j++) begin
      for (int part = 0; part < 2; part++) begin
        c.state.v[i][j][part] = (RX_W'(i) < c.state.rx) ?
            sat16(-((s48_t'(c.row.v_rp[j][part]) + 48'sd512) >>> 10)) : '0;
      end
    end
    return c;
  endfunction

  // PIPELINE
  for (genvar stage = 0; stage < ROW_STAGES; stage++) begin : g_row
    localparam int ROW = 1 + stage / ROW_LEN;
    localparam int STEP = stage % ROW_LEN;

    row_context_t previous;
    row_context_t next;
    // The last stage of each part hands on only its state.
    /* verilator lint_off UNUSEDSIGNAL */
    row_context_t stage_r;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_first
      always_comb begin
        previous       = row_context_t'(0);
        previous.state = i_state;
      end
    end else begin : g_next
      assign previous = g_row[stage-1].stage_r;
    end

    case (STEP)
      0: begin : g_products
        assign next = row_products(ROW, previous);
      end
      1: begin : g_terms
        assign next = row_terms(previous);
      end
      2: begin : g_pairs
        assign next = row_pairs(previous);
      end
      3: begin : g_sums
        assign next = row_sums(previous);
      end
      4: begin : g_round
        assign next = row_round(previous);
      end
      5: begin : g_scale
        assign next = row_scale(ROW, previous);
      end
      6: begin : g_result
        assign next = row_result(ROW, previous);
      end
      default:
      ;
    endcase

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        stage_r <= next;
      end
    end
  end

  assign o_state = g_row[ROW_STAGES-1].stage_r.state;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_advance));
`endif

endmodule
