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

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] candidates;
  logic [N-1:0] mask_after_grant;

  // Prefer requesters at or after the pointer
  assign masked_request = request & priority_mask;
  assign candidates = (|masked_request) ? masked_request : request;

  // Grant lowest candidate
  always_comb begin
    logic found;
    found = 1'b0;
    grant = '0;
    for (int index = 0; index < N; index++) begin
      if (candidates[index] && !found) begin
        grant[index] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = grant_index | IndexWidth'(index);
      end
    end
  end

  // Move the pointer past the taken grant
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int index = 0; index < N; index++) begin
      mask_after_grant[index] = seen;
      seen = seen | grant[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && |request) begin
      priority_mask <= mask_after_grant;
    end
  end

endmodule
