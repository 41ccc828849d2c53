// Per-PE read ports on the weight banks, one per PE for one requester.
interface cmb_wrd_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  logic [NUM_PE-1:0]                  valid;
  logic [NUM_PE-1:0]                  ready;
  logic [NUM_PE-1:0]                  sub;
  logic [NUM_PE-1:0][WGT_AW-1:0]      addr;
  logic [NUM_PE-1:0]                  rvalid;
  logic [NUM_PE-1:0][WGT_WORD_W-1:0]  rdata;

  modport req (
    output valid, sub, addr,
    input  ready, rvalid, rdata
  );

  modport spad (
    input  valid, sub, addr,
    output ready, rvalid, rdata
  );
endinterface
