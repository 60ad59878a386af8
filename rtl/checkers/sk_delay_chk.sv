// Delay line checker

module sk_delay_chk #(
    parameter int WIDTH  = 8,
    parameter int STAGES = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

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

  if (STAGES == 0) begin : g_wire
    assert_pass_through :
    assert property (out_valid == in_valid && out_data == in_data)
    else $error("zero-stage delay is not a wire");
  end else begin : g_pipe
    logic             shadow_valid[STAGES];
    logic [WIDTH-1:0] shadow_data [STAGES];

    // Model the delay line
    always_ff @(posedge clk) begin
      shadow_data[0] <= in_data;
      for (int stage = 1; stage < STAGES; stage++) begin
        shadow_data[stage] <= shadow_data[stage-1];
      end
      if (!rst_n) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          shadow_valid[stage] <= 1'b0;
        end
      end else begin
        shadow_valid[0] <= in_valid;
        for (int stage = 1; stage < STAGES; stage++) begin
          shadow_valid[stage] <= shadow_valid[stage-1];
        end
      end
    end

    assert_valid_delayed :
    assert property (out_valid == shadow_valid[STAGES-1])
    else $error("out_valid is not in_valid delayed by STAGES");

    assert_data_delayed :
    assert property (out_valid |-> out_data == shadow_data[STAGES-1])
    else $error("out_data is not in_data delayed by STAGES");
  end

endmodule
