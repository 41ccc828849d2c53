// Depthwise input tile writer: sorts events by channel into the per-PE banks and their slice regions, eight to a word.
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
    input  logic [DW_SLICES_W-1:0]              slices,      // 1 to DW_REGIONS
    output logic                                complete,    // every event written
    output logic                                drained,     // no word waits for its bank
    output logic                                stopped,     // stopped since the job started
    output logic                                overflow,
    output logic [     15:0]                    events,

    // EVENTS
    input  logic                      in_valid,
    output logic                      in_ready,
    input  cmb_event_t [LANES_IN-1:0] in_events,
    input  logic       [ COUNT_W-1:0] in_count,
    input  logic                      in_end,

    // PER-PE BANKS
    output logic [BANKS-1:0]                  wr_valid,
    input  logic [BANKS-1:0]                  wr_ready,
    output logic [BANKS-1:0][     EVT_AW-1:0] wr_addr,
    output logic [BANKS-1:0][ EVT_WORD_W-1:0] wr_data,
    output logic [BANKS-1:0][DW_REGION_W-1:0] wr_region
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int PICK = 4;  // events a bank takes per cycle
  localparam int PICK_W = $clog2(PICK + 1);
  localparam int CARRY = EVT_PER_WORD - 1;  // events a region holds short of a word
  localparam int HAVE_W = $clog2(EVT_PER_WORD);
  localparam int JOIN_W = $clog2(CARRY + PICK + 1);
  localparam int SLOTS = CARRY + PICK;
  localparam int WORD_W = EVT_AW - 1;  // words within one half
  localparam int POINTER_W = EVT_AW;  // up to 128 words of a region

  typedef struct packed {
    logic [DW_REGION_W-1:0] region;
    logic [EVT_AW-1:0]      addr;
    logic [EVT_WORD_W-1:0]  data;
  } eword_t;

  typedef cmb_event_t [CARRY-1:0] carry_t;

  // BEAT STAGE
  logic                                          beat_valid_q;
  logic                                          beat_end_q;
  cmb_event_t [   LANES_IN-1:0]                  beat_events_q;
  logic       [   LANES_IN-1:0]                  beat_left_q;  // lanes not yet picked
  logic       [   LANES_IN-1:0][     BANK_W-1:0] beat_bank_q;
  logic       [   LANES_IN-1:0][DW_REGION_W-1:0] beat_region_q;
  logic       [   LANES_IN-1:0][    COUNT_W-1:0] lane_rank;
  logic       [   LANES_IN-1:0]                  lane_after;  // behind a lane of its bank in another region
  logic       [   LANES_IN-1:0]                  lane_pick;
  logic       [   LANES_IN-1:0]                  left_next;
  logic                                          beat_last;  // this pick empties the beat
  logic                                          beat_ready;
  logic                                          ended_q;  // the end record has been taken

  // PICK STAGE
  cmb_event_t [      BANKS-1:0][       PICK-1:0] picked;
  logic       [      BANKS-1:0][     PICK_W-1:0] picked_count;
  logic       [      BANKS-1:0][DW_REGION_W-1:0] picked_region;
  logic                                          pick_valid_q;
  logic                                          pick_end_q;
  cmb_event_t [      BANKS-1:0][       PICK-1:0] pick_events_q;
  logic       [      BANKS-1:0][     PICK_W-1:0] pick_count_q;
  logic       [      BANKS-1:0][DW_REGION_W-1:0] pick_region_q;
  logic       [    COUNT_W-1:0]                  pick_total_q;
  logic                                          pick_ready;

  // JOIN STAGE
  // The region state that a pick selects is read a stage ahead, so the word written to the
  // output queue comes from registers only.
  logic                                          join_valid_q;
  logic                                          join_end_q;
  cmb_event_t [      BANKS-1:0][       PICK-1:0] join_events_q;
  logic       [      BANKS-1:0][     PICK_W-1:0] join_count_q;
  logic       [      BANKS-1:0][DW_REGION_W-1:0] join_region_q;
  logic       [    COUNT_W-1:0]                  join_total_q;
  logic       [      BANKS-1:0][     HAVE_W-1:0] join_have_q;
  logic       [      BANKS-1:0][  POINTER_W-1:0] join_word_q;
  logic       [      BANKS-1:0][     WORD_W-1:0] join_addr_q;  // region base plus pointer
  logic       [      BANKS-1:0][BANK_EVENTS_W-1:0] join_limit_q;
  carry_t     [      BANKS-1:0]                  join_carry_q;
  logic                                          join_ready;
  logic       [      BANKS-1:0]                  join_hit;  // the leaving join writes the region read
  logic       [      BANKS-1:0][     HAVE_W-1:0] have_read;
  logic       [      BANKS-1:0][  POINTER_W-1:0] word_read;
  carry_t     [      BANKS-1:0]                  carry_read;
  logic       [      BANKS-1:0][     HAVE_W-1:0] have_after;
  logic       [      BANKS-1:0][  POINTER_W-1:0] word_after;

  // REGIONS OF THE JOB
  logic                                          half_q;
  logic       [     EVT_AW-1:0]                  region_words_q;
  logic       [ DW_REGIONS-1:0][     WORD_W-1:0] region_base_q;
  logic       [ DW_REGIONS-1:0]                  region_used_q;  // below the layer's slice count

  // STAGING
  // Each region of a bank carries up to seven events short of a word, in a small RAM per bank.
  logic       [      BANKS-1:0][ DW_REGIONS-1:0][HAVE_W-1:0] have_q;
  logic       [      BANKS-1:0][ DW_REGIONS-1:0][POINTER_W-1:0] word_q;
  logic       [      BANKS-1:0][DW_REGION_W-1:0] stage_region;
  logic       [      BANKS-1:0][DW_REGION_W-1:0] flush_region;
  logic       [      BANKS-1:0]                  flush_any;
  logic       [      BANKS-1:0]                  carry_we;
  carry_t     [      BANKS-1:0]                  carry_rdata;
  carry_t     [      BANKS-1:0]                  carry_wdata;
  logic       [      BANKS-1:0][     HAVE_W-1:0] have_now;
  logic       [      BANKS-1:0][      JOIN_W-1:0] have_sum;
  logic       [      BANKS-1:0]                  full;
  logic       [      BANKS-1:0]                  fits;
  logic       [      BANKS-1:0]                  over;
  logic                                          final_q;
  logic                                          overflow_q;
  logic       [           15:0]                  events_q;
  logic                                          leave;  // the pick stage is emptied
  logic                                          take;  // and its events are placed
  logic                                          stopped_q;
  logic                                          halt;

  // WORDS OUT
  logic       [      BANKS-1:0]                  emit;
  logic       [      BANKS-1:0]                  flush_emit;
  logic       [      BANKS-1:0]                  fifo_in_ready;
  logic       [      BANKS-1:0]                  fifo_out_valid;
  eword_t     [      BANKS-1:0]                  fifo_in;
  eword_t     [      BANKS-1:0]                  fifo_out;

  // STOP
  // A stop drops the beat, the pick and the staged events at once, and the job takes nothing more
  // until the next start, even if stop falls first. Only the words already queued for their banks
  // are written.
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  assign halt    = stop || stopped_q;
  assign stopped = stopped_q;

  // BEAT
  // A beat stays until every bank has picked its events, at most PICK of them
  // a cycle and all of one region, so a crowded beat takes several cycles.
  assign beat_ready = !beat_valid_q || (pick_ready && beat_last);
  assign in_ready   = beat_ready && !ended_q && !overflow_q && !halt;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      beat_valid_q  <= 1'b0;
      beat_end_q    <= 1'b0;
      beat_events_q <= '0;
      beat_left_q   <= '0;
      beat_bank_q   <= '0;
      beat_region_q <= '0;
      ended_q       <= 1'b0;
    end else if (beat_ready) begin
      beat_valid_q <= in_valid && in_ready;
      if (in_valid && in_ready) begin
        beat_end_q    <= in_end;
        beat_events_q <= in_events;
        ended_q       <= in_end;
        for (int j = 0; j < LANES_IN; j++) begin
          beat_left_q[j]   <= (COUNT_W'(j) < in_count);
          beat_bank_q[j]   <= in_events[j].chan[BANK_W-1:0];
          beat_region_q[j] <= dw_region(in_events[j].chan, BANKS);
        end
      end
    end else if (pick_ready) begin
      beat_left_q <= left_next;
    end
  end

  // PICK
  // A bank picks the leading lanes of its first region only, so that each pick
  // lands in one region.
  always_comb begin
    picked        = '0;
    picked_count  = '0;
    picked_region = '0;
    for (int j = 0; j < LANES_IN; j++) begin
      lane_rank[j]  = '0;
      lane_after[j] = 1'b0;
      for (int i = 0; i < j; i++) begin
        if (beat_left_q[i] && (beat_bank_q[i] == beat_bank_q[j])) begin
          lane_rank[j] = lane_rank[j] + 1'b1;
          if (beat_region_q[i] != beat_region_q[j]) lane_after[j] = 1'b1;
        end
      end
      lane_pick[j] = beat_left_q[j] && !lane_after[j] && (lane_rank[j] < COUNT_W'(PICK));
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < PICK; k++) begin
        for (int j = 0; j < LANES_IN; j++) begin
          if (lane_pick[j] && (beat_bank_q[j] == BANK_W'(b)) && (lane_rank[j] == COUNT_W'(k))) begin
            picked[b][k]     = picked[b][k] | beat_events_q[j];
            picked_count[b]  = PICK_W'(k + 1);
            picked_region[b] = picked_region[b] | beat_region_q[j];
          end
        end
      end
    end
  end

  assign left_next  = beat_left_q & ~lane_pick;
  assign beat_last  = (left_next == '0);
  assign pick_ready = !pick_valid_q || join_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      pick_valid_q  <= 1'b0;
      pick_end_q    <= 1'b0;
      pick_events_q <= '0;
      pick_count_q  <= '0;
      pick_region_q <= '0;
      pick_total_q  <= '0;
    end else if (pick_ready) begin
      pick_valid_q <= beat_valid_q;
      if (beat_valid_q) begin
        pick_end_q    <= beat_end_q && beat_last;
        pick_events_q <= picked;
        pick_count_q  <= picked_count;
        pick_region_q <= picked_region;
        pick_total_q  <= COUNT_W'($countones(lane_pick));
      end
    end
  end

  // JOIN
  // A pick reads its region's count, pointer and carried events here. When the join ahead of it
  // writes the same region in this cycle, the values it writes are taken instead. The bypass
  // follows leave rather than take, because a pick that overflows stops the job anyway.
  assign join_ready = !join_valid_q || leave;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      join_hit[b]   = leave && (join_count_q[b] != '0) && (join_region_q[b] == pick_region_q[b]);
      have_read[b]  = join_hit[b] ? have_after[b] : have_q[b][pick_region_q[b]];
      word_read[b]  = join_hit[b] ? word_after[b] : word_q[b][pick_region_q[b]];
      carry_read[b] = join_hit[b] ? carry_wdata[b] : carry_rdata[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      join_valid_q  <= 1'b0;
      join_end_q    <= 1'b0;
      join_events_q <= '0;
      join_count_q  <= '0;
      join_region_q <= '0;
      join_total_q  <= '0;
      join_have_q   <= '0;
      join_word_q   <= '0;
      join_addr_q   <= '0;
      join_limit_q  <= '0;
      join_carry_q  <= '0;
    end else if (join_ready) begin
      join_valid_q <= pick_valid_q;
      if (pick_valid_q) begin
        join_end_q    <= pick_end_q;
        join_events_q <= pick_events_q;
        join_count_q  <= pick_count_q;
        join_region_q <= pick_region_q;
        join_total_q  <= pick_total_q;
        join_have_q   <= have_read;
        join_word_q   <= word_read;
        join_carry_q  <= carry_read;
        for (int b = 0; b < BANKS; b++) begin
          join_addr_q[b]  <= region_base_q[pick_region_q[b]] + WORD_W'(word_read[b]);
          join_limit_q[b] <= region_used_q[pick_region_q[b]] ? BANK_EVENTS_W'({region_words_q, 3'b000}) : '0;
        end
      end
    end
  end

  // REGIONS OF THE JOB
  // Region r of every bank starts at word r floor(128 / S) of the half. A
  // region at or above S holds nothing, so any event of it overflows.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      half_q         <= 1'b0;
      region_words_q <= '0;
      region_base_q  <= '0;
      region_used_q  <= '0;
    end else if (start) begin
      half_q         <= half;
      region_words_q <= DW_REGION_WORDS[slices];
      for (int r = 0; r < DW_REGIONS; r++) begin
        region_base_q[r] <= WORD_W'(r * DW_REGION_WORDS[slices]);
        region_used_q[r] <= (DW_SLICES_W'(r) < slices);
      end
    end
  end

  // WORD OUT
  // A pick joins the events its region carries. Eight of them make a word at
  // the region's pointer, and the rest stay behind. After the last pick the
  // regions with events left write their last words, filled with null events.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cmb_event_t [SLOTS-1:0] joined;
    logic       [HAVE_W-1:0] flush_have;

    always_comb begin
      flush_any[b]    = 1'b0;
      flush_region[b] = '0;
      for (int r = DW_REGIONS - 1; r >= 0; r--) begin
        if (have_q[b][r] != '0) begin
          flush_any[b]    = 1'b1;
          flush_region[b] = DW_REGION_W'(r);
        end
      end
    end

    assign stage_region[b] = final_q ? flush_region[b] : pick_region_q[b];
    assign have_now[b]     = join_have_q[b];
    assign flush_have      = have_q[b][flush_region[b]];
    assign have_sum[b]     = JOIN_W'(have_now[b]) + JOIN_W'(join_count_q[b]);
    assign full[b]         = (have_sum[b] >= JOIN_W'(EVT_PER_WORD));
    assign fits[b]         = !full[b] || fifo_in_ready[b];
    assign over[b]         = (join_count_q[b] != '0)
        && (({join_word_q[b], have_now[b]} + BANK_EVENTS_W'(join_count_q[b])) > join_limit_q[b]);
    assign have_after[b]   = HAVE_W'(full[b] ? have_sum[b] - JOIN_W'(EVT_PER_WORD) : have_sum[b]);
    assign word_after[b]   = join_word_q[b] + POINTER_W'(full[b]);

    always_comb begin
      for (int i = 0; i < SLOTS; i++) begin
        joined[i] = NULL_EVENT;
        if (i < CARRY && HAVE_W'(i) < have_now[b]) begin
          joined[i] = join_carry_q[b][i];
        end
        for (int k = 0; k < PICK; k++) begin
          if ((k < int'(join_count_q[b])) && (JOIN_W'(have_now[b]) + JOIN_W'(k) == JOIN_W'(i))) begin
            joined[i] = join_events_q[b][k];
          end
        end
      end
    end

    always_comb begin
      for (int i = 0; i < CARRY; i++) begin
        carry_wdata[b][i] = full[b] ? ((i + EVT_PER_WORD < SLOTS) ? joined[i+EVT_PER_WORD] : NULL_EVENT)
                                    : joined[i];
      end
    end

    assign carry_we[b] = take && (join_count_q[b] != '0);

    cmb_ram_1r1w #(
        .WIDTH($bits(carry_t)),
        .DEPTH(DW_REGIONS)
    ) u_carry (
        .clk  (clk),
        .we   (carry_we[b]),
        .waddr(join_region_q[b]),
        .wdata(carry_wdata[b]),
        .re   (1'b1),
        .raddr(stage_region[b]),
        .rdata(carry_rdata[b])
    );

    assign flush_emit[b] = final_q && flush_any[b] && fifo_in_ready[b] && !overflow_q && !halt;
    assign emit[b]       = (take && full[b]) || flush_emit[b];

    always_comb begin
      if (final_q) begin
        fifo_in[b].region = flush_region[b];
        fifo_in[b].addr   = {half_q, region_base_q[flush_region[b]] + WORD_W'(word_q[b][flush_region[b]])};
      end else begin
        fifo_in[b].region = join_region_q[b];
        fifo_in[b].addr   = {half_q, join_addr_q[b]};
      end
      for (int e = 0; e < EVT_PER_WORD; e++) begin
        if (final_q) begin
          fifo_in[b].data[32*e+:32] = (e < CARRY && HAVE_W'(e) < flush_have) ? carry_rdata[b][e] : NULL_EVENT;
        end else begin
          fifo_in[b].data[32*e+:32] = joined[e];
        end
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
    assign wr_valid[b]  = fifo_out_valid[b];
    assign wr_addr[b]   = fifo_out[b].addr;
    assign wr_data[b]   = fifo_out[b].data;
    assign wr_region[b] = fifo_out[b].region;
  end

  // STAGING
  // A pick is taken in every bank at once, and a bank whose region fills a word
  // needs room in its output register. A pick that would overflow its region
  // still leaves, but places nothing. The overflow check stays off the path to
  // the input ready for timing, so one more beat may enter before the tile stops.
  assign leave = join_valid_q && (&fits) && !final_q && !overflow_q && !halt;
  assign take  = leave && !(|over);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      have_q     <= '0;
      word_q     <= '0;
      final_q    <= 1'b0;
      overflow_q <= 1'b0;
      events_q   <= '0;
    end else if (stop) begin
      have_q  <= '0;
      final_q <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (take && (join_count_q[b] != '0)) begin
          have_q[b][join_region_q[b]] <= have_after[b];
          word_q[b][join_region_q[b]] <= word_after[b];
        end
        if (flush_emit[b]) begin
          have_q[b][flush_region[b]] <= '0;
          word_q[b][flush_region[b]] <= word_q[b][flush_region[b]] + 1'b1;
        end
      end
      if (take) begin
        events_q <= events_q + 16'(join_total_q);
        final_q  <= join_end_q;
      end
      if (join_valid_q && (|over) && !final_q) begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign complete    = final_q && (have_q == '0) && (fifo_out_valid == '0) && !overflow_q;
  assign drained     = (fifo_out_valid == '0);
  assign overflow    = overflow_q;
  assign events      = events_q;

endmodule
