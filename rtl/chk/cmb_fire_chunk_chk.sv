// Assertions of the channel-major collector: its ring words are held until taken and stay in the group.
module cmb_fire_chunk_chk #(
    parameter  int NUM_PE  = cmb_pkg::NUM_PE,
    localparam int INDEX_W = $clog2(NUM_PE * cmb_pkg::LANES + 1),
    localparam int RING_W  = cmb_pkg::EVT_AW + 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        flush,
    input logic                                        sending_q,
    input logic [INDEX_W-1:0]                          index_q,
    input logic [INDEX_W-1:0]                          count_q,
    input logic                                        step_pop,
    input logic                                        out_valid,
    input logic                                        out_ready,
    input logic [        1:0][             RING_W-1:0] out_offset,
    input logic [        1:0][cmb_pkg::EVT_WORD_W-1:0] out_data
);

  a_send_in_group :
  assert property (@(posedge clk) (rst_n && !flush && sending_q)
    |-> ((count_q != '0) && (index_q < count_q)));

  a_no_step_while_sending :
  assert property (@(posedge clk) (rst_n && !flush && step_pop) |-> !sending_q);

  a_words_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready && !flush) |=> (out_valid && $stable(
      out_offset
  ) && $stable(
      out_data
  )));

endmodule

bind cmb_fire_chunk cmb_fire_chunk_chk #(.NUM_PE(NUM_PE)) u_cmb_fire_chunk_chk (.*);
