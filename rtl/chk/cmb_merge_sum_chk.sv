// Assertions of the pooling sums: input word, read return, write buffer room and word hazards.
module cmb_merge_sum_chk
  import cmb_pkg::EVT_BANK_W, cmb_pkg::EVT_AW, cmb_pkg::EVT_WORD_W;
#(
    parameter int GROUP_W    = 9,
    parameter int WB_DEPTH   = 4,
    parameter int WB_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // INPUT
    input logic [2:0] in_first,
    input logic [3:0] in_count,
    input logic [3:0] in_pop,

    // PIPELINE
    input logic                  hand_pop,
    input logic [   GROUP_W-1:0] hand_group,
    input logic                  land_valid,
    input logic                  wait_valid,
    input logic [   GROUP_W-1:0] wait_group,
    input logic                  wait_from_buffer,
    input logic [   GROUP_W-1:0] land_group,
    input logic                  read_data,
    input logic                  wb_written,
    input logic [   GROUP_W-1:0] wb_head_group,
    input logic [WB_COUNT_W-1:0] wb_count,

    // READ PORT
    input logic                  rd_valid,
    input logic                  rd_ready,
    input logic [EVT_BANK_W-1:0] rd_bank,
    input logic [    EVT_AW-1:0] rd_addr,

    // WRITE PORT
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [EVT_BANK_W-1:0] wr_bank,
    input logic [    EVT_AW-1:0] wr_addr,
    input logic [EVT_WORD_W-1:0] wr_wdata
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // INPUT WORD
  a_pop_shown :
  assert property (in_pop <= in_count);

  a_word_bounds :
  assert property ((4'(in_first) + in_count) <= 4'd8);

  // READ-MODIFY-WRITE
  // The sum is taken exactly when the read data arrives, and a result always finds room.
  a_read_returns :
  assert property (land_valid |-> read_data);

  a_buffer_room :
  assert property ((wb_count <= WB_COUNT_W'(WB_DEPTH))
                   and (land_valid |-> (wb_count != WB_COUNT_W'(WB_DEPTH))));

  // The forwarding takes no sum from the read just before, which the run order guarantees.
  a_runs_alternate :
  assert property (wait_valid && land_valid |-> (wait_group != land_group));

  // The bank grants one port a cycle, which the forwarding relies on.
  a_no_read_beside_write :
  assert property (!(hand_pop && wb_written && (hand_group == wb_head_group)));

  a_read_held :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable({rd_bank, rd_addr}));

  a_write_held :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable({wr_bank, wr_addr, wr_wdata}));

  // Forwarding must be seen by the tests.
  c_from_buffer :
  cover property (wait_valid && wait_from_buffer);

endmodule

bind cmb_merge_sum cmb_merge_sum_chk #(
    .GROUP_W   (GROUP_W),
    .WB_DEPTH  (WB_DEPTH),
    .WB_COUNT_W(WB_COUNT_W)
) u_cmb_merge_sum_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .in_first        (in_first),
    .in_count        (in_count),
    .in_pop          (in_pop),
    .hand_pop        (hand_pop),
    .hand_group      (hand_group),
    .land_valid      (land_valid_q),
    .wait_valid      (wait_valid_q),
    .wait_group      (wait_group_q),
    .wait_from_buffer(wait_from_buffer),
    .land_group      (land_group_q),
    .read_data       (sum_rd.rvalid),
    .wb_written      (wb_written),
    .wb_head_group   (wb_group_q[wb_head_q]),
    .wb_count        (wb_count_q),
    .rd_valid        (sum_rd.valid),
    .rd_ready        (sum_rd.ready),
    .rd_bank         (sum_rd.bank),
    .rd_addr         (sum_rd.addr),
    .wr_valid        (sum_wr.valid),
    .wr_ready        (sum_wr.ready),
    .wr_bank         (sum_wr.bank),
    .wr_addr         (sum_wr.addr),
    .wr_wdata        (sum_wr.wdata)
);
