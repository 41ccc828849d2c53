// Events and end-of-tile tokens from the dispatcher to the weight stager.
interface cmb_issue_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  logic [NUM_PE-1:0]              valid;
  logic [NUM_PE-1:0]              ready;                 // queue space, never depends on valid
  cmb_issue_t [NUM_PE-1:0]        item;

  modport disp (
    output valid, item,
    input  ready
  );

  modport stage (
    input  valid, item,
    output ready
  );
endinterface
