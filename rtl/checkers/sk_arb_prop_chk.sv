// Arbiter property checker

module sk_arb_prop_chk #(
    parameter  int N          = 4,
    parameter  int MAX_WAIT   = 3,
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

  // Check grant shape
  assert_arb_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (grant & (grant - 1'b1)) == '0);

  assert_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant & ~request) == '0);

  assert_arb_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) request == '0 || grant != '0);

  assert_arb_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant == '0 || grant[grant_index]);

  // Count grants taken by others while a requester waits
  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WaitWidth-1:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[index] || (advance && grant[index])) begin
        passed <= '0;
      end else if (advance && passed <= WaitWidth'(MAX_WAIT)) begin
        passed <= passed + 1'b1;
      end
    end

    assert_arb_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        passed <= WaitWidth'(MAX_WAIT));
  end

endmodule
