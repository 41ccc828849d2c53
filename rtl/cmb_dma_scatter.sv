// Depthwise input tile writer: sorts events by channel into the per-PE banks and their slice regions, eight to a word.
module cmb_dma_scatter
  import cmb_pkg::*;
#(
    parameter  int LANES_IN      = 16,
    parameter  int BANKS         = NUM_PE,                // channel c goes to bank c mod BANKS
    localparam int COUNT_W       = $clog2(LANES_IN + 1)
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
  localparam int WORD_W = EVT_AW - 1;  // words within one half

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
  // output queue comes from registers only. Each bank holds its own part of the stage.
  logic                                          join_valid_q;
  logic                                          join_end_q;
  logic       [    COUNT_W-1:0]                  join_total_q;
  logic                                          join_ready;
  logic                                          join_load;

  // REGIONS OF THE JOB
  logic                                          half_q;
  logic       [     EVT_AW-1:0]                  region_words_q;
  logic       [ DW_REGIONS-1:0][     WORD_W-1:0] region_base_q;
  logic       [ DW_REGIONS-1:0]                  region_used_q;  // below the layer's slice count

  // STAGING
  logic       [      BANKS-1:0]                  fits;
  logic       [      BANKS-1:0]                  over;
  logic       [      BANKS-1:0]                  staged;
  logic                                          final_q;
  logic                                          overflow_q;
  logic       [           15:0]                  events_q;
  logic                                          leave;  // the pick stage is emptied
  logic                                          take;  // and its events are placed
  logic                                          stopped_q;
  logic                                          halt;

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
  assign join_ready = !join_valid_q || leave;
  assign join_load  = join_ready && pick_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      join_valid_q <= 1'b0;
      join_end_q   <= 1'b0;
      join_total_q <= '0;
    end else if (join_ready) begin
      join_valid_q <= pick_valid_q;
      if (pick_valid_q) begin
        join_end_q   <= pick_end_q;
        join_total_q <= pick_total_q;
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

  // BANKS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cmb_dma_scatter_bank #(
        .PICK(PICK)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .start       (start),
        .stop        (stop),
        .half        (half_q),
        .region_words(region_words_q),
        .region_base (region_base_q),
        .region_used (region_used_q),
        .flush       (final_q),
        .overflow    (overflow_q),
        .halt        (halt),
        .join_load   (join_load),
        .pick_events (pick_events_q[b]),
        .pick_count  (pick_count_q[b]),
        .pick_region (pick_region_q[b]),
        .leave       (leave),
        .take        (take),
        .fits        (fits[b]),
        .over        (over[b]),
        .staged      (staged[b]),
        .wr_valid    (wr_valid[b]),
        .wr_ready    (wr_ready[b]),
        .wr_addr     (wr_addr[b]),
        .wr_data     (wr_data[b]),
        .wr_region   (wr_region[b])
    );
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
      final_q    <= 1'b0;
      overflow_q <= 1'b0;
      events_q   <= '0;
    end else if (stop) begin
      final_q <= 1'b0;
    end else begin
      if (take) begin
        events_q <= events_q + 16'(join_total_q);
        final_q  <= join_end_q;
      end
      if (join_valid_q && (|over) && !final_q) begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign complete = final_q && (staged == '0) && (wr_valid == '0) && !overflow_q;
  assign drained  = (wr_valid == '0);
  assign overflow = overflow_q;
  assign events   = events_q;

endmodule
