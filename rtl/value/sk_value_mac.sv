// Value array products and O update

module sk_value_mac
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
  import sk_arith_pkg::bf16_t;
#(
    parameter  int ROWS_PAR     = 8,
    parameter  int ADDRESS_BITS = 10,
    localparam int WordWidth    = ROWS_PAR * 2 * FP32_W
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Issue of one dim pair
    input  logic                                   issue_valid,
    input  logic                                   issue_first,
    input  logic                                   issue_end,
    input  logic [                      CTX_W-1:0] issue_ctx,
    input  logic [               ADDRESS_BITS-1:0] issue_address,
    // V pair of all tokens, two cycles after the issue, one copy per row
    input  logic [                     DATA_W-1:0] v_data       [ROWS_PAR],
    // P group, valid from the issue's product stage
    input  logic [ROWS_PAR*TILE_TOKENS*FP32_W-1:0] active_p,
    input  logic [            ROWS_PAR*FP32_W-1:0] active_alpha,
    input  logic [                   ROWS_PAR-1:0] active_o_zero,
    input  logic [       ROWS_PAR*TILE_TOKENS-1:0] active_masked,
    // O read and write
    output logic                                   o_rd_enable,
    output logic [                      CTX_W-1:0] o_rd_ctx,
    output logic [               ADDRESS_BITS-1:0] o_rd_addr,
    input  logic [                  WordWidth-1:0] o_rd_data,
    output logic                                   o_wr_enable,
    output logic [                      CTX_W-1:0] o_wr_ctx,
    output logic [               ADDRESS_BITS-1:0] o_wr_addr,
    output logic [                  WordWidth-1:0] o_wr_data,
    // Job end after its last write
    output logic                                   end_valid,
    output logic [                      CTX_W-1:0] end_ctx
);

  localparam int VReadLatency = 2;
  localparam int ProductLatency = 1;
  localparam int TreeLatency = 2 * $clog2(TILE_TOKENS);
  localparam int OReadLatency = 2;
  localparam int MulLatency = 2;
  localparam int AddLatency = 2;
  localparam int SumAt = VReadLatency + ProductLatency + TreeLatency;
  localparam int ReadAt = SumAt - MulLatency - OReadLatency;
  localparam int WriteAt = SumAt + AddLatency + 1;

  // The store needs a read and a write of one cycle in different banks. Issues
  // keep address bit 0 equal to a cycle phase, so an odd distance from read to
  // write puts them in different banks.
  if ((WriteAt - ReadAt) % 2 == 0) begin : g_parity_check
    $error("sk_value_mac read to write distance must be odd");
  end

  typedef struct packed {
    logic                    first;
    logic                    job_end;
    logic [CTX_W-1:0]        ctx;
    logic [ADDRESS_BITS-1:0] address;
  } tag_t;

  tag_t issue_tag;
  tag_t stage_tag[1:WriteAt-1];
  logic [WriteAt-1:1] stage_valid;

  assign issue_tag = '{
          first: issue_first,
          job_end: issue_end,
          ctx: issue_ctx,
          address: issue_address
      };

  // Shift the tag through the stages, counted in cycles after the issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[WriteAt-2:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      stage_tag[1] <= issue_tag;
    end
    for (int stage = 2; stage < WriteAt; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // Register the product valid per row and dim
  // The valid is formed a stage early and copied once per tree, so that each
  // copy drives the 16 multipliers of one tree straight from a flop instead
  // of one gate driving every multiplier of the array. Each copy is a
  // register of its own with keep, because Yosys merges equal bits that share
  // one register cell.
  logic [ROWS_PAR-1:0][1:0] product_valid;
  logic product_next;

  assign product_next = stage_valid[VReadLatency-1] && !stage_tag[VReadLatency-1].job_end;

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_product_row
    for (genvar dim = 0; dim < 2; dim++) begin : g_product_dim
      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          product_valid[row][dim] <= 1'b0;
        end else begin
          product_valid[row][dim] <= product_next;
        end
      end
    end
  end

  // Multiply P and V
  // The product of a masked token is +0, so its V data never reaches a sum.
  fp32_t tile_sum[ROWS_PAR][2];
  // Every tree of the array shares one valid, taken from the tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROWS_PAR-1:0][1:0] sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_row
    for (genvar dim = 0; dim < 2; dim++) begin : g_dim
      fp32_t [TILE_TOKENS-1:0] products;
      // Every product carries the tag valid
      /* verilator lint_off UNUSEDSIGNAL */
      logic  [TILE_TOKENS-1:0] token_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      for (genvar token = 0; token < TILE_TOKENS; token++) begin : g_token
        fp32_t p_value;
        bf16_t v_value;

        assign p_value = fp32_t'(active_p[(row*TILE_TOKENS+token)*FP32_W+:FP32_W]);
        assign v_value = active_masked[row*TILE_TOKENS+token] ? '0 :
            bf16_t'(v_data[row][(token*2+dim)*BF16_W+:BF16_W]);

        sk_bf16_mul #(
            .A_WIDTH(FP32_W)
        ) u_mul (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (product_valid[row][dim]),
            .in_a      (p_value),
            .in_b      (v_value),
            .out_valid (token_valid[token]),
            .out_result(products[token])
        );
      end

      sk_fp32_add_tree #(
          .INPUTS(TILE_TOKENS)
      ) u_tree (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (token_valid[0]),
          .in_data   (products),
          .out_valid (sum_valid[row][dim]),
          .out_result(tile_sum[row][dim])
      );
    end
  end

  // Read the old O
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rd_enable <= 1'b0;
    end else begin
      o_rd_enable <= stage_valid[ReadAt-1] && !stage_tag[ReadAt-1].job_end;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[ReadAt-1]) begin
      o_rd_ctx  <= stage_tag[ReadAt-1].ctx;
      o_rd_addr <= stage_tag[ReadAt-1].address;
    end
  end

  // Load the rescale factors as the group's first word reaches each stage
  localparam int ScaleAt = ReadAt + OReadLatency;
  localparam int AddAt = ScaleAt + MulLatency;
  logic [ROWS_PAR*FP32_W-1:0] stage_alpha;
  logic [ROWS_PAR-1:0] stage_o_zero;

  always_ff @(posedge clk) begin
    if (stage_valid[ScaleAt-1] && stage_tag[ScaleAt-1].first) begin
      stage_alpha <= active_alpha;
    end
    if (stage_valid[AddAt-1] && stage_tag[AddAt-1].first) begin
      stage_o_zero <= active_o_zero;
    end
  end

  // Update O = (o_zero ? +0 : alpha * O) + tile sum
  fp32_t new_o[ROWS_PAR][2];
  // The tags carry the valids that are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROWS_PAR-1:0][1:0] scaled_valid;
  logic [ROWS_PAR-1:0][1:0] new_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_update
    for (genvar dim = 0; dim < 2; dim++) begin : g_dim
      fp32_t scaled;

      sk_fp32_mul u_scale (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (stage_valid[ScaleAt] && !stage_tag[ScaleAt].job_end),
          .in_a      (fp32_t'(stage_alpha[row*FP32_W+:FP32_W])),
          .in_b      (fp32_t'(o_rd_data[(row*2+dim)*FP32_W+:FP32_W])),
          .out_valid (scaled_valid[row][dim]),
          .out_result(scaled)
      );

      sk_fp32_add u_add (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (stage_valid[AddAt] && !stage_tag[AddAt].job_end),
          .in_a      (stage_o_zero[row] ? fp32_t'('0) : scaled),
          .in_b      (tile_sum[row][dim]),
          .out_valid (new_valid[row][dim]),
          .out_result(new_o[row][dim])
      );
    end
  end

  // Write the new O
  localparam int LastStage = WriteAt - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wr_enable <= 1'b0;
      end_valid   <= 1'b0;
    end else begin
      o_wr_enable <= stage_valid[LastStage] && !stage_tag[LastStage].job_end;
      end_valid   <= stage_valid[LastStage] && stage_tag[LastStage].job_end;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[LastStage]) begin
      o_wr_ctx  <= stage_tag[LastStage].ctx;
      o_wr_addr <= stage_tag[LastStage].address;
      end_ctx   <= stage_tag[LastStage].ctx;
      for (int row = 0; row < ROWS_PAR; row++) begin
        for (int dim = 0; dim < 2; dim++) begin
          o_wr_data[(row*2+dim)*FP32_W+:FP32_W] <= new_o[row][dim];
        end
      end
    end
  end

endmodule
