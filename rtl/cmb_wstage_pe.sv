// Weight stager of one PE: issue queue, weight and FC entry reads, and the operation register.
module cmb_wstage_pe
  import cmb_pkg::*;
#(
  parameter  int QUEUE_DEPTH  = 16,
  parameter  int LIST_DEPTH   = 4,
  localparam int VALUE_COPIES = LANES * 3
) (
  input logic              clk,
  input logic              rst_n,      // also low in a flush
  input logic              fc_mode,
  input logic              int4,
  input logic [WGT_AW-1:0] entry_base,

  // ISSUE
  input  logic       issue_valid,
  output logic       issue_ready,
  input  cmb_issue_t issue_item,

  // WEIGHT READ
  output logic                  rd_valid,
  input  logic                  rd_ready,
  output logic                  rd_sub,
  output logic [    WGT_AW-1:0] rd_addr,
  input  logic [WGT_WORD_W-1:0] rd_data,

  // OPERATION
  output logic out_valid,
  output logic out_token,
  output logic out_token_half,
  output cmb_lane_op_t out_op,
  output logic [LANES-1:0][MULTS-1:0][7:0] out_weight,
  output logic [VALUE_COPIES-1:1][7:0] out_value,  // copies of out_op.value
  output logic [FC_COUNT_W-1:0] out_entries  // valid FC entries of the operation
);

  localparam int READ_STAGES = SPAD_RD_LATENCY;
  localparam int LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam int PTR_FIELDS_W = 2 * FC_FIELD_W;

  typedef struct packed {
    logic              token;
    logic              token_half;
    logic              read;
    logic              sub;
    logic [2:0]        slot;
    logic signed [7:0] value;
    logic              half;
  } ptr_slot_t;  // item waiting for its pointer word

  typedef struct packed {
    logic                  token;
    logic                  token_half;
    logic                  sub;
    logic signed [7:0]     value;
    logic                  half;
    logic [WGT_AW-1:0]     start;
    logic [FC_FIELD_W-1:0] words;
  } list_t;  // entry list of one FC input, or a token behind them

  typedef struct packed {
    logic       token;
    logic       token_half;
    logic       fc;
    logic       read;
    logic       last;
    logic       nibble;
    cmb_pe_op_t op;
  } out_slot_t;  // operation waiting for its word

  // ISSUE QUEUE
  logic       head_valid;
  logic       head_pop;
  cmb_issue_t head;

  cmb_fifo #(
    .WIDTH($bits(cmb_issue_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_valid),
    .in_ready (issue_ready),
    .in_data  (issue_item),
    .out_valid(head_valid),
    .out_ready(head_pop),
    .out_data (head),
    // verilator lint_off PINCONNECTEMPTY
    .count    ()              // ready alone tells when there is space
    // verilator lint_on PINCONNECTEMPTY
  );

  // PORT REQUESTS
  // A CONV item reads its weight word. In FC mode a pointer read goes ahead of the entry reads,
  // which lets the next input's pointer arrive while the current list is still being read. A
  // refused entry read keeps the port until it is granted, because a scratchpad request may not
  // change before its grant.
  logic              conv_read;
  logic              ptr_read;
  logic              entry_read;
  logic              entry_wait_q;  // entry read refused in the last cycle
  logic              port_taken;
  logic [WGT_AW-1:0] entry_addr;
  logic              list_sub;

  assign port_taken = conv_read || ptr_read;
  assign rd_valid   = rst_n && (port_taken || entry_read);
  assign rd_sub     = port_taken ? head.sub : list_sub;
  assign rd_addr    = port_taken ? head.waddr : entry_addr;

  // CONV ITEMS
  // Tokens leave the queue without a read and take the same slots as events, which keeps order.
  logic conv_go;

  assign conv_read = !fc_mode && head_valid && !head.token;
  assign conv_go   = !fc_mode && head_valid && (head.token || rd_ready);

  // POINTER STAGE
  // The pointer word read last is kept, so the inputs that share it read it once. A token clears
  // the tag, because the next work unit may belong to another layer.
  logic                                           tag_valid_q;
  logic                                           tag_sub_q;
  logic      [      WGT_AW-1:0]                   tag_addr_q;
  logic                                           ptr_hit;
  logic                                           ptr_room;
  logic                                           ptr_granted;
  logic                                           ptr_go;
  logic      [LIST_COUNT_W-1:0]                   list_count;
  logic      [LIST_COUNT_W-1:0]                   ptr_inflight;
  logic      [ READ_STAGES-1:0]                   ptr_valid_q;
  ptr_slot_t [ READ_STAGES-1:0]                   ptr_slot_q;
  logic      [     FC_PTRS-1:0][PTR_FIELDS_W-1:0] ptr_cache_q;

  always_comb begin
    ptr_inflight = '0;
    for (int s = 0; s < READ_STAGES; s++) begin
      ptr_inflight = ptr_inflight + LIST_COUNT_W'(ptr_valid_q[s]);
    end
  end

  assign ptr_room = (int'(list_count) + int'(ptr_inflight)) < LIST_DEPTH;
  assign ptr_hit = tag_valid_q && (tag_sub_q == head.sub) && (tag_addr_q == head.waddr);
  assign ptr_read = fc_mode && head_valid && !head.token && !ptr_hit && ptr_room && !entry_wait_q;
  assign ptr_granted = ptr_read && rd_ready;
  assign ptr_go = fc_mode && head_valid && ptr_room && (head.token || ptr_hit || ptr_granted);
  assign head_pop = conv_go || ptr_go;

  always_ff @(posedge clk) begin
    if (!rst_n || !fc_mode) begin
      tag_valid_q <= 1'b0;
    end else if (ptr_go && head.token) begin
      tag_valid_q <= 1'b0;
    end else if (ptr_granted) begin
      tag_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ptr_granted) begin
      tag_sub_q  <= head.sub;
      tag_addr_q <= head.waddr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_valid_q <= '0;
    end else begin
      ptr_valid_q <= {ptr_valid_q[READ_STAGES-2:0], ptr_go};
    end
  end

  always_ff @(posedge clk) begin
    if (ptr_go) begin
      ptr_slot_q[0].token      <= head.token;
      ptr_slot_q[0].token_half <= head.token_half;
      ptr_slot_q[0].read       <= !head.token && !ptr_hit;
      ptr_slot_q[0].sub        <= head.sub;
      ptr_slot_q[0].slot       <= head.fc_slot;
      ptr_slot_q[0].value      <= head.op.value;
      ptr_slot_q[0].half       <= head.op.tgt[0].half;
    end
    for (int s = 1; s < READ_STAGES; s++) begin
      if (ptr_valid_q[s-1]) begin
        ptr_slot_q[s] <= ptr_slot_q[s-1];
      end
    end
  end

  // POINTER ARRIVAL
  // Pointer i of a word: first entry word in bits 8:0, number of entry words in bits 17:9.
  ptr_slot_t                                      ptr_arrive;
  logic                                           ptr_arrive_valid;
  logic      [     FC_PTRS-1:0][PTR_FIELDS_W-1:0] ptr_fields;
  logic      [PTR_FIELDS_W-1:0]                   ptr_pick;
  list_t                                          list_in;

  assign ptr_arrive       = ptr_slot_q[READ_STAGES-1];
  assign ptr_arrive_valid = ptr_valid_q[READ_STAGES-1];

  always_comb begin
    for (int i = 0; i < FC_PTRS; i++) begin
      ptr_fields[i] = rd_data[FC_PTR_W*i+:PTR_FIELDS_W];
    end
  end

  assign ptr_pick = ptr_arrive.read ? ptr_fields[ptr_arrive.slot] : ptr_cache_q[ptr_arrive.slot];

  always_ff @(posedge clk) begin
    if (ptr_arrive_valid && ptr_arrive.read) begin
      ptr_cache_q <= ptr_fields;
    end
  end

  always_comb begin
    list_in            = '0;
    list_in.token      = ptr_arrive.token;
    list_in.token_half = ptr_arrive.token_half;
    list_in.sub        = ptr_arrive.sub;
    list_in.value      = ptr_arrive.value;
    list_in.half       = ptr_arrive.half;
    if (!ptr_arrive.token) begin
      list_in.start = entry_base + WGT_AW'(ptr_pick[FC_FIELD_W-1:0]);
      list_in.words = ptr_pick[PTR_FIELDS_W-1:FC_FIELD_W];
    end
  end

  // LIST QUEUE
  // The pointer stage counts the items in flight toward it, so a push always finds room.
  logic  list_valid;
  logic  list_pop;
  list_t list;

  cmb_fifo #(
    .WIDTH($bits(list_t)),
    .DEPTH(LIST_DEPTH)
  ) u_list (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ptr_arrive_valid),
    // verilator lint_off PINCONNECTEMPTY
    .in_ready (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data  (list_in),
    .out_valid(list_valid),
    .out_ready(list_pop),
    .out_data (list),
    .count    (list_count)
  );

  // ENTRY STAGE
  // One entry word per granted cycle. Tokens and empty lists pass without a read.
  logic [FC_FIELD_W-1:0] entry_index_q;
  logic                  entry_go;
  logic                  list_skip;
  logic                  list_last;

  assign list_sub   = list.sub;
  assign entry_read = list_valid && !list.token && (list.words != '0);
  assign entry_addr = list.start + WGT_AW'(entry_index_q);
  assign entry_go   = entry_read && !port_taken && rd_ready;
  assign list_last  = (entry_index_q == list.words - 1'b1);
  assign list_skip  = list_valid && (list.token || (list.words == '0));
  assign list_pop   = list_skip || (entry_go && list_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_wait_q <= 1'b0;
    end else begin
      entry_wait_q <= entry_read && !port_taken && !rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || list_pop) begin
      entry_index_q <= '0;
    end else if (entry_go) begin
      entry_index_q <= entry_index_q + 1'b1;
    end
  end

  // READ SLOTS
  logic                        out_push;
  out_slot_t                   out_in;
  logic      [READ_STAGES-1:0] out_valid_q;
  out_slot_t [READ_STAGES-1:0] out_slot_q;

  assign out_push = fc_mode ? (list_skip || entry_go) : conv_go;

  always_comb begin
    out_in = '0;
    if (fc_mode) begin
      out_in.token          = list.token;
      out_in.token_half     = list.token_half;
      out_in.fc             = 1'b1;
      out_in.read           = entry_go;
      out_in.last           = list_pop;
      out_in.op.value       = list.value;
      out_in.op.tgt[0].half = list.half;
    end else begin
      out_in.token      = head.token;
      out_in.token_half = head.token_half;
      out_in.read       = !head.token;
      out_in.nibble     = head.nibble;
      out_in.op         = head.op;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[READ_STAGES-2:0], out_push};
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_slot_q[0] <= out_in;
    end
    for (int s = 1; s < READ_STAGES; s++) begin
      if (out_valid_q[s-1]) begin
        out_slot_q[s] <= out_slot_q[s-1];
      end
    end
  end

  // UNPACK
  // INT8: byte 9 l + m is lane l, multiplier m. INT4: nibble 36 c + 9 l + m for the parity c of
  // the channel (DW: of the filter group), sign-extended. FC: entry k of any row feeds
  // multiplier k of the entry's lane.
  out_slot_t                                     arrive;
  logic                                          arrive_valid;
  logic                                          arrive_event;
  cmb_lane_op_t                                  lane_op;
  logic           [   LANES-1:0][MULTS-1:0][7:0] weight;
  cmb_fc_entry_t  [ FC_ROWS-1:0][MULTS-1:0]      entry;
  cmb_fc4_entry_t [FC4_ROWS-1:0][MULTS-1:0]      entry4;

  assign arrive       = out_slot_q[READ_STAGES-1];
  assign arrive_valid = out_valid_q[READ_STAGES-1];
  assign arrive_event = arrive_valid && !arrive.token;

  always_comb begin
    for (int r = 0; r < FC_ROWS; r++) begin
      for (int k = 0; k < MULTS; k++) begin
        entry[r][k] = rd_data[FC_ENTRY_W*(MULTS*r+k)+:FC_ENTRY_W];
      end
    end
    for (int r = 0; r < FC4_ROWS; r++) begin
      for (int k = 0; k < MULTS; k++) begin
        entry4[r][k] = rd_data[FC4_ENTRY_W*(MULTS*r+k)+:FC4_ENTRY_W];
      end
    end
  end

  always_comb begin
    lane_op       = '0;
    weight        = '0;
    lane_op.value = arrive.op.value;
    if (arrive.fc) begin
      if (arrive.last) begin
        lane_op.retire[arrive.op.tgt[0].half] = 1'b1;
      end
      for (int k = 0; k < MULTS; k++) begin
        lane_op.tgt[k].half = arrive.op.tgt[0].half;
        lane_op.tgt[k].bank = 4'(k);
        if (int4) begin
          for (int r = 0; r < FC4_ROWS; r++) begin
            if (arrive.read && (entry4[r][k].weight != '0)) begin
              lane_op.tgt[k].lane_en[entry4[r][k].lane] = 1'b1;
              lane_op.tgt[k].addr[entry4[r][k].lane]    = ACC_AW'(entry4[r][k].word);
              weight[entry4[r][k].lane][k]              = 8'($signed(entry4[r][k].weight));
            end
          end
        end else begin
          for (int r = 0; r < FC_ROWS; r++) begin
            if (arrive.read && entry[r][k].valid) begin
              lane_op.tgt[k].lane_en[entry[r][k].lane] = 1'b1;
              lane_op.tgt[k].addr[entry[r][k].lane]    = ACC_AW'(entry[r][k].word);
              weight[entry[r][k].lane][k]              = entry[r][k].weight;
            end
          end
        end
      end
    end else begin
      for (int m = 0; m < MULTS; m++) begin
        lane_op.tgt[m].half    = arrive.op.tgt[m].half;
        lane_op.tgt[m].bank    = arrive.op.tgt[m].bank;
        lane_op.tgt[m].lane_en = arrive.op.tgt[m].valid ? arrive.op.lane_en : '0;
        lane_op.tgt[m].addr    = {LANES{arrive.op.tgt[m].addr}};
        if (arrive.op.tgt[m].valid) begin
          lane_op.retire[arrive.op.tgt[m].half] = 1'b1;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        for (int m = 0; m < MULTS; m++) begin
          if (int4) begin
            weight[l][m] = 8'($signed(rd_data[4*(LANES*MULTS*arrive.nibble+MULTS*l+m)+:4]));
          end else begin
            weight[l][m] = rd_data[8*(MULTS*l+m)+:8];
          end
        end
      end
    end
  end

  // EFFECTUAL PRODUCTS
  logic [FC_COUNT_W-1:0] entries;

  always_comb begin
    entries = '0;
    if (arrive.fc) begin
      for (int k = 0; k < MULTS; k++) begin
        for (int l = 0; l < LANES; l++) begin
          entries = entries + FC_COUNT_W'(lane_op.tgt[k].lane_en[l]);
        end
      end
    end
  end

  // OPERATION REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_token      <= 1'b0;
      out_token_half <= 1'b0;
      out_entries    <= '0;
    end else begin
      out_valid      <= arrive_event;
      out_token      <= arrive_valid && arrive.token;
      out_token_half <= arrive_valid && arrive.token && arrive.token_half;
      out_entries    <= arrive_event ? entries : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_event) begin
      out_op     <= lane_op;
      out_weight <= weight;
    end
  end

  // VALUE COPIES
  // The value reaches every multiplier of the PE, so each group of three multipliers of a lane
  // takes it from a copy of its own, and the first group from out_op. Synthesis keeps the copies
  // apart, where it would otherwise join them.
  for (genvar c = 1; c < VALUE_COPIES; c++) begin : g_value

    (* keep *) logic [7:0] value_q;

    always_ff @(posedge clk) begin
      if (arrive_event) begin
        value_q <= lane_op.value;
      end
    end

    assign out_value[c] = value_q;

  end

endmodule
