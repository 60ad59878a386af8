// Forward buffer read port

interface sk_fwd_if;
  import sk_pkg::*;

  logic                    rd_enable;
  logic [       CTX_W-1:0] rd_ctx;
  logic [TILE_TOKEN_W-1:0] rd_row;
  logic [     SLICE_W-1:0] rd_slice;
  logic [      DATA_W-1:0] rd_data;
  logic [    CONTEXTS-1:0] ready;

  modport reader(
      output rd_enable,
      output rd_ctx,
      output rd_row,
      output rd_slice,
      input rd_data,
      input ready
  );

  modport buffer(
      input rd_enable,
      input rd_ctx,
      input rd_row,
      input rd_slice,
      output rd_data,
      output ready
  );

endinterface
