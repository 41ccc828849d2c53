// Merge sequencer model: fetches the descriptor, loads, stores and reports done or an error.
// The model keeps its state in variables updated in order within the clocked process.
// It stands in for the sequencer under the same name, with the same ports.
/* verilator lint_off BLKSEQ */
module cmb_cmdproc_merge
  import cmb_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         stop,
    input  logic                         start,
    input  logic            [AXI_AW-1:0] desc_addr,
    output logic                         done,
    output logic                         error,
    output cmb_err_e                     error_code,
    output logic                         job_valid,
    input  logic                         job_ready,
    output cmb_dma_job_t                 job,
    input  logic                         done_valid,
    input  logic                         fetch_valid,
    input  logic            [AXI_DW-1:0] fetch_data,
    // The model reads only the kind and error of a done, and counts beats without the last flag.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_done_t                dma_done,
    input  logic                         fetch_last,
    // verilator lint_on UNUSEDSIGNAL
           cmb_merge_if.seq              merge,
    output logic            [       4:0] stat_events,
    output logic            [      15:0] stat_macs,
    output logic                         stat_stall_input,
    output logic                         stat_stall_output
);

  // The descriptor words the model reads: word 0 bits 1:0 the op (3 is refused), word 1
  // bits 3:0 the number of loads, word 2 bits 15:0 the events per load.
  localparam int DESC_WORDS_BEATS = 4;

  typedef enum int {
    M_IDLE,
    M_FETCH,
    M_FETCH_WAIT,
    M_LOAD,
    M_LOAD_WAIT,
    M_MERGE,
    M_STORE,
    M_STORE_WAIT,
    M_FAILED
  } merge_state_e;

  // SETTINGS
  int unsigned  max_per_cycle = 6;

  // LOG AND TOTALS
  int unsigned  starts;
  longint       cycle;
  longint       done_cycle;  // cycle in which the DUT sees the done
  longint       sum_events;
  longint       sum_macs;
  longint       sum_input;
  longint       sum_output;
  cmb_dma_job_t jobs_q                                              [$];

  function automatic void clear_totals();
    sum_events = 0;
    sum_macs   = 0;
    sum_input  = 0;
    sum_output = 0;
    jobs_q.delete();
  endfunction

  merge_state_e state;
  logic [AXI_AW-1:0] addr;
  logic [31:0] words[DESC_WORDS_BEATS * 4];
  int beat;
  int loads_left;
  int events_left;
  logic job_valid_q;  // offered, seen by the DUT from the next cycle
  cmb_dma_job_t job_q;
  logic job_valid_r;
  cmb_dma_job_t job_r;
  logic error_r;
  cmb_err_e error_code_r;
  logic done_q;
  logic error_q;
  cmb_err_e error_code_q;
  logic [4:0] events_q;
  logic [15:0] macs_q;
  logic input_q;
  logic output_q;

  assign job_valid              = job_valid_r;
  assign job                    = job_r;
  assign done                   = done_q;
  assign error                  = error_r;
  assign error_code             = error_code_r;
  assign stat_events            = events_q;
  assign stat_macs              = macs_q;
  assign stat_stall_input       = input_q;
  assign stat_stall_output      = output_q;

  // The merge unit is not modelled; the interface stays quiet.
  assign merge.active           = (state != M_IDLE);
  assign merge.act              = ACT_NONE;
  assign merge.relu6_code       = '0;
  assign merge.chan_major       = 1'b0;
  assign merge.mult_a           = '0;
  assign merge.mult_b           = '0;
  assign merge.shift            = '0;
  assign merge.channels         = '0;
  assign merge.out_region       = '0;
  assign merge.out_region_bytes = '0;
  assign merge.out_ptab         = '0;
  assign merge.strips           = '0;
  assign merge.slices           = '0;
  assign merge.rows             = '0;
  assign merge.job_valid        = 1'b0;
  assign merge.job              = '0;

  function automatic void offer(input cmb_job_e kind, input logic [AXI_AW-1:0] at,
                                input logic [7:0] beats);
    job_q       = '0;
    job_q.kind  = kind;
    job_q.addr  = at;
    job_q.beats = beats;
    job_valid_q = 1'b1;
  endfunction

  always @(posedge clk) begin
    logic        done_next;
    logic [ 4:0] events_next;
    logic [15:0] macs_next;
    logic        input_next;
    logic        output_next;

    cycle++;
    done_next   = 1'b0;
    events_next = '0;
    macs_next   = '0;
    input_next  = 1'b0;
    output_next = 1'b0;

    if (!rst_n || flush) begin
      state        = M_IDLE;
      job_valid_q  = 1'b0;
      error_q      = 1'b0;
      error_code_q = ERR_NONE;
    end else begin
      if (job_valid_r && job_ready) begin
        jobs_q.push_back(job_r);
        job_valid_q = 1'b0;
      end

      unique case (state)
        M_IDLE: begin
          if (start) begin
            starts++;
            addr  = desc_addr;
            state = M_FETCH;
          end
        end
        M_FETCH: begin
          if (!stop) begin
            offer(JOB_FETCH, addr, 8'(DESC_WORDS_BEATS));
            beat  = 0;
            state = M_FETCH_WAIT;
          end
        end
        M_FETCH_WAIT: begin
          if (fetch_valid && (beat < DESC_WORDS_BEATS)) begin
            for (int w = 0; w < 4; w++) words[4*beat+w] = fetch_data[32*w+:32];
            beat++;
          end
          if (done_valid && (dma_done.kind == JOB_FETCH) && !job_valid_q) begin
            if (words[0][1:0] == 2'd3) begin
              error_q      = 1'b1;
              error_code_q = ERR_DESC_MERGE;
              state        = M_FAILED;
            end else begin
              loads_left = int'(words[1][3:0]);
              state      = M_LOAD;
            end
          end
        end
        M_LOAD: begin
          if (loads_left == 0) begin
            state = M_STORE;
          end else if (!stop) begin
            offer(JOB_ELOAD, addr + AXI_AW'(16 * loads_left), 8'd0);
            state = M_LOAD_WAIT;
          end
        end
        M_LOAD_WAIT: begin
          input_next = 1'b1;
          if (done_valid && (dma_done.kind == JOB_ELOAD) && !job_valid_q) begin
            if (dma_done.error) begin
              state = M_FAILED;
            end else begin
              loads_left--;
              events_left = int'(words[2][15:0]);
              state       = M_MERGE;
            end
          end
        end
        M_MERGE: begin
          if ($urandom_range(3) == 0) begin
            output_next = 1'b1;
          end else if (events_left > 0) begin
            events_next = 5'($urandom_range(1, max_per_cycle));
            if (int'(events_next) > events_left) events_next = 5'(events_left);
            macs_next = 16'(events_next);
            events_left -= int'(events_next);
          end else begin
            state = M_LOAD;
          end
        end
        M_STORE: begin
          if (!stop) begin
            offer(JOB_DSTORE, addr, 8'd0);
            state = M_STORE_WAIT;
          end
        end
        M_STORE_WAIT: begin
          if (done_valid && (dma_done.kind == JOB_DSTORE) && !job_valid_q) begin
            done_next  = 1'b1;
            done_cycle = cycle + 1;
            state      = M_IDLE;
          end
        end
        default: ;
      endcase

      sum_events += longint'(events_next);
      sum_macs += longint'(macs_next);
      sum_input += longint'(input_next);
      sum_output += longint'(output_next);
    end

    job_valid_r  <= job_valid_q;
    job_r        <= job_q;
    error_r      <= error_q;
    error_code_r <= error_code_q;
    done_q       <= done_next;
    events_q     <= events_next;
    macs_q       <= macs_next;
    input_q      <= input_next;
    output_q     <= output_next;
  end

endmodule
