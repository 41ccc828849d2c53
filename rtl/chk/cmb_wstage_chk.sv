// Assertions of the weight stager: item order, FC retires, read latency and the issue handshake.
module cmb_wstage_chk
  import cmb_pkg::*;
#(
  parameter int PE_COUNT    = 16,
  parameter int QUEUE_DEPTH = 16,
  parameter int LIST_DEPTH  = 4
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        flush,
  input logic                        fc_mode,
  input logic                        int4,
  input logic         [  WGT_AW-1:0] entry_base,
  input logic         [PE_COUNT-1:0] issue_valid,
  input logic         [PE_COUNT-1:0] issue_ready,
  input cmb_issue_t   [PE_COUNT-1:0] issue_item,
  input logic         [PE_COUNT-1:0] wrd_valid,
  input logic         [PE_COUNT-1:0] wrd_ready,
  input logic         [PE_COUNT-1:0] wrd_sub,
  input logic         [PE_COUNT-1:0][WGT_AW-1:0] wrd_addr,
  input logic         [PE_COUNT-1:0] wrd_rvalid,
  input logic         [PE_COUNT-1:0] pe_valid,
  input logic         [PE_COUNT-1:0] pe_token,
  input logic         [PE_COUNT-1:0] pe_token_half,
  input cmb_lane_op_t [PE_COUNT-1:0] pe_op,
  input logic         [PE_COUNT-1:0][LANES-1:0][MULTS-1:0][7:0] pe_weight,
  input logic         [PE_COUNT-1:0][LANES*3-1:1][7:0]          pe_value
);

  localparam int ORDER_DEPTH = 32;  // queue, pointer slots, list queue, read slots and register
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  if (ORDER_DEPTH < QUEUE_DEPTH + LIST_DEPTH + 2 * SPAD_RD_LATENCY + 1) begin : g_depth_check
    $error("order check shallower than the stager");
  end

  // A CONV or PW operation as the PE takes it: the shared targets copied to every enabled lane.
  function automatic cmb_lane_op_t expand(cmb_pe_op_t op);
    cmb_lane_op_t lane_op;
    lane_op       = '0;
    lane_op.value = op.value;
    for (int m = 0; m < MULTS; m++) begin
      lane_op.tgt[m].half = op.tgt[m].half;
      lane_op.tgt[m].bank = op.tgt[m].bank;
      if (op.tgt[m].valid) begin
        lane_op.tgt[m].lane_en         = op.lane_en;
        lane_op.retire[op.tgt[m].half] = 1'b1;
      end
      for (int l = 0; l < LANES; l++) begin
        lane_op.tgt[m].addr[l] = op.tgt[m].addr;
      end
    end
    return lane_op;
  endfunction

  // SETTINGS
  // Reset and flush terms sit inside the properties, because the simulators sample a disable
  // clause at different times. The settings are compared with the cycle before, so that cycle
  // must be out of reset too.
  logic any_items;
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  a_settings_stable :
  assert property (@(posedge clk) (rst_n && rst_n_q && !flush && any_items) |-> $stable(
      {fc_mode, int4, entry_base}
  ))
  else $error("layer settings changed with items in the stager");

  logic [PE_COUNT-1:0] pe_busy;

  assign any_items = (pe_busy != '0);

  for (genvar p = 0; p < PE_COUNT; p++) begin : g_pe

    // ITEM ORDER
    // Every accepted item reaches the PE in order: a token with its half, a CONV item as one
    // operation, and an FC item as operations of its value and half of which only the last retires.
    logic       [ORDER_DEPTH-1:0] order_token;
    logic       [ORDER_DEPTH-1:0] order_token_half;
    logic       [ORDER_DEPTH-1:0] order_fc;
    cmb_pe_op_t [ORDER_DEPTH-1:0] order_op;
    logic       [    ORDER_W-1:0] order_head_q;
    logic       [    ORDER_W-1:0] order_tail_q;
    logic       [      ORDER_W:0] order_count_q;
    logic                         order_push;
    logic                         order_pop;
    logic                         fc_head;
    cmb_pe_op_t                   head_op;
    logic                         fc_shape;

    assign order_push = issue_valid[p] && issue_ready[p];
    assign order_pop  = (pe_valid[p] && (!fc_head || (pe_op[p].retire != '0))) || pe_token[p];
    assign fc_head    = order_fc[order_head_q];
    assign head_op    = order_op[order_head_q];
    assign pe_busy[p] = (order_count_q != '0);

    always_comb begin
      fc_shape = (pe_op[p].value == head_op.value)
                 && ((pe_op[p].retire == '0) || (pe_op[p].retire == (2'b01 << head_op.tgt[0].half)));
      for (int k = 0; k < MULTS; k++) begin
        if ((pe_op[p].tgt[k].bank != 4'(k)) || (pe_op[p].tgt[k].half != head_op.tgt[0].half)) begin
          fc_shape = 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        order_head_q  <= '0;
        order_tail_q  <= '0;
        order_count_q <= '0;
      end else begin
        if (order_push) begin
          order_token[order_tail_q]      <= issue_item[p].token;
          order_token_half[order_tail_q] <= issue_item[p].token_half;
          order_fc[order_tail_q]         <= fc_mode;
          order_op[order_tail_q]         <= issue_item[p].op;
          order_tail_q                   <= order_tail_q + 1'b1;
        end
        if (order_pop) begin
          order_head_q <= order_head_q + 1'b1;
        end
        order_count_q <= order_count_q + (ORDER_W + 1)'(order_push) - (ORDER_W + 1)'(order_pop);
      end
    end

    a_order_room :
    assert property (@(posedge clk) (rst_n && !flush) |->
      !(order_push && (int'(order_count_q) == ORDER_DEPTH)))
    else $error("PE %0d: more items than the stager can hold", p);

    a_event_in_order :
    assert property (@(posedge clk) (rst_n && !flush && pe_valid[p] && !fc_head)
      |-> (order_count_q != '0) && !order_token[order_head_q]
       && (pe_op[p] == expand(
        head_op
    )))
    else $error("PE %0d: operation out of order or changed", p);

    a_fc_in_order :
    assert property (@(posedge clk) (rst_n && !flush && pe_valid[p] && fc_head)
      |-> (order_count_q != '0) && !order_token[order_head_q] && fc_shape)
    else $error("PE %0d: FC operation with another value, half or bank order", p);

    a_token_in_order :
    assert property (@(posedge clk) (rst_n && !flush && pe_token[p])
      |-> (order_count_q != '0) && order_token[order_head_q]
       && (pe_token_half[p] == order_token_half[order_head_q]))
    else $error("PE %0d: token out of order", p);

    a_event_or_token :
    assert property (@(posedge clk) (rst_n && !flush) |-> !(pe_valid[p] && pe_token[p]))
    else $error("PE %0d: event and token in one cycle", p);

    // READ LATENCY
    // Each grant returns its word exactly SPAD_RD_LATENCY cycles later, and each CONV operation
    // leaves the cycle after its word.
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
    assert property (@(posedge clk) (rst_n && !flush && !flushed_q && pe_valid[p] && !fc_head)
      |-> rvalid_q)
    else $error("PE %0d: operation left without its weight word", p);

    logic fc_lanes;

    always_comb begin
      fc_lanes = 1'b0;
      for (int k = 0; k < MULTS; k++) begin
        fc_lanes = fc_lanes | (pe_op[p].tgt[k].lane_en != '0);
      end
    end

    a_fc_lanes_have_word :
    assert property (@(posedge clk)
      (rst_n && !flush && !flushed_q && pe_valid[p] && fc_head && fc_lanes) |-> rvalid_q)
    else $error("PE %0d: FC products without an entry word", p);

    a_read_held :
    assert property (@(posedge clk) (rst_n && !flush && wrd_valid[p] && !wrd_ready[p])
      |=> (!rst_n || flush || (wrd_valid[p] && $stable({wrd_sub[p], wrd_addr[p]}))))
    else $error("PE %0d: weight read changed or withdrawn before its grant", p);

    a_no_read_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !wrd_valid[p] && !issue_ready[p])
    else $error("PE %0d: request or ready during flush", p);

    // KNOWN OPERATIONS
    // The read slots and the operation register have no reset, and load only under their valid
    // bits.
    a_flags_known :
    assert property (@(posedge clk) (rst_n && !flush)
      |-> !$isunknown({pe_valid[p], pe_token[p], pe_token_half[p]}))
    else $error("PE %0d: unknown valid or token", p);

    a_op_known :
    assert property (@(posedge clk) (rst_n && !flush && pe_valid[p])
      |-> !$isunknown({pe_op[p], pe_weight[p], pe_value[p]}))
    else $error("PE %0d: unknown bit in an operation", p);

  end

endmodule

bind cmb_wstage cmb_wstage_chk #(
  .PE_COUNT   (NUM_PE),
  .QUEUE_DEPTH(QUEUE_DEPTH),
  .LIST_DEPTH (LIST_DEPTH)
) u_cmb_wstage_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        (flush),
  .fc_mode      (g_pe[0].fc_mode_q),
  .int4         (g_pe[0].int4_q),
  .entry_base   (g_pe[0].entry_base_q),
  .issue_valid  (issue.valid),
  .issue_ready  (issue.ready),
  .issue_item   (issue.item),
  .wrd_valid    (wrd.valid),
  .wrd_ready    (wrd.ready),
  .wrd_sub      (wrd.sub),
  .wrd_addr     (wrd.addr),
  .wrd_rvalid   (wrd.rvalid),
  .pe_valid     (pe.valid),
  .pe_token     (pe.token),
  .pe_token_half(pe.token_half),
  .pe_op        (pe.op),
  .pe_weight    (pe.weight),
  .pe_value     (pe.value)
);
