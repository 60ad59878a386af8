// Job event towards the completion writer

interface sk_event_if;
  import sk_pkg::*;

  logic                   valid;
  logic       [JOB_W-1:0] job;
  sk_event_e              kind;
  sk_status_e             status;
  logic       [     63:0] data;

  modport source(output valid, output job, output kind, output status, output data);

  modport sink(input valid, input job, input kind, input status, input data);

endinterface
