// Assertions of the dense tile buffer writer: queue room, staging bounds and the landing place.
module cmb_ingest_buf_chk #(
    parameter int SLOTS  = 24,
    parameter int PLACES = 9,
    parameter int HAVE_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              even_push,
    input logic              even_in_ready,
    input logic              odd_push,
    input logic              odd_in_ready,
    input logic [       1:0] emit,
    input logic [HAVE_W-1:0] have,
    input logic [HAVE_W-1:0] after,
    input logic [PLACES-1:0] place,
    input logic              ready,
    input logic              final_seen
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ROOM
  // Words are chosen a cycle ahead, so the queues must have kept a place for them.
  a_even_room :
  assert property (even_push |-> even_in_ready);

  a_odd_room :
  assert property (odd_push |-> odd_in_ready);

  // STAGING
  a_have_bound :
  assert property (int'(have) <= SLOTS);

  // Whole words leave, and a part word only at the end.
  a_emit_whole :
  assert property (emit != '0 |-> (int'(have) >= 8 * int'(emit)) || (final_seen && (int'(have) > 8 * (int'(emit) - 1))));

  a_after :
  assert property (int'(after) == ((int'(have) > 8 * int'(emit)) ? int'(have) - 8 * int'(emit) : 0));

  // An input is taken only where all of it fits, at the one place that follows the staged events.
  a_ready_room :
  assert property (ready |-> (int'(after) + PLACES - 1 <= SLOTS) && $onehot(place) && place[after]);

endmodule

bind cmb_ingest_buf cmb_ingest_buf_chk #(
    .SLOTS (SLOTS),
    .PLACES(PLACES),
    .HAVE_W(HAVE_W)
) u_cmb_ingest_buf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .even_push    (even_push),
    .even_in_ready(even_in_ready),
    .odd_push     (odd_push),
    .odd_in_ready (odd_in_ready),
    .emit         (emit_q),
    .have         (have_q),
    .after        (after_q),
    .place        (place_q),
    .ready        (ready_q),
    .final_seen   (final_q)
);
