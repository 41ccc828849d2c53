// Input tile event load: pointer entries, segment reads, packet unpacking and the buffer writes.
module cmb_dma_eload
  import cmb_pkg::*;
#(
    parameter int PE_BANKS = cmb_pkg::NUM_PE
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,
    input logic chan_major,
    input logic depthwise,   // the layer's tiles go to the per-PE banks
    input logic [15:0] out_c,       // sets the slice regions of the per-PE banks
    input logic command_fetch,      // a command's slot or descriptor fetch was taken

    // JOB
    input  logic          start,
    input  cmb_dma_job_t  job,
    output logic          job_ready,   // room for a job beside the one in flight
    output logic          busy,
    output logic          done_valid,
    input  logic          done_ready,
    output cmb_dma_done_t done,
    output logic          error,       // input buffer overflow, held

    // POINTER READS
    output logic              ptr_ar_valid,
    input  logic              ptr_ar_ready,
    output logic [AXI_AW-1:0] ptr_ar_addr,
    output logic [       7:0] ptr_ar_len,
    input  logic              ptr_beat_valid,
    output logic              ptr_beat_ready,
    input  logic [AXI_DW-1:0] ptr_beat_data,

    // PACKET READS
    output logic              evt_ar_valid,
    input  logic              evt_ar_ready,
    output logic [AXI_AW-1:0] evt_ar_addr,
    output logic [       7:0] evt_ar_len,
    input  logic              evt_beat_valid,
    output logic              evt_beat_ready,
    input  logic [AXI_DW-1:0] evt_beat_data,

    // INPUT BUFFER
    output logic                  wr_valid,
    input  logic                  wr_ready,
    output logic [EVT_BANK_W-1:0] wr_bank,
    output logic [    EVT_AW-1:0] wr_addr,
    output logic [EVT_WORD_W-1:0] wr_data,

    // PER-PE BANKS
    output logic [PE_BANKS-1:0]                 pe_wr_valid,
    input  logic [PE_BANKS-1:0]                 pe_wr_ready,
    output logic [PE_BANKS-1:0][    EVT_AW-1:0] pe_wr_addr,
    output logic [PE_BANKS-1:0][EVT_WORD_W-1:0] pe_wr_data,
    output logic [         1:0][PE_BANKS-1:0][DW_REGIONS-1:0][EVT_AW-1:0] pe_words,  // words written, per half and region
    output logic [         1:0]                                           pe_loaded  // the half holds its whole tile
);

  localparam int UNPACK_LANES = 16;
  localparam int COUNT_W = $clog2(UNPACK_LANES + 1);
  localparam int JOBS = 2;  // one in the pointer reader, one in the writer

  // Range as the unpacker sees it: where the data starts and ends in its beats.
  typedef struct packed {
    logic                end_of_job;
    logic [1:0]          first_word;
    logic [1:0]          last_word;
    logic [31:0]         last_beat;   // beats less one
    logic [EV_ROW_W-1:0] row;
    logic                row_ok;
    logic [15:0]         frame_col;   // signed
  } range_t;

  // What the writer needs of a job once its pointer walk is over.
  typedef struct packed {
    logic [3:0]            tag;
    logic                  dw;
    logic [EVT_BANK_W-1:0] buf_bank;
    logic [2:0]            buf_banks_log2;
    logic [DW_SLICES_W-1:0] slices;
  } job_rec_t;

  logic signed   [            15:0]       frame_row_q;  // of the job in the pointer reader
  logic signed   [            15:0]       frame_col_q;

  logic                                   seg_valid;
  logic                                   seg_ready;
  logic          [      AXI_AW-1:2]       seg_addr;
  logic          [            32:0]       seg_words;
  logic          [            15:0]       seg_row;
  logic                                   seg_end;
  logic                                   ptr_busy;

  logic                                   span_valid_q;
  logic                                   span_end_q;
  logic          [      AXI_AW-5:0]       span_first_q;
  logic          [      AXI_AW-5:0]       span_before_q;  // the beat before the first
  logic          [      AXI_AW-1:2]       span_last_q;  // last word of the segment
  logic          [             1:0]       span_first_word_q;
  logic          [    EV_ROW_W-1:0]       span_row_q;
  logic                                   span_row_ok_q;
  logic          [            15:0]       span_col_q;
  logic                                   span_ready;
  logic          [            31:0]       span_last_beat;
  logic          [            31:0]       span_beats;
  logic signed   [            16:0]       seg_frame_row;
  logic                                   run_valid;
  logic                                   run_ready;
  logic                                   range_in_ready;
  range_t                                 range_in;
  logic                                   range_valid;
  logic                                   range_ready;
  range_t                                 range;

  logic                                   unpack_valid;
  logic                                   unpack_ready;
  cmb_event_t    [UNPACK_LANES-1:0]       unpack_events;
  logic          [     COUNT_W-1:0]       unpack_count;
  logic                                   unpack_end;
  logic                                   buf_ready;
  logic                                   buf_complete;
  logic                                   buf_drained;
  logic                                   buf_stopped;
  logic                                   buf_overflow;
  logic          [            15:0]       buf_events;
  logic                                   scatter_ready;
  logic                                   scatter_complete;
  logic                                   scatter_drained;
  logic                                   scatter_stopped;
  logic                                   scatter_overflow;
  logic          [            15:0]       scatter_events;
  logic          [    PE_BANKS-1:0][DW_REGION_W-1:0] pe_wr_region;
  logic          [ DW_SLICES_W-1:0]       job_slices;

  // JOBS IN FLIGHT
  logic                                   pending_q;  // taken, waiting for the pointer reader
  cmb_dma_job_t                           pending_job_q;
  logic                                   pending_ahead_q;  // taken while another job was in flight
  logic                                   ptr_start;
  cmb_dma_job_t                           ptr_job;
  logic                                   ptr_ahead;
  logic                                   job_in_ready;
  logic                                   head_valid;
  job_rec_t                               job_in;
  job_rec_t                               head;
  logic                                   writing_q;  // the head job's writer has been started
  logic                                   write_start;
  logic                                   head_complete;
  logic                                   head_drained;
  logic                                   head_stopped;
  logic                                   finish;
  logic                                   done_valid_q;
  cmb_dma_done_t                          done_q;

  // POINTER TABLE
  cmb_dma_ptr u_ptr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .stop      (stop),
      .start     (ptr_start),
      .job       (ptr_job),
      .read_ahead(ptr_ahead),
      .ring      (depthwise),
      .forget    (command_fetch && !head_valid && !pending_q),
      .busy      (ptr_busy),
      .ar_valid  (ptr_ar_valid),
      .ar_ready  (ptr_ar_ready),
      .ar_addr   (ptr_ar_addr),
      .ar_len    (ptr_ar_len),
      .beat_valid(ptr_beat_valid),
      .beat_ready(ptr_beat_ready),
      .beat_data (ptr_beat_data),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_addr  (seg_addr),
      .seg_words (seg_words),
      .seg_row   (seg_row),
      .seg_end   (seg_end)
  );

  // SEGMENT SPAN
  assign seg_frame_row = signed'({1'b0, seg_row}) - 17'(frame_row_q);
  assign seg_ready     = !span_valid_q || span_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      span_valid_q      <= 1'b0;
      span_end_q        <= 1'b0;
      span_first_q      <= '0;
      span_before_q     <= '0;
      span_last_q       <= '0;
      span_first_word_q <= '0;
      span_row_q        <= '0;
      span_row_ok_q     <= 1'b0;
      span_col_q        <= '0;
    end else if (seg_ready) begin
      span_valid_q <= seg_valid;
      if (seg_valid) begin
        span_end_q        <= seg_end;
        span_first_q      <= seg_addr[AXI_AW-1:4];
        span_before_q     <= seg_addr[AXI_AW-1:4] - 1'b1;
        span_last_q       <= seg_addr + (AXI_AW - 2)'(seg_words) - 1'b1;
        span_first_word_q <= seg_addr[3:2];
        span_row_q        <= seg_frame_row[EV_ROW_W-1:0];
        span_row_ok_q     <= (seg_frame_row >= 17'sd0) && (seg_frame_row < 17'sd32);
        span_col_q        <= frame_col_q;
      end
    end
  end

  // RANGE ISSUE
  // A segment's bursts and its unpacker record leave together. The end of
  // the job leaves as a record alone.
  assign span_last_beat = 32'(span_last_q[AXI_AW-1:4] - span_first_q);
  assign span_beats = 32'(span_last_q[AXI_AW-1:4] - span_before_q);
  assign run_valid = span_valid_q && !span_end_q && range_in_ready;
  assign span_ready = range_in_ready && (span_end_q || run_ready);

  assign range_in = '{
          end_of_job: span_end_q,
          first_word: span_first_word_q,
          last_word: span_last_q[3:2],
          last_beat: span_last_beat,
          row: span_row_q,
          row_ok: span_row_ok_q,
          frame_col: span_col_q
      };

  cmb_dma_burst #(
      .RUN_W(32)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (span_first_q),
      .run_beats(span_beats),
      .ar_valid (evt_ar_valid),
      .ar_ready (evt_ar_ready),
      .ar_addr  (evt_ar_addr),
      .ar_len   (evt_ar_len)
  );

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(range_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (span_valid_q && span_ready && !stop),
      .in_ready (range_in_ready),
      .in_data  (range_in),
      .out_valid(range_valid),
      .out_ready(range_ready || stop),
      .out_data (range),
      .count    ()                                      // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // UNPACK
  cmb_dma_unpack #(
      .LANES_OUT(UNPACK_LANES)
  ) u_unpack (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .chan_major      (chan_major),
      .range_valid     (range_valid),
      .range_ready     (range_ready),
      .range_end       (range.end_of_job),
      .range_first_word(range.first_word),
      .range_last_word (range.last_word),
      .range_last_beat (range.last_beat),
      .range_row       (range.row),
      .range_row_ok    (range.row_ok),
      .range_frame_col (range.frame_col),
      .beat_valid      (evt_beat_valid),
      .beat_ready      (evt_beat_ready),
      .beat_data       (evt_beat_data),
      .out_ready       (unpack_ready),
      .out_valid       (unpack_valid),
      .out_events      (unpack_events),
      .out_count       (unpack_count),
      .out_end         (unpack_end)
  );

  // BUFFER WRITES
  cmb_dma_evtbuf #(
      .LANES_IN(UNPACK_LANES)
  ) u_evtbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .stop          (stop),
      .start         (write_start && !head.dw),
      .buf_bank      (head.buf_bank),
      .buf_banks_log2(head.buf_banks_log2),
      .complete      (buf_complete),
      .drained       (buf_drained),
      .stopped       (buf_stopped),
      .overflow      (buf_overflow),
      .events        (buf_events),
      .in_valid      (unpack_valid && writing_q && !head.dw),
      .in_ready      (buf_ready),
      .in_events     (unpack_events),
      .in_count      (unpack_count),
      .in_end        (unpack_end),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_bank       (wr_bank),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data)
  );

  // DEPTHWISE SCATTER
  // Bit 0 of the job's buffer bank picks the half of every per-PE bank.
  cmb_dma_scatter #(
      .LANES_IN(UNPACK_LANES),
      .BANKS   (PE_BANKS)
  ) u_scatter (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .stop       (stop),
      .start      (write_start && head.dw),
      .half       (head.buf_bank[0]),
      .slices     (head.slices),
      .complete   (scatter_complete),
      .drained    (scatter_drained),
      .stopped    (scatter_stopped),
      .overflow   (scatter_overflow),
      .events     (scatter_events),
      .in_valid   (unpack_valid && writing_q && head.dw),
      .in_ready   (scatter_ready),
      .in_events  (unpack_events),
      .in_count   (unpack_count),
      .in_end     (unpack_end),
      .wr_valid   (pe_wr_valid),
      .wr_ready   (pe_wr_ready),
      .wr_addr    (pe_wr_addr),
      .wr_data    (pe_wr_data),
      .wr_region  (pe_wr_region)
  );

  // Events of the next job wait in the unpacker until its writer has been started.
  assign unpack_ready = writing_q && (head.dw ? scatter_ready : buf_ready);
  assign error = buf_overflow || scatter_overflow;

  // JOBS IN FLIGHT
  // A second job is taken while the first is still loading, so that its pointer entries and
  // packets are read while the first one's packets stream. The writers take jobs in order.
  // A job goes straight to an idle pointer reader, and otherwise waits in the pending register.
  assign job_ready = job_in_ready && !pending_q && !stop;
  assign ptr_start = (pending_q || start) && !ptr_busy && !stop;
  assign ptr_job = pending_q ? pending_job_q : job;
  assign ptr_ahead = pending_q ? pending_ahead_q : head_valid;
  assign job_in = '{
          tag: job.tag,
          dw: depthwise,
          buf_bank: job.buf_bank,
          buf_banks_log2: job.buf_banks_log2,
          slices: job_slices
      };

  // Slices of the layer, ceil(out_c / 36 PE_BANKS) up to DW_REGIONS
  always_comb begin
    job_slices = DW_SLICES_W'(1);
    for (int s = 1; s < DW_REGIONS; s++) begin
      if (out_c > 16'(s * CH_PER_PE * PE_BANKS)) job_slices = DW_SLICES_W'(s + 1);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(job_rec_t)),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (start),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(head_valid),
      .out_ready(finish),
      .out_data (head),
      .count    ()                  // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending_q       <= 1'b0;
      pending_job_q   <= '0;
      pending_ahead_q <= 1'b0;
      frame_row_q     <= '0;
      frame_col_q     <= '0;
    end else begin
      if (start && !ptr_start) begin
        pending_q       <= 1'b1;
        pending_job_q   <= job;
        pending_ahead_q <= head_valid;
      end else if (ptr_start) begin
        pending_q <= 1'b0;
      end
      if (ptr_start) begin
        frame_row_q <= ptr_job.frame_row;
        frame_col_q <= ptr_job.frame_col;
      end
    end
  end

  // WRITER
  // On a stop the head job ends once no word of it waits for a bank, and a job behind it ends
  // at once, each with a failed completion. A tile that was stopped fails even if stop falls
  // before it ends, because its writer has dropped the events it staged.
  assign write_start = head_valid && !writing_q && !stop;
  assign head_complete = writing_q && (head.dw ? scatter_complete : buf_complete);
  assign head_drained = !writing_q || (head.dw ? scatter_drained : buf_drained);
  assign head_stopped = stop || (writing_q && (head.dw ? scatter_stopped : buf_stopped));
  assign finish        = head_valid && (!done_valid_q || done_ready)
                         && (head_stopped ? head_drained : head_complete);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      writing_q        <= 1'b0;
      done_valid_q     <= 1'b0;
      done_q           <= '0;
    end else begin
      if (finish) begin
        writing_q <= 1'b0;
      end else if (write_start) begin
        writing_q <= 1'b1;
      end

      if (finish) begin
        done_valid_q <= 1'b1;
        done_q <= '{
            kind: JOB_ELOAD,
            tag: head.tag,
            events: !writing_q ? '0 : (head.dw ? scatter_events : buf_events),
            error: head_stopped,
            err_cause: ERR_NONE,
            err_chan: CHAN_NONE,
            err_addr: '0
        };
      end else if (done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  assign busy       = head_valid || done_valid_q;
  assign done_valid = done_valid_q;
  assign done       = done_q;

  // LOAD PROGRESS
  // The streams of a depthwise tile may start while it loads, and read only the words counted
  // here for their region. A half's counts restart when its next load is taken, which the
  // command processor does only after every stream has left the half.
  logic [1:0][PE_BANKS-1:0][DW_REGIONS-1:0][EVT_AW-1:0] words_q;
  logic [1:0]                           loaded_q;
  logic [PE_BANKS-1:0]                  written_q;
  logic [PE_BANKS-1:0]                  written_half_q;
  logic [PE_BANKS-1:0][DW_REGION_W-1:0] written_region_q;

  // The bank grants arrive late in the cycle, so a write is counted in the cycle after it. A
  // bank is written at most every other cycle, so its count is current at its next write, and
  // the last write is counted no later than the half is marked loaded.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written_q <= '0;
    end else begin
      written_q <= pe_wr_valid & pe_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < PE_BANKS; b++) begin
      written_half_q[b]   <= pe_wr_addr[b][EVT_AW-1];
      written_region_q[b] <= pe_wr_region[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      words_q  <= '0;
      loaded_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (start && depthwise && (job.buf_bank[0] == 1'(h))) begin
          words_q[h]  <= '0;
          loaded_q[h] <= 1'b0;
        end else begin
          for (int b = 0; b < PE_BANKS; b++) begin
            if (written_q[b] && (written_half_q[b] == 1'(h))) begin
              words_q[h][b][written_region_q[b]] <= words_q[h][b][written_region_q[b]] + 1'b1;
            end
          end
          if (finish && head_complete && head.dw && (head.buf_bank[0] == 1'(h))) begin
            loaded_q[h] <= 1'b1;
          end
        end
      end
    end
  end

  assign pe_words  = words_q;
  assign pe_loaded = loaded_q;

endmodule
