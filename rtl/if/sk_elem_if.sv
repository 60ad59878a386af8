// Decoded elements, one token slice per beat

interface sk_elem_if;
  import sk_pkg::*;

  logic                      valid;
  logic                      ready;
  logic         [DATA_W-1:0] data;
  sk_elem_tag_t              tag;
  logic                      job_end;

  modport source(output valid, output data, output tag, output job_end, input ready);

  modport sink(input valid, input data, input tag, input job_end, output ready);

endinterface
