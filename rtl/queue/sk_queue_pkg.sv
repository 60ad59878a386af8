// Queue manager internal types

package sk_queue_pkg;
  import sk_pkg::*;

  localparam int KEY_W = SEQ_W + LAYER_W + HEAD_W;
  localparam int EVENT_SOURCES = 6;

  // Descriptors each ring reads ahead of HEAD: in flight, waiting and the checked head
  localparam int DESC_AHEAD = 3;

  // Job classes after validation
  typedef enum logic [1:0] {
    KIND_ATTENTION = 2'd0,
    KIND_COMMAND = 2'd1,
    KIND_INVALIDATE = 2'd2,
    KIND_REJECT = 2'd3
  } sk_job_kind_e;

  // Checked ring head offered for dispatch
  typedef struct packed {
    sk_job_kind_e            kind;
    sk_status_e              status;
    logic                    abort_mark;
    logic [RING_INDEX_W-1:0] index;
    logic [ROWS_W-1:0]       rows;
    sk_slot_t                slot;
    sk_desc_t                desc;
  } sk_queue_head_t;

  // Job-table entry written at dispatch
  typedef struct packed {
    sk_job_kind_e            kind;
    sk_status_e              status;
    logic                    abort_mark;
    logic [QUEUE_W-1:0]      queue_number;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [TAG_W-1:0]        tag;
    logic [KEY_W-1:0]        key;
    logic                    append;
    logic [CTX_W-1:0]        ctx;
  } sk_queue_alloc_t;

  // Completion record fields kept per entry
  typedef struct packed {
    logic [QUEUE_W-1:0]      queue_number;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [TAG_W-1:0]        tag;
    sk_status_e              status;
    logic [63:0]             masked_rows;
    sk_format_e              result_format;
    logic [LINES_W-1:0]      k_lines;
    logic [LINES_W-1:0]      v_lines;
    logic [31:0]             cycles;
  } sk_queue_result_t;

endpackage
