// One half-cleaner level of a bitonic merge network, ascending.
module tbr_list_level #(
    parameter int N = 16,  // records
    parameter int W = 64,  // record width
    parameter int KEY_W = 34,  // absent flag and sort key in the top bits of a record
    parameter int DIST = 8,  // compare distance, a power of two below N
    parameter logic [N-1:0][1:0] OPS = '{
        default: 2'd2
    }  // per lower index: 0 keep, 1 swap, 2 compare
) (
    input  logic [N-1:0][W-1:0] i_rec,
    output logic [N-1:0][W-1:0] o_rec
);

  localparam logic [1:0] OP_KEEP = 2'd0;
  localparam logic [1:0] OP_SWAP = 2'd1;

  for (genvar idx = 0; idx < N; idx++) begin : g_cmp
    if ((idx / DIST) % 2 == 0) begin : g_low
      if (idx + DIST < N) begin : g_pair
        logic swap;

        // Compare-exchanges whose outcome follows from the input order are wired.
        if (OPS[idx] == OP_KEEP) begin : g_keep
          assign swap = 1'b0;
        end else if (OPS[idx] == OP_SWAP) begin : g_swap
          assign swap = 1'b1;
        end else begin : g_compare
          logic             low_absent;
          logic             high_absent;
          logic [KEY_W-2:0] low_key;
          logic [KEY_W-2:0] high_key;
          assign low_absent  = i_rec[idx][W-1];
          assign high_absent = i_rec[idx+DIST][W-1];
          assign low_key     = i_rec[idx][W-2-:KEY_W-1];
          assign high_key    = i_rec[idx+DIST][W-2-:KEY_W-1];
          assign swap        = !high_absent && (low_absent || high_key < low_key);
        end

        assign o_rec[idx]      = swap ? i_rec[idx+DIST] : i_rec[idx];
        assign o_rec[idx+DIST] = swap ? i_rec[idx] : i_rec[idx+DIST];
      end else begin : g_single
        assign o_rec[idx] = i_rec[idx];
      end
    end
  end

endmodule
