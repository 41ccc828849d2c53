// Fire read port on the accumulator halves: one bank and address, four lane slices per PE and cycle.
interface cmb_acc_rd_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  localparam int RD_LATENCY = 2;                         // request to data

  logic [NUM_PE-1:0]                         valid;
  logic [NUM_PE-1:0]                         half;
  logic [NUM_PE-1:0][3:0]                    bank;
  logic [NUM_PE-1:0][ACC_AW-1:0]             addr;
  logic [NUM_PE-1:0]                         rvalid;
  logic [NUM_PE-1:0][LANES-1:0][SUM_W-1:0]   rdata;     // zero where the valid bit is clear

  modport fire (
    output valid, half, bank, addr,
    input  rvalid, rdata
  );

  modport acc (
    input  valid, half, bank, addr,
    output rvalid, rdata
  );
endinterface
