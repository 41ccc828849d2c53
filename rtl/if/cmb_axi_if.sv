// AXI4 manager bundle between the DMA and the top-level ports.
interface cmb_axi_if;
  import cmb_pkg::*;

  // WRITE ADDRESS
  logic [AXI_IDW-1:0]   awid;
  logic [AXI_AW-1:0]    awaddr;
  logic [7:0]           awlen;
  logic [2:0]           awsize;
  logic [1:0]           awburst;
  logic                 awvalid;
  logic                 awready;

  // WRITE DATA
  logic [AXI_DW-1:0]    wdata;
  logic [AXI_STRBW-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;

  // WRITE RESPONSE
  logic [AXI_IDW-1:0]   bid;
  logic [1:0]           bresp;
  logic                 bvalid;
  logic                 bready;

  // READ ADDRESS
  logic [AXI_IDW-1:0]   arid;
  logic [AXI_AW-1:0]    araddr;
  logic [7:0]           arlen;
  logic [2:0]           arsize;
  logic [1:0]           arburst;
  logic                 arvalid;
  logic                 arready;

  // READ DATA
  logic [AXI_IDW-1:0]   rid;
  logic [AXI_DW-1:0]    rdata;
  logic [1:0]           rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;

  modport mgr (
    output awid, awaddr, awlen, awsize, awburst, awvalid,
    input  awready,
    output wdata, wstrb, wlast, wvalid,
    input  wready,
    input  bid, bresp, bvalid,
    output bready,
    output arid, araddr, arlen, arsize, arburst, arvalid,
    input  arready,
    input  rid, rdata, rresp, rlast, rvalid,
    output rready
  );

  modport sub (
    input  awid, awaddr, awlen, awsize, awburst, awvalid,
    output awready,
    input  wdata, wstrb, wlast, wvalid,
    output wready,
    output bid, bresp, bvalid,
    input  bready,
    input  arid, araddr, arlen, arsize, arburst, arvalid,
    output arready,
    output rid, rdata, rresp, rlast, rvalid,
    input  rready
  );
endinterface
