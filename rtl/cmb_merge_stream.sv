// Event stream of one merge input buffer: word reads ahead, a two-event window and the whole word.
module cmb_merge_stream
  import cmb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  start,
    input logic [EVT_BANK_W-1:0] base_bank,
    input logic [           1:0] banks_log2,  // 2 or 3
    input logic [          15:0] events,      // events in the buffer
    input logic [          11:0] width,       // columns of the storage strip
    input logic [           1:0] band,

    // WINDOW
    output cmb_event_t [1:0]      head,
    output logic       [1:0][1:0] head_seg,    // left band, body or right band
    output logic       [1:0]      head_valid,  // head 1 only with head 0
    output logic                  exhausted,   // every event handed out
    output logic       [1:0]      left_small,  // events left, saturated at 3
    input  logic       [1:0]      pop,         // 0 to 2, never more than head_valid shows

    // WORD
    output cmb_event_t [EVT_PER_WORD-1:0] word,        // the window's whole word
    output logic       [             2:0] word_first,  // its first event not handed out
    output logic       [             3:0] word_count,  // its events still to hand out
    input  logic       [             3:0] word_pop,    // 0 to word_count, only while pop is zero

    cmb_ebank_if.req rd
);

  localparam int DEPTH = 4;
  localparam int CREDIT_W = $clog2(DEPTH + 1);
  localparam int WORD_W = 13;  // words of up to 2^16 events

  // READS
  logic [  EVT_BANK_W-1:0]      bank_q;
  logic [             1:0]      banks_log2_q;
  logic [      WORD_W-1:0]      words_q;  // words still to request
  logic [      WORD_W-1:0]      word_q;  // next word to request
  logic [    CREDIT_W-1:0]      credit_q;  // words requested and not yet in the window
  logic                         request;
  logic                         fifo_valid;
  logic                         fifo_pop;
  logic [  EVT_WORD_W-1:0]      fifo_head;
  logic [EVT_PER_WORD-1:0][1:0] fifo_seg;
  logic [EVT_PER_WORD-1:0][1:0] word_seg;

  assign request  = (words_q != '0) && (credit_q != CREDIT_W'(DEPTH));
  assign rd.valid = request;
  assign rd.write = 1'b0;
  assign rd.bank  = bank_q + EVT_BANK_W'(word_q & ((WORD_W'(1) << banks_log2_q) - 1'b1));
  assign rd.addr  = EVT_AW'(word_q >> banks_log2_q);
  assign rd.wdata = '0;

  // SEGMENTS
  // The right band's first column is taken at the start, so the read data meets two compares only.
  logic [ 1:0] band_q;
  logic [12:0] right_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      band_q  <= '0;
      right_q <= '0;
    end else if (start) begin
      band_q  <= band;
      right_q <= 13'(width) - 13'(band);
    end
  end

  // The segment of every event is found as its word arrives, which keeps it off the merge's compare path.
  // A strip narrower than two bands puts every column past the left band into the right band.
  always_comb begin
    for (int e = 0; e < EVT_PER_WORD; e++) begin
      logic [EV_COL_W-1:0] col;
      col = rd.rdata[32*e+:EV_COL_W];
      if (13'(col) < 13'(band_q)) word_seg[e] = 2'd0;
      else if (13'(col) >= right_q) word_seg[e] = 2'd2;
      else word_seg[e] = 2'd1;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(EVT_WORD_W + 2 * EVT_PER_WORD),
      .DEPTH(DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n && !flush && !start),
      .in_valid (rd.rvalid),
      .in_ready (),                           // the credit keeps a place for every read
      .in_data  ({word_seg, rd.rdata}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data ({fifo_seg, fifo_head}),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_q       <= '0;
      banks_log2_q <= '0;
      words_q      <= '0;
      word_q       <= '0;
      credit_q     <= '0;
    end else if (start) begin
      bank_q       <= base_bank;
      banks_log2_q <= banks_log2;
      words_q      <= WORD_W'((17'(events) + 17'(EVT_PER_WORD - 1)) >> 3);
      word_q       <= '0;
      credit_q     <= '0;
    end else begin
      if (rd.valid && rd.ready) begin
        words_q <= words_q - 1'b1;
        word_q  <= word_q + 1'b1;
      end
      credit_q <= credit_q + CREDIT_W'(rd.valid && rd.ready) - CREDIT_W'(fifo_pop);
    end
  end

  // WINDOW
  logic [  EVT_WORD_W-1:0]       cur_q;
  logic [EVT_PER_WORD-1:0][ 1:0] cur_seg_q;
  logic                          cur_valid_q;
  logic [             2:0]       slot_q;
  logic [            15:0]       left_q;
  logic [  EVT_PER_WORD:0][15:0] left_less;  // remaining count less 0 to 8
  logic [             3:0]       slot_next;
  logic [             2:0]       step;  // slots advanced, modulo a word
  logic                          slot_restart;

  // The heads are selected by one-hot copies of the slot and of the slot after it, so that the
  // select reaches the merge's compares through an AND-OR and no register drives every head bit.
  (* keep *)logic [EVT_PER_WORD-1:0]       head_select_q;
  (* keep *)logic [EVT_PER_WORD-1:0]       next_select_q;
  logic [EVT_PER_WORD-1:0]       head_select_next;
  logic                          next_last;  // the slot after the head is the next word's first

  assign next_last = next_select_q[0];

  always_comb begin
    head[0]     = '0;
    head[1]     = '0;
    head_seg[0] = '0;
    head_seg[1] = '0;
    for (int e = 0; e < EVT_PER_WORD; e++) begin
      if (head_select_q[e]) begin
        head[0]     = head[0] | cur_q[32*e+:32];
        head_seg[0] = head_seg[0] | cur_seg_q[e];
      end
      if (next_select_q[e] && (e != 0)) begin
        head[1]     = head[1] | cur_q[32*e+:32];
        head_seg[1] = head_seg[1] | cur_seg_q[e];
      end
    end
    if (next_last) begin
      head[1]     = fifo_head[31:0];
      head_seg[1] = fifo_seg[0];
    end
    head_valid[0] = cur_valid_q && (left_q != '0);
    head_valid[1] = head_valid[0] && (left_q > 16'd1) && (!next_last || fifo_valid);
  end

  assign exhausted = (left_q == '0);
  assign left_small = (left_q > 16'd2) ? 2'd3 : left_q[1:0];
  assign slot_next = 4'(slot_q) + (4'(pop) | word_pop);
  assign step = 3'(pop) | word_pop[2:0];
  assign slot_restart = fifo_pop && !cur_valid_q;

  // The one-hot slot turns by the same step as the slot, in a shifter of three levels.
  always_comb begin
    logic [EVT_PER_WORD-1:0] turned;
    turned = head_select_q;
    for (int k = 0; k < 3; k++) begin
      if (step[k]) begin
        turned = (turned << (1 << k)) | (turned >> (EVT_PER_WORD - (1 << k)));
      end
    end
    head_select_next = slot_restart ? EVT_PER_WORD'(1) : turned;
  end
  assign fifo_pop = fifo_valid && (!cur_valid_q || slot_next[3]);

  assign word = cur_q;
  assign word_first = slot_q;

  always_comb begin
    word_count = '0;
    if (cur_valid_q) begin
      word_count = (left_q < 16'(4'd8 - 4'(slot_q))) ? 4'(left_q) : 4'd8 - 4'(slot_q);
    end
  end

  // Every decrement is formed from the register, so the late pops only select one of them.
  always_comb begin
    for (int k = 0; k <= EVT_PER_WORD; k++) left_less[k] = left_q - 16'(k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      head_select_q <= EVT_PER_WORD'(1);
      next_select_q <= EVT_PER_WORD'(2);
    end else begin
      head_select_q <= head_select_next;
      next_select_q <= {head_select_next[EVT_PER_WORD-2:0], head_select_next[EVT_PER_WORD-1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_q       <= '0;
      cur_seg_q   <= '0;
      cur_valid_q <= 1'b0;
      slot_q      <= '0;
      left_q      <= '0;
    end else if (start) begin
      cur_valid_q <= 1'b0;
      slot_q      <= '0;
      left_q      <= events;
    end else begin
      if (word_pop != '0) begin
        left_q <= left_less[word_pop];
      end else begin
        left_q <= left_less[pop];
      end
      if (fifo_pop) begin
        cur_q       <= fifo_head;
        cur_seg_q   <= fifo_seg;
        cur_valid_q <= 1'b1;
        slot_q      <= cur_valid_q ? slot_next[2:0] : '0;
      end else begin
        slot_q <= slot_next[2:0];
        if (slot_next[3]) cur_valid_q <= 1'b0;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ready;
  assign unused_ready = rd.ready;
  // verilator lint_on UNUSEDSIGNAL

endmodule
