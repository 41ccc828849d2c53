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

    // JOB
    input  logic          start,
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_job_t  job,         // the engine reads its own fields only
    // verilator lint_on UNUSEDSIGNAL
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
    output logic [PE_BANKS-1:0][          10:0] pe_events
);

  localparam int UNPACK_LANES = 16;
  localparam int COUNT_W = $clog2(UNPACK_LANES + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DONE
  } state_e;

  // Range as the unpacker sees it: where the data starts and ends in its beats.
  typedef struct packed {
    logic                end_of_job;
    logic [1:0]          first_word;
    logic [1:0]          last_word;
    logic [31:0]         last_beat;   // beats less one
    logic [EV_ROW_W-1:0] row;
    logic                row_ok;
  } range_t;

  state_e                               state_q;
  logic        [             3:0]       tag_q;
  logic                                 failed_q;
  logic signed [            15:0]       frame_row_q;
  logic signed [            15:0]       frame_col_q;

  logic                                 seg_valid;
  logic                                 seg_ready;
  logic        [      AXI_AW-1:2]       seg_addr;
  logic        [            32:0]       seg_words;
  logic        [            15:0]       seg_row;
  logic                                 seg_end;
  logic                                 ptr_busy;

  logic                                 span_valid_q;
  logic                                 span_end_q;
  logic        [      AXI_AW-5:0]       span_first_q;
  logic        [      AXI_AW-5:0]       span_before_q;  // the beat before the first
  logic        [      AXI_AW-1:2]       span_last_q;  // last word of the segment
  logic        [             1:0]       span_first_word_q;
  logic        [    EV_ROW_W-1:0]       span_row_q;
  logic                                 span_row_ok_q;
  logic                                 span_ready;
  logic        [            31:0]       span_last_beat;
  logic        [            31:0]       span_beats;
  logic signed [            16:0]       seg_frame_row;
  logic                                 run_valid;
  logic                                 run_ready;
  logic                                 range_in_ready;
  range_t                               range_in;
  logic                                 range_valid;
  logic                                 range_ready;
  range_t                               range;

  logic                                 unpack_valid;
  logic                                 unpack_ready;
  cmb_event_t  [UNPACK_LANES-1:0]       unpack_events;
  logic        [     COUNT_W-1:0]       unpack_count;
  logic                                 unpack_end;
  logic                                 buf_ready;
  logic                                 buf_complete;
  logic                                 buf_overflow;
  logic        [            15:0]       buf_events;
  logic                                 dw_q;
  logic                                 scatter_ready;
  logic                                 scatter_complete;
  logic                                 scatter_drained;
  logic                                 scatter_overflow;
  logic        [            15:0]       scatter_events;
  logic        [    PE_BANKS-1:0][10:0] scatter_bank_events;

  // POINTER TABLE
  cmb_dma_ptr u_ptr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .stop      (stop),
      .start     (start),
      .job       (job),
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
          row_ok: span_row_ok_q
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
      .frame_col       (frame_col_q),
      .range_valid     (range_valid),
      .range_ready     (range_ready),
      .range_end       (range.end_of_job),
      .range_first_word(range.first_word),
      .range_last_word (range.last_word),
      .range_last_beat (range.last_beat),
      .range_row       (range.row),
      .range_row_ok    (range.row_ok),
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
      .start         (start && !depthwise),
      .buf_bank      (job.buf_bank),
      .buf_banks_log2(job.buf_banks_log2),
      .complete      (buf_complete),
      .overflow      (buf_overflow),
      .events        (buf_events),
      .in_valid      (unpack_valid && !dw_q),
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
      .start      (start && depthwise),
      .half       (job.buf_bank[0]),
      .complete   (scatter_complete),
      .drained    (scatter_drained),
      .overflow   (scatter_overflow),
      .events     (scatter_events),
      .bank_events(scatter_bank_events),
      .in_valid   (unpack_valid && dw_q),
      .in_ready   (scatter_ready),
      .in_events  (unpack_events),
      .in_count   (unpack_count),
      .in_end     (unpack_end),
      .wr_valid   (pe_wr_valid),
      .wr_ready   (pe_wr_ready),
      .wr_addr    (pe_wr_addr),
      .wr_data    (pe_wr_data)
  );

  assign unpack_ready = dw_q ? scatter_ready : buf_ready;
  assign pe_events    = dw_q ? scatter_bank_events : '0;

  assign error = buf_overflow || scatter_overflow;

  // JOB STATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q     <= S_IDLE;
      tag_q       <= '0;
      failed_q    <= 1'b0;
      frame_row_q <= '0;
      frame_col_q <= '0;
      dw_q        <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q     <= S_RUN;
            tag_q       <= job.tag;
            failed_q    <= 1'b0;
            frame_row_q <= job.frame_row;
            frame_col_q <= job.frame_col;
            dw_q        <= depthwise;
          end
        end
        S_RUN: begin
          if (stop) begin
            if (!dw_q || scatter_drained) begin
              state_q  <= S_DONE;
              failed_q <= 1'b1;
            end
          end else if ((dw_q ? scatter_complete : buf_complete) && !ptr_busy) begin
            state_q <= S_DONE;
          end
        end
        S_DONE: begin
          if (done_ready) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = (state_q != S_IDLE);
  assign done_valid = (state_q == S_DONE);
  assign done = '{
          kind: JOB_ELOAD,
          tag: tag_q,
          events: dw_q ? scatter_events : buf_events,
          error: failed_q,
          err_cause: ERR_NONE,
          err_chan: CHAN_NONE,
          err_addr: '0
      };

endmodule
