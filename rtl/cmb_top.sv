// Comber-NPU top level with flat AXI4, APB4 and interrupt ports.
module cmb_top
  import cmb_pkg::*;
#(
  parameter int NUM_PE_P    = NUM_PE,
  parameter int ACC_DEPTH_P = ACC_DEPTH
) (
  input  logic                 clk,
  input  logic                 rst_n,

  // AXI4 MANAGER
  output logic [AXI_IDW-1:0]   m_axi_awid,
  output logic [AXI_AW-1:0]    m_axi_awaddr,
  output logic [7:0]           m_axi_awlen,
  output logic [2:0]           m_axi_awsize,
  output logic [1:0]           m_axi_awburst,
  output logic                 m_axi_awvalid,
  input  logic                 m_axi_awready,
  output logic [AXI_DW-1:0]    m_axi_wdata,
  output logic [AXI_STRBW-1:0] m_axi_wstrb,
  output logic                 m_axi_wlast,
  output logic                 m_axi_wvalid,
  input  logic                 m_axi_wready,
  input  logic [AXI_IDW-1:0]   m_axi_bid,
  input  logic [1:0]           m_axi_bresp,
  input  logic                 m_axi_bvalid,
  output logic                 m_axi_bready,
  output logic [AXI_IDW-1:0]   m_axi_arid,
  output logic [AXI_AW-1:0]    m_axi_araddr,
  output logic [7:0]           m_axi_arlen,
  output logic [2:0]           m_axi_arsize,
  output logic [1:0]           m_axi_arburst,
  output logic                 m_axi_arvalid,
  input  logic                 m_axi_arready,
  input  logic [AXI_IDW-1:0]   m_axi_rid,
  input  logic [AXI_DW-1:0]    m_axi_rdata,
  input  logic [1:0]           m_axi_rresp,
  input  logic                 m_axi_rlast,
  input  logic                 m_axi_rvalid,
  output logic                 m_axi_rready,

  // APB4 SUBORDINATE
  input  logic                 psel,
  input  logic                 penable,
  input  logic                 pwrite,
  input  logic [APB_AW-1:0]    paddr,
  input  logic [APB_DW-1:0]    pwdata,
  input  logic [3:0]           pstrb,
  input  logic [2:0]           pprot,
  output logic                 pready,
  output logic [APB_DW-1:0]    prdata,
  output logic                 pslverr,

  output logic                 irq
);

  // INTERFACES
  cmb_axi_if axi ();
  cmb_apb_if apb ();
  cmb_dma_ctl_if dma_ctl ();
  cmb_tile_if tile ();
  cmb_fire_if fire_job ();
  cmb_seg_if seg ();
  cmb_seg_if fire_seg ();
  cmb_seg_if merge_seg ();
  cmb_merge_if merge_ctl ();
  cmb_dense_if dense ();
  cmb_ebank_if dma_evt_wr ();
  cmb_ebank_if dma_evt_rd ();
  cmb_ebank_if dma_evt_rd1 ();
  cmb_ebank_if ingest_wr ();
  cmb_ebank_if ingest_wr_odd ();
  cmb_ebank_if disp_rd ();
  cmb_ebank_if fire_wr0 ();
  cmb_ebank_if fire_wr1 ();
  cmb_ebank_if merge_rd0 ();
  cmb_ebank_if merge_rd1 ();
  cmb_ebank_if merge_wr ();
  cmb_pebank_if #(.NUM_PE(NUM_PE_P)) pe_bank ();
  cmb_wbank_if #(.NUM_PE(NUM_PE_P)) dma_wgt ();
  cmb_wrd_if #(.NUM_PE(NUM_PE_P)) stage_rd ();
  cmb_wrd_if #(.NUM_PE(NUM_PE_P)) fire_rd ();
  cmb_issue_if #(.NUM_PE(NUM_PE_P)) issue ();
  cmb_pe_if #(.NUM_PE(NUM_PE_P)) pe_ops ();
  cmb_acc_rd_if #(.NUM_PE(NUM_PE_P)) acc_rd ();
  cmb_hazard_if #(.NUM_PE(NUM_PE_P)) hazard ();

  cmb_desc_t  desc;
  cmb_geom_t  geom;
  logic       flush_dma;
  logic       flush_ingest;
  logic       flush_merge;
  logic       flush_dispatch;
  logic       flush_wstage;
  logic       flush_pe_array;
  logic       flush_fire;
  logic [8:0] stage_macs;

  // AXI PORTS
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;

  // APB PORTS
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.paddr   = paddr;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign pready      = apb.pready;
  assign prdata      = apb.prdata;
  assign pslverr     = apb.pslverr;

  // COMMAND PROCESSOR
  cmb_cmdproc #(
    .NUM_PE(NUM_PE_P)
  ) u_cmdproc (
    .clk     (clk),
    .rst_n   (rst_n),
    .apb     (apb),
    .dma     (dma_ctl),
    .tile    (tile),
    .fire    (fire_job),
    .merge   (merge_ctl),
    .stage_macs(stage_macs),
    .desc    (desc),
    .geom    (geom),
    .flush_dma     (flush_dma),
    .flush_ingest  (flush_ingest),
    .flush_merge   (flush_merge),
    .flush_dispatch(flush_dispatch),
    .flush_wstage  (flush_wstage),
    .flush_pe_array(flush_pe_array),
    .flush_fire    (flush_fire),
    .irq     (irq)
  );

  // DMA
  cmb_dma #(
    .NUM_PE(NUM_PE_P)
  ) u_dma (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_dma),
    .desc    (desc),
    .geom    (geom),
    .axi     (axi),
    .ctl     (dma_ctl),
    .evt_wr  (dma_evt_wr),
    .evt_rd  (dma_evt_rd),
    .evt_rd1 (dma_evt_rd1),
    .wgt_wr  (dma_wgt),
    .seg     (seg),
    .dense   (dense),
    .merge   (merge_ctl),
    .pe_wr   (pe_bank)
  );

  // DENSE INGEST
  cmb_ingest u_ingest (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_ingest),
    .dense   (dense),
    .even_wr (ingest_wr),
    .odd_wr  (ingest_wr_odd)
  );

  // MERGE UNIT
  cmb_merge u_merge (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_merge),
    .ctl     (merge_ctl),
    .rd_a    (merge_rd0),
    .rd_b    (merge_rd1),
    .wr      (merge_wr),
    .seg     (merge_seg)
  );

  // STORE RECORDS
  cmb_seg_mux u_seg_mux (
    .merge_active (merge_ctl.active),
    .fire         (fire_seg),
    .merge        (merge_seg),
    .store        (seg)
  );

  // SCRATCHPAD
  cmb_spad #(
    .NUM_PE(NUM_PE_P)
  ) u_spad (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush_dma),
    .dma_wr    (dma_evt_wr),
    .dma_rd    (dma_evt_rd),
    .ingest_wr (ingest_wr),
    .disp_rd   (disp_rd),
    .fire_wr0  (fire_wr0),
    .fire_wr1  (fire_wr1),
    .merge_rd0 (merge_rd0),
    .merge_rd1 (merge_rd1),
    .merge_wr  (merge_wr),
    .ingest_wr_odd(ingest_wr_odd),
    .dma_rd1   (dma_evt_rd1),
    .pe_bank   (pe_bank),
    .dma_wgt   (dma_wgt),
    .stage_rd  (stage_rd),
    .fire_rd   (fire_rd)
  );

  // DISPATCHER
  cmb_dispatch #(
    .NUM_PE(NUM_PE_P)
  ) u_dispatch (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_dispatch),
    .desc    (desc),
    .geom    (geom),
    .tile    (tile),
    .buf_rd  (disp_rd),
    .pe_rd   (pe_bank),
    .issue   (issue),
    .hazard  (hazard)
  );

  // WEIGHT STAGER
  cmb_wstage #(
    .NUM_PE(NUM_PE_P)
  ) u_wstage (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_wstage),
    .desc    (desc),
    .issue   (issue),
    .wrd     (stage_rd),
    .pe      (pe_ops),
    .stat_macs(stage_macs)
  );

  // PE ARRAY AND ACCUMULATORS
  cmb_pe_array #(
    .NUM_PE   (NUM_PE_P),
    .ACC_DEPTH(ACC_DEPTH_P)
  ) u_pe_array (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush_pe_array),
    .pe      (pe_ops),
    .acc_rd  (acc_rd),
    .hazard  (hazard)
  );

  // FIRE
  cmb_fire #(
    .NUM_PE(NUM_PE_P)
  ) u_fire (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush_fire),
    .desc     (desc),
    .geom     (geom),
    .job      (fire_job),
    .prm      (fire_rd),
    .acc_rd   (acc_rd),
    .hazard   (hazard),
    .ring_wr0 (fire_wr0),
    .ring_wr1 (fire_wr1),
    .seg      (fire_seg)
  );

endmodule
