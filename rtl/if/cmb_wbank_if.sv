// Multicast write port on the weight banks.
interface cmb_wbank_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [NUM_PE-1:0]     pe_mask;                        // every selected bank takes the word
  logic                  sub;
  logic [WGT_AW-1:0]     addr;
  logic [WGT_WORD_W-1:0] wdata;

  modport req (
    output valid, pe_mask, sub, addr, wdata,
    input  ready
  );

  modport spad (
    input  valid, pe_mask, sub, addr, wdata,
    output ready
  );
endinterface
