// Half ownership between the accumulator pipeline, the dispatcher's hazard logic and fire.
interface cmb_hazard_if #(
  parameter int NUM_PE = cmb_pkg::NUM_PE
);
  import cmb_pkg::*;

  // ACCUMULATOR PIPELINE
  logic [1:0][NUM_PE-1:0] retire;                        // an operation's last update of half h written
  logic [NUM_PE-1:0]      token;                         // end-of-tile token left the write stage
  logic [NUM_PE-1:0]      token_half;

  // FIRE
  logic [1:0]             fire_ready;                    // every update of half h written
  logic [1:0]             release_half;                  // one-cycle pulse: half h fired
  logic [1:0]             clear_half;                    // one-cycle pulse: clear half h's valid bits
  logic [NUM_PE-1:0]      read_clear;                    // fire's reads clear the words they read
  logic [1:0][7:0]        fired_rows;                    // carry: conv rows of half h read and cleared

  modport acc (
    output retire, token, token_half,
    input  clear_half, read_clear
  );

  modport disp (
    input  retire, token, token_half, release_half, fired_rows,
    output fire_ready
  );

  modport fire (
    input  fire_ready,
    output release_half, clear_half, read_clear, fired_rows
  );
endinterface
