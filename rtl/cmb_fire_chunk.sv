// Channel-major collector: turns eight columns of every lane's channels into ring words at fixed places.
module cmb_fire_chunk #(
    parameter  int NUM_PE = cmb_pkg::NUM_PE,
    localparam int RING_W = cmb_pkg::EVT_AW + 3,
    localparam int CHAN_W = cmb_pkg::EV_CHAN_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // ROW LAYOUT
    // In PW mode lane k of PE p holds filter F p + 4 m + k, m the bank of the step.
    input logic pw,
    input logic [4:0] groups_g,
    input logic [5:0] filters,
    input logic [CHAN_W-1:0] chans,  // channels of the slice
    input logic [cmb_pkg::EV_CHAN_W-1:0] chan_base,  // first channel of the slice
    input logic [2:0][4:0] seg_chunks,  // chunks of eight columns per segment
    input logic [2:0][RING_W-1:0] seg_base,  // first word of each segment in a row

    // LANE RESULTS AND STEP INFO
    input  logic [            NUM_PE-1:0]                          lane_valid,
    input  logic [            NUM_PE-1:0][cmb_pkg::LANES-1:0][7:0] lane_values,
    input  logic                                                   info_valid,
    input  logic [cmb_pkg::EV_CHAN_W-1:0]                          info_chan,
    input  logic [ cmb_pkg::EV_COL_W-1:0]                          info_col,
    input  logic [                   1:0]                          info_seg,
    input  logic [                   2:0]                          info_slot,
    input  logic [                   3:0]                          info_chunk,
    input  logic                                                   info_chunk_end,
    input  logic                                                   info_row_end,
    input  logic                                                   info_last,
    output logic                                                   step_pop,

    // RING WORDS
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic [1:0]                          out_words,
    output logic [1:0][             RING_W-1:0] out_offset,   // from the row's first word
    output logic [1:0][cmb_pkg::EVT_WORD_W-1:0] out_data,
    output logic                                out_row_end,
    output logic                                out_last
);

  import cmb_pkg::*;

  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int INDEX_W = $clog2(GROUP_CHANS + 1);
  localparam int SLOTS = EVT_PER_WORD;

  // CHUNK VALUES
  logic [GROUP_CHANS-1:0][SLOTS-1:0][7:0] values_q;
  logic                                   sending_q;
  logic [     CHAN_W-1:0]                 group_chan_q;  // first channel of the chunk in the slice
  logic [     CHAN_W-1:0]                 lane_base_q;  // PW: slice channel of lane 0 of the pair
  logic [   EV_COL_W-1:0]                 chunk_col_q;  // column of slot zero
  logic [     RING_W-1:0]                 chunk_base_q;  // first word of the segment
  logic [            4:0]                 chunk_words_q;  // words per channel in the segment
  logic [            3:0]                 chunk_index_q;
  logic                                   chunk_row_end_q;
  logic                                   chunk_last_q;
  logic [    INDEX_W-1:0]                 index_q;  // next channel of the group to send
  logic [    INDEX_W-1:0]                 count_q;  // channels of the group below the slice end
  logic                                   send_done;

  assign step_pop = !sending_q && (&lane_valid) && info_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      values_q <= '0;
    end else if (step_pop) begin
      for (int c = 0; c < GROUP_CHANS; c++) begin
        values_q[c][info_slot] <= lane_values[c/LANES][c%LANES];
      end
    end else if (send_done) begin
      values_q <= '0;
    end
  end

  // The slice's channels past chans have no place in the row.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sending_q       <= 1'b0;
      group_chan_q    <= '0;
      lane_base_q     <= '0;
      chunk_col_q     <= '0;
      chunk_base_q    <= '0;
      chunk_words_q   <= '0;
      chunk_index_q   <= '0;
      chunk_row_end_q <= 1'b0;
      chunk_last_q    <= 1'b0;
      index_q         <= '0;
      count_q         <= '0;
    end else if (step_pop && info_chunk_end) begin
      logic [CHAN_W-1:0] left;
      left = chans - CHAN_W'(info_chan - chan_base);
      sending_q <= 1'b1;
      group_chan_q <= CHAN_W'(info_chan - chan_base);
      lane_base_q <= CHAN_W'(info_chan - chan_base);
      chunk_col_q <= info_col - EV_COL_W'(info_slot);
      chunk_base_q    <= (info_seg == 2'd0) ? seg_base[0]
                         : ((info_seg == 2'd1) ? seg_base[1] : seg_base[2]);
      chunk_words_q   <= (info_seg == 2'd0) ? seg_chunks[0]
                         : ((info_seg == 2'd1) ? seg_chunks[1] : seg_chunks[2]);
      chunk_index_q <= info_chunk;
      chunk_row_end_q <= info_row_end;
      chunk_last_q <= info_last;
      index_q <= '0;
      if (pw) begin
        count_q <= INDEX_W'({groups_g, 2'b00});
      end else begin
        count_q <= (left > CHAN_W'(GROUP_CHANS)) ? INDEX_W'(GROUP_CHANS) : INDEX_W'(left);
      end
    end else if (sending_q && out_ready) begin
      index_q <= index_q + INDEX_W'(2);
      if (index_q[1]) begin
        lane_base_q <= lane_base_q + CHAN_W'(filters);
      end
      if (send_done) begin
        sending_q <= 1'b0;
      end
    end
  end

  // RING WORDS
  // Two lanes are offered per cycle. A PW lane without a filter, or past the slice, is skipped,
  // and a single word goes out on the first port. Pairs start at even lanes, so both lanes of a
  // pair sit in one PW PE, whose first channel is kept in a register that steps by F.
  logic [INDEX_W-1:0]                 remaining;
  logic [        1:0]                 lane_ok;
  logic [        1:0][    CHAN_W-1:0] lane_chan;  // channel within the slice
  logic [        1:0][   INDEX_W-2:0] lane_index;
  logic [        1:0][EVT_WORD_W-1:0] lane_word;
  logic [        1:0][    RING_W-1:0] lane_offset;
  logic                               last_pair;

  assign remaining = count_q - index_q;
  assign last_pair = (remaining <= INDEX_W'(2));
  assign send_done = sending_q && out_ready && last_pair;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic [INDEX_W-1:0] index;
      index         = index_q + INDEX_W'(w);
      lane_index[w] = index[INDEX_W-2:0];
      if (pw) begin
        lane_chan[w] = lane_base_q + CHAN_W'(index[1:0]);
        lane_ok[w]   = (index < count_q) && ((group_chan_q + CHAN_W'(index[1:0])) < CHAN_W'(filters))
                       && (lane_chan[w] < chans);
      end else begin
        lane_chan[w] = group_chan_q + CHAN_W'(index);
        lane_ok[w]   = (index < count_q);
      end
      lane_offset[w] = chunk_base_q + RING_W'(lane_chan[w] * CHAN_W'(chunk_words_q))
                       + RING_W'(chunk_index_q);
      for (int t = 0; t < SLOTS; t++) begin
        cmb_event_t ev;
        ev = NULL_EVENT;
        if (values_q[lane_index[w]][t] != '0) begin
          ev.value = values_q[lane_index[w]][t];
          ev.chan  = chan_base + EV_CHAN_W'(lane_chan[w]);
          ev.row   = '0;
          ev.col   = chunk_col_q + EV_COL_W'(t);
        end
        lane_word[w][32*t+:32] = ev;
      end
    end
  end

  // A pair with no lane to send still takes its cycle, so that the row's end always goes out.
  always_comb begin
    out_offset = lane_offset;
    out_data   = lane_word;
    out_words  = 2'(lane_ok[0]) + 2'(lane_ok[1]);
    if (!lane_ok[0]) begin
      out_offset[0] = lane_offset[1];
      out_data[0]   = lane_word[1];
    end
  end

  assign out_valid   = sending_q;
  assign out_row_end = chunk_row_end_q && last_pair;
  assign out_last    = chunk_last_q && last_pair;

endmodule
