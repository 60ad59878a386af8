// Valid pipeline for fixed-latency cells

module sk_arith_valid_pipe #(
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    // Load enable of each data stage, the first one is in_valid
    output logic [DEPTH-1:0] stage_load,
    output logic             out_valid
);

  logic [DEPTH-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= DEPTH'({stage_valid, in_valid});
    end
  end

  assign stage_load = DEPTH'({stage_valid, in_valid});
  assign out_valid  = stage_valid[DEPTH-1];

endmodule
