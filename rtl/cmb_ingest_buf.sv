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
  localparam int HAVE_W = $clog2(SLOTS + 1);
  localparam int WORD_IX_W = EVT_AW + 8;  // words of up to 2^7 banks
  localparam int QUEUE_DEPTH = 2;
  localparam logic [HAVE_W-1:0] ONE_WORD = HAVE_W'(EVT_PER_WORD);
  localparam logic [HAVE_W-1:0] TWO_WORDS = HAVE_W'(2 * EVT_PER_WORD);

  typedef struct packed {
    logic [EVT_BANK_W-1:0] bank;
    logic [EVT_AW-1:0]     addr;
    logic [EVT_WORD_W-1:0] data;
  } eword_t;

  logic       [EVT_BANK_W-1:0] bank_q;
  logic       [           2:0] banks_log2_q;
  cmb_event_t [     SLOTS-1:0] slot_q;
  logic       [    HAVE_W-1:0] have_q;
  logic                        final_q;
  logic                        overflow_q;
  logic                        full_q;  // every word of the buffer written
  logic                        one_left_q;  // room for one more word only
  logic       [ WORD_IX_W-1:0] word_q;
  logic       [ WORD_IX_W-1:0] limit;
  logic       [          15:0] events_q;

  // WORDS DUE
  // Two words go out when 16 events wait, or at the end when more than 8 do. Both queues must
  // have room, which keeps the choice of queue off the emit path.
  logic       [           1:0] wanted;
  logic       [           1:0] emit_count;
  logic                        queues_ready;
  logic                        even_in_ready;
  logic                        odd_in_ready;

  always_comb begin
    if ((have_q >= TWO_WORDS) || (final_q && (have_q > ONE_WORD))) wanted = 2'd2;
    else if ((have_q >= ONE_WORD) || (final_q && (have_q != '0))) wanted = 2'd1;
    else wanted = 2'd0;
  end

  assign queues_ready = even_in_ready && odd_in_ready && !overflow_q && !stop;

  always_comb begin
    emit_count = '0;
    if (queues_ready && !full_q) emit_count = (one_left_q && (wanted == 2'd2)) ? 2'd1 : wanted;
  end

  // WORD OUT
  // Word i goes to bank buf_bank + (i mod 2^n) at address i >> n. Even words leave through the
  // even queue and odd words through the odd one. The word that would pass the buffer end is
  // never written.
  logic   [EVT_WORD_W-1:0] word_data      [2];
  logic   [ WORD_IX_W-1:0] lane_mask;
  eword_t [           1:0] word_out;
  logic   [ WORD_IX_W-1:0] word_index     [2];
  logic                    even_push;
  logic                    odd_push;
  eword_t                  even_in;
  eword_t                  odd_in;
  eword_t                  even_out;
  eword_t                  odd_out;
  logic                    even_valid_raw;
  logic                    odd_valid_raw;

  assign limit     = WORD_IX_W'(EVT_DEPTH) << banks_log2_q;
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

  assign even_push = (emit_count == 2'd2) || ((emit_count == 2'd1) && !word_q[0]);
  assign odd_push  = (emit_count == 2'd2) || ((emit_count == 2'd1) && word_q[0]);
  assign even_in   = word_q[0] ? word_out[1] : word_out[0];
  assign odd_in    = word_q[0] ? word_out[0] : word_out[1];

  // verilator lint_off PINCONNECTEMPTY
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
      .out_ready(even_ready || stop),
      .out_data (even_out),
      .count    ()                     // ready alone tells when there is space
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
      .out_ready(odd_ready || stop),
      .out_data (odd_out),
      .count    ()                    // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // After an error the queues drain without writing, so a flush finds them empty.
  assign even_valid = even_valid_raw && !stop;
  assign even_bank  = even_out.bank;
  assign even_addr  = even_out.addr;
  assign even_data  = even_out.data;
  assign odd_valid  = odd_valid_raw && !stop;
  assign odd_bank   = odd_out.bank;
  assign odd_addr   = odd_out.addr;
  assign odd_data   = odd_out.data;

  // STAGING
  logic       [HAVE_W-1:0] have_after;
  cmb_event_t [ SLOTS-1:0] shifted;
  cmb_event_t [ SLOTS-1:0] slot_next;
  logic                    take;

  always_comb begin
    case (emit_count)
      2'd2:    have_after = (have_q > TWO_WORDS) ? have_q - TWO_WORDS : '0;
      2'd1:    have_after = (have_q > ONE_WORD) ? have_q - ONE_WORD : '0;
      default: have_after = have_q;
    endcase
  end

  assign in_ready = (have_after <= HAVE_W'(SLOTS - LANES_IN)) && !final_q && !overflow_q;
  assign take     = in_valid && in_ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      case (emit_count)
        2'd2: shifted[s] = (s + 2 * EVT_PER_WORD < SLOTS) ? slot_q[s+2*EVT_PER_WORD] : NULL_EVENT;
        2'd1: shifted[s] = (s + EVT_PER_WORD < SLOTS) ? slot_q[s+EVT_PER_WORD] : NULL_EVENT;
        default: shifted[s] = slot_q[s];
      endcase
    end
    slot_next = shifted;
    if (take) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int j = 0; j < LANES_IN; j++) begin
          if ((HAVE_W'(s) >= have_after) && (HAVE_W'(s) - have_after == HAVE_W'(j))) begin
            slot_next[s] = in_events[j];
          end
        end
      end
    end
  end

  // The overflow is raised when a word is due and the buffer has no room for it.
  logic [WORD_IX_W-1:0] word_next;

  assign word_next = word_q + WORD_IX_W'(emit_count);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      bank_q       <= start ? buf_bank : '0;
      banks_log2_q <= start ? buf_banks_log2 : '0;
      slot_q       <= '0;
      have_q       <= '0;
      final_q      <= 1'b0;
      overflow_q   <= 1'b0;
      full_q       <= 1'b0;
      one_left_q   <= 1'b0;
      word_q       <= '0;
      events_q     <= '0;
    end else begin
      slot_q <= slot_next;
      if (emit_count != '0) begin
        word_q     <= word_next;
        full_q     <= (word_next == limit);
        one_left_q <= (word_next + 1'b1 == limit);
      end
      if ((wanted != '0) && queues_ready && full_q) begin
        overflow_q <= 1'b1;
      end
      if (take) begin
        have_q   <= have_after + HAVE_W'(in_count);
        events_q <= events_q + 16'(in_count);
        final_q  <= in_end;
      end else begin
        have_q <= have_after;
      end
    end
  end

  assign complete = final_q && (have_q == '0) && !even_valid_raw && !odd_valid_raw && !overflow_q;
  assign overflow = overflow_q;
  assign events   = events_q;

endmodule
