// Read-ahead of the command after a running layer: slot, descriptor check, weights, parameters.
module cmb_cmdproc_ahead
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t, cmb_pkg::cmb_command_t, cmb_pkg::cmb_err_e;
  import cmb_pkg::cmb_chan_e, cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_dma_done_t;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // RING
    input logic                            enable,
    input logic                            stop,       // abort or drain: start nothing more
    input logic                            layer_in,   // a layer runs with its own weights in
    input logic      [cmb_pkg::AXI_AW-1:0] ring_base,
    input logic      [               15:0] ring_next,
    input logic      [               15:0] ring_head,
    // The running layer's sub-bank and weight blocks only.
    // verilator lint_off UNUSEDSIGNAL
    input cmb_desc_t                       desc,
    // verilator lint_on UNUSEDSIGNAL

    // DMA
    output logic                                job_valid,
    input  logic                                job_taken,
    output cmb_dma_job_t                        job,
    input  logic                                done_valid,  // done of a read-ahead job
    // One read-ahead job is open at a time, so only the error fields are read.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_done_t                       done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                beat_valid,  // beat of a read-ahead fetch
    input  logic          [cmb_pkg::AXI_DW-1:0] beat_data,

    // DESCRIPTOR CHECK
    output logic      check_select,  // the check reads next_desc
    output logic      check_start,
    input  logic      check_done,
    input  cmb_err_e  check_err,
    input  cmb_geom_t check_geom,

    // RESULTS
    input  logic                               adopt,         // the next command takes them over
    output logic                               idle,
    output logic                               ready,
    output logic                               slot_fetched,  // the slot fetch has been taken
    output logic                               slot_taken,    // and is taken in this cycle
    output cmb_command_t                       next_cmd,
    output cmb_desc_t                          next_desc,
    output cmb_geom_t                          next_geom,
    output logic                               loaded,        // weights and parameters are in
    output cmb_err_e                           err,           // held for the next command
    output cmb_chan_e                          err_chan,
    output logic         [cmb_pkg::AXI_AW-1:0] err_addr
);

  import cmb_pkg::*;

  localparam logic [7:0] CMD_BEATS = 8'd1;
  localparam logic [7:0] LAYER_BEATS = 8'(DESC_BEATS);

  typedef enum logic [3:0] {
    AH_IDLE,
    AH_CMD,
    AH_CMD_WAIT,
    AH_DECODE,
    AH_DESC,
    AH_DESC_WAIT,
    AH_CHECK,
    AH_WEIGHTS,
    AH_WEIGHTS_WAIT,
    AH_PARAMS,
    AH_PARAMS_WAIT,
    AH_READY
  } ahead_state_e;

  ahead_state_e              state_q;
  logic                      drop_q;  // ENABLE was cleared since the start
  logic                      discard;
  logic                      go;
  logic                      issue;
  logic                      checking_q;
  logic                      job_valid_q;
  cmb_dma_job_t              job_q;
  logic         [       2:0] tag_q;  // below the tag bit that marks read-ahead jobs
  logic         [       2:0] beat_q;
  logic                      loaded_q;
  cmb_command_t              cmd_q;
  cmb_desc_t                 desc_q;
  cmb_geom_t                 geom_q;
  cmb_err_e                  err_q;
  cmb_chan_e                 chan_q;
  logic         [AXI_AW-1:0] addr_q;
  logic                      opcode_ok;
  logic                      weights_ahead;
  logic         [AXI_AW-1:0] slot_addr;
  cmb_dma_job_t              fetch_job;
  cmb_dma_job_t              weight_job;
  cmb_dma_job_t              param_job;
  cmb_dma_job_t              next_job;
  ahead_state_e              after_check;
  ahead_state_e              after_weights;

  // A discard drops the results only. A job once offered stays until taken and its done is
  // awaited, so the DMA and the check are never left with a job nobody follows.
  assign discard = !enable || drop_q || stop;
  assign go = (state_q == AH_IDLE) && layer_in && (ring_next != ring_head) && !discard;
  assign slot_addr = ring_base + {20'd0, ring_next, 4'd0};
  assign opcode_ok = (cmd_q.opcode == OP_LAYER) || (cmd_q.opcode == OP_MERGE)
                     || (cmd_q.opcode == OP_BARRIER) || (cmd_q.opcode == OP_INTERRUPT);
  assign weights_ahead = (desc.blocks == '0) && (desc_q.blocks == '0)
                         && (desc.weight_sub != desc_q.weight_sub);

  // JOBS
  always_comb begin
    fetch_job          = '0;
    fetch_job.kind     = JOB_FETCH;
    fetch_job.tag      = {1'b1, tag_q};
    fetch_job.deferred = 1'b1;
    fetch_job.addr     = slot_addr;
    fetch_job.beats    = CMD_BEATS;
    if (state_q == AH_DECODE) begin
      fetch_job.addr  = {cmd_q.addr_hi[7:0], cmd_q.addr_lo};
      fetch_job.beats = LAYER_BEATS;
    end

    weight_job          = weight_load_job(desc_q, 1'b0, NUM_PE);
    weight_job.tag      = {1'b1, tag_q};
    weight_job.deferred = 1'b1;

    param_job           = weight_load_job(desc_q, 1'b1, NUM_PE);
    param_job.tag       = {1'b1, tag_q};
    param_job.deferred  = 1'b1;
  end

  // Steps after a passed check and after the weights, skipping empty loads
  always_comb begin
    if (!weights_ahead) after_check = AH_READY;
    else if (desc_q.weight_words != '0) after_check = AH_WEIGHTS;
    else if (desc_q.param_words != '0) after_check = AH_PARAMS;
    else after_check = AH_READY;
    after_weights = (desc_q.param_words != '0) ? AH_PARAMS : AH_READY;
  end

  always_comb begin
    issue    = 1'b0;
    next_job = fetch_job;
    if (!discard) begin
      unique case (state_q)
        AH_IDLE:   issue = go;
        AH_DECODE: issue = opcode_ok && (cmd_q.opcode == OP_LAYER);
        AH_CHECK: begin
          issue    = check_done && (check_err == ERR_NONE)
                     && ((after_check == AH_WEIGHTS) || (after_check == AH_PARAMS));
          next_job = (after_check == AH_WEIGHTS) ? weight_job : param_job;
        end
        AH_WEIGHTS_WAIT: begin
          issue    = done_valid && !done.error && (after_weights == AH_PARAMS);
          next_job = param_job;
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
      tag_q       <= '0;
    end else if (issue) begin
      job_valid_q <= 1'b1;
      job_q       <= next_job;
      tag_q       <= tag_q + 3'd1;
    end else if (job_taken) begin
      job_valid_q <= 1'b0;
    end
  end

  // FETCHED WORDS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cmd_q  <= '0;
      desc_q <= '0;
      beat_q <= '0;
    end else begin
      if (beat_valid && (state_q == AH_CMD_WAIT)) cmd_q <= cmb_command_t'(beat_data);
      if (beat_valid && (state_q == AH_DESC_WAIT)) begin
        desc_q[beat_q*AXI_DW+:AXI_DW] <= beat_data;
        beat_q                        <= beat_q + 3'd1;
      end
      if (state_q == AH_DESC) beat_q <= '0;
    end
  end

  // CHECK
  assign check_select = (state_q == AH_CHECK);
  assign check_start  = check_select && !checking_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      checking_q <= 1'b0;
      geom_q     <= '0;
    end else if (check_start) begin
      checking_q <= 1'b1;
    end else if (check_select && check_done) begin
      checking_q <= 1'b0;
      geom_q     <= check_geom;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q  <= AH_IDLE;
      drop_q   <= 1'b0;
      loaded_q <= 1'b0;
      err_q    <= ERR_NONE;
      chan_q   <= CHAN_NONE;
      addr_q   <= '0;
    end else begin
      if (state_q == AH_IDLE) drop_q <= 1'b0;
      else if (!enable) drop_q <= 1'b1;

      // first error of a done, with its burst
      if (done_valid && done.error) begin
        err_q  <= done.err_cause;
        chan_q <= done.err_chan;
        addr_q <= done.err_addr;
      end

      unique case (state_q)
        AH_IDLE: begin
          if (go) begin
            loaded_q <= 1'b0;
            err_q    <= ERR_NONE;
            chan_q   <= CHAN_NONE;
            addr_q   <= '0;
            state_q  <= AH_CMD;
          end
        end
        AH_CMD:     if (job_taken) state_q <= AH_CMD_WAIT;
        AH_CMD_WAIT: begin
          if (done_valid) begin
            if (discard) state_q <= AH_IDLE;
            else if (done.error) state_q <= AH_READY;
            else state_q <= AH_DECODE;
          end
        end
        // A bad opcode is left to the decode of the command once it is current.
        AH_DECODE: begin
          if (discard) state_q <= AH_IDLE;
          else if (issue) state_q <= AH_DESC;
          else state_q <= AH_READY;
        end
        AH_DESC:    if (job_taken) state_q <= AH_DESC_WAIT;
        AH_DESC_WAIT: begin
          if (done_valid) begin
            if (discard) state_q <= AH_IDLE;
            else if (done.error) state_q <= AH_READY;
            else state_q <= AH_CHECK;
          end
        end
        AH_CHECK: begin
          if (check_done) begin
            if (discard) begin
              state_q <= AH_IDLE;
            end else if (check_err != ERR_NONE) begin
              err_q   <= check_err;
              state_q <= AH_READY;
            end else begin
              state_q <= after_check;
            end
          end
        end
        AH_WEIGHTS: if (job_taken) state_q <= AH_WEIGHTS_WAIT;
        AH_WEIGHTS_WAIT: begin
          if (done_valid) begin
            if (discard) begin
              state_q <= AH_IDLE;
            end else if (done.error) begin
              state_q <= AH_READY;
            end else begin
              loaded_q <= (after_weights == AH_READY);
              state_q  <= after_weights;
            end
          end
        end
        AH_PARAMS:  if (job_taken) state_q <= AH_PARAMS_WAIT;
        AH_PARAMS_WAIT: begin
          if (done_valid) begin
            if (discard) begin
              state_q <= AH_IDLE;
            end else begin
              loaded_q <= !done.error;
              state_q  <= AH_READY;
            end
          end
        end
        AH_READY:   if (discard || adopt) state_q <= AH_IDLE;
        default:    state_q <= AH_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign job_valid    = job_valid_q;
  assign job          = job_q;
  assign idle         = (state_q == AH_IDLE);
  assign ready        = (state_q == AH_READY) && !discard;
  assign slot_fetched = (state_q != AH_IDLE) && (state_q != AH_CMD);
  assign slot_taken   = (state_q == AH_CMD) && job_taken;
  assign next_cmd     = cmd_q;
  assign next_desc    = desc_q;
  assign next_geom    = geom_q;
  assign loaded       = loaded_q;
  assign err          = err_q;
  assign err_chan     = chan_q;
  assign err_addr     = addr_q;

endmodule
