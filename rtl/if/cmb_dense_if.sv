// Dense input beats from the DMA to dense ingest, and the ingest result.
interface cmb_dense_if;
  import cmb_pkg::*;

  localparam int RUN_W = 20;                             // bytes of one row run, up to 128 pixels of 4 KiB

  // JOB
  logic                      start;
  logic                      stop;                       // an error: write nothing more
  logic [EVT_BANK_W-1:0]     buf_bank;
  logic [2:0]                buf_banks_log2;
  logic [EV_CHAN_W:0]        in_c;                       // 1 to 4096
  logic [3:0]                pixel_log2;                 // bytes per pixel, log2

  // BEATS
  logic                      valid;
  logic                      ready;
  logic [AXI_DW-1:0]         data;
  logic signed [RUN_W:0]     offset;                     // run byte index of byte 0 of the beat
  logic [RUN_W-1:0]          run_bytes;
  logic [EV_ROW_W-1:0]       row;                        // frame row of the run
  logic [EV_COL_W-1:0]       col;                        // frame column of the run's first pixel
  logic                      empty;                      // no data, the end of the job only
  logic                      last;

  // RESULT
  logic                      complete;                   // every event written
  logic                      overflow;                   // held until the next start or flush
  logic [15:0]               events;

  modport dma (
    output start, stop, buf_bank, buf_banks_log2, in_c, pixel_log2,
    output valid, data, offset, run_bytes, row, col, empty, last,
    input  ready,
    input  complete, overflow, events
  );

  modport ingest (
    input  start, stop, buf_bank, buf_banks_log2, in_c, pixel_log2,
    input  valid, data, offset, run_bytes, row, col, empty, last,
    output ready,
    output complete, overflow, events
  );
endinterface
