// Assertions of the scratchpad ports, arbitration and read latency.
module cmb_spad_chk
  import cmb_pkg::EVT_AW, cmb_pkg::EVT_BANK_W, cmb_pkg::EVT_BANKS, cmb_pkg::EVT_WORD_W;
  import cmb_pkg::WGT_AW, cmb_pkg::WGT_DEPTH, cmb_pkg::WGT_WORD_W, cmb_pkg::SPAD_RD_LATENCY;
#(
    parameter int                   NUM_PE     = 16,
    parameter int                   EVT_PORTS  = 9,
    parameter logic [EVT_PORTS-1:0] READ_PORTS = '0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    // event ports
    input logic [ EVT_PORTS-1:0]                 port_valid,
    input logic [ EVT_PORTS-1:0]                 port_write_req,
    input logic [ EVT_PORTS-1:0]                 port_ready,
    input logic [ EVT_PORTS-1:0]                 port_rvalid,
    input logic [ EVT_PORTS-1:0][EVT_BANK_W-1:0] port_bank,
    input logic [ EVT_PORTS-1:0][    EVT_AW-1:0] port_addr,
    input logic [ EVT_PORTS-1:0][EVT_WORD_W-1:0] port_wdata,
    input logic [ EVT_BANKS-1:0][ EVT_PORTS-1:0] bank_grant,
    input logic [ EVT_BANKS-1:0][ EVT_PORTS+1:0] bank_grant_all,
    // per-PE bank ports
    input logic [    NUM_PE-1:0]                 pe_rd_valid,
    input logic [    NUM_PE-1:0]                 pe_rd_grant,
    input logic [    NUM_PE-1:0][    EVT_AW-1:0] pe_rd_addr,
    input logic [    NUM_PE-1:0]                 pe_rd_rvalid,
    input logic [    NUM_PE-1:0]                 pe_wr_valid,
    input logic [    NUM_PE-1:0]                 pe_wr_ready,
    input logic [    NUM_PE-1:0][    EVT_AW-1:0] pe_wr_addr,
    input logic [    NUM_PE-1:0][EVT_WORD_W-1:0] pe_wr_data,
    // weight ports
    input logic                                  wgt_dma_valid,
    input logic                                  wgt_dma_ready,
    input logic [    NUM_PE-1:0]                 wgt_dma_mask,
    input logic                                  wgt_dma_sub,
    input logic [    WGT_AW-1:0]                 wgt_dma_addr,
    input logic [WGT_WORD_W-1:0]                 wgt_dma_wdata,
    input logic [    NUM_PE-1:0][           1:0] wgt_dma_grant,
    input logic [    NUM_PE-1:0][           1:0] wgt_dma_write,
    input logic [    NUM_PE-1:0]                 wgt_stage_valid,
    input logic [    NUM_PE-1:0]                 wgt_stage_ready,
    input logic [    NUM_PE-1:0]                 wgt_stage_sub,
    input logic [    NUM_PE-1:0][    WGT_AW-1:0] wgt_stage_addr,
    input logic [    NUM_PE-1:0]                 wgt_stage_rvalid,
    input logic [    NUM_PE-1:0][WGT_WORD_W-1:0] wgt_stage_rdata,
    input logic [    NUM_PE-1:0]                 wgt_fire_valid,
    input logic [    NUM_PE-1:0]                 wgt_fire_ready,
    input logic [    NUM_PE-1:0]                 wgt_fire_sub,
    input logic [    NUM_PE-1:0][    WGT_AW-1:0] wgt_fire_addr,
    input logic [    NUM_PE-1:0]                 wgt_fire_rvalid,
    input logic [    NUM_PE-1:0][WGT_WORD_W-1:0] wgt_fire_rdata
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // NOTHING ACCEPTED IN RESET
  a_no_ready_in_reset :
  assert property (disable iff (1'b0)
    !rst_n |-> ((port_ready == '0) && !wgt_dma_ready && (wgt_stage_ready == '0)
                && (wgt_fire_ready == '0) && (pe_rd_grant == '0) && (pe_wr_ready == '0)));

  // EVENT PORTS
  for (genvar r = 0; r < EVT_PORTS; r++) begin : g_port

    localparam int PAYLOAD_W = 1 + EVT_BANK_W + EVT_AW + EVT_WORD_W;

    logic                       read_taken;
    logic [SPAD_RD_LATENCY-1:0] read_age_q;  // taken reads, one bit per cycle of age
    logic                       waiting_q;
    logic [      PAYLOAD_W-1:0] payload;
    logic [      PAYLOAD_W-1:0] payload_q;

    assign read_taken = port_ready[r] && !port_write_req[r] && READ_PORTS[r];
    assign payload = {
      port_write_req[r], port_bank[r], port_addr[r], {EVT_WORD_W{port_write_req[r]}} & port_wdata[r]
    };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_age_q <= '0;
        waiting_q  <= 1'b0;
      end else begin
        read_age_q <= {read_age_q[SPAD_RD_LATENCY-2:0], read_taken};
        waiting_q  <= port_valid[r] && !port_ready[r] && !flush;
      end
      payload_q <= payload;
    end

    // A request waits until granted. Only a flush or reset withdraws it, so no wait is counted
    // from a cycle with a flush, here and at every port below.
    a_hold :
    assert property (waiting_q |-> (port_valid[r] && (payload === payload_q)));

    a_bank_exists :
    assert property (port_valid[r] |-> (port_bank[r] < EVT_BANK_W'(EVT_BANKS)));

    a_kind_supported :
    assert property (port_valid[r] |-> (port_write_req[r] != READ_PORTS[r]));

    a_ready_from_own_bank :
    assert property (port_ready[r] |-> (port_valid[r] && bank_grant[port_bank[r]][r]));

    a_rvalid_at_latency :
    assert property (port_rvalid[r] == read_age_q[SPAD_RD_LATENCY-1]);

  end

  // EVENT BANKS
  for (genvar b = 0; b < EVT_BANKS; b++) begin : g_bank

    a_one_grant :
    assert property ($onehot0(bank_grant[b]));

    for (genvar r = 0; r < EVT_PORTS; r++) begin : g_requester
      a_grant_on_request :
      assert property (bank_grant[b][r] |-> (port_valid[r] && (port_bank[r] == EVT_BANK_W'(b))));
    end

  end

  // PER-PE BANKS
  localparam int PE_BANKS = (NUM_PE < 16) ? NUM_PE : 16;

  for (genvar b = 0; b < EVT_BANKS; b++) begin : g_bank_all
    a_one_grant_all :
    assert property ($onehot0(bank_grant_all[b]));
  end

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe_port

    logic [  SPAD_RD_LATENCY-1:0] read_age_q;
    logic                         rd_waiting_q;
    logic                         wr_waiting_q;
    logic [           EVT_AW-1:0] rd_addr_q;
    logic [EVT_AW+EVT_WORD_W-1:0] wr_payload_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_age_q   <= '0;
        rd_waiting_q <= 1'b0;
        wr_waiting_q <= 1'b0;
      end else begin
        read_age_q   <= {read_age_q[SPAD_RD_LATENCY-2:0], pe_rd_grant[p]};
        rd_waiting_q <= pe_rd_valid[p] && !pe_rd_grant[p] && !flush;
        wr_waiting_q <= pe_wr_valid[p] && !pe_wr_ready[p] && !flush;
      end
      rd_addr_q    <= pe_rd_addr[p];
      wr_payload_q <= {pe_wr_addr[p], pe_wr_data[p]};
    end

    a_rd_hold :
    assert property (rd_waiting_q |-> (pe_rd_valid[p] && (pe_rd_addr[p] === rd_addr_q)));

    a_wr_hold :
    assert property (wr_waiting_q |-> (pe_wr_valid[p] && ({pe_wr_addr[p], pe_wr_data[p]} === wr_payload_q)));

    a_rd_grant_on_request :
    assert property (pe_rd_grant[p] |-> pe_rd_valid[p]);

    a_wr_grant_on_request :
    assert property (pe_wr_ready[p] |-> pe_wr_valid[p]);

    a_rvalid_at_latency :
    assert property (pe_rd_rvalid[p] == read_age_q[SPAD_RD_LATENCY-1]);

    // The per-PE ports reach only their own bank, which exists for PEs below 16.
    if (p < PE_BANKS) begin : g_own_bank
      a_rd_own_bank :
      assert property (pe_rd_grant[p] == bank_grant_all[p][EVT_PORTS]);
      a_wr_own_bank :
      assert property (pe_wr_ready[p] == bank_grant_all[p][EVT_PORTS+1]);
    end else begin : g_no_bank
      a_never_granted :
      assert property (!pe_rd_grant[p] && !pe_wr_ready[p]);
    end

  end

  // WEIGHT MULTICAST
  localparam int DMA_PAYLOAD_W = NUM_PE + 1 + WGT_AW + WGT_WORD_W;

  logic                     dma_waiting_q;
  logic [DMA_PAYLOAD_W-1:0] dma_payload;
  logic [DMA_PAYLOAD_W-1:0] dma_payload_q;

  assign dma_payload = {wgt_dma_mask, wgt_dma_sub, wgt_dma_addr, wgt_dma_wdata};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_waiting_q <= 1'b0;
    end else begin
      dma_waiting_q <= wgt_dma_valid && !wgt_dma_ready && !flush;
    end
    dma_payload_q <= dma_payload;
  end

  a_dma_hold :
  assert property (dma_waiting_q |-> (wgt_dma_valid && (dma_payload === dma_payload_q)));

  // WEIGHT BANKS
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe

    for (genvar s = 0; s < 2; s++) begin : g_sub

      localparam logic SUB = 1'(s);

      logic [2:0] grants;

      assign grants = {
        wgt_dma_grant[p][s],
        wgt_stage_ready[p] && (wgt_stage_sub[p] == SUB),
        wgt_fire_ready[p] && (wgt_fire_sub[p] == SUB)
      };

      a_one_grant :
      assert property ($onehot0(grants));

      a_dma_grant_on_request :
      assert property (wgt_dma_grant[p][s]
        |-> (wgt_dma_valid && wgt_dma_mask[p] && (wgt_dma_sub == SUB)));

      // Every selected sub-bank writes in the cycle the multicast is accepted, and none in another.
      a_multicast_all_or_none :
      assert property (wgt_dma_write[p][s]
        == (wgt_dma_valid && wgt_dma_ready && wgt_dma_mask[p] && (wgt_dma_sub == SUB)));

    end

    logic [SPAD_RD_LATENCY-1:0] stage_age_q;
    logic [SPAD_RD_LATENCY-1:0] fire_age_q;
    logic                       stage_waiting_q;
    logic                       fire_waiting_q;
    logic [           WGT_AW:0] stage_payload_q;
    logic [           WGT_AW:0] fire_payload_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_age_q     <= '0;
        fire_age_q      <= '0;
        stage_waiting_q <= 1'b0;
        fire_waiting_q  <= 1'b0;
      end else begin
        stage_age_q     <= {stage_age_q[SPAD_RD_LATENCY-2:0], wgt_stage_ready[p]};
        fire_age_q      <= {fire_age_q[SPAD_RD_LATENCY-2:0], wgt_fire_ready[p]};
        stage_waiting_q <= wgt_stage_valid[p] && !wgt_stage_ready[p] && !flush;
        fire_waiting_q  <= wgt_fire_valid[p] && !wgt_fire_ready[p] && !flush;
      end
      stage_payload_q <= {wgt_stage_sub[p], wgt_stage_addr[p]};
      fire_payload_q  <= {wgt_fire_sub[p], wgt_fire_addr[p]};
    end

    a_stage_hold :
    assert property (stage_waiting_q
      |-> (wgt_stage_valid[p] && ({wgt_stage_sub[p], wgt_stage_addr[p]} === stage_payload_q)));

    a_fire_hold :
    assert property (fire_waiting_q
      |-> (wgt_fire_valid[p] && ({wgt_fire_sub[p], wgt_fire_addr[p]} === fire_payload_q)));

    a_stage_ready_needs_valid :
    assert property (wgt_stage_ready[p] |-> wgt_stage_valid[p]);

    a_fire_ready_needs_valid :
    assert property (wgt_fire_ready[p] |-> wgt_fire_valid[p]);

    a_stage_rvalid_at_latency :
    assert property (wgt_stage_rvalid[p] == stage_age_q[SPAD_RD_LATENCY-1]);

    a_fire_rvalid_at_latency :
    assert property (wgt_fire_rvalid[p] == fire_age_q[SPAD_RD_LATENCY-1]);

    // READ DATA KNOWN
    // The read data registers have no reset and load only for a granted read. The weight words
    // have none either, so the data is checked only for words that the DMA has written.
    logic [1:0][WGT_DEPTH-1:0]   written_q;
    logic [SPAD_RD_LATENCY-1:0] stage_written_q;
    logic [SPAD_RD_LATENCY-1:0] fire_written_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written_q       <= '0;
        stage_written_q <= '0;
        fire_written_q  <= '0;
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (wgt_dma_write[p][s]) begin
            written_q[s][wgt_dma_addr] <= 1'b1;
          end
        end
        stage_written_q <= {stage_written_q[SPAD_RD_LATENCY-2:0],
                            wgt_stage_ready[p] && written_q[wgt_stage_sub[p]][wgt_stage_addr[p]]};
        fire_written_q  <= {fire_written_q[SPAD_RD_LATENCY-2:0],
                            wgt_fire_ready[p] && written_q[wgt_fire_sub[p]][wgt_fire_addr[p]]};
      end
    end

    a_rvalid_known :
    assert property (!$isunknown({wgt_stage_rvalid[p], wgt_fire_rvalid[p]}));

    a_stage_rdata_known :
    assert property ((wgt_stage_rvalid[p] && stage_written_q[SPAD_RD_LATENCY-1])
      |-> !$isunknown(wgt_stage_rdata[p]));

    a_fire_rdata_known :
    assert property ((wgt_fire_rvalid[p] && fire_written_q[SPAD_RD_LATENCY-1])
      |-> !$isunknown(wgt_fire_rdata[p]));

  end

endmodule

bind cmb_spad cmb_spad_chk #(
    .NUM_PE    (NUM_PE),
    .EVT_PORTS (EVT_PORTS),
    .READ_PORTS(READ_PORTS)
) u_cmb_spad_chk (.*);
