// AXI4 read master channels

interface sk_axi_rd_if;
  import sk_pkg::*;

  logic [AXI_ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [AXI_ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  modport master(
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport slave(
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );

endinterface
