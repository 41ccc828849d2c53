// Assertions of the weight stager: item order, read latency and the issue handshake.
module cmb_wstage_chk
  import cmb_pkg::*;
#(
  parameter int PE_COUNT    = 16,
  parameter int QUEUE_DEPTH = 4
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      flush,
  input logic       [PE_COUNT-1:0] issue_valid,
  input logic       [PE_COUNT-1:0] issue_ready,
  input cmb_issue_t [PE_COUNT-1:0] issue_item,
  input logic       [PE_COUNT-1:0] wrd_valid,
  input logic       [PE_COUNT-1:0] wrd_ready,
  input logic       [PE_COUNT-1:0] wrd_rvalid,
  input logic       [PE_COUNT-1:0] pe_valid,
  input logic       [PE_COUNT-1:0] pe_token,
  input logic       [PE_COUNT-1:0] pe_token_half,
  input cmb_pe_op_t [PE_COUNT-1:0] pe_op
);

  localparam int ORDER_DEPTH = 16;  // queue, read slots and output register
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  if (ORDER_DEPTH < QUEUE_DEPTH + SPAD_RD_LATENCY + 1) begin : g_depth_check
    $error("order check shallower than the stager");
  end

  for (genvar p = 0; p < PE_COUNT; p++) begin : g_pe

    // ITEM ORDER
    // Every accepted item reaches the PE once and in order, an event with its operation and a
    // token with its half.
    logic       [ORDER_DEPTH-1:0] order_token;
    logic       [ORDER_DEPTH-1:0] order_token_half;
    cmb_pe_op_t [ORDER_DEPTH-1:0] order_op;
    logic       [    ORDER_W-1:0] order_head_q;
    logic       [    ORDER_W-1:0] order_tail_q;
    logic       [      ORDER_W:0] order_count_q;
    logic                         order_push;
    logic                         order_pop;

    assign order_push = issue_valid[p] && issue_ready[p];
    assign order_pop  = pe_valid[p] || pe_token[p];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        order_head_q  <= '0;
        order_tail_q  <= '0;
        order_count_q <= '0;
      end else begin
        if (order_push) begin
          order_token[order_tail_q]      <= issue_item[p].token;
          order_token_half[order_tail_q] <= issue_item[p].token_half;
          order_op[order_tail_q]         <= issue_item[p].op;
          order_tail_q                   <= order_tail_q + 1'b1;
        end
        if (order_pop) begin
          order_head_q <= order_head_q + 1'b1;
        end
        order_count_q <= order_count_q + (ORDER_W + 1)'(order_push) - (ORDER_W + 1)'(order_pop);
      end
    end

    // Reset and flush terms sit inside the properties, because the simulators sample a
    // disable clause at different times.
    a_order_room :
    assert property (@(posedge clk) (rst_n && !flush) |->
      !(order_push && (int'(order_count_q) == ORDER_DEPTH)))
    else $error("PE %0d: more items than the stager can hold", p);

    a_event_in_order :
    assert property (@(posedge clk) (rst_n && !flush && pe_valid[p])
      |-> (order_count_q != '0) && !order_token[order_head_q]
       && (pe_op[p] == order_op[order_head_q]))
    else $error("PE %0d: operation out of order or changed", p);

    a_token_in_order :
    assert property (@(posedge clk) (rst_n && !flush && pe_token[p])
      |-> (order_count_q != '0) && order_token[order_head_q]
       && (pe_token_half[p] == order_token_half[order_head_q]))
    else $error("PE %0d: token out of order", p);

    a_event_or_token :
    assert property (@(posedge clk) (rst_n && !flush) |-> !(pe_valid[p] && pe_token[p]))
    else $error("PE %0d: event and token in one cycle", p);

    // READ LATENCY
    // Each grant returns its word exactly SPAD_RD_LATENCY cycles later, and each event leaves the
    // cycle after its word.
    logic [SPAD_RD_LATENCY-1:0] grant_q;
    logic                       rvalid_q;
    logic                       flushed_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        grant_q   <= '0;
        rvalid_q  <= 1'b0;
        flushed_q <= 1'b0;
      end else begin
        grant_q   <= {grant_q[SPAD_RD_LATENCY-2:0], wrd_valid[p] && wrd_ready[p]};
        rvalid_q  <= wrd_rvalid[p] && !flush;
        flushed_q <= flush;
      end
    end

    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrd_rvalid[p] == grant_q[SPAD_RD_LATENCY-1])
    else $error("PE %0d: weight word not returned after %0d cycles", p, SPAD_RD_LATENCY);

    a_event_has_word :
    assert property (@(posedge clk) (rst_n && !flush && !flushed_q && pe_valid[p]) |-> rvalid_q)
    else $error("PE %0d: operation left without its weight word", p);

    a_no_read_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !wrd_valid[p] && !issue_ready[p])
    else $error("PE %0d: request or ready during flush", p);

  end

endmodule

bind cmb_wstage cmb_wstage_chk #(
  .PE_COUNT   (NUM_PE),
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_cmb_wstage_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        (flush),
  .issue_valid  (issue.valid),
  .issue_ready  (issue.ready),
  .issue_item   (issue.item),
  .wrd_valid    (wrd.valid),
  .wrd_ready    (wrd.ready),
  .wrd_rvalid   (wrd.rvalid),
  .pe_valid     (pe.valid),
  .pe_token     (pe.token),
  .pe_token_half(pe.token_half),
  .pe_op        (pe.op)
);
