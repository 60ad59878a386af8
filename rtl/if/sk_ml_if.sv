// Running max and sum port

interface sk_ml_if;
  import sk_pkg::*;

  logic              rd_enable;
  logic [ CTX_W-1:0] rd_ctx;
  logic [ ROW_W-1:0] rd_row;
  logic [FP32_W-1:0] rd_m;
  logic [FP32_W-1:0] rd_l;
  logic              rd_contributed;
  logic              wr_enable;
  logic [ CTX_W-1:0] wr_ctx;
  logic [ ROW_W-1:0] wr_row;
  logic [FP32_W-1:0] wr_m;
  logic [FP32_W-1:0] wr_l;
  logic              wr_contributed;

  modport user(
      output rd_enable,
      output rd_ctx,
      output rd_row,
      input rd_m,
      input rd_l,
      input rd_contributed,
      output wr_enable,
      output wr_ctx,
      output wr_row,
      output wr_m,
      output wr_l,
      output wr_contributed
  );

  modport store(
      input rd_enable,
      input rd_ctx,
      input rd_row,
      output rd_m,
      output rd_l,
      output rd_contributed,
      input wr_enable,
      input wr_ctx,
      input wr_row,
      input wr_m,
      input wr_l,
      input wr_contributed
  );


  modport reader(
      output rd_enable,
      output rd_ctx,
      output rd_row,
      input rd_m,
      input rd_l,
      input rd_contributed
  );

endinterface
