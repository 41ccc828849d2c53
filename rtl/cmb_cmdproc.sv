// Command processor: registers, command ring, descriptor checks, layer sequencing, merge hook.
module cmb_cmdproc
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input  logic                          clk,
    input  logic                          rst_n,
           cmb_apb_if.sub                 apb,
           cmb_dma_ctl_if.cmd             dma,
           cmb_tile_if.seq                tile,
           cmb_fire_if.seq                fire,
           cmb_merge_if.seq               merge,
    input  logic                    [8:0] stage_macs,      // FC entries the weight stager applied
    input  cmb_pkg::cmb_pe_counts_t       done_pe_events,  // per-bank counts of a DW load
    output cmb_desc_t                     desc,
    output cmb_geom_t                     geom,
    output logic                          flush,
    output logic                          irq
);

  import cmb_pkg::*;

  localparam logic [7:0] CMD_BEATS = 8'd1;
  localparam logic [7:0] LAYER_BEATS = 8'(DESC_BEATS);

  typedef enum logic [3:0] {
    CP_IDLE,
    CP_CMD,
    CP_CMD_WAIT,
    CP_DECODE,
    CP_DESC,
    CP_DESC_WAIT,
    CP_CHECK,
    CP_RUN,
    CP_MERGE,
    CP_COMPLETE,
    CP_DRAIN,
    CP_HALTED
  } ring_state_e;

  ring_state_e               state_q;

  // REGISTER FILE
  logic                      enable;
  logic         [AXI_AW-1:0] ring_base;
  logic         [      15:0] ring_head;
  logic         [      15:0] ring_tail;
  logic                      abort_req;
  logic                      clear_req;
  logic                      busy;
  logic                      halted;
  logic                      aborting_q;
  logic                      tail_advance;
  logic                      tail_to_head;
  logic                      enable_clear;
  logic                      tag_write;
  logic                      irq_cmd_set;
  logic                      irq_error_set;
  logic                      irq_aborted_set;
  logic                      err_write;
  logic         [      31:0] err_cause;
  logic         [AXI_AW-1:0] err_addr;
  logic                      err_clear;
  logic         [      31:0] cnt_cycles;
  logic         [      31:0] cnt_events;
  logic         [      63:0] cnt_macs;
  logic         [      31:0] cnt_stall_hazard;
  logic         [      31:0] cnt_stall_input;
  logic         [      31:0] cnt_stall_output;
  logic         [      31:0] cnt_stall_weight;
  logic         [      31:0] cnt_layers;
  // The flags and the words past the address are not read.
  // verilator lint_off UNUSEDSIGNAL
  cmb_command_t              cmd_q;
  // verilator lint_on UNUSEDSIGNAL

  cmb_cmdproc_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb             (apb),
      .enable          (enable),
      .ring_base       (ring_base),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .abort_req       (abort_req),
      .clear_req       (clear_req),
      .irq             (irq),
      .busy            (busy),
      .halted          (halted),
      .aborting        (aborting_q),
      .tail_advance    (tail_advance),
      .tail_to_head    (tail_to_head),
      .enable_clear    (enable_clear),
      .tag_write       (tag_write),
      .tag             (cmd_q.tag),
      .irq_cmd_set     (irq_cmd_set),
      .irq_error_set   (irq_error_set),
      .irq_aborted_set (irq_aborted_set),
      .err_write       (err_write),
      .err_cause       (err_cause),
      .err_addr        (err_addr),
      .err_clear       (err_clear),
      .cnt_cycles      (cnt_cycles),
      .cnt_events      (cnt_events),
      .cnt_macs        (cnt_macs),
      .cnt_stall_hazard(cnt_stall_hazard),
      .cnt_stall_input (cnt_stall_input),
      .cnt_stall_output(cnt_stall_output),
      .cnt_stall_weight(cnt_stall_weight),
      .cnt_layers      (cnt_layers)
  );

  // DESCRIPTOR CHECK
  logic      check_start;
  logic      check_done;
  cmb_err_e  check_err;
  cmb_desc_t desc_q;

  cmb_cmdproc_check u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(check_start),
      .desc (desc_q),
      .done (check_done),
      .err  (check_err),
      .geom (geom)
  );

  // SEQUENCER
  logic         seq_start;
  logic         seq_stop;
  logic         seq_finish;
  logic         seq_layer_done;
  logic         seq_fire_error;
  logic         seq_job_valid;
  cmb_dma_job_t seq_job;

  cmb_cmdproc_seq #(
      .NUM_PE(NUM_PE)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .desc          (desc_q),
      .geom          (geom),
      .start         (seq_start),
      .stop          (seq_stop),
      .finish        (seq_finish),
      .layer_done    (seq_layer_done),
      .fire_error    (seq_fire_error),
      .job_valid     (seq_job_valid),
      .job_ready     (dma.job_ready),
      .job           (seq_job),
      .done_valid    (dma.done_valid),
      .done          (dma.done),
      .done_pe_events(done_pe_events),
      .tile          (tile),
      .fire          (fire)
  );

  // MERGE SEQUENCER
  logic                      merge_start;
  logic                      merge_done;
  logic                      merge_error;
  cmb_err_e                  merge_error_code;
  logic                      merge_job_valid;
  cmb_dma_job_t              merge_job;
  logic         [       4:0] merge_stat_events;
  logic         [      15:0] merge_stat_macs;
  logic                      merge_stall_input;
  logic                      merge_stall_output;
  logic         [AXI_AW-1:0] desc_addr;

  cmb_cmdproc_merge u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .stop             (seq_stop),
      .start            (merge_start),
      .desc_addr        (desc_addr),
      .done             (merge_done),
      .error            (merge_error),
      .error_code       (merge_error_code),
      .job_valid        (merge_job_valid),
      .job_ready        (dma.job_ready),
      .job              (merge_job),
      .done_valid       (dma.done_valid),
      .dma_done         (dma.done),
      .fetch_valid      (dma.fetch_valid),
      .fetch_data       (dma.fetch_data),
      .fetch_last       (dma.fetch_last),
      .merge            (merge),
      .stat_events      (merge_stat_events),
      .stat_macs        (merge_stat_macs),
      .stat_stall_input (merge_stall_input),
      .stat_stall_output(merge_stall_output)
  );

  // COUNTERS
  logic fetch_taken;
  logic layer_complete;

  cmb_cmdproc_count u_count (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (fetch_taken && (state_q == CP_CMD)),
      .stop              (seq_finish || merge_done),
      .latch             (layer_complete),
      .stat_events       (tile.stat_events),
      .stat_macs         (tile.stat_macs),
      .stat_stall_hazard (tile.stat_stall_hazard),
      .stat_stall_input  (tile.stat_stall_input),
      .stat_stall_output (fire.stat_stall_output),
      .stat_stall_weight (tile.stat_stall_weight),
      .stage_macs        (stage_macs),
      .merge_events      (merge_stat_events),
      .merge_macs        (merge_stat_macs),
      .merge_stall_input (merge_stall_input),
      .merge_stall_output(merge_stall_output),
      .cnt_cycles        (cnt_cycles),
      .cnt_events        (cnt_events),
      .cnt_macs          (cnt_macs),
      .cnt_stall_hazard  (cnt_stall_hazard),
      .cnt_stall_input   (cnt_stall_input),
      .cnt_stall_output  (cnt_stall_output),
      .cnt_stall_weight  (cnt_stall_weight),
      .cnt_layers        (cnt_layers)
  );

  // ERRORS
  logic     active;
  logic     error_now;
  logic     error_dma;
  cmb_err_e error_code;
  logic     err_pending_q;
  logic     err_dma_q;
  cmb_err_e err_code_q;
  logic     bad_opcode;

  assign active = (state_q != CP_IDLE) && (state_q != CP_DRAIN) && (state_q != CP_HALTED);
  assign bad_opcode = (state_q == CP_DECODE) && !((cmd_q.opcode == OP_LAYER)
                                                 || (cmd_q.opcode == OP_MERGE)
                                                 || (cmd_q.opcode == OP_BARRIER)
                                                 || (cmd_q.opcode == OP_INTERRUPT));
  assign error_dma = dma.error || (dma.done_valid && dma.done.error);

  always_comb begin
    error_code = ERR_NONE;
    if (bad_opcode) begin
      error_code = ERR_BAD_OPCODE;
    end else if ((state_q == CP_CHECK) && check_done && (check_err != ERR_NONE)) begin
      error_code = check_err;
    end else if (seq_fire_error) begin
      error_code = ERR_PARAM;
    end else if ((state_q == CP_MERGE) && merge_error) begin
      error_code = merge_error_code;
    end
  end

  assign error_now = active && (error_dma || (error_code != ERR_NONE));

  // FETCH JOBS
  logic                      fetch_valid_q;
  cmb_dma_job_t              fetch_job_q;
  logic                      fetch_done;
  logic         [       2:0] beat_q;
  logic         [AXI_AW-1:0] slot_addr;

  assign slot_addr = ring_base + {20'd0, ring_tail, 4'd0};
  assign desc_addr = {cmd_q.addr_hi[7:0], cmd_q.addr_lo};
  assign fetch_taken = fetch_valid_q && dma.job_ready;
  assign fetch_done  = dma.done_valid && (dma.done.kind == JOB_FETCH)
                       && (dma.done.tag == fetch_job_q.tag);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_valid_q <= 1'b0;
      fetch_job_q   <= '0;
    end else begin
      if (fetch_taken) fetch_valid_q <= 1'b0;
      if ((state_q == CP_IDLE) && enable && (ring_head != ring_tail) && !abort_req) begin
        fetch_valid_q     <= 1'b1;
        fetch_job_q       <= '0;
        fetch_job_q.kind  <= JOB_FETCH;
        fetch_job_q.tag   <= fetch_job_q.tag + 4'd1;
        fetch_job_q.addr  <= slot_addr;
        fetch_job_q.beats <= CMD_BEATS;
      end else if ((state_q == CP_DECODE) && !error_now && !abort_req
                   && (cmd_q.opcode == OP_LAYER)) begin
        fetch_valid_q     <= 1'b1;
        fetch_job_q.tag   <= fetch_job_q.tag + 4'd1;
        fetch_job_q.addr  <= desc_addr;
        fetch_job_q.beats <= LAYER_BEATS;
      end
    end
  end

  // Fetched beats, the command word first, then the descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q  <= '0;
      desc_q <= '0;
      beat_q <= '0;
    end else if (dma.fetch_valid) begin
      if (state_q == CP_CMD_WAIT) begin
        cmd_q <= cmb_command_t'(dma.fetch_data);
      end else if (state_q == CP_DESC_WAIT) begin
        desc_q[beat_q*AXI_DW+:AXI_DW] <= dma.fetch_data;
        beat_q                        <= beat_q + 3'd1;
      end
    end else if (state_q == CP_DESC) begin
      beat_q <= '0;
    end
  end

  // DMA JOB PORT
  // One command runs at a time, so the fetch and the two sequencers never offer a job together.
  assign dma.job_valid = fetch_valid_q || seq_job_valid || merge_job_valid;
  always_comb begin
    if (fetch_valid_q) dma.job = fetch_job_q;
    else if (merge_job_valid) dma.job = merge_job;
    else dma.job = seq_job;
  end
  // Every unit stops issuing while an error or abort drains, so that the DMA can reach idle.
  assign dma.stop = seq_stop;

  // RING CONTROL
  logic flush_q;

  // BUSY also covers the idle cycle between two commands, so that it never drops while the
  // ring still holds work for an enabled block.
  assign busy           = ((state_q != CP_IDLE) && (state_q != CP_HALTED))
                          || ((state_q == CP_IDLE) && enable && (ring_head != ring_tail))
                          || !dma.idle;
  assign halted = (state_q == CP_HALTED);
  assign check_start = (state_q == CP_DESC_WAIT) && fetch_done && !error_now;
  assign seq_start = (state_q == CP_CHECK) && check_done && !error_now && !abort_req;
  assign seq_stop = (state_q == CP_DRAIN);
  assign merge_start    = (state_q == CP_DECODE) && (cmd_q.opcode == OP_MERGE) && !error_now
                          && !abort_req;
  assign layer_complete = (state_q == CP_COMPLETE)
                          && ((cmd_q.opcode == OP_LAYER) || (cmd_q.opcode == OP_MERGE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= CP_IDLE;
      aborting_q    <= 1'b0;
      flush_q       <= 1'b0;
      err_pending_q <= 1'b0;
      err_dma_q     <= 1'b0;
      err_code_q    <= ERR_NONE;
    end else begin
      flush_q <= 1'b0;
      if (abort_req) aborting_q <= 1'b1;

      // first error of the command
      if (error_now && !err_pending_q) begin
        err_pending_q <= 1'b1;
        err_dma_q     <= error_dma;
        err_code_q    <= error_code;
      end

      if ((abort_req || error_now) && (state_q != CP_DRAIN)) begin
        state_q <= CP_DRAIN;
      end else begin
        unique case (state_q)
          CP_IDLE: begin
            if (enable && (ring_head != ring_tail)) state_q <= CP_CMD;
          end
          CP_CMD: if (fetch_taken) state_q <= CP_CMD_WAIT;
          CP_CMD_WAIT: if (fetch_done) state_q <= CP_DECODE;
          CP_DECODE: begin
            if (cmd_q.opcode == OP_LAYER) state_q <= CP_DESC;
            else if (cmd_q.opcode == OP_MERGE) state_q <= CP_MERGE;
            else state_q <= CP_COMPLETE;
          end
          CP_DESC: if (fetch_taken) state_q <= CP_DESC_WAIT;
          CP_DESC_WAIT: if (fetch_done) state_q <= CP_CHECK;
          CP_CHECK: if (check_done) state_q <= CP_RUN;
          CP_RUN: if (seq_layer_done) state_q <= CP_COMPLETE;
          CP_MERGE: if (merge_done) state_q <= CP_COMPLETE;
          CP_COMPLETE: state_q <= CP_IDLE;

          // Nothing new is offered here, so the DMA stays idle into the flush cycle. A job
          // offered just before the stop can never be taken, so the flush drops it.
          CP_DRAIN: begin
            if (flush_q) begin
              err_pending_q <= 1'b0;
              aborting_q    <= 1'b0;
              state_q       <= aborting_q ? CP_IDLE : CP_HALTED;
            end else if (dma.idle) begin
              flush_q <= 1'b1;
            end
          end
          CP_HALTED: if (clear_req) state_q <= CP_IDLE;
          default:   state_q <= CP_IDLE;
        endcase
      end
    end
  end

  assign flush = flush_q;

  // REGISTER UPDATES
  assign tail_advance = (state_q == CP_COMPLETE) || ((state_q == CP_HALTED) && clear_req);
  assign tag_write = (state_q == CP_COMPLETE);
  assign irq_cmd_set = (state_q == CP_COMPLETE) && (cmd_q.opcode == OP_INTERRUPT);
  assign tail_to_head = (state_q == CP_DRAIN) && flush_q && aborting_q;
  assign enable_clear = tail_to_head;
  assign irq_aborted_set = tail_to_head;
  assign err_write = (state_q == CP_DRAIN) && flush_q && err_pending_q;
  assign irq_error_set = err_write;
  assign err_clear = (state_q == CP_HALTED) && clear_req;

  // dma.error and its cause are held until the flush, so they are still valid here.
  assign err_cause = {
    ring_tail,
    4'd0,
    err_dma_q ? dma.error_chan : CHAN_NONE,
    err_dma_q ? dma.error_cause : err_code_q
  };
  assign err_addr = err_dma_q ? dma.error_addr : '0;

  assign desc = desc_q;

endmodule
