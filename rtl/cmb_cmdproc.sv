// Command processor: registers, ring, read-ahead, descriptor checks, layer sequencing, merge hook.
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
    output cmb_desc_t                     desc,
    output cmb_geom_t                     geom,
    output logic                          flush_dma,       // one flush copy for each unit
    output logic                          flush_ingest,
    output logic                          flush_merge,
    output logic                          flush_dispatch,
    output logic                          flush_wstage,
    output logic                          flush_pe_array,
    output logic                          flush_fire,
    output logic                          irq
);

  import cmb_pkg::*;

  localparam logic [7:0] CMD_BEATS = 8'd1;
  localparam logic [7:0] LAYER_BEATS = 8'(DESC_BEATS);
  localparam int AHEAD_TAG_BIT = 3;  // set in the tags of read-ahead jobs only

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
    CP_NEXT,
    CP_START,
    CP_DRAIN,
    CP_HALTED
  } ring_state_e;

  ring_state_e               state_q;

  // FLUSH
  // The flush register is copied once for each unit and each large block here, so that no
  // single net reaches every reset. Each copy is kept, because synthesis joins equal registers.
  logic                      flush;
  logic                      flush_next;
  (* keep *) logic           flush_q;
  (* keep *) logic           flush_check_q;
  (* keep *) logic           flush_seq_q;
  (* keep *) logic           flush_merge_q;
  (* keep *) logic           flush_ahead_q;
  (* keep *) logic           flush_dma_q;
  (* keep *) logic           flush_ingest_q;
  (* keep *) logic           flush_merge_unit_q;
  (* keep *) logic           flush_dispatch_q;
  (* keep *) logic           flush_wstage_q;
  (* keep *) logic           flush_pe_array_q;
  (* keep *) logic           flush_fire_q;

  // REGISTER FILE
  logic                      enable;
  logic         [AXI_AW-1:0] ring_base;
  logic         [      15:0] ring_head;
  logic         [      15:0] ring_tail;
  logic         [      15:0] ring_next;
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
  logic         [      31:0] cnt_stall_block;
  logic         [      31:0] cnt_layers;
  // The flags and the words past the address are not read.
  // verilator lint_off UNUSEDSIGNAL
  cmb_command_t              cmd_q;
  cmb_command_t              next_cmd;  // command of the slot after the tail
  // verilator lint_on UNUSEDSIGNAL

  cmb_cmdproc_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb             (apb),
      .enable          (enable),
      .ring_base       (ring_base),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .ring_next       (ring_next),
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
      .cnt_stall_block (cnt_stall_block),
      .cnt_layers      (cnt_layers)
  );

  // DMA DONES AND BEATS
  // Read-ahead jobs carry the tag bit, so their dones never reach the sequencers, which match
  // dones by kind. Fetched beats belong to whichever fetch job the port took last.
  logic         own_done_valid;
  logic         ahead_done;
  logic         fetch_ahead_q;
  logic         own_fetch_valid;
  logic         ahead_beat;
  logic         ahead_job_valid;
  cmb_dma_job_t ahead_job;
  logic         ahead_idle;
  logic         ahead_ready;
  logic         ahead_slot_fetched;
  logic         ahead_slot_taken;
  logic         ahead_loaded;

  assign own_done_valid  = dma.done_valid && !dma.done.tag[AHEAD_TAG_BIT];
  assign ahead_done      = dma.done_valid && dma.done.tag[AHEAD_TAG_BIT];
  assign own_fetch_valid = dma.fetch_valid && !fetch_ahead_q;
  assign ahead_beat      = dma.fetch_valid && fetch_ahead_q;

  // DESCRIPTOR CHECK
  // The check takes the next descriptor while a layer runs, so the running layer's geometry is
  // kept in its own register.
  logic      check_start;
  logic      check_done;
  cmb_err_e  check_err;
  cmb_desc_t check_desc;
  cmb_geom_t check_geom;
  cmb_desc_t desc_q;
  cmb_desc_t next_desc;
  cmb_geom_t geom_q;
  cmb_geom_t next_geom;
  logic      ahead_check;
  logic      ahead_check_start;

  assign check_desc = ahead_check ? next_desc : desc_q;

  cmb_cmdproc_check #(
      .NUM_PE(NUM_PE)
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush_check_q),
      .start(check_start || ahead_check_start),
      .desc (check_desc),
      .done (check_done),
      .err  (check_err),
      .geom (check_geom)
  );

  // SEQUENCER
  logic         seq_start;
  logic         seq_stop;
  logic         seq_finish;
  logic         seq_layer_done;
  logic         seq_fire_error;
  logic         seq_weights_in;
  logic         seq_job_valid;
  cmb_dma_job_t seq_job;
  logic         own_job_ready;
  logic         preloaded_q;

  cmb_cmdproc_seq #(
      .NUM_PE(NUM_PE)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush_seq_q),
      .desc          (desc_q),
      .geom          (geom_q),
      .start         (seq_start),
      .preloaded     (preloaded_q),
      .stop          (seq_stop),
      .finish        (seq_finish),
      .layer_done    (seq_layer_done),
      .fire_error    (seq_fire_error),
      .weights_in    (seq_weights_in),
      .job_valid     (seq_job_valid),
      .job_ready     (own_job_ready),
      .job           (seq_job),
      .done_valid    (own_done_valid),
      .done          (dma.done),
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
      .flush            (flush_merge_q),
      .stop             (seq_stop),
      .start            (merge_start),
      .desc_addr        (desc_addr),
      .done             (merge_done),
      .error            (merge_error),
      .error_code       (merge_error_code),
      .job_valid        (merge_job_valid),
      .job_ready        (own_job_ready),
      .job              (merge_job),
      .done_valid       (own_done_valid),
      .dma_done         (dma.done),
      .fetch_valid      (own_fetch_valid),
      .fetch_data       (dma.fetch_data),
      .fetch_last       (dma.fetch_last),
      .merge            (merge),
      .stat_events      (merge_stat_events),
      .stat_macs        (merge_stat_macs),
      .stat_stall_input (merge_stall_input),
      .stat_stall_output(merge_stall_output)
  );

  // COUNTERS
  // A command read ahead starts in the cycle after the one before it completed, or when its
  // slot fetch is taken, if that comes later.
  logic fetch_taken;
  logic layer_complete;
  logic count_start;
  logic next_first_q;  // first cycle after a completion
  logic ahead_taken;

  assign count_start   = (fetch_taken && (state_q == CP_CMD))
                         || ((state_q == CP_NEXT)
                             && ((next_first_q && ahead_slot_fetched) || ahead_slot_taken));

  cmb_cmdproc_count u_count (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (count_start),
      .stop              (seq_finish || merge_done),
      .latch             (layer_complete),
      .stat_events       (tile.stat_events),
      .stat_macs         (tile.stat_macs),
      .stat_stall_hazard (tile.stat_stall_hazard),
      .stat_stall_input  (tile.stat_stall_input),
      .stat_stall_output (fire.stat_stall_output),
      .stat_stall_weight (tile.stat_stall_weight),
      .stat_stall_block  (tile.stat_stall_block),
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
      .cnt_stall_block   (cnt_stall_block),
      .cnt_layers        (cnt_layers)
  );

  // ERRORS
  logic                   active;
  logic                   error_now;
  logic                   error_dma;
  cmb_err_e               error_code;
  cmb_chan_e              error_chan;
  logic      [AXI_AW-1:0] error_addr;
  logic                   err_pending_q;
  logic                   err_dma_q;
  cmb_err_e               err_code_q;
  cmb_chan_e              err_chan_q;
  logic      [AXI_AW-1:0] err_addr_q;
  logic                   bad_opcode;
  logic                   adopt;
  cmb_err_e               ahead_err;  // error held for the next command
  cmb_chan_e              ahead_chan;
  logic      [AXI_AW-1:0] ahead_addr;

  assign active = (state_q != CP_IDLE) && (state_q != CP_DRAIN) && (state_q != CP_HALTED);
  assign bad_opcode = (state_q == CP_DECODE) && !((cmd_q.opcode == OP_LAYER)
                                                 || (cmd_q.opcode == OP_MERGE)
                                                 || (cmd_q.opcode == OP_BARRIER)
                                                 || (cmd_q.opcode == OP_INTERRUPT));
  assign error_dma = dma.error || (own_done_valid && dma.done.error);

  always_comb begin
    error_code = ERR_NONE;
    error_chan = CHAN_NONE;
    error_addr = '0;
    if (bad_opcode) begin
      error_code = ERR_BAD_OPCODE;
    end else if ((state_q == CP_CHECK) && check_done && (check_err != ERR_NONE)) begin
      error_code = check_err;
    end else if (seq_fire_error) begin
      error_code = ERR_PARAM;
    end else if ((state_q == CP_MERGE) && merge_error) begin
      error_code = merge_error_code;
    end else if (adopt && (ahead_err != ERR_NONE)) begin
      error_code = ahead_err;
      error_chan = ahead_chan;
      error_addr = ahead_addr;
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
  assign fetch_taken = fetch_valid_q && own_job_ready;
  assign fetch_done  = own_done_valid && (dma.done.kind == JOB_FETCH)
                       && (dma.done.tag == fetch_job_q.tag);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_valid_q <= 1'b0;
      fetch_job_q   <= '0;
    end else begin
      if (fetch_taken) fetch_valid_q <= 1'b0;
      if ((state_q == CP_IDLE) && enable && (ring_head != ring_tail) && !abort_req
          && ahead_idle) begin
        fetch_valid_q     <= 1'b1;
        fetch_job_q       <= '0;
        fetch_job_q.kind  <= JOB_FETCH;
        fetch_job_q.tag   <= {1'b0, fetch_job_q.tag[2:0] + 3'd1};
        fetch_job_q.addr  <= slot_addr;
        fetch_job_q.beats <= CMD_BEATS;
      end else if ((state_q == CP_DECODE) && !error_now && !abort_req
                   && (cmd_q.opcode == OP_LAYER)) begin
        fetch_valid_q     <= 1'b1;
        fetch_job_q.tag   <= {1'b0, fetch_job_q.tag[2:0] + 3'd1};
        fetch_job_q.addr  <= desc_addr;
        fetch_job_q.beats <= LAYER_BEATS;
      end
    end
  end

  // Fetched beats, the command word first, then the descriptor. An adopted command brings
  // its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q  <= '0;
      desc_q <= '0;
      beat_q <= '0;
    end else if (adopt) begin
      cmd_q <= next_cmd;
      if ((next_cmd.opcode == OP_LAYER) && (ahead_err == ERR_NONE)) desc_q <= next_desc;
    end else if (own_fetch_valid) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom_q <= '0;
    end else if ((state_q == CP_CHECK) && check_done) begin
      geom_q <= check_geom;
    end else if (adopt && (next_cmd.opcode == OP_LAYER) && (ahead_err == ERR_NONE)) begin
      geom_q <= next_geom;
    end
  end

  // READ-AHEAD
  cmb_cmdproc_ahead #(
      .NUM_PE(NUM_PE)
  ) u_ahead (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush_ahead_q),
      .enable      (enable),
      .stop        (abort_req || aborting_q || (state_q == CP_DRAIN)),
      .layer_in    ((state_q == CP_RUN) && seq_weights_in),
      .ring_base   (ring_base),
      .ring_next   (ring_next),
      .ring_head   (ring_head),
      .desc        (desc_q),
      .job_valid   (ahead_job_valid),
      .job_taken   (ahead_taken),
      .job         (ahead_job),
      .done_valid  (ahead_done),
      .done        (dma.done),
      .beat_valid  (ahead_beat),
      .beat_data   (dma.fetch_data),
      .check_select(ahead_check),
      .check_start (ahead_check_start),
      .check_done  (check_done),
      .check_err   (check_err),
      .check_geom  (check_geom),
      .adopt       (adopt),
      .idle        (ahead_idle),
      .ready       (ahead_ready),
      .slot_fetched(ahead_slot_fetched),
      .slot_taken  (ahead_slot_taken),
      .next_cmd    (next_cmd),
      .next_desc   (next_desc),
      .next_geom   (next_geom),
      .loaded      (ahead_loaded),
      .err         (ahead_err),
      .err_chan    (ahead_chan),
      .err_addr    (ahead_addr)
  );

  // DMA JOB PORT
  // The command fetch and the two sequencers never offer a job together. The read-ahead
  // shares the port with the layer sequencer: a job offered and not taken keeps the port, and
  // otherwise the two take turns.
  logic         own_valid;
  cmb_dma_job_t own_job;
  logic         grant_ahead;
  logic         held_q;
  logic         held_ahead_q;
  logic         prefer_ahead_q;
  logic         port_taken;

  assign own_valid = fetch_valid_q || seq_job_valid || merge_job_valid;

  always_comb begin
    if (fetch_valid_q) own_job = fetch_job_q;
    else if (merge_job_valid) own_job = merge_job;
    else own_job = seq_job;
    own_job.tag[AHEAD_TAG_BIT] = 1'b0;
  end

  always_comb begin
    if (held_q) grant_ahead = held_ahead_q;
    else if (ahead_job_valid && own_valid) grant_ahead = prefer_ahead_q;
    else grant_ahead = ahead_job_valid;
  end

  assign dma.job_valid = grant_ahead ? ahead_job_valid : own_valid;
  assign dma.job       = grant_ahead ? ahead_job : own_job;
  assign port_taken    = dma.job_valid && dma.job_ready;
  assign ahead_taken   = grant_ahead && port_taken;
  assign own_job_ready = !grant_ahead && dma.job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_q         <= 1'b0;
      held_ahead_q   <= 1'b0;
      prefer_ahead_q <= 1'b0;
      fetch_ahead_q  <= 1'b0;
    end else begin
      held_q       <= dma.job_valid && !dma.job_ready;
      held_ahead_q <= grant_ahead;
      if (port_taken) prefer_ahead_q <= !grant_ahead;
      if (port_taken && (dma.job.kind == JOB_FETCH)) fetch_ahead_q <= grant_ahead;
    end
  end

  // Every unit stops issuing while an error or abort drains, so that the DMA can reach idle.
  assign dma.stop = seq_stop;

  // RING CONTROL
  // BUSY also covers the idle cycle between two commands, so that it never drops while the
  // ring still holds work for an enabled block, and a read-ahead still running after ENABLE
  // was cleared.
  assign busy           = ((state_q != CP_IDLE) && (state_q != CP_HALTED))
                          || ((state_q == CP_IDLE) && enable && (ring_head != ring_tail))
                          || !ahead_idle || !dma.idle;
  assign halted = (state_q == CP_HALTED);
  assign check_start = (state_q == CP_DESC_WAIT) && fetch_done && !error_now;
  assign adopt = (state_q == CP_NEXT) && ahead_ready;
  assign seq_start      = (((state_q == CP_CHECK) && check_done) || (state_q == CP_START))
                          && !error_now && !abort_req;
  assign seq_stop = (state_q == CP_DRAIN);
  assign merge_start    = (state_q == CP_DECODE) && (cmd_q.opcode == OP_MERGE) && !error_now
                          && !abort_req;
  assign layer_complete = (state_q == CP_COMPLETE)
                          && ((cmd_q.opcode == OP_LAYER) || (cmd_q.opcode == OP_MERGE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= CP_IDLE;
      aborting_q    <= 1'b0;
      next_first_q  <= 1'b0;
      preloaded_q   <= 1'b0;
      err_pending_q <= 1'b0;
      err_dma_q     <= 1'b0;
      err_code_q    <= ERR_NONE;
      err_chan_q    <= CHAN_NONE;
      err_addr_q    <= '0;
    end else begin
      next_first_q <= (state_q == CP_COMPLETE);
      if (abort_req) aborting_q <= 1'b1;
      if (adopt) preloaded_q <= ahead_loaded;
      else if (state_q != CP_START) preloaded_q <= 1'b0;

      // first error of the command
      if (error_now && !err_pending_q) begin
        err_pending_q <= 1'b1;
        err_dma_q     <= error_dma;
        err_code_q    <= error_code;
        err_chan_q    <= error_chan;
        err_addr_q    <= error_addr;
      end

      if ((abort_req || error_now) && (state_q != CP_DRAIN)) begin
        state_q <= CP_DRAIN;
      end else begin
        unique case (state_q)
          CP_IDLE: begin
            if (enable && (ring_head != ring_tail) && ahead_idle) begin
              state_q <= CP_CMD;
            end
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
          CP_COMPLETE: state_q <= CP_NEXT;

          // The next command takes over what was read ahead for it once the read-ahead has
          // settled. A checked LAYER starts at once, and any other command is decoded.
          CP_NEXT: begin
            if (ahead_idle) begin
              state_q <= CP_IDLE;
            end else if (adopt) begin
              state_q <= (next_cmd.opcode == OP_LAYER) ? CP_START : CP_DECODE;
            end
          end
          CP_START: state_q <= CP_RUN;

          // Nothing new is offered here, so the DMA stays idle into the flush cycle. A job
          // offered just before the stop can never be taken, so the flush drops it.
          CP_DRAIN: begin
            if (flush_q) begin
              err_pending_q <= 1'b0;
              aborting_q    <= 1'b0;
              state_q       <= aborting_q ? CP_IDLE : CP_HALTED;
            end
          end
          CP_HALTED: if (clear_req) state_q <= CP_IDLE;
          default:   state_q <= CP_IDLE;
        endcase
      end
    end
  end

  // FLUSH COPIES
  // A flush is a single cycle in the drain, once the DMA is idle.
  assign flush_next = (state_q == CP_DRAIN) && !flush_q && dma.idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q            <= 1'b0;
      flush_check_q      <= 1'b0;
      flush_seq_q        <= 1'b0;
      flush_merge_q      <= 1'b0;
      flush_ahead_q      <= 1'b0;
      flush_dma_q        <= 1'b0;
      flush_ingest_q     <= 1'b0;
      flush_merge_unit_q <= 1'b0;
      flush_dispatch_q   <= 1'b0;
      flush_wstage_q     <= 1'b0;
      flush_pe_array_q   <= 1'b0;
      flush_fire_q       <= 1'b0;
    end else begin
      flush_q            <= flush_next;
      flush_check_q      <= flush_next;
      flush_seq_q        <= flush_next;
      flush_merge_q      <= flush_next;
      flush_ahead_q      <= flush_next;
      flush_dma_q        <= flush_next;
      flush_ingest_q     <= flush_next;
      flush_merge_unit_q <= flush_next;
      flush_dispatch_q   <= flush_next;
      flush_wstage_q     <= flush_next;
      flush_pe_array_q   <= flush_next;
      flush_fire_q       <= flush_next;
    end
  end

  assign flush          = flush_q;
  assign flush_dma      = flush_dma_q;
  assign flush_ingest   = flush_ingest_q;
  assign flush_merge    = flush_merge_unit_q;
  assign flush_dispatch = flush_dispatch_q;
  assign flush_wstage   = flush_wstage_q;
  assign flush_pe_array = flush_pe_array_q;
  assign flush_fire     = flush_fire_q;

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
    err_dma_q ? dma.error_chan : err_chan_q,
    err_dma_q ? dma.error_cause : err_code_q
  };
  assign err_addr = err_dma_q ? dma.error_addr : err_addr_q;

  assign desc = desc_q;
  assign geom = geom_q;

endmodule
