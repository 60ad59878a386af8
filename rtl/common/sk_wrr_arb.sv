// Weighted round-robin arbiter

module sk_wrr_arb #(
    parameter int N = 4,
    parameter int WEIGHT_WIDTH = 4,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [         N-1:0]                   request,
    input  logic [         N-1:0][WEIGHT_WIDTH-1:0] weight,
    input  logic                                    advance,
    output logic [         N-1:0]                   grant,
    output logic [IndexWidth-1:0]                   grant_index,
    output logic [         N-1:0]                   holder
);

  logic [           N-1:0] priority_mask;
  logic [           N-1:0] masked_request;
  logic [           N-1:0] candidates;
  logic [           N-1:0] mask_after_grant;
  logic [           N-1:0] mask_from_grant;
  logic [WEIGHT_WIDTH-1:0] streak;
  logic [WEIGHT_WIDTH-1:0] streak_next;
  logic [WEIGHT_WIDTH-1:0] granted_weight;
  logic                    exhausted;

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
    granted_weight = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = grant_index | IndexWidth'(index);
        granted_weight = granted_weight | weight[index];
      end
    end
  end

  // Build masks around grant
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int index = 0; index < N; index++) begin
      mask_after_grant[index] = seen;
      seen = seen | grant[index];
      mask_from_grant[index] = seen;
    end
  end

  // Count the streak, where a weight of 0 acts as 1
  assign streak_next = (grant == holder) ? streak + 1'b1 : WEIGHT_WIDTH'(1);
  assign exhausted   = streak_next >= granted_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
      holder <= '0;
      streak <= '0;
    end else if (advance && |request) begin
      if (exhausted) begin
        priority_mask <= mask_after_grant;
        holder <= '0;
        streak <= '0;
      end else begin
        priority_mask <= mask_from_grant;
        holder <= grant;
        streak <= streak_next;
      end
    end
  end

endmodule
