// Output accumulator read and write port

interface sk_orw_if
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256,
    parameter int ROWS_PAR = 8
);

  localparam int WORD_W = ROWS_PAR * 2 * FP32_W;
  localparam int ADDR_BITS = $clog2(MAX_ROWS / ROWS_PAR * MAX_HEAD_DIM / 2);

  logic                 rd_enable;
  logic [    CTX_W-1:0] rd_ctx;
  logic [ADDR_BITS-1:0] rd_addr;
  logic [   WORD_W-1:0] rd_data;
  logic                 wr_enable;
  logic [    CTX_W-1:0] wr_ctx;
  logic [ADDR_BITS-1:0] wr_addr;
  logic [   WORD_W-1:0] wr_data;

  modport user(
      output rd_enable,
      output rd_ctx,
      output rd_addr,
      input rd_data,
      output wr_enable,
      output wr_ctx,
      output wr_addr,
      output wr_data
  );

  modport reader(output rd_enable, output rd_ctx, output rd_addr, input rd_data);

  modport store(
      input rd_enable,
      input rd_ctx,
      input rd_addr,
      output rd_data,
      input wr_enable,
      input wr_ctx,
      input wr_addr,
      input wr_data
  );

endinterface
