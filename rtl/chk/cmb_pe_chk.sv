// Assertions of the PE array: targets, product routing, retire and token order, half ownership.
module cmb_pe_chk
  import cmb_pkg::*;
#(
  parameter int PE_COUNT   = 16,
  parameter int DEPTH      = 28,
  parameter int PRODUCT_W  = 16,
  parameter int RD_LATENCY = 2
) (
  input logic                                                                 clk,
  input logic                                                                 rst_n,
  input logic         [PE_COUNT-1:0]                                          flush,       // either flush of the PE
  input logic         [PE_COUNT-1:0]                                          flush_copy,  // the PE's own, a cycle later
  input logic         [PE_COUNT-1:0]                                          in_valid,
  input logic         [PE_COUNT-1:0]                                          in_token,
  input logic         [PE_COUNT-1:0]                                          in_token_half,
  input cmb_lane_op_t [PE_COUNT-1:0]                                          in_op,
  input logic         [PE_COUNT-1:0][    LANES-1:0][MULTS-1:0][          7:0] in_weight,
  input logic         [PE_COUNT-1:0][LANES*3-1:1][          7:0]               in_value,
  input logic         [PE_COUNT-1:0][ACC_BANKS-1:0][LANES-1:0]                upd_valid,
  input logic         [PE_COUNT-1:0][ACC_BANKS-1:0]                           upd_half,
  input logic         [PE_COUNT-1:0][ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] upd_addr,
  input logic         [PE_COUNT-1:0][ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] upd_product,
  input logic         [PE_COUNT-1:0][          1:0]                           retire,
  input logic         [PE_COUNT-1:0]                                          token,
  input logic         [PE_COUNT-1:0]                                          token_half,
  input logic         [         1:0]                                          clear_half,
  input logic         [PE_COUNT-1:0]                                          read_clear,
  input logic         [PE_COUNT-1:0]                                          rd_valid,
  input logic         [PE_COUNT-1:0]                                          rd_half,
  input logic         [PE_COUNT-1:0][          3:0]                           rd_bank,
  input logic         [PE_COUNT-1:0][   ACC_AW-1:0]                           rd_addr,
  input logic         [PE_COUNT-1:0]                                          rd_rvalid,
  input logic         [PE_COUNT-1:0][    LANES-1:0][    SUM_W-1:0]            rd_data
);

  localparam int ROUTE_DELAY = 2;  // operation input to update register
  localparam int BUSY_DELAY = 4;  // operation input to the accumulator write stage
  localparam int ORDER_DEPTH = 8;  // items in flight per PE, with margin
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  for (genvar p = 0; p < PE_COUNT; p++) begin : g_pe

    // FLUSH COPY
    // The PE drops what it takes while its own flush copy is set, so nothing may come then.
    a_idle_after_flush :
    assert property (@(posedge clk) (rst_n && flush_copy[p])
      |-> !in_valid[p] && !in_token[p] && !rd_valid[p] && (clear_half == '0))
    else $error("PE %0d: input in the cycle after a flush", p);

    // VALUE COPIES
    a_value_copies :
    assert property (@(posedge clk) (rst_n && !flush[p] && in_valid[p])
      |-> (in_value[p] == {(LANES * 3 - 1) {in_op[p].value}}))
    else $error("PE %0d: a copy of the value differs from the operation's", p);

    // TARGETS
    logic       bank_clash;
    logic       bank_range;
    logic       addr_range;
    logic [1:0] op_halves;

    always_comb begin
      bank_clash = 1'b0;
      bank_range = 1'b1;
      addr_range = 1'b1;
      op_halves  = '0;
      for (int m = 0; m < MULTS; m++) begin
        if (in_op[p].tgt[m].lane_en != '0) begin
          op_halves[in_op[p].tgt[m].half] = 1'b1;
          if (int'(in_op[p].tgt[m].bank) >= ACC_BANKS) begin
            bank_range = 1'b0;
          end
          for (int l = 0; l < LANES; l++) begin
            if (in_op[p].tgt[m].lane_en[l] && (int'(in_op[p].tgt[m].addr[l]) >= DEPTH)) begin
              addr_range = 1'b0;
            end
          end
          for (int n = m + 1; n < MULTS; n++) begin
            if ((in_op[p].tgt[n].lane_en != '0)
                && (in_op[p].tgt[n].bank == in_op[p].tgt[m].bank)) begin
              bank_clash = 1'b1;
            end
          end
        end
      end
    end

    // Reset and flush terms sit inside the properties, because the simulators sample a
    // disable clause at different times.
    a_distinct_banks :
    assert property (@(posedge clk) (rst_n && !flush[p] && in_valid[p]) |-> !bank_clash)
    else $error("PE %0d: two multipliers of one operation in the same bank", p);

    a_bank_range :
    assert property (@(posedge clk) (rst_n && !flush[p] && in_valid[p]) |-> bank_range)
    else $error("PE %0d: target bank beyond the banks", p);

    a_addr_range :
    assert property (@(posedge clk) (rst_n && !flush[p] && in_valid[p]) |-> addr_range)
    else $error("PE %0d: target address beyond the accumulator depth", p);

    a_event_or_token :
    assert property (@(posedge clk) (rst_n && !flush[p]) |-> !(in_valid[p] && in_token[p]))
    else $error("PE %0d: event and token in one cycle", p);

    // PRODUCT ROUTING
    // Each product goes to the bank its multiplier names, in its own lane slice and at its lane's
    // address, and nowhere else.
    logic [ACC_BANKS-1:0][LANES-1:0]                route_valid;
    logic [ACC_BANKS-1:0]                           route_half;
    logic [ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] route_addr;
    logic [ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] route_product;

    always_comb begin
      route_valid   = '0;
      route_half    = '0;
      route_addr    = '0;
      route_product = '0;
      for (int m = 0; m < MULTS; m++) begin
        if (in_valid[p] && (in_op[p].tgt[m].lane_en != '0)
            && (int'(in_op[p].tgt[m].bank) < ACC_BANKS)) begin
          route_half[in_op[p].tgt[m].bank] = in_op[p].tgt[m].half;
          for (int l = 0; l < LANES; l++) begin
            route_valid[in_op[p].tgt[m].bank][l] = in_op[p].tgt[m].lane_en[l];
            route_addr[in_op[p].tgt[m].bank][l] = in_op[p].tgt[m].addr[l];
            route_product[in_op[p].tgt[m].bank][l] =
                PRODUCT_W'($signed(in_weight[p][l][m]) * $signed(in_op[p].value));
          end
        end
      end
    end

    logic [ROUTE_DELAY-1:0][ACC_BANKS-1:0][LANES-1:0]                route_valid_q;
    logic [ROUTE_DELAY-1:0][ACC_BANKS-1:0]                           route_half_q;
    logic [ROUTE_DELAY-1:0][ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] route_addr_q;
    logic [ROUTE_DELAY-1:0][ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] route_product_q;

    // The delay lines drop what enters during reset and flush, as the pipelines do.
    always_ff @(posedge clk) begin
      if (!rst_n || flush[p]) begin
        route_valid_q <= '0;
      end else begin
        route_valid_q <= {route_valid_q[ROUTE_DELAY-2:0], route_valid};
      end
      route_half_q    <= {route_half_q[ROUTE_DELAY-2:0], route_half};
      route_addr_q    <= {route_addr_q[ROUTE_DELAY-2:0], route_addr};
      route_product_q <= {route_product_q[ROUTE_DELAY-2:0], route_product};
    end

    for (genvar b = 0; b < ACC_BANKS; b++) begin : g_bank

      a_route_valid :
      assert property (@(posedge clk) (rst_n && !flush[p]) |->
        upd_valid[p][b] == route_valid_q[ROUTE_DELAY-1][b])
      else
        $error(
            "PE %0d bank %0d: update lanes %b, expected %b",
            p,
            b,
            upd_valid[p][b],
            route_valid_q[ROUTE_DELAY-1][b]
        );

      a_route_half :
      assert property (@(posedge clk) (rst_n && !flush[p] && (upd_valid[p][b] != '0))
        |-> (upd_half[p][b] == route_half_q[ROUTE_DELAY-1][b]))
      else $error("PE %0d bank %0d: update to the wrong half", p, b);

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        a_route_addr :
        assert property (@(posedge clk) (rst_n && !flush[p] && upd_valid[p][b][l])
          |-> (upd_addr[p][b][l] == route_addr_q[ROUTE_DELAY-1][b][l]))
        else $error("PE %0d bank %0d lane %0d: update to the wrong address", p, b, l);

        a_route_product :
        assert property (@(posedge clk) (rst_n && !flush[p] && upd_valid[p][b][l])
          |-> (upd_product[p][b][l] == route_product_q[ROUTE_DELAY-1][b][l]))
        else $error("PE %0d bank %0d lane %0d: wrong product", p, b, l);
      end

    end

    // RETIRE AND TOKEN ORDER
    // Items leave in the order they came: an operation that ends an item as one retire pulse on
    // the halves it names, a token as a token pulse after every earlier retire.
    logic [ORDER_DEPTH-1:0]      order_token;
    logic [ORDER_DEPTH-1:0][1:0] order_halves;
    logic [    ORDER_W-1:0]      order_head_q;
    logic [    ORDER_W-1:0]      order_tail_q;
    logic [      ORDER_W:0]      order_count_q;
    logic                        order_push;
    logic                        order_pop;
    logic [            1:0]      push_halves;

    assign order_push  = (in_valid[p] && (in_op[p].retire != '0)) || in_token[p];
    assign push_halves = in_token[p] ? {in_token_half[p], !in_token_half[p]} : in_op[p].retire;
    assign order_pop   = (retire[p] != '0) || token[p];

    always_ff @(posedge clk) begin
      if (!rst_n || flush[p]) begin
        order_head_q  <= '0;
        order_tail_q  <= '0;
        order_count_q <= '0;
      end else begin
        if (order_push) begin
          order_token[order_tail_q]  <= in_token[p];
          order_halves[order_tail_q] <= push_halves;
          order_tail_q               <= order_tail_q + 1'b1;
        end
        if (order_pop) begin
          order_head_q <= order_head_q + 1'b1;
        end
        order_count_q <= order_count_q + (ORDER_W + 1)'(order_push) - (ORDER_W + 1)'(order_pop);
      end
    end

    a_order_room :
    assert property (@(posedge clk) (rst_n && !flush[p]) |->
      !(order_push && (int'(order_count_q) == ORDER_DEPTH)))
    else $error("PE %0d: more items in flight than the order check holds", p);

    a_retire_in_order :
    assert property (@(posedge clk) (rst_n && !flush[p] && (retire[p] != '0))
      |-> (order_count_q != '0) && !order_token[order_head_q]
       && (retire[p] == order_halves[order_head_q]) && !token[p])
    else $error("PE %0d: retire %b out of order", p, retire[p]);

    a_token_in_order :
    assert property (@(posedge clk) (rst_n && !flush[p] && token[p])
      |-> (order_count_q != '0) && order_token[order_head_q]
       && (order_halves[order_head_q] == {token_half[p], !token_half[p]}))
    else $error("PE %0d: token overtook an operation or carries the wrong half", p);

    // HALF OWNERSHIP
    // A half is busy from an operation's input until its products leave the write stage.
    logic [BUSY_DELAY-1:0][1:0] busy_q;
    logic [           1:0]      busy;

    always_ff @(posedge clk) begin
      if (!rst_n || flush[p]) begin
        busy_q <= '0;
      end else begin
        busy_q <= {busy_q[BUSY_DELAY-2:0], in_valid[p] ? op_halves : 2'b00};
      end
    end

    always_comb begin
      busy = in_valid[p] ? op_halves : 2'b00;
      for (int s = 0; s < BUSY_DELAY; s++) begin
        busy = busy | busy_q[s];
      end
    end

    // A clearing read may meet updates of the next tile in other banks of its half, and each
    // accumulator slice checks its own bank.
    a_fire_idle_half :
    assert property (@(posedge clk) (rst_n && !flush[p] && rd_valid[p] && !read_clear[p])
      |-> !busy[rd_half[p]])
    else $error("PE %0d: fire read of half %0d with updates in flight", p, rd_half[p]);

    a_fire_bank :
    assert property (@(posedge clk) (rst_n && !flush[p] && rd_valid[p])
      |-> (int'(rd_bank[p]) < ACC_BANKS))
    else $error("PE %0d: fire read of bank %0d", p, rd_bank[p]);

    a_fire_addr :
    assert property (@(posedge clk) (rst_n && !flush[p] && rd_valid[p]) |-> (int'(rd_addr[p]) < DEPTH))
    else $error("PE %0d: fire read of word %0d", p, rd_addr[p]);

    a_release_idle_half :
    assert property (@(posedge clk) (rst_n && !flush[p]) |-> (clear_half & busy) == '0)
    else $error("PE %0d: half released with updates in flight", p);

    // FIRE READ LATENCY
    logic [RD_LATENCY-1:0] read_q;

    always_ff @(posedge clk) begin
      if (!rst_n || flush[p]) begin
        read_q <= '0;
      end else begin
        read_q <= {read_q[RD_LATENCY-2:0], rd_valid[p]};
      end
    end

    a_read_latency :
    assert property (@(posedge clk) (rst_n && !flush[p]) |-> rd_rvalid[p] == read_q[RD_LATENCY-1])
    else $error("PE %0d: fire read data not returned after %0d cycles", p, RD_LATENCY);

    // KNOWN DATA
    // The update and read data registers have no reset. Each is read only under its own valid
    // bit.
    a_valid_known :
    assert property (@(posedge clk) (rst_n && !flush[p]) |-> !$isunknown({upd_valid[p], rd_rvalid[p]}))
    else $error("PE %0d: unknown valid bit", p);

    for (genvar b = 0; b < ACC_BANKS; b++) begin : g_update_bank
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        a_update_known :
        assert property (@(posedge clk) (rst_n && !flush[p] && upd_valid[p][b][l])
          |-> !$isunknown({upd_half[p][b], upd_addr[p][b][l], upd_product[p][b][l]}))
        else $error("PE %0d: unknown bit in the update of bank %0d lane %0d", p, b, l);
      end
    end

    a_read_data_known :
    assert property (@(posedge clk) (rst_n && !flush[p] && rd_rvalid[p]) |-> !$isunknown(rd_data[p]))
    else $error("PE %0d: unknown bit in fire read data", p);

  end

endmodule

bind cmb_pe_array cmb_pe_chk #(
  .PE_COUNT (NUM_PE),
  .DEPTH    (ACC_DEPTH),
  .PRODUCT_W(PRODUCT_W)
) u_cmb_pe_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        ({NUM_PE{flush}} | flush_pe),
  .flush_copy   (flush_pe),
  .in_valid     (pe.valid),
  .in_token     (pe.token),
  .in_token_half(pe.token_half),
  .in_op        (pe.op),
  .in_weight    (pe.weight),
  .in_value     (pe.value),
  .upd_valid    (upd_valid),
  .upd_half     (upd_half),
  .upd_addr     (upd_addr),
  .upd_product  (upd_product),
  .retire       (retire),
  .token        (token),
  .token_half   (token_half),
  .clear_half   (hazard.clear_half),
  .read_clear   (hazard.read_clear),
  .rd_valid     (acc_rd.valid),
  .rd_half      (acc_rd.half),
  .rd_bank      (acc_rd.bank),
  .rd_addr      (acc_rd.addr),
  .rd_rvalid    (rd_rvalid),
  .rd_data      (rd_data)
);
