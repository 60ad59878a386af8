// Translation lookup and release

interface sk_xlat_if;
  import sk_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic    [  SEQ_W-1:0] req_seq;
  logic    [LAYER_W-1:0] req_layer;
  logic    [ HEAD_W-1:0] req_kv_head;
  logic    [BLOCK_W-1:0] req_block;
  logic    [ ADDR_W-1:0] req_bt_addr;
  logic                  rsp_valid;
  sk_bte_t               rsp_entry;
  logic    [EPOCH_W-1:0] rsp_epoch;
  logic                  rsp_invalid;
  logic                  rsp_bus_error;
  logic                  release_valid;
  logic    [EPOCH_W-1:0] release_epoch;
  logic    [EPOCH_W-1:0] epoch;

  modport client(
      output req_valid,
      output req_seq,
      output req_layer,
      output req_kv_head,
      output req_block,
      output req_bt_addr,
      input req_ready,
      input rsp_valid,
      input rsp_entry,
      input rsp_epoch,
      input rsp_invalid,
      input rsp_bus_error,
      output release_valid,
      output release_epoch,
      input epoch
  );

  modport server(
      input req_valid,
      input req_seq,
      input req_layer,
      input req_kv_head,
      input req_block,
      input req_bt_addr,
      output req_ready,
      output rsp_valid,
      output rsp_entry,
      output rsp_epoch,
      output rsp_invalid,
      output rsp_bus_error,
      input release_valid,
      input release_epoch,
      output epoch
  );

endinterface
