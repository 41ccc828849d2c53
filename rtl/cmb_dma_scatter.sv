// Depthwise input tile writer: sorts events by channel into the per-PE banks, eight to a word.
module cmb_dma_scatter
  import cmb_pkg::*;
#(
    parameter  int LANES_IN      = 16,
    parameter  int BANKS         = NUM_PE,                // channel c goes to bank c mod BANKS
    localparam int COUNT_W       = $clog2(LANES_IN + 1),
    localparam int BANK_EVENTS_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic                                start,
    input  logic                                half,        // 0 for buffer A, 1 for B
    output logic                                complete,    // every event written
    output logic                                drained,     // no word waits for its bank
    output logic                                overflow,
    output logic [     15:0]                    events,
    output logic [BANKS-1:0][BANK_EVENTS_W-1:0] bank_events,

    // EVENTS
    input  logic                      in_valid,
    output logic                      in_ready,
    input  cmb_event_t [LANES_IN-1:0] in_events,
    input  logic       [ COUNT_W-1:0] in_count,
    input  logic                      in_end,

    // PER-PE BANKS
    output logic [BANKS-1:0]                 wr_valid,
    input  logic [BANKS-1:0]                 wr_ready,
    output logic [BANKS-1:0][    EVT_AW-1:0] wr_addr,
    output logic [BANKS-1:0][EVT_WORD_W-1:0] wr_data
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int PICK = 4;  // events a bank takes per cycle
  localparam int PICK_W = $clog2(PICK + 1);
  localparam int SLOTS = PICK + EVT_PER_WORD;  // carry of up to 7 plus a full pick
  localparam int HAVE_W = $clog2(SLOTS + 1);
  localparam int WORD_W = EVT_AW - 1;  // words within one half
  localparam int BANK_LIMIT = EVT_DEPTH / 2 * EVT_PER_WORD;  // 1,024 events per half

  typedef struct packed {
    logic [EVT_AW-1:0]     addr;
    logic [EVT_WORD_W-1:0] data;
  } eword_t;

  // BEAT STAGE
  logic                                         beat_valid_q;
  logic                                         beat_end_q;
  cmb_event_t [LANES_IN-1:0]                    beat_events_q;
  logic       [LANES_IN-1:0]                    beat_left_q;  // lanes not yet picked
  logic       [LANES_IN-1:0][       BANK_W-1:0] beat_bank_q;
  logic       [LANES_IN-1:0][      COUNT_W-1:0] lane_rank;
  logic       [LANES_IN-1:0]                    lane_pick;
  logic       [LANES_IN-1:0]                    left_next;
  logic                                         beat_last;  // this pick empties the beat
  logic                                         beat_ready;
  logic                                         ended_q;  // the end record has been taken

  // PICK STAGE
  cmb_event_t [   BANKS-1:0][         PICK-1:0] picked;
  logic       [   BANKS-1:0][       PICK_W-1:0] picked_count;
  logic                                         pick_valid_q;
  logic                                         pick_end_q;
  cmb_event_t [   BANKS-1:0][         PICK-1:0] pick_events_q;
  logic       [   BANKS-1:0][       PICK_W-1:0] pick_count_q;
  logic       [ COUNT_W-1:0]                    pick_total_q;
  logic                                         pick_ready;

  // STAGING
  logic                                         half_q;
  cmb_event_t [   BANKS-1:0][        SLOTS-1:0] slot_q;
  cmb_event_t [   BANKS-1:0][        SLOTS-1:0] slot_next;
  logic       [   BANKS-1:0][       HAVE_W-1:0] have_q;
  logic       [   BANKS-1:0][       HAVE_W-1:0] have_after;
  logic       [   BANKS-1:0][       WORD_W-1:0] word_q;
  logic       [   BANKS-1:0][BANK_EVENTS_W-1:0] count_q;
  logic       [   BANKS-1:0]                    fits;
  logic       [   BANKS-1:0]                    over;
  logic                                         final_q;
  logic                                         overflow_q;
  logic       [        15:0]                    events_q;
  logic                                         take;

  // WORDS OUT
  logic       [   BANKS-1:0]                    word_ready;
  logic       [   BANKS-1:0]                    emit;
  logic       [   BANKS-1:0]                    fifo_in_ready;
  logic       [   BANKS-1:0]                    fifo_out_valid;
  eword_t     [   BANKS-1:0]                    fifo_in;
  eword_t     [   BANKS-1:0]                    fifo_out;

  // BEAT
  // A beat stays until every bank has picked its events, at most PICK of them
  // a cycle, so a beat crowded into one bank takes several cycles.
  assign beat_ready = !beat_valid_q || (pick_ready && beat_last);
  assign in_ready   = beat_ready && !ended_q && !overflow_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      beat_valid_q  <= 1'b0;
      beat_end_q    <= 1'b0;
      beat_events_q <= '0;
      beat_left_q   <= '0;
      beat_bank_q   <= '0;
      ended_q       <= 1'b0;
    end else if (beat_ready) begin
      beat_valid_q <= in_valid && in_ready;
      if (in_valid && in_ready) begin
        beat_end_q    <= in_end;
        beat_events_q <= in_events;
        ended_q       <= in_end;
        for (int j = 0; j < LANES_IN; j++) begin
          beat_left_q[j] <= (COUNT_W'(j) < in_count);
          beat_bank_q[j] <= in_events[j].chan[BANK_W-1:0];
        end
      end
    end else if (pick_ready) begin
      beat_left_q <= left_next;
    end
  end

  // PICK
  always_comb begin
    picked       = '0;
    picked_count = '0;
    for (int j = 0; j < LANES_IN; j++) begin
      lane_rank[j] = '0;
      for (int i = 0; i < j; i++) begin
        if (beat_left_q[i] && (beat_bank_q[i] == beat_bank_q[j])) begin
          lane_rank[j] = lane_rank[j] + 1'b1;
        end
      end
      lane_pick[j] = beat_left_q[j] && (lane_rank[j] < COUNT_W'(PICK));
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < PICK; k++) begin
        for (int j = 0; j < LANES_IN; j++) begin
          if (lane_pick[j] && (beat_bank_q[j] == BANK_W'(b)) && (lane_rank[j] == COUNT_W'(k))) begin
            picked[b][k]    = picked[b][k] | beat_events_q[j];
            picked_count[b] = PICK_W'(k + 1);
          end
        end
      end
    end
  end

  assign left_next  = beat_left_q & ~lane_pick;
  assign beat_last  = (left_next == '0);
  assign pick_ready = !pick_valid_q || take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      pick_valid_q  <= 1'b0;
      pick_end_q    <= 1'b0;
      pick_events_q <= '0;
      pick_count_q  <= '0;
      pick_total_q  <= '0;
    end else if (pick_ready) begin
      pick_valid_q <= beat_valid_q;
      if (beat_valid_q) begin
        pick_end_q    <= beat_end_q && beat_last;
        pick_events_q <= picked;
        pick_count_q  <= picked_count;
        pick_total_q  <= COUNT_W'($countones(lane_pick));
      end
    end
  end

  // WORD OUT
  // Bank b writes its word i at i in buffer A and 128 + i in B. A bank that
  // would pass 1,024 events stops the tile before any of that input is placed.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign word_ready[b] = !overflow_q && !stop
                           && ((have_q[b] >= HAVE_W'(EVT_PER_WORD)) || (final_q && (have_q[b] != '0)));
    assign emit[b] = word_ready[b] && fifo_in_ready[b];
    assign have_after[b] = emit[b] ? ((have_q[b] > HAVE_W'(EVT_PER_WORD)) ? have_q[b] - HAVE_W'(EVT_PER_WORD) : '0)
                                   : have_q[b];
    assign fits[b] = (have_after[b] + HAVE_W'(pick_count_q[b]) <= HAVE_W'(SLOTS));
    assign over[b] = (count_q[b] + BANK_EVENTS_W'(pick_count_q[b]) > BANK_EVENTS_W'(BANK_LIMIT));

    always_comb begin
      fifo_in[b].addr = {half_q, word_q[b]};
      for (int e = 0; e < EVT_PER_WORD; e++) begin
        fifo_in[b].data[32*e+:32] = (HAVE_W'(e) < have_q[b]) ? slot_q[b][e] : NULL_EVENT;
      end
    end

    // One word a bank is enough, because a bank takes at most half a word a cycle.
    // verilator lint_off PINCONNECTEMPTY
    cmb_fifo #(
        .WIDTH($bits(eword_t)),
        .DEPTH(1)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n && !clear),
        .in_valid (emit[b]),
        .in_ready (fifo_in_ready[b]),
        .in_data  (fifo_in[b]),
        .out_valid(fifo_out_valid[b]),
        .out_ready(wr_ready[b]),
        .out_data (fifo_out[b]),
        .count    ()                    // ready alone tells when there is space
    );
    // verilator lint_on PINCONNECTEMPTY

    // A word already queued is written even after an error, because the banks
    // expect a request to stay until granted. The job ends once they drain.
    assign wr_valid[b] = fifo_out_valid[b];
    assign wr_addr[b]  = fifo_out[b].addr;
    assign wr_data[b]  = fifo_out[b].data;
  end

  // STAGING
  assign take = pick_valid_q && (&fits) && !(|over) && !final_q && !overflow_q && !stop;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_next[b][s] = (emit[b] && (s + EVT_PER_WORD < SLOTS)) ? slot_q[b][s+EVT_PER_WORD]
                        : (emit[b] ? NULL_EVENT : slot_q[b][s]);
      end
      if (take) begin
        for (int s = 0; s < SLOTS; s++) begin
          for (int k = 0; k < PICK; k++) begin
            if ((k < int'(pick_count_q[b])) && (have_after[b] + HAVE_W'(k) == HAVE_W'(s))) begin
              slot_next[b][s] = pick_events_q[b][k];
            end
          end
        end
      end
    end
  end

  // Slots at or above have_q are never read, so they take no reset.
  always_ff @(posedge clk) begin
    slot_q <= slot_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      half_q     <= start ? half : 1'b0;
      have_q     <= '0;
      word_q     <= '0;
      count_q    <= '0;
      final_q    <= 1'b0;
      overflow_q <= 1'b0;
      events_q   <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (emit[b]) begin
          word_q[b] <= word_q[b] + 1'b1;
        end
        if (take) begin
          have_q[b]  <= have_after[b] + HAVE_W'(pick_count_q[b]);
          count_q[b] <= count_q[b] + BANK_EVENTS_W'(pick_count_q[b]);
        end else begin
          have_q[b] <= have_after[b];
        end
      end
      if (take) begin
        events_q <= events_q + 16'(pick_total_q);
        final_q  <= pick_end_q;
      end
      if (pick_valid_q && (|over) && !final_q) begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign complete    = final_q && (have_q == '0) && (fifo_out_valid == '0) && !overflow_q;
  assign drained     = (fifo_out_valid == '0);
  assign overflow    = overflow_q;
  assign events      = events_q;
  assign bank_events = count_q;

endmodule
