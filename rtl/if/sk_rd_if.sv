// Read client channel

interface sk_rd_if;
  import sk_pkg::*;

  logic                req_valid;
  logic                req_ready;
  logic [  ADDR_W-1:0] req_addr;
  logic [ BEATS_W-1:0] req_beats;
  logic [   CTX_W-1:0] req_ctx;
  logic [CONTEXTS-1:0] req_cancel;
  logic                rsp_valid;
  logic                rsp_ready;
  logic [  DATA_W-1:0] rsp_data;
  logic                rsp_last;
  logic                rsp_error;
  logic                rsp_drop;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output req_ctx,
      output req_cancel,
      input req_ready,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_last,
      input rsp_error,
      input rsp_drop
  );

  modport server(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_ctx,
      input req_cancel,
      output req_ready,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_last,
      output rsp_error,
      output rsp_drop
  );

endinterface
