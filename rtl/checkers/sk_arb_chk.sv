// Arbiter checker

module sk_arb_chk #(
    parameter int N = 4,
    parameter int MAX_WAIT = 3,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] request,
    input logic                  advance,
    input logic [         N-1:0] grant,
    input logic [IndexWidth-1:0] grant_index
);

  localparam int WaitWidth = $clog2(MAX_WAIT + 2);

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // Check grant shape
  assert_grant_onehot :
  assert property ($onehot0(grant))
  else $error("more than one grant");

  assert_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("grant without request");

  assert_work_conserving :
  assert property (|request |-> |grant)
  else $error("requests pending but no grant");

  assert_index_matches :
  assert property (|grant |-> grant[grant_index])
  else $error("grant_index does not match grant");

  assert_advance_granted :
  assert property (advance |-> |grant)
  else $error("advance without a grant");

  // Bound the wait of a steady requester
  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WaitWidth-1:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[index] || (advance && grant[index])) begin
        passed <= '0;
      end else if (advance && passed <= WaitWidth'(MAX_WAIT)) begin
        passed <= passed + 1'b1;
      end
    end

    assert_bounded_wait :
    assert property (passed <= WaitWidth'(MAX_WAIT))
    else $error("requester %0d passed over more than MAX_WAIT times", index);
  end

endmodule
