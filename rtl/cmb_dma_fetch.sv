// Command and descriptor fetch: beats straight to the command processor.
module cmb_dma_fetch
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // JOB
    input  logic          start,
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_job_t  job,         // the engine reads its own fields only
    // verilator lint_on UNUSEDSIGNAL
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

    // FETCHED BEATS
    output logic              fetch_valid,
    output logic [AXI_DW-1:0] fetch_data,
    output logic              fetch_last
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DONE
  } state_e;

  state_e                 state_q;
  logic      [       3:0] tag_q;
  logic      [AXI_AW-5:0] beat_q;
  logic      [       7:0] beats_q;
  logic      [       7:0] left_q;  // beats still to come
  logic                   failed_q;
  logic                   deferred_q;
  cmb_err_e               err_cause_q;  // first failing burst of a deferred job
  cmb_chan_e              err_chan_q;
  logic      [AXI_AW-1:0] err_addr_q;
  logic                   run_valid;
  logic                   run_ready;
  logic                   run_sent_q;
  logic                   beat_taken;

  // BURSTS
  assign run_valid = (state_q == S_RUN) && !run_sent_q && (left_q != '0);

  cmb_dma_burst #(
      .RUN_W(8)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (beat_q),
      .run_beats(beats_q),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len)
  );

  // BEATS
  // The command processor takes every fetched beat, so the channel never stalls.
  assign beat_ready  = 1'b1;
  assign beat_taken  = beat_valid && (state_q == S_RUN);
  assign fetch_valid = beat_taken;
  assign fetch_data  = beat_data;
  assign fetch_last  = beat_taken && (left_q == 8'd1);

  // JOB STATE
  // A deferred job that meets an error still issues its remaining bursts and takes every beat.
  // Its beats go to the command processor as they come, and the done carries the error.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q     <= S_IDLE;
      tag_q       <= '0;
      beat_q      <= '0;
      beats_q     <= '0;
      left_q      <= '0;
      failed_q    <= 1'b0;
      deferred_q  <= 1'b0;
      err_cause_q <= ERR_NONE;
      err_chan_q  <= CHAN_NONE;
      err_addr_q  <= '0;
      run_sent_q  <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q     <= S_RUN;
            tag_q       <= job.tag;
            beat_q      <= job.addr[AXI_AW-1:4];
            beats_q     <= job.beats;
            left_q      <= job.beats;
            failed_q    <= 1'b0;
            deferred_q  <= job.deferred;
            err_cause_q <= ERR_NONE;
            err_chan_q  <= CHAN_NONE;
            err_addr_q  <= '0;
            run_sent_q  <= 1'b0;
          end
        end
        S_RUN: begin
          if (run_valid && run_ready) begin
            run_sent_q <= 1'b1;
          end
          if (beat_taken) begin
            left_q <= left_q - 1'b1;
          end
          if (beat_taken && beat_error && (err_cause_q == ERR_NONE)) begin
            err_cause_q <= beat_cause;
            err_chan_q  <= beat_chan;
            err_addr_q  <= beat_addr;
          end
          if (stop) begin
            state_q  <= S_DONE;
            failed_q <= 1'b1;
          end else if ((left_q == '0) || fetch_last) begin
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
  assign deferred = busy && deferred_q;
  assign done_valid = (state_q == S_DONE);
  assign done = '{
          kind: JOB_FETCH,
          tag: tag_q,
          events: '0,
          error: failed_q || (err_cause_q != ERR_NONE),
          err_cause: err_cause_q,
          err_chan: err_chan_q,
          err_addr: err_addr_q
      };

endmodule
