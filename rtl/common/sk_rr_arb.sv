// Round-robin arbiter

module sk_rr_arb #(
    parameter int N = 4,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [         N-1:0] request,
    input  logic                  advance,
    output logic [         N-1:0] grant,
    output logic [IndexWidth-1:0] grant_index
);

  // Turn holder, always clear at weight 1
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N-1:0] holder;
  /* verilator lint_on UNUSEDSIGNAL */

  // Run the weighted arbiter with every weight at 1, so each grant moves the pointer on
  sk_wrr_arb #(
      .N           (N),
      .WEIGHT_WIDTH(1)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .weight     ('1),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .holder     (holder)
  );

endmodule
