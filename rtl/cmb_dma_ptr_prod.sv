// Run producer of the tile pointer reader: turns each chunk into entry runs for the burst former.
module cmb_dma_ptr_prod
  import cmb_dma_ptr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic                own_start,   // a miss: read the job's own rows
    input  logic                decide,      // the job's plan is made in this cycle
    input  logic                own_fill,    // with own_start: the job's rows fit one chunk
    input  logic [ ENTRY_W-1:0] base,
    input  logic [         5:0] own_count,
    input  logic [NSTRIP_W-1:0] nstrip,
    input  logic [   BLK_W-1:0] nblock,
    input  logic [         2:0] chunk_log2,
    input  logic [         5:0] chunk_rows,
    input  logic                use_left,
    input  logic                use_right,
    input  logic                grouped,
    input  logic [        23:0] slice_rows,
    input  logic [        15:0] rows,
    input  logic [         7:0] slices,
    input  logic [        15:0] nrows,
    output logic                active,
    output logic                queued,

    // CHUNK AFTER THE FRONT
    input logic  queue,
    input fill_t queue_fill,

    // HALVES
    input  logic [1:0] claimed,
    input  logic [1:0] dropped,
    output logic       half,

    // RUNS
    output logic               run_valid,
    input  logic               run_ready,
    output logic [ENTRY_W-1:0] run_beat,
    output logic [        5:0] run_beats,
    output logic               run_fire,
    input  logic               record_ready,
    output record_t            record
);

  logic                prod_active_q;
  logic                prod_stream_q;  // chunk after chunk of the job, halves released by the consumer
  logic                prod_half_q;
  logic [        15:0] prod_row_q;  // first row of the chunk, or the row
  logic [   BLK_W-1:0] prod_block_q;
  logic [NSTRIP_W-1:0] prod_strip_q;
  logic [         7:0] prod_slice_q;
  logic [         4:0] prod_k_q;  // entry within a group
  logic [ ENTRY_W-1:0] prod_row_base_q;
  logic [ ENTRY_W-1:0] prod_slice_base_q;
  logic [ ENTRY_W-1:0] prod_entry_q;
  logic [         5:0] prod_fill_count_q;
  logic [NSTRIP_W-1:0] prod_nstrip_q;
  logic [   BLK_W-1:0] prod_nblock_q;
  logic [         2:0] prod_log2_q;
  logic                prod_left_q;
  logic                prod_right_q;
  logic                queued_q;  // a chunk waits for the producer
  fill_t               queued_fill_q;
  logic [        15:0] prod_rows_left;
  logic [         5:0] prod_count;
  logic                prod_last_strip;
  logic                prod_last_slice;
  logic                prod_last_row;
  logic                prod_last_block;
  logic                prod_chunk_last;
  logic                prod_first;
  logic                prod_fire;
  role_e               prod_role;
  logic                run_held_q;  // offered and refused in the last cycle

  // Runs go out in table order: per chunk of rows every block (strip and
  // slice) in turn, or in grouped mode one entry per run in load order.
  assign prod_last_strip = (prod_strip_q == prod_nstrip_q - 1'b1);
  assign prod_last_slice = (prod_slice_q == slices - 1'b1);
  assign prod_last_block = (prod_block_q == prod_nblock_q - 1'b1);
  assign prod_rows_left = nrows - prod_row_q;
  assign prod_last_row   = !prod_stream_q || (grouped ? (prod_rows_left == 16'd1)
                                              : (prod_rows_left <= 16'(chunk_rows)));
  assign prod_count      = (prod_stream_q && grouped) ? 6'd1
                         : (!prod_stream_q ? prod_fill_count_q
                            : ((prod_rows_left < 16'(chunk_rows)) ? prod_rows_left[5:0] : chunk_rows));
  assign prod_chunk_last = (prod_stream_q && grouped)
                         ? ((prod_k_q == 5'(HALF - 1)) || (prod_last_strip && prod_last_slice))
                         : prod_last_block;
  assign prod_first      = (prod_stream_q && grouped) ? (prod_k_q == '0) : (prod_block_q == '0);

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
  assign run_valid = (prod_active_q && record_ready && !stop
                      && (!prod_first || (!claimed[prod_half_q] && !dropped[prod_half_q])))
                     || (stop && run_held_q);
  assign run_beat = prod_entry_q;
  assign prod_fire = run_valid && run_ready;

  assign record = '{
          half: prod_half_q,
          base: (prod_stream_q && grouped) ? prod_k_q : 5'(prod_block_q << prod_log2_q),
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

  // Chunk after the front, started once the producer is free. A chunk is queued only in the
  // state after the plan, when none waits, so the start below need not wait for the queue input.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queued_q      <= 1'b0;
      queued_fill_q <= '0;
    end else if (queue) begin
      queued_q      <= 1'b1;
      queued_fill_q <= queue_fill;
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
    end else if (own_start || (!prod_active_q && queued_q)) begin
      prod_active_q     <= 1'b1;
      prod_stream_q     <= !own_fill;
      prod_half_q       <= decide ? 1'b0 : queued_fill_q.half;
      prod_row_q        <= '0;
      prod_block_q      <= '0;
      prod_strip_q      <= '0;
      prod_slice_q      <= '0;
      prod_k_q          <= '0;
      if (decide) begin
        prod_row_base_q   <= base;
        prod_slice_base_q <= base;
        prod_entry_q      <= base;
        prod_fill_count_q <= own_count;
        prod_nstrip_q     <= nstrip;
        prod_nblock_q     <= nblock;
        prod_log2_q       <= chunk_log2;
        prod_left_q       <= use_left;
        prod_right_q      <= use_right;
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

      if (prod_stream_q && grouped) begin
        // load order: row, slice, strip
        prod_k_q <= prod_chunk_last ? '0 : prod_k_q + 1'b1;
        if (!prod_last_strip) begin
          prod_strip_q <= prod_strip_q + 1'b1;
          prod_entry_q <= prod_entry_q + ENTRY_W'(slice_rows);
        end else if (!prod_last_slice) begin
          prod_strip_q      <= '0;
          prod_slice_q      <= prod_slice_q + 1'b1;
          prod_slice_base_q <= prod_slice_base_q + ENTRY_W'(rows);
          prod_entry_q      <= prod_slice_base_q + ENTRY_W'(rows);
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
          prod_entry_q <= prod_entry_q + ENTRY_W'(rows);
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

  assign active    = prod_active_q;
  assign queued    = queued_q;
  assign half      = prod_half_q;
  assign run_beats = prod_count;
  assign run_fire  = prod_fire;

endmodule
