// Checks the C packing of the DPI records against tbr_pkg, and every model entry point.
module tbr_pack_check;
  import tbr_pkg::*;

`ifdef TBR_BUILD_SMALL
  localparam int SMALL = 1;
`else
  localparam int SMALL = 0;
`endif
  localparam int TRIALS = 50;
  localparam int LEVELS = 2 * MAX_LAYERS;

  import "DPI-C" function void tbr_pack_make_grp(
    input int small_build,
    output bit [$bits(grp_rec_t)-1:0] rec
  );
  import "DPI-C" function void tbr_pack_make_qr(
    input int small_build,
    output bit [$bits(qr_rec_t)-1:0] rec
  );
  import "DPI-C" function void tbr_pack_make_search(
    input int small_build,
    output bit [$bits(search_t)-1:0] rec
  );
  import "DPI-C" function void tbr_pack_make_result(
    input int small_build,
    output bit [$bits(result_t)-1:0] rec
  );
  import "DPI-C" function void tbr_pack_make_llr(
    input int small_build,
    output bit [$bits(llr_rec_t)-1:0] rec
  );
  import "DPI-C" function void tbr_pack_probe(
    input int field,
    input longint value
  );
  import "DPI-C" function int tbr_pack_failures();
  import "DPI-C" function int tbr_pack_record_width(
    input int small_build,
    input int record
  );

  // Reference model entry points, as the benches import them
  import "DPI-C" function chandle tbr_dpi_model_new(input int small_build);
  import "DPI-C" function void tbr_dpi_model_free(input chandle m);
  import "DPI-C" function void tbr_dpi_model_reset(input chandle m);
  import "DPI-C" function int tbr_dpi_model_apb_write(
    input chandle m,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int tbr_dpi_model_apb_read(
    input chandle m,
    input int addr,
    output int rdata
  );
  import "DPI-C" function void tbr_dpi_model_in_beat(
    input chandle m,
    input bit [255:0] tdata,
    input int tlast,
    input int tuser
  );
  import "DPI-C" function void tbr_dpi_model_clock(input chandle m);
  import "DPI-C" function int tbr_dpi_model_irq(input chandle m);
  import "DPI-C" function int tbr_dpi_model_out_pending(
    input chandle m,
    input int carrier
  );
  import "DPI-C" function int tbr_dpi_model_out_pop(
    input chandle m,
    input int carrier,
    output bit [255:0] tdata,
    output int tkeep,
    output int tlast,
    output int tuser
  );
  import "DPI-C" function int tbr_dpi_model_re_flags(
    input chandle m,
    input int carrier,
    input int index,
    output int sat,
    output int rank_first,
    output int cap_hit,
    output int last_byte_beat
  );
  import "DPI-C" function void tbr_dpi_qr(
    input int small_build,
    input bit [$bits(grp_rec_t)-1:0] grp,
    output bit [$bits(qr_rec_t)-1:0] qr
  );
  import "DPI-C" function void tbr_dpi_search(
    input int small_build,
    input bit [$bits(search_t)-1:0] job,
    output bit [$bits(result_t)-1:0] res
  );
  import "DPI-C" function void tbr_dpi_llr(
    input int small_build,
    input bit [$bits(result_t)-1:0] res,
    output bit [$bits(llr_rec_t)-1:0] llr
  );

  // Record numbers as in tbr_pack.h
  localparam int REC_GRP = 0;
  localparam int REC_QR = 2;
  localparam int REC_SEARCH = 5;
  localparam int REC_RESULT = 6;
  localparam int REC_LLR = 7;

  grp_rec_t grp;
  qr_rec_t  qr;
  search_t  search;
  result_t  result;
  llr_rec_t llr;
  int       width_errors;
  int       model_errors;

  function automatic void model_error(int check);
    model_errors++;
    $display("entry point check %0d failed", check);
  endfunction

  // One erased symbol through the transaction-level model, and one record
  // through each unit entry point.
  task automatic model_smoke();
    chandle m;
    int rdata, keep, last, user, sat, rank, cap, beat, error;
    bit [255:0] data;
    qr_rec_t qr_out;
    result_t res;
    llr_rec_t llr_out;

    m = tbr_dpi_model_new(SMALL);
    error = tbr_dpi_model_apb_read(m, 0, rdata);
    if (error != 0 || rdata != 32'h5442_5231) model_error(1);
    void'(tbr_dpi_model_apb_write(m, 'h100, 32'h0004_0003, 15));
    void'(tbr_dpi_model_apb_write(m, 'h104, 32'h0010_2221, 15));
    void'(tbr_dpi_model_apb_write(m, 'h108, 32'd20, 15));
    void'(tbr_dpi_model_apb_write(m, 'h10c, 0, 15));
    tbr_dpi_model_clock(m);
    data = '0;
    data[7:4] = 4'd3;
    tbr_dpi_model_in_beat(m, data, 1, 0);
    tbr_dpi_model_clock(m);
    if (tbr_dpi_model_out_pending(m, 0) != 1) model_error(2);
    if (tbr_dpi_model_out_pop(
            m, 0, data, keep, last, user
        ) != 1 || keep != 'hff || last != 1 || data != '0 || user != 3)
      model_error(3);
    if (tbr_dpi_model_re_flags(
            m, 0, 3, sat, rank, cap, beat
        ) != 1 || beat != 0 || sat + rank + cap != 0)
      model_error(4);
    if (tbr_dpi_model_irq(m) != 0) model_error(5);
    tbr_dpi_model_reset(m);
    tbr_dpi_model_free(m);

    // A zero channel leaves only the c_M row, 16-QAM c_M is 20 in Q9.6, and
    // sigma squared at the floor gives the group shift 13.
    grp.job.desc.layers = 1;
    grp.job.desc.rx = 2;
    grp.job.desc.qam = 4;
    grp.h = '0;
    grp.sigma2 = 32'd16;
    tbr_dpi_qr(SMALL, grp, qr_out);
    if (qr_out.job != grp.job || qr_out.group_id != grp.group_id) model_error(6);
    if (qr_out.r_diag[0] < 19 || qr_out.r_diag[0] > 22 || qr_out.rank != 1) model_error(7);
    if (qr_out.shift != 4'd13) model_error(8);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      if (int'(qr_out.perm[k]) != k || (k > 0 && qr_out.r_diag[k] != 0)) model_error(9);
      for (int j = 0; j < MAX_LAYERS; j++) if (qr_out.r_off[k][j] != '0) model_error(10);
      for (int r = 0; r < MAX_RX; r++)
      if ($signed(
              qr_out.g[k][r].re
          ) > 8 || $signed(
              qr_out.g[k][r].re
          ) < -8 || $signed(
              qr_out.g[k][r].im
          ) > 8 || $signed(
              qr_out.g[k][r].im
          ) < -8)
        model_error(11);
    end

    search = '0;
    search.tag.layers = 1;
    search.tag.qam = 2;
    search.tag.list = 1;
    search.cap = 8;
    search.r_diag[0] = 16'd64;
    search.y_hat[0].re = 16'd64;
    search.y_hat[0].im = -16'sd64;
    tbr_dpi_search(SMALL, search, res);
    if (res.count == 0 || res.tag != search.tag) model_error(12);
    tbr_dpi_llr(SMALL, res, llr_out);
    if (llr_out.tag != res.tag || llr_out.cap_hit != res.cap_hit || llr_out.nbytes != 2 || $signed(
            llr_out.llr[0]
        ) <= 0 || $signed(
            llr_out.llr[1]
        ) >= 0)
      model_error(13);
  endtask

  initial begin
    width_errors = 0;
    model_errors = 0;

    // WIDTHS
    if (tbr_pack_record_width(SMALL, REC_GRP) != $bits(grp_rec_t)) width_errors++;
    if (tbr_pack_record_width(SMALL, REC_QR) != $bits(qr_rec_t)) width_errors++;
    if (tbr_pack_record_width(SMALL, REC_SEARCH) != $bits(search_t)) width_errors++;
    if (tbr_pack_record_width(SMALL, REC_RESULT) != $bits(result_t)) width_errors++;
    if (tbr_pack_record_width(SMALL, REC_LLR) != $bits(llr_rec_t)) width_errors++;

    // FIELDS, in the probe order of the C side
    for (int trial = 0; trial < TRIALS; trial++) begin
      tbr_pack_make_grp(SMALL, grp);
      tbr_pack_probe(0, longint'(grp.job.carrier));
      tbr_pack_probe(1, longint'(grp.job.job));
      tbr_pack_probe(2, longint'(grp.job.desc.cap));
      tbr_pack_probe(3, longint'(grp.job.desc.llr_shift));
      tbr_pack_probe(4, longint'(grp.group_id));
      tbr_pack_probe(5, longint'(grp.h[3][MAX_LAYERS-1].im));
      tbr_pack_probe(6, longint'(grp.h[0][0].re));
      tbr_pack_probe(7, longint'(grp.h[2][1].re));
      tbr_pack_probe(8, longint'(grp.cov.diag[3]));
      tbr_pack_probe(9, longint'(grp.cov.diag[0]));
      tbr_pack_probe(10, longint'(grp.cov.off[5].im));
      tbr_pack_probe(11, longint'(grp.cov.off[0].re));
      tbr_pack_probe(12, longint'(grp.sigma2));

      tbr_pack_make_qr(SMALL, qr);
      tbr_pack_probe(20, longint'(qr.group_id));
      tbr_pack_probe(21, longint'(qr.r_diag[0]));
      tbr_pack_probe(22, longint'(qr.r_diag[MAX_LAYERS-1]));
      tbr_pack_probe(23, longint'(qr.r_off[0][1].re));
      tbr_pack_probe(24, longint'(qr.r_off[1][0].im));
      tbr_pack_probe(25, longint'(qr.g[0][3].im));
      tbr_pack_probe(26, longint'(qr.g[MAX_LAYERS-1][0].re));
      tbr_pack_probe(27, longint'(qr.perm[0]));
      tbr_pack_probe(28, longint'(qr.perm[MAX_LAYERS-1]));
      tbr_pack_probe(29, longint'(qr.rank[0]));
      tbr_pack_probe(30, longint'(qr.rank[MAX_LAYERS-1]));
      tbr_pack_probe(31, longint'(qr.job.desc.symbol));
      tbr_pack_probe(32, longint'(qr.shift));

      tbr_pack_make_search(SMALL, search);
      tbr_pack_probe(40, longint'(search.tag.carrier));
      tbr_pack_probe(41, longint'(search.tag.slot));
      tbr_pack_probe(42, longint'(search.tag.rank[0]));
      tbr_pack_probe(43, longint'(search.tag.perm[MAX_LAYERS-1]));
      tbr_pack_probe(44, longint'(search.tag.llr_shift));
      tbr_pack_probe(45, longint'(search.cap));
      tbr_pack_probe(46, longint'(search.y_hat[0].re));
      tbr_pack_probe(47, longint'(search.y_hat[MAX_LAYERS-1].im));
      tbr_pack_probe(48, longint'(search.r_diag[1]));
      tbr_pack_probe(49, longint'(search.r_off[0][MAX_LAYERS-1].re));

      tbr_pack_make_result(SMALL, result);
      tbr_pack_probe(60, longint'(result.tag.sc));
      tbr_pack_probe(61, longint'(result.count));
      tbr_pack_probe(62, longint'(result.leaves[0].path[0]));
      tbr_pack_probe(63, longint'(result.leaves[LEAF_MAX-1].path[LEVELS-1]));
      tbr_pack_probe(64, longint'(result.leaves[3].exact));
      tbr_pack_probe(65, longint'(result.leaves[5].tie));
      tbr_pack_probe(66, longint'(result.leaves[2].approx));
      tbr_pack_probe(67, longint'(result.cap_hit));
      tbr_pack_probe(68, longint'(result.used));
      tbr_pack_probe(69, longint'(result.cap));

      tbr_pack_make_llr(SMALL, llr);
      tbr_pack_probe(80, longint'(llr.tag.erased));
      tbr_pack_probe(81, longint'(llr.cap_hit));
      tbr_pack_probe(82, longint'(llr.nbytes));
      tbr_pack_probe(83, longint'(llr.llr[0]));
      tbr_pack_probe(84, longint'(llr.llr[LLR_BYTES-1]));
      tbr_pack_probe(85, longint'(llr.llr[7]));
    end

    model_smoke();

    if (width_errors != 0 || tbr_pack_failures() != 0 || model_errors != 0) begin
      $display("FAILED: %0d width, %0d field and %0d entry point mismatches (small=%0d)",
               width_errors, tbr_pack_failures(), model_errors, SMALL);
      $fatal(1);
    end
    $display("PASSED: record widths, fields and DPI entry points (small=%0d)", SMALL);
    $finish;
  end

endmodule
