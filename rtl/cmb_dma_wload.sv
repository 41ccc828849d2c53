// Weight and parameter load: 16-byte beats to 36-byte words, multicast to the PE weight banks.
module cmb_dma_wload
  import cmb_pkg::AXI_AW, cmb_pkg::AXI_DW, cmb_pkg::WGT_AW, cmb_pkg::WGT_WORD_W;
  import cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_dma_done_t, cmb_pkg::cmb_err_e, cmb_pkg::cmb_chan_e;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic          start,
    input  cmb_dma_job_t  job,
    output logic          busy,
    output logic          deferred,    // the running job keeps its AXI errors to its done
    output logic          done_valid,
    input  logic          done_ready,
    output cmb_dma_done_t done,

    // READS
    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic      [AXI_AW-1:0] ar_addr,
    output logic      [       7:0] ar_len,
    input  logic                   beat_valid,
    output logic                   beat_ready,
    input  logic      [AXI_DW-1:0] beat_data,
    input  logic                   beat_error,
    input  cmb_err_e               beat_cause,
    input  cmb_chan_e              beat_chan,
    input  logic      [AXI_AW-1:0] beat_addr,   // start of the beat's burst

    // WEIGHT BANKS
    output logic                  wgt_valid,
    input  logic                  wgt_ready,
    output logic [    NUM_PE-1:0] wgt_pe_mask,
    output logic                  wgt_sub,
    output logic [    WGT_AW-1:0] wgt_addr,
    output logic [WGT_WORD_W-1:0] wgt_wdata
);

  import cmb_pkg::*;

  localparam int WORDS_W = 21;  // words of the image, up to 16 PEs x 65535
  localparam int BEATS_W = 24;
  localparam int IMAGE_PE_W = 5;
  localparam int MAX_COPIES = 8;
  localparam int PHASES = 9;  // 9 beats carry 4 words

  typedef enum logic [2:0] {
    S_IDLE,
    S_WORDS,
    S_BEATS,
    S_RUN,
    S_DONE
  } state_e;

  typedef struct packed {
    logic [NUM_PE-1:0]     pe_mask;
    logic [WGT_AW-1:0]     addr;
    logic [WGT_WORD_W-1:0] data;
  } wword_t;

  state_e                        state_q;
  // verilator lint_off UNUSEDSIGNAL
  cmb_dma_job_t                  job_q;  // the engine reads its own fields only
  // verilator lint_on UNUSEDSIGNAL
  logic                          failed_q;
  cmb_err_e                      err_cause_q;  // first failing burst of a deferred job
  cmb_chan_e                     err_chan_q;
  logic         [    AXI_AW-1:0] err_addr_q;
  logic         [IMAGE_PE_W-1:0] image_pes;
  logic         [   WORDS_W-1:0] total_words_q;
  logic         [   BEATS_W-1:0] total_beats_q;
  logic                          run_valid;
  logic                          run_ready;
  logic                          run_sent_q;
  logic                          run_held_q;  // offered and refused in the last cycle

  logic         [           3:0] phase_q;
  logic         [    AXI_DW-1:0] older_q;  // beat before last
  logic         [    AXI_DW-1:0] last_q;
  logic         [  3*AXI_DW-1:0] window;
  logic                          word_ends;  // this beat completes a word
  logic         [           1:0] word_slot;
  logic         [WGT_WORD_W-1:0] word_data;
  logic                          beat_taken;
  logic                          word_skipped;  // no PE of the array takes it
  logic                          word_written;
  logic         [   WORDS_W-1:0] words_made_q;
  logic         [   WORDS_W-1:0] words_written_q;
  logic         [          15:0] word_index_q;  // within the image PE
  logic         [           3:0] image_pe_q;
  logic         [    NUM_PE-1:0] pe_mask;

  logic                          out_in_ready;
  logic                          out_valid;
  wword_t                        out_in;
  wword_t                        out_word;
  logic                          push;
  logic                          wgt_held_q;  // offered and refused in the last cycle
  logic                          wgt_waiting;

  assign image_pes = (job_q.image_pes == '0) ? 5'd16 : job_q.image_pes;

  // BURSTS
  // The run is not offered during a stop, and one offered before it stays until the flush.
  assign run_valid = ((state_q == S_RUN) && !run_sent_q && (total_beats_q != '0) && !stop)
                     || (stop && run_held_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_held_q <= 1'b0;
    end else begin
      run_held_q <= run_valid && !run_ready;
    end
  end

  cmb_dma_burst #(
      .RUN_W(BEATS_W)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (job_q.addr[AXI_AW-1:4]),
      .run_beats(total_beats_q),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len)
  );

  // BEATS TO WORDS
  // Word m of each 9-beat group starts 4m bytes into beat 2m and is complete
  // with beat 2m + 2, so it is read from the last three beats at offset 4m.
  assign window     = {beat_data, last_q, older_q};
  assign word_ends  = (phase_q != '0) && !phase_q[0] && (words_made_q != total_words_q);
  assign word_slot  = 2'(phase_q[3:1] - 1'b1);
  assign word_data  = window[32*word_slot+:WGT_WORD_W];

  assign beat_ready = (state_q == S_RUN) && (!word_ends || out_in_ready);
  assign beat_taken = beat_valid && beat_ready;
  assign push       = beat_taken && word_ends && (pe_mask != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || (state_q == S_IDLE)) begin
      phase_q      <= '0;
      older_q      <= '0;
      last_q       <= '0;
      words_made_q <= '0;
      word_index_q <= '0;
      image_pe_q   <= '0;
    end else if (beat_taken) begin
      phase_q <= (phase_q == 4'(PHASES - 1)) ? '0 : phase_q + 1'b1;
      older_q <= last_q;
      last_q  <= beat_data;
      if (word_ends) begin
        words_made_q <= words_made_q + 1'b1;
        if (word_index_q == job_q.words - 1'b1) begin
          word_index_q <= '0;
          image_pe_q   <= image_pe_q + 1'b1;
        end else begin
          word_index_q <= word_index_q + 1'b1;
        end
      end
    end
  end

  // MULTICAST
  // Image PE p goes to PEs p + k G for every k below the copy count. PEs past
  // the array do not exist and drop out of the mask.
  always_comb begin
    pe_mask = '0;
    for (int k = 0; k < MAX_COPIES; k++) begin
      for (int q = 0; q < NUM_PE; q++) begin
        if ((k < int'(job_q.copies)) && (int'(image_pe_q) + k * int'(image_pes) == q)) begin
          pe_mask[q] = 1'b1;
        end
      end
    end
  end

  // WORD QUEUE
  assign out_in = '{
          pe_mask: pe_mask,
          addr: job_q.dst_addr + word_index_q[WGT_AW-1:0],
          data: word_data
      };

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(wword_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(wgt_ready || (stop && !wgt_held_q)),
      .out_data (out_word),
      .count    ()                                     // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // On a stop the word already offered stays until its bank takes it, which a refused write gets
  // within a cycle. The words queued behind it are dropped, so a flush finds the queue empty.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wgt_held_q <= 1'b0;
    end else begin
      wgt_held_q <= wgt_waiting;
    end
  end

  assign wgt_valid    = out_valid && (!stop || wgt_held_q);
  assign wgt_waiting  = wgt_valid && !wgt_ready;
  assign wgt_pe_mask  = out_word.pe_mask;
  assign wgt_sub      = job_q.sub;
  assign wgt_addr     = out_word.addr;
  assign wgt_wdata    = out_word.data;
  assign word_skipped = beat_taken && word_ends && (pe_mask == '0);
  assign word_written = wgt_valid && wgt_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || (state_q == S_IDLE)) begin
      words_written_q <= '0;
    end else begin
      words_written_q <= words_written_q + WORDS_W'(word_skipped) + WORDS_W'(word_written);
    end
  end

  // JOB STATE
  // A deferred job that meets an error still issues its remaining bursts and takes every beat,
  // and its words are written as they come. The layer they belong to is reported as failed
  // before it runs, so they are never read.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q       <= S_IDLE;
      job_q         <= '0;
      failed_q      <= 1'b0;
      err_cause_q   <= ERR_NONE;
      err_chan_q    <= CHAN_NONE;
      err_addr_q    <= '0;
      run_sent_q    <= 1'b0;
      total_words_q <= '0;
      total_beats_q <= '0;
    end else begin
      if (beat_taken && beat_error && (err_cause_q == ERR_NONE)) begin
        err_cause_q <= beat_cause;
        err_chan_q  <= beat_chan;
        err_addr_q  <= beat_addr;
      end

      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q     <= S_WORDS;
            job_q       <= job;
            failed_q    <= 1'b0;
            err_cause_q <= ERR_NONE;
            err_chan_q  <= CHAN_NONE;
            err_addr_q  <= '0;
            run_sent_q  <= 1'b0;
          end
        end
        S_WORDS: begin
          state_q       <= S_BEATS;
          total_words_q <= WORDS_W'(job_q.words) * WORDS_W'(image_pes);
        end
        S_BEATS: begin
          state_q       <= S_RUN;
          total_beats_q <= (BEATS_W'(total_words_q) * BEATS_W'(PHASES) + BEATS_W'(3)) >> 2;
        end
        S_RUN: begin
          if (run_valid && run_ready) begin
            run_sent_q <= 1'b1;
          end
          if (stop) begin
            failed_q <= 1'b1;
            if (!wgt_waiting) begin
              state_q <= S_DONE;
            end
          end else if (words_written_q == total_words_q) begin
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
  assign deferred = busy && job_q.deferred;
  assign done_valid = (state_q == S_DONE);
  assign done = '{
          kind: JOB_WLOAD,
          tag: job_q.tag,
          events: '0,
          error: failed_q || (err_cause_q != ERR_NONE),
          err_cause: err_cause_q,
          err_chan: err_chan_q,
          err_addr: err_addr_q
      };

endmodule
