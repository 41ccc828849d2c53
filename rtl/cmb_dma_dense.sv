// Dense input load: strided row runs of an HWC tensor, read as beats and handed to dense ingest.
module cmb_dma_dense
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // LAYER
    input logic [       31:0] row_stride,
    input logic [       31:0] pixel_bytes,  // a power of two
    input logic [EV_CHAN_W:0] in_c,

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

    // READS
    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [AXI_AW-1:0] ar_addr,
    output logic [       7:0] ar_len,
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [AXI_DW-1:0] beat_data,

    cmb_dense_if.dma dense
);

  localparam int RUN_W = 20;
  localparam int ROWS_DEPTH = MAX_OUTSTANDING;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SCALE,
    S_ROWS,
    S_END,
    S_WAIT,
    S_DONE
  } state_e;

  // Row run as the beat side sees it.
  typedef struct packed {
    logic                  end_of_job;
    logic signed [RUN_W:0] offset;      // run byte index of byte 0 of the first beat
    logic [RUN_W-1:0]      run_bytes;
    logic [RUN_W-1:0]      last_beat;   // beats less one
    logic [EV_ROW_W-1:0]   row;
    logic [EV_COL_W-1:0]   col;
  } run_t;

  state_e                   state_q;
  logic        [       3:0] tag_q;
  logic                     failed_q;
  logic        [AXI_AW-1:0] run_start_q;  // first byte of the current row run
  logic        [AXI_AW-1:0] stride_q;
  logic        [      15:0] scale_q;  // rows still to add to the start address
  logic        [      15:0] row_q;
  logic        [      15:0] row_last_q;
  logic        [      15:0] col_first_q;
  logic        [ RUN_W-1:0] run_bytes_q;
  logic        [ RUN_W-1:0] run_last_q;  // run bytes less one
  logic signed [      15:0] frame_row_q;
  logic signed [      15:0] frame_col_q;
  logic                     empty_job;
  logic        [      15:0] job_cols;

  // PIXEL SIZE
  logic        [       3:0] pixel_log2;

  always_comb begin
    pixel_log2 = '0;
    for (int b = 0; b < 16; b++) begin
      if (pixel_bytes[b]) pixel_log2 = 4'(b);
    end
  end

  // ROW RUNS
  logic               run_valid;
  logic               run_ready;
  logic               rec_ready;
  logic               rec_push;
  logic               run_held_q;  // offered and refused in the last cycle
  run_t               rec_in;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [16:0] frame_row_rel;  // inside the frame, by the job
  logic signed [16:0] frame_col_rel;
  // verilator lint_on UNUSEDSIGNAL

  assign frame_row_rel = signed'({1'b0, row_q}) - 17'(frame_row_q);
  assign frame_col_rel = signed'({1'b0, col_first_q}) - 17'(frame_col_q);
  // A run offered before a stop stays offered until the flush, while the job ends at once. The
  // burst former takes nothing while stop is high.
  assign run_valid     = ((state_q == S_ROWS) && rec_ready && !stop) || (stop && run_held_q);
  assign rec_push      = (run_valid && run_ready) || ((state_q == S_END) && rec_ready && !stop);

  always_comb begin
    rec_in            = '0;
    rec_in.end_of_job = (state_q == S_END);
    rec_in.offset     = -(RUN_W + 1)'(run_start_q[3:0]);
    rec_in.run_bytes  = run_bytes_q;
    rec_in.last_beat  = (RUN_W'(run_start_q[3:0]) + run_last_q) >> 4;
    rec_in.row        = frame_row_rel[EV_ROW_W-1:0];
    rec_in.col        = frame_col_rel[EV_COL_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_held_q <= 1'b0;
    end else begin
      run_held_q <= run_valid && !run_ready;
    end
  end

  cmb_dma_burst #(
      .RUN_W(RUN_W + 1)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (run_start_q[AXI_AW-1:4]),
      .run_beats((RUN_W + 1)'(rec_in.last_beat) + 1'b1),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len)
  );

  // BEAT SIDE
  logic                       rec_valid;
  logic                       rec_pop;
  run_t                       rec;
  logic        [   RUN_W-1:0] beat_q;
  logic                       beat_take;
  logic                       out_free;
  logic                       out_load;
  logic                       out_valid_q;
  logic        [  AXI_DW-1:0] out_data_q;
  logic signed [     RUN_W:0] out_offset_q;
  logic        [   RUN_W-1:0] out_run_bytes_q;
  logic        [EV_ROW_W-1:0] out_row_q;
  logic        [EV_COL_W-1:0] out_col_q;
  logic                       out_end_q;  // the end of the job, no data

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(run_t)),
      .DEPTH(ROWS_DEPTH)
  ) u_runs (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (rec_push),
      .in_ready (rec_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_pop || stop),
      .out_data (rec),
      .count    ()                  // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_free   = !out_valid_q || dense.ready;
  assign out_load   = rec_valid && !stop && (rec.end_of_job || beat_valid) && out_free;
  assign beat_take  = out_load && !rec.end_of_job;
  assign beat_ready = beat_take;
  assign rec_pop    = out_load && (rec.end_of_job || (beat_q == rec.last_beat));

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      beat_q <= '0;
    end else if (rec_pop) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // BEAT OUT
  // The read side drops its beats on a stop, so a beat is offered to ingest from a register of
  // its own. A beat offered before the stop stays offered until ingest takes it or the flush
  // comes. The job does not wait for it, because ingest stops taking beats once its staging
  // fills, and the flush follows the DMA's idle. Nothing new is loaded once stop has risen.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q      <= beat_data;
      out_offset_q    <= rec.offset + (RUN_W + 1)'({beat_q, 4'h0});
      out_run_bytes_q <= rec.run_bytes;
      out_row_q       <= rec.row;
      out_col_q       <= rec.col;
      out_end_q       <= rec.end_of_job;
    end
  end

  assign dense.valid          = out_valid_q;
  assign dense.data           = out_data_q;
  assign dense.offset         = out_offset_q;
  assign dense.run_bytes      = out_run_bytes_q;
  assign dense.row            = out_row_q;
  assign dense.col            = out_col_q;
  assign dense.empty          = out_end_q;
  assign dense.last           = out_end_q;

  // INGEST JOB
  assign dense.start          = start;
  assign dense.stop           = stop;
  assign dense.buf_bank       = job.buf_bank;
  assign dense.buf_banks_log2 = job.buf_banks_log2;
  assign dense.in_c           = in_c;
  assign dense.pixel_log2     = pixel_log2;
  assign error                = dense.overflow;

  // JOB STATE
  // The start address is scaled by the first row with one shift-and-add step a cycle.
  assign empty_job            = (job.row_first > job.row_last) || (job.col_first > job.col_last);
  assign job_cols             = job.col_last - job.col_first + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q     <= S_IDLE;
      tag_q       <= '0;
      failed_q    <= 1'b0;
      run_start_q <= '0;
      stride_q    <= '0;
      scale_q     <= '0;
      row_q       <= '0;
      row_last_q  <= '0;
      col_first_q <= '0;
      run_bytes_q <= '0;
      run_last_q  <= '0;
      frame_row_q <= '0;
      frame_col_q <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q     <= empty_job ? S_END : S_SCALE;
            tag_q       <= job.tag;
            failed_q    <= 1'b0;
            run_start_q <= job.addr + (AXI_AW'(job.col_first) << pixel_log2);
            stride_q    <= AXI_AW'(row_stride);
            scale_q     <= job.row_first;
            row_q       <= job.row_first;
            row_last_q  <= job.row_last;
            col_first_q <= job.col_first;
            run_bytes_q <= RUN_W'(job_cols) << pixel_log2;
            run_last_q  <= (RUN_W'(job_cols) << pixel_log2) - 1'b1;
            frame_row_q <= job.frame_row;
            frame_col_q <= job.frame_col;
          end
        end
        S_SCALE: begin
          if (scale_q == '0) begin
            state_q <= S_ROWS;
          end else begin
            if (scale_q[0]) run_start_q <= run_start_q + stride_q;
            scale_q  <= scale_q >> 1;
            stride_q <= stride_q << 1;
          end
        end
        S_ROWS: begin
          if (stop) begin
            state_q  <= S_DONE;
            failed_q <= 1'b1;
          end else if (run_valid && run_ready) begin
            run_start_q <= run_start_q + AXI_AW'(row_stride);
            row_q       <= row_q + 1'b1;
            if (row_q == row_last_q) state_q <= S_END;
          end
        end
        S_END: begin
          if (stop) begin
            state_q  <= S_DONE;
            failed_q <= 1'b1;
          end else if (rec_push) begin
            state_q <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (stop) begin
            state_q  <= S_DONE;
            failed_q <= 1'b1;
          end else if (dense.complete && !rec_valid && !out_valid_q) begin
            state_q <= S_DONE;
          end
        end
        S_DONE: begin
          if (done_ready) state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = (state_q != S_IDLE);
  assign done_valid = (state_q == S_DONE);
  assign done = '{
          kind: JOB_DLOAD,
          tag: tag_q,
          events: dense.events,
          error: failed_q,
          err_cause: ERR_NONE,
          err_chan: CHAN_NONE,
          err_addr: '0
      };

endmodule
