// Jobs, completions, fetched beats and errors between the command processor and the DMA.
interface cmb_dma_ctl_if;
  import cmb_pkg::*;

  // JOBS
  logic              job_valid;
  logic              job_ready;
  cmb_dma_job_t      job;

  // COMPLETIONS
  logic              done_valid;
  cmb_dma_done_t     done;

  // FETCHED BEATS
  logic              fetch_valid;
  logic [AXI_DW-1:0] fetch_data;
  logic              fetch_last;

  // ERRORS AND ABORT
  logic              error;                              // held until flush
  cmb_err_e          error_cause;
  cmb_chan_e         error_chan;
  logic [AXI_AW-1:0] error_addr;
  logic              stop;                               // issue nothing new, finish what was issued
  logic              idle;                               // nothing queued or in flight

  modport cmd (
    output job_valid, job, stop,
    input  job_ready,
    input  done_valid, done,
    input  fetch_valid, fetch_data, fetch_last,
    input  error, error_cause, error_chan, error_addr, idle
  );

  modport dma (
    input  job_valid, job, stop,
    output job_ready,
    output done_valid, done,
    output fetch_valid, fetch_data, fetch_last,
    output error, error_cause, error_chan, error_addr, idle
  );
endinterface
