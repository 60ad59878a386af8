// Probability row from softmax to the value array

interface sk_prow_if;
  import sk_pkg::*;

  logic                          valid;
  logic                          ready;
  logic [             CTX_W-1:0] ctx;
  logic [             ROW_W-1:0] row;
  logic [TILE_TOKENS*FP32_W-1:0] p;
  logic [            FP32_W-1:0] alpha;
  logic                          o_zero;
  logic                          job_end;

  modport source(
      output valid,
      output ctx,
      output row,
      output p,
      output alpha,
      output o_zero,
      output job_end,
      input ready
  );

  modport sink(
      input valid,
      input ctx,
      input row,
      input p,
      input alpha,
      input o_zero,
      input job_end,
      output ready
  );

endinterface
