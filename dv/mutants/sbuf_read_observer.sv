// Score bank read observer for the mutant proof

module sbuf_read_observer #(
    parameter int WIDTH = 128
) (
    input logic             clk,
    input logic             rst_n,
    input logic             read_valid,
    input logic             data_valid,
    input logic [WIDTH-1:0] read_data
);

  logic issued;
  logic requested;
  logic answered;

  // Follow the registered bank address, the bank read and the rotation register
  // A reset drops the reads in flight, as the exponent pipelines of the softmax do.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued    <= 1'b0;
      requested <= 1'b0;
      answered  <= 1'b0;
    end else begin
      issued    <= read_valid;
      requested <= issued;
      answered  <= requested;
    end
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
    .rst_n     (rst_n),
    .read_valid(read_valid),
    .data_valid(data_valid),
    .read_data (read_data)
);
