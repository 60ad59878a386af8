// Translation look-ahead with flat ports for the mutant proof

module xlat_loop_top
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [      CONTEXTS-1:0] present,
    input  logic           [       ORDER_W-1:0] order           [    CONTEXTS],
    input  logic           [      CONTEXTS-1:0] gen,
    input  logic           [      CONTEXTS-1:0] dead,
    input  sk_fetch_job_t                       job             [    CONTEXTS],
    input  logic           [         PORTS-1:0] use_valid,
    input  logic           [  XLAT_INDEX_W-1:0] use_index       [       PORTS],
    input  logic           [         PORTS-1:0] finish_valid,
    input  logic           [  XLAT_INDEX_W-1:0] finish_index    [       PORTS],
    input  logic           [  TRANSLATIONS-1:0] outstanding     [       PORTS][TAKES],
    output sk_fetch_slot_t                      slot            [TRANSLATIONS],
    output sk_bte_t                             entry           [TRANSLATIONS],
    output logic           [  TRANSLATIONS-1:0] usable,
    output logic           [  TRANSLATIONS-1:0] take,
    output logic           [  TRANSLATIONS-1:0] alive,
    output logic           [XLAT_POINTER_W-1:0] tail,
    output logic                                xlat_fail,
    output logic           [         CTX_W-1:0] xlat_fail_ctx,
    output sk_status_e                          xlat_fail_status,
    // Translation client
    output logic                                req_valid,
    output logic           [         SEQ_W-1:0] req_seq,
    output logic           [       LAYER_W-1:0] req_layer,
    output logic           [        HEAD_W-1:0] req_kv_head,
    output logic           [       BLOCK_W-1:0] req_block,
    output logic           [        ADDR_W-1:0] req_bt_addr,
    input  logic                                req_ready,
    input  logic                                rsp_valid,
    input  sk_bte_t                             rsp_entry,
    input  logic           [       EPOCH_W-1:0] rsp_epoch,
    input  logic                                rsp_invalid,
    input  logic                                rsp_bus_error,
    output logic                                release_valid,
    output logic           [       EPOCH_W-1:0] release_epoch,
    input  logic           [       EPOCH_W-1:0] epoch
);

  sk_xlat_if xlat ();

  assign req_valid = xlat.req_valid;
  assign req_seq = xlat.req_seq;
  assign req_layer = xlat.req_layer;
  assign req_kv_head = xlat.req_kv_head;
  assign req_block = xlat.req_block;
  assign req_bt_addr = xlat.req_bt_addr;
  assign xlat.req_ready = req_ready;
  assign xlat.rsp_valid = rsp_valid;
  assign xlat.rsp_entry = rsp_entry;
  assign xlat.rsp_epoch = rsp_epoch;
  assign xlat.rsp_invalid = rsp_invalid;
  assign xlat.rsp_bus_error = rsp_bus_error;
  assign release_valid = xlat.release_valid;
  assign release_epoch = xlat.release_epoch;
  assign xlat.epoch = epoch;

  sk_kv_fetch_xlat u_xlat (.*);

endmodule
