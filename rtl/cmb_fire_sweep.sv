// Accumulator read sweep of a fire job, with pooling windows and the step records of the merger.
module cmb_fire_sweep #(
    parameter  int NUM_PE = cmb_pkg::NUM_PE,
    parameter  int STEP_W = 7,  // holds the FC steps of a layer at NUM_PE
    localparam int SLOT_W = $clog2(cmb_pkg::MAX_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic prepare,  // the job's set-up registers hold
    input logic start,
    input logic pw,
    input logic fc,
    input logic chan_major,  // columns inside filter groups
    input cmb_pkg::cmb_pool_e pool,
    input logic [7:0] rows,
    input logic [7:0] cols,
    input logic row_odd,  // 3x3 pooling: the tile starts one row up
    input logic col_odd,
    input logic [STEP_W-1:0] groups,  // filter groups, PW banks or FC steps
    input logic [15:0] words,  // PW: accumulator words or window blocks
    input logic [7:0] pitch,  // PW with E = 1: words per conv row
    input logic [1:0] band,
    input logic [cmb_pkg::ACC_AW-1:0] tile_w3,
    input logic [cmb_pkg::ACC_AW-1:0] group_words,
    input logic [cmb_pkg::EV_CHAN_W-1:0] chan_base,
    input logic advance,  // the current step is issued

    // READ STEP
    output logic                       step_valid,
    output logic [                3:0] step_bank,
    output logic [cmb_pkg::ACC_AW-1:0] step_addr,
    output logic [         SLOT_W-1:0] step_slot,   // parameter word of the lanes
    output logic [         STEP_W-1:0] step_need,   // parameter words the lanes must hold, less one
    output logic                       step_first,  // first read of a pooling window
    output logic                       step_end,    // last read of a pooling window
    output logic [                3:0] step_count,  // conv outputs of the window
    output logic                       step_last,
    output logic                       step_free,

    // MERGER STEP
    output logic                          info_push,
    output logic [cmb_pkg::EV_CHAN_W-1:0] info_chan,
    output logic [ cmb_pkg::EV_COL_W-1:0] info_col,
    output logic [                   1:0] info_seg,
    output logic                          info_seg_end,
    output logic                          info_row_end,
    output logic [                   2:0] info_slot,      // column of the chunk of eight
    output logic [                   3:0] info_chunk,     // chunk within the segment
    output logic                          info_chunk_end
);

  import cmb_pkg::*;

  localparam logic [1:0] SEG_LEFT = 2'd0;
  localparam logic [1:0] SEG_BODY = 2'd1;
  localparam logic [1:0] SEG_RIGHT = 2'd2;

  function automatic logic [5:0] div3(logic [7:0] value);
    logic [16:0] scaled;
    scaled = 17'(value) * 17'd171;
    return 6'(scaled >> 9);
  endfunction

  function automatic logic [1:0] mod3(logic [7:0] value);
    return 2'(value - 8'(div3(value)) * 8'd3);
  endfunction

  function automatic logic [1:0] mod3_add(logic [1:0] value, logic [1:0] step);
    logic [2:0] sum;
    sum = 3'(value) + 3'(step);
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : 2'(sum);
  endfunction

  logic                 running_q;
  logic [         15:0] outer_q;  // row, pooled row or PW word
  logic [          7:0] col_q;
  logic [   STEP_W-1:0] group_q;
  logic [          1:0] dr_q;
  logic [          1:0] dc_q;
  logic [   SLOT_W-1:0] slot_q;  // group index mod 9
  logic [   ACC_AW-1:0] fc_word_q;  // FC step div 9
  logic [   ACC_AW-1:0] group_word_q;  // g group_words
  logic [EV_CHAN_W-1:0] chan_q;
  logic [          1:0] row_mod_q;  // row mod 3 of the step
  logic [          1:0] row_lo_mod_q;  // row mod 3 of the window's first row

  // LOOP LIMITS
  // Bounds and counts are registered while the job waits for its half, ahead of the sweep, so
  // that the step logic compares counters with constants only. Last values are kept as count less
  // one, modulo the width, which gives the same compare as count against counter plus one.
  logic                 pool2;
  logic                 pool3;
  logic                 word_sweep;
  logic [         15:0] outer_count;
  logic [          7:0] col_count;
  logic [          7:0] right_start;
  logic [          7:0] band_cols;

  logic                 pool2_q;
  logic                 pool3_q;
  logic                 word_sweep_q;  // PW words, each of E positions
  logic                 pw_q;  // the sweep's own copies of the mode
  logic                 fc_q;
  logic                 chan_major_q;
  logic                 conv_pool2_q;
  logic                 pw_pool2_q;
  logic                 info_en_q;  // steps of the layer push merger records
  logic [          7:0] rows_q;
  logic [          7:0] cols_q;
  logic [          7:0] row_max_q;  // rows - 1
  logic [          7:0] col_max_q;
  logic [         15:0] outer_last_q;
  logic [          7:0] col_last_q;
  logic [   STEP_W-1:0] group_last_q;
  logic [          7:0] band_cols_q;
  logic [          7:0] band_last_q;
  logic [          7:0] right_start_q;
  logic [          7:0] right_last_q;

  logic [          7:0] rows_pooled3;
  logic [          7:0] cols_pooled3;

  assign pool2        = (pool == POOL_2X2);
  assign pool3        = (pool == POOL_3X3);
  assign rows_pooled3 = (rows - 8'(row_odd) + 8'd1) >> 1;
  assign cols_pooled3 = (cols - 8'(col_odd) + 8'd1) >> 1;

  // PW layers under 3x3 pooling or in channel-major order (one group, E = 1) sweep rows, columns and
  // windows as conv layers do. Other PW layers sweep words, which serve E positions at once.
  assign word_sweep   = pw && !pool3 && !chan_major;

  always_comb begin
    if (fc) begin
      outer_count = 16'd1;
      col_count   = 8'd1;
    end else if (word_sweep) begin
      outer_count = words;
      col_count   = 8'd1;
    end else if (pool2) begin
      outer_count = 16'(rows >> 1);
      col_count   = cols >> 1;
    end else if (pool3) begin
      outer_count = 16'(rows_pooled3);
      col_count   = cols_pooled3;
    end else begin
      outer_count = 16'(rows);
      col_count   = cols;
    end
  end

  assign band_cols   = 8'(band);
  assign right_start = (col_count >= {band_cols[6:0], 1'b0}) ? (col_count - band_cols) : band_cols;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pool2_q       <= 1'b0;
      pool3_q       <= 1'b0;
      word_sweep_q  <= 1'b0;
      pw_q          <= 1'b0;
      fc_q          <= 1'b0;
      chan_major_q  <= 1'b0;
      conv_pool2_q  <= 1'b0;
      pw_pool2_q    <= 1'b0;
      info_en_q     <= 1'b0;
      rows_q        <= '0;
      cols_q        <= '0;
      row_max_q     <= '0;
      col_max_q     <= '0;
      outer_last_q  <= '0;
      col_last_q    <= '0;
      group_last_q  <= '0;
      band_cols_q   <= '0;
      band_last_q   <= '0;
      right_start_q <= '0;
      right_last_q  <= '0;
    end else if (prepare) begin
      pool2_q       <= pool2;
      pool3_q       <= pool3;
      word_sweep_q  <= word_sweep;
      pw_q          <= pw;
      fc_q          <= fc;
      chan_major_q  <= chan_major;
      conv_pool2_q  <= !pw && pool2;
      pw_pool2_q    <= pw && pool2;
      info_en_q     <= !pw || chan_major;
      rows_q        <= rows;
      cols_q        <= cols;
      row_max_q     <= rows - 8'd1;
      col_max_q     <= cols - 8'd1;
      outer_last_q  <= outer_count - 16'd1;
      col_last_q    <= col_count - 8'd1;
      group_last_q  <= groups - 1'b1;
      band_cols_q   <= band_cols;
      band_last_q   <= band_cols - 8'd1;
      right_start_q <= right_start;
      right_last_q  <= right_start - 8'd1;
    end
  end

  // WINDOW
  logic [7:0] row_lo;
  logic [7:0] row_hi;
  logic [7:0] col_lo;
  logic [7:0] col_hi;
  logic [1:0] dr_last;
  logic [1:0] dc_last;
  logic [7:0] row;
  logic [7:0] col;

  always_comb begin
    logic [8:0] top;
    logic [8:0] bottom;
    logic [8:0] left;
    logic [8:0] right;
    top    = {outer_q[7:0], 1'b0} + 9'(row_odd);
    bottom = top + 9'd1;
    left   = {col_q, 1'b0} + 9'(col_odd);
    right  = left + 9'd1;
    row_lo = outer_q[7:0];
    row_hi = outer_q[7:0];
    col_lo = col_q;
    col_hi = col_q;
    if (conv_pool2_q) begin
      row_lo = top[7:0];
      row_hi = bottom[7:0];
      col_lo = left[7:0];
      col_hi = right[7:0];
    end
    if (pool3_q) begin
      row_lo = (top == '0) ? 8'd0 : 8'(top - 9'd1);
      row_hi = (bottom >= 9'(rows_q)) ? row_max_q : bottom[7:0];
      col_lo = (left == '0) ? 8'd0 : 8'(left - 9'd1);
      col_hi = (right >= 9'(cols_q)) ? col_max_q : right[7:0];
    end
    if (pw_pool2_q) begin
      dr_last = 2'd1;
      dc_last = 2'd1;
    end else begin
      dr_last = 2'(row_hi - row_lo);
      dc_last = 2'(col_hi - col_lo);
    end
    row = row_lo + 8'(dr_q);
    col = col_lo + 8'(dc_q);
  end

  // STEP
  logic last_dc;
  logic last_dr;
  logic last_group;
  logic last_col;
  logic last_outer;
  logic [7:0] next_col;

  assign last_dc    = (dc_q == dc_last);
  assign last_dr    = (dr_q == dr_last);
  assign last_group = (group_q == group_last_q);
  assign next_col   = col_q + 8'd1;
  assign last_col   = (col_q == col_last_q);
  assign last_outer = (outer_q == outer_last_q);

  always_comb begin
    logic [3:0] dr_count;
    logic [3:0] dc_count;
    dr_count   = 4'(dr_last) + 4'd1;
    dc_count   = 4'(dc_last) + 4'd1;
    step_count = 4'(dr_count * dc_count);
  end

  always_comb begin
    if (fc_q) begin
      step_bank = 4'(slot_q);
      step_addr = fc_word_q;
    end else if (pw_q) begin
      step_bank = 4'(group_q);
      if (word_sweep_q) begin
        step_addr = pool2_q ? ACC_AW'({outer_q, dr_q[0], dc_q[0]}) : ACC_AW'(outer_q);
      end else if (pool2_q) begin
        step_addr = ACC_AW'({8'(outer_q[7:0] * (pitch >> 1)) + col_q, dr_q[0], dc_q[0]});
      end else begin
        step_addr = ACC_AW'(row * pitch) + ACC_AW'(col);
      end
    end else begin
      step_bank = 4'(3 * mod3(row)) + 4'(mod3(col));
      step_addr = ACC_AW'(div3(row) * 6'(tile_w3)) + ACC_AW'(div3(col)) + group_word_q;
    end
  end

  assign step_valid = running_q;
  assign step_slot  = fc_q ? slot_q : SLOT_W'(group_q);
  assign step_need  = group_q;
  assign step_first = (dr_q == '0) && (dc_q == '0);
  assign step_end   = last_dr && last_dc;
  assign step_last  = step_end && last_group && last_col && last_outer;

  // ROW CLASS
  // The row's class is counted along with the sweep rather than taken from the bank, because the
  // bank's position arithmetic is too deep for the read issue that depends on the class. Between
  // windows the first row moves by two under pooling, except from the first 3x3 window of a tile
  // that starts on an even row, whose first row is clipped to row 0.
  logic [1:0] lo_step;
  logic [1:0] next_lo_mod;
  logic [1:0] first_lo_mod;

  assign lo_step      = (conv_pool2_q || (pool3_q && ((outer_q != '0) || row_odd))) ? 2'd2 : 2'd1;
  assign next_lo_mod  = mod3_add(row_lo_mod_q, lo_step);
  assign first_lo_mod = conv_pool2_q ? 2'(row_odd) : 2'd0;
  assign step_free    = row_mod_q[1];

  // MERGER STEP
  logic in_left;
  logic in_right;
  logic before_band;  // the next column starts another segment

  assign in_left      = (col_q < band_cols_q);
  assign in_right     = (col_q >= right_start_q);
  assign before_band  = (col_q == band_last_q) || (col_q == right_last_q);

  assign info_push    = step_end && info_en_q;
  assign info_chan    = chan_q;
  assign info_col     = col_q[EV_COL_W-1:0];
  assign info_seg     = in_left ? SEG_LEFT : (in_right ? SEG_RIGHT : SEG_BODY);
  assign info_seg_end = last_group && (last_col || before_band);
  assign info_row_end = last_group && last_col;

  // Channel-major chunks of eight columns, counted from the segment's first column
  logic [7:0] seg_first;
  logic [6:0] seg_offset;

  assign seg_first = in_left ? '0 : (in_right ? right_start_q : band_cols_q);
  assign seg_offset = 7'(col_q - seg_first);
  assign info_slot = seg_offset[2:0];
  assign info_chunk = seg_offset[6:3];
  assign info_chunk_end = (seg_offset[2:0] == 3'd7) || last_col || before_band;

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running_q    <= 1'b0;
      outer_q      <= '0;
      col_q        <= '0;
      group_q      <= '0;
      dr_q         <= '0;
      dc_q         <= '0;
      slot_q       <= '0;
      fc_word_q    <= '0;
      group_word_q <= '0;
      chan_q       <= '0;
      row_mod_q    <= '0;
      row_lo_mod_q <= '0;
    end else if (start) begin
      running_q    <= 1'b1;
      outer_q      <= '0;
      col_q        <= '0;
      group_q      <= '0;
      dr_q         <= '0;
      dc_q         <= '0;
      slot_q       <= '0;
      fc_word_q    <= '0;
      group_word_q <= '0;
      chan_q       <= chan_base;
      row_mod_q    <= first_lo_mod;
      row_lo_mod_q <= first_lo_mod;
    end else if (running_q && advance) begin
      if (!last_dc) begin
        dc_q <= dc_q + 2'd1;
      end else if (!last_dr) begin
        dc_q      <= '0;
        dr_q      <= dr_q + 2'd1;
        row_mod_q <= mod3_add(row_mod_q, 2'd1);
      end else if (chan_major_q) begin
        dc_q      <= '0;
        dr_q      <= '0;
        row_mod_q <= row_lo_mod_q;
        if (!last_col) begin
          col_q <= next_col;
        end else begin
          col_q <= '0;
          if (!last_group) begin
            group_q      <= group_q + 1'b1;
            group_word_q <= group_word_q + group_words;
            chan_q       <= chan_q + (pw_q ? EV_CHAN_W'(LANES) : EV_CHAN_W'(NUM_PE * LANES));
          end else begin
            group_q      <= '0;
            group_word_q <= '0;
            chan_q       <= chan_base;
            if (!last_outer) begin
              outer_q      <= outer_q + 16'd1;
              row_mod_q    <= next_lo_mod;
              row_lo_mod_q <= next_lo_mod;
            end else begin
              running_q <= 1'b0;
            end
          end
        end
      end else begin
        dc_q      <= '0;
        dr_q      <= '0;
        row_mod_q <= row_lo_mod_q;
        if (!last_group) begin
          group_q      <= group_q + 1'b1;
          group_word_q <= group_word_q + group_words;
          chan_q       <= chan_q + EV_CHAN_W'(NUM_PE * LANES);
          if (slot_q == SLOT_W'(MAX_GROUPS - 1)) begin
            slot_q    <= '0;
            fc_word_q <= fc_word_q + 1'b1;
          end else begin
            slot_q <= slot_q + 1'b1;
          end
        end else begin
          group_q      <= '0;
          group_word_q <= '0;
          chan_q       <= chan_base;
          slot_q       <= '0;
          fc_word_q    <= '0;
          if (!last_col) begin
            col_q <= next_col;
          end else begin
            col_q <= '0;
            if (!last_outer) begin
              outer_q      <= outer_q + 16'd1;
              row_mod_q    <= next_lo_mod;
              row_lo_mod_q <= next_lo_mod;
            end else begin
              running_q <= 1'b0;
            end
          end
        end
      end
    end
  end

endmodule
