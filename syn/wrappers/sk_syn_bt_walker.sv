// Block-table walker synthesis wrapper

module sk_syn_bt_walker
  import sk_pkg::*;
#(
    parameter int BTC_ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    // Fetch translations
    input logic xlat_fetch_req_valid,
    input logic [SEQ_W-1:0] xlat_fetch_req_seq,
    input logic [LAYER_W-1:0] xlat_fetch_req_layer,
    input logic [HEAD_W-1:0] xlat_fetch_req_kv_head,
    input logic [BLOCK_W-1:0] xlat_fetch_req_block,
    input logic [ADDR_W-1:0] xlat_fetch_req_bt_addr,
    output logic xlat_fetch_req_ready,
    output logic xlat_fetch_rsp_valid,
    output sk_bte_t xlat_fetch_rsp_entry,
    output logic [EPOCH_W-1:0] xlat_fetch_rsp_epoch,
    output logic xlat_fetch_rsp_invalid,
    output logic xlat_fetch_rsp_bus_error,
    input logic xlat_fetch_release_valid,
    input logic [EPOCH_W-1:0] xlat_fetch_release_epoch,
    output logic [EPOCH_W-1:0] xlat_fetch_epoch,

    // Append translations
    input logic xlat_append_req_valid,
    input logic [SEQ_W-1:0] xlat_append_req_seq,
    input logic [LAYER_W-1:0] xlat_append_req_layer,
    input logic [HEAD_W-1:0] xlat_append_req_kv_head,
    input logic [BLOCK_W-1:0] xlat_append_req_block,
    input logic [ADDR_W-1:0] xlat_append_req_bt_addr,
    output logic xlat_append_req_ready,
    output logic xlat_append_rsp_valid,
    output sk_bte_t xlat_append_rsp_entry,
    output logic [EPOCH_W-1:0] xlat_append_rsp_epoch,
    output logic xlat_append_rsp_invalid,
    output logic xlat_append_rsp_bus_error,
    input logic xlat_append_release_valid,
    input logic [EPOCH_W-1:0] xlat_append_release_epoch,
    output logic [EPOCH_W-1:0] xlat_append_epoch,

    // Invalidation
    input logic inval_req_valid,
    input logic inval_req_all,
    input logic [SEQ_W-1:0] inval_req_seq,
    input logic [JOB_W-1:0] inval_req_job,
    output logic inval_req_ready,
    output logic inval_done_valid,
    output logic [JOB_W-1:0] inval_done_job,

    // Block-table line reads
    output logic line_rd_req_valid,
    output logic [ADDR_W-1:0] line_rd_req_addr,
    output logic [BEATS_W-1:0] line_rd_req_beats,
    output logic [CTX_W-1:0] line_rd_req_ctx,
    output logic [CONTEXTS-1:0] line_rd_req_cancel,
    input logic line_rd_req_ready,
    input logic line_rd_rsp_valid,
    output logic line_rd_rsp_ready,
    input logic [DATA_W-1:0] line_rd_rsp_data,
    input logic line_rd_rsp_last,
    input logic line_rd_rsp_error,
    input logic line_rd_rsp_drop,

    // Status and counters
    output logic stat_btc_hit,
    output logic stat_btc_miss,
    output logic stat_fence_done,
    output logic [31:0] stat_fence_cycles
);

  // Unit interfaces
  sk_xlat_if xlat_fetch_if ();
  sk_xlat_if xlat_append_if ();
  sk_inval_if inval_if ();
  sk_rd_if line_rd_if ();
  sk_stat_if stat_if ();

  // Connect fetch translations
  assign xlat_fetch_if.req_valid = xlat_fetch_req_valid;
  assign xlat_fetch_if.req_seq = xlat_fetch_req_seq;
  assign xlat_fetch_if.req_layer = xlat_fetch_req_layer;
  assign xlat_fetch_if.req_kv_head = xlat_fetch_req_kv_head;
  assign xlat_fetch_if.req_block = xlat_fetch_req_block;
  assign xlat_fetch_if.req_bt_addr = xlat_fetch_req_bt_addr;
  assign xlat_fetch_req_ready = xlat_fetch_if.req_ready;
  assign xlat_fetch_rsp_valid = xlat_fetch_if.rsp_valid;
  assign xlat_fetch_rsp_entry = xlat_fetch_if.rsp_entry;
  assign xlat_fetch_rsp_epoch = xlat_fetch_if.rsp_epoch;
  assign xlat_fetch_rsp_invalid = xlat_fetch_if.rsp_invalid;
  assign xlat_fetch_rsp_bus_error = xlat_fetch_if.rsp_bus_error;
  assign xlat_fetch_if.release_valid = xlat_fetch_release_valid;
  assign xlat_fetch_if.release_epoch = xlat_fetch_release_epoch;
  assign xlat_fetch_epoch = xlat_fetch_if.epoch;

  // Connect append translations
  assign xlat_append_if.req_valid = xlat_append_req_valid;
  assign xlat_append_if.req_seq = xlat_append_req_seq;
  assign xlat_append_if.req_layer = xlat_append_req_layer;
  assign xlat_append_if.req_kv_head = xlat_append_req_kv_head;
  assign xlat_append_if.req_block = xlat_append_req_block;
  assign xlat_append_if.req_bt_addr = xlat_append_req_bt_addr;
  assign xlat_append_req_ready = xlat_append_if.req_ready;
  assign xlat_append_rsp_valid = xlat_append_if.rsp_valid;
  assign xlat_append_rsp_entry = xlat_append_if.rsp_entry;
  assign xlat_append_rsp_epoch = xlat_append_if.rsp_epoch;
  assign xlat_append_rsp_invalid = xlat_append_if.rsp_invalid;
  assign xlat_append_rsp_bus_error = xlat_append_if.rsp_bus_error;
  assign xlat_append_if.release_valid = xlat_append_release_valid;
  assign xlat_append_if.release_epoch = xlat_append_release_epoch;
  assign xlat_append_epoch = xlat_append_if.epoch;

  // Connect invalidation
  assign inval_if.req_valid = inval_req_valid;
  assign inval_if.req_all = inval_req_all;
  assign inval_if.req_seq = inval_req_seq;
  assign inval_if.req_job = inval_req_job;
  assign inval_req_ready = inval_if.req_ready;
  assign inval_done_valid = inval_if.done_valid;
  assign inval_done_job = inval_if.done_job;

  // Connect block-table line reads
  assign line_rd_req_valid = line_rd_if.req_valid;
  assign line_rd_req_addr = line_rd_if.req_addr;
  assign line_rd_req_beats = line_rd_if.req_beats;
  assign line_rd_req_ctx = line_rd_if.req_ctx;
  assign line_rd_req_cancel = line_rd_if.req_cancel;
  assign line_rd_if.req_ready = line_rd_req_ready;
  assign line_rd_if.rsp_valid = line_rd_rsp_valid;
  assign line_rd_rsp_ready = line_rd_if.rsp_ready;
  assign line_rd_if.rsp_data = line_rd_rsp_data;
  assign line_rd_if.rsp_last = line_rd_rsp_last;
  assign line_rd_if.rsp_error = line_rd_rsp_error;
  assign line_rd_if.rsp_drop = line_rd_rsp_drop;

  // Connect status and counters
  assign stat_btc_hit = stat_if.btc_hit;
  assign stat_btc_miss = stat_if.btc_miss;
  assign stat_fence_done = stat_if.fence_done;
  assign stat_fence_cycles = stat_if.fence_cycles;

  // Instantiate the unit
  sk_bt_walker #(
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_bt_walker (
      .clk(clk),
      .rst_n(rst_n),
      .xlat_fetch(xlat_fetch_if.server),
      .xlat_append(xlat_append_if.server),
      .inval(inval_if.sink),
      .line_rd(line_rd_if.client),
      .stat(stat_if.walker)
  );

endmodule
