// Arbiter proof harness

module sk_arb_formal #(
    parameter  int N            = 3,
    parameter  int WEIGHT_WIDTH = 2,
    parameter  bit WEIGHTED     = 1'b0,
    localparam int IndexWidth   = (N > 1) ? $clog2(N) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [N-1:0]                   request,
    input logic [N-1:0][WEIGHT_WIDTH-1:0] weight,
    input logic                           advance
);

  localparam int MaxWait = WEIGHTED ? (N - 1) * ((1 << WEIGHT_WIDTH) - 1) : N - 1;

  logic [         N-1:0] grant;
  logic [IndexWidth-1:0] grant_index;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                  first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Advance only on a grant, as every user does
  always_comb begin
    if (advance) begin
      assume (request != '0);
    end
  end

  // Pick the plain or the weighted arbiter
  if (WEIGHTED) begin : g_weighted
    logic [N-1:0] holder;

    sk_wrr_arb #(
        .N           (N),
        .WEIGHT_WIDTH(WEIGHT_WIDTH)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .weight     (weight),
        .advance    (advance),
        .grant      (grant),
        .grant_index(grant_index),
        .holder     (holder)
    );

    // A turn holder that requests is granted, so a dispatcher that waits for it keeps its turn
    always_comb begin
      if (!first_cycle) begin
        assert ((holder & (holder - 1'b1)) == '0);
        assert ((holder & request) == '0 || grant == holder);
      end
    end
  end else begin : g_plain
    sk_rr_arb #(
        .N(N)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (advance),
        .grant      (grant),
        .grant_index(grant_index)
    );
  end

  sk_arb_prop_chk #(
      .N       (N),
      .MAX_WAIT(MaxWait)
  ) u_prop_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index)
  );

endmodule
