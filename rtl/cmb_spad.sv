// Scratchpad: event banks and weight banks with per-bank round-robin arbitration.
module cmb_spad #(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,    // seen by the checker only
    // event banks
          cmb_ebank_if.spad  dma_wr,
          cmb_ebank_if.spad  dma_rd,
          cmb_ebank_if.spad  ingest_wr,
          cmb_ebank_if.spad  disp_rd,
          cmb_ebank_if.spad  fire_wr0,
          cmb_ebank_if.spad  fire_wr1,
          cmb_ebank_if.spad  merge_rd0,
          cmb_ebank_if.spad  merge_rd1,
          cmb_ebank_if.spad  merge_wr,
          cmb_ebank_if.spad  ingest_wr_odd,
          cmb_ebank_if.spad  dma_rd1,
          cmb_pebank_if.spad pe_bank,
    // weight banks
          cmb_wbank_if.spad  dma_wgt,
          cmb_wrd_if.spad    stage_rd,
          cmb_wrd_if.spad    fire_rd
);

  import cmb_pkg::*;

  // EVENT PORTS
  localparam int EVT_PORTS = 11;
  localparam int P_DMA_WR = 0;
  localparam int P_DMA_RD = 1;
  localparam int P_INGEST_WR = 2;
  localparam int P_DISP_RD = 3;
  localparam int P_FIRE_WR0 = 4;
  localparam int P_FIRE_WR1 = 5;
  localparam int P_MERGE_RD0 = 6;
  localparam int P_MERGE_RD1 = 7;
  localparam int P_MERGE_WR = 8;
  localparam int P_INGEST_WR_ODD = 9;
  localparam int P_DMA_RD1 = 10;

  // Read ports never write and write ports never read. A request of the wrong kind still takes
  // its grant, but it leaves the bank unchanged and returns no data.
  localparam logic [EVT_PORTS-1:0] READ_PORTS = 11'b10011001010;
  localparam logic [EVT_PORTS-1:0] WRITE_PORTS = ~READ_PORTS;

  logic [EVT_PORTS-1:0]                 port_valid;
  logic [EVT_PORTS-1:0]                 port_write;
  logic [EVT_PORTS-1:0]                 port_ready;
  logic [EVT_PORTS-1:0]                 port_rvalid;
  logic [EVT_PORTS-1:0][EVT_BANK_W-1:0] port_bank;
  logic [EVT_PORTS-1:0][    EVT_AW-1:0] port_addr;
  logic [EVT_PORTS-1:0][EVT_WORD_W-1:0] port_wdata;
  logic [EVT_PORTS-1:0][EVT_WORD_W-1:0] port_rdata;
  logic [EVT_PORTS-1:0]                 port_write_req;

  assign port_valid[P_DMA_WR]            = dma_wr.valid;
  assign port_write_req[P_DMA_WR]        = dma_wr.write;
  assign port_bank[P_DMA_WR]             = dma_wr.bank;
  assign port_addr[P_DMA_WR]             = dma_wr.addr;
  assign port_wdata[P_DMA_WR]            = dma_wr.wdata;
  assign dma_wr.ready                    = port_ready[P_DMA_WR];
  assign dma_wr.rvalid                   = port_rvalid[P_DMA_WR];
  assign dma_wr.rdata                    = port_rdata[P_DMA_WR];

  assign port_valid[P_DMA_RD]            = dma_rd.valid;
  assign port_write_req[P_DMA_RD]        = dma_rd.write;
  assign port_bank[P_DMA_RD]             = dma_rd.bank;
  assign port_addr[P_DMA_RD]             = dma_rd.addr;
  assign port_wdata[P_DMA_RD]            = '0;
  assign dma_rd.ready                    = port_ready[P_DMA_RD];
  assign dma_rd.rvalid                   = port_rvalid[P_DMA_RD];
  assign dma_rd.rdata                    = port_rdata[P_DMA_RD];

  assign port_valid[P_INGEST_WR]         = ingest_wr.valid;
  assign port_write_req[P_INGEST_WR]     = ingest_wr.write;
  assign port_bank[P_INGEST_WR]          = ingest_wr.bank;
  assign port_addr[P_INGEST_WR]          = ingest_wr.addr;
  assign port_wdata[P_INGEST_WR]         = ingest_wr.wdata;
  assign ingest_wr.ready                 = port_ready[P_INGEST_WR];
  assign ingest_wr.rvalid                = port_rvalid[P_INGEST_WR];
  assign ingest_wr.rdata                 = port_rdata[P_INGEST_WR];

  assign port_valid[P_DISP_RD]           = disp_rd.valid;
  assign port_write_req[P_DISP_RD]       = disp_rd.write;
  assign port_bank[P_DISP_RD]            = disp_rd.bank;
  assign port_addr[P_DISP_RD]            = disp_rd.addr;
  assign port_wdata[P_DISP_RD]           = '0;
  assign disp_rd.ready                   = port_ready[P_DISP_RD];
  assign disp_rd.rvalid                  = port_rvalid[P_DISP_RD];
  assign disp_rd.rdata                   = port_rdata[P_DISP_RD];

  assign port_valid[P_FIRE_WR0]          = fire_wr0.valid;
  assign port_write_req[P_FIRE_WR0]      = fire_wr0.write;
  assign port_bank[P_FIRE_WR0]           = fire_wr0.bank;
  assign port_addr[P_FIRE_WR0]           = fire_wr0.addr;
  assign port_wdata[P_FIRE_WR0]          = fire_wr0.wdata;
  assign fire_wr0.ready                  = port_ready[P_FIRE_WR0];
  assign fire_wr0.rvalid                 = port_rvalid[P_FIRE_WR0];
  assign fire_wr0.rdata                  = port_rdata[P_FIRE_WR0];

  assign port_valid[P_FIRE_WR1]          = fire_wr1.valid;
  assign port_write_req[P_FIRE_WR1]      = fire_wr1.write;
  assign port_bank[P_FIRE_WR1]           = fire_wr1.bank;
  assign port_addr[P_FIRE_WR1]           = fire_wr1.addr;
  assign port_wdata[P_FIRE_WR1]          = fire_wr1.wdata;
  assign fire_wr1.ready                  = port_ready[P_FIRE_WR1];
  assign fire_wr1.rvalid                 = port_rvalid[P_FIRE_WR1];
  assign fire_wr1.rdata                  = port_rdata[P_FIRE_WR1];

  assign port_valid[P_MERGE_RD0]         = merge_rd0.valid;
  assign port_write_req[P_MERGE_RD0]     = merge_rd0.write;
  assign port_bank[P_MERGE_RD0]          = merge_rd0.bank;
  assign port_addr[P_MERGE_RD0]          = merge_rd0.addr;
  assign port_wdata[P_MERGE_RD0]         = '0;
  assign merge_rd0.ready                 = port_ready[P_MERGE_RD0];
  assign merge_rd0.rvalid                = port_rvalid[P_MERGE_RD0];
  assign merge_rd0.rdata                 = port_rdata[P_MERGE_RD0];

  assign port_valid[P_MERGE_RD1]         = merge_rd1.valid;
  assign port_write_req[P_MERGE_RD1]     = merge_rd1.write;
  assign port_bank[P_MERGE_RD1]          = merge_rd1.bank;
  assign port_addr[P_MERGE_RD1]          = merge_rd1.addr;
  assign port_wdata[P_MERGE_RD1]         = '0;
  assign merge_rd1.ready                 = port_ready[P_MERGE_RD1];
  assign merge_rd1.rvalid                = port_rvalid[P_MERGE_RD1];
  assign merge_rd1.rdata                 = port_rdata[P_MERGE_RD1];

  assign port_valid[P_MERGE_WR]          = merge_wr.valid;
  assign port_write_req[P_MERGE_WR]      = merge_wr.write;
  assign port_bank[P_MERGE_WR]           = merge_wr.bank;
  assign port_addr[P_MERGE_WR]           = merge_wr.addr;
  assign port_wdata[P_MERGE_WR]          = merge_wr.wdata;
  assign merge_wr.ready                  = port_ready[P_MERGE_WR];
  assign merge_wr.rvalid                 = port_rvalid[P_MERGE_WR];
  assign merge_wr.rdata                  = port_rdata[P_MERGE_WR];

  assign port_valid[P_INGEST_WR_ODD]     = ingest_wr_odd.valid;
  assign port_write_req[P_INGEST_WR_ODD] = ingest_wr_odd.write;
  assign port_bank[P_INGEST_WR_ODD]      = ingest_wr_odd.bank;
  assign port_addr[P_INGEST_WR_ODD]      = ingest_wr_odd.addr;
  assign port_wdata[P_INGEST_WR_ODD]     = ingest_wr_odd.wdata;
  assign ingest_wr_odd.ready             = port_ready[P_INGEST_WR_ODD];
  assign ingest_wr_odd.rvalid            = port_rvalid[P_INGEST_WR_ODD];
  assign ingest_wr_odd.rdata             = port_rdata[P_INGEST_WR_ODD];

  assign port_valid[P_DMA_RD1]           = dma_rd1.valid;
  assign port_write_req[P_DMA_RD1]       = dma_rd1.write;
  assign port_bank[P_DMA_RD1]            = dma_rd1.bank;
  assign port_addr[P_DMA_RD1]            = dma_rd1.addr;
  assign port_wdata[P_DMA_RD1]           = '0;
  assign dma_rd1.ready                   = port_ready[P_DMA_RD1];
  assign dma_rd1.rvalid                  = port_rvalid[P_DMA_RD1];
  assign dma_rd1.rdata                   = port_rdata[P_DMA_RD1];

  assign port_write                      = port_write_req & WRITE_PORTS;

  // PER-PE BANK PORTS
  // Banks 0 to 15 take two more requesters in depthwise layers: the dispatcher's read of PE p in
  // bank p and the loader's write of that bank. Each bank grants on its own, so a multi-bank write
  // can be taken in part and the loader holds the rest.
  localparam int PE_BANKS = (NUM_PE < 16) ? NUM_PE : 16;
  localparam int BANK_REQ = EVT_PORTS + 2;
  localparam int R_PE_RD = EVT_PORTS;
  localparam int R_PE_WR = EVT_PORTS + 1;

  // EVENT BANKS
  logic [EVT_BANKS-1:0][ EVT_PORTS-1:0] bank_grant;
  logic [EVT_BANKS-1:0][  BANK_REQ-1:0] bank_req;
  logic [EVT_BANKS-1:0][  BANK_REQ-1:0] bank_grant_all;
  logic [EVT_BANKS-1:0][EVT_WORD_W-1:0] bank_rdata;
  logic [   NUM_PE-1:0]                 pe_rd_grant;
  logic [   NUM_PE-1:0]                 pe_rd_valid;
  logic [   NUM_PE-1:0][    EVT_AW-1:0] pe_rd_addr;
  logic [   NUM_PE-1:0]                 pe_rd_rvalid;
  logic [   NUM_PE-1:0]                 pe_wr_valid;
  logic [   NUM_PE-1:0]                 pe_wr_ready;
  logic [   NUM_PE-1:0][    EVT_AW-1:0] pe_wr_addr;
  logic [   NUM_PE-1:0][EVT_WORD_W-1:0] pe_wr_data;

  assign pe_rd_valid       = pe_bank.rd_valid;
  assign pe_rd_addr        = pe_bank.rd_addr;
  assign pe_wr_valid       = pe_bank.wr_valid;
  assign pe_wr_addr        = pe_bank.wr_addr;
  assign pe_wr_data        = pe_bank.wr_data;
  assign pe_bank.rd_ready  = pe_rd_grant;
  assign pe_bank.wr_ready  = pe_wr_ready;
  assign pe_bank.rd_rvalid = pe_rd_rvalid;

  for (genvar b = 0; b < EVT_BANKS; b++) begin : g_ebank

    localparam logic [EVT_BANK_W-1:0] BANK = EVT_BANK_W'(b);

    logic [BANK_REQ-1:0]                 write;
    logic [BANK_REQ-1:0][    EVT_AW-1:0] addr;
    logic [BANK_REQ-1:0][EVT_WORD_W-1:0] wdata;

    for (genvar r = 0; r < EVT_PORTS; r++) begin : g_req
      assign bank_req[b][r] = port_valid[r] && (port_bank[r] == BANK);
    end

    assign write[EVT_PORTS-1:0] = port_write;
    assign addr[EVT_PORTS-1:0]  = port_addr;
    assign wdata[EVT_PORTS-1:0] = port_wdata;

    if (b < PE_BANKS) begin : g_pe_ports
      assign bank_req[b][R_PE_RD] = pe_rd_valid[b];
      assign bank_req[b][R_PE_WR] = pe_wr_valid[b];
      assign write[R_PE_RD]       = 1'b0;
      assign write[R_PE_WR]       = 1'b1;
      assign addr[R_PE_RD]        = pe_rd_addr[b];
      assign addr[R_PE_WR]        = pe_wr_addr[b];
      assign wdata[R_PE_RD]       = '0;
      assign wdata[R_PE_WR]       = pe_wr_data[b];
    end else begin : g_no_pe_ports
      assign bank_req[b][R_PE_RD]   = 1'b0;
      assign bank_req[b][R_PE_WR]   = 1'b0;
      assign write[R_PE_WR:R_PE_RD] = '0;
      assign addr[R_PE_WR:R_PE_RD]  = '0;
      assign wdata[R_PE_WR:R_PE_RD] = '0;
    end

    cmb_spad_ebank #(
        .NUM_REQ(BANK_REQ)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[b]),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .grant(bank_grant_all[b]),
        .rdata(bank_rdata[b])
    );

    assign bank_grant[b] = bank_grant_all[b][EVT_PORTS-1:0];

  end

  // PER-PE BANK READ RETURN
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe_bank

    if (p < PE_BANKS) begin : g_port

      logic                  pending_q;
      logic                  rvalid_q;
      logic [EVT_WORD_W-1:0] rdata_q;

      assign pe_rd_grant[p] = bank_grant_all[p][R_PE_RD];
      assign pe_wr_ready[p] = bank_grant_all[p][R_PE_WR];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          rvalid_q  <= 1'b0;
        end else begin
          pending_q <= pe_rd_grant[p];
          rvalid_q  <= pending_q;
        end
      end

      always_ff @(posedge clk) begin
        if (pending_q) begin
          rdata_q <= bank_rdata[p];
        end
      end

      assign pe_rd_rvalid[p]     = rvalid_q;
      assign pe_bank.rd_rdata[p] = rdata_q;

    end else begin : g_no_port

      assign pe_rd_grant[p]      = 1'b0;
      assign pe_wr_ready[p]      = 1'b0;
      assign pe_rd_rvalid[p]     = 1'b0;
      assign pe_bank.rd_rdata[p] = '0;

    end

  end

  always_comb begin
    port_ready = '0;
    for (int b = 0; b < EVT_BANKS; b++) begin
      port_ready = port_ready | bank_grant[b];
    end
  end

  // EVENT READ RETURN
  // The bank's macro output is selected in the cycle after the grant and registered, which gives
  // the two-cycle read latency.
  for (genvar r = 0; r < EVT_PORTS; r++) begin : g_return

    if (READ_PORTS[r]) begin : g_read

      logic                  read_grant;
      logic                  pending_q;
      logic [ EVT_BANKS-1:0] bank_sel_q;  // one-hot, the bank that granted the read
      logic                  rvalid_q;
      logic [EVT_WORD_W-1:0] bank_word;
      logic [EVT_WORD_W-1:0] rdata_q;

      assign read_grant = port_ready[r] && !port_write_req[r];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pending_q  <= 1'b0;
          bank_sel_q <= '0;
          rvalid_q   <= 1'b0;
        end else begin
          pending_q <= read_grant;
          rvalid_q  <= pending_q;
          if (read_grant) begin
            for (int b = 0; b < EVT_BANKS; b++) begin
              bank_sel_q[b] <= bank_grant[b][r];
            end
          end
        end
      end

      always_comb begin
        bank_word = '0;
        for (int b = 0; b < EVT_BANKS; b++) begin
          bank_word = bank_word | (bank_sel_q[b] ? bank_rdata[b] : '0);
        end
      end

      always_ff @(posedge clk) begin
        if (pending_q) begin
          rdata_q <= bank_word;
        end
      end

      assign port_rvalid[r] = rvalid_q;
      assign port_rdata[r]  = rdata_q;

    end else begin : g_write_only

      assign port_rvalid[r] = 1'b0;
      assign port_rdata[r]  = '0;

    end

  end

  // WEIGHT PORTS
  logic                                  wgt_dma_valid;
  logic [    NUM_PE-1:0]                 wgt_dma_mask;
  logic                                  wgt_dma_sub;
  logic [    WGT_AW-1:0]                 wgt_dma_addr;
  logic [WGT_WORD_W-1:0]                 wgt_dma_wdata;
  logic                                  wgt_dma_ready;
  logic [    NUM_PE-1:0]                 wgt_stage_valid;
  logic [    NUM_PE-1:0]                 wgt_stage_ready;
  logic [    NUM_PE-1:0]                 wgt_stage_sub;
  logic [    NUM_PE-1:0][    WGT_AW-1:0] wgt_stage_addr;
  logic [    NUM_PE-1:0]                 wgt_stage_rvalid;
  logic [    NUM_PE-1:0][WGT_WORD_W-1:0] wgt_stage_rdata;
  logic [    NUM_PE-1:0]                 wgt_fire_valid;
  logic [    NUM_PE-1:0]                 wgt_fire_ready;
  logic [    NUM_PE-1:0]                 wgt_fire_sub;
  logic [    NUM_PE-1:0][    WGT_AW-1:0] wgt_fire_addr;
  logic [    NUM_PE-1:0]                 wgt_fire_rvalid;
  logic [    NUM_PE-1:0][WGT_WORD_W-1:0] wgt_fire_rdata;

  assign wgt_dma_valid   = dma_wgt.valid;
  assign wgt_dma_mask    = dma_wgt.pe_mask;
  assign wgt_dma_sub     = dma_wgt.sub;
  assign wgt_dma_addr    = dma_wgt.addr;
  assign wgt_dma_wdata   = dma_wgt.wdata;
  assign dma_wgt.ready   = wgt_dma_ready;

  assign wgt_stage_valid = stage_rd.valid;
  assign wgt_stage_sub   = stage_rd.sub;
  assign wgt_stage_addr  = stage_rd.addr;
  assign stage_rd.ready  = wgt_stage_ready;
  assign stage_rd.rvalid = wgt_stage_rvalid;
  assign stage_rd.rdata  = wgt_stage_rdata;

  assign wgt_fire_valid  = fire_rd.valid;
  assign wgt_fire_sub    = fire_rd.sub;
  assign wgt_fire_addr   = fire_rd.addr;
  assign fire_rd.ready   = wgt_fire_ready;
  assign fire_rd.rvalid  = wgt_fire_rvalid;
  assign fire_rd.rdata   = wgt_fire_rdata;

  // WEIGHT BANKS
  logic [NUM_PE-1:0][1:0] wgt_dma_grant;
  logic [NUM_PE-1:0][1:0] wgt_dma_write;
  logic                   wgt_dma_all;
  logic                   wgt_dma_urgent_q;

  // Multicast write: every selected sub-bank must grant in the same cycle, or none writes.
  always_comb begin
    wgt_dma_all = 1'b1;
    for (int p = 0; p < NUM_PE; p++) begin
      if (wgt_dma_mask[p] && !wgt_dma_grant[p][wgt_dma_sub]) begin
        wgt_dma_all = 1'b0;
      end
    end
  end

  assign wgt_dma_ready = rst_n && wgt_dma_valid && wgt_dma_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wgt_dma_urgent_q <= 1'b0;
    end else begin
      wgt_dma_urgent_q <= wgt_dma_valid && !wgt_dma_ready;
    end
  end

  for (genvar p = 0; p < NUM_PE; p++) begin : g_wbank

    assign wgt_dma_write[p][0] = wgt_dma_grant[p][0] && wgt_dma_ready;
    assign wgt_dma_write[p][1] = wgt_dma_grant[p][1] && wgt_dma_ready;

    cmb_spad_wbank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .dma_valid   (wgt_dma_valid && wgt_dma_mask[p]),
        .dma_sub     (wgt_dma_sub),
        .dma_addr    (wgt_dma_addr),
        .dma_wdata   (wgt_dma_wdata),
        .dma_urgent  (wgt_dma_urgent_q),
        .dma_grant   (wgt_dma_grant[p]),
        .dma_write   (wgt_dma_write[p]),
        .stage_valid (wgt_stage_valid[p]),
        .stage_ready (wgt_stage_ready[p]),
        .stage_sub   (wgt_stage_sub[p]),
        .stage_addr  (wgt_stage_addr[p]),
        .stage_rvalid(wgt_stage_rvalid[p]),
        .stage_rdata (wgt_stage_rdata[p]),
        .fire_valid  (wgt_fire_valid[p]),
        .fire_ready  (wgt_fire_ready[p]),
        .fire_sub    (wgt_fire_sub[p]),
        .fire_addr   (wgt_fire_addr[p]),
        .fire_rvalid (wgt_fire_rvalid[p]),
        .fire_rdata  (wgt_fire_rdata[p])
    );

  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_flush;
  assign unused_flush = flush;
  // verilator lint_on UNUSEDSIGNAL

endmodule
