// Gate-level reset check of the tbr_srch netlist.
`timescale 1ns / 1ps
module tbr_srch_gate_tb;
  import tbr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

  logic                                    clk;
  logic                                    rst_n;
  logic [   NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic                                    load_valid;
  logic                                    load_ready;
  logic [$bits(search_t)-1:0]              search;
  logic                                    result_valid;
  logic                                    result_ready;
  logic [$bits(result_t)-1:0]              result;
  int                                      errors;

  tbr_srch u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_epoch       (epoch),
      .i_load_valid  (load_valid),
      .o_load_ready  (load_ready),
      .i_search      (search),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result)
  );

  initial clk = 1'b0;
  always #1.3565 clk = !clk;

  // CONTROL OUTPUTS
  // The result record is payload, qualified by its valid.
  task automatic check_known(input string when);
    if ((^{load_ready, result_valid}) === 1'bx) begin
      $display("ERROR %s: load_ready=%b result_valid=%b", when, load_ready, result_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // Every flop starts unknown, and so do the search job.
    // +no_reset skips the reset to show that the check can fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    epoch = '0;
    load_valid = 1'b0;
    search = 'x;
    result_ready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // IDLE AFTER RESET
    // No search was loaded, so no result may leave.
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (result_valid !== '0) begin
        $display("ERROR cycle %0d after reset: output valid with no input", cycle);
        errors++;
      end
    end

    if (errors == 0) $display("GATE CHECK PASSED");
    else $display("GATE CHECK FAILED: %0d errors", errors);
    $finish;
  end

endmodule
