// Scaled and masked scores, one token of a row group per beat

interface sk_score_if
  import sk_pkg::*;
#(
    parameter int ROWS_PAR = 8
);

  localparam int GROUP_W = $clog2(MAX_ROWS / ROWS_PAR) > 0 ? $clog2(MAX_ROWS / ROWS_PAR) : 1;

  logic                       valid;
  logic [          CTX_W-1:0] ctx;
  logic [        GROUP_W-1:0] group;
  logic [   TILE_TOKEN_W-1:0] token;
  logic [ROWS_PAR*FP32_W-1:0] score;
  logic                       job_end;
  logic                       tile_start;
  logic                       tile_release;

  modport source(
      output valid,
      output ctx,
      output group,
      output token,
      output score,
      output job_end,
      output tile_start,
      input tile_release
  );

  modport sink(
      input valid,
      input ctx,
      input group,
      input token,
      input score,
      input job_end,
      input tile_start,
      output tile_release
  );

endinterface
