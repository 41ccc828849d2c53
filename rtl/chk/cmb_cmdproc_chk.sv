// Assertions of the command processor ports, job handshakes and flush.
module cmb_cmdproc_chk
  import cmb_pkg::APB_DW, cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_job_e;
  import cmb_pkg::cmb_tile_job_t, cmb_pkg::cmb_fire_job_t;
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
(
    input logic                       clk,
    input logic                       rst_n,
    // APB
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic                       pready,
    input logic          [APB_DW-1:0] prdata,
    input logic                       pslverr,
    // DMA
    input logic                       job_valid,
    input logic                       job_ready,
    input cmb_dma_job_t               job,
    input logic                       done_valid,
    input cmb_job_e                   done_kind,
    input logic                       done_ahead,      // done of a read-ahead job
    input logic                       fetch_valid,
    input logic                       fetch_last,
    input logic                       dma_idle,
    input logic                       dma_stop,
    // dispatcher and fire
    input logic                       tile_valid,
    input logic                       tile_ready,
    input cmb_tile_job_t              tile_job,
    input logic                       tile_done,
    input logic                       fire_valid,
    input logic                       fire_ready,
    input cmb_fire_job_t              fire_job,
    input logic                       fire_done,
    // outputs and state
    input cmb_desc_t                  desc,
    input cmb_geom_t                  geom,
    input logic                       flush,
    input logic          [      11:0] flush_copies,
    input logic                       irq,
    input logic          [       2:0] irq_status,
    input logic          [       2:0] irq_enable,
    input logic                       layer_running,
    input logic                       layer_started,   // a layer runs, completes or hands over
    input logic                       ahead_idle,
    input logic                       ahead_check,     // the check holds the next descriptor
    input logic                       merge_running,
    input logic                       merge_done,
    input logic          [       3:0] job_sources,     // fetch, layer, merge, read-ahead
    input logic                       layer_complete,
    input logic                       busy,
    input logic                       halted,
    input logic                       work_waiting
);

  import cmb_pkg::*;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // APB SUBORDINATE
  // Reset is synchronous, so PREADY is known low from the first edge of reset through the
  // cycle in which reset is released.
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !pready);

  // STATUS
  a_busy_with_work :
  assert property ((work_waiting && !halted) |-> busy);

  a_zero_wait :
  assert property (rst_n_q && psel && penable |-> pready);

  a_slverr_in_access :
  assert property (pslverr |-> psel && penable && pready);

  a_slverr_reads_zero :
  assert property (pslverr |-> (prdata == '0));

  a_read_known :
  assert property (psel && penable && pready && !pwrite |-> !$isunknown({prdata, pslverr}));

  // HANDSHAKES
  a_job_held :
  assert property (job_valid && !job_ready && !flush |=> job_valid && $stable(job));

  a_tile_held :
  assert property (tile_valid && !tile_ready && !flush |=> tile_valid && $stable(tile_job));

  a_fire_held :
  assert property (fire_valid && !fire_ready && !flush |=> fire_valid && $stable(fire_job));

  a_job_known :
  assert property (job_valid |-> !$isunknown(job));

  a_one_job_source :
  assert property ($onehot0(job_sources[2:0]));

  // READ-AHEAD
  // Read-ahead jobs are the deferred ones, and their tags say so. They fetch and load weights
  // only, never into the running layer's sub-bank, and never beside a fetch or a merge.
  a_ahead_alone :
  assert property (job_sources[3] |-> !job_sources[0] && !job_sources[2]);

  a_ahead_tag :
  assert property (job_valid |-> (job.deferred == job.tag[3]));

  a_ahead_kind :
  assert property (job_valid && job.deferred |-> (job.kind inside {JOB_FETCH, JOB_WLOAD}));

  a_ahead_starts_in_layer :
  assert property (rst_n_q && $fell(ahead_idle) |-> $past(layer_running));

  a_ahead_check_in_layer :
  assert property (ahead_check |-> layer_started);

  a_no_fetch_beside_ahead :
  assert property (job_sources[0] |-> ahead_idle);

  a_ahead_sub :
  assert property (job_valid && job_ready && job.deferred && (job.kind == JOB_WLOAD)
                   |-> (job.sub != desc.weight_sub));

  // MERGE
  a_merge_jobs_in_merge :
  assert property (job_sources[2] |-> merge_running || dma_stop);

  a_merge_done_in_merge :
  assert property (merge_done |-> merge_running);

  a_no_layer_jobs_in_merge :
  assert property (merge_running |-> !tile_valid && !fire_valid && !job_sources[1]
                                     && !job_sources[3]);

  // FLUSH
  a_flush_when_idle :
  assert property (flush |-> dma_idle);

  a_flush_pulse :
  assert property (flush |=> !flush);

  a_flush_copies_agree :
  assert property (flush_copies == {12{flush}});

  // JOBS IN FLIGHT
  // The store engine holds two jobs, every other engine one. The depthwise dispatcher holds
  // two tile jobs, whose dones come in job order.
  logic [5:0][1:0] dma_open_q;
  logic [5:0][1:0] dma_held;  // jobs still in their engines when a job is taken
  logic [5:0][1:0] ahead_open_q;  // the read-ahead jobs among them
  logic [1:0]      tile_open_q;
  logic            fire_open_q;
  logic            job_take;
  logic            tile_take;
  logic            fire_take;
  logic            is_dw;
  logic [1:0]      open_buffer_q;  // per open tile job, the oldest first
  logic [1:0]      open_last_q;  // last slice of its tile
  logic [1:0]      open_half_q;
  logic            take_buffer;
  logic            take_last;
  logic            take_unit_last;  // the job is the last weight block of its unit

  assign is_dw = (desc.ctrl.mode == MODE_DW);

  assign job_take = job_valid && job_ready;
  assign tile_take = tile_valid && tile_ready;
  assign fire_take = fire_valid && fire_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_open_q   <= '0;
      ahead_open_q <= '0;
      tile_open_q  <= '0;
      fire_open_q  <= 1'b0;
    end else begin
      for (int k = 0; k < 6; k++) begin
        dma_open_q[k] <= dma_open_q[k] + 2'(job_take && (int'(job.kind) == k))
                         - 2'(done_valid && (int'(done_kind) == k));
        ahead_open_q[k] <= ahead_open_q[k] + 2'(job_take && job.deferred && (int'(job.kind) == k))
                           - 2'(done_valid && done_ahead && (int'(done_kind) == k));
      end
      tile_open_q <= tile_open_q + 2'(tile_take) - 2'(tile_done);
      if (fire_take) fire_open_q <= 1'b1;
      else if (fire_done) fire_open_q <= 1'b0;
    end
  end

  // An engine frees its slot as its done leaves for the DMA's done register, so a job of the
  // same kind can be taken in the cycle that done arrives here. That done no longer holds room.
  always_comb begin
    for (int k = 0; k < 6; k++) begin
      dma_held[k] = dma_open_q[k] - 2'(done_valid && (int'(done_kind) == k));
    end
  end

  a_one_dma_job_per_kind :
  assert property (job_take && !(job.kind inside {JOB_ESTORE, JOB_ELOAD}) |-> dma_held[job.kind] == '0);

  a_two_event_loads :
  assert property (job_take && (job.kind == JOB_ELOAD) |-> dma_held[JOB_ELOAD] < 2'd2);

  a_two_stores :
  assert property (job_take && (job.kind == JOB_ESTORE) |-> dma_held[JOB_ESTORE] < 2'd2);

  // The layer sequencer offers a load or store only when its engine has room, so that it never
  // blocks the port for the other jobs of the layer. The merge sequencer does the same with its
  // stores.
  a_load_offer :
  assert property (job_sources[1] && (job.kind == JOB_DLOAD)
                   |-> (dma_open_q[JOB_ELOAD] == '0) && (dma_open_q[JOB_DLOAD] == '0));

  a_event_load_offer :
  assert property (job_sources[1] && (job.kind == JOB_ELOAD)
                   |-> (dma_open_q[JOB_ELOAD] < 2'd2) && (dma_open_q[JOB_DLOAD] == '0));

  a_store_offer :
  assert property ((job_sources[1] || job_sources[2]) && (job.kind == JOB_ESTORE)
                   |-> dma_open_q[JOB_ESTORE] < 2'd2);

  a_done_of_open_job :
  assert property (done_valid |-> dma_open_q[done_kind] != '0);

  a_tile_jobs_open :
  assert property (tile_take |-> tile_open_q < (is_dw ? 2'd2 : 2'd1));

  a_tile_done_of_open_job :
  assert property (tile_done |-> tile_open_q != '0);

  a_one_fire_job :
  assert property (fire_take |-> !fire_open_q);

  // A read-ahead job may still be open when the command before it completes.
  a_layer_closed :
  assert property (layer_complete |-> (dma_open_q == ahead_open_q) && (tile_open_q == '0)
                                      && !fire_open_q);

  a_ahead_done_of_open_job :
  assert property (done_valid && done_ahead |-> ahead_open_q[done_kind] != '0);

  // NOTHING NEW WHILE STOPPED
  a_stop_job :
  assert property (dma_stop && !job_valid && !flush |=> !job_valid);

  a_stop_tile :
  assert property (dma_stop && !tile_valid && !flush |=> !tile_valid);

  a_stop_fire :
  assert property (dma_stop && !fire_valid && !flush |=> !fire_valid);

  // INPUT BUFFERS
  // Buffer B is the one placed above the descriptor's first input bank, or in DW mode bank
  // number 1, the upper half of the per-PE banks. A buffer is free again once the last slice
  // of its tile has pulsed its dispatch done.
  logic [1:0] buffer_busy_q;
  logic [1:0] buffer_loaded_q;
  logic       eload_buffer_q;  // buffer of the oldest open load
  logic [1:0] loads_open_q;
  logic       job_buffer;
  logic       tile_buffer;
  logic       load_take;
  logic       load_done;

  assign job_buffer = is_dw ? job.buf_bank[0] : (job.buf_bank != desc.ibuf_bank);
  assign tile_buffer = is_dw ? tile_job.buf_bank[0] : (tile_job.buf_bank != desc.ibuf_bank);
  assign take_buffer = tile_buffer;
  assign take_unit_last = (tile_job.block_channels == '0)
                          || (17'(tile_job.block_first) + 17'(tile_job.block_channels) >= 17'(desc.in_c));
  assign take_last = take_unit_last && (16'(tile_job.slice) + 16'd1 == 16'(geom.slices));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_buffer_q <= '0;
      open_last_q   <= '0;
      open_half_q   <= '0;
    end else if (tile_take && tile_done && (tile_open_q == 2'd1)) begin
      open_buffer_q[0] <= take_buffer;
      open_last_q[0]   <= take_last;
      open_half_q[0]   <= tile_job.half;
    end else if (tile_take && tile_done) begin
      open_buffer_q <= {take_buffer, open_buffer_q[1]};
      open_last_q   <= {take_last, open_last_q[1]};
      open_half_q   <= {tile_job.half, open_half_q[1]};
    end else if (tile_take) begin
      open_buffer_q[tile_open_q[0]] <= take_buffer;
      open_last_q[tile_open_q[0]]   <= take_last;
      open_half_q[tile_open_q[0]]   <= tile_job.half;
    end else if (tile_done) begin
      open_buffer_q[0] <= open_buffer_q[1];
      open_last_q[0]   <= open_last_q[1];
      open_half_q[0]   <= open_half_q[1];
    end
  end

  // The merge sequencer loads into its own buffers, so only layer loads are followed.
  assign load_take = job_take && job_sources[1] && (job.kind inside {JOB_ELOAD, JOB_DLOAD});
  assign load_done = done_valid && !merge_running && (done_kind inside {JOB_ELOAD, JOB_DLOAD});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffer_busy_q   <= '0;
      buffer_loaded_q <= '0;
      eload_buffer_q  <= 1'b0;
      loads_open_q    <= '0;
    end else begin
      loads_open_q <= loads_open_q + 2'(load_take) - 2'(load_done);
      if (load_done) begin
        buffer_loaded_q[eload_buffer_q] <= 1'b1;
        eload_buffer_q                  <= !eload_buffer_q;
      end
      if (load_take) begin
        buffer_busy_q[job_buffer] <= 1'b1;
        if ((loads_open_q == '0) || ((loads_open_q == 2'd1) && load_done))
          eload_buffer_q <= job_buffer;
      end
      if (tile_done && open_last_q[0]) begin
        buffer_busy_q[open_buffer_q[0]]   <= 1'b0;
        buffer_loaded_q[open_buffer_q[0]] <= 1'b0;
      end
    end
  end

  // A depthwise load or job names a half of the per-PE banks, 0 for A and 1 for B.
  a_dw_buffer_bank :
  assert property (tile_valid && is_dw |-> (tile_job.buf_bank[cmb_pkg::EVT_BANK_W-1:1] == '0)
                                           && (tile_job.buf_banks_log2 == '0));

  a_dw_load_bank :
  assert property (load_take && is_dw |-> (job.buf_bank[cmb_pkg::EVT_BANK_W-1:1] == '0)
                                         && (job.buf_banks_log2 == '0));

  a_load_into_free_buffer :
  assert property (load_take |-> !buffer_busy_q[job_buffer]);

  // The job carries the event count of the load, so it is offered only after the load's done.
  // A depthwise job follows the loader's counts instead and is offered once its load is taken.
  a_dispatch_loaded_buffer :
  assert property (tile_valid |-> (is_dw ? buffer_busy_q[tile_buffer] : buffer_loaded_q[tile_buffer]));

  logic [1:0] loaded_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) loaded_before_q <= '0;
    else loaded_before_q <= buffer_loaded_q;
  end

  a_offer_after_load_done :
  assert property (rst_n_q && $rose(tile_valid) && !is_dw |-> loaded_before_q[tile_buffer]);

  // ACCUMULATOR HALVES, FIRE AND STORE ORDER
  // A half is held from its unit's tile job to that unit's fire done. Units alternate halves
  // from half 0 at each layer start, and fire and the stores follow the unit order.
  logic [1:0] half_held_q;
  logic [1:0] half_dispatched_q;
  logic       tile_half_q;  // half of the next tile job
  logic       fire_half_q;  // half of the next fire job
  logic [1:0] fire_lead_q;  // fire jobs taken ahead of their stores
  logic       layer_store_take;

  assign layer_store_take = job_take && job_sources[1] && (job.kind == JOB_ESTORE);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      half_held_q       <= '0;
      half_dispatched_q <= '0;
      tile_half_q       <= 1'b0;
      fire_half_q       <= 1'b0;
      fire_lead_q       <= '0;
    end else begin
      if (tile_take) begin
        half_held_q[tile_job.half] <= 1'b1;
        tile_half_q                <= take_unit_last ? !tile_job.half : tile_job.half;
        if (tile_job.first_of_layer) fire_half_q <= 1'b0;
      end
      if (tile_done) half_dispatched_q[open_half_q[0]] <= 1'b1;
      if (fire_take) fire_half_q <= !fire_job.half;
      if (fire_done) begin
        half_held_q[fire_job.half]       <= 1'b0;
        half_dispatched_q[fire_job.half] <= 1'b0;
      end
      fire_lead_q <= fire_lead_q + 2'(fire_take) - 2'(layer_store_take);
    end
  end

  a_tile_half_order :
  assert property (tile_take |-> tile_job.half == (tile_job.first_of_layer ? 1'b0 : tile_half_q));

  a_tile_half_free :
  assert property (tile_take && !tile_job.unit_open |-> !half_held_q[tile_job.half]);

  a_fire_order :
  assert property (fire_take |-> fire_job.half == fire_half_q);

  a_fire_after_dispatch :
  assert property (fire_take |-> half_dispatched_q[fire_job.half]);

  a_store_after_fire_job :
  assert property (layer_store_take |-> fire_lead_q != '0);

  a_fire_lead :
  assert property (fire_lead_q <= 2'd2);

  // FETCHED BEATS
  logic [7:0] fetch_beats_q;
  logic [7:0] fetch_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_beats_q <= '0;
      fetch_count_q <= '0;
    end else if (job_valid && job_ready && (job.kind == JOB_FETCH)) begin
      fetch_beats_q <= job.beats;
      fetch_count_q <= '0;
    end else if (fetch_valid) begin
      fetch_count_q <= fetch_count_q + 8'd1;
    end
  end

  a_fetch_last :
  assert property (fetch_valid |-> (fetch_last == (fetch_count_q + 8'd1 == fetch_beats_q)));

  a_fetch_within_job :
  assert property (fetch_valid |-> fetch_count_q < fetch_beats_q);

  // LAYER STATE
  a_desc_stable :
  assert property (rst_n_q && layer_running && $past(layer_running)
    |-> $stable(desc) && $stable(geom));

  // irq leaves its own flop, a cycle behind the status and enable registers.
  a_irq_level :
  assert property (irq == (rst_n_q && $past(|(irq_status & irq_enable))));

  a_halted_not_busy :
  assert property (halted |-> !busy);

endmodule

bind cmb_cmdproc cmb_cmdproc_chk u_cmb_cmdproc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .pready        (apb.pready),
    .prdata        (apb.prdata),
    .pslverr       (apb.pslverr),
    .job_valid     (dma.job_valid),
    .job_ready     (dma.job_ready),
    .job           (dma.job),
    .done_valid    (dma.done_valid),
    .done_kind     (dma.done.kind),
    .done_ahead    (dma.done.tag[3]),
    .fetch_valid   (dma.fetch_valid),
    .fetch_last    (dma.fetch_last),
    .dma_idle      (dma.idle),
    .dma_stop      (dma.stop),
    .tile_valid    (tile.job_valid),
    .tile_ready    (tile.job_ready),
    .tile_job      (tile.job),
    .tile_done     (tile.done),
    .fire_valid    (fire.job_valid),
    .fire_ready    (fire.job_ready),
    .fire_job      (fire.job),
    .fire_done     (fire.done),
    .desc          (desc),
    .geom          (geom),
    .flush         (flush),
    .flush_copies  ({flush_check_q, flush_seq_q, flush_merge_q, flush_ahead_q, flush_dma,
                     flush_ingest, flush_merge, flush_dispatch, flush_wstage, flush_pe_array,
                     flush_fire, flush_q}),
    .irq           (irq),
    .irq_status    (u_regs.irq_status_q),
    .irq_enable    (u_regs.irq_enable_q),
    .layer_running (state_q == CP_RUN),
    .layer_started (state_q inside {CP_RUN, CP_COMPLETE, CP_NEXT, CP_DRAIN}),
    .ahead_idle    (ahead_idle),
    .ahead_check   (ahead_check),
    .merge_running (state_q == CP_MERGE),
    .merge_done    (merge_done),
    .job_sources   ({ahead_job_valid, merge_job_valid, seq_job_valid, fetch_valid_q}),
    .layer_complete(layer_complete),
    .busy          (busy),
    .halted        (halted),
    .work_waiting  (enable && (ring_head != ring_tail))
);
