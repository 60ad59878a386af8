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
    // Accumulator read for the drain, one cycle latency
    input  logic                       drain_read,
    input  logic [   TILE_TOKEN_W-1:0] drain_token,
    output logic [ROWS_PAR*FP32_W-1:0] drain_data,
    // Pipeline taps for the checker
    output logic                       sum_valid,
    output logic                       acc_write
);

  localparam int KReadLatency = 1;
  localparam int KCopyLatency = 1;
  localparam int MulLatency = 1;
  localparam int TreeInputs = SLICE_DIMS;
  localparam int SumAt = KReadLatency + KCopyLatency + MulLatency + 2 * $clog2(TreeInputs);
  localparam int AddLatency = 2;
  localparam fp32_t NegativeZero = 32'h8000_0000;

  typedef struct packed {
    logic [TILE_TOKEN_W-1:0] token;
    logic                    first;
  } tag_t;

  logic [DATA_W-1:0] q_active[ROWS_PAR];
  logic [ROWS_PAR-1:0] q_load_row;
  logic [ROWS_PAR-1:0] k_row_valid;
  logic tree_valid[ROWS_PAR];
  fp32_t slice_sum[ROWS_PAR];
  tag_t issue_tag;
  tag_t read_tag;
  logic read_tag_valid;
  logic [TILE_TOKEN_W-1:0] write_token;
  // The write tag rides beside the accumulator valids, which are the ones read
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acc_valid[ROWS_PAR];
  fp32_t acc_sum[ROWS_PAR];
  logic [ROWS_PAR-1:0] k_valid;

  // Align the issue with the K read
  // Every row keeps its own valids, and each drives the enables of one row.
  // Each copy is a register of its own with keep, because Yosys merges equal
  // bits that share one register cell even when that cell carries keep.
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_valid
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        k_valid[row] <= 1'b0;
        k_row_valid[row] <= 1'b0;
        q_load_row[row] <= 1'b0;
      end else begin
        k_valid[row] <= issue_valid;
        k_row_valid[row] <= k_valid[row];
        q_load_row[row] <= q_load;
      end
    end
  end

  // Copy Q into each row
  // The Q load follows one cycle after the take, which is safe because the
  // loader refills the shadow no earlier than four cycles later.
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_copy
    always_ff @(posedge clk) begin
      if (q_load_row[row]) begin
        q_active[row] <= q_shadow[row];
      end
    end
  end

  assign issue_tag = '{token: issue_token, first: issue_first};

  // Carry token and first-slice flag to the accumulator read
  sk_delay #(
      .WIDTH ($bits(tag_t)),
      .STAGES(SumAt - 2)
  ) u_read_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_data  (issue_tag),
      .out_valid(read_tag_valid),
      .out_data (read_tag)
  );

  // Multiply and sum each row's slice
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_row
    logic  [    DATA_W-1:0] k_row;
    fp32_t [TreeInputs-1:0] products;
    // Every product carries the same valid, and lane 0 drives the tree
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [TreeInputs-1:0] lane_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // Copy K into the row
    // K is registered once per row, so the RAM output drives ROWS_PAR loads
    // instead of ROWS_PAR x 32 multipliers. The copy is a plain register with
    // keep, because Yosys merges equal flops and drops keep from a register
    // array that it reads as a memory.
    (* keep *)
    always_ff @(posedge clk) begin
      if (k_valid[row]) begin
        k_row <= k_data;
      end
    end

    for (genvar lane = 0; lane < TreeInputs; lane++) begin : g_lane
      sk_bf16_mul u_mul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (k_row_valid[row]),
          .in_a      (bf16_t'(q_active[row][lane*BF16_W+:BF16_W])),
          .in_b      (bf16_t'(k_row[lane*BF16_W+:BF16_W])),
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

    // Read the old sum a cycle ahead of the add
    // Each row registers its own copy of the token, and the read lands in a
    // register, so the 16-way select stays out of the adder stage. The same
    // token is written again no earlier than 16 cycles after this read. The
    // keep attributes stop Yosys from merging the copies of the rows.
    logic acc_read_valid;
    logic [TILE_TOKEN_W-1:0] acc_token;
    logic acc_first;
    fp32_t acc_old;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        acc_read_valid <= 1'b0;
      end else begin
        acc_read_valid <= read_tag_valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (read_tag_valid) begin
        acc_token <= read_tag.token;
        acc_first <= read_tag.first;
      end
    end

    // Start each token from -0 at slice 0
    // Adding -0 returns the slice sum exactly, -0 included.
    always_ff @(posedge clk) begin
      if (acc_read_valid) begin
        acc_old <= acc_first ? NegativeZero : acc_store[acc_token];
      end
    end

    // Register the drain read
    always_ff @(posedge clk) begin
      if (drain_read) begin
        drain_data[row*FP32_W+:FP32_W] <= acc_store[drain_token];
      end
    end

    // Accumulate the slice sums
    sk_fp32_add u_acc_add (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (tree_valid[row]),
        .in_a      (acc_old),
        .in_b      (slice_sum[row]),
        .out_valid (acc_valid[row]),
        .out_result(acc_sum[row])
    );
  end

  // Delay the token to the accumulator write
  sk_delay #(
      .WIDTH (TILE_TOKEN_W),
      .STAGES(2 + AddLatency)
  ) u_write_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_tag_valid),
      .in_data  (read_tag.token),
      .out_valid(write_tag_valid),
      .out_data (write_token)
  );

  assign sum_valid = tree_valid[0];
  assign acc_write = acc_valid[0];

endmodule
