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
    input logic                       fetch_valid,
    input logic                       fetch_last,
    input logic                       dma_idle,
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
    input logic                       irq,
    input logic          [       2:0] irq_status,
    input logic          [       2:0] irq_enable,
    input logic                       layer_running,
    input logic                       busy,
    input logic                       halted
);

  import cmb_pkg::*;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB SUBORDINATE
  // Reset is synchronous, so PREADY is known low from the first edge of reset through the
  // cycle in which reset is released.
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !pready);

  a_zero_wait :
  assert property ($past(rst_n) && psel && penable |-> pready);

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

  // FLUSH
  a_flush_when_idle :
  assert property (flush |-> dma_idle);

  a_flush_pulse :
  assert property (flush |=> !flush);

  // ONE JOB OF EACH KIND
  logic [5:0] dma_open_q;
  logic       tile_open_q;
  logic       fire_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      dma_open_q  <= '0;
      tile_open_q <= 1'b0;
      fire_open_q <= 1'b0;
    end else begin
      for (int k = 0; k < 6; k++) begin
        if (job_valid && job_ready && (int'(job.kind) == k)) dma_open_q[k] <= 1'b1;
        else if (done_valid && (int'(done_kind) == k)) dma_open_q[k] <= 1'b0;
      end
      if (tile_valid && tile_ready) tile_open_q <= 1'b1;
      else if (tile_done) tile_open_q <= 1'b0;
      if (fire_valid && fire_ready) fire_open_q <= 1'b1;
      else if (fire_done) fire_open_q <= 1'b0;
    end
  end

  a_one_dma_job_per_kind :
  assert property (job_valid && job_ready |-> !dma_open_q[job.kind]);

  a_done_of_open_job :
  assert property (done_valid |-> dma_open_q[done_kind]);

  a_one_tile_job :
  assert property (tile_valid && tile_ready |-> !tile_open_q);

  a_one_fire_job :
  assert property (fire_valid && fire_ready |-> !fire_open_q);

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
  assert property (layer_running && $past(layer_running) |-> $stable(desc) && $stable(geom));

  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));

  a_halted_not_busy :
  assert property (halted |-> !busy);

endmodule

bind cmb_cmdproc cmb_cmdproc_chk u_cmb_cmdproc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .pready       (apb.pready),
    .prdata       (apb.prdata),
    .pslverr      (apb.pslverr),
    .job_valid    (dma.job_valid),
    .job_ready    (dma.job_ready),
    .job          (dma.job),
    .done_valid   (dma.done_valid),
    .done_kind    (dma.done.kind),
    .fetch_valid  (dma.fetch_valid),
    .fetch_last   (dma.fetch_last),
    .dma_idle     (dma.idle),
    .tile_valid   (tile.job_valid),
    .tile_ready   (tile.job_ready),
    .tile_job     (tile.job),
    .tile_done    (tile.done),
    .fire_valid   (fire.job_valid),
    .fire_ready   (fire.job_ready),
    .fire_job     (fire.job),
    .fire_done    (fire.done),
    .desc         (desc),
    .geom         (geom),
    .flush        (flush),
    .irq          (irq),
    .irq_status   (u_regs.irq_status_q),
    .irq_enable   (u_regs.irq_enable_q),
    .layer_running(state_q == CP_RUN),
    .busy         (busy),
    .halted       (halted)
);
