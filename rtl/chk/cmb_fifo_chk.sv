// Assertions of the synchronous FIFO.
module cmb_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic               push,
    input logic               pop
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               tracking_q;  // one cycle out of reset
  logic [COUNT_W-1:0] count_next_q;  // count after the last handshakes
  logic               held_q;  // output offered and not taken
  logic [  WIDTH-1:0] out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      held_q     <= 1'b0;
    end else begin
      tracking_q <= 1'b1;
      held_q     <= out_valid && !out_ready;
    end
    count_next_q <= count + COUNT_W'(push) - COUNT_W'(pop);
    out_data_q   <= out_data;
  end

  // The reset term sits in the antecedent rather than in a disable clause, because units clear
  // their FIFOs with a one-cycle reset and the two simulators sample a disable clause differently.

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL_COUNT) |-> !in_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  // The count can pass DEPTH only where its width leaves room above it
  if (((1 << COUNT_W) - 1) > DEPTH) begin : g_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);
  end

  a_count_follows :
  assert property (@(posedge clk) (rst_n && tracking_q) |-> (count == count_next_q));

  // OUTPUT HANDSHAKE
  a_output_held :
  assert property (@(posedge clk) (rst_n && held_q) |-> (out_valid && (out_data === out_data_q)));

  // The words have no reset. A slot is offered only after a push has written it, so the
  // output must be known whenever it is valid.
  a_output_known :
  assert property (@(posedge clk) (rst_n && out_valid) |-> !$isunknown(out_data));

  a_count_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(count));

endmodule

bind cmb_fifo cmb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cmb_fifo_chk (.*);
