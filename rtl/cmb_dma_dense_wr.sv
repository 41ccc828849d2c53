// Dense output store: the bytes of a vector stream written as bursts of whole and partial beats.
module cmb_dma_dense_wr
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

    // VECTOR BEATS
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [   AXI_DW-1:0] in_data,
    input  logic [AXI_STRBW-1:0] in_strb,

    // AXI WRITE CHANNELS
    output logic [   AXI_AW-1:0] awaddr,
    output logic [          7:0] awlen,
    output logic                 awvalid,
    input  logic                 awready,
    output logic [   AXI_DW-1:0] wdata,
    output logic [AXI_STRBW-1:0] wstrb,
    output logic                 wlast,
    output logic                 wvalid,
    input  logic                 wready,
    input  logic                 bvalid,   // responses of this channel only
    input  logic [          1:0] bresp,

    // STATUS
    output logic                  error,
    output cmb_err_e              error_cause,
    output logic     [AXI_AW-1:0] error_addr,
    output logic                  idle
);

  localparam int RUN_W = 13;  // beats of up to 4,096 channels, and one more
  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [OUT_W-1:0] OUT_MAX = OUT_W'(MAX_OUTSTANDING);

  typedef enum logic [1:0] {
    S_IDLE,
    S_RUN,
    S_DONE
  } state_e;

  state_e                state_q;
  logic     [       3:0] tag_q;
  logic                  failed_q;
  logic                  run_given_q;
  logic     [ OUT_W-1:0] outstanding_q;
  logic                  error_q;
  cmb_err_e              error_cause_q;
  logic     [AXI_AW-1:0] error_addr_q;

  // ADDRESS BURSTS
  logic     [AXI_AW-5:0] job_beat_q;
  logic     [ RUN_W-1:0] run_beats_q;
  logic     [ RUN_W-1:0] issued_q;  // beats whose address is out
  logic                  run_valid;
  logic                  run_ready;
  logic     [ RUN_W-1:0] run_beats;
  logic                  aw_room;
  logic                  aw_valid_raw;
  logic                  aw_fire;
  logic                  len_ready;
  logic                  addr_ready;
  logic                  halt;
  logic                  halted;  // this job has seen a halt
  logic                  aw_waiting_q;  // offered last cycle and not taken

  assign halt      = stop || error_q;
  assign halted    = halt || failed_q;
  assign run_beats = RUN_W'((job.bytes + 16'd15) >> 4);
  assign run_valid = (state_q == S_RUN) && !run_given_q;
  assign aw_room   = (outstanding_q != OUT_MAX) && len_ready && addr_ready;

  // A halt reaches the burst former only between bursts, so that an offered address is held
  // until AWREADY. The halt is kept until the next job to avoid resuming the run if stop falls
  // before the flush. Only a handshake fills the room, so it cannot shrink while an address waits.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= awvalid && !awready;
    end
  end

  cmb_dma_burst #(
      .RUN_W(RUN_W)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || start),
      .stop     ((halted && !aw_waiting_q) || !aw_room),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (job_beat_q),
      .run_beats(run_beats_q),
      .ar_valid (aw_valid_raw),
      .ar_ready (awready),
      .ar_addr  (awaddr),
      .ar_len   (awlen)
  );

  assign awvalid = aw_valid_raw;
  assign aw_fire = awvalid && awready;

  // WRITE DATA
  // A burst's length enters the queue with its address, so no beat leaves ahead of its address.
  logic       len_valid;
  logic [7:0] len_head;
  logic [7:0] beat_q;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(8),
      .DEPTH(MAX_OUTSTANDING)
  ) u_lens (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (aw_fire),
      .in_ready (len_ready),
      .in_data  (awlen),
      .out_valid(len_valid),
      .out_ready(wvalid && wready && wlast),
      .out_data (len_head),
      .count    ()                            // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // After a halt the producer may never send the rest, so the bursts whose address is out are
  // finished here with WSTRB low. Once one such beat is offered every later beat of the job is
  // empty too, which keeps an offered beat stable and no data lands at a later beat's address.
  logic empty_q;
  logic has_data;

  assign has_data = in_valid && !empty_q;
  assign wvalid   = len_valid && (has_data || failed_q);
  assign wdata    = has_data ? in_data : '0;
  assign wstrb    = has_data ? in_strb : '0;
  assign wlast    = (beat_q == len_head);
  assign in_ready = len_valid && wready && !empty_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_q  <= '0;
      empty_q <= 1'b0;
    end else begin
      if (wvalid && wready) beat_q <= wlast ? '0 : beat_q + 1'b1;
      if (start) empty_q <= 1'b0;
      else if (wvalid && !has_data) empty_q <= 1'b1;
    end
  end

  // RESPONSES
  logic [AXI_AW-1:0] addr_head;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(AXI_AW),
      .DEPTH(MAX_OUTSTANDING)
  ) u_addrs (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (aw_fire),
      .in_ready (addr_ready),
      .in_data  (awaddr),
      .out_valid(),
      .out_ready(bvalid),
      .out_data (addr_head),
      .count    ()                  // one entry per address in flight
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding_q <= '0;
      error_q       <= 1'b0;
      error_cause_q <= ERR_NONE;
      error_addr_q  <= '0;
    end else begin
      if (aw_fire && !bvalid) outstanding_q <= outstanding_q + 1'b1;
      else if (bvalid && !aw_fire) outstanding_q <= outstanding_q - 1'b1;
      if (bvalid && bresp[1] && !error_q) begin
        error_q       <= 1'b1;
        error_cause_q <= bresp[0] ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
        error_addr_q  <= addr_head;
      end
    end
  end

  assign error       = error_q;
  assign error_cause = error_cause_q;
  assign error_addr  = error_addr_q;
  assign idle        = (outstanding_q == '0) && !len_valid && !awvalid;

  // JOB STATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q     <= S_IDLE;
      tag_q       <= '0;
      failed_q    <= 1'b0;
      run_given_q <= 1'b0;
      job_beat_q  <= '0;
      run_beats_q <= '0;
      issued_q    <= '0;
    end else begin
      if (aw_fire) issued_q <= issued_q + RUN_W'(awlen) + 1'b1;
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q     <= S_RUN;
            tag_q       <= job.tag;
            failed_q    <= 1'b0;
            run_given_q <= (run_beats == '0);
            job_beat_q  <= job.addr[AXI_AW-1:4];
            run_beats_q <= run_beats;
            issued_q    <= '0;
          end
        end
        S_RUN: begin
          if (run_valid && run_ready) run_given_q <= 1'b1;
          if (halt) failed_q <= 1'b1;
          if ((halted || (run_given_q && (issued_q == run_beats_q))) && idle) state_q <= S_DONE;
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
          kind: JOB_DSTORE,
          tag: tag_q,
          events: '0,
          error: failed_q,
          err_cause: ERR_NONE,
          err_chan: CHAN_NONE,
          err_addr: '0
      };

endmodule
