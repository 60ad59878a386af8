// Block-table walker definitions

package sk_bt_walker_pkg;
  import sk_pkg::*;

  // Cache and walk geometry
  localparam int WAYS = 4;
  localparam int WAY_W = 2;
  localparam int WALKS = 4;
  localparam int WALK_W = 2;
  localparam int CLIENTS = 2;
  localparam int CLIENT_FETCH = 0;
  localparam int CLIENT_APPEND = 1;
  localparam int PENDING = 8;
  localparam int PENDING_W = 3;
  localparam int ENTRY_INDEX_W = 3;
  localparam int LINE_INDEX_W = BLOCK_W - ENTRY_INDEX_W;
  localparam int USE_COUNT_W = 8;

  // Tag part kept in RAM
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [HEAD_W-1:0]  kv_head;
    logic [BLOCK_W-1:0] block;
  } sk_btc_tag_t;

  // Translation kept in RAM
  typedef struct packed {
    logic [LINES_W-1:0] v_lines;
    logic [LINES_W-1:0] k_lines;
    logic [PAGE_W-1:0]  page;
    sk_format_e         format;
  } sk_btc_data_t;

  typedef struct packed {
    sk_btc_tag_t  tag;
    sk_btc_data_t data;
  } sk_btc_word_t;

  // Lookup as accepted from a client
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [LAYER_W-1:0] layer;
    logic [HEAD_W-1:0]  kv_head;
    logic [BLOCK_W-1:0] block;
    logic [ADDR_W-1:0]  bt_addr;
  } sk_lookup_t;

  // Block-table line being walked
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    logic [LAYER_W-1:0]      layer;
    logic [HEAD_W-1:0]       kv_head;
    logic [LINE_INDEX_W-1:0] line;
  } sk_walk_key_t;

  // Answer held for a client
  typedef struct packed {
    sk_bte_t            entry;
    logic [EPOCH_W-1:0] epoch;
    logic               invalid;
    logic               bus_error;
  } sk_xlat_answer_t;

  // Entry as answered to a client
  function automatic sk_bte_t bte_from_data(sk_btc_data_t data);
    sk_bte_t entry;
    entry.v_lines = data.v_lines;
    entry.k_lines = data.k_lines;
    entry.page = data.page;
    entry.rsvd = '0;
    entry.format = data.format;
    entry.valid = 1'b1;
    return entry;
  endfunction

endpackage
