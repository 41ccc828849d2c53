// Tile pointer table reader: fetches entries a chunk at a time and hands out segments in load order.
module cmb_dma_ptr
  import cmb_pkg::*;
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

  localparam int HALF = 32;  // entries per buffer half
  localparam int MAX_CHUNK_LOG2 = 5;  // rows per chunk, up to the rows of a tile
  localparam int ENTRY_W = AXI_AW - 4;  // entry index, one beat each
  localparam int STRIP_W = 17;
  localparam int NSTRIP_W = 5;  // at most 17 storage strips
  localparam int BLK_W = 13;
  localparam int WORDS_W = 33;
  localparam int START_W = AXI_AW - 2;
  localparam int KEY_W = ENTRY_W + STRIP_W + NSTRIP_W + 2;

  typedef enum logic [1:0] {
    ROLE_WHOLE,
    ROLE_RIGHT_BAND,  // strip left of the consumer
    ROLE_LEFT_BAND    // strip right of the consumer
  } role_e;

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

  // Receive record: where the entries of one run go in the buffer.
  typedef struct packed {
    logic       half;
    logic [4:0] base;
    logic [5:0] count;
    role_e      role;
    logic       chunk_last;
  } record_t;

  typedef struct packed {
    logic [START_W-1:0] start;
    logic [WORDS_W-1:0] words;
  } segment_t;

  // One chunk to read into a half: the same rows of every block, from the entry of block 0.
  typedef struct packed {
    logic                half;
    logic [ENTRY_W-1:0]  entry;
    logic [5:0]          count;
    logic [NSTRIP_W-1:0] nstrip;
    logic [BLK_W-1:0]    nblock;
    logic [2:0]          log2;
    logic                use_left;
    logic                use_right;
  } fill_t;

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
  logic                              use_left_q;
  logic                              use_right_q;
  logic         [ STRIP_W-1:0]       strip_lo_q;
  logic         [ STRIP_W-1:0]       strip_end_q;
  logic         [        15:0]       row_hi;
  logic         [        15:0]       nrows_q;
  logic         [NSTRIP_W-1:0]       nstrip_q;
  logic         [        23:0]       slice_rows_q;  // entries between strips
  logic         [        23:0]       first_block_q;
  logic         [   BLK_W-1:0]       nblock_q;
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
  logic         [ STRIP_W-1:0]       next_first_q;
  logic                              next_exists_q;
  logic                              next_left_q;
  logic                              next_right_q;
  logic         [ STRIP_W-1:0]       next_lo_q;
  logic         [ STRIP_W-1:0]       next_end_q;
  logic         [NSTRIP_W-1:0]       next_nstrip_q;
  logic         [         4:0]       next_delta_q;  // strips from the job's first block
  logic         [   BLK_W-1:0]       next_nblock_q;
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
  logic                              prod_active_q;
  logic                              prod_stream_q;  // chunk after chunk of the job, halves released by the consumer
  logic                              prod_half_q;
  logic         [        15:0]       prod_row_q;  // first row of the chunk, or the row
  logic         [   BLK_W-1:0]       prod_block_q;
  logic         [NSTRIP_W-1:0]       prod_strip_q;
  logic         [         7:0]       prod_slice_q;
  logic         [         4:0]       prod_k_q;  // entry within a group
  logic         [ ENTRY_W-1:0]       prod_row_base_q;
  logic         [ ENTRY_W-1:0]       prod_slice_base_q;
  logic         [ ENTRY_W-1:0]       prod_entry_q;
  logic         [         5:0]       prod_fill_count_q;
  logic         [NSTRIP_W-1:0]       prod_nstrip_q;
  logic         [   BLK_W-1:0]       prod_nblock_q;
  logic         [         2:0]       prod_log2_q;
  logic                              prod_left_q;
  logic                              prod_right_q;
  logic                              queued_q;  // a chunk waits for the producer
  fill_t                             queued_fill_q;
  logic         [        15:0]       prod_rows_left;
  logic         [         5:0]       prod_count;
  logic                              prod_last_strip;
  logic                              prod_last_slice;
  logic                              prod_last_row;
  logic                              prod_last_block;
  logic                              prod_chunk_last;
  logic                              prod_first;
  logic                              prod_fire;
  logic                              own_fill;
  role_e                             prod_role;
  logic                              run_valid;
  logic                              run_ready;
  logic                              run_held_q;  // offered and refused in the last cycle
  logic         [ ENTRY_W-1:0]       run_beat;

  // RECEIVER
  logic                              rec_in_ready;
  logic                              rec_valid;
  record_t                           rec_in;
  record_t                           rec;
  logic         [         5:0]       rec_offset_q;
  logic                              rec_pop;
  logic                              take;
  logic                              take_q;
  logic         [         5:0]       take_addr_q;
  logic                              take_fill_q;
  logic                              take_half_q;
  role_e                             take_role_q;
  logic         [        15:0]       take_left_q;
  logic         [        31:0]       take_body_q;
  logic         [        15:0]       take_right_q;
  // verilator lint_off UNUSEDSIGNAL
  logic         [ START_W-1:0]       take_start_q;  // address bits 63:40 are zero in the format
  logic         [ WORDS_W-1:0]       write_offset_q;
  logic         [ WORDS_W-1:0]       write_words_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                              write_q;
  logic         [         5:0]       write_addr_q;
  logic                              write_fill_q;
  logic                              write_half_q;
  logic         [ START_W-1:0]       write_start_q;
  segment_t                          write_seg;
  logic         [ WORDS_W-1:0]       entry_offset;
  logic         [ WORDS_W-1:0]       entry_words;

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

  function automatic logic [5:0] half_base(logic half);
    return half ? 6'(HALF) : 6'd0;
  endfunction

  // Rows per chunk: the largest power of two that fits every block of the
  // chunk into half the buffer. Past HALF blocks the entries of one row go in
  // groups of HALF, one entry per burst.
  function automatic logic [2:0] rows_log2(logic [BLK_W-1:0] blocks);
    logic [2:0] fit;
    fit = '0;
    for (int k = 1; k <= MAX_CHUNK_LOG2; k++) begin
      if (((BLK_W + MAX_CHUNK_LOG2)'(blocks) << k) <= (BLK_W + MAX_CHUNK_LOG2)'(HALF)) begin
        fit = 3'(k);
      end
    end
    return fit;
  endfunction

  // JOB SETUP
  assign row_hi     = (job_q.row_last < job_q.rows) ? job_q.row_last : job_q.rows - 1'b1;
  assign nothing    = (nrows_q == '0) || (nblock_q == '0);
  assign chunk_log2 = rows_log2(nblock_q);
  assign chunk_rows = 6'd1 << chunk_log2_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q           <= S_IDLE;
      job_q             <= '0;
      use_left_q        <= 1'b0;
      use_right_q       <= 1'b0;
      strip_lo_q        <= '0;
      strip_end_q       <= '0;
      nrows_q           <= '0;
      nstrip_q          <= '0;
      slice_rows_q      <= '0;
      first_block_q     <= '0;
      nblock_q          <= '0;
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
          state_q <= S_BASE;
          use_left_q   <= job_q.left_band && (job_q.strip_first != '0)
                          && (job_q.strip_first <= job_q.strips);
          use_right_q  <= job_q.right_band && (STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join)
                                               < STRIP_W'(job_q.strips));
          nrows_q      <= ((job_q.rows == '0) || (job_q.row_first > row_hi)) ? '0
                          : row_hi - job_q.row_first + 1'b1;
          slice_rows_q <= 24'(job_q.slices) * 24'(job_q.rows);
          rows_q <= job_q.rows;
          ahead_rows_q <= (job_q.row_first >= job_q.rows) ? '0
                          : ((job_q.rows - job_q.row_first > 16'(HALF)) ? 6'(HALF)
                             : 6'(job_q.rows - job_q.row_first));
        end
        S_BASE: begin
          state_q    <= S_SIZE;
          strip_lo_q <= STRIP_W'(job_q.strip_first) - STRIP_W'(use_left_q);
          if (use_right_q) begin
            strip_end_q <= STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join) + 1'b1;
          end else if (STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join) < STRIP_W'(job_q.strips)) begin
            strip_end_q <= STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join);
          end else begin
            strip_end_q <= STRIP_W'(job_q.strips);
          end
        end
        S_SIZE: begin
          state_q       <= S_BLOCKS;
          nstrip_q      <= (strip_end_q > strip_lo_q) ? NSTRIP_W'(strip_end_q - strip_lo_q) : '0;
          first_block_q <= 24'(strip_lo_q) * 24'(job_q.slices);
        end
        // The entry product is taken a nibble of rows at a time from a copy of the rows that
        // has no other load, and its parts are summed over the next two states. The table
        // address is added there too, so that every run address is a plain register.
        S_BLOCKS: begin
          state_q  <= S_PRODUCT;
          nblock_q <= BLK_W'(nstrip_q) * BLK_W'(job_q.slices);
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
          grouped_q    <= (nblock_q > BLK_W'(HALF));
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
          if (!prod_active_q && !queued_q && !cons_active_q && !cons_done_q && !out_valid_q) begin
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
  assign job_key = {job_q.addr[AXI_AW-1:4], strip_lo_q, nstrip_q, use_left_q, use_right_q};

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
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_first_q  <= '0;
      next_exists_q <= 1'b0;
      next_left_q   <= 1'b0;
      next_right_q  <= 1'b0;
      next_lo_q     <= '0;
      next_end_q    <= '0;
      next_nstrip_q <= '0;
      next_delta_q  <= '0;
      next_nblock_q <= '0;
      next_skip_q   <= '0;
      next_log2_q   <= '0;
      next_count_q  <= '0;
      next_entry_q  <= '0;
    end else begin
      next_first_q  <= STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join);
      next_exists_q <= (STRIP_W'(job_q.strip_first) + STRIP_W'(job_q.strip_join) < STRIP_W'(job_q.strips))
                       && (job_q.strip_join != '0);
      next_left_q   <= job_q.left_band;
      next_right_q  <= job_q.right_band && (STRIP_W'(job_q.strip_first) + 2 * STRIP_W'(job_q.strip_join)
                                            < STRIP_W'(job_q.strips));
      next_lo_q     <= next_first_q - STRIP_W'(next_left_q);
      if (next_right_q) begin
        next_end_q <= next_first_q + STRIP_W'(job_q.strip_join) + 1'b1;
      end else if (next_first_q + STRIP_W'(job_q.strip_join) < STRIP_W'(job_q.strips)) begin
        next_end_q <= next_first_q + STRIP_W'(job_q.strip_join);
      end else begin
        next_end_q <= STRIP_W'(job_q.strips);
      end
      next_nstrip_q <= (next_end_q > next_lo_q) ? NSTRIP_W'(next_end_q - next_lo_q) : '0;
      next_delta_q  <= 5'(next_lo_q - strip_lo_q);
      next_nblock_q <= BLK_W'(next_nstrip_q) * BLK_W'(job_q.slices);
      next_skip_q   <= ENTRY_W'(29'(next_delta_q) * 29'(slice_rows_q));
      next_log2_q   <= rows_log2(next_nblock_q);
      next_count_q  <= (job_q.rows < (16'd1 << next_log2_q)) ? 6'(job_q.rows) : (6'd1 << next_log2_q);
      next_entry_q  <= base_q - ENTRY_W'(job_q.row_first) + next_skip_q;
    end
  end

  assign next_ok = next_exists_q && (next_nblock_q != '0) && (next_nblock_q <= BLK_W'(HALF))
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
          nstrip: nstrip_q,
          nblock: nblock_q,
          log2: chunk_log2_q,
          use_left: use_left_q,
          use_right: use_right_q
      };
    end else begin
      want.key   = {job_q.addr[AXI_AW-1:4], next_lo_q, next_nstrip_q, next_left_q, next_right_q};
      want.entry = next_entry_q;
      want.row   = '0;
      want.count = next_count_q;
      want_fill  = '{
          half: back,
          entry: next_entry_q,
          count: next_count_q,
          nstrip: next_nstrip_q,
          nblock: next_nblock_q,
          log2: next_log2_q,
          use_left: next_left_q,
          use_right: next_right_q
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
  // Runs go out in table order: per chunk of rows every block (strip and
  // slice) in turn, or in grouped mode one entry per run in load order.
  assign prod_last_strip = (prod_strip_q == prod_nstrip_q - 1'b1);
  assign prod_last_slice = (prod_slice_q == job_q.slices - 1'b1);
  assign prod_last_block = (prod_block_q == prod_nblock_q - 1'b1);
  assign prod_rows_left = nrows_q - prod_row_q;
  assign prod_last_row   = !prod_stream_q || (grouped_q ? (prod_rows_left == 16'd1)
                                              : (prod_rows_left <= 16'(chunk_rows)));
  assign prod_count      = (prod_stream_q && grouped_q) ? 6'd1
                         : (!prod_stream_q ? prod_fill_count_q
                            : ((prod_rows_left < 16'(chunk_rows)) ? prod_rows_left[5:0] : chunk_rows));
  assign prod_chunk_last = (prod_stream_q && grouped_q)
                         ? ((prod_k_q == 5'(HALF - 1)) || (prod_last_strip && prod_last_slice))
                         : prod_last_block;
  assign prod_first      = (prod_stream_q && grouped_q) ? (prod_k_q == '0) : (prod_block_q == '0);

  always_comb begin
    if (prod_left_q && (prod_strip_q == '0)) begin
      prod_role = ROLE_RIGHT_BAND;
    end else if (prod_right_q && prod_last_strip) begin
      prod_role = ROLE_LEFT_BAND;
    end else begin
      prod_role = ROLE_WHOLE;
    end
  end

  // A run offered before a stop stays offered until the flush. The burst former takes nothing
  // while stop is high. The first run of a chunk waits until its half is free.
  assign run_valid = (prod_active_q && rec_in_ready && !stop
                      && (!prod_first || (!claimed_q[prod_half_q] && !drop_q[prod_half_q])))
                     || (stop && run_held_q);
  assign run_beat = prod_entry_q;
  assign prod_fire = run_valid && run_ready;

  assign rec_in = '{
          half: prod_half_q,
          base: (prod_stream_q && grouped_q) ? prod_k_q : 5'(prod_block_q << prod_log2_q),
          count: prod_count,
          role: prod_role,
          chunk_last: prod_chunk_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_held_q <= 1'b0;
    end else begin
      run_held_q <= run_valid && !run_ready;
    end
  end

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

  // Chunk after the front, started once the producer is free.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queued_q      <= 1'b0;
      queued_fill_q <= '0;
    end else if (want_ok) begin
      queued_q      <= 1'b1;
      queued_fill_q <= want_fill;
    end else if (!prod_active_q) begin
      queued_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prod_active_q     <= 1'b0;
      prod_stream_q     <= 1'b0;
      prod_half_q       <= 1'b0;
      prod_row_q        <= '0;
      prod_block_q      <= '0;
      prod_strip_q      <= '0;
      prod_slice_q      <= '0;
      prod_k_q          <= '0;
      prod_row_base_q   <= '0;
      prod_slice_base_q <= '0;
      prod_entry_q      <= '0;
      prod_fill_count_q <= '0;
      prod_nstrip_q     <= '0;
      prod_nblock_q     <= '0;
      prod_log2_q       <= '0;
      prod_left_q       <= 1'b0;
      prod_right_q      <= 1'b0;
    end else if ((decide && !hit && !nothing) || (!prod_active_q && queued_q && !want_ok)) begin
      prod_active_q     <= 1'b1;
      prod_stream_q     <= !own_fill;
      prod_half_q       <= decide ? 1'b0 : queued_fill_q.half;
      prod_row_q        <= '0;
      prod_block_q      <= '0;
      prod_strip_q      <= '0;
      prod_slice_q      <= '0;
      prod_k_q          <= '0;
      if (decide) begin
        prod_row_base_q   <= base_q;
        prod_slice_base_q <= base_q;
        prod_entry_q      <= base_q;
        prod_fill_count_q <= own_count_q;
        prod_nstrip_q     <= nstrip_q;
        prod_nblock_q     <= nblock_q;
        prod_log2_q       <= chunk_log2_q;
        prod_left_q       <= use_left_q;
        prod_right_q      <= use_right_q;
      end else begin
        prod_stream_q     <= 1'b0;
        prod_row_base_q   <= queued_fill_q.entry;
        prod_slice_base_q <= queued_fill_q.entry;
        prod_entry_q      <= queued_fill_q.entry;
        prod_fill_count_q <= queued_fill_q.count;
        prod_nstrip_q     <= queued_fill_q.nstrip;
        prod_nblock_q     <= queued_fill_q.nblock;
        prod_log2_q       <= queued_fill_q.log2;
        prod_left_q       <= queued_fill_q.use_left;
        prod_right_q      <= queued_fill_q.use_right;
      end
    end else if (prod_fire) begin
      if (prod_chunk_last) begin
        prod_half_q <= !prod_half_q;
      end

      if (prod_stream_q && grouped_q) begin
        // load order: row, slice, strip
        prod_k_q <= prod_chunk_last ? '0 : prod_k_q + 1'b1;
        if (!prod_last_strip) begin
          prod_strip_q <= prod_strip_q + 1'b1;
          prod_entry_q <= prod_entry_q + ENTRY_W'(slice_rows_q);
        end else if (!prod_last_slice) begin
          prod_strip_q      <= '0;
          prod_slice_q      <= prod_slice_q + 1'b1;
          prod_slice_base_q <= prod_slice_base_q + ENTRY_W'(job_q.rows);
          prod_entry_q      <= prod_slice_base_q + ENTRY_W'(job_q.rows);
        end else begin
          prod_strip_q      <= '0;
          prod_slice_q      <= '0;
          prod_row_q        <= prod_row_q + 1'b1;
          prod_row_base_q   <= prod_row_base_q + 1'b1;
          prod_slice_base_q <= prod_row_base_q + 1'b1;
          prod_entry_q      <= prod_row_base_q + 1'b1;
          prod_active_q     <= !prod_last_row;
        end
      end else begin
        // table order: chunk, strip, slice
        if (!prod_last_block) begin
          prod_block_q <= prod_block_q + 1'b1;
          prod_entry_q <= prod_entry_q + ENTRY_W'(job_q.rows);
          if (!prod_last_slice) begin
            prod_slice_q <= prod_slice_q + 1'b1;
          end else begin
            prod_slice_q <= '0;
            prod_strip_q <= prod_strip_q + 1'b1;
          end
        end else begin
          prod_block_q    <= '0;
          prod_strip_q    <= '0;
          prod_slice_q    <= '0;
          prod_row_q      <= prod_row_q + 16'(chunk_rows);
          prod_row_base_q <= prod_row_base_q + ENTRY_W'(chunk_rows);
          prod_entry_q    <= prod_row_base_q + ENTRY_W'(chunk_rows);
          prod_active_q   <= !prod_last_row;
        end
      end
    end
  end

  // RECEIVER
  // Every run has buffer space before it is issued, so entries are always taken.
  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (prod_fire),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec),
      .count    ()                  // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  assign beat_ready = 1'b1;
  assign rec_pop    = rec_valid && ((beat_valid && (rec_offset_q == rec.count - 1'b1)) || stop);
  assign take       = beat_valid && rec_valid && !stop;

  // The beat's fields are taken into registers as they arrive, and the segment is formed from
  // them in the next cycle, to keep the read port's skid buffer off the length adders.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rec_offset_q <= '0;
      take_q       <= 1'b0;
      take_addr_q  <= '0;
      take_fill_q  <= 1'b0;
      take_half_q  <= 1'b0;
      take_role_q  <= ROLE_WHOLE;
      take_start_q <= '0;
      take_left_q  <= '0;
      take_body_q  <= '0;
      take_right_q <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        rec_offset_q <= rec_pop ? '0 : rec_offset_q + 1'b1;
        take_addr_q  <= half_base(rec.half) + 6'(rec.base + rec_offset_q[4:0]);
        take_fill_q  <= rec_pop && rec.chunk_last;
        take_half_q  <= rec.half;
        take_role_q  <= rec.role;
        take_start_q <= beat_data[AXI_AW-1:2];
        take_left_q  <= beat_data[79:64];
        take_body_q  <= beat_data[111:80];
        take_right_q <= beat_data[127:112];
      end
    end
  end

  // ENTRY TO SEGMENT
  always_comb begin
    case (take_role_q)
      ROLE_RIGHT_BAND: begin
        entry_offset = WORDS_W'(take_left_q) + WORDS_W'(take_body_q);
        entry_words  = WORDS_W'(take_right_q);
      end
      ROLE_LEFT_BAND: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(take_left_q);
      end
      default: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(take_left_q) + WORDS_W'(take_body_q) + WORDS_W'(take_right_q);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_q        <= 1'b0;
      write_addr_q   <= '0;
      write_start_q  <= '0;
      write_offset_q <= '0;
      write_words_q  <= '0;
      write_fill_q   <= 1'b0;
      write_half_q   <= 1'b0;
    end else begin
      write_q <= take_q && !stop;
      if (take_q) begin
        write_addr_q   <= take_addr_q;
        write_start_q  <= take_start_q;
        write_offset_q <= entry_offset;
        write_words_q  <= entry_words;
        write_fill_q   <= take_fill_q;
        write_half_q   <= take_half_q;
      end
    end
  end

  assign write_seg.start = write_start_q + START_W'(write_offset_q);
  assign write_seg.words = write_words_q;

  // One RAM per buffer half, so that each stays below the size that goes to a macro
  segment_t half_seg[2];

  for (genvar h = 0; h < 2; h++) begin : g_half
    cmb_ram_1r1w #(
        .WIDTH          ($bits(segment_t)),
        .DEPTH          (HALF),
        .REGISTERED_READ(1'b0)
    ) u_entries (
        .clk  (clk),
        .we   (write_q && (write_addr_q[5] == 1'(h))),
        .waddr(write_addr_q[4:0]),
        .wdata(write_seg),
        .re   (1'b1),
        .raddr(read_addr[4:0]),
        .rdata(half_seg[h])
    );
  end

  assign read_seg = half_seg[read_addr[5]];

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
          if (prod_fire && (prod_half_q == 1'(h))) begin
            claimed_q[h] <= 1'b1;
          end
          if (write_q && write_fill_q && (write_half_q == 1'(h))) begin
            filled_q[h] <= 1'b1;
          end
        end
      end
    end
  end

  // CONSUMER
  // Entries leave in load order: row, slice, strip.
  assign cons_last_strip = (cons_strip_q == nstrip_q - 1'b1);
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
