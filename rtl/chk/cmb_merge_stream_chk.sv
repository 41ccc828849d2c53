// Assertions of a merge stream: the one-hot head selects follow the slot.
module cmb_merge_stream_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [2:0] slot_q,
    input logic [7:0] head_select_q,
    input logic [7:0] next_select_q,
    input logic [1:0] pop,
    input logic [3:0] word_pop
);

  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  a_head_select :
  assert property (@(posedge clk) (rst_n && !flush) |-> (head_select_q == (8'd1 << slot_q)));

  a_next_select :
  assert property (@(posedge clk) (rst_n && !flush)
    |-> (next_select_q == (8'd1 << 3'(slot_q + 3'd1))));

  a_one_pop_kind :
  assert property (@(posedge clk) (rst_n && !flush) |-> ((pop == '0) || (word_pop == '0)));

endmodule

bind cmb_merge_stream cmb_merge_stream_chk u_cmb_merge_stream_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .slot_q       (slot_q),
    .head_select_q(head_select_q),
    .next_select_q(next_select_q),
    .pop          (pop),
    .word_pop     (word_pop)
);
