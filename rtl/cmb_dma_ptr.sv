// Tile pointer table reader: fetches entries a chunk at a time and hands out segments in load order.
module cmb_dma_ptr
  import cmb_pkg::*;
  import cmb_dma_ptr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic         start,
    input  cmb_dma_job_t job,
    input  logic         read_ahead,  // with start: read a whole chunk from the job's first row
    input  logic         ring,        // with start: read the chunk after the job's, or the next strip's first
    input  logic         forget,      // a command was fetched with no job in flight: drop the entries
    output logic         busy,

    // READS
    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [AXI_AW-1:0] ar_addr,
    output logic [       7:0] ar_len,
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [AXI_DW-1:0] beat_data,

    // SEGMENTS IN LOAD ORDER
    output logic              seg_valid,
    input  logic              seg_ready,
    output logic [AXI_AW-1:2] seg_addr,   // 4-byte word address
    output logic [      32:0] seg_words,  // never zero
    output logic [      15:0] seg_row,    // absolute input row
    output logic              seg_end     // no segment follows
);

  localparam int KEY_W = ENTRY_W + STRIP_W + NSTRIP_W + 2;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SPAN,
    S_BASE,
    S_SIZE,
    S_BLOCKS,
    S_PRODUCT,
    S_ENTRY,
    S_PLAN,
    S_AHEAD,
    S_NEXT,
    S_RUN
  } state_e;

  // What a half holds, or is receiving.
  typedef struct packed {
    logic [KEY_W-1:0]   key;    // table, blocks and band roles
    logic [ENTRY_W-1:0] entry;  // entry of the chunk's first row in block 0
    logic [15:0]        row;
    logic [5:0]         count;  // rows
  } kept_t;

  state_e                            state_q;
  // verilator lint_off UNUSEDSIGNAL
  cmb_dma_job_t                      job_q;  // the reader uses the table fields only
  // verilator lint_on UNUSEDSIGNAL

  // JOB GEOMETRY
  logic         [         3:0]       job_step;
  logic                              use_left;
  logic                              use_right;
  logic         [ STRIP_W-1:0]       strip_lo;
  logic         [        15:0]       row_hi;
  logic         [        15:0]       nrows_q;
  logic         [NSTRIP_W-1:0]       nstrip;
  logic         [        23:0]       slice_rows_q;  // entries between strips
  logic         [        23:0]       first_block_q;
  logic         [   BLK_W-1:0]       nblock;
  logic         [ ENTRY_W-1:0]       base_q;  // beat of the first strip, slice and row
  logic         [         3:0][27:0] nibble_product_q;  // first block times each nibble of the rows
  logic         [        31:0]       base_low_q;  // first block times the low byte of the rows
  logic         [        31:0]       base_high_q;  // first block times the high byte of the rows
  logic         [        15:0]       rows_q;  // copy of the job's rows for the entry product
  logic                              grouped_q;  // more blocks than half the buffer
  logic         [         2:0]       chunk_log2_q;  // rows per chunk, log2
  logic         [         5:0]       chunk_rows;
  logic         [         2:0]       chunk_log2;
  logic                              nothing;

  // ENTRIES READ AHEAD
  logic                              ahead_wanted_q;  // the job reads a whole chunk on a miss
  logic                              ring_q;  // the job reads the chunk after its own
  logic         [         5:0]       ahead_rows_q;  // rows of the table from the job's first on
  logic         [KEY_W-1:0]          job_key;
  logic                              single;
  logic         [         1:0]       kept_q;
  kept_t        [         1:0]       kept_at_q;
  logic         [         1:0]       match_q;  // the half holds the job's blocks
  logic         [         1:0]       linked_q;  // the other half holds the chunk after this one
  logic         [         1:0][ENTRY_W-1:0] offset_q;  // job's first entry from the half's first
  logic         [         1:0][15:0] after_row_q;
  logic         [         1:0][ENTRY_W-1:0] after_entry_q;
  logic         [         5:0]       own_count_q;  // rows the job reads on a miss
  logic         [        15:0]       own_after_row_q;
  logic         [ ENTRY_W-1:0]       own_after_entry_q;
  logic         [         1:0]       starts_in;
  logic                              front;
  logic         [         5:0]       front_offset;
  logic                              fits;
  logic                              spans;
  logic                              hit;
  logic                              quiet;
  logic                              decide;
  logic                              forget_q;  // forget seen while a job was still being planned or run
  logic                              drop_all;
  logic                              hit_q;
  logic                              front_q;
  logic                              spans_q;  // the job runs on into the half after its first
  logic                              stream_q;  // the job's chunks stream through both halves

  // NEXT STRIP
  // Its blocks follow from the job's with a few small steps, registered one after another. They
  // settle before the job's plan is made.
  logic         [ STRIP_W-1:0]       next_first;
  logic                              next_exists_q;
  logic                              next_left;
  logic                              next_right;
  logic         [ STRIP_W-1:0]       next_lo;
  logic         [NSTRIP_W-1:0]       next_nstrip;
  logic         [         4:0]       next_delta_q;  // strips from the job's first block
  logic         [   BLK_W-1:0]       next_nblock;
  logic         [ ENTRY_W-1:0]       next_skip_q;
  logic         [         2:0]       next_log2_q;
  logic         [         5:0]       next_count_q;
  logic         [ ENTRY_W-1:0]       next_entry_q;
  logic                              next_ok;

  // CHUNK AFTER THE FRONT
  logic         [        15:0]       want_row;
  logic         [ ENTRY_W-1:0]       want_entry;
  logic         [        15:0]       want_left;
  logic                              want_same;
  kept_t                             want;
  fill_t                             want_fill;
  logic                              want_ok;
  logic                              want_held;
  logic                              back;

  // PRODUCER
  logic                              prod_active;
  logic                              queued;
  logic                              prod_half;
  logic                              prod_fire;
  logic         [         5:0]       prod_count;
  logic                              own_fill;
  logic                              run_valid;
  logic                              run_ready;
  logic         [ ENTRY_W-1:0]       run_beat;
  record_t                           rec_in;
  logic                              rec_in_ready;

  // RECEIVER
  logic         [         1:0]       landed;

  // HALVES
  logic         [         1:0]       claimed_q;
  logic         [         1:0]       filled_q;
  logic         [         1:0]       drop_q;  // released once no chunk is in flight into it
  logic         [         1:0]       in_flight;
  logic         [         1:0]       release_half;
  logic         [         1:0]       drop_half;

  // CONSUMER
  logic                              cons_active_q;
  logic                              cons_half_q;
  logic         [        15:0]       cons_row_q;
  logic         [         4:0]       cons_row_off_q;
  logic         [         5:0]       cons_wrap_q;  // rows of the half before the next
  logic         [NSTRIP_W-1:0]       cons_strip_q;
  logic         [         7:0]       cons_slice_q;
  logic         [   BLK_W-1:0]       cons_index_q;  // strip * slices + slice
  logic         [         4:0]       cons_k_q;
  logic                              cons_last_strip;
  logic                              cons_last_slice;
  logic                              cons_last_row;
  logic                              cons_chunk_end;
  logic                              cons_fire;
  logic         [         5:0]       read_addr;
  segment_t                          read_seg;
  logic                              cons_done_q;
  logic                              out_valid_q;
  segment_t                          out_seg_q;
  logic         [        15:0]       out_row_q;

  // JOB SETUP
  assign row_hi     = (job_q.row_last < job_q.rows) ? job_q.row_last : job_q.rows - 1'b1;
  assign nothing    = (nrows_q == '0) || (nblock == '0);
  assign chunk_log2 = rows_log2(nblock);
  assign chunk_rows = 6'd1 << chunk_log2_q;
  assign job_step   = {state_q == S_BLOCKS, state_q == S_SIZE, state_q == S_BASE, state_q == S_SPAN};

  cmb_dma_ptr_span u_job_span (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .step       (job_step),
      .strip_first(STRIP_W'(job_q.strip_first)),
      .strip_join (job_q.strip_join),
      .strips     (job_q.strips),
      .slices     (job_q.slices),
      .left_band  (job_q.left_band),
      .right_band (job_q.right_band),
      .use_left   (use_left),
      .use_right  (use_right),
      .strip_lo   (strip_lo),
      .nstrip     (nstrip),
      .nblock     (nblock)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q           <= S_IDLE;
      job_q             <= '0;
      nrows_q           <= '0;
      slice_rows_q      <= '0;
      first_block_q     <= '0;
      base_q            <= '0;
      nibble_product_q  <= '0;
      base_low_q        <= '0;
      base_high_q       <= '0;
      rows_q            <= '0;
      grouped_q         <= 1'b0;
      chunk_log2_q      <= '0;
      ahead_wanted_q    <= 1'b0;
      ring_q            <= 1'b0;
      ahead_rows_q      <= '0;
      own_count_q       <= '0;
      own_after_row_q   <= '0;
      own_after_entry_q <= '0;
      hit_q             <= 1'b0;
      front_q           <= 1'b0;
      spans_q           <= 1'b0;
      stream_q          <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q        <= S_SPAN;
            job_q          <= job;
            ahead_wanted_q <= read_ahead;
            ring_q         <= ring;
          end
        end
        S_SPAN: begin
          state_q      <= S_BASE;
          nrows_q      <= ((job_q.rows == '0) || (job_q.row_first > row_hi)) ? '0
                          : row_hi - job_q.row_first + 1'b1;
          slice_rows_q <= 24'(job_q.slices) * 24'(job_q.rows);
          rows_q <= job_q.rows;
          ahead_rows_q <= (job_q.row_first >= job_q.rows) ? '0
                          : ((job_q.rows - job_q.row_first > 16'(HALF)) ? 6'(HALF)
                             : 6'(job_q.rows - job_q.row_first));
        end
        S_BASE: begin
          state_q <= S_SIZE;
        end
        S_SIZE: begin
          state_q       <= S_BLOCKS;
          first_block_q <= 24'(strip_lo) * 24'(job_q.slices);
        end
        // The entry product is taken a nibble of rows at a time from a copy of the rows that
        // has no other load, and its parts are summed over the next two states. The table
        // address is added there too, so that every run address is a plain register.
        S_BLOCKS: begin
          state_q <= S_PRODUCT;
          for (int k = 0; k < 4; k++) begin
            nibble_product_q[k] <= 28'(first_block_q) * 28'(rows_q[4*k+:4]);
          end
        end
        S_PRODUCT: begin
          state_q     <= S_ENTRY;
          base_low_q  <= 32'(nibble_product_q[0]) + (32'(nibble_product_q[1]) << 4);
          base_high_q <= 32'(nibble_product_q[2]) + (32'(nibble_product_q[3]) << 4);
        end
        S_ENTRY: begin
          state_q <= S_PLAN;
          base_q  <= ENTRY_W'(base_low_q) + (ENTRY_W'(base_high_q) << 8) + ENTRY_W'(job_q.row_first)
                     + job_q.addr[AXI_AW-1:4] + 1'b1;
        end
        S_PLAN: begin
          state_q      <= S_AHEAD;
          grouped_q    <= (nblock > BLK_W'(HALF));
          chunk_log2_q <= chunk_log2;
          own_count_q  <= !ahead_wanted_q ? 6'(nrows_q)
                          : ((ahead_rows_q < (6'd1 << chunk_log2)) ? ahead_rows_q : (6'd1 << chunk_log2));
        end
        // A miss drops both halves, so it waits until no chunk is in flight into either.
        S_AHEAD: begin
          if (decide) begin
            state_q           <= S_NEXT;
            hit_q             <= hit;
            front_q           <= hit && front;
            spans_q           <= hit && !fits;
            stream_q          <= !hit && !single;
            own_after_row_q   <= job_q.row_first + 16'(own_count_q);
            own_after_entry_q <= base_q + ENTRY_W'(own_count_q);
          end
        end
        S_NEXT: begin
          state_q <= S_RUN;
        end
        S_RUN: begin
          if (!prod_active && !queued && !cons_active_q && !cons_done_q && !out_valid_q) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = (state_q != S_IDLE);

  // ENTRIES READ AHEAD
  // A job whose rows fit one chunk takes its entries from the halves when they hold them, from
  // one half or running on into the other. On a miss it reads its own rows into half 0. Under
  // ring the other half then receives the chunk after the one the job starts in, or the first
  // chunk of the next strip when the table has no rows left, so that the next tile, and the first
  // tile of the next strip, find their entries. The table does not change while jobs follow each
  // other. It may change before a later command, whose slot is always fetched first, so the entries
  // are dropped when a command is fetched while no job is in flight, and on every miss.
  assign single  = !grouped_q && !nothing && (nrows_q <= 16'(chunk_rows));
  assign job_key = {job_q.addr[AXI_AW-1:4], strip_lo, nstrip, use_left, use_right};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      match_q       <= '0;
      linked_q      <= '0;
      offset_q      <= '0;
      after_row_q   <= '0;
      after_entry_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        match_q[h]       <= kept_q[h] && (kept_at_q[h].key == job_key);
        linked_q[h]      <= kept_q[1-h] && (kept_at_q[1-h].key == kept_at_q[h].key)
                            && (kept_at_q[1-h].entry == kept_at_q[h].entry + ENTRY_W'(kept_at_q[h].count));
        offset_q[h]      <= base_q - kept_at_q[h].entry;
        after_row_q[h]   <= kept_at_q[h].row + 16'(kept_at_q[h].count);
        after_entry_q[h] <= kept_at_q[h].entry + ENTRY_W'(kept_at_q[h].count);
      end
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      starts_in[h] = match_q[h] && (offset_q[h] < ENTRY_W'(kept_at_q[h].count));
    end
  end

  assign front        = !starts_in[0];
  assign front_offset = 6'(offset_q[front]);
  assign fits       = (7'(front_offset) + 7'(nrows_q[5:0]) <= 7'(kept_at_q[front].count));
  assign spans        = linked_q[front] && (7'(front_offset) + 7'(nrows_q[5:0])
                                            <= 7'(kept_at_q[front].count) + 7'(kept_at_q[!front].count));
  assign hit          = single && (|starts_in) && (fits || spans);
  assign in_flight    = claimed_q & ~filled_q;
  assign quiet        = (in_flight == '0);
  assign decide       = (state_q == S_AHEAD) && (hit || nothing || quiet);
  assign own_fill     = decide && !hit && single;

  // NEXT STRIP
  assign next_first = STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join);

  cmb_dma_ptr_span u_next_span (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .step       (4'b1111),
      .strip_first(next_first),
      .strip_join (job_q.strip_join),
      .strips     (job_q.strips),
      .slices     (job_q.slices),
      .left_band  (job_q.left_band),
      .right_band (job_q.right_band),
      .use_left   (next_left),
      .use_right  (next_right),
      .strip_lo   (next_lo),
      .nstrip     (next_nstrip),
      .nblock     (next_nblock)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_exists_q <= 1'b0;
      next_delta_q  <= '0;
      next_skip_q   <= '0;
      next_log2_q   <= '0;
      next_count_q  <= '0;
      next_entry_q  <= '0;
    end else begin
      next_exists_q <= (next_first < STRIP_W'(job_q.strips)) && (job_q.strip_join != '0);
      next_delta_q  <= 5'(next_lo - strip_lo);
      next_skip_q   <= ENTRY_W'(29'(next_delta_q) * 29'(slice_rows_q));
      next_log2_q   <= rows_log2(next_nblock);
      next_count_q  <= (job_q.rows < (16'd1 << next_log2_q)) ? 6'(job_q.rows) : (6'd1 << next_log2_q);
      next_entry_q  <= base_q - ENTRY_W'(job_q.row_first) + next_skip_q;
    end
  end

  assign next_ok = next_exists_q && (next_nblock != '0) && (next_nblock <= BLK_W'(HALF))
                   && (job_q.rows != '0);

  // CHUNK AFTER THE FRONT
  assign back       = !front_q;
  assign want_row   = hit_q ? after_row_q[front_q] : own_after_row_q;
  assign want_entry = hit_q ? after_entry_q[front_q] : own_after_entry_q;
  assign want_left  = job_q.rows - want_row;
  assign want_same  = (want_row < job_q.rows);

  always_comb begin
    if (want_same) begin
      want.key   = job_key;
      want.entry = want_entry;
      want.row   = want_row;
      want.count = (want_left < 16'(chunk_rows)) ? 6'(want_left) : chunk_rows;
      want_fill  = '{
          half: back,
          entry: want_entry,
          count: want.count,
          nstrip: nstrip,
          nblock: nblock,
          log2: chunk_log2_q,
          use_left: use_left,
          use_right: use_right
      };
    end else begin
      want.key   = {job_q.addr[AXI_AW-1:4], next_lo, next_nstrip, next_left, next_right};
      want.entry = next_entry_q;
      want.row   = '0;
      want.count = next_count_q;
      want_fill  = '{
          half: back,
          entry: next_entry_q,
          count: next_count_q,
          nstrip: next_nstrip,
          nblock: next_nblock,
          log2: next_log2_q,
          use_left: next_left,
          use_right: next_right
      };
    end
  end

  assign want_held = kept_q[back] && (kept_at_q[back] == want);
  assign want_ok   = (state_q == S_NEXT) && ring_q && single && !spans_q && (want_same || next_ok) && !want_held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      kept_q    <= '0;
      kept_at_q <= '0;
    end else if (decide && !hit && !nothing) begin
      kept_q          <= {1'b0, single};
      kept_at_q[0]    <= '{key: job_key, entry: base_q, row: job_q.row_first, count: own_count_q};
    end else if (want_ok) begin
      kept_q[back]    <= 1'b1;
      kept_at_q[back] <= want;
    end else if (drop_all) begin
      kept_q <= '0;
    end
  end

  assign drop_all = (state_q == S_IDLE) && (forget || forget_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      forget_q <= 1'b0;
    end else begin
      forget_q <= (forget || forget_q) && (state_q != S_IDLE);
    end
  end

  assign drop_half = (decide && !hit && !nothing) ? 2'b11
                   : (want_ok ? (2'b01 << back) : (drop_all ? 2'b11 : 2'b00));

  // PRODUCER
  cmb_dma_ptr_prod u_prod (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .stop        (stop),
      .own_start   (decide && !hit && !nothing),
      .decide      (decide),
      .own_fill    (own_fill),
      .base        (base_q),
      .own_count   (own_count_q),
      .nstrip      (nstrip),
      .nblock      (nblock),
      .chunk_log2  (chunk_log2_q),
      .chunk_rows  (chunk_rows),
      .use_left    (use_left),
      .use_right   (use_right),
      .grouped     (grouped_q),
      .slice_rows  (slice_rows_q),
      .rows        (job_q.rows),
      .slices      (job_q.slices),
      .nrows       (nrows_q),
      .active      (prod_active),
      .queued      (queued),
      .queue       (want_ok),
      .queue_fill  (want_fill),
      .claimed     (claimed_q),
      .dropped     (drop_q),
      .half        (prod_half),
      .run_valid   (run_valid),
      .run_ready   (run_ready),
      .run_beat    (run_beat),
      .run_beats   (prod_count),
      .run_fire    (prod_fire),
      .record_ready(rec_in_ready),
      .record      (rec_in)
  );

  cmb_dma_burst #(
      .RUN_W(6)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (run_beat),
      .run_beats(prod_count),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len)
  );

  // RECEIVER
  cmb_dma_ptr_buffer u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .stop        (stop),
      .record_valid(prod_fire),
      .record_ready(rec_in_ready),
      .record      (rec_in),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat_data   (beat_data),
      .landed      (landed),
      .read_addr   (read_addr),
      .read_seg    (read_seg)
  );

  // HALVES
  // A dropped half is released only once the chunk in flight into it has landed, so that no
  // entry of it is written over a newer chunk.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      claimed_q <= '0;
      filled_q  <= '0;
      drop_q    <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (release_half[h] || (drop_q[h] && !in_flight[h])) begin
          claimed_q[h] <= 1'b0;
          filled_q[h]  <= 1'b0;
          drop_q[h]    <= 1'b0;
        end else begin
          if (drop_half[h]) begin
            drop_q[h] <= 1'b1;
          end
          if (prod_fire && (prod_half == 1'(h))) begin
            claimed_q[h] <= 1'b1;
          end
          if (landed[h]) begin
            filled_q[h] <= 1'b1;
          end
        end
      end
    end
  end

  // CONSUMER
  // Entries leave in load order: row, slice, strip.
  assign cons_last_strip = (cons_strip_q == nstrip - 1'b1);
  assign cons_last_slice = (cons_slice_q == job_q.slices - 1'b1);
  assign cons_last_row = (cons_row_q == nrows_q - 1'b1);
  assign cons_chunk_end  = (stream_q && grouped_q)
                         ? ((cons_k_q == 5'(HALF - 1)) || (cons_last_strip && cons_last_slice))
                         : (cons_last_strip && cons_last_slice
                            && ((6'(cons_row_off_q) == cons_wrap_q - 1'b1) || cons_last_row));
  assign cons_fire = cons_active_q && filled_q[cons_half_q] && !drop_q[cons_half_q] && !stop
                     && (!out_valid_q || seg_ready);
  assign read_addr = half_base(cons_half_q)
                     + 6'((stream_q && grouped_q) ? cons_k_q
                          : 5'((cons_index_q << chunk_log2_q) | BLK_W'(cons_row_off_q)));
  assign release_half = (cons_fire && cons_chunk_end && stream_q) ? (2'b01 << cons_half_q) : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cons_active_q  <= 1'b0;
      cons_done_q    <= 1'b0;
      cons_half_q    <= 1'b0;
      cons_row_q     <= '0;
      cons_row_off_q <= '0;
      cons_wrap_q    <= '0;
      cons_strip_q   <= '0;
      cons_slice_q   <= '0;
      cons_index_q   <= '0;
      cons_k_q       <= '0;
    end else if (decide) begin
      cons_active_q  <= !nothing;
      cons_done_q    <= nothing;
      cons_half_q    <= hit && front;
      cons_row_q     <= '0;
      cons_row_off_q <= hit ? 5'(front_offset) : '0;
      cons_wrap_q    <= hit ? kept_at_q[front].count : (single ? own_count_q : chunk_rows);
      cons_strip_q   <= '0;
      cons_slice_q   <= '0;
      cons_index_q   <= '0;
      cons_k_q       <= '0;
    end else begin
      if (cons_fire) begin
        if (cons_chunk_end) begin
          cons_half_q <= !cons_half_q;
          if (!stream_q) begin
            cons_wrap_q <= kept_at_q[!cons_half_q].count;
          end
        end
        cons_k_q <= cons_chunk_end ? '0 : cons_k_q + 1'b1;
        if (!cons_last_strip) begin
          cons_strip_q <= cons_strip_q + 1'b1;
          cons_index_q <= cons_index_q + BLK_W'(job_q.slices);
        end else if (!cons_last_slice) begin
          cons_strip_q <= '0;
          cons_slice_q <= cons_slice_q + 1'b1;
          cons_index_q <= BLK_W'(cons_slice_q) + 1'b1;
        end else begin
          cons_strip_q <= '0;
          cons_slice_q <= '0;
          cons_index_q <= '0;
          cons_row_q <= cons_row_q + 1'b1;
          cons_row_off_q <= (6'(cons_row_off_q) == cons_wrap_q - 1'b1) ? '0 : cons_row_off_q + 1'b1;
          if (cons_last_row) begin
            cons_active_q <= 1'b0;
            cons_done_q   <= 1'b1;
          end
        end
      end
      if (seg_valid && seg_ready && seg_end) begin
        cons_done_q <= 1'b0;
      end
    end
  end

  // SEGMENT OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
      out_seg_q   <= '0;
      out_row_q   <= '0;
    end else if (!out_valid_q || seg_ready) begin
      out_valid_q <= cons_fire && (read_seg.words != '0);
      if (cons_fire) begin
        out_seg_q <= read_seg;
        out_row_q <= job_q.row_first + cons_row_q;
      end
    end
  end

  assign seg_valid = out_valid_q || (cons_done_q && !cons_active_q);
  assign seg_end   = !out_valid_q;
  assign seg_addr  = out_seg_q.start;
  assign seg_words = out_seg_q.words;
  assign seg_row   = out_row_q;

endmodule
