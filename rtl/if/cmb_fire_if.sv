// Fire jobs from the tile sequencer to fire.
interface cmb_fire_if;
  import cmb_pkg::*;

  logic          job_valid;
  logic          job_ready;
  cmb_fire_job_t job;
  logic          done;                                   // pulse: last record handed to the store, half released
  logic          error;                                  // a multiplier that is not positive, held until flush
  logic          stat_stall_output;

  modport seq (
    output job_valid, job,
    input  job_ready, done, error, stat_stall_output
  );

  modport fire (
    input  job_valid, job,
    output job_ready, done, error, stat_stall_output
  );
endinterface
