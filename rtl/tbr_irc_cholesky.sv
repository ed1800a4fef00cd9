// Cholesky columns of the unit-mean covariance, one pipeline stage per step.
module tbr_irc_cholesky
  import tbr_pkg::*;
  import tbr_irc_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_advance,
    input  logic   i_floor_valid,  // the pivot floor stage holds a group
    input  state_t i_state,
    output state_t o_state
);

  // CHOLESKY COLUMN
  // Column j needs l[i][k] conj(l[j][k]) for rows i > j and terms k < j. With
  // four antennas only one of the two ranges has more than one value, so the
  // pairs are numbered i - j - 1 + k and at most two exist.
  function automatic int pair_index(input int row, input int term, input int j);
    return row - j - 1 + term;
  endfunction

  function automatic column_context_t column_products(input int j, input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.sq_p = '0;
    c.column.a_p = '0;
    for (int k = 0; k < j; k++) begin
      c.column.sq_p[k][0] = c.state.l[j][k][0] * c.state.l[j][k][0];
      c.column.sq_p[k][1] = c.state.l[j][k][1] * c.state.l[j][k][1];
      for (int i = j + 1; i < MAX_RX; i++) begin
        c.column.a_p[pair_index(i, k, j)][0] = c.state.l[i][k][0] * c.state.l[j][k][0];
        c.column.a_p[pair_index(i, k, j)][1] = c.state.l[i][k][1] * c.state.l[j][k][1];
        c.column.a_p[pair_index(i, k, j)][2] = c.state.l[i][k][1] * c.state.l[j][k][0];
        c.column.a_p[pair_index(i, k, j)][3] = c.state.l[i][k][0] * c.state.l[j][k][1];
      end
    end
    return c;
  endfunction

  function automatic column_context_t column_terms(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    for (int k = 0; k < MAX_RX - 1; k++) begin
      c.column.sq_t[k] = s34_t'(c.column.sq_p[k][0]) + s34_t'(c.column.sq_p[k][1]);
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      c.column.a_t[pair][0] = s34_t'(c.column.a_p[pair][0]) + s34_t'(c.column.a_p[pair][1]);
      c.column.a_t[pair][1] = s34_t'(c.column.a_p[pair][2]) - s34_t'(c.column.a_p[pair][3]);
    end
    return c;
  endfunction

  // A row has at most two terms, so its sum is complete after this stage.
  function automatic column_context_t column_pairs(input int j, input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.sq_pair = c.column.sq_t[0] + c.column.sq_t[1];
    c.column.a_pair = '0;
    for (int i = j + 1; i < MAX_RX; i++) begin
      for (int k = 0; k < j; k++) begin
        for (int part = 0; part < 2; part++) begin
          c.column.a_pair[i][part] = c.column.a_pair[i][part] +
              c.column.a_t[pair_index(i, k, j)][part];
        end
      end
    end
    return c;
  endfunction

  function automatic column_context_t column_sums(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.sq_sum = c.column.sq_pair + c.column.sq_t[2];
    c.column.a_sum = c.column.a_pair;
    return c;
  endfunction

  function automatic column_context_t column_pivot(input int j, input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.pivot_q28 = s34_t'({1'b0, c.state.c_diag[j], 14'd0}) - c.column.sq_sum;
    // The lower entry is the conjugate of the upper one
    for (int i = j + 1; i < MAX_RX; i++) begin
      c16_t upper;
      upper = c.state.c_off[off_index(2'(j), 2'(i))];
      c.column.a_q28[i][0] = (s34_t'(upper[0]) <<< 14) - c.column.a_sum[i][0];
      c.column.a_q28[i][1] = -(s34_t'(upper[1]) <<< 14) - c.column.a_sum[i][1];
    end
    return c;
  endfunction

  function automatic column_context_t column_floor(input int j, input column_context_t c_in);
    column_context_t c;
    logic            active;
    c = c_in;
    active = (RX_W'(j) < c.state.rx);
    if (c.column.pivot_q28 < s34_t'(PIVOT_FLOOR)) begin
      c.column.pivot_q28 = s34_t'(PIVOT_FLOOR);
      c.state.floored = c.state.floored || active;
    end
    for (int i = j + 1; i < MAX_RX; i++) begin
      for (int part = 0; part < 2; part++) begin
        c.column.a_q14[i][part] = sat16((s48_t'(c.column.a_q28[i][part]) + 48'sd8192) >>> 14);
      end
    end
    return c;
  endfunction

  function automatic column_context_t column_root_normalize(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_k = 4'((floor_log2(SUM_W'(c.column.pivot_q28)) >> 1) - 6'd7);
    c.column.rsqrt_m = 16'(c.column.pivot_q28 >>> (2 * c.column.rsqrt_k));
    return c;
  endfunction

  function automatic column_context_t column_root_seed(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_y0 = rsqrt_seed(c.column.rsqrt_m[15:9]);
    return c;
  endfunction

  function automatic column_context_t column_root_square(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_s = 16'((32'(c.column.rsqrt_y0) * 32'(c.column.rsqrt_y0)) >> 16);
    return c;
  endfunction

  function automatic column_context_t column_root_scale(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_t = 18'((32'(c.column.rsqrt_m) * 32'(c.column.rsqrt_s)) >> 14);
    return c;
  endfunction

  function automatic column_context_t column_root_error(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_e = 18'd196608 - c.column.rsqrt_t;
    return c;
  endfunction

  function automatic column_context_t column_root_newton(input column_context_t c_in);
    column_context_t c;
    c = c_in;
    c.column.rsqrt_y1 = 17'((34'(c.column.rsqrt_y0) * 34'(c.column.rsqrt_e)) >> 17);
    return c;
  endfunction

  function automatic column_context_t column_root_result(input int j, input column_context_t c_in);
    column_context_t        c;
    logic                   active;
    logic            [16:0] scaled;
    c = c_in;
    active = (RX_W'(j) < c.state.rx);
    scaled = c.column.rsqrt_y1 >> (c.column.rsqrt_k - 4'd1);
    c.state.r[j] = !active ? '0 : (scaled > 17'd32767) ? 16'd32767 : scaled[15:0];
    return c;
  endfunction

  function automatic column_context_t column_l_products(input int j, input column_context_t c_in);
    column_context_t c;
    c = c_in;
    for (int i = j + 1; i < MAX_RX; i++) begin
      for (int part = 0; part < 2; part++) begin
        c.column.l_p[i][part] = c.column.a_q14[i][part] * $signed(c.state.r[j]);
      end
    end
    return c;
  endfunction

  function automatic column_context_t column_l_round(input int j, input column_context_t c_in);
    column_context_t c;
    c = c_in;
    for (int i = j + 1; i < MAX_RX; i++) begin
      for (int part = 0; part < 2; part++) begin
        c.state.l[i][j][part] = (RX_W'(i) < c.state.rx) ?
            sat16((s48_t'(c.column.l_p[i][part]) + 48'sd512) >>> 10) : '0;
      end
    end
    return c;
  endfunction

  // PIPELINE
  for (genvar stage = 0; stage < COLUMN_STAGES; stage++) begin : g_column
    localparam int COLUMN = stage / COLUMN_LEN;
    localparam int STEP = stage % COLUMN_LEN;

    column_context_t previous;
    column_context_t next;
    // The last stage of each part hands on only its state.
    /* verilator lint_off UNUSEDSIGNAL */
    column_context_t stage_r;
    /* verilator lint_on UNUSEDSIGNAL */

    if (stage == 0) begin : g_first
      always_comb begin
        previous       = column_context_t'(0);
        previous.state = i_state;
      end
    end else begin : g_next
      assign previous = g_column[stage-1].stage_r;
    end

    case (STEP)
      0: begin : g_products
        assign next = column_products(COLUMN, previous);
      end
      1: begin : g_terms
        assign next = column_terms(previous);
      end
      2: begin : g_pairs
        assign next = column_pairs(COLUMN, previous);
      end
      3: begin : g_sums
        assign next = column_sums(previous);
      end
      4: begin : g_pivot
        assign next = column_pivot(COLUMN, previous);
      end
      5: begin : g_floor
        assign next = column_floor(COLUMN, previous);
      end
      6: begin : g_root_normalize
        assign next = column_root_normalize(previous);
      end
      7: begin : g_root_seed
        assign next = column_root_seed(previous);
      end
      8: begin : g_root_square
        assign next = column_root_square(previous);
      end
      9: begin : g_root_scale
        assign next = column_root_scale(previous);
      end
      10: begin : g_root_error
        assign next = column_root_error(previous);
      end
      11: begin : g_root_newton
        assign next = column_root_newton(previous);
      end
      12: begin : g_root_result
        assign next = column_root_result(COLUMN, previous);
      end
      13: begin : g_l_products
        assign next = column_l_products(COLUMN, previous);
      end
      14: begin : g_l_round
        assign next = column_l_round(COLUMN, previous);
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

  assign o_state = g_column[COLUMN_STAGES-1].stage_r.state;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pivot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_floor_valid && g_column[5].stage_r.state.irc |->
      (g_column[5].stage_r.column.pivot_q28 >= s34_t'(PIVOT_FLOOR)) &&
      (g_column[5].stage_r.column.pivot_q28 < 34'sh0_8000_0000));
`endif

endmodule
