// Score array products and accumulators

module sk_score_mac
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
  import sk_arith_pkg::bf16_t;
#(
    parameter int ROWS_PAR = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Issue of one token slice
    input  logic                       issue_valid,
    input  logic [   TILE_TOKEN_W-1:0] issue_token,
    input  logic                       issue_first,
    input  logic                       q_load,
    input  logic [         DATA_W-1:0] q_shadow   [ROWS_PAR],
    // K slice, one cycle after the issue
    input  logic [         DATA_W-1:0] k_data,
    // Accumulator read for the drain
    input  logic [   TILE_TOKEN_W-1:0] drain_token,
    output logic [ROWS_PAR*FP32_W-1:0] drain_data,
    // Pipeline taps for the checker
    output logic                       sum_valid,
    output logic                       acc_write
);

  localparam int KReadLatency = 1;
  localparam int TreeInputs = SLICE_DIMS;
  localparam fp32_t NegativeZero = 32'h8000_0000;

  typedef struct packed {
    logic [TILE_TOKEN_W-1:0] token;
    logic                    first;
  } tag_t;

  logic [DATA_W-1:0] q_active[ROWS_PAR];
  logic tree_valid[ROWS_PAR];
  fp32_t slice_sum[ROWS_PAR];
  tag_t issue_tag;
  tag_t sum_tag;
  logic [TILE_TOKEN_W-1:0] write_token;
  // The tags ride beside the arithmetic valids, which are the ones read
  /* verilator lint_off UNUSEDSIGNAL */
  logic sum_tag_valid;
  logic write_tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acc_valid[ROWS_PAR];
  fp32_t acc_sum[ROWS_PAR];
  logic k_valid;

  // Hold Q for the slice
  // The load lands with the slice's first K read, so the product stage sees the
  // new rows exactly from the first token of the slice.
  always_ff @(posedge clk) begin
    if (q_load) begin
      q_active <= q_shadow;
    end
  end

  // Align the issue with the K read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_valid <= 1'b0;
    end else begin
      k_valid <= issue_valid;
    end
  end

  assign issue_tag = '{token: issue_token, first: issue_first};

  // Carry token and first-slice flag to the accumulator
  sk_delay #(
      .WIDTH ($bits(tag_t)),
      .STAGES(KReadLatency + 1 + 2 * $clog2(TreeInputs))
  ) u_sum_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_data  (issue_tag),
      .out_valid(sum_tag_valid),
      .out_data (sum_tag)
  );

  // Multiply and sum each row's slice
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_row
    fp32_t [TreeInputs-1:0] products;
    // Every product carries the same valid, and lane 0 drives the tree
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [TreeInputs-1:0] lane_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar lane = 0; lane < TreeInputs; lane++) begin : g_lane
      sk_bf16_mul u_mul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (k_valid),
          .in_a      (bf16_t'(q_active[row][lane*BF16_W+:BF16_W])),
          .in_b      (bf16_t'(k_data[lane*BF16_W+:BF16_W])),
          .out_valid (lane_valid[lane]),
          .out_result(products[lane])
      );
    end

    sk_fp32_add_tree #(
        .INPUTS(TreeInputs)
    ) u_tree (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (lane_valid[0]),
        .in_data   (products),
        .out_valid (tree_valid[row]),
        .out_result(slice_sum[row])
    );

    // Store accumulators per token
    fp32_t acc_store[TILE_TOKENS];

    always_ff @(posedge clk) begin
      if (acc_valid[row]) begin
        acc_store[write_token] <= acc_sum[row];
      end
    end

    assign drain_data[row*FP32_W+:FP32_W] = acc_store[drain_token];

    // Accumulate the slice sums
    // The first slice adds -0, which returns the slice sum exactly, -0 included.
    sk_fp32_add u_acc_add (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (tree_valid[row]),
        .in_a      (sum_tag.first ? NegativeZero : acc_store[sum_tag.token]),
        .in_b      (slice_sum[row]),
        .out_valid (acc_valid[row]),
        .out_result(acc_sum[row])
    );
  end

  // Delay the token to the accumulator write
  sk_delay #(
      .WIDTH (TILE_TOKEN_W),
      .STAGES(2)
  ) u_write_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tree_valid[0]),
      .in_data  (sum_tag.token),
      .out_valid(write_tag_valid),
      .out_data (write_token)
  );

  assign sum_valid = tree_valid[0];
  assign acc_write = acc_valid[0];

endmodule
