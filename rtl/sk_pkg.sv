// Samarkand-PAE shared definitions

package sk_pkg;

  // Bus widths
  localparam int ADDR_W = 64;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int LINE_SHIFT = 6;
  localparam int MAX_BURST_BEATS = 64;
  localparam int BEATS_W = 7;

  // AXI attributes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Read IDs per class
  localparam int KV_IDS = 14;
  localparam logic [AXI_ID_W-1:0] RD_ID_CONTROL = 4'd14;
  localparam logic [AXI_ID_W-1:0] RD_ID_COPY = 4'd15;

  // Write IDs per client
  localparam int WR_CLIENTS = 4;
  localparam logic [AXI_ID_W-1:0] WR_ID_OUTPUT = 4'd0;
  localparam logic [AXI_ID_W-1:0] WR_ID_COMPLETION = 4'd1;
  localparam logic [AXI_ID_W-1:0] WR_ID_APPEND = 4'd2;
  localparam logic [AXI_ID_W-1:0] WR_ID_COPY = 4'd3;

  // Element formats
  localparam int BF16_W = 16;
  localparam int FP32_W = 32;
  localparam int FP8_W = 8;
  localparam int ELEMS_PER_BEAT = DATA_W / BF16_W;
  localparam int SLICE_DIMS = 32;
  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FP32_NEG_INF = 32'hFF80_0000;
  localparam logic [FP32_W-1:0] FP32_LN2 = 32'h3F31_7218;

  // Job geometry
  localparam int CONTEXTS = 2;
  localparam int CTX_W = 1;
  localparam int MAX_ROWS = 64;
  localparam int ROW_W = 6;
  localparam int ROWS_W = 7;
  localparam int MAX_QTOK = 16;
  localparam int MAX_GROUP = 16;
  localparam int MAX_NEW_ROWS = 16;
  localparam int COUNT16_W = 5;
  localparam int TILE_TOKENS = 16;
  localparam int TILE_TOKEN_W = 4;
  localparam int TOKEN_W = 32;
  localparam int BLOCK_W = 28;
  localparam int SLICE_W = 3;
  localparam int DIM_W = 9;

  // Identifiers
  localparam int SEQ_W = 16;
  localparam int LAYER_W = 8;
  localparam int HEAD_W = 8;
  localparam int TAG_W = 16;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int GEN_W = 16;
  localparam int PAGE_W = 32;
  localparam int LINES_W = 12;
  localparam int QUEUES = 4;
  localparam int QUEUE_W = 2;
  localparam int RING_INDEX_W = 16;
  localparam int JOBS = 8;
  localparam int JOB_W = 3;
  localparam int EPOCH_W = 1;

  // Descriptor opcodes
  typedef enum logic [7:0] {
    OP_ATTENTION = 8'd1,
    OP_COPY = 8'd2,
    OP_COMPRESS = 8'd3,
    OP_INVAL_SEQ = 8'd4,
    OP_INVAL_ALL = 8'd5
  } sk_opcode_e;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_SUCCESS = 8'd0,
    ST_ABORTED = 8'd1,
    ST_STALE_SLOT = 8'd2,
    ST_BAD_DESC = 8'd3,
    ST_INVALID_XLAT = 8'd4,
    ST_FORMAT = 8'd5,
    ST_DECODE = 8'd6,
    ST_BUS = 8'd7,
    ST_RECORD_LOST = 8'd8
  } sk_status_e;

  // Page formats (block-table entry and slot)
  typedef enum logic [1:0] {
    FMT_BF16 = 2'd0,
    FMT_FP8  = 2'd1,
    FMT_COMP = 2'd2,
    FMT_RSVD = 2'd3
  } sk_format_e;

  // Slot size codes
  typedef enum logic [1:0] {
    HD_64   = 2'd0,
    HD_128  = 2'd1,
    HD_256  = 2'd2,
    HD_RSVD = 2'd3
  } sk_head_dim_e;

  typedef enum logic [1:0] {
    PG_16   = 2'd0,
    PG_32   = 2'd1,
    PG_64   = 2'd2,
    PG_RSVD = 2'd3
  } sk_page_e;

  // Descriptor as read from the ring (16 little-endian words)
  typedef struct packed {
    logic [63:0] new_addr;
    logic [63:0] bt_addr;
    logic [63:0] lse_addr;
    logic [63:0] out_addr;
    logic [63:0] q_addr;
    logic [31:0] qpos0;
    logic [31:0] token_end;
    logic [31:0] token_start;
    logic [2:0]  rsvd2b;
    logic [4:0]  new_rows;
    logic [2:0]  rsvd2a;
    logic [4:0]  qtok;
    logic [7:0]  kv_head;
    logic [7:0]  layer;
    logic [15:0] seq_id;
    logic [15:0] tag;
    logic [15:0] generation;
    logic [4:0]  rsvd0;
    logic [2:0]  slot;
    logic [7:0]  opcode;
  } sk_desc_t;

  // Copy and compress view of the same beat
  typedef struct packed {
    logic [319:0] rsvd5;
    logic [3:0]   rsvd4b;
    logic [11:0]  v_lines;
    logic [3:0]   rsvd4a;
    logic [11:0]  k_lines;
    logic [31:0]  dst_page;
    logic [31:0]  src_page;
    logic [31:0]  rsvd2;
    logic [15:0]  seq_id;
    logic [15:0]  tag;
    logic [15:0]  generation;
    logic [4:0]   rsvd0;
    logic [2:0]   slot;
    logic [7:0]   opcode;
  } sk_cmd_desc_t;

  // Block-table entry
  typedef struct packed {
    logic [LINES_W-1:0] v_lines;
    logic [LINES_W-1:0] k_lines;
    logic [PAGE_W-1:0]  page;
    logic [4:0]         rsvd;
    sk_format_e         format;
    logic               valid;
  } sk_bte_t;

  localparam int BTE_W = $bits(sk_bte_t);
  localparam int BTE_PER_LINE = DATA_W / BTE_W;

  // Completion record (32 bytes)
  typedef struct packed {
    logic [63:0]        rsvd7;
    logic [63:0]        masked_rows;
    logic [3:0]         rsvd3b;
    logic [LINES_W-1:0] v_lines;
    logic [LINES_W-1:0] k_lines;
    logic [1:0]         rsvd3a;
    sk_format_e         result_format;
    logic [31:0]        cycles;
    logic [15:0]        rsvd1;
    logic [15:0]        ring_index;
    logic [5:0]         rsvd0;
    logic [1:0]         queue_number;
    sk_status_e         status;
    logic [15:0]        tag;
  } sk_record_t;

  localparam int RECORD_BYTES = $bits(sk_record_t) / 8;

  // Active slot configuration
  typedef struct packed {
    sk_head_dim_e head_dim;
    logic [3:0]   group_m1;
    sk_page_e     page;
    logic         fp8;
    logic         causal;
    logic [31:0]  window;
    logic [31:0]  score_scale;
    logic [31:0]  k_scale;
    logic [31:0]  v_scale;
    logic [31:0]  k_inv_scale;
    logic [31:0]  v_inv_scale;
  } sk_slot_t;

  // Ring configuration from the register bank
  typedef struct packed {
    logic [ADDR_W-1:0]       base;
    logic [4:0]              size_log2;
    logic [RING_INDEX_W-1:0] tail;
    logic [7:0]              weight;
    logic                    pause;
  } sk_ring_cfg_t;

  typedef struct packed {
    logic [ADDR_W-1:0]       base;
    logic [4:0]              size_log2;
    logic [RING_INDEX_W-1:0] head;
  } sk_cring_cfg_t;

  // Attention job held by a context
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [TAG_W-1:0]   tag;
    logic [SEQ_W-1:0]   seq_id;
    logic [LAYER_W-1:0] layer;
    logic [HEAD_W-1:0]  kv_head;
    logic [TOKEN_W-1:0] token_start;
    logic [TOKEN_W-1:0] token_end;
    logic [TOKEN_W-1:0] qpos0;
    logic [4:0]         qtok;
    logic [ROWS_W-1:0]  rows;
    logic [4:0]         group;
    logic [4:0]         new_rows;
    logic [ADDR_W-1:0]  q_addr;
    logic [ADDR_W-1:0]  out_addr;
    logic [ADDR_W-1:0]  lse_addr;
    logic [ADDR_W-1:0]  bt_addr;
    logic [ADDR_W-1:0]  new_addr;
    sk_head_dim_e       head_dim;
    sk_page_e           page;
    logic               fp8;
    logic               causal;
    logic [31:0]        window;
    logic [31:0]        score_c;
    logic [31:0]        v_scale;
    logic [31:0]        k_inv_scale;
    logic [31:0]        v_inv_scale;
  } sk_job_t;

  // Context state broadcast by the store
  typedef struct packed {
    logic    valid;
    logic    q_ready;
    logic    kill;
    sk_job_t job;
  } sk_ctx_t;

  // Plane fetched for one logical block
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    sk_format_e         format;
    logic [BLOCK_W-1:0] block;
    logic [6:0]         token_lo;
    logic [6:0]         token_hi;
    logic [LINES_W-1:0] lines;
  } sk_plane_t;

  // Element beat from a decoder
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [TOKEN_W-1:0]      pos;
    logic [TILE_TOKEN_W-1:0] token;
    logic [SLICE_W-1:0]      slice;
    logic                    out_of_range;
  } sk_elem_tag_t;

  // Job events towards the completion writer
  typedef enum logic [2:0] {
    EV_ERROR = 3'd0,
    EV_FETCH_DONE = 3'd1,
    EV_APPEND_DONE = 3'd2,
    EV_OUTPUT_DONE = 3'd3,
    EV_COPY_DONE = 3'd4,
    EV_INVAL_DONE = 3'd5
  } sk_event_e;

  // Interrupt status bits
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_DRAINED_LSB = 4;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAMS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_KV_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_KV_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_SHIFT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_TAG = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SLOT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h100;
  localparam int RING_STRIDE = 32;
  localparam logic [4:0] RING_BASE_LO = 5'h00;
  localparam logic [4:0] RING_BASE_HI = 5'h04;
  localparam logic [4:0] RING_SIZE = 5'h08;
  localparam logic [4:0] RING_HEAD = 5'h0C;
  localparam logic [4:0] RING_TAIL = 5'h10;
  localparam logic [4:0] RING_WEIGHT = 5'h14;
  localparam logic [4:0] RING_CTRL = 5'h18;
  localparam logic [4:0] RING_STATUS = 5'h1C;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_BASE_LO = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_BASE_HI = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_SIZE = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_HEAD = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_TAIL = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_BASE = 12'h400;
  localparam int SLOT_STRIDE = 64;
  localparam logic [5:0] SLOT_CFG = 6'h00;
  localparam logic [5:0] SLOT_WINDOW = 6'h04;
  localparam logic [5:0] SLOT_SCORE_SCALE = 6'h08;
  localparam logic [5:0] SLOT_K_SCALE = 6'h0C;
  localparam logic [5:0] SLOT_V_SCALE = 6'h10;
  localparam logic [5:0] SLOT_K_INV_SCALE = 6'h14;
  localparam logic [5:0] SLOT_V_INV_SCALE = 6'h18;
  localparam logic [5:0] SLOT_COMMIT = 6'h1C;
  localparam logic [5:0] SLOT_GENERATION = 6'h20;
  localparam logic [31:0] BLOCK_ID = 32'h534B_5041;

  // Head dimension in elements
  function automatic int unsigned head_dim_elems(sk_head_dim_e code);
    case (code)
      HD_64:   return 64;
      HD_128:  return 128;
      default: return 256;
    endcase
  endfunction

  // Page size in tokens
  function automatic int unsigned page_tokens(sk_page_e code);
    case (code)
      PG_16:   return 16;
      PG_32:   return 32;
      default: return 64;
    endcase
  endfunction

endpackage
