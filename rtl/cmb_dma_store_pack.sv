// Event packer of the store engine: turns ring words into row-major or channel-major event packets.
module cmb_dma_store_pack
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RING WORDS AND RECORDS
    input  logic        word_valid,
    output logic        word_ready,
    input  store_word_t word,
    input  logic        rec_valid,
    output logic        rec_ready,
    input  store_rec_t  rec,

    // PACKED WORDS
    output logic         chunk_valid,
    input  logic         chunk_ready,
    output store_chunk_t chunk,

    // FINISHED TILES
    output logic        tile_valid,
    input  logic        tile_ready,
    output store_tile_t tile
);

  localparam int BLOCK_W = EV_CHAN_W - $clog2(PKT_BLOCK);
  localparam int POS_W = $clog2(ITEM_EVENTS + 1);
  localparam int STARTS = 2 * ITEM_EVENTS;  // run starts, padded for the step's z index

  // Row-major packets are keyed by column and channel block, channel-major ones by channel and
  // block of 32 columns counted from the segment's first column. Both keys have 14 bits.
  typedef logic [EV_COL_W+BLOCK_W-1:0] pkt_key_t;

  function automatic pkt_key_t key_of(logic [EV_COL_W-1:0] col, logic [EV_CHAN_W-1:0] chan,
                                      logic chan_major, logic [6:0] first_col);
    logic [1:0] col_block;
    col_block = 2'((col - first_col) >> 5);
    if (chan_major) begin
      return {chan, col_block};
    end
    return {col, chan[EV_CHAN_W-1-:BLOCK_W]};
  endfunction

  function automatic logic [31:0] header_of(pkt_key_t key, logic chan_major, logic [6:0] first_col,
                                            logic [11:0] col_base);
    cmb_pkt_header_t header;
    header.reserved = '0;
    if (chan_major) begin
      header.chan = key[EV_CHAN_W+1:2];
      header.col  = col_base + 12'(first_col) + {5'd0, key[1:0], 5'd0};
    end else begin
      header.chan = {key[BLOCK_W-1:0], 5'd0};
      header.col  = col_base + 12'(key[EV_COL_W+BLOCK_W-1:BLOCK_W]);
    end
    return header;
  endfunction

  // Values of events first to last - 1, from byte 0.
  function automatic logic [ITEM_EVENTS-1:0][7:0] run_values(
      cmb_event_t [ITEM_EVENTS-1:0] ev, logic [POS_W-1:0] first, logic [POS_W-1:0] last);
    logic [ITEM_EVENTS-1:0][7:0] values;
    logic [        POS_W:0]      index;
    for (int k = 0; k < ITEM_EVENTS; k++) begin
      index     = (POS_W + 1)'(first) + (POS_W + 1)'(k);
      values[k] = (index < (POS_W + 1)'(last)) ? ev[index[POS_W-2:0]].value : '0;
    end
    return values;
  endfunction

  function automatic logic [31:0] run_mask(cmb_event_t [ITEM_EVENTS-1:0] ev, logic chan_major,
                                           logic [6:0] first_col, logic [POS_W-1:0] first,
                                           logic [POS_W-1:0] last);
    logic [31:0] mask;
    logic [ 4:0] position;
    mask = '0;
    for (int j = 0; j < ITEM_EVENTS; j++) begin
      position = chan_major ? 5'(ev[j].col - first_col) : ev[j].chan[4:0];
      if ((POS_W'(j) >= first) && (POS_W'(j) < last)) begin
        mask = mask | (32'd1 << position);
      end
    end
    return mask;
  endfunction

  // INPUT STAGE
  // Ring words are registered with their live events marked, ranked and keyed, so that the
  // compaction is a plain select from flops and the run stage starts from the keys.
  logic                                    in_valid_q;
  store_word_t                             in_word_q;
  logic       [ITEM_EVENTS-1:0]            in_live_q;
  logic       [ITEM_EVENTS-1:0][POS_W-1:0] in_rank_q;  // live events before each one
  logic       [      POS_W-1:0]            in_count_q;
  pkt_key_t   [ITEM_EVENTS-1:0]            in_keys_q;
  logic                                    in_advance;
  cmb_event_t [ITEM_EVENTS-1:0]            word_events;
  logic       [ITEM_EVENTS-1:0]            word_live;
  logic       [ITEM_EVENTS-1:0][POS_W-1:0] word_rank;
  logic       [      POS_W-1:0]            word_count;
  pkt_key_t   [ITEM_EVENTS-1:0]            word_keys;

  assign word_events = word.data;

  always_comb begin
    logic [POS_W-1:0] rank;
    rank = '0;
    for (int i = 0; i < ITEM_EVENTS; i++) begin
      word_live[i] = (word_events[i] != NULL_EVENT);
      word_rank[i] = rank;
      word_keys[i] = key_of(word_events[i].col, word_events[i].chan, word.tag.chan_major,
                            word.tag.first_col[6:0]);
      rank         = rank + POS_W'(word_live[i]);
    end
    word_count = rank;
  end

  assign word_ready = !in_valid_q || in_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_word_q  <= '0;
      in_live_q  <= '0;
      in_rank_q  <= '0;
      in_count_q <= '0;
      in_keys_q  <= '0;
    end else if (word_ready) begin
      in_valid_q <= word_valid;
      if (word_valid) begin
        in_word_q  <= word;
        in_live_q  <= word_live;
        in_rank_q  <= word_rank;
        in_count_q <= word_count;
        in_keys_q  <= word_keys;
      end
    end
  end

  // COMPACTION STAGE
  cmb_event_t [ITEM_EVENTS-1:0] in_events;
  cmb_event_t [ITEM_EVENTS-1:0] packed_events;
  pkt_key_t   [ITEM_EVENTS-1:0] packed_keys;

  logic                         comp_valid_q;
  cmb_event_t [ITEM_EVENTS-1:0] comp_events_q;
  pkt_key_t   [ITEM_EVENTS-1:0] comp_keys_q;
  logic       [      POS_W-1:0] comp_count_q;
  store_tag_t                   comp_tag_q;
  logic                         comp_advance;

  assign in_events = in_word_q.data;

  // Event i goes to the place of its rank, which is never above i.
  always_comb begin
    packed_events = '0;
    packed_keys   = '0;
    for (int j = 0; j < ITEM_EVENTS; j++) begin
      for (int i = j; i < ITEM_EVENTS; i++) begin
        if (in_live_q[i] && (in_rank_q[i] == POS_W'(j))) begin
          packed_events[j] = packed_events[j] | in_events[i];
          packed_keys[j]   = packed_keys[j] | in_keys_q[i];
        end
      end
    end
  end

  assign in_advance = in_valid_q && (!comp_valid_q || comp_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_valid_q  <= 1'b0;
      comp_events_q <= '0;
      comp_keys_q   <= '0;
      comp_count_q  <= '0;
      comp_tag_q    <= '0;
    end else if (!comp_valid_q || comp_advance) begin
      comp_valid_q <= in_valid_q;
      if (in_valid_q) begin
        comp_events_q <= packed_events;
        comp_keys_q   <= packed_keys;
        comp_count_q  <= in_count_q;
        comp_tag_q    <= in_word_q.tag;
      end
    end
  end

  // RUN STAGE
  // Run starts are found and ranked in one stage and placed in the next, so that the key compare
  // and the rank count are not followed by the select.
  pkt_key_t   [ITEM_EVENTS-1:0]            comp_keys;
  logic       [ITEM_EVENTS-1:0]            run_start;
  logic       [ITEM_EVENTS-1:0][POS_W-1:0] start_rank;  // run starts before each event
  logic       [      POS_W-1:0]            start_count;
  logic       [     STARTS-1:0][POS_W-1:0] start_at;  // position of the k-th run start

  logic                                    prev_valid_q;  // last event of the segment so far
  pkt_key_t                                prev_key_q;

  logic                                    mark_valid_q;
  cmb_event_t [ITEM_EVENTS-1:0]            mark_events_q;
  logic       [ITEM_EVENTS-1:0]            mark_start_q;
  logic       [ITEM_EVENTS-1:0][POS_W-1:0] mark_rank_q;
  logic       [      POS_W-1:0]            mark_starts_q;
  logic       [      POS_W-1:0]            mark_count_q;
  store_tag_t                              mark_tag_q;
  logic                                    mark_advance;

  logic                                    run_valid_q;
  cmb_event_t [ITEM_EVENTS-1:0]            run_events_q;
  logic       [     STARTS-1:0][POS_W-1:0] run_start_at_q;
  logic       [      POS_W-1:0]            run_starts_q;
  store_tag_t                              run_tag_q;
  logic                                    run_advance;

  assign comp_keys = comp_keys_q;

  always_comb begin
    logic [POS_W-1:0] rank;
    run_start[0] = !(prev_valid_q && (comp_keys[0] == prev_key_q)) && (comp_count_q != '0);
    for (int j = 1; j < ITEM_EVENTS; j++) begin
      run_start[j] = (comp_keys[j] != comp_keys[j-1]) && (POS_W'(j) < comp_count_q);
    end
    rank = '0;
    for (int j = 0; j < ITEM_EVENTS; j++) begin
      start_rank[j] = rank;
      rank          = rank + POS_W'(run_start[j]);
    end
    start_count = rank;
  end

  // The k-th run start is the event of rank k, which is never before event k.
  always_comb begin
    logic             found;
    logic [POS_W-1:0] place;
    start_at = {STARTS{mark_count_q}};
    for (int k = 0; k < ITEM_EVENTS; k++) begin
      found = 1'b0;
      place = '0;
      for (int j = k; j < ITEM_EVENTS; j++) begin
        if (mark_start_q[j] && (mark_rank_q[j] == POS_W'(k))) begin
          found = 1'b1;
          place = place | POS_W'(j);
        end
      end
      if (found) begin
        start_at[k] = place;
      end
    end
  end

  assign comp_advance = comp_valid_q && (!mark_valid_q || mark_advance);
  assign mark_advance = mark_valid_q && (!run_valid_q || run_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q   <= 1'b0;
      prev_key_q     <= '0;
      mark_valid_q   <= 1'b0;
      mark_events_q  <= '0;
      mark_start_q   <= '0;
      mark_rank_q    <= '0;
      mark_starts_q  <= '0;
      mark_count_q   <= '0;
      mark_tag_q     <= '0;
      run_valid_q    <= 1'b0;
      run_events_q   <= '0;
      run_start_at_q <= '0;
      run_starts_q   <= '0;
      run_tag_q      <= '0;
    end else begin
      if (comp_advance) begin
        if (comp_count_q != '0) begin
          prev_key_q   <= comp_keys[(POS_W-1)'(comp_count_q-POS_W'(1))];
          prev_valid_q <= !comp_tag_q.seg_last;
        end else if (comp_tag_q.seg_last) begin
          prev_valid_q <= 1'b0;
        end
      end
      if (!mark_valid_q || mark_advance) begin
        mark_valid_q <= comp_valid_q;
        if (comp_valid_q) begin
          mark_events_q <= comp_events_q;
          mark_start_q  <= run_start;
          mark_rank_q   <= start_rank;
          mark_starts_q <= start_count;
          mark_count_q  <= comp_count_q;
          mark_tag_q    <= comp_tag_q;
        end
      end
      if (!run_valid_q || run_advance) begin
        run_valid_q <= mark_valid_q;
        if (mark_valid_q) begin
          run_events_q   <= mark_events_q;
          run_start_at_q <= start_at;
          run_starts_q   <= mark_starts_q;
          run_tag_q      <= mark_tag_q;
        end
      end
    end
  end

  // PACKET STAGE
  // Each step closes at most two packets: the open one (with the runs that continue it) and one
  // run wholly inside the item. The run after them stays open.
  logic                                      acc_open_q;
  pkt_key_t                                  acc_key_q;
  logic         [           31:0]            acc_mask_q;
  logic         [           31:0][      7:0] acc_values_q;
  logic         [            5:0]            acc_count_q;
  logic         [      POS_W-2:0]            pair_q;  // pairs of runs already taken from the item
  logic         [            2:0][LEN_W-1:0] seg_len_q;

  logic         [      POS_W-1:0]            runs_left;
  logic         [      POS_W-1:0]            cont_len;
  logic         [      POS_W-1:0]            x_first;
  logic         [      POS_W-1:0]            y_first;
  logic         [      POS_W-1:0]            z_first;
  logic                                      final_word;
  logic                                      close_open;
  logic                                      close_x;
  logic                                      consume;
  logic                                      tile_end;
  logic                                      need_out;
  logic                                      step;

  logic         [ITEM_EVENTS-1:0][      7:0] cont_values;
  logic         [           31:0][      7:0] joined_values;
  logic         [           31:0]            joined_mask;
  logic         [            5:0]            joined_count;
  logic         [ITEM_EVENTS-1:0][      7:0] x_values;
  logic         [           31:0]            x_mask;
  logic         [      POS_W-1:0]            x_count;
  pkt_key_t                                  x_key;
  logic         [ITEM_EVENTS-1:0][      7:0] y_values;
  logic         [           31:0]            y_mask;
  logic         [      POS_W-1:0]            y_count;
  pkt_key_t                                  y_key;

  logic         [CHUNK_LEN_W-1:0]            len_open;
  logic         [CHUNK_LEN_W-1:0]            len_x;
  logic         [            9:0][     31:0] open_words;
  logic         [            7:0][     31:0] x_words;  // words 6 and 7 stay zero
  logic         [      LEN_W-1:0]            step_words;

  logic         [            2:0][LEN_W-1:0] seg_sum;
  logic                                      add_valid_q;  // words of the last step not yet summed
  store_seg_e                                add_seg_q;
  logic         [      LEN_W-1:0]            add_words_q;

  logic                                      raw_valid_q;  // closed packets before placement
  logic         [            9:0][     31:0] raw_open_q;
  logic         [            7:0][     31:0] raw_x_q;
  logic         [CHUNK_LEN_W-1:0]            raw_len_open_q;
  logic         [CHUNK_LEN_W-1:0]            raw_len_x_q;
  logic                                      raw_tile_end_q;
  logic                                      raw_job_end_q;
  logic                                      raw_advance;
  logic         [CHUNK_LEN_W-1:0]            x_index;
  store_chunk_t                              placed_chunk;
  logic                                      chunk_valid_q;
  store_chunk_t                              chunk_q;

  logic                                      done_valid_q;  // finished tile before its last sum
  store_tile_t                               done_tile_q;
  store_seg_e                                done_seg_q;
  logic         [      LEN_W-1:0]            done_words_q;
  logic                                      done_advance;
  store_tile_t                               tile_next;
  logic                                      tile_valid_q;
  store_tile_t                               tile_q;

  always_comb begin
    runs_left  = run_starts_q - {pair_q, 1'b0};
    cont_len   = (pair_q == '0) ? run_start_at_q[0] : '0;
    x_first    = run_start_at_q[{pair_q, 1'b0}];
    y_first    = run_start_at_q[{pair_q, 1'b1}];
    z_first    = run_start_at_q[{pair_q, 1'b0}+POS_W'(2)];
    final_word = run_tag_q.seg_last;

    close_open = acc_open_q && ((runs_left != '0) || final_word);
    close_x    = (runs_left >= POS_W'(2)) || ((runs_left == POS_W'(1)) && final_word);
    consume    = !((runs_left >= POS_W'(3)) || ((runs_left == POS_W'(2)) && final_word));
    tile_end   = consume && run_tag_q.rec_last;
  end

  // Run contents
  always_comb begin
    cont_values = run_values(run_events_q, '0, cont_len);
    joined_values = acc_values_q | (256'(cont_values) << {acc_count_q, 3'd0});
    joined_mask = acc_mask_q |
        run_mask(run_events_q, run_tag_q.chan_major, run_tag_q.first_col[6:0], '0, cont_len);
    joined_count = acc_count_q + 6'(cont_len);

    x_values = run_values(run_events_q, x_first, y_first);
    x_mask =
        run_mask(run_events_q, run_tag_q.chan_major, run_tag_q.first_col[6:0], x_first, y_first);
    x_count = y_first - x_first;
    x_key = key_of(
      run_events_q[x_first[POS_W-2:0]].col,
      run_events_q[x_first[POS_W-2:0]].chan,
      run_tag_q.chan_major,
      run_tag_q.first_col[6:0]
    );

    y_values = run_values(run_events_q, y_first, z_first);
    y_mask =
        run_mask(run_events_q, run_tag_q.chan_major, run_tag_q.first_col[6:0], y_first, z_first);
    y_count = z_first - y_first;
    y_key = key_of(
      run_events_q[y_first[POS_W-2:0]].col,
      run_events_q[y_first[POS_W-2:0]].chan,
      run_tag_q.chan_major,
      run_tag_q.first_col[6:0]
    );
  end

  // Chunk of packed words
  always_comb begin
    len_open = close_open ? CHUNK_LEN_W'(6'd2 + ((joined_count + 6'd3) >> 2)) : '0;
    len_x = close_x ? CHUNK_LEN_W'(POS_W'(2) + ((x_count + POS_W'(3)) >> 2)) : '0;

    open_words[0] =
        header_of(acc_key_q, run_tag_q.chan_major, run_tag_q.first_col[6:0], rec.col_base);
    open_words[1] = joined_mask;
    for (int i = 0; i < 8; i++) begin
      open_words[2+i] = joined_values[4*i+:4];
    end
    x_words    = '0;
    x_words[0] = header_of(x_key, run_tag_q.chan_major, run_tag_q.first_col[6:0], rec.col_base);
    x_words[1] = x_mask;
    for (int i = 0; i < ITEM_EVENTS / 4; i++) begin
      x_words[2+i] = x_values[4*i+:4];
    end

    step_words = LEN_W'(len_open) + LEN_W'(len_x);
  end

  assign need_out = close_open || close_x || tile_end;
  assign step     = run_valid_q && rec_valid && (!need_out || !raw_valid_q || raw_advance)
                    && (!tile_end || !done_valid_q || done_advance);
  assign run_advance = step && consume;

  // Open packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_open_q   <= 1'b0;
      acc_key_q    <= '0;
      acc_mask_q   <= '0;
      acc_values_q <= '0;
      acc_count_q  <= '0;
      pair_q       <= '0;
    end else if (step) begin
      pair_q <= consume ? '0 : pair_q + (POS_W - 1)'(1);
      if (runs_left == '0) begin
        acc_open_q   <= acc_open_q && !final_word;
        acc_mask_q   <= final_word ? '0 : joined_mask;
        acc_values_q <= final_word ? '0 : joined_values;
        acc_count_q  <= final_word ? '0 : joined_count;
      end else if ((runs_left == POS_W'(1)) && final_word) begin
        acc_open_q   <= 1'b0;
        acc_mask_q   <= '0;
        acc_values_q <= '0;
        acc_count_q  <= '0;
      end else if (runs_left == POS_W'(1)) begin
        acc_open_q   <= 1'b1;
        acc_key_q    <= x_key;
        acc_mask_q   <= x_mask;
        acc_values_q <= 256'(x_values);
        acc_count_q  <= 6'(x_count);
      end else begin
        acc_open_q   <= 1'b1;
        acc_key_q    <= y_key;
        acc_mask_q   <= y_mask;
        acc_values_q <= 256'(y_values);
        acc_count_q  <= 6'(y_count);
      end
    end
  end

  // Segment lengths
  // A step's words are added to its segment in the next cycle, so that the sum starts from
  // flops. seg_sum holds the lengths with that add done.
  always_comb begin
    seg_sum = seg_len_q;
    if (add_valid_q) begin
      unique case (add_seg_q)
        SEG_LEFT: seg_sum[SEG_LEFT] = seg_len_q[SEG_LEFT] + add_words_q;
        SEG_BODY: seg_sum[SEG_BODY] = seg_len_q[SEG_BODY] + add_words_q;
        default:  seg_sum[SEG_RIGHT] = seg_len_q[SEG_RIGHT] + add_words_q;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_len_q   <= '0;
      add_valid_q <= 1'b0;
      add_seg_q   <= SEG_LEFT;
      add_words_q <= '0;
    end else begin
      seg_len_q   <= (step && tile_end) ? '0 : seg_sum;
      add_valid_q <= step && !tile_end;
      if (step) begin
        add_seg_q   <= run_tag_q.seg;
        add_words_q <= step_words;
      end
    end
  end

  // The tile's last step is added on its way out.
  always_comb begin
    tile_next = done_tile_q;
    unique case (done_seg_q)
      SEG_LEFT: tile_next.left_words = done_tile_q.left_words + done_words_q;
      SEG_BODY: tile_next.body_words = done_tile_q.body_words + done_words_q;
      default:  tile_next.right_words = done_tile_q.right_words + done_words_q;
    endcase
  end

  assign rec_ready = step && tile_end;

  // FINISHED TILE
  // The finished tile leaves through a register, which keeps the segment sums off the pointer
  // stage's input queue.
  assign done_advance = done_valid_q && (!tile_valid_q || tile_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_tile_q  <= '0;
      done_seg_q   <= SEG_LEFT;
      done_words_q <= '0;
      tile_valid_q <= 1'b0;
      tile_q       <= '0;
    end else begin
      if (done_advance) begin
        done_valid_q <= 1'b0;
      end
      if (step && tile_end) begin
        done_valid_q            <= 1'b1;
        done_tile_q.slot        <= rec.slot;
        done_tile_q.layer_first <= rec.layer_first;
        done_tile_q.job_last    <= rec.job_last;
        done_tile_q.has_tile    <= rec.has_tile;
        done_tile_q.row         <= rec.row;
        done_tile_q.strip       <= rec.strip;
        done_tile_q.slice       <= rec.slice;
        done_tile_q.left_words  <= seg_sum[SEG_LEFT];
        done_tile_q.body_words  <= seg_sum[SEG_BODY];
        done_tile_q.right_words <= seg_sum[SEG_RIGHT];
        done_seg_q              <= run_tag_q.seg;
        done_words_q            <= step_words;
      end

      if (tile_valid_q && tile_ready) begin
        tile_valid_q <= 1'b0;
      end
      if (done_advance) begin
        tile_valid_q <= 1'b1;
        tile_q       <= tile_next;
      end
    end
  end

  assign tile_valid = tile_valid_q;
  assign tile       = tile_q;

  // PLACEMENT
  // Closed packets are placed into the chunk's words one cycle after they close.
  assign raw_advance = raw_valid_q && (!chunk_valid_q || chunk_ready);

  always_comb begin
    placed_chunk.words = '0;
    for (int k = 0; k < CHUNK_WORDS; k++) begin
      x_index = CHUNK_LEN_W'(k) - raw_len_open_q;
      if (CHUNK_LEN_W'(k) < raw_len_open_q) begin
        placed_chunk.words[k] = (k < 10) ? raw_open_q[k] : '0;
      end else if (x_index < raw_len_x_q) begin
        placed_chunk.words[k] = raw_x_q[x_index[2:0]];
      end
    end
    placed_chunk.len      = raw_len_open_q + raw_len_x_q;
    placed_chunk.tile_end = raw_tile_end_q;
    placed_chunk.job_end  = raw_job_end_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_q    <= 1'b0;
      raw_open_q     <= '0;
      raw_x_q        <= '0;
      raw_len_open_q <= '0;
      raw_len_x_q    <= '0;
      raw_tile_end_q <= 1'b0;
      raw_job_end_q  <= 1'b0;
      chunk_valid_q  <= 1'b0;
      chunk_q        <= '0;
    end else begin
      if (raw_advance) begin
        raw_valid_q <= 1'b0;
      end
      if (step && need_out) begin
        raw_valid_q    <= 1'b1;
        raw_open_q     <= open_words;
        raw_x_q        <= x_words;
        raw_len_open_q <= len_open;
        raw_len_x_q    <= len_x;
        raw_tile_end_q <= tile_end;
        raw_job_end_q  <= tile_end && rec.job_last;
      end

      if (chunk_valid_q && chunk_ready) begin
        chunk_valid_q <= 1'b0;
      end
      if (raw_advance) begin
        chunk_valid_q <= 1'b1;
        chunk_q       <= placed_chunk;
      end
    end
  end

  assign chunk_valid = chunk_valid_q;
  assign chunk       = chunk_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_pack;  // an empty word needs no flag of its own here
  assign unused_pack = ^{run_tag_q.empty, run_tag_q.first_col[7], comp_tag_q.first_col[7]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
