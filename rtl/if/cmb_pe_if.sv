// Operations with their weights from the weight stager to the PE array, never stalled.
interface cmb_pe_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  logic [NUM_PE-1:0]                                  valid;
  logic [NUM_PE-1:0]                                  token;       // end-of-tile token, no update
  logic [NUM_PE-1:0]                                  token_half;
  cmb_lane_op_t [NUM_PE-1:0]                          op;
  logic [NUM_PE-1:0][LANES-1:0][MULTS-1:0][7:0]       weight;      // signed INT8, lane l mult m
  localparam int VALUE_COPIES = LANES * 3;                           // one per three multipliers

  logic [NUM_PE-1:0][VALUE_COPIES-1:1][7:0]           value;       // op.value again

  modport stage (
    output valid, token, token_half, op, weight, value
  );

  modport pe (
    input  valid, token, token_half, op, weight, value
  );
endinterface
