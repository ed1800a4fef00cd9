module tbr_fv_llr_arb
  import tbr_pkg::*;
#(
    localparam int REQUESTERS = NUM_ENGINES + 1,
    localparam int REQ_W = $clog2(REQUESTERS),
    localparam int WAIT_W = $clog2(REQUESTERS + 2)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [REQUESTERS-1:0] request,
    input logic [REQUESTERS-1:0] accept,
    input logic [REQUESTERS-1:0] grant,
    input logic                  advance,
    input logic [REQUESTERS-1:0] owner_r,
    input logic [REQUESTERS-1:0] after_r,
    input logic [     REQ_W-1:0] owner_index_r
);

  logic [     REQ_W-1:0] pick_r;
  logic [     REQ_W-1:0] pick;
  logic [    WAIT_W-1:0] wait_r;  // advancing cycles the pick has waited
  logic [    WAIT_W-1:0] passed_r;  // transfers of others while the pick waited
  logic                  waiting;
  logic                  dropped_r;
  logic                  live_r;  // out of reset in the last cycle
  logic                  left_r;  // a request went untaken in the last cycle
  logic [REQUESTERS-1:0] granted_r;
  logic [REQUESTERS-1:0] refused_r;  // requests left untaken in the last cycle
  logic                  due;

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
      passed_r  <= '0;
      dropped_r <= 1'b0;
    end else begin
      if (!waiting) begin
        wait_r   <= '0;
        passed_r <= '0;
      end else begin
        if (advance) begin
          wait_r <= wait_r + 1'b1;
        end
        if (grant != '0) begin
          passed_r <= passed_r + 1'b1;
        end
      end
      dropped_r <= waiting;
    end
  end

  always_ff @(posedge i_clk) begin
    live_r    <= i_rst_n;
    left_r    <= (request & ~grant) != '0;
    granted_r <= grant;
    refused_r <= i_rst_n ? (request & ~grant) : '0;
  end

  // A transfer is due after a request went untaken, and after a transfer
  // whose requester offers again.
  assign due = live_r && advance && (left_r || ((request & granted_r) != '0));

  // INDUCTION STRENGTHENING
  // The owner is one-hot with its index and the mask of requesters after it, or zero with
  // the reset values. While the pick waits, every transfer of another and every advancing
  // cycle moves the owner at least one place nearer the pick, so the counts plus the places
  // still to go stay within the bounds. Before the first choice the owner is zero, and one
  // more cycle is counted. A refused requester still offers, and a move goes to such a one.
  localparam int SUM_W = REQ_W + 2;

  logic [SUM_W-1:0] owner_index;
  logic [SUM_W-1:0] to_pick;  // places from the owner to the pick
  logic             owner_ok;
  logic             count_ok;
  logic             turn_ok;

  assign owner_index = SUM_W'(owner_index_r);
  assign to_pick = (owner_r == '0) ? SUM_W'(pick) :
      ((pick >= owner_index_r) ? SUM_W'(pick) - owner_index :
                                 SUM_W'(pick) + SUM_W'(REQUESTERS) - owner_index);
  assign owner_ok = (owner_r == '0) ?
      (after_r == '0 && owner_index_r == REQ_W'(NUM_ENGINES)) :
      (int'(owner_index_r) < REQUESTERS && owner_r == (REQUESTERS'(1) << owner_index_r) &&
       after_r == ~(owner_r | (owner_r - 1'b1)));
  assign count_ok = dropped_r ?
      (SUM_W'(passed_r) + to_pick <= SUM_W'(NUM_ENGINES) &&
       SUM_W'(wait_r) + to_pick + SUM_W'(owner_r == '0) <=
       SUM_W'(NUM_ENGINES + 1)) :
      (passed_r == '0 && wait_r == '0);
  assign turn_ok = !live_r || ((!left_r || (owner_r & refused_r) != '0) &&
                               (granted_r == '0 || owner_r == granted_r ||
                                (owner_r & refused_r) != '0));

  // ASSERTIONS
  // The progress bound is one above the fairness bound because the first
  // choice after reset takes a cycle without a transfer.
`ifdef FORMAL
  m_hold :
  assume property (@(posedge i_clk) !i_rst_n || !dropped_r || request[pick]);

  a_llr_fair :
  assert property (@(posedge i_clk) !i_rst_n || passed_r <= WAIT_W'(NUM_ENGINES));
  a_llr_progress :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= WAIT_W'(NUM_ENGINES + 1));
  a_llr_one_grant :
  assert property (@(posedge i_clk) !i_rst_n || (accept & (accept - 1'b1)) == '0);
  a_llr_grant_request :
  assert property (@(posedge i_clk) !i_rst_n || (grant & ~request) == '0);
  a_llr_rate :
  assert property (@(posedge i_clk) !i_rst_n || !due || (grant != '0));
  a_llr_owner :
  assert property (@(posedge i_clk) !i_rst_n || owner_ok);
  a_llr_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_llr_turn :
  assert property (@(posedge i_clk) !i_rst_n || turn_ok);
`else
  m_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> request[pick]);

  a_llr_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waiting && (grant != '0) |-> passed_r < WAIT_W'(NUM_ENGINES));
  a_llr_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waiting && advance |-> wait_r < WAIT_W'(NUM_ENGINES + 1));
  a_llr_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accept & (accept - 1'b1)) == '0);
  a_llr_grant_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);
  a_llr_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due |-> grant != '0);
  a_llr_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_ok);
  a_llr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_llr_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_ok);
`endif

endmodule

bind tbr_llr tbr_fv_llr_arb u_fv_arb (.*);
