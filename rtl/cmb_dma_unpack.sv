// Event packet unpacker: one 16-byte beat per cycle to up to 16 frame-relative events.
module cmb_dma_unpack
  import cmb_pkg::*;
#(
    parameter  int LANES_OUT = 16,                    // value bytes per beat
    localparam int COUNT_W   = $clog2(LANES_OUT + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // LAYOUT
    input logic chan_major,

    // RANGES
    input  logic                range_valid,
    output logic                range_ready,
    input  logic                range_end,         // the job has no further range
    input  logic [         1:0] range_first_word,
    input  logic [         1:0] range_last_word,
    input  logic [        31:0] range_last_beat,   // beats less one
    input  logic [EV_ROW_W-1:0] range_row,
    input  logic                range_row_ok,      // the row lies in the frame
    input  logic [        15:0] range_frame_col,   // first column of the job's frame, signed

    // BEATS
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [AXI_DW-1:0] beat_data,

    // EVENTS, PACKED TO THE LOW LANES
    input  logic                       out_ready,   // advances the whole pipeline
    output logic                       out_valid,
    output cmb_event_t [LANES_OUT-1:0] out_events,
    output logic       [  COUNT_W-1:0] out_count,
    output logic                       out_end
);

  localparam int WORDS = AXI_DW / 32;
  localparam int BYTES = 4;

  typedef enum logic [1:0] {
    P_HEADER,
    P_MASK,
    P_VALUES
  } phase_e;

  typedef struct packed {
    logic [11:0] chan;
    logic [11:0] col;
  } header_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    header_t     header;
    logic [31:0] mask;
    logic [2:0]  index;   // value word within the packet
  } slot_t;

  typedef struct packed {
    logic             valid;
    logic [31:0]      data;
    header_t          header;
    logic [31:0]      mask;
    logic [2:0]       index;
    logic [31:0][3:0] rank;       // set bits below each bit within its half
    logic [4:0]       low_total;  // set bits of the lower half
  } counted_t;

  typedef struct packed {
    logic                   valid;
    logic [31:0]            data;
    header_t                header;
    logic [BYTES-1:0][31:0] pick;    // mask bit of each value byte, one-hot
  } ranked_t;

  typedef struct packed {
    logic                  valid;
    logic [EV_VALUE_W-1:0] value;
    logic [4:0]            pos;    // mask bit of the value
  } lane_t;

  logic                                    pipe_en;
  logic       [         31:0]              beat_count_q;
  logic                                    first_beat;
  logic                                    last_beat;
  logic       [    WORDS-1:0]              word_valid;
  logic                                    take_beat;
  logic                                    take_end;

  // INTAKE
  logic                                    in_valid_q;
  logic                                    in_beat_q;
  logic                                    in_end_q;
  logic                                    in_first_q;
  logic       [    WORDS-1:0]              in_word_valid_q;
  logic       [   AXI_DW-1:0]              in_data_q;
  logic       [ EV_ROW_W-1:0]              in_row_q;
  logic                                    in_row_ok_q;
  logic       [         15:0]              in_col_q;

  // CLASSIFY
  phase_e                                  phase_q;
  logic       [          3:0]              values_left_q;
  logic       [          2:0]              value_index_q;
  header_t                                 header_q;
  logic       [         31:0]              mask_q;
  phase_e                                  phase_next;
  logic       [          3:0]              values_left_next;
  logic       [          2:0]              value_index_next;
  header_t                                 header_next;
  logic       [         31:0]              mask_next;
  slot_t      [    WORDS-1:0]              slots;

  logic                                    s1_valid_q;
  logic                                    s1_end_q;
  logic       [ EV_ROW_W-1:0]              s1_row_q;
  logic                                    s1_row_ok_q;
  logic       [         15:0]              s1_col_q;
  slot_t      [    WORDS-1:0]              s1_slots_q;

  // COUNT
  counted_t   [    WORDS-1:0]              counted;
  logic                                    count_valid_q;
  logic                                    count_end_q;
  logic       [ EV_ROW_W-1:0]              count_row_q;
  logic                                    count_row_ok_q;
  logic       [         15:0]              count_col_q;
  counted_t   [    WORDS-1:0]              count_slots_q;

  // RANK
  ranked_t    [    WORDS-1:0]              ranked;
  logic                                    rank_valid_q;
  logic                                    rank_end_q;
  logic       [ EV_ROW_W-1:0]              rank_row_q;
  logic                                    rank_row_ok_q;
  logic       [         15:0]              rank_col_q;
  ranked_t    [    WORDS-1:0]              rank_slots_q;

  // SELECT
  lane_t      [LANES_OUT-1:0]              lanes;
  logic                                    s2_valid_q;
  logic                                    s2_end_q;
  logic       [ EV_ROW_W-1:0]              s2_row_q;
  lane_t      [LANES_OUT-1:0]              s2_lanes_q;
  logic       [    WORDS-1:0][       11:0] s2_chan_q;
  logic       [    WORDS-1:0][       16:0] s2_col_q;  // column relative to the frame

  // EVENTS
  cmb_event_t [LANES_OUT-1:0]              events;
  logic       [LANES_OUT-1:0]              keep;
  logic                                    s3_valid_q;
  logic                                    s3_end_q;
  cmb_event_t [LANES_OUT-1:0]              s3_events_q;
  logic       [LANES_OUT-1:0]              s3_keep_q;

  // PACK
  logic       [LANES_OUT-1:0][COUNT_W-1:0] offset;
  cmb_event_t [LANES_OUT-1:0]              packed_events;
  logic                                    s4_valid_q;
  logic                                    s4_end_q;
  cmb_event_t [LANES_OUT-1:0]              s4_events_q;
  logic       [  COUNT_W-1:0]              s4_count_q;

  assign pipe_en = out_ready;

  // PREFIX COUNTS
  // Set bits below each position of a 16-bit half, summed in log depth (Sklansky): at level k
  // every position with bit k set adds the total of the lower half of its block.
  function automatic logic [15:0][3:0] half_ranks(logic [15:0] bits);
    logic [15:0][4:0] sum;
    logic [15:0][3:0] below;
    for (int i = 0; i < 16; i++) begin
      sum[i] = 5'(bits[i]);
    end
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 16; i++) begin
        if (((i >> k) & 1) == 1) begin
          sum[i] = sum[i] + sum[((i>>k)<<k)-1];
        end
      end
    end
    below[0] = '0;
    for (int i = 1; i < 16; i++) begin
      below[i] = 4'(sum[i-1]);
    end
    return below;
  endfunction

  function automatic logic [LANES_OUT-1:0][COUNT_W-1:0] lane_ranks(logic [LANES_OUT-1:0] bits);
    logic [LANES_OUT-1:0][COUNT_W-1:0] sum;
    logic [LANES_OUT-1:0][COUNT_W-1:0] below;
    for (int i = 0; i < LANES_OUT; i++) begin
      sum[i] = COUNT_W'(bits[i]);
    end
    for (int k = 0; (1 << k) < LANES_OUT; k++) begin
      for (int i = 0; i < LANES_OUT; i++) begin
        if (((i >> k) & 1) == 1) begin
          sum[i] = sum[i] + sum[((i>>k)<<k)-1];
        end
      end
    end
    below[0] = '0;
    for (int i = 1; i < LANES_OUT; i++) begin
      below[i] = sum[i-1];
    end
    return below;
  endfunction

  // BEAT INTAKE
  // A range starts and ends on any 4-byte word of a beat.
  assign first_beat  = (beat_count_q == '0);
  assign last_beat   = (beat_count_q == range_last_beat);
  assign take_end    = pipe_en && range_valid && range_end;
  assign beat_ready  = pipe_en && range_valid && !range_end;
  assign take_beat   = beat_ready && beat_valid;
  assign range_ready = take_end || (take_beat && last_beat);

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      word_valid[w] = (!first_beat || (w >= int'(range_first_word))) && (!last_beat || (w <= int'(range_last_word)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_count_q <= '0;
    end else if (take_beat) begin
      beat_count_q <= last_beat ? '0 : beat_count_q + 1'b1;
    end
  end

  // The beat and its word valids are registered before the packets are classified, so that the
  // range queue's read and the beat compare stay out of the classify chain.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_q      <= 1'b0;
      in_beat_q       <= 1'b0;
      in_end_q        <= 1'b0;
      in_first_q      <= 1'b0;
      in_word_valid_q <= '0;
      in_row_q        <= '0;
      in_row_ok_q     <= 1'b0;
      in_col_q        <= '0;
    end else if (pipe_en) begin
      in_valid_q      <= take_beat || take_end;
      in_beat_q       <= take_beat;
      in_end_q        <= take_end;
      in_first_q      <= first_beat;
      in_word_valid_q <= take_beat ? word_valid : '0;
      in_row_q        <= range_row;
      in_row_ok_q     <= range_row_ok;
      in_col_q        <= range_frame_col;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      in_data_q <= beat_data;
    end
  end

  // CLASSIFY WORDS
  // Each packet is a header, a mask and ceil(popcount / 4) value words. The
  // state restarts at every range, as packets never span two segments.
  always_comb begin
    phase_e         phase;
    logic    [ 3:0] values_left;
    logic    [ 2:0] value_index;
    header_t        header;
    logic    [31:0] mask;
    logic    [ 5:0] present;

    phase       = in_first_q ? P_HEADER : phase_q;
    values_left = values_left_q;
    value_index = value_index_q;
    header      = header_q;
    mask        = mask_q;
    slots       = '0;

    for (int w = 0; w < WORDS; w++) begin
      logic [31:0] word;
      word    = in_data_q[32*w+:32];
      present = 6'($countones(word));
      if (in_word_valid_q[w]) begin
        case (phase)
          P_HEADER: begin
            header = '{chan: word[23:12], col: word[11:0]};
            phase  = P_MASK;
          end
          P_MASK: begin
            mask        = word;
            values_left = 4'((present + 6'd3) >> 2);
            value_index = '0;
            phase       = (present == '0) ? P_HEADER : P_VALUES;
          end
          default: begin
            slots[w] = '{
                valid: 1'b1,
                data: word,
                header: header,
                mask: mask,
                index: value_index
            };
            value_index = value_index + 1'b1;
            values_left = values_left - 1'b1;
            if (values_left == '0) begin
              phase = P_HEADER;
            end
          end
        endcase
      end
    end

    phase_next       = phase;
    values_left_next = values_left;
    value_index_next = value_index;
    header_next      = header;
    mask_next        = mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_q       <= P_HEADER;
      values_left_q <= '0;
      value_index_q <= '0;
      header_q      <= '0;
      mask_q        <= '0;
    end else if (pipe_en && in_beat_q) begin
      phase_q       <= phase_next;
      values_left_q <= values_left_next;
      value_index_q <= value_index_next;
      header_q      <= header_next;
      mask_q        <= mask_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_q  <= 1'b0;
      s1_end_q    <= 1'b0;
      s1_row_q    <= '0;
      s1_row_ok_q <= 1'b0;
      s1_col_q    <= '0;
      s1_slots_q  <= '0;
    end else if (pipe_en) begin
      s1_valid_q  <= in_valid_q;
      s1_end_q    <= in_end_q;
      s1_row_q    <= in_row_q;
      s1_row_ok_q <= in_row_ok_q;
      s1_col_q    <= in_col_q;
      s1_slots_q  <= in_beat_q ? slots : '0;
    end
  end

  // COUNT MASK BITS
  // Each half of the mask is counted on its own, and the upper half's ranks take the lower half's
  // total in the next stage, so that no stage holds a 32-bit prefix count and the compare.
  always_comb begin
    counted = '0;
    for (int w = 0; w < WORDS; w++) begin
      counted[w].valid = s1_slots_q[w].valid;
      counted[w].data = s1_slots_q[w].data;
      counted[w].header = s1_slots_q[w].header;
      counted[w].mask = s1_slots_q[w].mask;
      counted[w].index = s1_slots_q[w].index;
      counted[w].rank = {
        half_ranks(s1_slots_q[w].mask[31:16]), half_ranks(s1_slots_q[w].mask[15:0])
      };
      counted[w].low_total = 5'($countones(s1_slots_q[w].mask[15:0]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_valid_q  <= 1'b0;
      count_end_q    <= 1'b0;
      count_row_q    <= '0;
      count_row_ok_q <= 1'b0;
      count_col_q    <= '0;
      count_slots_q  <= '0;
    end else if (pipe_en) begin
      count_valid_q  <= s1_valid_q;
      count_end_q    <= s1_end_q;
      count_row_q    <= s1_row_q;
      count_row_ok_q <= s1_row_ok_q;
      count_col_q    <= s1_col_q;
      count_slots_q  <= counted;
    end
  end

  // RANK MASK BITS
  // Byte b of value word v is the value of the mask bit whose rank (set bits below it) is 4v + b.
  // An upper bit matches when its rank within the half is 4v + b less the lower half's total.
  always_comb begin
    ranked = '0;
    for (int w = 0; w < WORDS; w++) begin
      ranked[w].valid  = count_slots_q[w].valid;
      ranked[w].data   = count_slots_q[w].data;
      ranked[w].header = count_slots_q[w].header;
      for (int b = 0; b < BYTES; b++) begin
        logic [4:0] target;
        logic [5:0] upper_target;
        target       = {count_slots_q[w].index, 2'(b)};
        upper_target = {1'b0, target} - {1'b0, count_slots_q[w].low_total};
        for (int i = 0; i < 16; i++) begin
          ranked[w].pick[b][i] = count_slots_q[w].mask[i] && !target[4]
                                 && (count_slots_q[w].rank[i] == target[3:0]);
        end
        for (int i = 16; i < 32; i++) begin
          ranked[w].pick[b][i] = count_slots_q[w].mask[i] && (upper_target[5:4] == 2'b00)
                                 && (count_slots_q[w].rank[i] == upper_target[3:0]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rank_valid_q  <= 1'b0;
      rank_end_q    <= 1'b0;
      rank_row_q    <= '0;
      rank_row_ok_q <= 1'b0;
      rank_col_q    <= '0;
      rank_slots_q  <= '0;
    end else if (pipe_en) begin
      rank_valid_q  <= count_valid_q;
      rank_end_q    <= count_end_q;
      rank_row_q    <= count_row_q;
      rank_row_ok_q <= count_row_ok_q;
      rank_col_q    <= count_col_q;
      rank_slots_q  <= ranked;
    end
  end

  // SELECT MASK BITS
  always_comb begin
    lanes = '0;
    for (int w = 0; w < WORDS; w++) begin
      for (int b = 0; b < BYTES; b++) begin
        logic [4:0] pos;
        logic [7:0] value;
        pos   = '0;
        value = rank_slots_q[w].data[8*b+:8];
        for (int i = 0; i < 32; i++) begin
          if (rank_slots_q[w].pick[b][i]) begin
            pos = pos | 5'(i);
          end
        end
        lanes[BYTES*w+b].valid = rank_slots_q[w].valid && (rank_slots_q[w].pick[b] != '0)
                                 && rank_row_ok_q && (value != '0);
        lanes[BYTES*w+b].value = value;
        lanes[BYTES*w+b].pos = pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid_q <= 1'b0;
      s2_end_q   <= 1'b0;
      s2_row_q   <= '0;
      s2_lanes_q <= '0;
      s2_chan_q  <= '0;
      s2_col_q   <= '0;
    end else if (pipe_en) begin
      s2_valid_q <= rank_valid_q;
      s2_end_q   <= rank_end_q;
      s2_row_q   <= rank_row_q;
      s2_lanes_q <= lanes;
      for (int w = 0; w < WORDS; w++) begin
        s2_chan_q[w] <= rank_slots_q[w].header.chan;
        s2_col_q[w]  <= {5'b0, rank_slots_q[w].header.col} - 17'(signed'(rank_col_q));
      end
    end
  end

  // EVENTS IN THE FRAME
  // Row-major packets spread channels over the mask, channel-major packets columns.
  always_comb begin
    for (int l = 0; l < LANES_OUT; l++) begin
      logic [11:0] chan;
      logic [16:0] col;
      chan      = chan_major ? s2_chan_q[l/BYTES] : s2_chan_q[l/BYTES] + 12'(s2_lanes_q[l].pos);
      col       = chan_major ? s2_col_q[l/BYTES] + 17'(s2_lanes_q[l].pos) : s2_col_q[l/BYTES];
      keep[l]   = s2_lanes_q[l].valid && (col < 17'(MAX_TILE_COLS));
      events[l] = '{value: s2_lanes_q[l].value, chan: chan, row: s2_row_q, col: col[EV_COL_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid_q  <= 1'b0;
      s3_end_q    <= 1'b0;
      s3_events_q <= '0;
      s3_keep_q   <= '0;
    end else if (pipe_en) begin
      s3_valid_q  <= s2_valid_q;
      s3_end_q    <= s2_end_q;
      s3_events_q <= events;
      s3_keep_q   <= keep;
    end
  end

  // PACK TO THE LOW LANES
  assign offset = lane_ranks(s3_keep_q);

  always_comb begin
    packed_events = '0;
    for (int j = 0; j < LANES_OUT; j++) begin
      for (int l = j; l < LANES_OUT; l++) begin
        if (s3_keep_q[l] && (offset[l] == COUNT_W'(j))) begin
          packed_events[j] = packed_events[j] | s3_events_q[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_valid_q  <= 1'b0;
      s4_end_q    <= 1'b0;
      s4_events_q <= '0;
      s4_count_q  <= '0;
    end else if (pipe_en) begin
      s4_valid_q  <= s3_valid_q;
      s4_end_q    <= s3_end_q;
      s4_events_q <= packed_events;
      s4_count_q  <= COUNT_W'($countones(s3_keep_q));
    end
  end

  assign out_valid  = s4_valid_q;
  assign out_events = s4_events_q;
  assign out_count  = s4_count_q;
  assign out_end    = s4_end_q;

endmodule
