// Assertions of the merge sequencer: job handshakes and the two sets of input buffers.
module cmb_cmdproc_merge_chk
  import cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_merge_job_t, cmb_pkg::MJ_ADD, cmb_pkg::MJ_SUM;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 stop,
    input logic                 job_valid,
    input logic                 job_ready,
    input cmb_dma_job_t         job,
    input logic                 job_is_load,
    input logic                 merge_valid,
    input logic                 merge_ready,
    input cmb_merge_job_t       merge_job,
    input logic           [1:0] full,
    input logic                 load_set,
    input logic                 loading,      // a load of the walk's tile offered or running
    input logic                 merging       // a tile job offered or running
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // HANDSHAKES
  a_job_held :
  assert property (job_valid && !job_ready && !stop |=> job_valid && $stable(job));

  a_merge_job_held :
  assert property (merge_valid && !merge_ready && !stop |=> merge_valid && $stable(merge_job));

  // BUFFER SETS
  // A load never writes a set that still waits for its merge, and a tile job reads only a full set.
  a_load_free_set :
  assert property (job_valid && job_is_load |-> !full[load_set]);

  a_tile_job_full_set :
  assert property (merge_valid && (merge_job.kind inside {MJ_ADD, MJ_SUM}) |-> full[merge_job.buffer]);

  a_sets_apart :
  assert property (loading && merging |-> (load_set != merge_job.buffer));

  c_load_beside_merge :
  cover property (loading && merging);

endmodule

bind cmb_cmdproc_merge cmb_cmdproc_merge_chk u_cmb_cmdproc_merge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .stop       (stop),
    .job_valid  (job_valid),
    .job_ready  (job_ready),
    .job        (job),
    .job_is_load(job_source_q == J_LOAD),
    .merge_valid(merge.job_valid),
    .merge_ready(merge.job_ready),
    .merge_job  (merge.job),
    .full       (full_q),
    .load_set   (load_set_q),
    .loading    (load_state_q inside {L_LOAD_A, L_WAIT_A, L_LOAD_B, L_WAIT_B}),
    .merging    (merge_state_q == G_RUN)
);
