// Score bank read observer for the mutant proof

module sbuf_read_observer #(
    parameter int WIDTH = 128
) (
    input logic             clk,
    input logic             read_valid,
    input logic             data_valid,
    input logic [WIDTH-1:0] read_data
);

  logic requested;
  logic answered;

  always_ff @(posedge clk) begin
    requested <= read_valid;
    answered  <= requested;
  end

  // Keep the valid that follows a read and the sigma in the cycle it is due as matched
  // points, because they are the invariant of the proof
  (* keep *) logic due_valid;
  (* keep *) logic [WIDTH-1:0] due_data;
  assign due_valid = data_valid && requested;
  assign due_data  = answered ? read_data : '0;

endmodule

bind sk_softmax_sbuf sbuf_read_observer #(
    .WIDTH(ExpLanes * FP32_W)
) u_observer (
    .clk       (clk),
    .read_valid(read_valid),
    .data_valid(data_valid),
    .read_data (read_data)
);
