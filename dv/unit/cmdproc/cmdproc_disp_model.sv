// Dispatcher model: takes tile jobs, issues their events as counter pulses and reports done.
// Several events may issue in one cycle, as in PW mode. In DW mode it holds two open jobs,
// issues up to 16 events a cycle from the per-PE counts and reports the dones in job order.
// The model keeps its state in variables updated in order within the clocked process.
/* verilator lint_off BLKSEQ */
module cmdproc_disp_model
  import cmb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  dw,
           cmb_tile_if.disp       tile,
    output logic            [8:0] stage_macs  // stands in for the stager's FC entry count
);

  typedef struct {
    cmb_tile_job_t job;
    longint        cycle;
    longint        done_cycle;  // cycle in which the DUT sees the done, or -1
  } tile_entry_t;

  // SETTINGS
  int unsigned ready_percent = 60;
  int unsigned max_delay = 10;
  int unsigned max_per_cycle = 4;  // event issues in one cycle
  int unsigned dw_per_cycle = 16;

  // LOG AND TOTALS
  tile_entry_t log_q                                           [$];
  longint      cycle;
  longint      sum_events;
  longint      sum_macs;
  longint      sum_hazard;
  longint      sum_input;
  longint      sum_weight;
  longint      sum_block;

  function automatic void clear_totals();
    sum_events = 0;
    sum_macs   = 0;
    sum_hazard = 0;
    sum_input  = 0;
    sum_weight = 0;
    sum_block  = 0;
  endfunction

  function automatic int imin(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Open jobs, the oldest first
  int          open_events[$];
  int          open_entry [$];
  logic        busy;
  int          events_left;
  int          delay;
  logic        ready_q;
  logic        done_q;
  logic [ 4:0] event_q;
  logic [15:0] macs_q;
  logic [ 8:0] stage_q;
  logic        hazard_q;
  logic        input_q;
  logic        weight_q;
  logic        block_q;

  assign tile.job_ready         = ready_q;
  assign tile.done              = done_q;
  assign tile.stat_events       = event_q;
  assign stage_macs             = stage_q;
  assign tile.stat_macs         = macs_q;
  assign tile.stat_stall_hazard = hazard_q;
  assign tile.stat_stall_input  = input_q;
  assign tile.stat_stall_weight = weight_q;
  assign tile.stat_stall_block  = block_q;

  always @(posedge clk) begin
    logic        done_next;
    logic [ 4:0] event_next;
    logic [15:0] macs_next;
    logic [ 8:0] stage_next;
    logic        hazard_next;
    logic        input_next;
    logic        weight_next;
    logic        block_next;

    cycle++;
    done_next   = 1'b0;
    event_next  = '0;
    macs_next   = '0;
    stage_next  = '0;
    hazard_next = 1'b0;
    input_next  = 1'b0;
    weight_next = 1'b0;
    block_next  = 1'b0;

    if (!rst_n || flush) begin
      busy = 1'b0;
      open_events.delete();
      open_entry.delete();
    end else if (dw) begin
      if (tile.job_valid && tile.job_ready) begin
        // The job carries no counts, so the streams issue a random number of events.
        open_events.push_back($urandom_range(0, 1024));
        open_entry.push_back(log_q.size());
        log_q.push_back('{job: tile.job, cycle: cycle, done_cycle: -1});
      end
      if (open_events.size() > 0) begin
        hazard_next = ($urandom_range(9) == 0);
        input_next  = ($urandom_range(9) == 0);
        if (open_events[0] > 0) begin
          event_next = 5'(imin($urandom_range(1, dw_per_cycle), open_events[0]));
          macs_next  = 16'($urandom_range(0, 9 * int'(event_next)));
          open_events[0] -= int'(event_next);
        end else if ($urandom_range(3) == 0) begin
          done_next = 1'b1;
          log_q[open_entry[0]].done_cycle = cycle + 1;
          void'(open_events.pop_front());
          void'(open_entry.pop_front());
        end
        sum_events += longint'(event_next);
        sum_macs += longint'(macs_next);
        sum_hazard += longint'(hazard_next);
        sum_input += longint'(input_next);
      end
    end else begin
      if (tile.job_valid && tile.job_ready) begin
        log_q.push_back('{job: tile.job, cycle: cycle, done_cycle: -1});
        busy        = 1'b1;
        events_left = int'(tile.job.events);
        delay       = $urandom_range(1, max_delay);
      end else if (busy) begin
        // stalls come at random, events one a cycle, done after the last one
        hazard_next = ($urandom_range(9) == 0);
        input_next  = ($urandom_range(9) == 0);
        weight_next = ($urandom_range(9) == 0);
        block_next  = (cycle % 7 == 3);  // drawn from no random stream, so the others keep theirs
        // entry counts come on their own, in cycles with or without an issue
        if ($urandom_range(3) == 0) stage_next = 9'($urandom_range(0, 288));
        if (events_left > 0) begin
          event_next = 5'(imin($urandom_range(1, max_per_cycle), events_left));
          macs_next  = 16'($urandom_range(0, 576));
          events_left -= int'(event_next);
        end else if (delay > 0) begin
          delay--;
        end else begin
          done_next = 1'b1;
          busy      = 1'b0;
          if (log_q.size() > 0) log_q[$].done_cycle = cycle + 1;
        end
        sum_events += longint'(event_next);
        sum_macs += longint'(macs_next) + longint'(stage_next);
        sum_hazard += longint'(hazard_next);
        sum_input += longint'(input_next);
        sum_weight += longint'(weight_next);
        sum_block += longint'(block_next);
      end
    end

    ready_q  <= rst_n && !flush && (dw ? (open_events.size() < 2) : !busy)
                && ($urandom_range(99) < ready_percent);
    done_q   <= done_next;
    event_q  <= event_next;
    macs_q   <= macs_next;
    stage_q  <= stage_next;
    hazard_q <= hazard_next;
    input_q  <= input_next;
    weight_q <= weight_next;
    block_q  <= block_next;
  end

endmodule
