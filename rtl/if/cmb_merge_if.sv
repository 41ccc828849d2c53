// Merge jobs and command parameters between the merge sequencer, the merge unit and the DMA.
interface cmb_merge_if;
  import cmb_pkg::*;

  // COMMAND PARAMETERS
  // Held from the merge start until the merge completes.
  logic                 active;
  cmb_act_e             act;
  logic [7:0]           relu6_code;
  logic                 chan_major;
  logic [31:0]          mult_a;
  logic [31:0]          mult_b;
  logic [5:0]           shift;
  logic [15:0]          channels;

  // STORE PARAMETERS
  logic [AXI_AW-1:0]    out_region;
  logic [31:0]          out_region_bytes;
  logic [AXI_AW-1:0]    out_ptab;
  logic [15:0]          strips;
  logic [7:0]           slices;
  logic [15:0]          rows;

  // JOBS
  logic                 job_valid;
  logic                 job_ready;
  cmb_merge_job_t       job;
  logic                 done_valid;                      // one pulse per job, once it has read its inputs

  // DENSE VECTOR
  logic                 dense_valid;
  logic                 dense_ready;
  logic [AXI_DW-1:0]    dense_data;
  logic [AXI_STRBW-1:0] dense_strb;

  // COUNTERS
  logic [4:0]           stat_events;                     // input events taken this cycle
  logic [15:0]          stat_macs;                       // rescaling products of those events
  logic                 stall_output;                    // waiting for output ring space

  modport seq (
    output active, act, relu6_code, chan_major, mult_a, mult_b, shift, channels,
    output out_region, out_region_bytes, out_ptab, strips, slices, rows,
    output job_valid, job,
    input  job_ready, done_valid,
    input  stat_events, stat_macs, stall_output
  );

  modport unit (
    input  active, act, relu6_code, chan_major, mult_a, mult_b, shift, channels,
    input  job_valid, job,
    output job_ready, done_valid,
    output dense_valid, dense_data, dense_strb,
    input  dense_ready,
    output stat_events, stat_macs, stall_output
  );

  modport dma (
    input  active, chan_major, out_region, out_region_bytes, out_ptab, strips, slices, rows,
    input  dense_valid, dense_data, dense_strb,
    output dense_ready
  );
endinterface
