// Query read port

interface sk_qrd_if;
  import sk_pkg::*;

  logic               rd_enable;
  logic [  CTX_W-1:0] rd_ctx;
  logic [  ROW_W-1:0] rd_row;
  logic [SLICE_W-1:0] rd_slice;
  logic [ DATA_W-1:0] rd_data;

  modport reader(output rd_enable, output rd_ctx, output rd_row, output rd_slice, input rd_data);

  modport store(input rd_enable, input rd_ctx, input rd_row, input rd_slice, output rd_data);

endinterface
