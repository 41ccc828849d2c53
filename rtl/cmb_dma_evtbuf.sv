// Input tile buffer writer: packs events eight to a word, interleaved over the buffer banks.
module cmb_dma_evtbuf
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
    output logic                  drained,         // no word waits for its bank
    output logic                  stopped,         // stopped since the job started
    output logic                  overflow,
    output logic [          15:0] events,

    // EVENTS
    input  logic                      in_valid,
    output logic                      in_ready,
    input  cmb_event_t [LANES_IN-1:0] in_events,
    input  logic       [ COUNT_W-1:0] in_count,
    input  logic                      in_end,

    // EVENT BANKS
    output logic                  wr_valid,
    input  logic                  wr_ready,
    output logic [EVT_BANK_W-1:0] wr_bank,
    output logic [    EVT_AW-1:0] wr_addr,
    output logic [EVT_WORD_W-1:0] wr_data
);

  localparam int SLOTS = LANES_IN + EVT_PER_WORD;  // carry of up to 7 plus a full input
  localparam int HAVE_W = $clog2(SLOTS + 1);
  localparam int WORD_IX_W = EVT_AW + 8;  // words of up to 2^7 banks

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
  logic       [ WORD_IX_W-1:0] word_q;
  logic       [ WORD_IX_W-1:0] limit;
  logic       [          15:0] events_q;
  logic                        word_ready;  // a full word, or the partial last one
  logic                        emit;
  logic       [    HAVE_W-1:0] have_after;
  cmb_event_t [     SLOTS-1:0] shifted;
  cmb_event_t [     SLOTS-1:0] slot_next;
  logic                        take;
  logic                        fifo_in_ready;
  logic                        fifo_out_valid;
  eword_t                      fifo_in;
  eword_t                      fifo_out;
  logic       [EVT_WORD_W-1:0] word_data;
  logic       [ WORD_IX_W-1:0] lane_mask;
  logic                        stopped_q;
  logic                        halt;
  logic                        offered_q;  // offered last cycle and not taken
  logic                        drop;

  // STOP
  // A stop ends the job's writes, and the job writes nothing more until the next start, even if
  // stop falls first. A word already offered to its bank stays offered until taken, and only the
  // words behind it are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= wr_valid && !wr_ready;
    end
  end

  assign halt = stop || stopped_q;
  assign drop = halt && !offered_q;
  assign stopped = stopped_q;

  // WORD OUT
  // Word i goes to bank buf_bank + (i mod 2^n) at address i >> n. The word
  // that would pass the buffer end is never written.
  assign limit = WORD_IX_W'(EVT_DEPTH) << banks_log2_q;
  assign lane_mask = (WORD_IX_W'(1) << banks_log2_q) - 1'b1;
  assign word_ready = !overflow_q && !halt
                      && ((have_q >= HAVE_W'(EVT_PER_WORD)) || (final_q && (have_q != '0)));
  assign emit = word_ready && fifo_in_ready && !full_q;

  always_comb begin
    for (int e = 0; e < EVT_PER_WORD; e++) begin
      word_data[32*e+:32] = (HAVE_W'(e) < have_q) ? slot_q[e] : NULL_EVENT;
    end
  end

  assign fifo_in = '{
          bank: bank_q + EVT_BANK_W'(word_q & lane_mask),
          addr: EVT_AW'(word_q >> banks_log2_q),
          data: word_data
      };

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(eword_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (emit),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(wr_ready || drop),
      .out_data (fifo_out),
      .count    ()                   // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  assign wr_valid = fifo_out_valid && (!halt || offered_q);
  assign wr_bank = fifo_out.bank;
  assign wr_addr = fifo_out.addr;
  assign wr_data = fifo_out.data;

  // STAGING
  assign have_after = emit ? ((have_q > HAVE_W'(EVT_PER_WORD)) ? have_q - HAVE_W'(EVT_PER_WORD) : '0) : have_q;
  assign in_ready = (have_after <= HAVE_W'(SLOTS - LANES_IN)) && !final_q && !overflow_q;
  assign take = in_valid && in_ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      shifted[s] = (emit && (s + EVT_PER_WORD < SLOTS)) ? slot_q[s+EVT_PER_WORD]
                 : (emit ? NULL_EVENT : slot_q[s]);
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

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      bank_q       <= start ? buf_bank : '0;
      banks_log2_q <= start ? buf_banks_log2 : '0;
      slot_q       <= '0;
      have_q       <= '0;
      final_q      <= 1'b0;
      overflow_q   <= 1'b0;
      full_q       <= 1'b0;
      word_q       <= '0;
      events_q     <= '0;
    end else begin
      slot_q <= slot_next;
      if (emit) begin
        word_q <= word_q + 1'b1;
        full_q <= (word_q + 1'b1 == limit);
      end
      if (word_ready && fifo_in_ready && full_q) begin
        overflow_q <= 1'b1;
      end
      if (take) begin
        have_q   <= have_after + in_count;
        events_q <= events_q + 16'(in_count);
        final_q  <= in_end;
      end else begin
        have_q <= have_after;
      end
    end
  end

  assign complete = final_q && (have_q == '0) && !fifo_out_valid && !overflow_q;
  assign drained  = !fifo_out_valid;
  assign overflow = overflow_q;
  assign events   = events_q;

endmodule
