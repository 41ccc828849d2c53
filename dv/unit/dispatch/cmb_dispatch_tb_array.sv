// Weight stager, accumulator and fire model for the dispatcher testbench, with the update scoreboard.
module cmb_dispatch_tb_array #(
  parameter int NUM_PE = 16
) (
  input logic              clk,
  input logic              rst_n,
  input logic              flush,
        cmb_issue_if.stage issue,
        cmb_hazard_if      hazard
);

  import cmb_pkg::*;

  // An accumulator update as the scoreboard sees it: PW group, half, bank, address, multiplier,
  // weight word, nibble, event value and weight sub-bank. An FC operation is recorded with its
  // pointer slot in the bank field.
  localparam int KEY_W = 35;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [KEY_W+15:0] epoch_key_t;  // job number above the key

  localparam int MODE_CONV_TB = 0;
  localparam int MODE_PW_TB = 1;
  localparam int MODE_FC_TB = 3;

  typedef struct packed {
    logic        token;
    logic        token_half;
    logic        sub;
    logic [7:0]  waddr;
    logic        nibble;
    logic [2:0]  fc_slot;
    logic [1:0]  group;
    cmb_pe_op_t  op;
    logic [63:0] due;
  } entry_t;

  // SETTINGS
  int unsigned ready_percent = 100;  // per PE and cycle, besides a full queue
  int unsigned queue_depth = 8;
  int mode = MODE_CONV_TB;
  int groups = 1;  // PW: E groups of group_pes PEs
  int group_pes = NUM_PE;
  int mults = MULTS;  // PW: multipliers with a filter
  int unsigned pe_interval[NUM_PE];  // least cycles between two operations of a PE
  int unsigned latency_min = 3;
  int unsigned latency_max = 8;
  int unsigned retire_lag_max = 0;
  int unsigned fire_delay_min = 1;
  int unsigned fire_delay_max = 10;

  // SCOREBOARD
  int expected[epoch_key_t];
  int expected_size[int];
  int expected_issues[int];
  int job_half[int];
  bit job_open[int];  // a later weight block of a unit, into the half the unit holds
  bit job_held[int];  // not the unit's last block, so its half is not fired after it
  int job_after[int];  // job that must be released before this one issues, or -1
  int actual[key_t];
  int issues_seen[int];
  int jobs_tokened;  // jobs whose tokens were issued
  int epochs_fired;
  int releases;
  int updates_checked;
  int unsigned errors;
  bit job_released[int];
  int unit_job[NUM_PE];  // job whose events a unit takes now
  int token_units[int];  // units that passed the job's token
  int fire_job[2];
  int max_units_per_cycle;  // issue units that took an item in one cycle
  int max_retires_per_cycle;
  int max_backlog_at_token;  // operations queued in one PE when a token was sent

  task automatic fail(string text);
    errors++;
    $error("array: %s", text);
  endtask

  function automatic key_t make_key(int half, int bank, int addr, int mult, int waddr, int value, int group = 0,
                                    int nibble = 0, bit fc = 1'b0, int sub = 0);
    return {fc, group[1:0], half[0], bank[3:0], addr[ACC_AW-1:0], mult[3:0], waddr[7:0], nibble[0], value[7:0],
            sub[0]};
  endfunction

  function automatic int key_half(key_t key);
    return int'(key[KEY_W-4]);
  endfunction

  task automatic add_expected(int job, key_t key);
    epoch_key_t epoch_key;
    epoch_key = {job[15:0], key};
    if (expected.exists(epoch_key)) begin
      fail($sformatf("model gives update %h twice in job %0d", key, job));
    end
    expected[epoch_key] = 1;
    if (expected_size.exists(job)) begin
      expected_size[job]++;
    end else begin
      expected_size[job] = 1;
    end
  endtask

  // A job of a unit with streamed weights is one block. Resident jobs are whole units, so the
  // job two before holds the same half.
  task automatic set_job(int job, int half, int issues, bit open = 1'b0, bit held = 1'b0, int after = -2);
    job_half[job]        = half;
    expected_issues[job] = issues;
    issues_seen[job]     = 0;
    job_open[job]        = open;
    job_held[job]        = held;
    job_after[job]       = (after == -2) ? job - 2 : after;
    if (!expected_size.exists(job)) begin
      expected_size[job] = 0;
    end
  endtask

  task automatic clear();
    expected.delete();
    expected_size.delete();
    expected_issues.delete();
    job_half.delete();
    job_open.delete();
    job_held.delete();
    job_after.delete();
    actual.delete();
    issues_seen.delete();
    jobs_tokened = 0;
    epochs_fired = 0;
    releases     = 0;
    job_released.delete();
    token_units.delete();
    for (int u = 0; u < NUM_PE; u++) begin
      unit_job[u] = 0;
    end
    max_units_per_cycle   = 0;
    max_retires_per_cycle = 0;
    max_backlog_at_token  = 0;
  endtask

  // Issue units: every PE at once in CONV and FC, one PE group in PW.
  function automatic int unit_count();
    return (mode == MODE_PW_TB) ? groups : 1;
  endfunction

  function automatic int unit_first(int unit);
    return (mode == MODE_PW_TB) ? unit * group_pes : 0;
  endfunction

  function automatic int unit_size();
    return (mode == MODE_PW_TB) ? group_pes : NUM_PE;
  endfunction

  function automatic int active_pes();
    return unit_count() * unit_size();
  endfunction

  // STATE
  entry_t queue[NUM_PE][$];
  entry_t writes[NUM_PE][$];  // left the queue, last write not yet done
  longint next_leave[NUM_PE];  // first cycle the next operation may leave the queue
  int ops_out[2];  // operations queued or in the pipeline, per half
  int tokens_in[2];  // tokens returned since the last release
  bit busy[2];  // token issued, not yet released
  int fire_jobs[2][$];  // jobs waiting to fire, per half
  bit firing[2];
  bit reopen_wait[2];  // a held half checked, waiting for the next block to take it
  bit released[2];
  longint release_at[2];
  longint cycle;

  initial begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_interval[p] = 1;
      next_leave[p]  = 0;
    end
    clear();
    errors = 0;
  end

  // ISSUE
  // An FC operation has no targets and reaches the half named in its first target.
  function automatic bit reaches(cmb_pe_op_t op, bit half);
    if (mode == MODE_FC_TB) begin
      return op.tgt[0].half == half;
    end
    for (int m = 0; m < MULTS; m++) begin
      if (op.tgt[m].valid && (op.tgt[m].half == half)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The form of an event item in each mode, apart from the targets of CONV, which the fire check
  // covers.
  task automatic check_item(cmb_issue_t item, int job);
    int half;
    half = job_half.exists(job) ? job_half[job] : 0;
    if (mode == MODE_CONV_TB) begin
      if (item.op.tgt == '0) fail("event with no target");
      if (item.op.lane_en != '1) fail($sformatf("lane enables %b", item.op.lane_en));
    end else if (mode == MODE_PW_TB) begin
      if (item.op.lane_en != '1) fail($sformatf("PW lane enables %b", item.op.lane_en));
      for (int m = 0; m < MULTS; m++) begin
        if (item.op.tgt[m].valid != (m < mults)) fail($sformatf("PW multiplier %0d valid %b", m, item.op.tgt[m].valid));
        if (item.op.tgt[m].valid && (int'(item.op.tgt[m].half) != half || int'(item.op.tgt[m].bank) != m
            || item.op.tgt[m].addr != item.op.tgt[0].addr)) begin
          fail($sformatf(
               "PW target %0d is half %0d bank %0d word %0d",
               m,
               item.op.tgt[m].half,
               item.op.tgt[m].bank,
               item.op.tgt[m].addr
               ));
        end
      end
    end else begin
      if (item.op.lane_en != '0 || item.nibble != 1'b0) fail("FC item with lanes or nibble");
      if (int'(item.op.tgt[0].half) != half) fail($sformatf("FC half %0d in job %0d", item.op.tgt[0].half, job));
      for (int m = 0; m < MULTS; m++) begin
        if (item.op.tgt[m].valid || item.op.tgt[m].bank != '0 || item.op.tgt[m].addr != '0
            || (m > 0 && item.op.tgt[m].half != 1'b0)) begin
          fail($sformatf("FC item with target fields in multiplier %0d", m));
        end
      end
    end
    // The unit before on the same half must have been fired and released.
    if (mode != MODE_CONV_TB && job_after.exists(job) && job_after[job] >= 0
        && !job_released.exists(job_after[job])) begin
      fail($sformatf("event of job %0d issued before job %0d was released", job, job_after[job]));
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PE; p++) begin
        queue[p].delete();
        writes[p].delete();
      end
      for (int h = 0; h < 2; h++) begin
        ops_out[h]   = 0;
        tokens_in[h] = 0;
        busy[h]      = 1'b0;
        firing[h]      = 1'b0;
        reopen_wait[h] = 1'b0;
        released[h]    = 1'b0;
        fire_jobs[h].delete();
      end
      issue.ready         <= '0;
      hazard.retire       <= '0;
      hazard.token        <= '0;
      hazard.token_half   <= '0;
      hazard.release_half <= '0;
      hazard.fired_rows   <= '0;
    end else begin
      logic [NUM_PE-1:0] next_ready;
      logic [1:0][NUM_PE-1:0] retire;
      logic [NUM_PE-1:0] token;
      logic [NUM_PE-1:0] token_half;
      logic [1:0] release_half;

      // handshakes of this cycle
      begin
        logic [NUM_PE-1:0] covered;
        int units_now;
        covered   = '0;
        units_now = 0;
        for (int u = 0; u < unit_count(); u++) begin
          int first;
          logic [NUM_PE-1:0] unit_mask;
          first     = unit_first(u);
          unit_mask = '0;
          for (int p = first; p < first + unit_size(); p++) unit_mask[p] = 1'b1;
          covered |= unit_mask;
          if ((issue.valid & unit_mask) != '0) begin
            if ((issue.valid & unit_mask) != unit_mask) begin
              fail($sformatf("valid %b not on every PE of unit %0d", issue.valid, u));
            end
            if ((issue.ready & unit_mask) != unit_mask) begin
              fail($sformatf("valid while ready is %b", issue.ready));
            end
            for (int p = first + 1; p < first + unit_size(); p++) begin
              if (issue.item[p] !== issue.item[first]) begin
                fail($sformatf("PE %0d got a different item from PE %0d", p, first));
              end
            end
            take_item(u, issue.item[first]);
            units_now++;
          end
        end
        if ((issue.valid & ~covered) != '0) begin
          fail($sformatf("valid %b on a PE outside every group", issue.valid));
        end
        if (units_now > max_units_per_cycle) max_units_per_cycle = units_now;
      end

      // accumulator: one operation per PE and cycle leaves the queue in order, and its last
      // write may come some cycles later, after a token that followed it
      retire     = '0;
      token      = '0;
      token_half = '0;
      for (int p = 0; p < NUM_PE; p++) begin
        if (writes[p].size() != 0 && writes[p][0].due <= cycle) begin
          for (int h = 0; h < 2; h++) begin
            if (reaches(writes[p][0].op, 1'(h))) begin
              retire[h][p] = 1'b1;
              ops_out[h]--;
            end
          end
          if (p == unit_first(int'(writes[p][0].group))) begin
            record(writes[p][0]);
          end
          void'(writes[p].pop_front());
        end
        if (queue[p].size() != 0 && queue[p][0].due <= cycle && next_leave[p] <= cycle) begin
          entry_t entry;
          next_leave[p] = cycle + longint'(pe_interval[p]);
          entry = queue[p].pop_front();
          if (entry.token) begin
            token[p]      = 1'b1;
            token_half[p] = entry.token_half;
            tokens_in[entry.token_half]++;
          end else begin
            entry.due = cycle + 64'($urandom_range(retire_lag_max));
            writes[p].push_back(entry);
          end
        end
      end

      begin
        int retires;
        retires = $countones(retire);
        if (retires > max_retires_per_cycle) max_retires_per_cycle = retires;
      end

      // fire
      release_half = '0;
      for (int h = 0; h < 2; h++) begin
        if (released[h]) begin
          // fire_ready still shows the busy half in the cycle of the release pulse
          released[h] = 1'b0;
        end else if (firing[h]) begin
          if (!hazard.fire_ready[h]) begin
            fail($sformatf("fire_ready of half %0d fell before release", h));
          end
          if (cycle >= release_at[h]) begin
            release_half[h] = 1'b1;
            job_released[fire_job[h]] = 1'b1;
            releases++;
            firing[h]    = 1'b0;
            released[h]  = 1'b1;
            busy[h]      = 1'b0;
            tokens_in[h] = 0;
          end
        end else if (reopen_wait[h]) begin
          if (!hazard.fire_ready[h]) reopen_wait[h] = 1'b0;
        end else if (hazard.fire_ready[h]) begin
          bit held;
          check_fire(h, held);
          if (held) begin
            reopen_wait[h] = 1'b1;
            tokens_in[h]   = 0;
          end else begin
            firing[h]     = 1'b1;
            release_at[h] = cycle + longint'($urandom_range(fire_delay_max, fire_delay_min));
          end
        end
      end

      for (int p = 0; p < NUM_PE; p++) begin
        next_ready[p] = (queue[p].size() < queue_depth) && ($urandom_range(99) < ready_percent);
      end
      issue.ready         <= next_ready;
      hazard.retire       <= retire;
      hazard.token        <= token;
      hazard.token_half   <= token_half;
      hazard.release_half <= release_half;
      hazard.fired_rows   <= '0;
    end
  end

  // One item into the queues of a unit's PEs.
  task automatic take_item(int unit, cmb_issue_t item);
    int job;
    int first;
    job   = unit_job[unit];
    first = unit_first(unit);
    if (item.token) begin
      if (!job_half.exists(job)) begin
        fail("token of a job that was never sent");
      end else if (int'(item.token_half) != job_half[job]) begin
        fail($sformatf("token half %0d for job %0d", item.token_half, job));
      end
      // In PW the groups pass the token one by one, and the first one closes the half.
      if (token_units.exists(job)) begin
        token_units[job]++;
      end else begin
        token_units[job] = 1;
        if (busy[item.token_half] && !job_open[job]) begin
          fail($sformatf("token of job %0d into busy half %0d", job, item.token_half));
        end
        busy[item.token_half] = 1'b1;
        fire_jobs[item.token_half].push_back(job);
      end
      for (int p = first; p < first + unit_size(); p++) begin
        if (queue[p].size() > max_backlog_at_token) max_backlog_at_token = queue[p].size();
      end
      unit_job[unit]++;
      if (unit_job[unit] > jobs_tokened) jobs_tokened = unit_job[unit];
    end else begin
      check_item(item, job);
      for (int h = 0; h < 2; h++) begin
        if (reaches(item.op, 1'(h))) begin
          if (mode == MODE_CONV_TB && busy[h] && !(job_open.exists(job) && job_open[job])) begin
            fail($sformatf("event into busy half %0d", h));
          end
          ops_out[h] += unit_size();
        end
      end
      if (issues_seen.exists(job)) begin
        issues_seen[job]++;
      end else begin
        fail("event of a job that was never sent");
      end
    end
    for (int p = first; p < first + unit_size(); p++) begin
      entry_t entry;
      entry.token      = item.token;
      entry.token_half = item.token_half;
      entry.sub        = item.sub;
      entry.waddr      = item.waddr;
      entry.nibble     = item.nibble;
      entry.fc_slot    = item.fc_slot;
      entry.group      = 2'(unit);
      entry.op         = item.op;
      entry.due        = cycle + longint'($urandom_range(latency_max, latency_min));
      if (queue[p].size() >= queue_depth) begin
        fail($sformatf("PE %0d queue overflow", p));
      end
      queue[p].push_back(entry);
    end
  endtask

  // Updates are counted for the first PE of a unit only, because every PE of the unit takes the same
  // operations.
  task automatic record(entry_t entry);
    if (mode == MODE_FC_TB) begin
      key_t key;
      key = make_key(int'(entry.op.tgt[0].half), int'(entry.fc_slot), 0, 0, int'(entry.waddr), int'(entry.op.value), 0,
                     0, 1'b1, int'(entry.sub));
      if (actual.exists(key)) actual[key]++;
      else actual[key] = 1;
      return;
    end
    for (int m = 0; m < MULTS; m++) begin
      if (entry.op.tgt[m].valid) begin
        key_t key;
        key = make_key(
          int'(entry.op.tgt[m].half),
          int'(entry.op.tgt[m].bank),
          int'(entry.op.tgt[m].addr),
          m,
          int'(entry.waddr),
          int'(entry.op.value),
          int'(entry.group),
          int'(entry.nibble),
          1'b0,
          int'(entry.sub)
        );
        if (actual.exists(key)) begin
          actual[key]++;
        end else begin
          actual[key] = 1;
        end
      end
    end
  endtask

  // FIRE CHECK
  // A half may fire once every operation on it has retired and every token is back, and then
  // it holds exactly the updates that the model expects for its job. The updates of a weight
  // block that is not its unit's last are checked when its half drains, and the half is then
  // held for the next block, which the held flag reports.
  task automatic check_fire(int half, output bit held);
    int job;
    key_t keys[$];
    int matched;
    held = 1'b0;
    if (fire_jobs[half].size() == 0) begin
      fail($sformatf("fire_ready of half %0d with no token issued", half));
      return;
    end
    job = fire_jobs[half].pop_front();
    fire_job[half] = job;
    if (issues_seen[job] != expected_issues[job]) begin
      fail($sformatf("job %0d issued %0d events, expected %0d", job, issues_seen[job], expected_issues[job]));
    end
    if (ops_out[half] != 0) begin
      fail($sformatf("half %0d ready to fire with %0d operations in flight", half, ops_out[half]));
    end
    if (tokens_in[half] != active_pes()) begin
      fail($sformatf("half %0d ready to fire with %0d tokens back", half, tokens_in[half]));
    end
    foreach (actual[key]) begin
      if (key_half(key) == half) begin
        keys.push_back(key);
      end
    end
    matched = 0;
    foreach (keys[i]) begin
      epoch_key_t epoch_key;
      epoch_key = {job[15:0], keys[i]};
      if (actual[keys[i]] != 1) begin
        fail($sformatf("job %0d: update %h landed %0d times", job, keys[i], actual[keys[i]]));
      end
      if (expected.exists(epoch_key)) begin
        matched++;
        expected.delete(epoch_key);
      end else begin
        fail($sformatf("job %0d: unexpected update %h", job, keys[i]));
      end
      actual.delete(keys[i]);
    end
    if (matched != expected_size[job]) begin
      fail($sformatf("job %0d: %0d of %0d updates landed", job, matched, expected_size[job]));
      foreach (expected[epoch_key]) begin
        if (int'(epoch_key[KEY_W+15:KEY_W]) == job) begin
          $display("  missing %h", epoch_key[KEY_W-1:0]);
        end
      end
    end
    updates_checked += matched;
    epochs_fired++;
    held = job_held.exists(job) && job_held[job];
  endtask

endmodule
