// Context state broadcast

interface sk_ctx_if;
  import sk_pkg::*;

  sk_ctx_t                ctx           [CONTEXTS];
  logic                   release_valid;
  logic    [   CTX_W-1:0] release_ctx;
  logic    [CONTEXTS-1:0] append_busy;
  logic    [    JOBS-1:0] job_kill;

  modport store(
      output ctx,
      input release_valid,
      input release_ctx,
      input append_busy,
      output job_kill
  );

  modport user(input ctx);

  modport finalize(input ctx, output release_valid, output release_ctx, input job_kill);

  modport append(input ctx, output append_busy);

endinterface
