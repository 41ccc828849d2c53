// PW target pipeline of the dispatcher, with one queue per PE group fed a whole buffer word at a time.
module cmb_dispatch_pw
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               flush,
  input disp_pw_t                           pw_info,
  input logic      [GROUPS-1:0][NUM_PE-1:0] members,
  // verilator lint_off UNUSEDSIGNAL
  // Each target pipeline reads its own fields of the job and of the event record.
  input disp_job_t                          job_info,

  // WORDS
  input  logic                                  ev_valid,
  output logic                                  ev_ready,
  input  disp_event_t                           ev,        // token and weight address only
  // verilator lint_on UNUSEDSIGNAL
  input  logic        [cmb_pkg::EVT_WORD_W-1:0] ev_word,

  // QUEUE ENTRY
  input  logic [1:0]             busy,
  output logic [1:0][TAKE_W-1:0] take,          // PE operations queued for half h
  output logic                   token_queued,  // the job's token entered every group queue
  output logic                   token_half,

  // ISSUE
  output logic                [NUM_PE-1:0] issue_valid,
  input  logic                [NUM_PE-1:0] issue_ready,
  output cmb_pkg::cmb_issue_t [NUM_PE-1:0] issue_item,
  output logic                [       2:0] events_issued,  // group issues of events in this cycle
  output logic                [MACS_W-1:0] issue_macs,
  output logic                             hazard_wait,
  output logic                             weight_wait,
  output logic                             idle            // no word, entry or item anywhere
);

  import cmb_pkg::*;

  localparam int SLOTS = EVT_PER_WORD;
  localparam int SUB_W = NEAR_W + 1;
  localparam int COUNT_W = $clog2(SLOTS + 1);

  // STAGE REGISTERS
  logic                                  s1_valid_q;
  logic                                  s1_token_q;
  logic       [ WGT_AW-1:0]              s1_waddr_q;
  cmb_event_t [  SLOTS-1:0]              s1_events_q;

  logic                                  s2_valid_q;
  logic                                  s2_token_q;
  logic       [  SLOTS-1:0]              s2_ok_q;
  logic       [  SLOTS-1:0][LOCAL_W-1:0] s2_row_q;
  logic       [  SLOTS-1:0][LOCAL_W-1:0] s2_col_q;
  pw_slot_t   [  SLOTS-1:0]              s2_slots_q;

  logic                                  s3_valid_q;
  logic                                  s3_token_q;
  logic       [  SLOTS-1:0]              s3_ok_q;
  logic       [  SLOTS-1:0][PITCH_W-1:0] s3_pos_q;  // position, or window
  logic       [  SLOTS-1:0][        1:0] s3_corner_q;  // place in the window
  pw_slot_t   [  SLOTS-1:0]              s3_slots_q;

  logic                                  s4_valid_q;
  pw_entry_t                             s4_q;
  logic       [ GROUPS-1:0][  SLOTS-1:0] s4_masks_q;
  logic       [COUNT_W-1:0]              s4_count_q;

  logic                                  s1_ready;
  logic                                  s2_ready;
  logic                                  s3_ready;
  logic                                  s4_ready;
  logic                                  s3_keep;
  logic                                  go;

  // FLOW
  // Of the stage registers only the valid bits are reset. A stage reads the data of the stage
  // before only while that one is valid.
  assign s4_ready = !s4_valid_q || go;
  assign s3_ready = !s3_valid_q || s4_ready;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign ev_ready = s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_ready) s1_valid_q <= ev_valid;
      if (s2_ready) s2_valid_q <= s1_valid_q;
      if (s3_ready) s3_valid_q <= s2_valid_q;
      if (s4_ready) s4_valid_q <= s3_valid_q && s3_keep;
    end
  end

  // STAGE 1: WORD
  always_ff @(posedge clk) begin
    if (ev_valid && s1_ready) begin
      s1_token_q  <= ev.token;
      s1_waddr_q  <= ev.waddr_base;
      s1_events_q <= ev_word;
    end
  end

  // STAGE 2: TILE ROW AND COLUMN
  // Under stride 2 only even distances from the origin reach an output.
  for (genvar i = 0; i < SLOTS; i++) begin : g_place

    cmb_event_t              evt;
    logic signed [SUB_W-1:0] row_diff;
    logic signed [SUB_W-1:0] col_diff;
    logic signed [SUB_W-1:0] row_pos;
    logic signed [SUB_W-1:0] col_pos;
    logic                    row_ok;
    logic                    col_ok;
    logic                    in_block;

    assign evt = s1_events_q[i];
    assign row_diff = SUB_W'(pw_info.row_origin) + SUB_W'(evt.row);
    assign col_diff = SUB_W'(pw_info.col_origin) + SUB_W'(evt.col);
    assign row_pos = job_info.stride2 ? (row_diff >>> 1) : row_diff;
    assign col_pos = job_info.stride2 ? (col_diff >>> 1) : col_diff;
    assign row_ok   = !(job_info.stride2 && row_diff[0]) && !row_pos[SUB_W-1]
        && (row_pos[NEAR_W-1:0] < NEAR_W'(job_info.row_limit));
    assign col_ok   = !(job_info.stride2 && col_diff[0]) && !col_pos[SUB_W-1]
        && (col_pos[NEAR_W-1:0] < NEAR_W'(job_info.col_limit));
    assign in_block = !job_info.blocked || ((evt.chan >= job_info.block_first)
                                            && ({1'b0, evt.chan} < job_info.block_end));

    always_ff @(posedge clk) begin
      if (s1_valid_q && s2_ready) begin
        s2_ok_q[i]           <= !s1_token_q && (evt.value != '0) && row_ok && col_ok && in_block;
        s2_row_q[i]          <= row_pos[LOCAL_W-1:0];
        s2_col_q[i]          <= col_pos[LOCAL_W-1:0];
        s2_slots_q[i].value  <= evt.value;
        s2_slots_q[i].waddr  <= s1_waddr_q + (job_info.int4 ? evt.chan[WGT_AW:1] : evt.chan[WGT_AW-1:0]);
        s2_slots_q[i].nibble <= job_info.int4 && evt.chan[0];
        s2_slots_q[i].word   <= '0;
      end
    end

  end

  always_ff @(posedge clk) begin
    if (s1_valid_q && s2_ready) begin
      s2_token_q <= s1_token_q;
    end
  end

  // STAGE 3: POSITION IN THE TILE
  // Positions are numbered row-major. Under 2x2 pooling whole windows are numbered instead.
  // Every slot reads the layer values from copies of its own, because a single register would
  // drive the position and word logic of all the slots. The copies follow the job values a
  // cycle later, long before a word of the job reaches this stage, and are kept apart in
  // synthesis, which would otherwise join them.
  logic [SLOTS-1:0]      slot_pool2;
  logic [SLOTS-1:0][2:0] slot_groups;

  for (genvar i = 0; i < SLOTS; i++) begin : g_position

    (* keep *) logic               pool2_q;
    (* keep *) logic [PITCH_W-1:0] pitch_q;
    (* keep *) logic [        2:0] groups_q;
    logic            [LOCAL_W-1:0] row;
    logic            [LOCAL_W-1:0] col;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pool2_q  <= 1'b0;
        pitch_q  <= '0;
        groups_q <= '0;
      end else begin
        pool2_q  <= pw_info.pool2;
        pitch_q  <= pw_info.pitch;
        groups_q <= pw_info.groups;
      end
    end

    assign slot_pool2[i]  = pool2_q;
    assign slot_groups[i] = groups_q;
    assign row            = pool2_q ? (s2_row_q[i] >> 1) : s2_row_q[i];
    assign col            = pool2_q ? (s2_col_q[i] >> 1) : s2_col_q[i];

    always_ff @(posedge clk) begin
      if (s2_valid_q && s3_ready) begin
        s3_pos_q[i]    <= PITCH_W'(row * pitch_q) + PITCH_W'(col);
        s3_corner_q[i] <= {s2_row_q[i][0], s2_col_q[i][0]};
      end
    end

  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s3_ready) begin
      s3_token_q <= s2_token_q;
      s3_ok_q    <= s2_ok_q;
      s3_slots_q <= s2_slots_q;
    end
  end

  // STAGE 4: GROUP AND ACCUMULATOR WORD
  // Position q goes to group q mod E at word q div E. The tables serve E = 3.
  logic      [  SLOTS-1:0][       1:0] group_of;
  logic      [  SLOTS-1:0][ACC_AW-1:0] word_of;
  pw_entry_t                           entry;
  logic      [ GROUPS-1:0][ SLOTS-1:0] masks;
  logic      [COUNT_W-1:0]             count;

  for (genvar i = 0; i < SLOTS; i++) begin : g_group

    logic [PITCH_W-1:0] pos;
    logic [ ACC_AW-1:0] quotient;

    assign pos = s3_pos_q[i];

    always_comb begin
      unique case (slot_groups[i])
        3'd2: begin
          group_of[i] = {1'b0, pos[0]};
          quotient    = ACC_AW'(pos >> 1);
        end
        3'd3: begin
          group_of[i] = MOD3[pos];
          quotient    = DIV3[pos];
        end
        3'd4: begin
          group_of[i] = pos[1:0];
          quotient    = ACC_AW'(pos >> 2);
        end
        default: begin
          group_of[i] = 2'd0;
          quotient    = ACC_AW'(pos);
        end
      endcase
    end

    assign word_of[i] = slot_pool2[i] ? ACC_AW'({quotient, s3_corner_q[i]}) : quotient;

    for (genvar k = 0; k < GROUPS; k++) begin : g_mask
      assign masks[k][i] = s3_ok_q[i] && (group_of[i] == 2'(k));
    end

  end

  always_comb begin
    entry       = '0;
    entry.token = s3_token_q;
    entry.half  = job_info.half;
    entry.sub   = job_info.weight_sub;
    entry.macs  = pw_info.macs;
    entry.mask  = s3_ok_q;
    for (int i = 0; i < SLOTS; i++) begin
      entry.slots[i]      = s3_slots_q[i];
      entry.slots[i].word = word_of[i];
    end
    count = '0;
    for (int i = 0; i < SLOTS; i++) begin
      count = count + COUNT_W'(s3_ok_q[i]);
    end
  end

  // Words without an event of the tile end here.
  assign s3_keep = s3_token_q || (s3_ok_q != '0);

  always_ff @(posedge clk) begin
    if (s3_valid_q && s3_keep && s4_ready) begin
      s4_q       <= entry;
      s4_masks_q <= masks;
      s4_count_q <= count;
    end
  end

  // STAGE 5: GROUP QUEUES
  // A word enters the queues of all its groups in one cycle, and a token enters all E queues. Both
  // wait here while their half is busy, before any queue has counted them.
  logic [GROUPS-1:0] need;
  logic [GROUPS-1:0] queue_ready;
  logic              room;
  logic              blocked;
  logic [TAKE_W-1:0] operations;

  for (genvar k = 0; k < GROUPS; k++) begin : g_need
    assign need[k] = s4_q.token ? (3'(k) < pw_info.groups) : (s4_masks_q[k] != '0);
  end

  assign room         = &(queue_ready | ~need);
  assign blocked      = busy[s4_q.half] && !job_info.unit_open;
  assign go           = s4_valid_q && room && !blocked;
  assign operations   = TAKE_W'(s4_count_q * pw_info.group_pes);
  assign take[0]      = (go && !s4_q.token && !s4_q.half) ? operations : '0;
  assign take[1]      = (go && !s4_q.token && s4_q.half) ? operations : '0;
  assign token_queued = go && s4_q.token;
  assign token_half   = s4_q.half;
  assign hazard_wait  = s4_valid_q && !s4_q.token && blocked;

  // GROUP ISSUE
  logic       [GROUPS-1:0]                   fire;
  logic       [GROUPS-1:0]                   item_valid_q;
  logic       [GROUPS-1:0]                   item_token_q;
  logic       [GROUPS-1:0]                   queue_empty;
  logic       [GROUPS-1:0]                   group_ready;
  cmb_issue_t [GROUPS-1:0]                   group_item;
  logic       [GROUPS-1:0][SLICE_MACS_W-1:0] item_macs_q;

  for (genvar k = 0; k < GROUPS; k++) begin : g_queue

    localparam int QCOUNT_W = $clog2(GROUP_DEPTH + 1);

    pw_entry_t                queue_in;
    pw_entry_t                head;
    logic                     head_valid;
    logic      [   SLOTS-1:0] taken_q;  // slots of the head already issued
    logic      [   SLOTS-1:0] remaining;
    logic      [   SLOTS-1:0] pick;
    logic                     load;
    logic                     pop;
    logic      [QCOUNT_W-1:0] queue_count;
    logic                     item_half_q;
    logic                     item_sub_q;
    pw_slot_t                 item_slot_q;
    pw_slot_t                 picked;
    (* keep *) logic [3:0]    mults_q;  // the group's own copy

    always_comb begin
      queue_in      = s4_q;
      queue_in.mask = s4_masks_q[k];
    end

    cmb_fifo #(
      .WIDTH($bits(pw_entry_t)),
      .DEPTH(GROUP_DEPTH)
    ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (go && need[k]),
      .in_ready (queue_ready[k]),
      .in_data  (queue_in),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
    );

    assign queue_empty[k] = (queue_count == '0);

    // One event of the head word per cycle, lowest slot first.
    assign remaining      = head.mask & ~taken_q;
    assign pick           = remaining & (~remaining + SLOTS'(1));
    assign load           = head_valid && (!item_valid_q[k] || fire[k]);
    assign pop            = load && (head.token || ((remaining & ~pick) == '0));

    always_comb begin
      picked = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (pick[i]) picked = picked | head.slots[i];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        taken_q         <= '0;
        item_valid_q[k] <= 1'b0;
      end else begin
        if (pop) begin
          taken_q <= '0;
        end else if (load) begin
          taken_q <= taken_q | pick;
        end
        if (load) begin
          item_valid_q[k] <= 1'b1;
        end else if (fire[k]) begin
          item_valid_q[k] <= 1'b0;
        end
      end
    end

    // The item drives the PE ports also while it is not valid, so it is reset with its valid bit.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mults_q <= '0;
      end else begin
        mults_q <= pw_info.mults;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        item_token_q[k] <= 1'b0;
        item_half_q     <= 1'b0;
        item_sub_q      <= 1'b0;
        item_macs_q[k]  <= '0;
        item_slot_q     <= '0;
      end else if (load) begin
        item_token_q[k] <= head.token;
        item_half_q     <= head.half;
        item_sub_q      <= head.sub;
        item_macs_q[k]  <= head.macs;
        item_slot_q     <= picked;
      end
    end

    // Every multiplier with a filter of the PE writes bank m, and its lanes share the word. The
    // sub-bank travels with the entry, because the next job, of another block, can start while
    // the queue still holds this one's words.
    always_comb begin
      group_item[k]            = '0;
      group_item[k].token      = item_token_q[k];
      group_item[k].token_half = item_half_q;
      group_item[k].sub        = item_sub_q;
      if (!item_token_q[k]) begin
        group_item[k].waddr      = item_slot_q.waddr;
        group_item[k].nibble     = item_slot_q.nibble;
        group_item[k].op.lane_en = '1;
        group_item[k].op.value   = item_slot_q.value;
        for (int m = 0; m < MULTS; m++) begin
          group_item[k].op.tgt[m].valid = (4'(m) < mults_q);
          group_item[k].op.tgt[m].half  = item_half_q;
          group_item[k].op.tgt[m].bank  = 4'(m);
          group_item[k].op.tgt[m].addr  = item_slot_q.word;
        end
      end
    end

    assign group_ready[k] = &(issue_ready | ~members[k]);
    assign fire[k]        = item_valid_q[k] && group_ready[k];

  end

  // PE PORTS
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    always_comb begin
      issue_valid[p] = 1'b0;
      issue_item[p]  = '0;
      for (int k = 0; k < GROUPS; k++) begin
        if (members[k][p]) begin
          issue_valid[p] = fire[k];
          issue_item[p]  = group_item[k];
        end
      end
    end
  end

  // COUNTERS AND STATUS
  always_comb begin
    events_issued = '0;
    issue_macs    = '0;
    for (int k = 0; k < GROUPS; k++) begin
      if (fire[k] && !item_token_q[k]) begin
        events_issued = events_issued + 3'd1;
        issue_macs    = issue_macs + MACS_W'(item_macs_q[k]);
      end
    end
  end

  assign weight_wait = |(item_valid_q & ~group_ready);
  assign idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && (&queue_empty) && (item_valid_q == '0);

endmodule
