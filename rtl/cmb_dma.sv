// DMA: AXI4 manager with the read engines, the store engine, job routing and error reporting.
module cmb_dma
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input cmb_desc_t         desc,
    input cmb_geom_t         geom,
          cmb_axi_if.mgr     axi,
          cmb_dma_ctl_if.dma ctl,
          cmb_ebank_if.req   evt_wr,
          cmb_ebank_if.req   evt_rd,
          cmb_ebank_if.req   evt_rd1,
          cmb_wbank_if.req   wgt_wr,
          cmb_seg_if.dma     seg,
          cmb_dense_if.dma   dense,
          cmb_merge_if.dma   merge,
          cmb_pebank_if.load pe_wr
);

  import cmb_pkg::*;

  localparam int NUM_CH = 5;  // read channel c uses AXI ID c
  localparam int CH_CMD = 0;
  localparam int CH_WGT = 1;
  localparam int CH_PTR = 2;
  localparam int CH_EVT = 3;
  localparam int CH_DNS = 4;
  localparam int NUM_DONE = 6;
  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // JOBS
  cmb_dma_job_t                             job;
  logic                                     job_taken;
  logic                                     fetch_start;
  logic                                     wload_start;
  logic                                     eload_start;
  logic                                     store_job_valid;
  logic                                     store_job_ready;
  logic                                     fetch_busy;
  logic                                     wload_busy;
  logic                                     eload_busy;
  logic                                     eload_job_ready;
  logic                                     dload_start;
  logic                                     dload_busy;
  logic                                     dstore_start;
  logic                                     dstore_busy;

  // READ ARBITER
  logic          [  NUM_CH-1:0]             req_valid;
  logic          [  NUM_CH-1:0]             req_ready;
  logic          [  NUM_CH-1:0][AXI_AW-1:0] req_addr;
  logic          [  NUM_CH-1:0][       7:0] req_len;
  logic          [  NUM_CH-1:0]             beat_valid;
  logic          [  NUM_CH-1:0]             beat_ready;
  logic          [  AXI_DW-1:0]             beat_data;
  logic                                     beat_error;
  logic          [  NUM_CH-1:0]             rd_deferred;
  logic                                     fetch_deferred;
  logic                                     wload_deferred;
  logic                                     rd_error;
  cmb_err_e                                 rd_error_cause;
  cmb_chan_e                                rd_error_chan;
  logic          [  AXI_AW-1:0]             rd_error_addr;
  logic          [   OUT_W-1:0]             rd_outstanding;
  logic                                     rd_idle;
  logic                                     halt;
  logic                                     rd_stop;

  // DONES
  logic          [NUM_DONE-1:0]             done_req;
  logic          [NUM_DONE-1:0]             done_grant;
  cmb_dma_done_t [NUM_DONE-1:0]             done_src;
  cmb_dma_done_t                            done_pick;
  logic                                     done_valid_q;
  cmb_dma_done_t                            done_q;

  // ERRORS
  logic                                     eload_error;
  logic                                     dload_error;
  logic                                     dstore_error;
  cmb_err_e                                 dstore_error_cause;
  logic          [  AXI_AW-1:0]             dstore_error_addr;
  logic                                     dstore_idle;
  logic                                     store_error;
  cmb_err_e                                 store_error_cause;
  cmb_chan_e                                store_error_chan;
  logic          [  AXI_AW-1:0]             store_error_addr;
  logic                                     store_stop;
  logic                                     store_idle;
  logic                                     error_q;
  logic                                     error_shown_q;
  cmb_err_e                                 error_cause_q;
  cmb_chan_e                                error_chan_q;
  logic          [  AXI_AW-1:0]             error_addr_q;
  logic                                     engines_busy;

  // JOB ROUTING
  // A job waits at the port while its engine is busy. Nothing is taken
  // between an error and the flush that clears it.
  assign job = ctl.job;

  always_comb begin
    case (job.kind)
      JOB_FETCH:  job_taken = !fetch_busy;
      JOB_WLOAD:  job_taken = !wload_busy;
      JOB_ELOAD:  job_taken = eload_job_ready;
      JOB_ESTORE: job_taken = store_job_ready && !dstore_busy;
      JOB_DLOAD:  job_taken = !dload_busy;
      JOB_DSTORE: job_taken = !dstore_busy && store_idle;
      default:    job_taken = 1'b0;
    endcase
  end

  assign halt = error_q || ctl.stop;
  assign ctl.job_ready = job_taken && !halt && !flush;
  assign fetch_start = ctl.job_valid && ctl.job_ready && (job.kind == JOB_FETCH);
  assign wload_start = ctl.job_valid && ctl.job_ready && (job.kind == JOB_WLOAD);
  assign eload_start = ctl.job_valid && ctl.job_ready && (job.kind == JOB_ELOAD);
  assign dload_start = ctl.job_valid && ctl.job_ready && (job.kind == JOB_DLOAD);
  assign dstore_start = ctl.job_valid && ctl.job_ready && (job.kind == JOB_DSTORE);
  assign store_job_valid = ctl.job_valid && (job.kind == JOB_ESTORE) && !halt && !flush && !dstore_busy;

  // READ ARBITER
  // Only read-ahead jobs of the fetch and weight engines are deferred.
  assign rd_stop = halt || eload_error || dload_error || store_error || dstore_error;
  always_comb begin
    rd_deferred         = '0;
    rd_deferred[CH_CMD] = fetch_deferred;
    rd_deferred[CH_WGT] = wload_deferred;
  end

  cmb_dma_rd #(
      .NUM_CH(NUM_CH)
  ) u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .stop       (rd_stop),
      .deferred   (rd_deferred),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_addr   (req_addr),
      .req_len    (req_len),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_error (beat_error),
      .arid       (axi.arid),
      .araddr     (axi.araddr),
      .arlen      (axi.arlen),
      .arvalid    (axi.arvalid),
      .arready    (axi.arready),
      .rid        (axi.rid),
      .rdata      (axi.rdata),
      .rresp      (axi.rresp),
      .rlast      (axi.rlast),
      .rvalid     (axi.rvalid),
      .rready     (axi.rready),
      .error      (rd_error),
      .error_cause(rd_error_cause),
      .error_chan (rd_error_chan),
      .error_addr (rd_error_addr),
      .outstanding(rd_outstanding),
      .idle       (rd_idle)
  );

  assign axi.arsize  = SIZE_16B;
  assign axi.arburst = BURST_INCR;

  // DENSE LOAD
  // The loader reads the descriptor directly. Its last load ends before the layer's last
  // dispatch, and a layer's input is never loaded before the layer starts.
  cmb_dma_dense u_dense (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .stop       (rd_stop),
      .row_stride (desc.dense_row_stride),
      .pixel_bytes(desc.dense_pixel_bytes),
      .in_c       (desc.in_c[EV_CHAN_W:0]),
      .start      (dload_start),
      .job        (job),
      .busy       (dload_busy),
      .done_valid (done_req[4]),
      .done_ready (done_grant[4]),
      .done       (done_src[4]),
      .error      (dload_error),
      .ar_valid   (req_valid[CH_DNS]),
      .ar_ready   (req_ready[CH_DNS]),
      .ar_addr    (req_addr[CH_DNS]),
      .ar_len     (req_len[CH_DNS]),
      .beat_valid (beat_valid[CH_DNS]),
      .beat_ready (beat_ready[CH_DNS]),
      .beat_data  (beat_data),
      .dense      (dense)
  );

  // COMMAND FETCH
  cmb_dma_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .stop       (halt),
      .start      (fetch_start),
      .job        (job),
      .busy       (fetch_busy),
      .deferred   (fetch_deferred),
      .done_valid (done_req[0]),
      .done_ready (done_grant[0]),
      .done       (done_src[0]),
      .ar_valid   (req_valid[CH_CMD]),
      .ar_ready   (req_ready[CH_CMD]),
      .ar_addr    (req_addr[CH_CMD]),
      .ar_len     (req_len[CH_CMD]),
      .beat_valid (beat_valid[CH_CMD]),
      .beat_ready (beat_ready[CH_CMD]),
      .beat_data  (beat_data),
      .beat_error (beat_error),
      .beat_cause (rd_error_cause),
      .beat_chan  (rd_error_chan),
      .beat_addr  (rd_error_addr),
      .fetch_valid(ctl.fetch_valid),
      .fetch_data (ctl.fetch_data),
      .fetch_last (ctl.fetch_last)
  );

  // WEIGHT LOAD
  cmb_dma_wload #(
      .NUM_PE(NUM_PE)
  ) u_wload (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .stop       (halt),
      .start      (wload_start),
      .job        (job),
      .busy       (wload_busy),
      .deferred   (wload_deferred),
      .done_valid (done_req[1]),
      .done_ready (done_grant[1]),
      .done       (done_src[1]),
      .ar_valid   (req_valid[CH_WGT]),
      .ar_ready   (req_ready[CH_WGT]),
      .ar_addr    (req_addr[CH_WGT]),
      .ar_len     (req_len[CH_WGT]),
      .beat_valid (beat_valid[CH_WGT]),
      .beat_ready (beat_ready[CH_WGT]),
      .beat_data  (beat_data),
      .beat_error (beat_error),
      .beat_cause (rd_error_cause),
      .beat_chan  (rd_error_chan),
      .beat_addr  (rd_error_addr),
      .wgt_valid  (wgt_wr.valid),
      .wgt_ready  (wgt_wr.ready),
      .wgt_pe_mask(wgt_wr.pe_mask),
      .wgt_sub    (wgt_wr.sub),
      .wgt_addr   (wgt_wr.addr),
      .wgt_wdata  (wgt_wr.wdata)
  );

  // EVENT LOAD
  cmb_dma_eload #(
      .PE_BANKS(NUM_PE)
  ) u_eload (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (flush),
      .stop          (halt),
      .chan_major    (merge.active ? merge.chan_major : desc.ctrl.in_chan_major),
      .depthwise     (!merge.active && (desc.ctrl.mode == MODE_DW)),
      .out_c         (desc.out_c),
      .command_fetch (fetch_start),
      .start         (eload_start),
      .job           (job),
      .job_ready     (eload_job_ready),
      .busy          (eload_busy),
      .done_valid    (done_req[2]),
      .done_ready    (done_grant[2]),
      .done          (done_src[2]),
      .error         (eload_error),
      .ptr_ar_valid  (req_valid[CH_PTR]),
      .ptr_ar_ready  (req_ready[CH_PTR]),
      .ptr_ar_addr   (req_addr[CH_PTR]),
      .ptr_ar_len    (req_len[CH_PTR]),
      .ptr_beat_valid(beat_valid[CH_PTR]),
      .ptr_beat_ready(beat_ready[CH_PTR]),
      .ptr_beat_data (beat_data),
      .evt_ar_valid  (req_valid[CH_EVT]),
      .evt_ar_ready  (req_ready[CH_EVT]),
      .evt_ar_addr   (req_addr[CH_EVT]),
      .evt_ar_len    (req_len[CH_EVT]),
      .evt_beat_valid(beat_valid[CH_EVT]),
      .evt_beat_ready(beat_ready[CH_EVT]),
      .evt_beat_data (beat_data),
      .wr_valid      (evt_wr.valid),
      .wr_ready      (evt_wr.ready),
      .wr_bank       (evt_wr.bank),
      .wr_addr       (evt_wr.addr),
      .wr_data       (evt_wr.wdata),
      .pe_wr_valid   (pe_wr.wr_valid),
      .pe_wr_ready   (pe_wr.wr_ready),
      .pe_wr_addr    (pe_wr.wr_addr),
      .pe_wr_data    (pe_wr.wr_data),
      .pe_words      (pe_wr.wr_words),
      .pe_loaded     (pe_wr.wr_done)
  );

  assign evt_wr.write = 1'b1;

  // STORE PLACEMENT
  // The store's fields are registered when it takes a job, so that its burst former starts from
  // flops. A merge brings its own output list and ring, because the descriptor and geometry still
  // hold the previous layer's. Every job in flight belongs to the same layer or merge, so a
  // second job loads the same values again.
  logic      store_start;
  cmb_desc_t store_desc_q;  // the fields of the store, the rest stay zero
  cmb_geom_t store_geom_q;

  assign store_start = store_job_valid && store_job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_desc_q <= '0;
      store_geom_q <= '0;
    end else if (store_start) begin
      if (merge.active) begin
        store_desc_q.out_region_lo    <= merge.out_region[31:0];
        store_desc_q.out_region_hi    <= 32'(merge.out_region[AXI_AW-1:32]);
        store_desc_q.out_ptab_lo      <= merge.out_ptab[31:0];
        store_desc_q.out_ptab_hi      <= 32'(merge.out_ptab[AXI_AW-1:32]);
        store_desc_q.out_region_bytes <= merge.out_region_bytes;
        store_desc_q.ring_bank        <= EVT_BANK_W'(MERGE_RING_BANK);
        store_desc_q.ring_banks_log2  <= 3'(MERGE_RING_LOG2);
        store_geom_q.out_strips       <= merge.strips;
        store_geom_q.slices           <= merge.slices;
        store_geom_q.pooled_h         <= merge.rows;
      end else begin
        store_desc_q.out_region_lo    <= desc.out_region_lo;
        store_desc_q.out_region_hi    <= desc.out_region_hi;
        store_desc_q.out_ptab_lo      <= desc.out_ptab_lo;
        store_desc_q.out_ptab_hi      <= desc.out_ptab_hi;
        store_desc_q.out_region_bytes <= desc.out_region_bytes;
        store_desc_q.ring_bank        <= desc.ring_bank;
        store_desc_q.ring_banks_log2  <= desc.ring_banks_log2;
        store_geom_q.out_strips       <= geom.out_strips;
        store_geom_q.slices           <= geom.slices;
        store_geom_q.pooled_h         <= geom.pooled_h;
      end
    end
  end

  // WRITE CHANNELS
  // The store engine and the dense store never run together: each takes its job only while the
  // other is idle. Responses go by ID.
  logic [  AXI_IDW-1:0] st_awid;
  logic [   AXI_AW-1:0] st_awaddr;
  logic [          7:0] st_awlen;
  logic                 st_awvalid;
  logic [   AXI_DW-1:0] st_wdata;
  logic [AXI_STRBW-1:0] st_wstrb;
  logic                 st_wlast;
  logic                 st_wvalid;
  logic                 st_bvalid;
  logic [   AXI_AW-1:0] dw_awaddr;
  logic [          7:0] dw_awlen;
  logic                 dw_awvalid;
  logic [   AXI_DW-1:0] dw_wdata;
  logic [AXI_STRBW-1:0] dw_wstrb;
  logic                 dw_wlast;
  logic                 dw_wvalid;
  logic                 dw_bvalid;
  logic                 dense_b;

  assign dense_b     = (axi.bid == AXI_IDW'(CHAN_DENSE_WR));
  assign st_bvalid   = axi.bvalid && !dense_b;
  assign dw_bvalid   = axi.bvalid && dense_b && axi.bready;

  assign axi.awid    = dstore_busy ? AXI_IDW'(CHAN_DENSE_WR) : st_awid;
  assign axi.awaddr  = dstore_busy ? dw_awaddr : st_awaddr;
  assign axi.awlen   = dstore_busy ? dw_awlen : st_awlen;
  assign axi.awvalid = dstore_busy ? dw_awvalid : st_awvalid;
  assign axi.wdata   = dstore_busy ? dw_wdata : st_wdata;
  assign axi.wstrb   = dstore_busy ? dw_wstrb : st_wstrb;
  assign axi.wlast   = dstore_busy ? dw_wlast : st_wlast;
  assign axi.wvalid  = dstore_busy ? dw_wvalid : st_wvalid;

  // EVENT STORE
  assign store_stop  = halt || rd_error || eload_error || dload_error || dstore_error;

  cmb_dma_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .desc       (store_desc_q),
      .geom       (store_geom_q),
      .job_valid  (store_job_valid),
      .job_ready  (store_job_ready),
      .job        (job),
      .done_valid (done_req[3]),
      .done_ready (done_grant[3]),
      .done       (done_src[3]),
      .seg        (seg),
      .ring_rd    (evt_rd),
      .ring_rd1   (evt_rd1),
      .awid       (st_awid),
      .awaddr     (st_awaddr),
      .awlen      (st_awlen),
      .awvalid    (st_awvalid),
      .awready    (axi.awready && !dstore_busy),
      .wdata      (st_wdata),
      .wstrb      (st_wstrb),
      .wlast      (st_wlast),
      .wvalid     (st_wvalid),
      .wready     (axi.wready && !dstore_busy),
      .bid        (axi.bid),
      .bresp      (axi.bresp),
      .bvalid     (st_bvalid),
      .bready     (axi.bready),
      .stop       (store_stop),
      .error      (store_error),
      .error_cause(store_error_cause),
      .error_chan (store_error_chan),
      .error_addr (store_error_addr),
      .idle       (store_idle)
  );

  assign axi.awsize  = SIZE_16B;
  assign axi.awburst = BURST_INCR;

  // DENSE STORE
  cmb_dma_dense_wr u_dense_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .stop       (halt || rd_error || eload_error || dload_error || store_error),
      .start      (dstore_start),
      .job        (job),
      .busy       (dstore_busy),
      .done_valid (done_req[5]),
      .done_ready (done_grant[5]),
      .done       (done_src[5]),
      .in_valid   (merge.dense_valid),
      .in_ready   (merge.dense_ready),
      .in_data    (merge.dense_data),
      .in_strb    (merge.dense_strb),
      .awaddr     (dw_awaddr),
      .awlen      (dw_awlen),
      .awvalid    (dw_awvalid),
      .awready    (axi.awready && dstore_busy),
      .wdata      (dw_wdata),
      .wstrb      (dw_wstrb),
      .wlast      (dw_wlast),
      .wvalid     (dw_wvalid),
      .wready     (axi.wready && dstore_busy),
      .bvalid     (dw_bvalid),
      .bresp      (axi.bresp),
      .error      (dstore_error),
      .error_cause(dstore_error_cause),
      .error_addr (dstore_error_addr),
      .idle       (dstore_idle)
  );

  // COMPLETIONS
  // One completion a cycle. Engines hold theirs until granted.
  cmb_rr_arb #(
      .NUM_REQ(NUM_DONE)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .req    (done_req),
      .advance(1'b1),
      .grant  (done_grant)
  );

  always_comb begin
    done_pick = '0;
    for (int d = 0; d < NUM_DONE; d++) begin
      if (done_grant[d]) begin
        done_pick = done_src[d];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= |done_req;
      done_q       <= done_pick;
    end
  end

  assign ctl.done_valid = done_valid_q;
  assign ctl.done       = done_q;

  // ERRORS
  // The first error wins. It is shown once every read and write in flight has
  // finished, and it stays until flush.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      error_q       <= 1'b0;
      error_shown_q <= 1'b0;
      error_cause_q <= ERR_NONE;
      error_chan_q  <= CHAN_NONE;
      error_addr_q  <= '0;
    end else begin
      if (!error_q) begin
        if (rd_error) begin
          error_q       <= 1'b1;
          error_cause_q <= rd_error_cause;
          error_chan_q  <= rd_error_chan;
          error_addr_q  <= rd_error_addr;
        end else if (eload_error || dload_error) begin
          error_q       <= 1'b1;
          error_cause_q <= ERR_IBUF_OVERFLOW;
          error_chan_q  <= CHAN_NONE;
          error_addr_q  <= '0;
        end else if (store_error) begin
          // An output region overflow is found on chip, so it names no channel or burst.
          error_q       <= 1'b1;
          error_cause_q <= store_error_cause;
          error_chan_q  <= (store_error_cause == ERR_OUT_OVERFLOW) ? CHAN_NONE : store_error_chan;
          error_addr_q  <= (store_error_cause == ERR_OUT_OVERFLOW) ? '0 : store_error_addr;
        end else if (dstore_error) begin
          error_q       <= 1'b1;
          error_cause_q <= dstore_error_cause;
          error_chan_q  <= CHAN_DENSE_WR;
          error_addr_q  <= dstore_error_addr;
        end
      end
      if (error_q && rd_idle && store_idle && dstore_idle) begin
        error_shown_q <= 1'b1;
      end
    end
  end

  assign ctl.error = error_shown_q;
  assign ctl.error_cause = error_shown_q ? error_cause_q : ERR_NONE;
  assign ctl.error_chan = error_shown_q ? error_chan_q : CHAN_NONE;
  assign ctl.error_addr = error_shown_q ? error_addr_q : '0;

  // IDLE
  assign engines_busy = fetch_busy || wload_busy || eload_busy || dload_busy || dstore_busy;
  assign ctl.idle     = !engines_busy && rd_idle && store_idle && dstore_idle && !done_valid_q
                        && (done_req == '0)
                        && (!error_q || error_shown_q);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;  // the count is for the checker, and the layer has fields of other units
  assign unused_inputs = (|rd_outstanding) ^ (^{desc, geom});
  // verilator lint_on UNUSEDSIGNAL

endmodule
