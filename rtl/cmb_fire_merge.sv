// Ordered merger: compacts the nonzero outputs of every PE in channel order into ring word pairs.
module cmb_fire_merge #(
    parameter int NUM_PE = cmb_pkg::NUM_PE  // blocks of four outputs in a step
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // LANE RESULTS AND STEP INFO
    input logic [NUM_PE-1:0] lane_valid,
    input logic [NUM_PE-1:0][cmb_pkg::LANES-1:0][7:0] lane_values,
    input logic info_valid,
    input logic [cmb_pkg::EV_CHAN_W-1:0] info_chan,  // of the first output
    input logic [cmb_pkg::EV_COL_W-1:0] info_col,
    input logic [1:0] info_seg,
    input logic info_seg_end,
    input logic info_row_end,
    input logic info_last,
    output logic step_pop,

    // WORD PAIRS
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic [1:0]                          out_words,
    output logic [1:0][cmb_pkg::EVT_WORD_W-1:0] out_data,
    output logic [1:0]                          out_seg,
    output logic                                out_seg_end,
    output logic                                out_row_end,
    output logic                                out_last
);

  import cmb_pkg::*;

  localparam int CANDS = NUM_PE * LANES;  // outputs of one position and group
  localparam int CIDX_W = $clog2(CANDS);
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int OFF_W = $clog2(CANDS + 1);
  localparam int SLOTS = 2 * EVT_PER_WORD;  // events in a word pair
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int POS_W = $clog2(CANDS + SLOTS);
  localparam int WIN_W = POS_W - SLOT_W;
  localparam int LOCAL_W = $clog2(LANES);

  typedef struct packed {
    logic [EV_CHAN_W-1:0] chan;     // channel of the first output
    logic [EV_COL_W-1:0]  col;
    logic [1:0]           seg;
    logic                 seg_end;
    logic                 row_end;
    logic                 last;
  } step_info_t;

  // A placed step knows the word-pair window and slot of each of its outputs.
  typedef struct packed {
    step_info_t                  info;
    logic [CANDS-1:0][7:0]       values;
    logic [CANDS-1:0][POS_W-1:0] pos;
    logic [WIN_W-1:0]            last_win;
    logic                        at_boundary;  // ends exactly on a window edge
    logic [SLOT_W-1:0]           fill;         // slots used in its last window
  } placed_t;

  // STAGE 1: COUNTS PER PE
  logic                                 s1_valid_q;
  step_info_t                           s1_info_q;
  logic       [ CANDS-1:0][        7:0] s1_values_q;
  logic       [ CANDS-1:0][LOCAL_W-1:0] s1_local_q;
  logic       [NUM_PE-1:0][COUNT_W-1:0] s1_count_q;
  logic                                 s1_take;
  logic                                 s1_load;
  logic       [ CANDS-1:0][LOCAL_W-1:0] in_local;
  logic       [NUM_PE-1:0][COUNT_W-1:0] in_count;
  step_info_t                           in_info;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      logic [COUNT_W-1:0] seen;
      seen = '0;
      for (int k = 0; k < LANES; k++) begin
        in_local[LANES*p+k] = LOCAL_W'(seen);
        seen = seen + COUNT_W'(lane_values[p][k] != '0);
      end
      in_count[p] = seen;
    end
  end

  assign in_info.chan    = info_chan;
  assign in_info.col     = info_col;
  assign in_info.seg     = info_seg;
  assign in_info.seg_end = info_seg_end;
  assign in_info.row_end = info_row_end;
  assign in_info.last    = info_last;

  assign s1_load         = (&lane_valid) && info_valid && (!s1_valid_q || s1_take);
  assign step_pop        = s1_load;

  // STAGE 2: PE OFFSETS
  logic                                 s2_valid_q;
  step_info_t                           s2_info_q;
  logic       [ CANDS-1:0][        7:0] s2_values_q;
  logic       [ CANDS-1:0][LOCAL_W-1:0] s2_local_q;
  logic       [NUM_PE-1:0][  OFF_W-1:0] s2_offset_q;
  logic       [ OFF_W-1:0]              s2_total_q;
  logic                                 s2_take;
  logic       [NUM_PE-1:0][  OFF_W-1:0] inclusive;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      inclusive[p] = OFF_W'(s1_count_q[p]);
    end
    for (int d = 1; d < NUM_PE; d = 2 * d) begin
      for (int p = NUM_PE - 1; p >= d; p--) begin
        inclusive[p] = inclusive[p] + inclusive[p-d];
      end
    end
  end

  assign s1_take = s1_valid_q && (!s2_valid_q || s2_take);

  // STAGE 3: PLACEMENT
  logic                 s3_valid_q;
  placed_t              s3_q;
  logic                 s3_take;
  placed_t              placed;
  logic    [SLOT_W-1:0] run_offset_q;  // next free slot of the open window
  logic    [ POS_W-1:0] span_end;

  assign span_end = POS_W'(run_offset_q) + POS_W'(s2_total_q);

  always_comb begin
    placed.info   = s2_info_q;
    placed.values = s2_values_q;
    for (int c = 0; c < CANDS; c++) begin
      placed.pos[c] = POS_W'(run_offset_q) + POS_W'(s2_offset_q[c/LANES]) + POS_W'(s2_local_q[c]);
    end
    placed.last_win    = (s2_total_q == '0) ? '0 : WIN_W'((span_end - 1'b1) >> SLOT_W);
    placed.at_boundary = (s2_total_q != '0) && (span_end[SLOT_W-1:0] == '0);
    placed.fill        = span_end[SLOT_W-1:0];
  end

  assign s2_take = s2_valid_q && (!s3_valid_q || s3_take);

  // STAGE 4: EMISSION
  // The step in stage 4 emits one window per cycle. Its last window is shared with the first window
  // of the step in stage 3 when both lie in one segment, so a window is filled across steps.
  logic                 s4_valid_q;
  placed_t              s4_q;
  logic    [ WIN_W-1:0] s4_win_q;
  logic                 cur_final;
  logic                 combine;
  logic                 next_final;
  logic                 finish;
  logic                 complete;
  logic                 seg_end_now;
  logic    [       1:0] final_seg;  // of the step that ends this cycle
  logic                 final_seg_end;
  logic                 final_row_end;
  logic                 final_last;
  logic                 final_boundary;
  logic    [SLOT_W-1:0] final_fill;
  logic                 emit;
  logic                 go;
  logic    [       1:0] words;

  assign cur_final      = (s4_win_q == s4_q.last_win);
  assign combine        = cur_final && !s4_q.info.seg_end && !s4_q.at_boundary && s3_valid_q;
  assign next_final     = (s3_q.last_win == '0);
  assign finish         = cur_final && (!combine || next_final);
  assign final_seg      = combine ? s3_q.info.seg : s4_q.info.seg;
  assign final_seg_end  = combine ? s3_q.info.seg_end : s4_q.info.seg_end;
  assign final_row_end  = combine ? s3_q.info.row_end : s4_q.info.row_end;
  assign final_last     = combine ? s3_q.info.last : s4_q.info.last;
  assign final_boundary = combine ? s3_q.at_boundary : s4_q.at_boundary;
  assign final_fill     = combine ? s3_q.fill : s4_q.fill;
  assign complete       = !cur_final || (combine && !next_final) || (finish && final_boundary);
  assign seg_end_now    = finish && final_seg_end;
  assign emit           = s4_valid_q && (complete || seg_end_now);
  assign go             = s4_valid_q && (!emit || out_ready);

  always_comb begin
    if (complete) begin
      words = 2'd2;
    end else if (final_fill > SLOT_W'(EVT_PER_WORD)) begin
      words = 2'd2;
    end else if (final_fill != '0) begin
      words = 2'd1;
    end else begin
      words = 2'd0;
    end
  end

  // SLOT SELECTION
  logic [SLOTS-1:0][EVT_WORD_W/EVT_PER_WORD-1:0] events;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [       7:0] cur_value;
      logic [CIDX_W-1:0] cur_index;
      logic              cur_hit;
      logic [       7:0] next_value;
      logic [CIDX_W-1:0] next_index;
      logic              next_hit;
      cur_value  = '0;
      cur_index  = '0;
      cur_hit    = 1'b0;
      next_value = '0;
      next_index = '0;
      next_hit   = 1'b0;
      for (int c = 0; c < CANDS; c++) begin
        logic take_cur;
        logic take_next;
        take_cur = (s4_q.values[c] != '0) && (s4_q.pos[c] == {s4_win_q, SLOT_W'(i)});
        take_next = combine && (s3_q.values[c] != '0) && (s3_q.pos[c] == {WIN_W'(0), SLOT_W'(i)});
        cur_value  = cur_value | (take_cur ? s4_q.values[c] : '0);
        cur_index  = cur_index | (take_cur ? CIDX_W'(c) : '0);
        cur_hit    = cur_hit | take_cur;
        next_value = next_value | (take_next ? s3_q.values[c] : '0);
        next_index = next_index | (take_next ? CIDX_W'(c) : '0);
        next_hit   = next_hit | take_next;
      end
      if (cur_hit) begin
        events[i] = {
          cur_value, s4_q.info.chan + EV_CHAN_W'(cur_index), EV_ROW_W'(0), s4_q.info.col
        };
      end else if (next_hit) begin
        events[i] = {
          next_value, s3_q.info.chan + EV_CHAN_W'(next_index), EV_ROW_W'(0), s3_q.info.col
        };
      end else begin
        events[i] = '0;
      end
    end
  end

  // WINDOW ACCUMULATOR
  logic [SLOTS-1:0][EVT_WORD_W/EVT_PER_WORD-1:0] window_q;
  logic [SLOTS-1:0][EVT_WORD_W/EVT_PER_WORD-1:0] window_next;

  assign window_next = window_q | events;

  assign out_valid   = emit;
  assign out_words   = words;
  assign out_data    = window_next;
  assign out_seg     = final_seg;
  assign out_seg_end = seg_end_now;
  assign out_row_end = finish && final_row_end;
  assign out_last    = finish && final_last;

  // STAGE CONTROL
  always_comb begin
    s3_take = 1'b0;
    if (s3_valid_q) begin
      if (!s4_valid_q) begin
        s3_take = 1'b1;
      end else if (go && cur_final) begin
        s3_take = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s4_valid_q   <= 1'b0;
      s4_win_q     <= '0;
      run_offset_q <= '0;
      window_q     <= '0;
    end else begin
      if (s1_load) begin
        s1_valid_q <= 1'b1;
      end else if (s1_take) begin
        s1_valid_q <= 1'b0;
      end

      if (s1_take) begin
        s2_valid_q <= 1'b1;
      end else if (s2_take) begin
        s2_valid_q <= 1'b0;
      end

      if (s2_take) begin
        s3_valid_q   <= 1'b1;
        run_offset_q <= s2_info_q.seg_end ? '0 : span_end[SLOT_W-1:0];
      end else if (s3_take) begin
        s3_valid_q <= 1'b0;
      end

      if (!s4_valid_q) begin
        s4_valid_q <= s3_valid_q;
        s4_win_q   <= '0;
      end else if (go) begin
        if (!cur_final) begin
          s4_win_q <= s4_win_q + 1'b1;
        end else if (combine) begin
          s4_valid_q <= !next_final;
          s4_win_q   <= WIN_W'(1);
        end else begin
          s4_valid_q <= s3_valid_q;
          s4_win_q   <= '0;
        end
      end

      if (go) begin
        window_q <= emit ? '0 : window_next;
      end
    end
  end

  // STAGE DATA
  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_info_q   <= in_info;
      s1_values_q <= lane_values;
      s1_local_q  <= in_local;
      s1_count_q  <= in_count;
    end
    if (s1_take) begin
      s2_info_q <= s1_info_q;
      s2_values_q <= s1_values_q;
      s2_local_q <= s1_local_q;
      s2_total_q <= inclusive[NUM_PE-1];
      s2_offset_q[0] <= '0;
      for (int p = 1; p < NUM_PE; p++) begin
        s2_offset_q[p] <= inclusive[p-1];
      end
    end
    if (s2_take) begin
      s3_q <= placed;
    end
    if (s3_take) begin
      s4_q <= s3_q;
    end
  end

endmodule
