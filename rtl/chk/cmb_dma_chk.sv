// Assertions of the DMA: AXI manager rules, handshakes and error behaviour.
module cmb_dma_chk
  import cmb_pkg::AXI_IDW, cmb_pkg::AXI_AW, cmb_pkg::EVT_BANK_W, cmb_pkg::EVT_AW, cmb_pkg::EVT_WORD_W;
  import cmb_pkg::WGT_AW, cmb_pkg::WGT_WORD_W, cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_dma_done_t;
  import cmb_pkg::cmb_err_e;
  import cmb_pkg::cmb_chan_e, cmb_pkg::AXI_DW, cmb_pkg::AXI_STRBW;
#(
    parameter int NUM_PE = 16,
    parameter int NUM_CH = 5,
    parameter int OUT_W  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // AXI READ ADDRESS
    input logic                 arvalid,
    input logic                 arready,
    input logic [  AXI_IDW-1:0] arid,
    input logic [   AXI_AW-1:0] araddr,
    input logic [          7:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 rready,
    input logic                 awvalid,
    input logic                 awready,
    input logic [  AXI_IDW-1:0] awid,
    input logic [   AXI_AW-1:0] awaddr,
    input logic [          7:0] awlen,
    input logic                 wvalid,
    input logic                 wready,
    input logic [   AXI_DW-1:0] wdata,
    input logic [AXI_STRBW-1:0] wstrb,
    input logic                 wlast,
    input logic [    OUT_W-1:0] outstanding,

    // READ REQUESTS
    input logic [NUM_CH-1:0]             req_valid,
    input logic [NUM_CH-1:0]             req_ready,
    input logic [NUM_CH-1:0][AXI_AW-1:0] req_addr,
    input logic [NUM_CH-1:0][       7:0] req_len,
    input logic                          dload_run_valid,  // row run to the dense loader's burst former
    input logic                          dload_run_ready,

    // DENSE TRANSFERS
    input logic              dense_busy,   // dense store running
    input logic              dload_busy,
    input logic [      95:0] dload_fields, // row stride, pixel bytes and channels of the layer
    input logic              store_idle,
    input logic              dense_idle,   // dense store quiet on AXI
    input logic              dense_halt,   // stop or error seen by the dense store
    input logic              dense_valid,  // beats to ingest
    input logic              dense_ready,
    input logic              dense_last,
    input logic [AXI_DW-1:0] dense_data,
    input logic              dload_start,

    // JOBS AND COMPLETIONS
    input logic          job_valid,
    input logic          job_ready,
    input cmb_dma_job_t  job,
    input logic          done_valid,
    // The checks read the error fields of a done only.
    // verilator lint_off UNUSEDSIGNAL
    input cmb_dma_done_t done,
    // verilator lint_on UNUSEDSIGNAL
    input logic          fetch_valid,
    input logic          fetch_last,

    // ERRORS
    input logic                   error_q,      // first error taken, not yet flushed
    input logic                   error,
    input cmb_err_e               error_cause,
    input cmb_chan_e              error_chan,
    input logic      [AXI_AW-1:0] error_addr,
    input logic                   idle,

    // SCRATCHPAD WRITES
    input logic                  evt_valid,
    input logic                  evt_ready,
    input logic [EVT_BANK_W-1:0] evt_bank,
    input logic [    EVT_AW-1:0] evt_addr,
    input logic [EVT_WORD_W-1:0] evt_wdata,
    input logic                  wgt_valid,
    input logic                  wgt_ready,
    input logic [    NUM_PE-1:0] wgt_pe_mask,
    input logic                  wgt_sub,
    input logic [    WGT_AW-1:0] wgt_addr,
    input logic [WGT_WORD_W-1:0] wgt_wdata,

    // PER-PE BANK WRITES
    input logic [NUM_PE-1:0]                 pe_valid,
    input logic [NUM_PE-1:0]                 pe_ready,
    input logic [NUM_PE-1:0][    EVT_AW-1:0] pe_addr,
    input logic [NUM_PE-1:0][EVT_WORD_W-1:0] pe_wdata,

    // DENSE STORE RESPONSES
    input logic dense_bvalid,
    input logic dense_addr_queued
);

  import cmb_pkg::*;

  localparam int PE_BANK_W = $clog2(NUM_PE);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // A burst stays in its 4 KB page while its last beat index does not pass 255.
  function automatic logic crosses_4k(logic [7:0] page_beat, logic [7:0] len);
    return (9'(page_beat) + 9'(len)) > 9'd255;
  endfunction

  // LAYER FIELDS
  // The dense loader reads the stride, pixel size and channels of the descriptor while it runs.
  a_dload_fields_stable :
  assert property (rst_n_q && dload_busy && $past(dload_busy) |-> $stable(dload_fields));

  // RESET
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !arvalid && !rready);

  // READ BURSTS
  a_ar_held :
  assert property (arvalid && !arready |=> arvalid);

  a_ar_stable :
  assert property (arvalid && !arready |=> $stable({arid, araddr, arlen, arsize, arburst}));

  a_ar_size :
  assert property (arvalid |-> (arsize == 3'd4) && (arburst == 2'b01));

  a_ar_length :
  assert property (arvalid |-> (int'(arlen) < MAX_BURST));

  a_ar_aligned :
  assert property (arvalid |-> (araddr[3:0] == '0));

  a_ar_4k :
  assert property (arvalid |-> !crosses_4k(araddr[11:4], arlen));

  a_ar_channel :
  assert property (arvalid |-> (arid <= AXI_IDW'(CHAN_DENSE_RD)));

  a_outstanding :
  assert property (outstanding <= OUT_W'(MAX_OUTSTANDING));

  // BURST REQUESTS
  // A burst offered to the read port, and a row run offered to the dense loader's burst former,
  // are held through a stop too. Only a flush or reset withdraws them.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_req
    a_req_held :
    assert property (req_valid[c] && !req_ready[c] && !flush |=> req_valid[c] && $stable(
        {req_addr[c], req_len[c]}
    ));
  end

  a_dload_run_held :
  assert property (dload_run_valid && !dload_run_ready && !flush |=> dload_run_valid);

  // NOTHING NEW AFTER AN ERROR
  // A request already offered stays until taken, as AXI requires.
  a_no_ar_after_error :
  assert property (error_q && !arvalid && !flush |=> !arvalid);

  a_no_aw_after_error :
  assert property (rst_n_q && error_q && $past(error_q) && !awvalid && !flush |=> !awvalid);

  a_reads_drain :
  assert property (error && !flush |-> (outstanding == '0));

  // ERROR REPORT
  a_error_held :
  assert property (error && !flush |=> error && $stable({error_cause, error_chan, error_addr}));

  a_error_cleared :
  assert property (flush |=> !error);

  a_error_cause :
  assert property (error |-> (error_cause != ERR_NONE));

  // Only the fetch and weight engines run deferred jobs, and a failing one names an AXI error
  // and the aligned start of its burst.
  a_deferred_error :
  assert property (done_valid && (done.err_cause != ERR_NONE)
                   |-> done.error && (done.err_cause inside {ERR_AXI_SLVERR, ERR_AXI_DECERR})
                       && (done.err_chan inside {CHAN_CMD, CHAN_WEIGHT})
                       && (done.err_addr[3:0] == '0));

  a_idle_quiet :
  assert property (idle |-> (outstanding == '0) && !done_valid);

  // JOB PORT
  a_job_held :
  assert property (job_valid && !job_ready && !flush |=> job_valid && $stable(job));

  a_job_kind :
  assert property (job_valid |-> (job.kind <= JOB_DSTORE));

  // WRITE CHANNELS
  a_aw_held :
  assert property (awvalid && !awready && !flush |=> awvalid && $stable({awid, awaddr, awlen}));

  a_w_held :
  assert property (wvalid && !wready && !flush |=> wvalid && $stable({wdata, wstrb, wlast}));

  a_aw_dense :
  assert property (awvalid && (awid == AXI_IDW'(CHAN_DENSE_WR)) |-> (awaddr[3:0] == '0)
                   && (int'(awlen) < MAX_BURST) && !crosses_4k(
      awaddr[11:4], awlen
  ));

  // Only the dense vector writes partial beats, and the event store never runs beside it.
  a_partial_dense :
  assert property (wvalid && (wstrb != '1) |-> dense_busy);

  a_dense_alone :
  assert property (dense_busy |-> store_idle);

  a_dense_id :
  assert property (awvalid && dense_busy |-> (awid == AXI_IDW'(CHAN_DENSE_WR)));

  // DENSE STORE IDLE
  // The flush waits for the dense store's idle, so no address may be offered and no beat owed.
  logic [9:0] dense_owed_q;  // W beats of accepted dense addresses not yet sent

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dense_owed_q <= '0;
    end else begin
      dense_owed_q <= dense_owed_q
                      + ((awvalid && awready && dense_busy) ? 10'(awlen) + 10'd1 : 10'd0)
                      - 10'(wvalid && wready && dense_busy);
    end
  end

  a_dense_idle :
  assert property (dense_busy && dense_idle |-> !awvalid && (dense_owed_q == '0));

  // Once halted, the dense store sends the beats it owes without waiting for the merge.
  logic dense_halted_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) dense_halted_q <= 1'b0;
    else dense_halted_q <= dense_busy && (dense_halted_q || dense_halt);
  end

  a_dense_drain :
  assert property (dense_halted_q && (dense_owed_q != '0) |-> wvalid);

  // DENSE INGEST BEATS
  // A beat offered to ingest is held until taken, through a stop too. Only a flush or reset
  // withdraws it.
  a_dense_held :
  assert property (dense_valid && !dense_ready && !flush |=> dense_valid && $stable(dense_last));

  // The end of a job carries no data, so only a data beat must keep its data.
  a_dense_data_held :
  assert property (dense_valid && !dense_ready && !dense_last && !flush |=> $stable(dense_data));

  a_dense_start_quiet :
  assert property (dload_start |-> !dense_valid);

  a_fetch_last :
  assert property (fetch_last |-> fetch_valid);

  // SCRATCHPAD HANDSHAKES
  // A word waiting for its bank is held through a stop too, and only a flush or reset withdraws
  // it.
  a_evt_held :
  assert property (evt_valid && !evt_ready && !flush |=> evt_valid && $stable(
      {evt_bank, evt_addr, evt_wdata}
  ));

  a_wgt_held :
  assert property (wgt_valid && !wgt_ready && !flush |=> wgt_valid && $stable(
      {wgt_pe_mask, wgt_sub, wgt_addr, wgt_wdata}
  ));

  a_wgt_mask :
  assert property (wgt_valid |-> (wgt_pe_mask != '0));

  // Every written event word holds its events first and null fillers after.
  for (genvar e = 1; e < EVT_PER_WORD; e++) begin : g_evt_fill
    a_evt_packed :
    assert property (evt_valid |-> (evt_wdata[32*e+:32] == '0) || (evt_wdata[32*(e-1)+:32] != '0));
  end

  a_evt_not_empty :
  assert property (evt_valid |-> (evt_wdata[31:0] != '0));

  // PER-PE BANK WRITES
  // A bank holds the events of its own channels only, packed from the low event.
  for (genvar b = 0; b < NUM_PE; b++) begin : g_pe_bank
    a_pe_held :
    assert property (pe_valid[b] && !pe_ready[b] |=> pe_valid[b] && $stable(
        {pe_addr[b], pe_wdata[b]}
    ));

    a_pe_not_empty :
    assert property (pe_valid[b] |-> (pe_wdata[b][31:0] != '0));

    for (genvar e = 0; e < EVT_PER_WORD; e++) begin : g_event
      if (e > 0) begin : g_fill
        a_pe_packed :
        assert property (pe_valid[b] |-> (pe_wdata[b][32*e+:32] == '0) || (pe_wdata[b][32*(e-1)+:32] != '0));
      end

      a_pe_channel :
      assert property (pe_valid[b] && (pe_wdata[b][32*e+:32] != '0)
                       |-> (pe_wdata[b][32*e+12+:PE_BANK_W] == PE_BANK_W'(b)));
    end
  end

  // DENSE STORE RESPONSES
  // A failing response takes its address from a queue without reset, so every response must
  // find the address of its burst there.
  a_dense_response_queued :
  assert property (dense_bvalid |-> dense_addr_queued);

  // Not for the simulator's own use: the point is seen in every error test.
  c_error_with_reads :
  cover property (error_q && (outstanding > OUT_W'(1)));

endmodule

bind cmb_dma cmb_dma_chk #(
    .NUM_PE(NUM_PE),
    .NUM_CH(NUM_CH),
    .OUT_W ($clog2(cmb_pkg::MAX_OUTSTANDING + 1))
) u_cmb_dma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .arid       (axi.arid),
    .araddr     (axi.araddr),
    .arlen      (axi.arlen),
    .arsize     (axi.arsize),
    .arburst    (axi.arburst),
    .rready     (axi.rready),
    .awvalid    (axi.awvalid),
    .awready    (axi.awready),
    .awid       (axi.awid),
    .awaddr     (axi.awaddr),
    .awlen      (axi.awlen),
    .wvalid     (axi.wvalid),
    .wready     (axi.wready),
    .wdata      (axi.wdata),
    .wstrb      (axi.wstrb),
    .wlast      (axi.wlast),
    .outstanding(rd_outstanding),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_addr   (req_addr),
    .req_len    (req_len),
    .dload_run_valid(u_dense.run_valid),
    .dload_run_ready(u_dense.run_ready),
    .dense_busy (dstore_busy),
    .dload_busy (dload_busy),
    .dload_fields({desc.dense_row_stride, desc.dense_pixel_bytes, 32'(desc.in_c)}),
    .store_idle (store_idle),
    .dense_idle (dstore_idle),
    .dense_halt (halt || rd_error || eload_error || dload_error || store_error || dstore_error),
    .dense_valid(dense.valid),
    .dense_ready(dense.ready),
    .dense_last (dense.last),
    .dense_data (dense.data),
    .dload_start(dload_start),
    .job_valid  (ctl.job_valid),
    .job_ready  (ctl.job_ready),
    .job        (ctl.job),
    .done_valid (ctl.done_valid),
    .done       (ctl.done),
    .fetch_valid(ctl.fetch_valid),
    .fetch_last (ctl.fetch_last),
    .error_q    (error_q),
    .error      (ctl.error),
    .error_cause(ctl.error_cause),
    .error_chan (ctl.error_chan),
    .error_addr (ctl.error_addr),
    .idle       (ctl.idle),
    .evt_valid  (evt_wr.valid),
    .evt_ready  (evt_wr.ready),
    .evt_bank   (evt_wr.bank),
    .evt_addr   (evt_wr.addr),
    .evt_wdata  (evt_wr.wdata),
    .wgt_valid  (wgt_wr.valid),
    .wgt_ready  (wgt_wr.ready),
    .wgt_pe_mask(wgt_wr.pe_mask),
    .wgt_sub    (wgt_wr.sub),
    .wgt_addr   (wgt_wr.addr),
    .wgt_wdata  (wgt_wr.wdata),
    .pe_valid   (pe_wr.wr_valid),
    .pe_ready   (pe_wr.wr_ready),
    .pe_addr    (pe_wr.wr_addr),
    .pe_wdata   (pe_wr.wr_data),
    .dense_bvalid     (u_dense_wr.bvalid),
    .dense_addr_queued(u_dense_wr.u_addrs.out_valid)
);
