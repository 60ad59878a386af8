// Invalidation command

interface sk_inval_if;
  import sk_pkg::*;

  logic             req_valid;
  logic             req_ready;
  logic             req_all;
  logic [SEQ_W-1:0] req_seq;
  logic [JOB_W-1:0] req_job;
  logic             done_valid;
  logic [JOB_W-1:0] done_job;

  modport source(
      output req_valid,
      output req_all,
      output req_seq,
      output req_job,
      input req_ready,
      input done_valid,
      input done_job
  );

  modport sink(
      input req_valid,
      input req_all,
      input req_seq,
      input req_job,
      output req_ready,
      output done_valid,
      output done_job
  );

endinterface
