// Per-PE event banks of depthwise layers: a read port per bank and the loader's multi-bank write.
interface cmb_pebank_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  // DISPATCHER READS
  logic [NUM_PE-1:0]                 rd_valid;             // bank p, for PE p
  logic [NUM_PE-1:0]                 rd_ready;             // granted this cycle
  logic [NUM_PE-1:0][    EVT_AW-1:0] rd_addr;
  logic [NUM_PE-1:0]                 rd_rvalid;            // SPAD_RD_LATENCY cycles after a grant
  logic [NUM_PE-1:0][EVT_WORD_W-1:0] rd_rdata;

  // LOADER WRITES
  logic [NUM_PE-1:0]                 wr_valid;             // any set of banks in one cycle
  logic [NUM_PE-1:0]                 wr_ready;             // granted this cycle, bank by bank
  logic [NUM_PE-1:0][    EVT_AW-1:0] wr_addr;
  logic [NUM_PE-1:0][EVT_WORD_W-1:0] wr_data;

  // LOADER PROGRESS
  // Each region's words are written in address order from its first, so the words below its
  // count are final.
  logic [       1:0][NUM_PE-1:0][DW_REGIONS-1:0][EVT_AW-1:0] wr_words;  // half h, bank p, region r
  logic [       1:0]                          wr_done;   // half h holds its whole tile

  modport disp (
    output rd_valid, rd_addr,
    input  rd_ready, rd_rvalid, rd_rdata, wr_words, wr_done
  );

  modport load (
    output wr_valid, wr_addr, wr_data, wr_words, wr_done,
    input  wr_ready
  );

  modport spad (
    input  rd_valid, rd_addr, wr_valid, wr_addr, wr_data,
    output rd_ready, rd_rvalid, rd_rdata, wr_ready
  );
endinterface
