// Block-table walker testbench top

module sk_bt_walker_tb
  import sk_pkg::*;
#(
    parameter int BTC_ENTRIES = 256
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               fetch_req_valid,
    output logic               fetch_req_ready,
    input  logic [  SEQ_W-1:0] fetch_req_seq,
    input  logic [LAYER_W-1:0] fetch_req_layer,
    input  logic [ HEAD_W-1:0] fetch_req_kv_head,
    input  logic [BLOCK_W-1:0] fetch_req_block,
    input  logic [ ADDR_W-1:0] fetch_req_bt_addr,
    output logic               fetch_rsp_valid,
    output logic [  BTE_W-1:0] fetch_rsp_entry,
    output logic [EPOCH_W-1:0] fetch_rsp_epoch,
    output logic               fetch_rsp_invalid,
    output logic               fetch_rsp_bus_error,
    input  logic               fetch_release_valid,
    input  logic [EPOCH_W-1:0] fetch_release_epoch,
    output logic [EPOCH_W-1:0] fetch_epoch,
    input  logic               append_req_valid,
    output logic               append_req_ready,
    input  logic [  SEQ_W-1:0] append_req_seq,
    input  logic [LAYER_W-1:0] append_req_layer,
    input  logic [ HEAD_W-1:0] append_req_kv_head,
    input  logic [BLOCK_W-1:0] append_req_block,
    input  logic [ ADDR_W-1:0] append_req_bt_addr,
    output logic               append_rsp_valid,
    output logic [  BTE_W-1:0] append_rsp_entry,
    output logic [EPOCH_W-1:0] append_rsp_epoch,
    output logic               append_rsp_invalid,
    output logic               append_rsp_bus_error,
    input  logic               append_release_valid,
    input  logic [EPOCH_W-1:0] append_release_epoch,
    output logic [EPOCH_W-1:0] append_epoch,
    input  logic               inval_req_valid,
    output logic               inval_req_ready,
    input  logic               inval_req_all,
    input  logic [  SEQ_W-1:0] inval_req_seq,
    input  logic [  JOB_W-1:0] inval_req_job,
    output logic               inval_done_valid,
    output logic [  JOB_W-1:0] inval_done_job,
    output logic               line_req_valid,
    input  logic               line_req_ready,
    output logic [ ADDR_W-1:0] line_req_addr,
    output logic [BEATS_W-1:0] line_req_beats,
    input  logic               line_rsp_valid,
    output logic               line_rsp_ready,
    input  logic [ DATA_W-1:0] line_rsp_data,
    input  logic               line_rsp_last,
    input  logic               line_rsp_error,
    output logic               stat_btc_hit,
    output logic               stat_btc_miss,
    output logic               stat_fence_done,
    output logic [       31:0] stat_fence_cycles
);

  sk_xlat_if xlat_fetch ();
  sk_xlat_if xlat_append ();
  sk_inval_if inval ();
  sk_rd_if line_rd ();
  sk_stat_if stat ();

  // Fetch client
  assign xlat_fetch.req_valid = fetch_req_valid;
  assign fetch_req_ready = xlat_fetch.req_ready;
  assign xlat_fetch.req_seq = fetch_req_seq;
  assign xlat_fetch.req_layer = fetch_req_layer;
  assign xlat_fetch.req_kv_head = fetch_req_kv_head;
  assign xlat_fetch.req_block = fetch_req_block;
  assign xlat_fetch.req_bt_addr = fetch_req_bt_addr;
  assign fetch_rsp_valid = xlat_fetch.rsp_valid;
  assign fetch_rsp_entry = xlat_fetch.rsp_entry;
  assign fetch_rsp_epoch = xlat_fetch.rsp_epoch;
  assign fetch_rsp_invalid = xlat_fetch.rsp_invalid;
  assign fetch_rsp_bus_error = xlat_fetch.rsp_bus_error;
  assign xlat_fetch.release_valid = fetch_release_valid;
  assign xlat_fetch.release_epoch = fetch_release_epoch;
  assign fetch_epoch = xlat_fetch.epoch;

  // Append client
  assign xlat_append.req_valid = append_req_valid;
  assign append_req_ready = xlat_append.req_ready;
  assign xlat_append.req_seq = append_req_seq;
  assign xlat_append.req_layer = append_req_layer;
  assign xlat_append.req_kv_head = append_req_kv_head;
  assign xlat_append.req_block = append_req_block;
  assign xlat_append.req_bt_addr = append_req_bt_addr;
  assign append_rsp_valid = xlat_append.rsp_valid;
  assign append_rsp_entry = xlat_append.rsp_entry;
  assign append_rsp_epoch = xlat_append.rsp_epoch;
  assign append_rsp_invalid = xlat_append.rsp_invalid;
  assign append_rsp_bus_error = xlat_append.rsp_bus_error;
  assign xlat_append.release_valid = append_release_valid;
  assign xlat_append.release_epoch = append_release_epoch;
  assign append_epoch = xlat_append.epoch;

  // Invalidation
  assign inval.req_valid = inval_req_valid;
  assign inval_req_ready = inval.req_ready;
  assign inval.req_all = inval_req_all;
  assign inval.req_seq = inval_req_seq;
  assign inval.req_job = inval_req_job;
  assign inval_done_valid = inval.done_valid;
  assign inval_done_job = inval.done_job;

  // Line reads
  assign line_req_valid = line_rd.req_valid;
  assign line_rd.req_ready = line_req_ready;
  assign line_req_addr = line_rd.req_addr;
  assign line_req_beats = line_rd.req_beats;
  assign line_rd.rsp_valid = line_rsp_valid;
  assign line_rsp_ready = line_rd.rsp_ready;
  assign line_rd.rsp_data = line_rsp_data;
  assign line_rd.rsp_last = line_rsp_last;
  assign line_rd.rsp_error = line_rsp_error;
  assign line_rd.rsp_drop = 1'b0;

  // Counters
  assign stat_btc_hit = stat.btc_hit;
  assign stat_btc_miss = stat.btc_miss;
  assign stat_fence_done = stat.fence_done;
  assign stat_fence_cycles = stat.fence_cycles;

  sk_bt_walker #(
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .xlat_fetch (xlat_fetch.server),
      .xlat_append(xlat_append.server),
      .inval      (inval.sink),
      .line_rd    (line_rd.client),
      .stat       (stat.walker)
  );

endmodule
