// Configuration slot registers

module sk_regs_slot
  import sk_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      select,
    input  logic                      write_enable,
    input  logic     [           5:0] offset,
    input  logic     [APB_DATA_W-1:0] write_data,
    input  logic     [           3:0] write_strobe,
    output logic                      hit,
    output logic     [APB_DATA_W-1:0] read_data,
    output sk_slot_t                  active,
    output logic     [     GEN_W-1:0] generation
);

  localparam logic [APB_DATA_W-1:0] CfgMask = 32'h0001_13F3;
  localparam logic [APB_DATA_W-1:0] CfgReset = 32'h0000_0001;

  logic     [APB_DATA_W-1:0] shadow_cfg;
  logic     [APB_DATA_W-1:0] shadow_window;
  logic     [APB_DATA_W-1:0] shadow_score_scale;
  logic     [APB_DATA_W-1:0] shadow_k_scale;
  logic     [APB_DATA_W-1:0] shadow_v_scale;
  logic     [APB_DATA_W-1:0] shadow_k_inv_scale;
  logic     [APB_DATA_W-1:0] shadow_v_inv_scale;
  logic     [APB_DATA_W-1:0] byte_mask;
  sk_slot_t                  shadow_slot;

  // Byte lanes of a write
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{write_strobe[lane]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value);
    return (old_value & ~byte_mask) | (write_data & byte_mask);
  endfunction

  // Shadow copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_cfg <= CfgReset;
      shadow_window <= '0;
      shadow_score_scale <= FP32_ONE;
      shadow_k_scale <= FP32_ONE;
      shadow_v_scale <= FP32_ONE;
      shadow_k_inv_scale <= FP32_ONE;
      shadow_v_inv_scale <= FP32_ONE;
    end else if (select && write_enable) begin
      case (offset)
        SLOT_CFG: shadow_cfg <= merge(shadow_cfg) & CfgMask;
        SLOT_WINDOW: shadow_window <= merge(shadow_window);
        SLOT_SCORE_SCALE: shadow_score_scale <= merge(shadow_score_scale);
        SLOT_K_SCALE: shadow_k_scale <= merge(shadow_k_scale);
        SLOT_V_SCALE: shadow_v_scale <= merge(shadow_v_scale);
        SLOT_K_INV_SCALE: shadow_k_inv_scale <= merge(shadow_k_inv_scale);
        SLOT_V_INV_SCALE: shadow_v_inv_scale <= merge(shadow_v_inv_scale);
        default: ;
      endcase
    end
  end

  // Unpack the shadow into slot fields
  always_comb begin
    shadow_slot.head_dim = sk_head_dim_e'(shadow_cfg[1:0]);
    shadow_slot.group_m1 = shadow_cfg[7:4];
    shadow_slot.page = sk_page_e'(shadow_cfg[9:8]);
    shadow_slot.fp8 = shadow_cfg[12];
    shadow_slot.causal = shadow_cfg[16];
    shadow_slot.window = shadow_window;
    shadow_slot.score_scale = shadow_score_scale;
    shadow_slot.k_scale = shadow_k_scale;
    shadow_slot.v_scale = shadow_v_scale;
    shadow_slot.k_inv_scale = shadow_k_inv_scale;
    shadow_slot.v_inv_scale = shadow_v_inv_scale;
  end

  // Commit shadow to active, active and generation change on one edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active.head_dim <= HD_128;
      active.group_m1 <= '0;
      active.page <= PG_16;
      active.fp8 <= 1'b0;
      active.causal <= 1'b0;
      active.window <= '0;
      active.score_scale <= FP32_ONE;
      active.k_scale <= FP32_ONE;
      active.v_scale <= FP32_ONE;
      active.k_inv_scale <= FP32_ONE;
      active.v_inv_scale <= FP32_ONE;
      generation <= '0;
    end else if (select && write_enable && offset == SLOT_COMMIT) begin
      active <= shadow_slot;
      generation <= generation + 1'b1;
    end
  end

  // Read back
  always_comb begin
    hit = 1'b1;
    read_data = '0;
    case (offset)
      SLOT_CFG: read_data = shadow_cfg;
      SLOT_WINDOW: read_data = shadow_window;
      SLOT_SCORE_SCALE: read_data = shadow_score_scale;
      SLOT_K_SCALE: read_data = shadow_k_scale;
      SLOT_V_SCALE: read_data = shadow_v_scale;
      SLOT_K_INV_SCALE: read_data = shadow_k_inv_scale;
      SLOT_V_INV_SCALE: read_data = shadow_v_inv_scale;
      SLOT_COMMIT: read_data = '0;
      SLOT_GENERATION: read_data = APB_DATA_W'(generation);
      default: hit = 1'b0;
    endcase
  end

endmodule
