// Tile pointer table reader: fetches entries a strip at a time and hands out segments in load order.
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
    input  logic         read_ahead,  // with start: keep entries of the rows after the job's
    input  logic         forget,      // no job in flight, so entries read ahead are dropped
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
  logic                              ahead_wanted_q;  // the job may read ahead
  logic         [         5:0]       ahead_rows_q;  // rows of the table from the job's first on
  logic                              ahead_valid_q;  // half 0 holds entries from ahead_base_q on
  logic         [ ENTRY_W-1:0]       ahead_base_q;
  logic         [         5:0]       ahead_count_q;
  logic         [ ENTRY_W-1:0]       ahead_offset_q;
  logic                              ahead_mode_q;  // the job keeps half 0 when it is done
  logic         [KEY_W-1:0]          ahead_key_q;  // table, blocks and band roles of the entries kept
  logic         [KEY_W-1:0]          job_key;
  logic         [         5:0]       ahead_fill;
  logic                              single;
  logic                              hit;
  logic                              drop_ahead;

  // PRODUCER
  logic                              prod_active_q;
  logic                              prod_half_q;
  logic         [        15:0]       prod_row_q;  // first row of the chunk, or the row
  logic         [   BLK_W-1:0]       prod_block_q;
  logic         [NSTRIP_W-1:0]       prod_strip_q;
  logic         [         7:0]       prod_slice_q;
  logic         [         4:0]       prod_k_q;  // entry within a group
  logic         [ ENTRY_W-1:0]       prod_row_base_q;
  logic         [ ENTRY_W-1:0]       prod_slice_base_q;
  logic         [ ENTRY_W-1:0]       prod_entry_q;
  logic         [        15:0]       prod_rows_left;
  logic         [         5:0]       prod_count;
  logic                              prod_last_strip;
  logic                              prod_last_slice;
  logic                              prod_last_row;
  logic                              prod_last_block;
  logic                              prod_chunk_last;
  logic                              prod_fire;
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
  logic                              write_q;
  logic         [         5:0]       write_addr_q;
  logic                              write_fill_q;
  logic                              write_half_q;
  // verilator lint_off UNUSEDSIGNAL
  logic         [ START_W-1:0]       write_start_q;  // address bits 63:40 are zero in the format
  logic         [ WORDS_W-1:0]       write_offset_q;
  logic         [ WORDS_W-1:0]       write_words_q;
  // verilator lint_on UNUSEDSIGNAL
  segment_t                          write_seg;
  logic         [        15:0]       entry_left;
  logic         [        31:0]       entry_body;
  logic         [        15:0]       entry_right;
  logic         [ WORDS_W-1:0]       entry_offset;
  logic         [ WORDS_W-1:0]       entry_words;

  // HALVES
  logic         [         1:0]       claimed_q;
  logic         [         1:0]       filled_q;
  logic         [         1:0]       release_half;

  // CONSUMER
  logic                              cons_active_q;
  logic                              cons_half_q;
  logic         [        15:0]       cons_row_q;
  logic         [         4:0]       cons_row_off_q;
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

  // JOB SETUP
  assign row_hi  = (job_q.row_last < job_q.rows) ? job_q.row_last : job_q.rows - 1'b1;
  assign nothing = (nrows_q == '0) || (nblock_q == '0);

  // Rows per chunk: the largest power of two that fits every block of the
  // chunk into half the buffer. Past HALF blocks the entries of one row go in
  // groups of HALF, one entry per burst.
  always_comb begin
    chunk_log2 = '0;
    for (int k = 1; k <= MAX_CHUNK_LOG2; k++) begin
      if (((BLK_W + MAX_CHUNK_LOG2)'(nblock_q) << k) <= (BLK_W + MAX_CHUNK_LOG2)'(HALF)) begin
        chunk_log2 = 3'(k);
      end
    end
  end

  assign chunk_rows = 6'd1 << chunk_log2_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q          <= S_IDLE;
      job_q            <= '0;
      use_left_q       <= 1'b0;
      use_right_q      <= 1'b0;
      strip_lo_q       <= '0;
      strip_end_q      <= '0;
      nrows_q          <= '0;
      nstrip_q         <= '0;
      slice_rows_q     <= '0;
      first_block_q    <= '0;
      nblock_q         <= '0;
      base_q           <= '0;
      nibble_product_q <= '0;
      base_low_q       <= '0;
      base_high_q      <= '0;
      rows_q           <= '0;
      grouped_q        <= 1'b0;
      chunk_log2_q     <= '0;
      ahead_wanted_q   <= 1'b0;
      ahead_rows_q     <= '0;
      ahead_offset_q   <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q        <= S_SPAN;
            job_q          <= job;
            ahead_wanted_q <= read_ahead;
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
          state_q        <= S_AHEAD;
          grouped_q      <= (nblock_q > BLK_W'(HALF));
          chunk_log2_q   <= chunk_log2;
          ahead_offset_q <= base_q - ahead_base_q;
        end
        S_AHEAD: begin
          state_q <= S_RUN;
        end
        S_RUN: begin
          if (!prod_active_q && !cons_active_q && !cons_done_q && !out_valid_q) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = (state_q != S_IDLE);

  // ENTRIES READ AHEAD
  // A job whose rows fit one chunk may read a whole chunk of every block, from its first row on,
  // into half 0 and keep it. A later job of the same blocks whose entries all lie there takes them
  // without a pointer read. Segments are formed by the band role of their block, so the table,
  // the blocks and their roles must match as well. The table does not change while jobs follow each other, but it may
  // between layers, so the entries are dropped once no job is in flight.
  assign single = !grouped_q && !nothing && (nrows_q <= 16'(chunk_rows));
  assign job_key = {job_q.addr[AXI_AW-1:4], strip_lo_q, nstrip_q, use_left_q, use_right_q};
  assign ahead_fill = (ahead_rows_q < chunk_rows) ? ahead_rows_q : chunk_rows;
  assign hit = ahead_valid_q && single && (ahead_key_q == job_key) && (ahead_offset_q < ENTRY_W'(HALF))
               && (7'(ahead_offset_q[5:0]) + 7'(nrows_q[5:0]) <= 7'(ahead_count_q));
  assign drop_ahead = ((state_q == S_AHEAD) && !hit) || ((state_q == S_IDLE) && forget);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ahead_valid_q <= 1'b0;
      ahead_base_q  <= '0;
      ahead_count_q <= '0;
      ahead_key_q   <= '0;
      ahead_mode_q  <= 1'b0;
    end else if (state_q == S_AHEAD) begin
      ahead_mode_q <= hit || (single && ahead_wanted_q);
      if (!hit) begin
        ahead_valid_q <= single && ahead_wanted_q;
        ahead_base_q  <= base_q;
        ahead_count_q <= ahead_fill;
        ahead_key_q   <= job_key;
      end
    end else if (drop_ahead) begin
      ahead_valid_q <= 1'b0;
    end
  end

  // PRODUCER
  // Runs go out in table order: per chunk of rows every block (strip and
  // slice) in turn, or in grouped mode one entry per run in load order.
  assign prod_last_strip = (prod_strip_q == nstrip_q - 1'b1);
  assign prod_last_slice = (prod_slice_q == job_q.slices - 1'b1);
  assign prod_last_block = (prod_block_q == nblock_q - 1'b1);
  assign prod_rows_left = nrows_q - prod_row_q;
  assign prod_last_row   = grouped_q ? (prod_rows_left == 16'd1) : (prod_rows_left <= 16'(chunk_rows));
  assign prod_count      = grouped_q ? 6'd1
                         : (ahead_mode_q ? ahead_count_q
                            : ((prod_rows_left < 16'(chunk_rows)) ? prod_rows_left[5:0] : chunk_rows));
  assign prod_chunk_last = grouped_q ? ((prod_k_q == 5'(HALF - 1)) || (prod_last_strip && prod_last_slice))
                         : prod_last_block;

  always_comb begin
    if (use_left_q && (prod_strip_q == '0)) begin
      prod_role = ROLE_RIGHT_BAND;
    end else if (use_right_q && prod_last_strip) begin
      prod_role = ROLE_LEFT_BAND;
    end else begin
      prod_role = ROLE_WHOLE;
    end
  end

  // A run offered before a stop stays offered until the flush. The burst former takes nothing
  // while stop is high.
  assign run_valid = (prod_active_q && rec_in_ready && !stop
                      && (!claimed_q[prod_half_q] || (grouped_q ? (prod_k_q != '0) : (prod_block_q != '0))))
                     || (stop && run_held_q);
  assign run_beat = prod_entry_q;
  assign prod_fire = run_valid && run_ready;

  assign rec_in = '{
          half: prod_half_q,
          base: grouped_q ? prod_k_q : 5'(prod_block_q << chunk_log2_q),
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

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prod_active_q     <= 1'b0;
      prod_half_q       <= 1'b0;
      prod_row_q        <= '0;
      prod_block_q      <= '0;
      prod_strip_q      <= '0;
      prod_slice_q      <= '0;
      prod_k_q          <= '0;
      prod_row_base_q   <= '0;
      prod_slice_base_q <= '0;
      prod_entry_q      <= '0;
    end else if (state_q == S_AHEAD) begin
      prod_active_q     <= !nothing && !hit;
      prod_half_q       <= 1'b0;
      prod_row_q        <= '0;
      prod_block_q      <= '0;
      prod_strip_q      <= '0;
      prod_slice_q      <= '0;
      prod_k_q          <= '0;
      prod_row_base_q   <= base_q;
      prod_slice_base_q <= base_q;
      prod_entry_q      <= base_q;
    end else if (prod_fire) begin
      if (prod_chunk_last) begin
        prod_half_q <= !prod_half_q;
      end

      if (grouped_q) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rec_offset_q   <= '0;
      write_q        <= 1'b0;
      write_addr_q   <= '0;
      write_start_q  <= '0;
      write_offset_q <= '0;
      write_words_q  <= '0;
      write_fill_q   <= 1'b0;
      write_half_q   <= 1'b0;
    end else begin
      write_q <= beat_valid && rec_valid && !stop;
      if (beat_valid && rec_valid && !stop) begin
        rec_offset_q   <= rec_pop ? '0 : rec_offset_q + 1'b1;
        write_addr_q   <= half_base(rec.half) + 6'(rec.base + rec_offset_q[4:0]);
        write_start_q  <= beat_data[AXI_AW-1:2];
        write_offset_q <= entry_offset;
        write_words_q  <= entry_words;
        write_fill_q   <= rec_pop && rec.chunk_last;
        write_half_q   <= rec.half;
      end
    end
  end

  // ENTRY TO SEGMENT
  // The segment's length and its offset from the entry's address are formed as the beat arrives,
  // so that the write stage holds only the one address add.
  assign entry_left  = beat_data[79:64];
  assign entry_body  = beat_data[111:80];
  assign entry_right = beat_data[127:112];

  always_comb begin
    case (rec.role)
      ROLE_RIGHT_BAND: begin
        entry_offset = WORDS_W'(entry_left) + WORDS_W'(entry_body);
        entry_words  = WORDS_W'(entry_right);
      end
      ROLE_LEFT_BAND: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(entry_left);
      end
      default: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(entry_left) + WORDS_W'(entry_body) + WORDS_W'(entry_right);
      end
    endcase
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
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      claimed_q <= '0;
      filled_q  <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (release_half[h] || (drop_ahead && (h == 0))) begin
          claimed_q[h] <= 1'b0;
          filled_q[h]  <= 1'b0;
        end else begin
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
  assign cons_chunk_end  = grouped_q ? ((cons_k_q == 5'(HALF - 1)) || (cons_last_strip && cons_last_slice))
                         : (cons_last_strip && cons_last_slice
                            && (((cons_row_off_q == 5'(chunk_rows - 1'b1)) && !ahead_mode_q)
                                || cons_last_row));
  assign cons_fire = cons_active_q && filled_q[cons_half_q] && !stop && (!out_valid_q || seg_ready);
  assign read_addr = half_base(
      cons_half_q
  ) + 6'(grouped_q ? cons_k_q : 5'((cons_index_q << chunk_log2_q) | BLK_W'(cons_row_off_q)));
  assign release_half = (cons_fire && cons_chunk_end && !ahead_mode_q) ? (2'b01 << cons_half_q)
                        : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cons_active_q  <= 1'b0;
      cons_done_q    <= 1'b0;
      cons_half_q    <= 1'b0;
      cons_row_q     <= '0;
      cons_row_off_q <= '0;
      cons_strip_q   <= '0;
      cons_slice_q   <= '0;
      cons_index_q   <= '0;
      cons_k_q       <= '0;
    end else if (state_q == S_AHEAD) begin
      cons_active_q  <= !nothing;
      cons_done_q    <= nothing;
      cons_half_q    <= 1'b0;
      cons_row_q     <= '0;
      cons_row_off_q <= hit ? ahead_offset_q[4:0] : '0;
      cons_strip_q   <= '0;
      cons_slice_q   <= '0;
      cons_index_q   <= '0;
      cons_k_q       <= '0;
    end else begin
      if (cons_fire) begin
        if (cons_chunk_end) begin
          cons_half_q <= !cons_half_q;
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
          cons_row_off_q <= ((cons_row_off_q == 5'(chunk_rows - 1'b1)) && !ahead_mode_q) ? '0
                            : cons_row_off_q + 1'b1;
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
