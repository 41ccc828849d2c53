// Assertions of the PW gatherer: held banks stay in range and only full PEs reach the merger.
module cmb_fire_gather_chk #(
    parameter int NUM_PE     = cmb_pkg::NUM_PE,
    parameter int NUM_BLOCKS = cmb_pkg::NUM_PE
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           enable,
    input logic [               3:0]      banks,
    input logic [               6:0]      used,
    input logic [        NUM_PE-1:0][3:0] held_count_q,
    input logic [        NUM_PE-1:0]      full,
    input logic [        NUM_PE-1:0]      take,
    input logic [        NUM_PE-1:0]      consume,
    input logic [$clog2(NUM_PE)-1:0]      pe_q,
    input logic                           running_q,
    input logic                           step_valid,
    input logic                           step_pop,
    input logic [NUM_BLOCKS-1:0][cmb_pkg::LANES-1:0][7:0] step_values
);

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    a_held_in_range :
    assert property (@(posedge clk) (rst_n && !flush && running_q) |-> (held_count_q[p] <= banks));

    a_take_when_room :
    assert property (@(posedge clk) (rst_n && !flush && take[p]) |-> !full[p]);

    a_consume_when_full :
    assert property (@(posedge clk) (rst_n && !flush && consume[p]) |-> full[p]);
  end

  a_pe_in_groups :
  assert property (@(posedge clk) (rst_n && !flush && running_q && enable) |-> (7'(pe_q) < used));

  a_pop_offered :
  assert property (@(posedge clk) (rst_n && !flush && step_pop && running_q) |-> step_valid);

  // The held words have no reset. Banks past the PE's count are masked, and the rest were taken
  // before the PE was full.
  a_step_known :
  assert property (@(posedge clk) (rst_n && !flush && running_q && step_valid)
    |-> !$isunknown(step_values));

endmodule

bind cmb_fire_gather cmb_fire_gather_chk #(
    .NUM_PE    (NUM_PE),
    .NUM_BLOCKS(NUM_BLOCKS)
) u_cmb_fire_gather_chk (.*);
