// Assertions of the DMA store engine: AXI write rules, ring reads, jobs and errors.
module cmb_dma_store_chk
  import cmb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input cmb_desc_t             desc,
    input cmb_geom_t             geom,
    input logic [EVT_BANK_W-1:0] ring_base_bank,
    input logic [           2:0] ring_banks_log2,

    // JOBS
    input logic                job_valid,
    input logic                job_ready,
    input cmb_job_e            job_kind,
    input logic          [7:0] job_records,
    input logic                done_valid,
    input logic                done_ready,
    input cmb_dma_done_t       done,

    // FIRE AND RING
    input logic                              seg_valid,
    input logic                              seg_ready,
    input logic [EVT_AW+2:0]                 seg_start,
    input logic [      17:0]                 seg_words,
    input logic                              seg_first,
    input logic                              seg_last,
    input logic [       7:0]                 seg_body_first,
    input logic [       7:0]                 seg_right_first,
    input logic                              free_valid,
    input logic [      11:0]                 free_words,
    input logic [       1:0]                 ring_valid,
    input logic [       1:0]                 ring_ready,
    input logic [       1:0]                 ring_write,
    input logic [       1:0][EVT_BANK_W-1:0] ring_bank,
    input logic [       1:0][    EVT_AW-1:0] ring_addr,
    input logic [       1:0]                 ring_rvalid,

    // AXI WRITE CHANNELS
    input logic [  AXI_IDW-1:0] awid,
    input logic [   AXI_AW-1:0] awaddr,
    input logic [          7:0] awlen,
    input logic                 awvalid,
    input logic                 awready,
    input logic [   AXI_DW-1:0] wdata,
    input logic [AXI_STRBW-1:0] wstrb,
    input logic                 wlast,
    input logic                 wvalid,
    input logic                 wready,
    input logic [  AXI_IDW-1:0] bid,
    input logic                 bresp_error,  // SLVERR or DECERR
    input logic                 bvalid,
    input logic                 bready,

    // STATUS
    input logic       stop,
    input logic       error,
    input logic       idle,
    input logic       aw_slot,        // job slot the engine gives the AW
    input logic [5:0] packet_values,  // values in the packet being closed
    input logic       packet_orphan,  // a continuing run with no open packet
    input logic [4:0] page_len,       // longest burst from the running write address
    input logic [7:0] page_beat       // beat of the running write address in its 4 KB page
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1) + 1;

  typedef struct packed {
    logic [EVT_AW+2:0] start;
    logic [17:0]       words;
  } record_t;

  // BOOKKEEPING
  // Plain queues track what the engine owes: AW lengths for W, records for ring reads and frees,
  // and per-ID job slots for responses.
  logic                           aw_fire;
  logic                           w_fire;
  logic                           b_fire;
  logic                           seg_fire;
  logic    [      1:0]            ring_fire;
  logic                           job_fire;
  logic                           done_fire;
  logic                           aw_stalled_q;
  logic                           halted_q;
  logic    [OUT_W-1:0]            outstanding_q;
  logic    [OUT_W-1:0]            w_bursts_q;  // AWs taken earlier whose W is not done
  logic    [      4:0]            w_beat_q;
  logic    [      4:0]            w_len_head;
  logic                           done_slot_q;
  logic    [      1:0][OUT_W-1:0] slot_writes_q;
  logic    [      1:0]            ring_match;
  logic                           ahead_q;  // port 1 has read the word after read_index_q
  logic    [      1:0]            advance;
  logic                           ring_expected;
  logic                           free_match;
  logic                           seg_order_ok;

  logic    [      4:0]            aw_len_q                                                [$];
  logic                           evt_slot_q                                              [$];
  logic                           ptr_slot_q                                              [$];
  record_t                        records_q                                               [$];
  logic    [     17:0]            free_q                                                  [$];
  logic    [      7:0]            job_records_q                                           [$];
  logic    [     17:0]            read_index_q;
  logic    [      7:0]            taken_q;

  assign aw_fire   = awvalid && awready;
  assign w_fire    = wvalid && wready;
  assign b_fire    = bvalid && bready;
  assign seg_fire  = seg_valid && seg_ready;
  assign ring_fire = ring_valid & ring_ready;
  assign job_fire  = job_valid && job_ready;
  assign done_fire = done_valid && done_ready;

  function automatic logic [EVT_AW+2:0] ring_word(logic [EVT_AW+2:0] start,
                                                  logic [EVT_AW+2:0] index);
    logic [EVT_AW+2:0] mask;
    mask = (EVT_AW + 3)'((EVT_DEPTH << ring_banks_log2) - 1);
    return (start + index) & mask;
  endfunction

  always_comb begin
    logic [EVT_AW+2:0] word;
    logic [EVT_AW+2:0] head_start;
    logic [      17:0] head_words;
    logic [      17:0] free_head;
    logic [       7:0] records_head;
    head_start    = '0;
    head_words    = '0;
    free_head     = '0;
    records_head  = '0;
    ring_expected = (records_q.size() != 0);
    if (ring_expected) begin
      head_start = records_q[0].start;
      head_words = records_q[0].words;
    end
    if (free_q.size() != 0) free_head = free_q[0];
    if (job_records_q.size() != 0) records_head = job_records_q[0];
    w_len_head = '0;
    if (aw_len_q.size() != 0) w_len_head = aw_len_q[0];
    // Port 0 reads the oldest unread word. Port 1 reads the word after it while port 0 still
    // waits, and the oldest one once port 0 has been granted.
    for (int q = 0; q < 2; q++) begin
      word = ring_word(head_start,
                       (EVT_AW + 3)'(read_index_q) + (EVT_AW + 3)'((q == 1) && ring_valid[0]));
      ring_match[q] = (ring_bank[q] == ring_base_bank
                       + EVT_BANK_W'(word & ((1 << ring_banks_log2) - 1)))
                      && (ring_addr[q] == EVT_AW'(word >> ring_banks_log2))
                      && ((q == 0) || !ring_valid[0]
                          || ((read_index_q + 18'd1) < head_words));
    end
    if (ring_fire[0]) begin
      advance = ring_fire[1] ? 2'd2 : 2'd1 + 2'(ahead_q);
    end else begin
      advance = (ring_fire[1] && !ring_valid[0]) ? 2'd1 : 2'd0;
    end
    free_match = (free_q.size() != 0) && (18'(free_words) == free_head);
    seg_order_ok = (job_records_q.size() != 0) && (seg_first == (taken_q == '0))
                   && (seg_last == ((taken_q + 8'd1) == records_head));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_stalled_q  <= 1'b0;
      halted_q      <= 1'b0;
      outstanding_q <= '0;
      w_bursts_q    <= '0;
      w_beat_q      <= '0;
      done_slot_q   <= 1'b0;
      slot_writes_q <= '0;
      read_index_q  <= '0;
      ahead_q       <= 1'b0;
      taken_q       <= '0;
      aw_len_q.delete();
      evt_slot_q.delete();
      ptr_slot_q.delete();
      records_q.delete();
      free_q.delete();
      job_records_q.delete();
    end else begin
      aw_stalled_q  <= awvalid && !awready;
      halted_q      <= halted_q || stop || error || (b_fire && bresp_error);
      outstanding_q <= outstanding_q + OUT_W'(aw_fire) - OUT_W'(b_fire);
      w_bursts_q    <= w_bursts_q + OUT_W'(aw_fire) - OUT_W'(w_fire && wlast);

      // W beats against AW lengths
      if (aw_fire) begin
        aw_len_q.push_back(5'(awlen) + 5'd1);
      end
      if (w_fire) begin
        if (wlast) begin
          w_beat_q <= '0;
          if (aw_len_q.size() != 0) begin
            void'(aw_len_q.pop_front());
          end
        end else begin
          w_beat_q <= w_beat_q + 5'd1;
        end
      end

      // Responses against job slots
      if (aw_fire) begin
        slot_writes_q[aw_slot] <= slot_writes_q[aw_slot] + OUT_W'(1);
        if (awid == AXI_IDW'(CHAN_PTR_WR)) begin
          ptr_slot_q.push_back(aw_slot);
        end else begin
          evt_slot_q.push_back(aw_slot);
        end
      end
      if (b_fire) begin
        if ((bid == AXI_IDW'(CHAN_PTR_WR)) && (ptr_slot_q.size() != 0)) begin
          slot_writes_q[ptr_slot_q[0]] <= slot_writes_q[ptr_slot_q[0]] - OUT_W'(1)
                                          + OUT_W'(aw_fire && (aw_slot == ptr_slot_q[0]));
          void'(ptr_slot_q.pop_front());
        end else if ((bid == AXI_IDW'(CHAN_EVT_WR)) && (evt_slot_q.size() != 0)) begin
          slot_writes_q[evt_slot_q[0]] <= slot_writes_q[evt_slot_q[0]] - OUT_W'(1)
                                          + OUT_W'(aw_fire && (aw_slot == evt_slot_q[0]));
          void'(evt_slot_q.pop_front());
        end
      end
      if (done_fire) begin
        done_slot_q <= !done_slot_q;
      end

      // Jobs and records
      if (job_fire && (job_records != '0)) begin
        job_records_q.push_back(job_records);
      end
      if (seg_fire && (job_records_q.size() != 0)) begin
        if ((taken_q + 8'd1) == job_records_q[0]) begin
          taken_q <= '0;
          void'(job_records_q.pop_front());
        end else begin
          taken_q <= taken_q + 8'd1;
        end
      end

      // Ring words of the records in order
      if (seg_fire && (seg_words != '0)) begin
        records_q.push_back('{seg_start, seg_words});
        free_q.push_back(seg_words);
      end
      if (ring_fire[0]) begin
        ahead_q <= 1'b0;
      end else if (ring_fire[1] && ring_valid[0]) begin
        ahead_q <= 1'b1;
      end
      if ((advance != '0) && (records_q.size() != 0)) begin
        if ((read_index_q + 18'(advance)) >= records_q[0].words) begin
          read_index_q <= '0;
          void'(records_q.pop_front());
        end else begin
          read_index_q <= read_index_q + 18'(advance);
        end
      end
      if (free_valid && (free_q.size() != 0)) begin
        void'(free_q.pop_front());
      end
    end
  end

  // AXI WRITE RULES
  a_aw_held :
  assert property ((awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen})));

  a_w_held :
  assert property ((wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast})));

  a_aw_id :
  assert property (awvalid |-> ((awid == AXI_IDW'(CHAN_EVT_WR)) || (awid == AXI_IDW'(CHAN_PTR_WR))));

  a_aw_length :
  assert property (awvalid |-> (int'(awlen) < MAX_BURST));

  a_aw_entry_single :
  assert property ((awvalid && (awid == AXI_IDW'(CHAN_PTR_WR))) |-> (awlen == '0));

  a_aw_aligned :
  assert property (awvalid |-> (awaddr[3:0] == '0));

  a_aw_4k :
  assert property (awvalid |-> ((9'(awaddr[11:4]) + 9'(awlen)) < 9'd256));

  a_w_after_aw :
  assert property (wvalid |-> (w_bursts_q != '0));

  // A packet burst's address goes out only once all its beats are held, so W never waits on the
  // packer and a stop cannot leave an accepted burst short of beats.
  a_w_not_starved :
  assert property ((w_bursts_q != '0) |-> wvalid);

  a_w_last :
  assert property ((wvalid && (w_bursts_q != '0)) |-> (wlast == ((w_beat_q + 5'd1) == w_len_head)));

  a_w_full_strobe :
  assert property (wvalid |-> (wstrb == '1));

  a_outstanding :
  assert property (outstanding_q <= OUT_W'(MAX_OUTSTANDING));

  a_b_expected :
  assert property (b_fire |-> (outstanding_q != '0));

  a_no_aw_after_halt :
  assert property ((awvalid && !aw_stalled_q) |-> !halted_q);

  // RING READS
  for (genvar q = 0; q < 2; q++) begin : g_ring_port
    a_ring_read_only :
    assert property (ring_valid[q] |-> !ring_write[q]);

    a_ring_held :
    assert property ((ring_valid[q] && !ring_ready[q]) |=> (ring_valid[q] && $stable(
        {ring_bank[q], ring_addr[q]}
    )));

    a_ring_in_record :
    assert property (ring_valid[q] |-> (ring_expected && ring_match[q]));

    a_ring_latency :
    assert property (ring_fire[q] |-> ##SPAD_RD_LATENCY ring_rvalid[q]);
  end

  a_ring_second_after_first :
  assert property (ring_fire[1] && ring_valid[0] && !ring_fire[0] |-> !ahead_q);

  a_free_in_order :
  assert property (free_valid |-> free_match);

  // JOBS
  a_job_kind :
  assert property (job_valid |-> (job_kind == JOB_ESTORE));

  a_seg_columns_ordered :
  assert property (seg_valid |-> (seg_body_first <= seg_right_first));

  a_ring_size :
  assert property (job_valid |-> (ring_banks_log2 <= 3'd3));

  a_seg_in_job :
  assert property (seg_fire |-> seg_order_ok);

  a_done_held :
  assert property ((done_valid && !done_ready) |=> (done_valid && $stable(done)));

  a_done_after_last_b :
  assert property (done_valid |-> (slot_writes_q[done_slot_q] == '0));

  a_packet_values :
  assert property (packet_values <= 6'(PKT_BLOCK));

  a_packet_continues_open :
  assert property (!packet_orphan);

  // RESET
  a_quiet_in_reset :
  assert property (disable iff (1'b0) (!rst_n ##1 !rst_n) |-> (!job_ready && !seg_ready
    && !done_valid && !awvalid && !wvalid && !bready && (ring_valid == '0) && !free_valid));

  a_quiet_leaving_reset :
  assert property (disable iff (1'b0) (!rst_n ##1 rst_n) |-> (!job_ready && !seg_ready
    && !done_valid && !awvalid && !wvalid && !bready && (ring_valid == '0)));

  // ERRORS AND IDLE
  a_error_held :
  assert property ((error && !flush) |=> error);

  a_idle_quiet :
  assert property (idle |-> ((outstanding_q == '0) && !awvalid && !wvalid && (ring_valid == '0)));

  a_flush_when_idle :
  assert property (flush |-> idle);

  // The registered room to the page end follows the running write address.
  a_page_len :
  assert property (page_len == ((page_beat[7:4] == 4'hf) ? 5'(MAX_BURST) - 5'(page_beat[3:0])
                                                          : 5'(MAX_BURST)));

  // The output addresses, region size, ring and table shape are read from the descriptor and
  // geometry until the store is idle again.
  a_layer_stable :
  assert property (rst_n_q && !idle && $past(!idle) |-> $stable(desc) && $stable(geom));

endmodule

bind cmb_dma_store cmb_dma_store_chk u_cmb_dma_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .desc           (desc),
    .geom           (geom),
    .ring_base_bank (desc.ring_bank),
    .ring_banks_log2(desc.ring_banks_log2),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_kind       (job.kind),
    .job_records    (job.records),
    .done_valid     (done_valid),
    .done_ready     (done_ready),
    .done           (done),
    .seg_valid      (seg.valid),
    .seg_ready      (seg.ready),
    .seg_start      (seg.rec.start_word),
    .seg_words      (18'(seg.rec.left_words) + 18'(seg.rec.body_words) + 18'(seg.rec.right_words)),
    .seg_first      (seg.rec.first_of_unit),
    .seg_last       (seg.rec.last_of_unit),
    .seg_body_first (seg.rec.body_first),
    .seg_right_first(seg.rec.right_first),
    .free_valid     (seg.free_valid),
    .free_words     (seg.free_words),
    .ring_valid     ({ring_rd1.valid, ring_rd.valid}),
    .ring_ready     ({ring_rd1.ready, ring_rd.ready}),
    .ring_write     ({ring_rd1.write, ring_rd.write}),
    .ring_bank      ({ring_rd1.bank, ring_rd.bank}),
    .ring_addr      ({ring_rd1.addr, ring_rd.addr}),
    .ring_rvalid    ({ring_rd1.rvalid, ring_rd.rvalid}),
    .awid           (awid),
    .awaddr         (awaddr),
    .awlen          (awlen),
    .awvalid        (awvalid),
    .awready        (awready),
    .wdata          (wdata),
    .wstrb          (wstrb),
    .wlast          (wlast),
    .wvalid         (wvalid),
    .wready         (wready),
    .bid            (bid),
    .bresp_error    (bresp[1]),
    .bvalid         (bvalid),
    .bready         (bready),
    .stop           (stop),
    .error          (error),
    .idle           (idle),
    .aw_slot        (u_wr.aw_slot_q),
    .packet_values  (u_pack.step ? u_pack.joined_count : '0),
    .packet_orphan  (u_pack.step && (u_pack.cont_len != '0) && !u_pack.acc_open_q),
    .page_len       (u_wr.page_len_q),
    .page_beat      (u_wr.next_addr_q[11:4])
);
