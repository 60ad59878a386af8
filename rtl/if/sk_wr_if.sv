// Write client channel

interface sk_wr_if;
  import sk_pkg::*;

  logic               aw_valid;
  logic               aw_ready;
  logic [ ADDR_W-1:0] aw_addr;
  logic [BEATS_W-1:0] aw_beats;
  logic               w_valid;
  logic               w_ready;
  logic [ DATA_W-1:0] w_data;
  logic [ STRB_W-1:0] w_strb;
  logic               w_last;
  logic               b_valid;
  logic               b_error;
  logic               aw_cancel;
  logic               aw_drop;
  logic               aw_offer;

  modport client(
      output aw_valid,
      output aw_addr,
      output aw_beats,
      input aw_ready,
      output w_valid,
      output w_data,
      output w_strb,
      output w_last,
      input w_ready,
      input b_valid,
      input b_error
  );

  modport server(
      input aw_valid,
      input aw_addr,
      input aw_beats,
      output aw_ready,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      output w_ready,
      output b_valid,
      output b_error
  );

  // A client that can withdraw the addresses still waiting in the arbiter
  // The arbiter reports each such address it offers on AW or drops, one cycle later.
  modport cancel_client(
      output aw_valid,
      output aw_addr,
      output aw_beats,
      output aw_cancel,
      input aw_ready,
      input aw_drop,
      input aw_offer,
      output w_valid,
      output w_data,
      output w_strb,
      output w_last,
      input w_ready,
      input b_valid,
      input b_error
  );

  modport cancel_server(
      input aw_valid,
      input aw_addr,
      input aw_beats,
      input aw_cancel,
      output aw_ready,
      output aw_drop,
      output aw_offer,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      output w_ready,
      output b_valid,
      output b_error
  );

endinterface
