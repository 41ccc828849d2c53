// Fire model: takes fire jobs and completes them once the store holds a job.
// The model keeps its state in variables updated in order within the clocked process.
/* verilator lint_off BLKSEQ */
module cmdproc_fire_model
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic store_active,  // the store engine takes records only while it holds a job
    output logic records_out,  // pulse: the last record went to the store
    cmb_fire_if.fire fire
);

  typedef struct {
    cmb_fire_job_t job;
    longint        cycle;
    longint        done_cycle;  // cycle in which the DUT sees the done, or -1
  } fire_entry_t;

  // SETTINGS
  int unsigned ready_percent = 60;
  int unsigned max_delay = 10;
  int unsigned max_lag = 6;  // cycles from the last record to done

  // ERROR INJECTION
  bit          fail_armed;
  int unsigned fail_skip;  // jobs that still pass

  // LOG AND TOTALS
  fire_entry_t log_q                              [$];
  longint      cycle;
  longint      last_done_cycle;  // cycle in which the DUT sees the last done
  longint      sum_output;

  function automatic void arm_error(input int unsigned skip);
    fail_armed = 1'b1;
    fail_skip  = skip;
  endfunction

  logic busy;
  logic failing;
  logic handed;  // records handed over, done to follow
  int   delay;
  int   lag;
  logic records_q;
  logic ready_q;
  logic done_q;
  logic error_q;
  logic output_q;

  assign fire.job_ready         = ready_q;
  assign fire.done              = done_q;
  assign fire.error             = error_q;
  assign fire.stat_stall_output = output_q;
  assign records_out            = records_q;

  always @(posedge clk) begin
    logic done_next;
    logic output_next;
    logic records_next;

    cycle++;
    done_next    = 1'b0;
    output_next  = 1'b0;
    records_next = 1'b0;

    if (!rst_n || flush) begin
      busy    = 1'b0;
      failing = 1'b0;
      error_q <= 1'b0;
      if (!rst_n) fail_armed = 1'b0;
    end else begin
      if (fire.job_valid && fire.job_ready) begin
        log_q.push_back('{job: fire.job, cycle: cycle, done_cycle: -1});
        busy   = 1'b1;
        handed = 1'b0;
        delay  = $urandom_range(1, max_delay);
        lag    = $urandom_range(0, max_lag);
        if (fail_armed) begin
          if (fail_skip == 0) begin
            failing    = 1'b1;
            fail_armed = 1'b0;
          end else begin
            fail_skip--;
          end
        end
      end else if (busy && failing) begin
        // a bad multiplier is found while the parameters load, before any record
        if (delay > 0) delay--;
        else error_q <= 1'b1;
      end else if (busy && handed) begin
        // the half is released a few cycles after the last record, maybe after the store is done
        if (lag > 0) begin
          lag--;
        end else begin
          done_next       = 1'b1;
          busy            = 1'b0;
          last_done_cycle = cycle + 1;
          if (log_q.size() > 0) log_q[$].done_cycle = cycle + 1;
        end
      end else if (busy) begin
        // records wait for ring space until the store holds a job
        output_next = !store_active || ($urandom_range(7) == 0);
        if (store_active) begin
          if (delay > 0) begin
            delay--;
          end else begin
            records_next = 1'b1;
            handed       = 1'b1;
          end
        end
        sum_output += longint'(output_next);
      end
    end

    ready_q  <= rst_n && !flush && !busy && ($urandom_range(99) < ready_percent);
    done_q    <= done_next;
    output_q  <= output_next;
    records_q <= records_next;
  end

endmodule
