// Merge output: orders result events into ring words by segment and hands storage tile records to the store.
module cmb_merge_pack
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // RESULTS, lane 0 first
    input  logic       [1:0]      in_valid,
    input  logic       [1:0]      in_end,    // end of the storage tile, no event
    input  cmb_event_t [1:0]      in_event,
    input  logic       [1:0][1:0] in_seg,
    output logic       [5:0]      queued,    // entries waiting

    // TILE RECORDS, one per end, in job order
    input logic     tile_valid,
    input cmb_seg_t tile,        // position fields only

           cmb_ebank_if.req ring_wr,
           cmb_seg_if.fire  seg,
    output logic            stall     // results wait for ring space
);

  localparam int QDEPTH = 16;
  localparam int RING_W = EVT_AW + 3;
  localparam int USED_W = RING_W + 1;
  localparam logic [USED_W-1:0] RING_WORDS = USED_W'(EVT_DEPTH << MERGE_RING_LOG2);
  localparam int SEQ_W = 12;

  typedef struct packed {
    logic       is_end;
    logic [1:0] seg;
    cmb_event_t ev;
  } entry_t;

  // QUEUE
  // Two FIFOs taken in turn, so two entries can enter and leave in one cycle.
  logic   [1:0]                       push;
  entry_t [1:0]                       push_data;
  logic   [1:0]                       q_valid;
  entry_t [1:0]                       q_head;
  logic   [1:0]                       q_pop;
  logic   [1:0][$clog2(QDEPTH+1)-1:0] q_count;
  logic                               wsel_q;
  logic                               rsel_q;
  logic   [1:0]                       in_take;
  entry_t [1:0]                       in_entry;
  logic   [1:0]                       take;  // entries of the head taken this cycle, in order

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      in_take[l]         = in_valid[l] || in_end[l];
      in_entry[l].is_end = in_end[l];
      in_entry[l].seg    = in_seg[l];
      in_entry[l].ev     = in_event[l];
      in_entry[l].ev.row = '0;
    end
    push      = '0;
    push_data = '0;
    if (in_take == 2'b11) begin
      push               = 2'b11;
      push_data[wsel_q]  = in_entry[0];
      push_data[!wsel_q] = in_entry[1];
    end else if (in_take[0]) begin
      push[wsel_q]      = 1'b1;
      push_data[wsel_q] = in_entry[0];
    end else if (in_take[1]) begin
      push[wsel_q]      = 1'b1;
      push_data[wsel_q] = in_entry[1];
    end
  end

  for (genvar q = 0; q < 2; q++) begin : g_queue
    // verilator lint_off PINCONNECTEMPTY
    cmb_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(QDEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n && !flush),
        .in_valid (push[q]),
        .in_ready (),                 // the merge unit keeps room for every result in flight
        .in_data  (push_data[q]),
        .out_valid(q_valid[q]),
        .out_ready(q_pop[q]),
        .out_data (q_head[q]),
        .count    (q_count[q])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  assign queued = 6'(q_count[0]) + 6'(q_count[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wsel_q <= 1'b0;
      rsel_q <= 1'b0;
    end else begin
      wsel_q <= wsel_q ^ (^push);
      rsel_q <= rsel_q ^ (^q_pop);
    end
  end

  entry_t first;
  entry_t second;
  logic   first_valid;
  logic   second_valid;

  assign first        = q_head[rsel_q];
  assign second       = q_head[!rsel_q];
  assign first_valid  = q_valid[rsel_q];
  assign second_valid = first_valid && q_valid[!rsel_q];

  always_comb begin
    q_pop = '0;
    if (take != '0) q_pop[rsel_q] = 1'b1;
    if (take == 2'd2) q_pop[!rsel_q] = 1'b1;
  end

  // WORD BUILDER
  cmb_event_t [EVT_PER_WORD-1:0]       word_q;
  logic       [             3:0]       fill_q;
  logic       [             1:0]       seg_q;
  logic       [      RING_W-1:0]       cursor_q;
  logic       [      USED_W-1:0]       used_q;
  logic       [      RING_W-1:0]       tile_start_q;
  logic       [             2:0][15:0] seg_words_q;
  logic                                space;
  logic                                emit;
  logic                                close_tile;
  logic       [             3:0]       fill_next;
  logic                                wq_ready;
  logic                                rec_ready;
  logic                                tile_info_valid;
  cmb_seg_t                            tile_info;

  assign space = (used_q != RING_WORDS) && wq_ready;

  // One action a cycle: append one or two events of the current segment, close a word whose
  // segment ends, or close the tile once its last word is out.
  always_comb begin
    take       = '0;
    emit       = 1'b0;
    close_tile = 1'b0;
    fill_next  = fill_q;
    if (first_valid) begin
      if (first.is_end) begin
        if (fill_q != '0) begin
          emit = space;
        end else begin
          close_tile = rec_ready && tile_info_valid;
          take       = close_tile ? 2'd1 : 2'd0;
        end
      end else if ((fill_q != '0) && (first.seg != seg_q)) begin
        emit = space;
      end else if (space) begin
        take = 2'd1;
        if (second_valid && !second.is_end && (second.seg == first.seg)
            && (fill_q != 4'(EVT_PER_WORD - 1))) begin
          take = 2'd2;
        end
        fill_next = fill_q + 4'(take);
        emit      = (fill_next == 4'(EVT_PER_WORD));
      end
    end
  end

  cmb_event_t [EVT_PER_WORD-1:0] word_out;

  always_comb begin
    word_out = word_q;
    for (int e = 0; e < EVT_PER_WORD; e++) begin
      if ((take != '0) && (4'(e) == fill_q)) word_out[e] = first.ev;
      if ((take == 2'd2) && (4'(e) == fill_q + 4'd1)) word_out[e] = second.ev;
    end
  end

  logic [1:0] emit_seg;

  assign emit_seg = (fill_q == '0) ? first.seg : seg_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      word_q       <= '0;
      fill_q       <= '0;
      seg_q        <= '0;
      cursor_q     <= '0;
      used_q       <= '0;
      tile_start_q <= '0;
      seg_words_q  <= '0;
    end else begin
      if (emit) begin
        word_q   <= '0;
        fill_q   <= '0;
        cursor_q <= cursor_q + 1'b1;
        for (int g = 0; g < 3; g++) begin
          if (emit_seg == 2'(g)) seg_words_q[g] <= seg_words_q[g] + 1'b1;
        end
      end else if (take != '0) begin
        word_q <= word_out;
        fill_q <= fill_next;
      end
      if ((take != '0) && !first.is_end) seg_q <= first.seg;
      if (close_tile) begin
        tile_start_q <= cursor_q;
        seg_words_q  <= '0;
      end
      used_q <= used_q + USED_W'(emit) - (seg.free_valid ? USED_W'(seg.free_words) : '0);
    end
  end

  assign stall = first_valid && !space;

  // RING WRITES
  logic                  wq_valid;
  logic [    RING_W-1:0] wq_word;
  logic [EVT_WORD_W-1:0] wq_data;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(RING_W + EVT_WORD_W),
      .DEPTH(2)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (emit),
      .in_ready (wq_ready),
      .in_data  ({cursor_q, EVT_WORD_W'(word_out)}),
      .out_valid(wq_valid),
      .out_ready(ring_wr.ready),
      .out_data ({wq_word, wq_data}),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign ring_wr.valid = wq_valid;
  assign ring_wr.write = 1'b1;
  assign ring_wr.bank  = EVT_BANK_W'(MERGE_RING_BANK) + EVT_BANK_W'(wq_word[MERGE_RING_LOG2-1:0]);
  assign ring_wr.addr  = EVT_AW'(wq_word >> MERGE_RING_LOG2);
  assign ring_wr.wdata = wq_data;

  // RECORDS
  // A record leaves once every word up to the end of its tile is in the bank.
  logic     [SEQ_W-1:0] emitted_q;
  logic     [SEQ_W-1:0] written_q;
  logic                 rec_valid;
  logic     [SEQ_W-1:0] rec_need;
  cmb_seg_t             rec_head;
  cmb_seg_t             record;
  logic     [SEQ_W-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emitted_q <= '0;
      written_q <= '0;
    end else begin
      emitted_q <= emitted_q + SEQ_W'(emit);
      written_q <= written_q + SEQ_W'(ring_wr.valid && ring_wr.ready);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(cmb_seg_t)),
      .DEPTH(2)
  ) u_tiles (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (tile_valid),
      .in_ready (),                 // at most one job waits behind the one in the ring
      .in_data  (tile),
      .out_valid(tile_info_valid),
      .out_ready(close_tile),
      .out_data (tile_info),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    record               = tile_info;
    record.start_word    = tile_start_q;
    record.first_of_unit = 1'b1;
    record.last_of_unit  = 1'b1;
    record.left_words    = seg_words_q[0];
    record.body_words    = seg_words_q[1];
    record.right_words   = seg_words_q[2];
  end

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(cmb_seg_t) + SEQ_W),
      .DEPTH(2)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (close_tile),
      .in_ready (rec_ready),
      .in_data  ({record, emitted_q}),
      .out_valid(rec_valid),
      .out_ready(seg.valid && seg.ready),
      .out_data ({rec_head, rec_need}),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign ahead     = written_q - rec_need;
  assign seg.valid = rec_valid && !ahead[SEQ_W-1];
  assign seg.rec   = rec_head;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_read;
  assign unused_read = ring_wr.rvalid ^ (|ring_wr.rdata);
  // verilator lint_on UNUSEDSIGNAL

endmodule
