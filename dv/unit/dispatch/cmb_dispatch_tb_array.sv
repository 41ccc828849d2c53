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

  // An accumulator update as the scoreboard sees it: half, bank, address, multiplier, weight word
  // and event value.
  typedef logic [29:0] key_t;
  typedef logic [45:0] epoch_key_t;  // job number above the key

  typedef struct packed {
    logic        token;
    logic        token_half;
    logic [7:0]  waddr;
    cmb_pe_op_t  op;
    logic [63:0] due;
  } entry_t;

  // SETTINGS
  int unsigned ready_percent = 100;  // per PE and cycle, besides a full queue
  int unsigned queue_depth = 8;
  int unsigned latency_min = 3;
  int unsigned latency_max = 8;
  int unsigned retire_lag_max = 0;
  int unsigned fire_delay_min = 1;
  int unsigned fire_delay_max = 10;

  // SCOREBOARD
  int          expected                                                       [epoch_key_t];
  int          expected_size                                                  [int];
  int          expected_issues                                                [int];
  int          job_half                                                       [int];
  int          actual                                                         [      key_t];
  int          issues_seen                                                    [int];
  int          jobs_tokened;  // jobs whose tokens were issued
  int          epochs_fired;
  int          releases;
  int          updates_checked;
  int unsigned errors;

  task automatic fail(string text);
    errors++;
    $display("%t ERROR array: %s", $time, text);
  endtask

  function automatic key_t make_key(int half, int bank, int addr, int mult, int waddr, int value);
    return {half[0], bank[3:0], addr[ACC_AW-1:0], mult[3:0], waddr[7:0], value[7:0]};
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

  task automatic set_job(int job, int half, int issues);
    job_half[job]        = half;
    expected_issues[job] = issues;
    issues_seen[job]     = 0;
    if (!expected_size.exists(job)) begin
      expected_size[job] = 0;
    end
  endtask

  task automatic clear();
    expected.delete();
    expected_size.delete();
    expected_issues.delete();
    job_half.delete();
    actual.delete();
    issues_seen.delete();
    jobs_tokened = 0;
    epochs_fired = 0;
    releases     = 0;
  endtask

  // STATE
  entry_t queue[NUM_PE][$];
  entry_t writes[NUM_PE][$];  // left the queue, last write not yet done
  int ops_out[2];  // operations queued or in the pipeline, per half
  int tokens_in[2];  // tokens returned since the last release
  bit busy[2];  // token issued, not yet released
  int fire_jobs[2][$];  // jobs waiting to fire, per half
  bit firing[2];
  bit released[2];
  longint release_at[2];
  longint cycle;

  initial begin
    clear();
    errors = 0;
  end

  // ISSUE
  function automatic bit reaches(cmb_tgt_t [MULTS-1:0] targets, bit half);
    for (int m = 0; m < MULTS; m++) begin
      if (targets[m].valid && (targets[m].half == half)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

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
        firing[h]    = 1'b0;
        released[h]  = 1'b0;
        fire_jobs[h].delete();
      end
      issue.ready         <= '0;
      hazard.retire       <= '0;
      hazard.token        <= '0;
      hazard.token_half   <= '0;
      hazard.release_half <= '0;
    end else begin
      logic [NUM_PE-1:0] next_ready;
      logic [1:0][NUM_PE-1:0] retire;
      logic [NUM_PE-1:0] token;
      logic [NUM_PE-1:0] token_half;
      logic [1:0] release_half;

      // handshakes of this cycle
      if (issue.valid != '0) begin
        cmb_issue_t item;
        item = issue.item[0];
        if (issue.valid != '1) begin
          fail($sformatf("valid %b not on every PE", issue.valid));
        end
        if (issue.ready != '1) begin
          fail($sformatf("valid while ready is %b", issue.ready));
        end
        for (int p = 1; p < NUM_PE; p++) begin
          if (issue.item[p] !== item) begin
            fail($sformatf("PE %0d got a different item", p));
          end
        end
        if (item.token) begin
          if (!job_half.exists(jobs_tokened)) begin
            fail("token of a job that was never sent");
          end else begin
            if (int'(item.token_half) != job_half[jobs_tokened]) begin
              fail($sformatf("token half %0d for job %0d", item.token_half, jobs_tokened));
            end
            if (issues_seen[jobs_tokened] != expected_issues[jobs_tokened]) begin
              fail($sformatf(
                   "job %0d issued %0d events, expected %0d",
                   jobs_tokened,
                   issues_seen[jobs_tokened],
                   expected_issues[jobs_tokened]
                   ));
            end
          end
          if (busy[item.token_half]) begin
            fail($sformatf("token into busy half %0d", item.token_half));
          end
          busy[item.token_half] = 1'b1;
          fire_jobs[item.token_half].push_back(jobs_tokened);
          jobs_tokened++;
        end else begin
          if (item.op.tgt == '0) begin
            fail("event with no target");
          end
          if (item.op.lane_en != '1) begin
            fail($sformatf("lane enables %b", item.op.lane_en));
          end
          for (int h = 0; h < 2; h++) begin
            if (reaches(item.op.tgt, 1'(h))) begin
              if (busy[h]) begin
                fail($sformatf("event into busy half %0d", h));
              end
              ops_out[h] += NUM_PE;
            end
          end
          if (issues_seen.exists(jobs_tokened)) begin
            issues_seen[jobs_tokened]++;
          end else begin
            fail("event of a job that was never sent");
          end
        end
        for (int p = 0; p < NUM_PE; p++) begin
          entry_t entry;
          entry.token      = item.token;
          entry.token_half = item.token_half;
          entry.waddr      = item.waddr;
          entry.op         = item.op;
          entry.due        = cycle + longint'($urandom_range(latency_max, latency_min));
          if (queue[p].size() >= queue_depth) begin
            fail($sformatf("PE %0d queue overflow", p));
          end
          queue[p].push_back(entry);
        end
      end

      // accumulator: one operation per PE and cycle leaves the queue in order, and its last
      // write may come some cycles later, after a token that followed it
      retire     = '0;
      token      = '0;
      token_half = '0;
      for (int p = 0; p < NUM_PE; p++) begin
        if (writes[p].size() != 0 && writes[p][0].due <= cycle) begin
          for (int h = 0; h < 2; h++) begin
            if (reaches(writes[p][0].op.tgt, 1'(h))) begin
              retire[h][p] = 1'b1;
              ops_out[h]--;
            end
          end
          if (p == 0) begin
            record(writes[p][0]);
          end
          void'(writes[p].pop_front());
        end
        if (queue[p].size() != 0 && queue[p][0].due <= cycle) begin
          entry_t entry;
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
            releases++;
            firing[h]    = 1'b0;
            released[h]  = 1'b1;
            busy[h]      = 1'b0;
            tokens_in[h] = 0;
          end
        end else if (hazard.fire_ready[h]) begin
          check_fire(h);
          firing[h]     = 1'b1;
          release_at[h] = cycle + longint'($urandom_range(fire_delay_max, fire_delay_min));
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
    end
  end

  // Updates are counted for PE 0 only, because every PE takes the same operations.
  task automatic record(entry_t entry);
    for (int m = 0; m < MULTS; m++) begin
      if (entry.op.tgt[m].valid) begin
        key_t key;
        key = make_key(
            int'(entry.op.tgt[m].half),
            int'(entry.op.tgt[m].bank),
            int'(entry.op.tgt[m].addr),
            m,
            int'(entry.waddr),
            int'(entry.op.value)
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
  // it holds exactly the updates that the model expects for its job.
  task automatic check_fire(int half);
    int job;
    key_t keys[$];
    int matched;
    if (fire_jobs[half].size() == 0) begin
      fail($sformatf("fire_ready of half %0d with no token issued", half));
      return;
    end
    job = fire_jobs[half].pop_front();
    if (ops_out[half] != 0) begin
      fail($sformatf("half %0d ready to fire with %0d operations in flight", half, ops_out[half]));
    end
    if (tokens_in[half] != NUM_PE) begin
      fail($sformatf("half %0d ready to fire with %0d tokens back", half, tokens_in[half]));
    end
    foreach (actual[key]) begin
      if (int'(key[29]) == half) begin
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
        if (int'(epoch_key[45:30]) == job) begin
          $display("  missing %h", epoch_key[29:0]);
        end
      end
    end
    updates_checked += matched;
    epochs_fired++;
  endtask

endmodule
