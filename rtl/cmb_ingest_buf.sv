// Dense tile buffer writer: packs events eight to a word and writes up to two words a cycle.
module cmb_ingest_buf
  import cmb_pkg::*;
#(
    parameter  int LANES_IN = 16,
    localparam int COUNT_W  = $clog2(LANES_IN + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic                  start,
    input  logic [EVT_BANK_W-1:0] buf_bank,
    input  logic [           2:0] buf_banks_log2,
    output logic                  complete,        // every event written
    output logic                  overflow,
    output logic [          15:0] events,

    // EVENTS
    input  logic                      in_valid,
    output logic                      in_ready,
    input  cmb_event_t [LANES_IN-1:0] in_events,
    input  logic       [ COUNT_W-1:0] in_count,
    input  logic                      in_end,

    // EVEN WORDS
    output logic                  even_valid,
    input  logic                  even_ready,
    output logic [EVT_BANK_W-1:0] even_bank,
    output logic [    EVT_AW-1:0] even_addr,
    output logic [EVT_WORD_W-1:0] even_data,

    // ODD WORDS
    output logic                  odd_valid,
    input  logic                  odd_ready,
    output logic [EVT_BANK_W-1:0] odd_bank,
    output logic [    EVT_AW-1:0] odd_addr,
    output logic [EVT_WORD_W-1:0] odd_data
);

  localparam int SLOTS = LANES_IN + EVT_PER_WORD;  // carry of up to 7 plus a full input
  localparam int PLACES = SLOTS - LANES_IN + 1;  // where a taken input can land
  localparam int HAVE_W = $clog2(SLOTS + 1);
  localparam int WORD_IX_W = EVT_AW + 8;  // words of up to 2^7 banks
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [HAVE_W-1:0] ONE_WORD = HAVE_W'(EVT_PER_WORD);
  localparam logic [HAVE_W-1:0] TWO_WORDS = HAVE_W'(2 * EVT_PER_WORD);

  typedef struct packed {
    logic [EVT_BANK_W-1:0] bank;
    logic [EVT_AW-1:0]     addr;
    logic [EVT_WORD_W-1:0] data;
  } eword_t;

  logic       [   EVT_BANK_W-1:0] bank_q;
  logic       [              2:0] banks_log2_q;
  cmb_event_t [        SLOTS-1:0] slot_q;
  logic       [       HAVE_W-1:0] have_q;
  logic                           final_q;
  logic                           overflow_q;
  logic       [    WORD_IX_W-1:0] word_q;
  logic       [    WORD_IX_W-1:0] words_left_q;  // words of the buffer not yet written
  logic       [             15:0] events_q;

  // The words of a cycle, the events left after them and where a taken input lands are all chosen
  // a cycle ahead, so that the staging moves its events under registered selects only.
  logic       [              1:0] emit_q;
  logic       [       HAVE_W-1:0] after_q;
  logic       [       PLACES-1:0] place_q;  // one-hot of after_q
  logic                           ready_q;

  // WORD OUT
  // Word i goes to bank buf_bank + (i mod 2^n) at address i >> n. Even words leave through the
  // even queue and odd words through the odd one. The word that would pass the buffer end is
  // never written.
  logic       [   EVT_WORD_W-1:0] word_data                                            [2];
  logic       [    WORD_IX_W-1:0] lane_mask;
  eword_t     [              1:0] word_out;
  logic       [    WORD_IX_W-1:0] word_index                                           [2];
  logic                           even_push;
  logic                           odd_push;
  logic                           even_in_ready;
  logic                           odd_in_ready;
  logic       [QUEUE_COUNT_W-1:0] even_count;
  logic       [QUEUE_COUNT_W-1:0] odd_count;
  eword_t                         even_in;
  eword_t                         odd_in;
  eword_t                         even_out;
  eword_t                         odd_out;
  logic                           even_valid_raw;
  logic                           odd_valid_raw;
  logic                           even_offered_q;  // offered last cycle and not taken
  logic                           odd_offered_q;
  logic                           even_drop;
  logic                           odd_drop;

  assign lane_mask = (WORD_IX_W'(1) << banks_log2_q) - 1'b1;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      word_index[w] = word_q + WORD_IX_W'(w);
      for (int e = 0; e < EVT_PER_WORD; e++) begin
        word_data[w][32*e+:32] = (HAVE_W'(EVT_PER_WORD * w + e) < have_q)
                               ? slot_q[EVT_PER_WORD*w+e] : NULL_EVENT;
      end
      word_out[w] = '{
          bank: bank_q + EVT_BANK_W'(word_index[w] & lane_mask),
          addr: EVT_AW'(word_index[w] >> banks_log2_q),
          data: word_data[w]
      };
    end
  end

  assign even_push = (emit_q == 2'd2) || ((emit_q == 2'd1) && !word_q[0]);
  assign odd_push  = (emit_q == 2'd2) || ((emit_q == 2'd1) && word_q[0]);
  assign even_in   = word_q[0] ? word_out[1] : word_out[0];
  assign odd_in    = word_q[0] ? word_out[0] : word_out[1];

  cmb_fifo #(
      .WIDTH($bits(eword_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_even (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (even_push),
      .in_ready (even_in_ready),
      .in_data  (even_in),
      .out_valid(even_valid_raw),
      .out_ready(even_ready || even_drop),
      .out_data (even_out),
      .count    (even_count)
  );

  cmb_fifo #(
      .WIDTH($bits(eword_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_odd (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (odd_push),
      .in_ready (odd_in_ready),
      .in_data  (odd_in),
      .out_valid(odd_valid_raw),
      .out_ready(odd_ready || odd_drop),
      .out_data (odd_out),
      .count    (odd_count)
  );

  // After an error the queues drain without writing, so a flush finds them empty. A word that
  // was offered before the stop stays offered until its bank takes it, and only the words behind
  // it are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      even_offered_q <= 1'b0;
      odd_offered_q  <= 1'b0;
    end else begin
      even_offered_q <= even_valid && !even_ready;
      odd_offered_q  <= odd_valid && !odd_ready;
    end
  end

  assign even_drop  = stop && !even_offered_q;
  assign odd_drop   = stop && !odd_offered_q;
  assign even_valid = even_valid_raw && (!stop || even_offered_q);
  assign even_bank  = even_out.bank;
  assign even_addr  = even_out.addr;
  assign even_data  = even_out.data;
  assign odd_valid  = odd_valid_raw && (!stop || odd_offered_q);
  assign odd_bank   = odd_out.bank;
  assign odd_addr   = odd_out.addr;
  assign odd_data   = odd_out.data;

  // STAGING
  cmb_event_t [SLOTS-1:0] shifted;
  cmb_event_t [SLOTS-1:0] slot_next;
  logic                   take;

  assign in_ready = ready_q;
  assign take     = in_valid && ready_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cmb_event_t landed;
      logic       here;
      case (emit_q)
        2'd2: shifted[s] = (s + 2 * EVT_PER_WORD < SLOTS) ? slot_q[s+2*EVT_PER_WORD] : NULL_EVENT;
        2'd1: shifted[s] = (s + EVT_PER_WORD < SLOTS) ? slot_q[s+EVT_PER_WORD] : NULL_EVENT;
        default: shifted[s] = slot_q[s];
      endcase
      landed = '0;
      here   = 1'b0;
      for (int p = 0; p < PLACES; p++) begin
        if ((s >= p) && (s - p < LANES_IN)) begin
          landed = landed | (place_q[p] ? in_events[s-p] : '0);
          here   = here | place_q[p];
        end
      end
      slot_next[s] = (take && here) ? landed : shifted[s];
    end
  end

  // NEXT CYCLE
  // Two words go out when 16 events wait, or at the end when more than 8 do. Both queues must
  // have room for a word even if neither drains this cycle, which keeps their ready signals off
  // the choice.
  logic [   HAVE_W-1:0] have_next;
  logic                 final_next;
  logic                 full_next;
  logic                 one_left_next;
  logic                 queues_next;
  logic [          1:0] wanted_next;
  logic [          1:0] emit_next;
  logic                 overflow_next;
  logic [   HAVE_W-1:0] after_next;
  logic [WORD_IX_W-1:0] word_next;

  assign have_next = after_q + (take ? HAVE_W'(in_count) : '0);
  assign final_next = take ? in_end : final_q;
  assign word_next = word_q + WORD_IX_W'(emit_q);
  assign full_next = (words_left_q == WORD_IX_W'(emit_q));
  assign one_left_next = (words_left_q == WORD_IX_W'(emit_q) + 1'b1);
  assign queues_next   = (even_count + QUEUE_COUNT_W'(even_push) < QUEUE_COUNT_W'(QUEUE_DEPTH))
                         && (odd_count + QUEUE_COUNT_W'(odd_push) < QUEUE_COUNT_W'(QUEUE_DEPTH))
                         && !overflow_q && !stop;

  always_comb begin
    if ((have_next >= TWO_WORDS) || (final_next && (have_next > ONE_WORD))) wanted_next = 2'd2;
    else if ((have_next >= ONE_WORD) || (final_next && (have_next != '0))) wanted_next = 2'd1;
    else wanted_next = 2'd0;
  end

  // The overflow is raised when a word is due and the buffer has no room for it. It is judged on
  // this cycle's state rather than a cycle ahead, so that the last words written have left their
  // queues before the overflow stops the writes.
  logic [1:0] wanted;
  logic       overflow_set;

  always_comb begin
    if ((have_q >= TWO_WORDS) || (final_q && (have_q > ONE_WORD))) wanted = 2'd2;
    else if ((have_q >= ONE_WORD) || (final_q && (have_q != '0))) wanted = 2'd1;
    else wanted = 2'd0;
  end

  assign overflow_set = (wanted != '0) && even_in_ready && odd_in_ready && !overflow_q && !stop
                        && (words_left_q == '0);

  always_comb begin
    emit_next = '0;
    if (queues_next && !full_next) begin
      emit_next = (one_left_next && (wanted_next == 2'd2)) ? 2'd1 : wanted_next;
    end
    overflow_next = overflow_q || overflow_set;
    case (emit_next)
      2'd2:    after_next = (have_next > TWO_WORDS) ? have_next - TWO_WORDS : '0;
      2'd1:    after_next = (have_next > ONE_WORD) ? have_next - ONE_WORD : '0;
      default: after_next = have_next;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      bank_q       <= start ? buf_bank : '0;
      banks_log2_q <= start ? buf_banks_log2 : '0;
      words_left_q <= start ? (WORD_IX_W'(EVT_DEPTH) << buf_banks_log2) : '0;
      slot_q       <= '0;
      have_q       <= '0;
      final_q      <= 1'b0;
      overflow_q   <= 1'b0;
      word_q       <= '0;
      events_q     <= '0;
      emit_q       <= '0;
      after_q      <= '0;
      place_q      <= PLACES'(1);
      ready_q      <= 1'b1;
    end else begin
      slot_q     <= slot_next;
      have_q     <= have_next;
      final_q    <= final_next;
      overflow_q <= overflow_next;
      word_q     <= word_next;
      emit_q     <= emit_next;
      after_q    <= after_next;
      ready_q    <= (after_next <= HAVE_W'(SLOTS - LANES_IN)) && !final_next && !overflow_next;
      for (int p = 0; p < PLACES; p++) begin
        place_q[p] <= (after_next == HAVE_W'(p));
      end
      words_left_q <= words_left_q - WORD_IX_W'(emit_q);
      if (take) begin
        events_q <= events_q + 16'(in_count);
      end
    end
  end

  assign complete = final_q && (have_q == '0) && !even_valid_raw && !odd_valid_raw && !overflow_q;
  assign overflow = overflow_q;
  assign events   = events_q;

endmodule
