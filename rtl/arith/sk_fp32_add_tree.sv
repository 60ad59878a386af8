// FP32 balanced adder tree

module sk_fp32_add_tree
  import sk_arith_pkg::*;
#(
    parameter  int INPUTS  = 16,
    localparam int LEVELS  = $clog2(INPUTS),
    // Read by users and by the bound checker
    /* verilator lint_off UNUSEDPARAM */
    localparam int LATENCY = 2 * LEVELS
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  fp32_t [INPUTS-1:0] in_data,
    output logic               out_valid,
    output fp32_t              out_result
);

  if ((INPUTS < 2) || ((INPUTS & (INPUTS - 1)) != 0)) begin : gen_bad_inputs
    $error("sk_fp32_add_tree: INPUTS must be a power of two of at least 2");
  end

  logic [LEVELS:0] level_valid;

  assign level_valid[0] = in_valid;

  // Pair lanes 2i and 2i+1 at every level
  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    localparam int NODES = INPUTS >> (level + 1);

    fp32_t [2*NODES-1:0] operands;
    fp32_t [  NODES-1:0] sums;
    // Every adder of a level carries the same valid, only node 0 is read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [  NODES-1:0] node_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : gen_first
      assign operands = in_data;
    end else begin : gen_next
      assign operands = gen_level[level-1].sums;
    end

    for (genvar node = 0; node < NODES; node++) begin : gen_node
      sk_fp32_add u_add (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(level_valid[level]),
          .in_a(operands[2*node]),
          .in_b(operands[2*node+1]),
          .out_valid(node_valid[node]),
          .out_result(sums[node])
      );
    end

    assign level_valid[level+1] = node_valid[0];
  end

  assign out_valid  = level_valid[LEVELS];
  assign out_result = gen_level[LEVELS-1].sums[0];

endmodule
