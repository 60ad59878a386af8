// FP8 quantization of new rows

module sk_append_copy_quant
  import sk_pkg::*;
#(
    parameter int TAG_WIDTH = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [   DATA_W-1:0] in_data,
    input  logic [   FP32_W-1:0] in_scale,
    input  logic [TAG_WIDTH-1:0] in_tag,
    output logic                 out_valid,
    output logic [   DATA_W-1:0] out_data,
    output logic [TAG_WIDTH-1:0] out_tag
);

  localparam int Latency = 3;

  // Only the bound checker reads the lane valids, to hold the latency to the cells.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ELEMS_PER_BEAT-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Quantize each element and read the stored code back as BF16
  for (genvar e = 0; e < ELEMS_PER_BEAT; e++) begin : g_lane
    logic              stage_valid;
    logic [BF16_W-1:0] stage_value;
    logic [FP32_W-1:0] stage_scale;
    logic [ FP8_W-1:0] code;

    // Register the inputs per lane
    // Each lane has its own copy of the valid and the scale, because the lane
    // cells are kept modules in the top-level netlist, and a net that enters
    // all 32 of them gets no buffer tree before placement. The keep attributes
    // stop Yosys from merging the equal copies.
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid <= 1'b0;
      end else begin
        stage_valid <= in_valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (in_valid) begin
        stage_value <= in_data[e*BF16_W+:BF16_W];
        stage_scale <= in_scale;
      end
    end

    sk_fp8_quant u_quant (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stage_valid),
        .in_value (stage_value),
        .in_scale (stage_scale),
        .out_valid(lane_valid[e]),
        .out_code (code)
    );

    sk_fp8_to_bf16 u_dequant (
        .in_code   (code),
        .out_result(out_data[e*BF16_W+:BF16_W])
    );
  end

  // Carry the tag alongside
  sk_delay #(
      .WIDTH (TAG_WIDTH),
      .STAGES(Latency)
  ) u_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_tag),
      .out_valid(out_valid),
      .out_data (out_tag)
  );

endmodule
