// Work-unit jobs from the tile sequencer to the dispatcher.
interface cmb_tile_if;
  import cmb_pkg::*;

  logic          job_valid;
  logic          job_ready;
  cmb_tile_job_t job;
  logic          done;                                   // pulse: every event and token of the job queued
  logic [1:0]    drained;                                // every operation and token given for half h is written
  logic          block_wait;                             // the next weight block of a streamed layer is loading

  // COUNTER PULSES
  logic [4:0]    stat_events;                            // event issues to the array this cycle
  logic [15:0]   stat_macs;                              // their effectual products
  logic          stat_stall_hazard;
  logic          stat_stall_weight;
  logic          stat_stall_input;
  logic          stat_stall_block;

  modport seq (
    output job_valid, job, block_wait,
    input  job_ready, done, drained,
    input  stat_events, stat_macs, stat_stall_hazard, stat_stall_weight, stat_stall_input,
    input  stat_stall_block
  );

  modport disp (
    input  job_valid, job, block_wait,
    output job_ready, done, drained,
    output stat_events, stat_macs, stat_stall_hazard, stat_stall_weight, stat_stall_input,
    output stat_stall_block
  );
endinterface
