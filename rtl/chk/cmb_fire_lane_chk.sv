// Assertions of one fire lane: its queues never overflow and its reservations stay in range.
module cmb_fire_lane_chk #(
    parameter  int RESULT_DEPTH = 8,
    parameter  int ENTRY_W      = 8,
    parameter  int TAG_W        = 4,
    parameter  int STEP_W       = 7,
    localparam int RCOUNT_W     = $clog2(RESULT_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                bias_valid_q,
    input logic                queue_in_ready,
    input logic                final_valid_q,
    input logic                result_in_ready,
    input logic [RCOUNT_W-1:0] result_count,
    input logic [RCOUNT_W-1:0] reserved_q,
    input logic                prm_rvalid,
    input logic                loading_q,
    input logic                load_stream,
    input logic [  STEP_W-1:0] request_count_q,
    input logic [  STEP_W-1:0] pop_count_q,

    // queue words and pipelines without reset
    input logic                                                pool_max_q,
    input logic                                                bias_first_q,
    input logic [cmb_pkg::LANES-1:0][cmb_pkg::SUM_W-1:0]       largest_q,
    input logic                                                head_valid,
    input logic                                                head_pop,
    input logic [       ENTRY_W-1:0]                           head_entry,
    input logic                                                rq_valid,
    input logic [         TAG_W-1:0]                           rq_tag,
    input logic                                                out_has_value,
    input logic signed [        7:0]                           rq_value,
    input logic [cmb_pkg::LANES-1:0][7:0]                      final_values_q,
    input logic                                                result_valid,
    input logic [cmb_pkg::LANES-1:0][7:0]                      result_values
);

  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  a_queue_no_overflow :
  assert property (@(posedge clk) (rst_n && !flush && bias_valid_q) |-> queue_in_ready);

  a_result_no_overflow :
  assert property (@(posedge clk) (rst_n && !flush && final_valid_q) |-> result_in_ready);

  a_reserved_in_range :
  assert property (@(posedge clk) (rst_n && !flush) |->
    (reserved_q <= RCOUNT_W'(RESULT_DEPTH)) && (result_count <= reserved_q));

  // Reads granted just before a flush or a reset still return in the two cycles after it.
  logic [1:0] rst_n_q;  // rst_n at the last two edges

  always_ff @(posedge clk) rst_n_q <= {rst_n_q[0], rst_n};

  a_param_return_expected :
  assert property (@(posedge clk) (rst_n && !flush && prm_rvalid) |-> (loading_q || $past(
      flush
  ) || $past(
      flush, 2
  ) || (rst_n_q != 2'b11)));

  // A streamed parameter word may only replace the slot of a step that has left the queue.
  a_stream_window :
  assert property (@(posedge clk) (rst_n && !flush && loading_q && load_stream)
    |-> ((request_count_q - pop_count_q) <= STEP_W'(cmb_pkg::MAX_GROUPS)));

  // QUEUE WORDS
  // The queues and pipelines of the lane hold data without reset, each under a valid bit that
  // resets. Their words must be known whenever that bit is set.
  a_head_known :
  assert property (@(posedge clk) (rst_n && !flush && head_valid) |-> !$isunknown(head_entry));

  a_head_pop_valid :
  assert property (@(posedge clk) (rst_n && !flush && head_pop) |-> head_valid);

  // The largest sum is read only after the window's first read has written it.
  a_largest_known :
  assert property (@(posedge clk) (rst_n && !flush && bias_valid_q && pool_max_q && !bias_first_q)
    |-> !$isunknown(largest_q));

  a_requant_tag_known :
  assert property (@(posedge clk) (rst_n && !flush && rq_valid) |-> !$isunknown(rq_tag));

  a_requant_value_known :
  assert property (@(posedge clk) (rst_n && !flush && rq_valid && out_has_value)
    |-> !$isunknown(rq_value));

  a_final_known :
  assert property (@(posedge clk) (rst_n && !flush && final_valid_q)
    |-> !$isunknown(final_values_q));

  a_result_known :
  assert property (@(posedge clk) (rst_n && !flush && result_valid) |-> !$isunknown(result_values));

endmodule

bind cmb_fire_lane cmb_fire_lane_chk #(
    .RESULT_DEPTH(RESULT_DEPTH),
    .ENTRY_W     (ENTRY_W),
    .TAG_W       (TAG_W),
    .STEP_W      (STEP_W)
) u_cmb_fire_lane_chk (.*);
