// RAM port checker

module sk_ram_chk #(
    parameter int DEPTH = 256,
    parameter int ADDRESS_WIDTH = 8
) (
    input logic                     clk,
    input logic                     enable,
    input logic [ADDRESS_WIDTH-1:0] address
);

  // Check from the third edge on. The enables come from logic reset on the first real edge,
  // and a clock rising from X at time 0 adds one more. The RAM has no reset, so the edge
  // count starts from its declaration.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] edges = 2'd0;
  /* verilator lint_on PROCASSINIT */
  logic       armed;

  default clocking @(posedge clk);
  endclocking

  always_ff @(posedge clk) begin
    if (!armed) begin
      edges <= edges + 1'b1;
    end
  end

  assign armed = edges == 2'd2;

  // Check address range
  assert_address_in_range :
  assert property (armed && enable |-> int'(address) < DEPTH)
  else $error("RAM address %0d out of range", address);

endmodule
