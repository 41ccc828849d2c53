// Job control and event sweeps of the dispatcher, one pass over the input buffer per filter group and kernel pass.
module cmb_dispatch_seq
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic               clk,
  input logic               rst_n,
  input logic               flush,
  // verilator lint_off UNUSEDSIGNAL
  // The descriptor and layer values serve every unit, and the sweeps read only a few fields.
  input cmb_pkg::cmb_desc_t desc,
  input cmb_pkg::cmb_geom_t geom,
  // verilator lint_on UNUSEDSIGNAL

  // JOBS
  input  logic                                            job_valid,
  output logic                                            job_ready,
  input  cmb_pkg::cmb_tile_job_t                          job,
  input  logic                                            job_finished,  // the job's tokens were queued
  input  logic                                            drained,       // no PW group holds an item
  output disp_job_t                                       job_info,
  output disp_pw_t                                        pw_info,
  output disp_fc_t                                        fc_info,
  output logic                   [GROUPS-1:0][NUM_PE-1:0] pw_members,    // PEs of each PW group
  output logic                                            dw_run,        // a DW job waits for a table slot
  output logic                                            dw_buffer_b,   // buffer B of the PE banks
  output logic                   [       7:0]             dw_slice,

  // FETCH
  output logic                           fetch_start,
  output logic [            WORDS_W-1:0] fetch_words,
  output logic [           SWEEPS_W-1:0] fetch_sweeps,
  output logic [cmb_pkg::EVT_BANK_W-1:0] fetch_bank,
  output logic [                    2:0] fetch_banks_log2,
  input  logic                           word_valid,
  input  logic [cmb_pkg::EVT_WORD_W-1:0] word_data,
  input  logic                           word_last,
  output logic                           word_pop,

  // EVENTS
  output logic                                  ev_valid,
  input  logic                                  ev_ready,
  output disp_event_t                           ev,
  output logic        [cmb_pkg::EVT_WORD_W-1:0] ev_word,     // the whole word, for PW
  output logic                                  stall_input
);

  import cmb_pkg::*;

  localparam int GROUP_FILTERS = NUM_PE * LANES;
  localparam int SLICE_CH = NUM_PE * CH_PER_PE;
  localparam logic signed [COORD_W-1:0] KERNEL_STEP = COORD_W'(3);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_DRAIN,  // a new layer waits for the PW groups of the last one
    PH_SETUP,  // job values
    PH_START,  // first sweep and fetch
    PH_RUN
  } phase_e;

  phase_e        phase_q;
  cmb_tile_job_t job_q;
  logic          accept;

  // JOB ACCEPT
  assign job_ready = rst_n && !flush && (phase_q == PH_IDLE);
  assign accept    = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_q <= PH_IDLE;
    end else begin
      unique case (phase_q)
        PH_IDLE:  if (accept) phase_q <= job.first_of_layer ? PH_DRAIN : PH_SETUP;
        PH_DRAIN: if (drained) phase_q <= PH_SETUP;
        PH_SETUP: phase_q <= PH_START;
        PH_START: phase_q <= PH_RUN;
        PH_RUN:   if (job_finished) phase_q <= PH_IDLE;
        default:  phase_q <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= job;
    end
  end

  // The layer start is read from the offered job.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_first;
  assign unused_first = job_q.first_of_layer;
  // verilator lint_on UNUSEDSIGNAL

  // JOB VALUES
  // The descriptor and geometry are read only from set-up until the job leaves the sequence, and
  // the engines behind it take copies. The next descriptor arrives after the layer's last fire.
  logic        [             2:0] ksize;
  logic signed [     COORD_W-1:0] frame_row;
  logic signed [     COORD_W-1:0] frame_col;
  logic        [     COORD_W-1:0] first_row_scaled;
  logic        [     COORD_W-1:0] first_col_scaled;
  logic        [             8:0] rows_with_spill;
  logic        [    SWEEPS_W-1:0] slice_sweeps;
  logic        [     COORD_W-1:0] slice_first_filter;
  logic                           conv_mode;
  logic                           pw_mode;
  logic                           int4;

  logic signed [     COORD_W-1:0] row_origin_q;  // row base of the first pass
  logic signed [     COORD_W-1:0] col_origin_q;
  logic        [     WORDS_W-1:0] words_q;
  logic        [             2:0] last_slot_q;
  logic        [    SWEEPS_W-1:0] sweeps_q;
  logic        [    SWEEPS_W-1:0] slice_sweeps_q;
  logic signed [     COORD_W-1:0] slice_filters_q;  // filters from the slice's first on
  logic        [      WGT_AW-1:0] step_q;  // weight words per channel sweep
  logic        [      WGT_AW-1:0] block_offset_q;  // weight words of the channels below the block
  logic                           blocked;
  logic        [SLICE_MACS_W-1:0] slice_ch_q;  // PW: G F

  // Tile rows or columns that exist: min(size, extent - first), within 0 to LOCAL_LIMIT.
  function automatic logic [LIMIT_W-1:0] local_limit(logic [8:0] size, logic [15:0] extent, logic [15:0] first);
    logic signed [17:0] avail;
    logic        [ 8:0] bound;
    avail = $signed({2'b00, extent}) - $signed({2'b00, first});
    if (avail <= 18'sd0) begin
      bound = '0;
    end else if (avail < $signed({9'd0, size})) begin
      bound = avail[8:0];
    end else begin
      bound = size;
    end
    return (bound > 9'(LOCAL_LIMIT)) ? LIMIT_W'(LOCAL_LIMIT) : bound[LIMIT_W-1:0];
  endfunction

  assign ksize              = desc.ctrl.ksize;
  assign frame_row          = COORD_W'($signed(job_q.frame_row));
  assign frame_col          = COORD_W'($signed(job_q.frame_col));
  assign first_row_scaled   = desc.ctrl.stride2 ? COORD_W'({job_q.out_row, 1'b0}) : COORD_W'(job_q.out_row);
  assign first_col_scaled   = desc.ctrl.stride2 ? COORD_W'({job_q.out_col, 1'b0}) : COORD_W'(job_q.out_col);
  assign rows_with_spill    = {1'b0, job_q.rows} + (job_q.spill ? 9'(ksize - 3'd1) : 9'd0);
  assign conv_mode          = (desc.ctrl.mode == MODE_CONV);
  assign pw_mode            = (desc.ctrl.mode == MODE_PW);
  assign int4               = desc.ctrl.int4 && (conv_mode || pw_mode);
  assign slice_sweeps       = conv_mode ? SWEEPS_W'(job_q.slice * (geom.groups * geom.passes)) : SWEEPS_W'(job_q.slice);
  assign slice_first_filter = COORD_W'(job_q.slice * SLICE_CH);
  assign blocked            = (job_q.block_channels != '0);

  always_ff @(posedge clk) begin
    if (phase_q == PH_SETUP) begin
      row_origin_q    <= frame_row + COORD_W'(desc.ctrl.pad) - first_row_scaled;
      col_origin_q    <= frame_col + COORD_W'(desc.ctrl.pad) - first_col_scaled;
      words_q         <= WORDS_W'(({1'b0, job_q.events} + 17'd7) >> 3);
      last_slot_q     <= job_q.events[2:0] - 3'd1;
      sweeps_q        <= conv_mode ? SWEEPS_W'(job_q.groups * geom.passes) : SWEEPS_W'(1);
      slice_sweeps_q  <= slice_sweeps;
      slice_filters_q <= COORD_W'(desc.out_c) - slice_first_filter;
      // A block holds its channels in the order of the whole image, counted from its first.
      if (blocked) begin
        step_q         <= int4 ? WGT_AW'(job_q.block_channels >> 1) : WGT_AW'(job_q.block_channels);
        block_offset_q <= int4 ? WGT_AW'(job_q.block_first >> 1) : WGT_AW'(job_q.block_first);
      end else begin
        step_q         <= int4 ? WGT_AW'((desc.in_c + 16'd1) >> 1) : desc.in_c[WGT_AW-1:0];
        block_offset_q <= '0;
      end
      slice_ch_q      <= SLICE_MACS_W'(desc.groups_g * desc.pe_filters);
    end
  end

  // The mode steers the issue ports, so it leaves reset as CONV.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_info.mode <= MODE_CONV;
    end else if (phase_q == PH_SETUP) begin
      job_info.mode        <= desc.ctrl.mode;
      job_info.int4        <= int4;
      job_info.half        <= job_q.half;
      job_info.stride2     <= desc.ctrl.stride2;
      job_info.weight_sub  <= job_q.wsub;
      job_info.unit_open   <= job_q.unit_open;
      job_info.blocked     <= blocked;
      job_info.block_first <= job_q.block_first;
      job_info.block_end   <= {1'b0, job_q.block_first} + {1'b0, job_q.block_channels};
      job_info.rows        <= job_q.rows;
      job_info.tile_h      <= desc.tile_h[LOCAL_W-1:0];
      job_info.tile_w3     <= geom.tile_w3[ACC_AW-1:0];
      job_info.row_limit   <= local_limit(rows_with_spill, desc.out_h, job_q.out_row);
      job_info.col_limit   <= local_limit({1'b0, job_q.cols}, desc.out_w, job_q.out_col);
    end
  end

  // PW AND FC VALUES
  logic                      pool2;
  logic                      pool3;
  logic        [        2:0] group_count;
  logic signed [COORD_W-1:0] slice_left;  // filters of the slice and above
  logic signed [COORD_W-1:0] slice_first_q;  // first filter of the slice
  logic        [       15:0] out_c_q;

  // Origins far outside the frame are cut to values that still miss every event.
  function automatic logic signed [NEAR_W-1:0] saturate(logic signed [COORD_W-1:0] value);
    if (value > COORD_W'((1 << (NEAR_W - 1)) - 1)) begin
      return NEAR_W'((1 << (NEAR_W - 1)) - 1);
    end else if (value < -COORD_W'(1 << (NEAR_W - 1))) begin
      return NEAR_W'(-(1 << (NEAR_W - 1)));
    end
    return value[NEAR_W-1:0];
  endfunction

  assign pool2       = (desc.ctrl.pool == POOL_2X2);
  assign pool3       = (desc.ctrl.pool == POOL_3X3);
  assign group_count = (desc.groups_e == '0) ? 3'd1 : desc.groups_e;
  assign slice_left  = COORD_W'(out_c_q) - slice_first_q;

  // The PW pipeline keeps copies of these values, so they leave reset defined.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pw_info <= '0;
    end else begin
      if (phase_q == PH_SETUP) begin
        pw_info.pool2     <= pool2;
        pw_info.pitch     <= pool2 ? PITCH_W'(desc.tile_w >> 1) : PITCH_W'(desc.tile_w + 8'(pool3));
        pw_info.groups    <= group_count;
        pw_info.mults     <= 4'((desc.pe_filters + 6'd3) >> 2);
        pw_info.group_pes <= desc.groups_g;
        out_c_q           <= desc.out_c;
        fc_info.in_w      <= desc.in_w[7:0];
        fc_info.in_c      <= desc.in_c[12:0];
        fc_info.inputs    <= desc.fc_inputs;
        fc_info.ptr_base  <= desc.fc_ptr_base;
      end
      // The product count follows the slice's first filter by a cycle, still well ahead of the
      // first word.
      if (phase_q == PH_START) begin
        pw_info.row_origin <= saturate(row_origin_q);
        pw_info.col_origin <= saturate(col_origin_q);
        slice_first_q      <= COORD_W'(job_q.slice * slice_ch_q);
      end
      if (phase_q == PH_RUN) begin
        if (slice_left <= 0) begin
          pw_info.macs <= '0;
        end else if (slice_left >= COORD_W'(slice_ch_q)) begin
          pw_info.macs <= slice_ch_q;
        end else begin
          pw_info.macs <= slice_left[SLICE_MACS_W-1:0];
        end
      end
    end
  end

  // Group k holds PEs k G to k G + G - 1.
  for (genvar k = 0; k < GROUPS; k++) begin : g_members
    logic [6:0] first_pe;
    assign first_pe = 7'(k * desc.groups_g);
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pw_members[k] <= '0;
      end else if (phase_q == PH_SETUP) begin
        for (int p = 0; p < NUM_PE; p++) begin
          pw_members[k][p] <= pw_mode && (3'(k) < group_count) && ((8'(p) - 8'(first_pe)) < 8'(desc.groups_g));
        end
      end
    end
  end

  // DW jobs go to the per-PE streams and leave the shared fetch and sweeps idle.
  logic dw_mode;

  assign dw_mode          = (job_info.mode == MODE_DW);
  assign dw_run           = (phase_q == PH_RUN) && dw_mode;
  assign dw_buffer_b      = job_q.buf_bank[0];
  assign dw_slice         = job_q.slice;
  assign fetch_start      = (phase_q == PH_START) && !dw_mode;
  assign fetch_words      = words_q;
  assign fetch_sweeps     = sweeps_q;
  assign fetch_bank       = job_q.buf_bank;
  assign fetch_banks_log2 = job_q.buf_banks_log2;

  // SWEEPS
  logic                      running;
  logic                      want_event;
  logic                      take;
  logic                      skip;
  logic                      word_end;
  logic                      sweep_end;
  logic                      last_pass;
  logic                      last_sweep;
  logic        [ WGT_AW-1:0] waddr_start;

  logic        [        2:0] slot;
  logic        [        3:0] group_q;
  logic        [        3:0] pass_q;
  logic        [        1:0] px_q;
  logic                      token_due_q;  // every event of the job has left
  logic                      token_sent_q;
  logic signed [COORD_W-1:0] row_base_q;
  logic signed [COORD_W-1:0] col_base_q;
  logic        [        3:0] ky_left_q;  // K - 3 py
  logic        [        3:0] kx_left_q;
  logic        [ ACC_AW-1:0] group_offset_q;
  logic signed [COORD_W-1:0] filters_left_q;
  logic        [ WGT_AW-1:0] waddr_q;

  // SLOTS OF THE WORD
  // CONV and FC issue the events of a word one per cycle, lowest slot first. Under streamed
  // weights the slots of other blocks' channels are passed over, and a word without any is
  // popped in one cycle without an event, because every block reads the whole tile.
  localparam int SLOTS = EVT_PER_WORD;

  logic                 pw_words;
  logic [    SLOTS-1:0] slot_live;
  logic [    SLOTS-1:0] slot_left;
  logic [    SLOTS-1:0] slot_pick;
  logic [    SLOTS-1:0] slot_done_q;  // slots of the word already issued
  logic                 word_empty;
  logic [    SLOTS-1:0] tail_mask;  // slots that hold an event of the tile

  assign tail_mask = word_last ? (SLOTS'(2) << last_slot_q) - SLOTS'(1) : '1;

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    // Only the channel is read here.
    // verilator lint_off UNUSEDSIGNAL
    cmb_event_t evt;
    // verilator lint_on UNUSEDSIGNAL
    logic       in_block;

    assign evt          = cmb_event_t'(word_data[32*i+:32]);
    assign in_block     = !job_info.blocked || ((evt.chan >= job_info.block_first)
                                                && ({1'b0, evt.chan} < job_info.block_end));
    assign slot_live[i] = tail_mask[i] && in_block;
  end

  always_comb begin
    slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_pick[i]) slot = 3'(i);
    end
  end

  assign pw_words   = (job_info.mode == MODE_PW);
  assign slot_left  = slot_live & ~slot_done_q;
  assign slot_pick  = slot_left & (~slot_left + SLOTS'(1));
  assign word_empty = (slot_left == '0);

  assign running     = (phase_q == PH_RUN) && !dw_mode;
  assign want_event  = running && !token_due_q && !token_sent_q;
  assign ev_valid    = (want_event && word_valid && (pw_words || !word_empty)) || (running && token_due_q);
  assign take        = ev_valid && ev_ready;
  assign skip        = want_event && word_valid && !pw_words && word_empty;
  assign word_end    = pw_words || ((slot_left & ~slot_pick) == '0);
  assign word_pop    = (take && !token_due_q && word_end) || skip;
  assign sweep_end   = word_pop && word_last;
  assign last_pass   = (pass_q == (geom.passes - 4'd1));
  assign last_sweep  = last_pass && (group_q == (job_q.groups - 4'd1));
  assign waddr_start = desc.weight_base + WGT_AW'(slice_sweeps_q * step_q) - block_offset_q;
  assign stall_input = want_event && !word_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_done_q  <= '0;
      group_q      <= '0;
      pass_q       <= '0;
      px_q         <= '0;
      token_due_q  <= 1'b0;
      token_sent_q <= 1'b0;
    end else if (phase_q == PH_START) begin
      slot_done_q  <= '0;
      group_q      <= '0;
      pass_q       <= '0;
      px_q         <= '0;
      token_due_q  <= (words_q == '0) || (sweeps_q == '0);
      token_sent_q <= 1'b0;
    end else if (take && token_due_q) begin
      token_due_q  <= 1'b0;
      token_sent_q <= 1'b1;
    end else if (take || skip) begin
      slot_done_q <= word_pop ? '0 : (slot_done_q | slot_pick);
      if (sweep_end && last_sweep) begin
        token_due_q <= 1'b1;
      end else if (sweep_end && last_pass) begin
        group_q <= group_q + 4'd1;
        pass_q  <= '0;
        px_q    <= '0;
      end else if (sweep_end) begin
        pass_q <= pass_q + 4'd1;
        px_q   <= (px_q == (geom.passes_x - 2'd1)) ? 2'd0 : px_q + 2'd1;
      end
    end
  end

  // Sweep values follow the counters above and are loaded before the first event.
  always_ff @(posedge clk) begin
    if (phase_q == PH_START) begin
      row_base_q     <= row_origin_q;
      col_base_q     <= col_origin_q;
      ky_left_q      <= {1'b0, ksize};
      kx_left_q      <= {1'b0, ksize};
      group_offset_q <= '0;
      filters_left_q <= slice_filters_q;
      waddr_q        <= waddr_start;
    end else if ((take || skip) && !token_due_q && sweep_end && !last_sweep) begin
      waddr_q <= waddr_q + step_q;
      if (last_pass) begin
        row_base_q     <= row_origin_q;
        col_base_q     <= col_origin_q;
        ky_left_q      <= {1'b0, ksize};
        kx_left_q      <= {1'b0, ksize};
        group_offset_q <= group_offset_q + geom.group_words;
        filters_left_q <= filters_left_q - COORD_W'(GROUP_FILTERS);
      end else if (px_q == (geom.passes_x - 2'd1)) begin
        row_base_q <= row_base_q - KERNEL_STEP;
        ky_left_q  <= ky_left_q - 4'd3;
        col_base_q <= col_origin_q;
        kx_left_q  <= {1'b0, ksize};
      end else begin
        col_base_q <= col_base_q - KERNEL_STEP;
        kx_left_q  <= kx_left_q - 4'd3;
      end
    end
  end

  // EVENT OUT
  logic [FILTER_W-1:0] filters;

  always_comb begin
    if (filters_left_q <= 0) begin
      filters = '0;
    end else if (filters_left_q >= COORD_W'(GROUP_FILTERS)) begin
      filters = FILTER_W'(GROUP_FILTERS);
    end else begin
      filters = filters_left_q[FILTER_W-1:0];
    end
  end

  assign ev.token        = token_due_q;
  assign ev.evt          = cmb_event_t'(word_data[32*slot+:32]);
  assign ev.row_base     = row_base_q;
  assign ev.col_base     = col_base_q;
  assign ev.group_offset = group_offset_q;
  assign ev.filters      = filters;
  assign ev.waddr_base   = waddr_q;
  assign ev_word         = word_data;

  for (genvar i = 0; i < 3; i++) begin : g_kmask
    assign ev.row_kmask[i] = (ky_left_q > 4'(i));
    assign ev.col_kmask[i] = (kx_left_q > 4'(i));
  end

endmodule
