// Plane beats from fetch to a decoder

interface sk_beat_if;
  import sk_pkg::*;

  logic                   valid;
  logic                   ready;
  logic      [DATA_W-1:0] data;
  sk_plane_t              plane;
  logic                   sop;
  logic                   eop;
  logic                   job_end;

  modport source(
      output valid,
      output data,
      output plane,
      output sop,
      output eop,
      output job_end,
      input ready
  );

  modport sink(
      input valid,
      input data,
      input plane,
      input sop,
      input eop,
      input job_end,
      output ready
  );

endinterface
