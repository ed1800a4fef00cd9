// One half-cleaner level of a bitonic merge network, ascending.
module tbr_list_level #(
    parameter int N = 16,  // records
    parameter int W = 64,  // record width
    parameter int KEY_W = 34,  // sort key in the top bits of a record, smaller first
    parameter int DIST = 8  // compare distance, a power of two below N
) (
    input  logic [N-1:0][W-1:0] i_rec,
    output logic [N-1:0][W-1:0] o_rec
);

  for (genvar idx = 0; idx < N; idx++) begin : g_cmp
    if ((idx / DIST) % 2 == 0) begin : g_low
      if (idx + DIST < N) begin : g_pair
        logic swap;
        assign swap = i_rec[idx][W-1-:KEY_W] > i_rec[idx+DIST][W-1-:KEY_W];
        assign o_rec[idx] = swap ? i_rec[idx+DIST] : i_rec[idx];
        assign o_rec[idx+DIST] = swap ? i_rec[idx] : i_rec[idx+DIST];
      end else begin : g_single
        assign o_rec[idx] = i_rec[idx];
      end
    end
  end

endmodule
