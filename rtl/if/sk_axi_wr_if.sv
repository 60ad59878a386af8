// AXI4 write master channels

interface sk_axi_wr_if;
  import sk_pkg::*;

  logic [AXI_ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [  STRB_W-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [AXI_ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;

  modport master(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );

  modport slave(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready
  );

endinterface
