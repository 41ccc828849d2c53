// DMA model: serves fetches from a memory array and completes other jobs after random delays.
// The model keeps its state in variables updated in order within the clocked process.
/* verilator lint_off BLKSEQ */
module cmdproc_dma_model
  import cmb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              store_release,  // fire handed the store its last record
    output logic              store_active,   // a store job is held, so fire may hand over records
           cmb_dma_ctl_if.dma dma
);

  localparam int KINDS = 6;
  localparam int STORE_SLOTS = 2;
  localparam int LOAD_SLOTS = 2;

  typedef struct {
    cmb_dma_job_t   job;
    longint         cycle;
    logic [15:0]    events;      // event count returned by an event load
    longint         done_cycle;  // cycle in which the DUT sees the done, or -1
  } job_entry_t;

  typedef struct {
    logic           busy;
    cmb_dma_job_t   job;
    int             delay;
    int             beat;
    logic [15:0]    events;
    logic           released;  // store only: fire has handed over its records
    logic           fail;
    int             entry;     // index in the log
  } slot_t;

  // SETTINGS
  int unsigned ready_percent = 70;
  int unsigned done_percent = 75;
  int unsigned max_delay = 12;
  int unsigned beat_gap_percent = 20;
  int unsigned max_events = 300;  // events of an event load
  int unsigned store_delay = 0;  // longest store write-back after fire's records, 0 for max_delay
  int unsigned load_delay = 0;  // time of every event load, 0 for a random one up to max_delay
  // A job of a kind that has a job open waits for that kind's done and is taken no earlier than
  // the cycle the done is shown, which is the earliest a real engine can free its slot.
  bit          take_on_done = 0;

  // LOG
  job_entry_t log_q[$];
  longint cycle;
  int unsigned flushes;
  int unsigned flushes_busy;  // flushes seen while not idle
  longint last_store_done_cycle;  // cycle in which the DUT sees the done
  longint flush_cycle;  // cycle of the last flush

  // ERROR INJECTION
  bit fail_armed;
  cmb_job_e fail_kind;
  int unsigned fail_skip;  // jobs of that kind that still pass
  cmb_err_e fail_cause;
  cmb_chan_e fail_chan;
  logic [AXI_AW-1:0] fail_addr;

  // MEMORY
  // The memory holds whole beats, so address bits 3:0 are not used.
  // verilator lint_off UNUSEDSIGNAL
  logic [AXI_DW-1:0] mem[logic [AXI_AW-5:0]];

  function automatic void write_beat(input logic [AXI_AW-1:0] addr, input logic [AXI_DW-1:0] data);
    mem[addr[AXI_AW-1:4]] = data;
  endfunction

  function automatic logic [AXI_DW-1:0] read_beat(input logic [AXI_AW-1:0] addr);
    if (mem.exists(addr[AXI_AW-1:4])) return mem[addr[AXI_AW-1:4]];
    return '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic void arm_error(input cmb_job_e kind, input int unsigned skip,
                                    input cmb_err_e cause, input cmb_chan_e chan,
                                    input logic [AXI_AW-1:0] addr);
    fail_armed = 1'b1;
    fail_kind  = kind;
    fail_skip  = skip;
    fail_cause = cause;
    fail_chan  = chan;
    fail_addr  = addr;
  endfunction

  // STATE
  // Stores and event loads are held in order in their own queues, as their engines take two
  // jobs each.
  slot_t                      slots                                    [KINDS];
  slot_t                      stores                                   [    $];
  slot_t                      loads                                    [    $];
  cmb_dma_done_t              done_list                                [    $];
  int                         done_entry                               [    $];
  logic                       error_pending;
  logic                       error_shown;
  int                         error_wait;
  // jobs taken whose done the DUT has not yet seen
  int                         unseen                                   [KINDS];

  // OUTPUT REGISTERS
  logic          [ KINDS-1:0] busy_q;  // no room for a job of the kind
  logic                       store_active_q;
  logic                       ready_q;
  logic                       idle_q;
  logic                       error_q;
  logic                       fetch_valid_q;
  logic          [AXI_DW-1:0] fetch_data_q;
  logic                       fetch_last_q;
  logic                       done_valid_q;
  cmb_dma_done_t              done_out_q;

  assign dma.job_ready   = ready_q && !busy_q[int'(dma.job.kind)];
  assign dma.fetch_valid = fetch_valid_q;
  assign dma.fetch_data  = fetch_data_q;
  assign dma.fetch_last  = fetch_last_q;
  assign dma.done_valid  = done_valid_q;
  assign dma.done        = done_out_q;
  assign dma.error       = error_q;
  assign dma.error_cause = error_q ? fail_cause : ERR_NONE;
  assign dma.error_chan  = error_q ? fail_chan : CHAN_NONE;
  assign dma.error_addr  = error_q ? fail_addr : '0;
  assign dma.idle        = idle_q;
  assign store_active    = store_active_q;

  function automatic void clear_slots();
    foreach (slots[k]) begin
      slots[k].busy     = 1'b0;
      slots[k].released = 1'b0;
      slots[k].fail     = 1'b0;
    end
    stores.delete();
    loads.delete();
    done_list.delete();
    done_entry.delete();
    foreach (unseen[k]) unseen[k] = 0;
    error_pending = 1'b0;
  endfunction

  // A deferred job that fails still completes, and its done carries the error.
  function automatic void finish_job(input cmb_job_e kind, input slot_t slot);
    cmb_dma_done_t done;
    done        = '0;
    done.kind   = kind;
    done.tag    = slot.job.tag;
    done.events = (kind == JOB_ELOAD) ? slot.events : '0;
    if (slot.fail) begin
      done.error     = 1'b1;
      done.err_cause = fail_cause;
      done.err_chan  = fail_chan;
      done.err_addr  = fail_addr;
    end
    done_list.push_back(done);
    done_entry.push_back(slot.entry);
  endfunction

  function automatic void fail_job();
    error_pending = 1'b1;
    error_wait    = $urandom_range(1, 6);
  endfunction

  function automatic void take_job(input cmb_dma_job_t job);
    job_entry_t entry;
    slot_t      slot;
    entry.job = job;
    entry.cycle = cycle;
    entry.events = 16'($urandom_range(0, max_events));
    entry.done_cycle = -1;
    slot.busy = 1'b1;
    slot.job = job;
    slot.delay = $urandom_range(
        1, ((job.kind == JOB_ESTORE) && (store_delay != 0)) ? store_delay : max_delay);
    if ((job.kind == JOB_ELOAD) && (load_delay != 0)) slot.delay = int'(load_delay);
    slot.beat = 0;
    slot.events = entry.events;
    slot.released = 1'b0;
    slot.fail = 1'b0;
    slot.entry = log_q.size();
    if (fail_armed && (job.kind == fail_kind)) begin
      if (fail_skip == 0) begin
        slot.fail  = 1'b1;
        fail_armed = 1'b0;
      end else begin
        fail_skip--;
      end
    end
    if (job.kind == JOB_ESTORE) stores.push_back(slot);
    else if (job.kind == JOB_ELOAD) loads.push_back(slot);
    else slots[job.kind] = slot;
    log_q.push_back(entry);
  endfunction

  always @(posedge clk) begin
    logic                       beat_valid;
    logic          [AXI_DW-1:0] beat_data;
    logic                       beat_last;
    logic                       show_done;
    cmb_dma_done_t              done_next;
    logic                       unreleased;
    logic          [ KINDS-1:0] wait_done;

    cycle++;
    beat_valid = 1'b0;
    beat_data  = '0;
    beat_last  = 1'b0;
    show_done  = 1'b0;
    done_next  = '0;

    if (!rst_n) begin
      clear_slots();
      fail_armed  = 1'b0;
      error_shown = 1'b0;
    end else if (flush) begin
      flushes++;
      flush_cycle = cycle;
      if (!dma.idle) flushes_busy++;
      clear_slots();
      error_shown = 1'b0;
    end else begin
      if (dma.job_valid && dma.job_ready) begin
        take_job(dma.job);
        unseen[dma.job.kind]++;
      end
      if (done_valid_q) unseen[done_out_q.kind]--;

      // fire's records go to the oldest store that has not had them
      if (store_release) begin
        foreach (stores[i]) begin
          if (!stores[i].released) begin
            stores[i].released = 1'b1;
            break;
          end
        end
      end

      // a stopped store that has taken no record gives up its job, as the real store does
      if (dma.stop) begin
        for (int i = stores.size() - 1; i >= 0; i--) begin
          if (!stores[i].released && !stores[i].fail) stores.delete(i);
        end
      end

      // fetch beats in order, then the done
      if (slots[JOB_FETCH].busy) begin
        if (slots[JOB_FETCH].delay > 0) begin
          slots[JOB_FETCH].delay--;
        end else if (slots[JOB_FETCH].fail && !slots[JOB_FETCH].job.deferred) begin
          slots[JOB_FETCH].busy = 1'b0;
          fail_job();
        end else if (slots[JOB_FETCH].beat < int'(slots[JOB_FETCH].job.beats)) begin
          if ($urandom_range(99) >= beat_gap_percent) begin
            beat_valid = 1'b1;
            beat_data  = read_beat(slots[JOB_FETCH].job.addr + AXI_AW'(16 * slots[JOB_FETCH].beat));
            slots[JOB_FETCH].beat++;
            beat_last = (slots[JOB_FETCH].beat == int'(slots[JOB_FETCH].job.beats));
            if (beat_last) slots[JOB_FETCH].delay = $urandom_range(1, 4);
          end
        end else begin
          finish_job(JOB_FETCH, slots[JOB_FETCH]);
          slots[JOB_FETCH].busy = 1'b0;
        end
      end

      // other jobs
      for (int k = 1; k < KINDS; k++) begin
        if (slots[k].busy) begin
          if (slots[k].delay > 0) begin
            slots[k].delay--;
          end else if (slots[k].fail && !slots[k].job.deferred) begin
            slots[k].busy = 1'b0;
            fail_job();
          end else begin
            finish_job(cmb_job_e'(k), slots[k]);
            slots[k].busy = 1'b0;
          end
        end
      end

      // event loads complete in order, the second one counting down behind the first
      foreach (loads[i]) begin
        if (loads[i].delay > 0) loads[i].delay--;
      end
      if ((loads.size() > 0) && (loads[0].delay == 0)) begin
        if (loads[0].fail) fail_job();
        else finish_job(JOB_ELOAD, loads[0]);
        void'(loads.pop_front());
      end

      // stores wait for fire's records and complete in order
      foreach (stores[i]) begin
        if ((stores[i].released || stores[i].fail) && (stores[i].delay > 0)) stores[i].delay--;
      end
      if ((stores.size() > 0) && (stores[0].released || stores[0].fail)
          && (stores[0].delay == 0)) begin
        if (stores[0].fail) fail_job();
        else finish_job(JOB_ESTORE, stores[0]);
        void'(stores.pop_front());
      end

      // the error shows once nothing is in flight and holds until the flush
      if (error_pending) begin
        if (error_wait > 0) begin
          error_wait--;
        end else begin
          error_pending = 1'b0;
          error_shown   = 1'b1;
        end
      end

      if ((done_list.size() > 0) && ($urandom_range(99) < done_percent)) begin
        show_done = 1'b1;
        done_next = done_list.pop_front();
        log_q[done_entry.pop_front()].done_cycle = cycle + 1;
        if (done_next.kind == JOB_ESTORE) last_store_done_cycle = cycle + 1;
      end
    end

    fetch_valid_q <= beat_valid;
    fetch_data_q  <= beat_data;
    fetch_last_q  <= beat_last;
    done_valid_q  <= show_done;
    done_out_q    <= done_next;
    unreleased = 1'b0;
    foreach (stores[i]) unreleased |= !stores[i].released;
    for (int k = 0; k < KINDS; k++) begin
      wait_done[k] = take_on_done && (unseen[k] != 0)
                     && !(show_done && (int'(done_next.kind) == k));
    end
    for (int k = 0; k < KINDS; k++) busy_q[k] <= slots[k].busy || wait_done[k];
    busy_q[JOB_ESTORE] <= (stores.size() >= STORE_SLOTS) || wait_done[JOB_ESTORE];
    busy_q[JOB_ELOAD] <= (loads.size() >= LOAD_SLOTS) || wait_done[JOB_ELOAD];
    store_active_q <= unreleased;
    error_q <= error_shown;
    ready_q <= rst_n && !flush && !dma.stop && !error_pending && !error_shown && ($urandom_range(
        99
    ) < ready_percent);
    idle_q  <= rst_n && (flush || (!slots[0].busy && !slots[1].busy && !slots[2].busy
                                        && !slots[4].busy && !slots[5].busy && (stores.size() == 0)
                                        && (loads.size() == 0)
                                        && (done_list.size() == 0) && !error_pending
                                        && !show_done));
  end

endmodule
