// Context finished by the value array

interface sk_done_if;
  import sk_pkg::*;

  logic             valid;
  logic             ready;
  logic [CTX_W-1:0] ctx;

  modport source(output valid, output ctx, input ready);

  modport sink(input valid, input ctx, output ready);

endinterface
