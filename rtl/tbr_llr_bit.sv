// Smallest distance to a leaf whose label differs from the best, for one bit.
module tbr_llr_bit
  import tbr_pkg::*;
  import tbr_llr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_advance,
    input  logic [LEAF_MAX-1:0][DIFF_W-1:0] i_diff,
    input  logic [LEAF_MAX-1:0]             i_differs,
    output logic [  DIFF_W-1:0]             o_min
);

  logic [QUARTERS-1:0][DIFF_W-1:0] quarter_min_r;
  logic [  DIFF_W-1:0]             min_r;

  // Minimum of four values as a two-level tree, so a stage holds two compares.
  function automatic logic [DIFF_W-1:0] minimum_of_four(input logic [3:0][DIFF_W-1:0] value);
    logic [DIFF_W-1:0] low;
    logic [DIFF_W-1:0] high;
    low  = (value[1] < value[0]) ? value[1] : value[0];
    high = (value[3] < value[2]) ? value[3] : value[2];
    return (high < low) ? high : low;
  endfunction

  // STAGE 9: MINIMUM PER QUARTER
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        logic [3:0][DIFF_W-1:0] candidate;
        candidate = {4{DIFF_MAX}};
        for (int member = 0; member < QUARTER; member++) begin
          if (i_differs[quarter*QUARTER+member]) begin
            candidate[member] = i_diff[quarter*QUARTER+member];
          end
        end
        quarter_min_r[quarter] <= minimum_of_four(candidate);
      end
    end
  end

  // STAGE 10: MINIMUM OF THE QUARTERS
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      min_r <= minimum_of_four(quarter_min_r);
    end
  end

  assign o_min = min_r;

endmodule
