// KV fetch definitions

package sk_kv_fetch_pkg;
  import sk_pkg::*;

  // Translation table
  localparam int TRANSLATIONS = 16;
  localparam int XLAT_INDEX_W = 4;
  localparam int XLAT_POINTER_W = XLAT_INDEX_W + 1;

  // A slot counts at most two translations, the current one and an old one whose bursts are
  // still returning. The walker flips again only after every old one is released.
  localparam int TAKES = 2;

  // Job order tags, enough for two contexts without aliasing
  localparam int ORDER_W = 2;

  // Plane geometry
  localparam int PLANE_BEATS_W = LINES_W;
  localparam int TOKEN_INDEX_W = 7;
  localparam int PORTS = 2;

  // Side read channels
  localparam int CONTROL_CLIENTS = 4;
  localparam int CONTROL_BEATS = 128;
  localparam int COPY_BEATS = 128;
  localparam int SIDE_REQUESTS = 8;

  // Job snapshot kept per context
  typedef struct packed {
    logic [JOB_W-1:0]         job;
    logic [SEQ_W-1:0]         seq;
    logic [LAYER_W-1:0]       layer;
    logic [HEAD_W-1:0]        kv_head;
    logic [ADDR_W-1:0]        bt_addr;
    logic [BLOCK_W-1:0]       first_block;
    logic [BLOCK_W-1:0]       last_block;
    logic [TOKEN_INDEX_W-1:0] first_token;
    logic [TOKEN_INDEX_W-1:0] last_token;
    logic                     empty;
    sk_head_dim_e             head_dim;
    sk_page_e                 page;
  } sk_fetch_job_t;

  // Block a translation slot stands for
  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic                     gen;
    logic [BLOCK_W-1:0]       block;
    logic                     last;
    logic [TOKEN_INDEX_W-1:0] token_lo;
    logic [TOKEN_INDEX_W-1:0] token_hi;
  } sk_fetch_slot_t;

  typedef enum logic [1:0] {
    XLAT_NEED,
    XLAT_ASKED,
    XLAT_READY,
    XLAT_FAILED
  } sk_xlat_state_e;

  // Burst or job end in drain order
  typedef struct packed {
    logic               job_end;
    logic               gen;
    logic               sop;
    logic               eop;
    logic [BEATS_W-1:0] beats;
    sk_plane_t          plane;
  } sk_rob_item_t;

endpackage
