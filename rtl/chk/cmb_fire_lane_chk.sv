// Assertions of one fire lane: its queues never overflow and its reservations stay in range.
module cmb_fire_lane_chk #(
    parameter  int RESULT_DEPTH = 8,
    localparam int RCOUNT_W     = $clog2(RESULT_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                sum_valid,
    input logic                queue_in_ready,
    input logic                final_valid_q,
    input logic                result_in_ready,
    input logic [RCOUNT_W-1:0] result_count,
    input logic [RCOUNT_W-1:0] reserved_q,
    input logic                prm_rvalid,
    input logic                loading_q,
    input logic                load_stream,
    input logic [         6:0] request_count_q,
    input logic [         6:0] pop_count_q
);

  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  a_queue_no_overflow :
  assert property (@(posedge clk) (rst_n && !flush && sum_valid) |-> queue_in_ready);

  a_result_no_overflow :
  assert property (@(posedge clk) (rst_n && !flush && final_valid_q) |-> result_in_ready);

  a_reserved_in_range :
  assert property (@(posedge clk) (rst_n && !flush) |->
    (reserved_q <= RCOUNT_W'(RESULT_DEPTH)) && (result_count <= reserved_q));

  // Reads granted just before a flush still return in the two cycles after it.
  a_param_return_expected :
  assert property (@(posedge clk) (rst_n && !flush && prm_rvalid) |-> (loading_q || $past(
      flush
  ) || $past(
      flush, 2
  )));

  // A streamed parameter word may only replace the slot of a step that has left the queue.
  a_stream_window :
  assert property (@(posedge clk) (rst_n && !flush && loading_q && load_stream)
    |-> ((request_count_q - pop_count_q) <= 7'(cmb_pkg::MAX_GROUPS)));

endmodule

bind cmb_fire_lane cmb_fire_lane_chk #(.RESULT_DEPTH(RESULT_DEPTH)) u_cmb_fire_lane_chk (.*);
