// Assertions of the streamed weight block loads and positions.
module cmb_cmdproc_blocks_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       streamed,
    input logic       issue_load,
    input logic       load_sub,
    input logic       load_done,
    input logic       loading,
    input logic       issue_tile,
    input logic       block_sub,
    input logic       unit_open,
    input logic       block_wait_q,
    input logic       tile_done,
    input logic       open_sub_q,
    input logic [1:0] load_ahead_q,
    input logic [1:0] sub_free,
    input logic [1:0] sub_ready,
    input logic [1:0] sub_active,
    input logic       block_loading
);

  // LOADS
  a_load_into_free_sub :
  assert property (@(posedge clk) disable iff (!rst_n) issue_load |-> (!loading && sub_free[load_sub]));

  // Resident layers load before the run, so every weight done of the run belongs to a block.
  a_load_done_of_block :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> loading);

  a_load_one_unit_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) load_ahead_q <= 2'd1);

  // DISPATCH
  a_give_loaded_block :
  assert property (@(posedge clk) disable iff (!rst_n) (streamed && issue_tile) |-> sub_ready[block_sub]);

  a_give_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_tile && unit_open) |-> !block_wait_q);

  a_done_of_given_block :
  assert property (@(posedge clk) disable iff (!rst_n) (streamed && tile_done) |-> sub_active[open_sub_q]);

  // BLOCK WAIT
  a_block_wait_streamed :
  assert property (@(posedge clk) disable iff (!rst_n) block_loading |-> streamed);

  a_no_give_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) block_loading |-> !issue_tile);

endmodule

bind cmb_cmdproc_blocks cmb_cmdproc_blocks_chk u_cmb_cmdproc_blocks_chk (.*);
