// Fire job set-up: copies of the layer fields, slice channels, parameter words and the row geometry of a job.
module cmb_fire_setup #(
    parameter  int NUM_PE = cmb_pkg::NUM_PE,
    parameter  int STEP_W = 7,  // holds the FC steps of a layer at NUM_PE
    localparam int CHAN_W = cmb_pkg::EV_CHAN_W + 1,
    localparam int RING_W = cmb_pkg::EVT_AW + 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    // Set-up copies only some fields of the descriptor, the geometry and the job.
    // verilator lint_off UNUSEDSIGNAL
    input cmb_pkg::cmb_desc_t     desc,
    input cmb_pkg::cmb_geom_t     geom,
    input cmb_pkg::cmb_fire_job_t job_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   start,  // the job is taken in this cycle
    input logic                   setup,  // the job was taken in the last cycle
    input logic                   plan,   // the set-up products hold
    input logic                   settle, // the job's registers hold

    // LAYER MODE
    output logic                     pw,
    output logic                     fc,
    output logic                     dw,
    output logic                     chan_major,
    output cmb_pkg::cmb_pool_e       pool,
    output logic                     pool_max,
    output logic                     pool_avg,
    output logic               [3:0] pw_banks,

    // LAYER FIELDS
    output cmb_pkg::cmb_act_e act,
    output logic [7:0] relu6_code,
    output logic weight_sub,
    output logic [2:0] groups_e,
    output logic [4:0] groups_g,
    output logic [5:0] filters,
    output logic [1:0] band,
    output logic [cmb_pkg::EVT_BANK_W-1:0] ring_bank,
    output logic [2:0] ring_banks_log2,
    output logic ring_chan_major,  // as in the descriptor, FC too
    output logic [7:0] sweep_pitch,  // conv columns per accumulator row
    output logic [cmb_pkg::ACC_AW-1:0] tile_w3,
    output logic [cmb_pkg::ACC_AW-1:0] group_words,

    // JOB
    output logic [            CHAN_W-1:0] chan_limit_q,  // channels of the slice below out_c
    output logic [cmb_pkg::EV_CHAN_W-1:0] chan_base_q,
    output logic [   cmb_pkg::WGT_AW-1:0] param_word_q,
    output logic [            STEP_W-1:0] steps_q,
    output logic [                  15:0] rec_row_q,
    output logic [                  11:0] rec_col_q,
    output logic                          row_odd_q,
    output logic                          col_odd_q,
    output logic [                   7:0] pw_pitch_q,
    output logic [                   7:0] pw_cols_q,
    output logic [                   7:0] pw_rows_q,
    output logic [                  15:0] pw_words_q,
    output logic                          empty_q,

    // LANES
    output logic [NUM_PE-1:0][CHAN_W-1:0] lane_chan_first,
    output logic [NUM_PE-1:0][CHAN_W-1:0] lane_chan_end,
    output logic [CHAN_W-1:0]             lane_chan_step,

    // STORAGE STRIP
    output logic [       7:0]             body_first,
    output logic [       7:0]             right_first,
    output logic [       2:0][       4:0] seg_chunks,
    output logic [       2:0][RING_W-1:0] seg_base_q,
    output logic [       2:0][      15:0] seg_words_q,
    output logic [RING_W-1:0]             row_words_q
);

  import cmb_pkg::*;

  localparam int SLICE_CHANS = NUM_PE * CH_PER_PE;
  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int BASE_W = 20;

  // LAYER COPIES
  // Fire reads the descriptor and geometry only in the cycle that takes a job. Modes are decoded
  // and products of layer fields formed here, so that no path runs from the descriptor into the
  // sweep, the lanes or the ring.
  logic      [      15:0] out_c;
  logic      [WGT_AW-1:0] param_base;
  logic      [       7:0] tile_w;
  logic      [       3:0] layer_groups;
  logic      [      10:0] slice_chans;  // G F in PW layers
  logic      [STEP_W-1:0] fc_steps;  // ceil(out_c / 4 NUM_PE)
  logic      [       6:0] pe_groups;  // E G
  logic                   pool_taken;
  cmb_pool_e              pool_next;

  assign pool_taken = (desc.ctrl.mode != MODE_FC);
  assign pool_next  = pool_taken ? desc.ctrl.pool : POOL_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pw              <= 1'b0;
      fc              <= 1'b0;
      dw              <= 1'b0;
      chan_major      <= 1'b0;
      pool            <= POOL_NONE;
      pool_max        <= 1'b0;
      pool_avg        <= 1'b0;
      pw_banks        <= '0;
      act             <= cmb_act_e'('0);
      relu6_code      <= '0;
      weight_sub      <= 1'b0;
      groups_e        <= '0;
      groups_g        <= '0;
      filters         <= '0;
      band            <= '0;
      ring_bank       <= '0;
      ring_banks_log2 <= '0;
      ring_chan_major <= 1'b0;
      sweep_pitch     <= '0;
      tile_w3         <= '0;
      group_words     <= '0;
      out_c           <= '0;
      param_base      <= '0;
      tile_w          <= '0;
      layer_groups    <= '0;
      slice_chans     <= '0;
      fc_steps        <= '0;
      pe_groups       <= '0;
    end else if (start) begin
      pw <= (desc.ctrl.mode == MODE_PW);
      fc <= (desc.ctrl.mode == MODE_FC);
      dw <= (desc.ctrl.mode == MODE_DW);
      // An FC row has one column, where both orders agree, so FC takes the row-major path.
      chan_major <= desc.ctrl.chan_major && (desc.ctrl.mode != MODE_FC);
      pool <= pool_next;
      pool_max <= (pool_next != POOL_NONE) && !desc.ctrl.pool_avg;
      pool_avg <= (pool_next != POOL_NONE) && desc.ctrl.pool_avg;
      pw_banks <= 4'((7'(desc.pe_filters) + 7'd3) >> 2);
      act <= desc.ctrl.act;
      relu6_code <= desc.ctrl.relu6_code;
      weight_sub <= desc.weight_sub;
      groups_e <= desc.groups_e;
      groups_g <= desc.groups_g;
      filters <= desc.pe_filters;
      band <= desc.out_band;
      ring_bank <= desc.ring_bank;
      ring_banks_log2 <= desc.ring_banks_log2;
      ring_chan_major <= desc.ctrl.chan_major;
      sweep_pitch <= (pool_next == POOL_3X3) ? desc.tile_w + 8'd1 : desc.tile_w;
      tile_w3 <= geom.tile_w3[ACC_AW-1:0];
      group_words <= geom.group_words;
      out_c <= desc.out_c;
      param_base <= desc.param_base;
      tile_w <= desc.tile_w;
      layer_groups <= geom.groups;
      slice_chans     <= (desc.ctrl.mode == MODE_PW) ? 11'(desc.groups_g) * 11'(desc.pe_filters)
                                                     : 11'(SLICE_CHANS);
      fc_steps <= STEP_W'((17'(desc.out_c) + 17'(GROUP_CHANS - 1)) >> $clog2(GROUP_CHANS));
      pe_groups <= 7'(desc.groups_e) * 7'(desc.groups_g);
    end
  end

  // JOB SETUP
  // A job takes two set-up cycles. The first forms the products of job and layer fields, the
  // second the channel limit, the word counts and the strip segments. The strip's word counts
  // follow while the job waits for its half.
  logic [BASE_W-1:0] slice_base;
  logic [       7:0] pw_places;
  logic [       7:0] out_cols;
  logic [BASE_W-1:0] slice_base_q;
  logic [       7:0] pw_places_q;
  logic [       7:0] out_cols_q;  // output columns of the strip after pooling

  assign slice_base = fc ? '0 : BASE_W'(job_q.slice) * BASE_W'(slice_chans);

  always_comb begin
    if (pool == POOL_2X2) begin
      pw_places = 8'((job_q.rows >> 1) * (tile_w >> 1));
    end else begin
      pw_places = 8'(job_q.rows * tile_w);
    end
  end

  // A 3x3 window starts one column left of a strip with an odd first column.
  always_comb begin
    if (fc) begin
      out_cols = 8'd1;
    end else if (pool == POOL_2X2) begin
      out_cols = job_q.cols >> 1;
    end else if (pool == POOL_3X3) begin
      out_cols = (job_q.cols - 8'(job_q.out_col[0]) + 8'd1) >> 1;
    end else begin
      out_cols = job_q.cols;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slice_base_q <= '0;
      pw_places_q  <= '0;
      out_cols_q   <= '0;
      chan_base_q  <= '0;
      param_word_q <= '0;
      steps_q      <= '0;
      rec_row_q    <= '0;
      rec_col_q    <= '0;
      row_odd_q    <= 1'b0;
      col_odd_q    <= 1'b0;
      pw_pitch_q   <= '0;
      pw_cols_q    <= '0;
      pw_rows_q    <= '0;
      empty_q      <= 1'b0;
    end else if (setup) begin
      slice_base_q <= slice_base;
      pw_places_q  <= pw_places;
      out_cols_q   <= out_cols;
      chan_base_q  <= slice_base[EV_CHAN_W-1:0];
      if (fc) begin
        param_word_q <= param_base;
        steps_q      <= fc_steps;
      end else if (pw) begin
        param_word_q <= param_base + WGT_AW'(job_q.slice * 8'd9);
        steps_q      <= STEP_W'(pw_banks);
      end else begin
        param_word_q <= param_base + WGT_AW'(job_q.slice * layer_groups);
        steps_q      <= STEP_W'(job_q.groups);
      end
      unique case (pool)
        POOL_2X2: begin
          rec_row_q <= job_q.out_row >> 1;
          rec_col_q <= 12'(job_q.out_col >> 1);
        end
        POOL_3X3: begin
          rec_row_q <= 16'((17'(job_q.out_row) + 17'd1) >> 1);
          rec_col_q <= 12'((17'(job_q.out_col) + 17'd1) >> 1);
        end
        default: begin
          rec_row_q <= fc ? '0 : job_q.out_row;
          rec_col_q <= fc ? '0 : job_q.out_col[11:0];
        end
      endcase
      row_odd_q <= (pool == POOL_3X3) && job_q.out_row[0];
      col_odd_q <= (pool == POOL_3X3) && job_q.out_col[0];
      unique case (pool)
        POOL_2X2: begin
          pw_pitch_q <= tile_w >> 1;
          pw_cols_q  <= job_q.cols >> 1;
          pw_rows_q  <= job_q.rows >> 1;
        end
        POOL_3X3: begin
          pw_pitch_q <= (job_q.cols - 8'(job_q.out_col[0]) + 8'd1) >> 1;
          pw_cols_q  <= (job_q.cols - 8'(job_q.out_col[0]) + 8'd1) >> 1;
          pw_rows_q  <= (job_q.rows - 8'(job_q.out_row[0]) + 8'd1) >> 1;
        end
        default: begin
          pw_pitch_q <= tile_w;
          pw_cols_q  <= job_q.cols;
          pw_rows_q  <= job_q.rows;
        end
      endcase
      empty_q <= !fc && (pool == POOL_2X2) && ((job_q.rows < 8'd2) || (job_q.cols < 8'd2));
    end
  end

  // CHANNEL LIMIT AND WORDS
  logic signed [  BASE_W:0] slice_left;
  logic        [CHAN_W-1:0] chan_limit;
  logic        [      15:0] pw_words;

  assign slice_left = $signed({1'b0, BASE_W'(out_c)}) - $signed({1'b0, slice_base_q});

  always_comb begin
    if (fc) begin
      chan_limit = CHAN_W'(out_c);
    end else if (slice_left <= 0) begin
      chan_limit = '0;
    end else if (slice_left >= $signed({1'b0, BASE_W'(slice_chans)})) begin
      chan_limit = CHAN_W'(slice_chans);
    end else begin
      chan_limit = CHAN_W'(slice_left);
    end
  end

  // Positions of a PW tile, or 2x2 windows, dealt to E groups by the remainder
  always_comb begin
    logic [8:0] rounded;
    unique case (groups_e)
      3'd2: rounded = (9'(pw_places_q) + 9'd1) >> 1;
      3'd3: rounded = 9'(((18'(pw_places_q) + 18'd2) * 18'd171) >> 9);
      3'd4: rounded = (9'(pw_places_q) + 9'd3) >> 2;
      default: rounded = 9'(pw_places_q);
    endcase
    pw_words = 16'(rounded);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      chan_limit_q <= '0;
      pw_words_q   <= '0;
    end else if (plan) begin
      chan_limit_q <= chan_limit;
      pw_words_q   <= pw_words;
    end
  end

  // LANE CHANNELS
  // A PW PE serves filters F i to F i + F - 1 of its group's slice, where i is its place in the
  // group. PEs past E G hold no filters. A DW PE p holds channels p + NUM_PE k of each group.
  logic [NUM_PE-1:0][6:0] member_q;  // PW: place of the PE in its group
  logic [NUM_PE-1:0]      used_q;  // PW: the PE holds filters

  assign lane_chan_step = pw ? CHAN_W'(LANES) : CHAN_W'(GROUP_CHANS);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      member_q <= '0;
      used_q   <= '0;
    end else if (setup) begin
      for (int p = 0; p < NUM_PE; p++) begin
        member_q[p] <= 7'(p);
        for (int e = 1; e < 4; e++) begin
          if ((3'(e) < groups_e) && (7'(p) >= 7'(e) * 7'(groups_g))) begin
            member_q[p] <= 7'(p) - 7'(e) * 7'(groups_g);
          end
        end
        used_q[p] <= (7'(p) < pe_groups);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_chan_first <= '0;
      lane_chan_end   <= '0;
    end else if (plan) begin
      for (int p = 0; p < NUM_PE; p++) begin
        logic [CHAN_W-1:0] first;
        logic [CHAN_W-1:0] last;
        first = CHAN_W'(member_q[p]) * CHAN_W'(filters);
        last  = CHAN_W'(member_q[p] + 7'd1) * CHAN_W'(filters);
        if (dw) begin
          lane_chan_first[p] <= CHAN_W'(p);
          lane_chan_end[p]   <= chan_limit;
        end else if (!pw) begin
          lane_chan_first[p] <= CHAN_W'(LANES * p);
          lane_chan_end[p]   <= chan_limit;
        end else begin
          lane_chan_first[p] <= first;
          if (!used_q[p]) begin
            lane_chan_end[p] <= '0;
          end else begin
            lane_chan_end[p] <= (last < chan_limit) ? last : chan_limit;
          end
        end
      end
    end
  end

  // STORAGE STRIP
  // A channel-major row gives a channel ceil(w / 8) words in each segment of w columns, so every
  // (channel, column) of a row has its own event slot.
  logic [7:0] band_cols;

  assign band_cols = 8'(band);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      body_first  <= '0;
      right_first <= '0;
      seg_chunks  <= '0;
    end else if (plan) begin
      logic [7:0] left;
      logic [7:0] body;
      if (out_cols_q >= {band_cols[6:0], 1'b0}) begin
        left = band_cols;
        body = out_cols_q - {band_cols[6:0], 1'b0};
      end else begin
        left = (band_cols < out_cols_q) ? band_cols : out_cols_q;
        body = '0;
      end
      body_first    <= left;
      right_first   <= left + body;
      seg_chunks[0] <= 5'((9'(left) + 9'd7) >> 3);
      seg_chunks[1] <= 5'((9'(body) + 9'd7) >> 3);
      seg_chunks[2] <= 5'((9'(out_cols_q - left - body) + 9'd7) >> 3);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seg_base_q  <= '0;
      seg_words_q <= '0;
      row_words_q <= '0;
    end else if (settle) begin
      for (int k = 0; k < 3; k++) begin
        seg_words_q[k] <= 16'(chan_limit_q * CHAN_W'(seg_chunks[k]));
      end
      seg_base_q[0] <= '0;
      seg_base_q[1] <= RING_W'(chan_limit_q * CHAN_W'(seg_chunks[0]));
      seg_base_q[2] <= RING_W'(chan_limit_q * (CHAN_W'(seg_chunks[0]) + CHAN_W'(seg_chunks[1])));
      row_words_q   <= RING_W'(chan_limit_q * (CHAN_W'(seg_chunks[0]) + CHAN_W'(seg_chunks[1])
                                               + CHAN_W'(seg_chunks[2])));
    end
  end

endmodule
