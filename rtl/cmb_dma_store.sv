// DMA store engine: packs fire's output ring into DRAM event packets and writes the tile pointer table.
module cmb_dma_store
  import cmb_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      flush,
    input cmb_desc_t desc,
    input cmb_geom_t geom,

    // JOBS
    input  logic          job_valid,
    output logic          job_ready,
    input  cmb_dma_job_t  job,
    output logic          done_valid,
    input  logic          done_ready,
    output cmb_dma_done_t done,

    // FIRE AND OUTPUT RING
    cmb_seg_if.dma   seg,
    cmb_ebank_if.req ring_rd,
    cmb_ebank_if.req ring_rd1,

    // AXI WRITE CHANNELS
    output logic [  AXI_IDW-1:0] awid,
    output logic [   AXI_AW-1:0] awaddr,
    output logic [          7:0] awlen,
    output logic                 awvalid,
    input  logic                 awready,
    output logic [   AXI_DW-1:0] wdata,
    output logic [AXI_STRBW-1:0] wstrb,
    output logic                 wlast,
    output logic                 wvalid,
    input  logic                 wready,
    input  logic [  AXI_IDW-1:0] bid,
    input  logic [          1:0] bresp,
    input  logic                 bvalid,
    output logic                 bready,

    // STATUS
    input  logic                   stop,
    output logic                   error,
    output cmb_err_e               error_cause,
    output cmb_chan_e              error_chan,
    output logic      [AXI_AW-1:0] error_addr,
    output logic                   idle
);

  import cmb_dma_store_pkg::*;

  // Flush returns every stage to its reset state.
  logic run_rst_n;
  assign run_rst_n = rst_n && !flush;

  // DESCRIPTOR FIELDS
  // Read directly, not copied. A layer completes only after the store has its last B response,
  // and the next descriptor replaces this one after that.
  logic [AXI_AW-1:0] out_region;
  logic [AXI_AW-1:0] out_ptab;

  assign out_region = {desc.out_region_hi[AXI_AW-33:0], desc.out_region_lo};
  assign out_ptab   = {desc.out_ptab_hi[AXI_AW-33:0], desc.out_ptab_lo};

  // JOB SLOTS
  logic         [      SLOTS-1:0]      slot_valid_q;
  logic         [      SLOTS-1:0][3:0] slot_tag_q;
  logic         [      SLOTS-1:0]      slot_first_q;
  logic         [      SLOTS-1:0][7:0] slot_records_q;
  logic         [      SLOTS-1:0]      read_done_q;
  logic         [      SLOTS-1:0]      data_done_q;
  logic         [      SLOTS-1:0]      ptr_done_q;
  logic                                alloc_slot_q;
  logic                                read_slot_q;
  logic                                done_slot_q;
  logic                                done_pend_q;
  logic                                bready_q;
  logic                                running_q;

  logic                                job_fire;
  logic                                done_fire;
  logic                                read_active;
  logic                                read_taken;
  logic                                halt;
  logic                                reader_quiet;
  logic                                writes_idle;

  logic                                data_done_valid;
  logic                                data_done_slot;
  logic                                ptr_done_valid;
  logic                                ptr_done_slot;
  logic         [      SLOTS-1:0]      slot_quiet;

  // STAGE LINKS
  logic                                word_valid;
  logic                                word_ready;
  store_word_t                         word;
  logic                                rec_valid;
  logic                                rec_ready;
  store_rec_t                          rec;
  logic                                chunk_valid;
  logic                                chunk_ready;
  store_chunk_t                        chunk;
  logic                                tile_valid;
  logic                                tile_ready;
  store_tile_t                         tile;
  logic                                beat_valid;
  logic                                beat_ready;
  logic         [     AXI_DW-1:0]      beat_data;
  logic                                bound_valid;
  logic                                bound_ready;
  logic         [JOB_BEATS_W-1:0]      bound_beats;
  logic                                ptr_valid;
  logic                                ptr_ready;
  store_ptr_t                          ptr;

  assign job_ready = running_q && !flush && !slot_valid_q[alloc_slot_q] && !halt;
  assign job_fire    = job_valid && job_ready;
  assign done_fire   = done_valid && done_ready;
  assign read_active = slot_valid_q[read_slot_q] && !read_done_q[read_slot_q];

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      slot_valid_q   <= '0;
      slot_tag_q     <= '0;
      slot_first_q   <= '0;
      slot_records_q <= '0;
      read_done_q    <= '0;
      data_done_q    <= '0;
      ptr_done_q     <= '0;
      alloc_slot_q   <= 1'b0;
      read_slot_q    <= 1'b0;
      done_slot_q    <= 1'b0;
      done_pend_q    <= 1'b0;
    end else begin
      if (job_fire) begin
        slot_valid_q[alloc_slot_q]   <= 1'b1;
        slot_tag_q[alloc_slot_q]     <= job.tag;
        slot_first_q[alloc_slot_q]   <= job.first_of_layer;
        slot_records_q[alloc_slot_q] <= job.records;
        read_done_q[alloc_slot_q]    <= 1'b0;
        data_done_q[alloc_slot_q]    <= 1'b0;
        ptr_done_q[alloc_slot_q]     <= 1'b0;
        alloc_slot_q                 <= !alloc_slot_q;
      end

      if (read_taken) begin
        read_done_q[read_slot_q] <= 1'b1;
        read_slot_q              <= !read_slot_q;
      end
      if (data_done_valid) begin
        data_done_q[data_done_slot] <= 1'b1;
      end
      if (ptr_done_valid) begin
        ptr_done_q[ptr_done_slot] <= 1'b1;
      end

      // DONE
      // The done is held once raised, even if an error follows before it is taken.
      if (done_fire) begin
        done_pend_q               <= 1'b0;
        slot_valid_q[done_slot_q] <= 1'b0;
        done_slot_q               <= !done_slot_q;
      end else if (!done_pend_q && !halt && slot_valid_q[done_slot_q] && data_done_q[done_slot_q]
                   && ptr_done_q[done_slot_q] && slot_quiet[done_slot_q]) begin
        done_pend_q <= 1'b1;
      end
    end
  end

  assign done_valid     = done_pend_q;
  assign done.kind      = JOB_ESTORE;
  assign done.tag       = slot_tag_q[done_slot_q];
  assign done.events    = '0;
  assign done.error     = 1'b0;
  assign done.err_cause = ERR_NONE;
  assign done.err_chan  = CHAN_NONE;
  assign done.err_addr  = '0;

  assign idle           = writes_idle && reader_quiet && ((slot_valid_q == '0) || halt);

  // Jobs and responses are refused in reset and in the cycle it ends. A flush leaves bready up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      bready_q  <= 1'b0;
    end else begin
      running_q <= 1'b1;
      bready_q  <= 1'b1;
    end
  end

  assign bready = bready_q;

  // RING READER
  logic [1:0]                 ring_valid;
  logic [1:0][EVT_BANK_W-1:0] ring_bank;
  logic [1:0][    EVT_AW-1:0] ring_addr;

  cmb_dma_store_rd u_rd (
      .clk               (clk),
      .rst_n             (run_rst_n),
      .ring_base_bank    (desc.ring_bank),
      .ring_banks_log2   (desc.ring_banks_log2),
      .halt              (halt),
      .job_active        (read_active),
      .job_slot          (read_slot_q),
      .job_records       (slot_records_q[read_slot_q]),
      .job_first_of_layer(slot_first_q[read_slot_q]),
      .job_taken         (read_taken),
      .seg_valid         (seg.valid),
      .seg_ready         (seg.ready),
      .seg               (seg.rec),
      .free_valid        (seg.free_valid),
      .free_words        (seg.free_words),
      .ring_valid        (ring_valid),
      .ring_ready        ({ring_rd1.ready, ring_rd.ready}),
      .ring_bank         (ring_bank),
      .ring_addr         (ring_addr),
      .ring_rvalid       ({ring_rd1.rvalid, ring_rd.rvalid}),
      .ring_rdata        ({ring_rd1.rdata, ring_rd.rdata}),
      .word_valid        (word_valid),
      .word_ready        (word_ready),
      .word              (word),
      .rec_valid         (rec_valid),
      .rec_ready         (rec_ready),
      .rec               (rec),
      .quiet             (reader_quiet)
  );

  assign ring_rd.valid  = ring_valid[0];
  assign ring_rd.bank   = ring_bank[0];
  assign ring_rd.addr   = ring_addr[0];
  assign ring_rd1.valid = ring_valid[1];
  assign ring_rd1.bank  = ring_bank[1];
  assign ring_rd1.addr  = ring_addr[1];
  assign ring_rd.write  = 1'b0;
  assign ring_rd.wdata  = '0;
  assign ring_rd1.write = 1'b0;
  assign ring_rd1.wdata = '0;

  // PACKER
  cmb_dma_store_pack u_pack (
      .clk        (clk),
      .rst_n      (run_rst_n),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word       (word),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec        (rec),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk      (chunk),
      .tile_valid (tile_valid),
      .tile_ready (tile_ready),
      .tile       (tile)
  );

  // BEAT ASSEMBLER
  cmb_dma_store_asm u_asm (
      .clk        (clk),
      .rst_n      (run_rst_n),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk      (chunk),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .bound_valid(bound_valid),
      .bound_ready(bound_ready),
      .bound_beats(bound_beats)
  );

  // POINTER ENTRIES
  cmb_dma_store_ptr u_ptr (
      .clk       (clk),
      .rst_n     (run_rst_n),
      .out_region(out_region),
      .out_ptab  (out_ptab),
      .strips    (geom.out_strips),
      .slices    (geom.slices),
      .rows      (geom.pooled_h),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile      (tile),
      .req_valid (ptr_valid),
      .req_ready (ptr_ready),
      .req       (ptr)
  );

  // AXI WRITES
  cmb_dma_store_wr u_wr (
      .clk             (clk),
      .rst_n           (run_rst_n),
      .out_region      (out_region),
      .out_region_bytes(desc.out_region_bytes),
      .stop            (stop),
      .beat_valid      (beat_valid),
      .beat_ready      (beat_ready),
      .beat_data       (beat_data),
      .bound_valid     (bound_valid),
      .bound_ready     (bound_ready),
      .bound_beats     (bound_beats),
      .ptr_valid       (ptr_valid),
      .ptr_ready       (ptr_ready),
      .ptr             (ptr),
      .slot_first      (slot_first_q),
      .data_done_valid (data_done_valid),
      .data_done_slot  (data_done_slot),
      .ptr_done_valid  (ptr_done_valid),
      .ptr_done_slot   (ptr_done_slot),
      .slot_quiet      (slot_quiet),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awvalid         (awvalid),
      .awready         (awready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .wvalid          (wvalid),
      .wready          (wready),
      .bid             (bid),
      .bresp           (bresp),
      .bvalid          (bvalid),
      .bready          (bready),
      .halt            (halt),
      .error           (error),
      .error_cause     (error_cause),
      .error_chan      (error_chan),
      .error_addr      (error_addr),
      .writes_idle     (writes_idle)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic unused_store;  // fields of other job kinds and units
  assign unused_store = ^{desc, geom, job.kind, job.addr, job.beats, job.words, job.image_pes, job.copies,
                          job.sub, job.dst_addr, job.row_first, job.row_last, job.strip_first,
                          job.strip_join, job.strips, job.slices, job.rows, job.frame_row,
                          job.frame_col, job.left_band, job.right_band, job.buf_bank,
                          job.buf_banks_log2, job.col_first, job.col_last, job.bytes, job.deferred};
  // verilator lint_on UNUSEDSIGNAL

endmodule
