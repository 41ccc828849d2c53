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
    output logic          done_valid,
    input  logic          done_ready,
    output cmb_dma_done_t done,

    // READS
    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [AXI_AW-1:0] ar_addr,
    output logic [       7:0] ar_len,
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [AXI_DW-1:0] beat_data,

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

  state_e              state_q;
  logic   [       3:0] tag_q;
  logic   [AXI_AW-5:0] beat_q;
  logic   [       7:0] beats_q;
  logic   [       7:0] left_q;  // beats still to come
  logic                failed_q;
  logic                run_valid;
  logic                run_ready;
  logic                run_sent_q;
  logic                beat_taken;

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
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q    <= S_IDLE;
      tag_q      <= '0;
      beat_q     <= '0;
      beats_q    <= '0;
      left_q     <= '0;
      failed_q   <= 1'b0;
      run_sent_q <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q    <= S_RUN;
            tag_q      <= job.tag;
            beat_q     <= job.addr[AXI_AW-1:4];
            beats_q    <= job.beats;
            left_q     <= job.beats;
            failed_q   <= 1'b0;
            run_sent_q <= 1'b0;
          end
        end
        S_RUN: begin
          if (run_valid && run_ready) begin
            run_sent_q <= 1'b1;
          end
          if (beat_taken) begin
            left_q <= left_q - 1'b1;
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
  assign done_valid = (state_q == S_DONE);
  assign done = '{
          kind: JOB_FETCH,
          tag: tag_q,
          events: '0,
          error: failed_q,
          err_cause: ERR_NONE,
          err_chan: CHAN_NONE,
          err_addr: '0
      };

endmodule
