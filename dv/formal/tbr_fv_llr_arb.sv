// Fairness checker bound into tbr_llr: a held request is granted within NUM_ENGINES + 1 turns.
module tbr_fv_llr_arb
  import tbr_pkg::*;
#(
    localparam int REQUESTERS = NUM_ENGINES + 1,
    localparam int REQ_W = $clog2(REQUESTERS),
    localparam int WAIT_W = $clog2(REQUESTERS + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [REQUESTERS-1:0] request,
    input logic [REQUESTERS-1:0] grant,
    input logic                  advance
);

  logic [ REQ_W-1:0] pick_r;
  logic [ REQ_W-1:0] pick;
  logic [WAIT_W-1:0] wait_r;  // advancing cycles the pick has waited
  logic              waiting;
  logic              dropped_r;

  // Never written, so the pick starts anywhere and stays there. Values past
  // the last requester fold back onto the first ones.
  always_ff @(posedge i_clk) begin
    pick_r <= pick_r;
  end

  assign pick    = (int'(pick_r) < REQUESTERS) ? pick_r : pick_r - REQ_W'(REQUESTERS);
  assign waiting = request[pick] && !grant[pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r    <= '0;
      dropped_r <= 1'b0;
    end else begin
      if (!waiting) begin
        wait_r <= '0;
      end else if (advance) begin
        wait_r <= wait_r + 1'b1;
      end
      dropped_r <= waiting;
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  m_hold :
  assume property (@(posedge i_clk) !i_rst_n || !dropped_r || request[pick]);

  a_llr_fair :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= WAIT_W'(NUM_ENGINES));
  a_llr_one_grant :
  assert property (@(posedge i_clk) !i_rst_n || (grant & (grant - 1'b1)) == '0);
  a_llr_grant_request :
  assert property (@(posedge i_clk) !i_rst_n || (grant & ~request) == '0);
`else
  m_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> request[pick]);

  a_llr_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waiting && advance |-> wait_r < WAIT_W'(NUM_ENGINES));
  a_llr_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & (grant - 1'b1)) == '0);
  a_llr_grant_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);
`endif

endmodule

bind tbr_llr tbr_fv_llr_arb u_fv_arb (.*);
