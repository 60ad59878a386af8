// Copy and compress command

interface sk_cmd_if;
  import sk_pkg::*;

  logic                       valid;
  logic                       ready;
  logic         [  JOB_W-1:0] job;
  logic                       compress;
  logic         [ PAGE_W-1:0] src_page;
  logic         [ PAGE_W-1:0] dst_page;
  logic         [LINES_W-1:0] k_lines;
  logic         [LINES_W-1:0] v_lines;
  sk_head_dim_e               head_dim;
  sk_page_e                   page;

  modport source(
      output valid,
      output job,
      output compress,
      output src_page,
      output dst_page,
      output k_lines,
      output v_lines,
      output head_dim,
      output page,
      input ready
  );

  modport sink(
      input valid,
      input job,
      input compress,
      input src_page,
      input dst_page,
      input k_lines,
      input v_lines,
      input head_dim,
      input page,
      output ready
  );

endinterface
