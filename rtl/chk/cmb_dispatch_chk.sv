// Assertions of the event dispatcher and its hazard logic.
module cmb_dispatch_chk
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic                                                         clk,
  input logic                                                         rst_n,
  input logic                                                         flush,
  input logic                                                         job_accept,
  input logic                                                         done_q,
  input logic                                                         rd_valid,
  input logic                                                         rd_ready,
  input logic                [cmb_pkg::EVT_BANK_W-1:0]                rd_bank,
  input logic                [    cmb_pkg::EVT_AW-1:0]                rd_addr,
  input logic                                                         fetch_idle,
  input logic                                                         fetch_overrun,
  input logic                                                         word_valid,
  input logic                                                         conv_empty,
  input logic                                                         fc_empty,
  input logic                                                         conv_valid,
  input logic                [             NUM_PE-1:0]                issue_ready,
  input cmb_pkg::cmb_issue_t                                          issue_item,
  input logic                                                         event_issued,
  input logic                                                         token_issued,
  input logic                                                         conv_hazard_wait,
  input logic                                                         conv_weight_wait,
  input logic                                                         fc_valid,
  // verilator lint_off UNUSEDSIGNAL
  input cmb_pkg::cmb_issue_t                                          fc_item,
  // verilator lint_on UNUSEDSIGNAL
  input logic                                                         fc_event_issued,
  input logic                                                         fc_token_issued,
  input logic                                                         mode_pw,
  input logic                                                         mode_fc,
  input logic                                                         mode_dw,
  input logic                [             NUM_PE-1:0]                dw_valid,
  input cmb_pkg::cmb_issue_t [             NUM_PE-1:0]                dw_items,
  input logic                                                         dw_tokens,
  input logic                                                         dw_idle,
  input logic                [             NUM_PE-1:0]                pw_valid,
  input cmb_pkg::cmb_issue_t [             NUM_PE-1:0]                pw_items,
  input logic                [             GROUPS-1:0][   NUM_PE-1:0] pw_members,
  input logic                                                         pw_token_queued,
  input logic                                                         pw_token_half,
  input logic                                                         pw_idle,
  input logic                                                         token_queued,
  input logic                                                         token_half,
  input logic                                                         block_wait,
  input logic                                                         reopen_job,
  input logic                                                         reopen_job_half,
  input disp_job_t                                                    job_info,
  input logic                [                    1:0]                busy,
  input logic                [                    1:0][PENDING_W-1:0] pending,
  input logic                [                    1:0][   TAKE_W-1:0] take,
  input logic                [                    1:0][   NUM_PE-1:0] retire,
  input logic                [                    1:0]                fire_ready,
  input logic                [                    1:0]                release_half,
  input logic                [                    1:0][          7:0] fired_rows,
  input dw_layer_t                                                    dw_layer,
  input logic                                                         layer_accept
);

  import cmb_pkg::*;

  localparam int COUNT_W = PENDING_W + 1;

  // Operations that one cycle can queue for a half: a whole word for every PE, or every PE.
  localparam int MAX_TAKE = EVT_PER_WORD * NUM_PE;

  function automatic logic [COUNT_W-1:0] count_pes(logic [NUM_PE-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      total = total + COUNT_W'(bits[p]);
    end
    return total;
  endfunction

  function automatic logic banks_distinct(cmb_tgt_t [MULTS-1:0] targets);
    logic distinct;
    distinct = 1'b1;
    for (int m = 0; m < MULTS; m++) begin
      for (int n = m + 1; n < MULTS; n++) begin
        if (targets[m].valid && targets[n].valid && (targets[m].bank == targets[n].bank)) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  function automatic logic reaches_busy(cmb_tgt_t [MULTS-1:0] targets, logic [1:0] busy_halves);
    logic hit;
    hit = 1'b0;
    for (int m = 0; m < MULTS; m++) begin
      if (targets[m].valid && busy_halves[targets[m].half]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // A DW target may enter a busy half only in a row that fire has read and cleared, and only in
  // rows 0 and 1, whose banks fire keeps free of reads meanwhile. The row is taken back from the
  // bank and word of the target, with the layer's word counts.
  function automatic logic reaches_unfired(cmb_tgt_t [MULTS-1:0] targets, logic [1:0] busy_halves,
                                           logic [1:0][7:0] fired, dw_layer_t layer);
    logic hit;
    int   row;
    hit = 1'b0;
    for (int m = 0; m < MULTS; m++) begin
      if (targets[m].valid && busy_halves[targets[m].half]) begin
        if ((layer.group_words == '0) || (layer.tile_w3 == '0)) begin
          hit = 1'b1;
        end else begin
          row = 3 * ((int'(targets[m].addr) % int'(layer.group_words)) / int'(layer.tile_w3))
              + int'(targets[m].bank) / 3;
          if ((row >= int'(fired[targets[m].half])) || (row >= 2)) hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  function automatic logic any_target(cmb_tgt_t [MULTS-1:0] targets);
    logic hit;
    hit = 1'b0;
    for (int m = 0; m < MULTS; m++) begin
      hit = hit | targets[m].valid;
    end
    return hit;
  endfunction

  // ISSUE
  // The stage registers behind the issue ports have no reset. An item is issued only from a
  // valid stage, so no unknown bit ever reaches a PE.
  a_conv_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) conv_valid |-> !$isunknown(issue_item));

  a_fc_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> !$isunknown(fc_item));

  // PW's stage 4 has no reset either. Its token and half bits drive the queue and hazard
  // handshakes, and the half goes to the hazard logic with each token.
  a_queue_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({conv_valid, fc_valid, dw_valid, pw_valid, pw_token_queued, token_queued, take}));

  a_pw_token_half_known :
  assert property (@(posedge clk) disable iff (!rst_n) pw_token_queued |-> !$isunknown(pw_token_half));

  a_token_half_known :
  assert property (@(posedge clk) disable iff (!rst_n) (token_queued || dw_tokens) |-> !$isunknown(token_half));

  a_issue_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) conv_valid |-> (&issue_ready));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({conv_valid, fc_valid, |pw_valid, |dw_valid}));

  // DW STREAMS
  a_dw_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n) (|dw_valid) |-> mode_dw);

  a_dw_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) dw_tokens |-> !token_queued);

  for (genvar p = 0; p < NUM_PE; p++) begin : g_dw_pe
    logic one_lane;

    assign one_lane = $onehot(dw_items[p].op.lane_en) && any_target(dw_items[p].op.tgt)
        && banks_distinct(dw_items[p].op.tgt) && (dw_items[p].op.value != '0);

    a_dw_item_known :
    assert property (@(posedge clk) disable iff (!rst_n) dw_valid[p] |-> !$isunknown(dw_items[p]));

    a_dw_needs_ready :
    assert property (@(posedge clk) disable iff (!rst_n) dw_valid[p] |-> issue_ready[p]);

    a_dw_event_sound :
    assert property (@(posedge clk) disable iff (!rst_n) (dw_valid[p] && !dw_items[p].token) |-> one_lane);

    a_dw_event_below_fired :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dw_valid[p] && !dw_items[p].token)
      |-> !reaches_unfired(dw_items[p].op.tgt, busy, fired_rows, dw_layer));

    a_dw_token_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dw_valid[p] && dw_items[p].token) |-> !busy[dw_items[p].token_half]);
  end

  // The fired-row count speaks for the layer that dispatched the fired tile, whose rows map to
  // the words of that layer. A layer starts only after the last fire of the layer before has
  // ended, so no event of another layer ever meets the count.
  a_layer_after_row_release :
  assert property (@(posedge clk) disable iff (!rst_n) layer_accept |-> (fired_rows == '0));

  a_source_of_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(conv_valid && (mode_pw || mode_fc))) && !(fc_valid && !mode_fc) && !((|pw_valid) && !mode_pw));

  a_issue_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) conv_valid == (event_issued || token_issued));

  a_event_has_target :
  assert property (@(posedge clk) disable iff (!rst_n) event_issued |-> any_target(issue_item.op.tgt));

  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) event_issued |-> banks_distinct(issue_item.op.tgt));

  // A later weight block of a unit enters the half that its unit holds.
  a_event_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (event_issued && !job_info.unit_open) |-> !reaches_busy(issue_item.op.tgt, busy));

  // A half takes operations and tokens only once fire has released it, apart from a later weight
  // block of the unit that holds it. A formal proof covers the same rule for the CONV, FC and PW
  // pipelines.
  a_token_into_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) (token_queued && !job_info.unit_open) |-> !busy[token_half]);

  a_token_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (token_issued && !job_info.unit_open) |-> !busy[issue_item.token_half]);

  a_open_unit_in_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    (event_issued && job_info.unit_open) |-> !reaches_busy(issue_item.op.tgt, ~(2'b01 << job_info.half)));

  // A later weight block is taken only once the block before it has drained, into the same half.
  a_reopen_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    reopen_job |-> (fire_ready[reopen_job_half] && job_info.blocked && (job_info.half == reopen_job_half)));

  a_conv_item_sub :
  assert property (@(posedge clk) disable iff (!rst_n) conv_valid |-> (issue_item.sub == job_info.weight_sub));

  // FC
  a_fc_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> (&issue_ready));

  a_fc_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) fc_valid == (fc_event_issued || fc_token_issued));

  logic fc_item_bare;  // no lanes, targets or nibble

  assign fc_item_bare = (fc_item.op.lane_en == '0) && !any_target(fc_item.op.tgt)
      && (fc_item.op.tgt[0].bank == '0) && (fc_item.op.tgt[0].addr == '0) && (fc_item.nibble == 1'b0);

  a_fc_item_fields :
  assert property (@(posedge clk) disable iff (!rst_n) fc_event_issued |-> (fc_item_bare && (fc_item.op.value != '0)));

  a_fc_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    fc_valid |-> !busy[fc_event_issued ? fc_item.op.tgt[0].half : fc_item.token_half]);

  // PW GROUPS
  // A PE belongs to one group at most, and a group issues to all of its PEs or to none.
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    logic [GROUPS-1:0] owners;
    for (genvar k = 0; k < GROUPS; k++) begin : g_owner
      assign owners[k] = pw_members[k][p];
    end

    a_one_group :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owners));

    a_pw_item_known :
    assert property (@(posedge clk) disable iff (!rst_n) pw_valid[p] |-> !$isunknown(pw_items[p]));

    a_pw_member :
    assert property (@(posedge clk) disable iff (!rst_n) pw_valid[p] |-> ((owners != '0) && issue_ready[p]));

    logic item_sound;

    assign item_sound = any_target(pw_items[p].op.tgt) && banks_distinct(pw_items[p].op.tgt)
        && (pw_items[p].op.value != '0);

    a_pw_targets :
    assert property (@(posedge clk) disable iff (!rst_n) (pw_valid[p] && !pw_items[p].token) |-> item_sound);
  end

  for (genvar k = 0; k < GROUPS; k++) begin : g_group
    logic [NUM_PE-1:0] members;
    logic              same_item;

    assign members = pw_members[k];

    always_comb begin
      same_item = 1'b1;
      for (int p = 0; p < NUM_PE; p++) begin
        for (int q = 0; q < NUM_PE; q++) begin
          if (members[p] && members[q] && (pw_items[p] != pw_items[q])) same_item = 1'b0;
        end
      end
    end

    a_pw_whole_group :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((pw_valid & members) != '0) |-> (((pw_valid & members) == members) && same_item));
  end

  // Properties that span a cycle carry the reset and flush terms in their antecedent and
  // consequent instead of a disable clause, because the two simulators sample a disable clause
  // at different times.

  logic conv_wait;

  assign conv_wait = conv_hazard_wait || conv_weight_wait;

  a_item_held :
  assert property (@(posedge clk) (rst_n && !flush && conv_wait) |=> (!rst_n || flush
      || ($stable(issue_item) && (conv_wait || conv_valid))));

  // TOKENS
  logic after_token_q;  // the job's token has gone

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_accept) begin
      after_token_q <= 1'b0;
    end else if (token_queued) begin
      after_token_q <= 1'b1;
    end
  end

  a_token_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_queued |-> (conv_empty && fc_empty && fetch_idle && !word_valid));

  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({token_issued, fc_token_issued, pw_token_queued}));

  a_nothing_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) after_token_q |-> (!conv_valid && !fc_valid && (take == '0)));

  a_done_after_token :
  assert property (@(posedge clk) (rst_n && !flush && token_queued) |=> (!rst_n || flush || done_q));

  // The group map changes only while no group holds an entry or item.
  logic                          tracking_q;
  logic                          idle_q;
  logic [GROUPS-1:0][NUM_PE-1:0] members_q;

  always_ff @(posedge clk) begin
    tracking_q <= rst_n && !flush;
    idle_q     <= pw_idle;
    members_q  <= pw_members;
  end

  a_dw_layer_change_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (tracking_q && $changed(mode_dw)) |-> dw_idle);

  a_members_change_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (tracking_q && (pw_members != members_q)) |-> idle_q);

  // DW jobs end per PE, after the next job may have been accepted.
  a_done_only_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) (done_q && !mode_dw) |-> after_token_q);

  // BLOCK WAIT
  // A cycle that waits for a weight block issues and queues nothing.
  a_block_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_wait |-> (!conv_valid && !fc_valid && (pw_valid == '0) && (dw_valid == '0) && (take == '0) && !token_queued));

  // BUFFER READS
  a_read_held :
  assert property (@(posedge clk) (rst_n && !flush && rd_valid && !rd_ready) |=> (!rst_n || flush
      || (rd_valid && $stable(
    rd_bank
  ) && $stable(
    rd_addr
  ))));

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_overrun);

  // HALVES
  for (genvar h = 0; h < 2; h++) begin : g_half

    a_pending_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) count_pes(retire[h]) <= COUNT_W'(pending[h]));

    a_pending_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) (COUNT_W'(pending[h]) + COUNT_W'(take[h]))
      < COUNT_W'(1 << PENDING_W));

    a_take_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) take[h] <= TAKE_W'(MAX_TAKE));

    a_fire_ready_when_drained :
    assert property (@(posedge clk) disable iff (!rst_n) fire_ready[h] |-> (busy[h] && (pending[h] == '0)));

    // A half stays ready until fire releases it, or until the next weight block of its unit
    // adds operations or a token to it.
    logic reopen;

    assign reopen = (take[h] != '0) || (reopen_job && (reopen_job_half == h[0]));

    a_fire_ready_held :
    assert property (@(posedge clk) (rst_n && !flush && fire_ready[h] && !release_half[h] && !reopen)
      |=> (!rst_n || flush || fire_ready[h]));

    // A DW half under the row release takes updates of its next tile, whose rows the per-target
    // check above bounds.
    logic row_release;

    assign row_release = mode_dw && (fired_rows[h] != '0);

    a_no_take_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (busy[h] && !job_info.unit_open && !row_release) |-> (take[h] == '0));

    a_take_into_own_half :
    assert property (@(posedge clk) disable iff (!rst_n)
      (busy[h] && (take[h] != '0) && !row_release) |-> ((job_info.half == h[0]) && job_info.unit_open));

    a_release_of_busy_half :
    assert property (@(posedge clk) disable iff (!rst_n) release_half[h] |-> busy[h]);

  end

endmodule

bind cmb_dispatch cmb_dispatch_chk #(.NUM_PE(NUM_PE)) u_cmb_dispatch_chk (.*);
