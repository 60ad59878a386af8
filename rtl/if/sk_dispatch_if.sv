// Attention dispatch into a context

interface sk_dispatch_if;
  import sk_pkg::*;

  logic                   valid;
  logic                   ready;
  logic    [   CTX_W-1:0] ctx;
  sk_job_t                job;
  logic    [CONTEXTS-1:0] free;
  logic    [CONTEXTS-1:0] kill;
  logic    [    JOBS-1:0] job_kill;

  modport source(
      output valid,
      output ctx,
      output job,
      input ready,
      input free,
      output kill,
      output job_kill
  );

  modport sink(
      input valid,
      input ctx,
      input job,
      output ready,
      output free,
      input kill,
      input job_kill
  );

endinterface
