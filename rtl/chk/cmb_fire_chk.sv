// Assertions of the fire unit on its job, hazard, read, ring and record ports.
module cmb_fire_chk #(
    parameter int NUM_PE = cmb_pkg::NUM_PE,
    parameter int FLIGHT_W = 8,
    parameter int INFO_W = 8,
    parameter int STEP_W = 7
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic                                                                 flush,
    input cmb_pkg::cmb_desc_t                                                   desc,
    input cmb_pkg::cmb_geom_t                                                   geom,
    input logic              [cmb_pkg::EVT_BANK_W-1:0]                          ring_bank,
    input logic              [                    2:0]                          ring_banks_log2,
    input logic                                                                 job_valid,
    input logic                                                                 job_ready,
    input logic                                                                 job_half,
    input logic                                                                 done,
    input logic                                                                 error,
    input logic              [             NUM_PE-1:0]                          acc_valid,
    input logic              [             NUM_PE-1:0]                          acc_half,
    input logic              [             NUM_PE-1:0]                          acc_rvalid,
    input logic              [             NUM_PE-1:0]                          prm_valid,
    input logic              [             NUM_PE-1:0]                          prm_ready,
    input logic              [             NUM_PE-1:0][    cmb_pkg::WGT_AW-1:0] prm_addr,
    input logic              [                    1:0]                          fire_ready,
    input logic              [                    1:0]                          release_half,
    input logic              [                    1:0]                          clear_half,
    input logic              [                    1:0][                    7:0] fired_rows,
    input logic              [                    7:0]                          job_rows,
    input logic              [                    7:0]                          job_cols,
    input logic              [                 STEP_W-1:0]                      job_steps,
    input logic                                                                 ring_valid0,
    input logic                                                                 ring_ready0,
    input logic              [cmb_pkg::EVT_BANK_W-1:0]                          ring_bank0,
    input logic              [    cmb_pkg::EVT_AW-1:0]                          ring_addr0,
    input logic                                                                 ring_valid1,
    input logic                                                                 ring_ready1,
    input logic              [cmb_pkg::EVT_BANK_W-1:0]                          ring_bank1,
    input logic              [    cmb_pkg::EVT_AW-1:0]                          ring_addr1,
    input logic                                                                 seg_valid,
    input logic                                                                 seg_ready,
    input cmb_pkg::cmb_seg_t                                                    seg_record,
    input logic                                                                 free_valid,
    input logic              [                   11:0]                          free_words,
    input logic                                                                 pair_valid,
    input logic                                                                 pair_ready,
    input logic              [                    1:0]                          pair_words,
    input logic              [                    1:0][cmb_pkg::EVT_WORD_W-1:0] pair_data,
    input logic                                                                 pair_row_end,
    input logic                                                                 sum_tag_valid,
    input logic              [               FLIGHT_W-1:0]                      sum_tag,
    input logic                                                                 info_valid,
    input logic                                                                 info_pop,
    input logic              [                 INFO_W-1:0]                      info_data,
    input logic              [                    3:0]                          merge_valid,
    input logic              [                    3:0]                          merge_parity,  // of each stage
    input logic                                                                 step_valid,
    input logic                                                                 step_conv,
    input logic              [                    3:0]                          step_bank,
    input logic                                                                 step_free,
    input logic                                                                 row_release
);

  import cmb_pkg::*;

  localparam int RING_W = EVT_AW + 3;

  // JOB TRACKING
  logic       active_q;
  logic       job_half_q;
  logic       ready_seen_q;
  logic [1:0] releases_q;
  logic       accept;

  assign accept = job_valid && job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q     <= 1'b0;
      job_half_q   <= 1'b0;
      ready_seen_q <= 1'b0;
      releases_q   <= '0;
    end else begin
      if (accept) begin
        active_q     <= 1'b1;
        job_half_q   <= job_half;
        ready_seen_q <= 1'b0;
        releases_q   <= '0;
      end else begin
        if (active_q && fire_ready[job_half_q]) begin
          ready_seen_q <= 1'b1;
        end
        if (|release_half) begin
          releases_q <= releases_q + 1'b1;
        end
        if (done) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Fire copies the descriptor and geometry when it takes a job. Both still hold from the job start
  // to its done, because a new descriptor follows the layer's last fire.
  a_layer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_q && $past(active_q) && !flush) |-> ($stable(desc) && $stable(geom)));

  // ACCUMULATOR READS
  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  a_read_after_fire_ready :
  assert property (@(posedge clk) (rst_n && !flush && (|acc_valid)) |-> ready_seen_q);

  a_read_lockstep :
  assert property (@(posedge clk) (rst_n && !flush) |->
    (acc_valid == '0) || (acc_valid == '1));

  a_read_own_half :
  assert property (@(posedge clk) (rst_n && !flush && (|acc_valid))
    |-> (acc_half == {NUM_PE{job_half_q}}));

  a_no_read_after_release :
  assert property (@(posedge clk) (rst_n && !flush && (|acc_valid)) |-> (releases_q == '0));

  // ROW CLASS
  // The read issue under the row release takes the sweep's registered row class in place of the
  // bank compare. Banks 6 to 8 hold the conv rows whose row mod 3 is 2.
  localparam logic [3:0] FREE_BANK = 4'd6;

  a_row_class :
  assert property (@(posedge clk) (rst_n && !flush && step_valid && step_conv)
    |-> (step_free == (step_bank >= FREE_BANK)));

  a_row_release_conv :
  assert property (@(posedge clk) (rst_n && !flush && row_release && step_valid) |-> step_conv);

  // FIRED ROWS
  // Under the row release the count of cleared conv rows belongs to the job's half, never leads
  // the sums returned for it (a conv row has cols x steps of them, also under 2x2 pooling), and
  // leaves with the release. The clear of the whole half comes only with a release.
  logic [23:0] returned_q;
  logic        release_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      returned_q <= '0;
    end else if (sum_tag_valid && acc_rvalid[0]) begin
      returned_q <= returned_q + 24'd1;
    end
  end

  always_ff @(posedge clk) begin
    release_q <= rst_n && !flush && (|release_half);
  end

  for (genvar h = 0; h < 2; h++) begin : g_fired
    a_fired_own_half :
    assert property (@(posedge clk) (rst_n && !flush && (fired_rows[h] != '0))
      |-> (active_q && (job_half_q == 1'(h)) && (fired_rows[h] <= job_rows)));

    a_fired_behind_reads :
    assert property (@(posedge clk) (rst_n && !flush && (fired_rows[h] != '0))
      |-> (24'(fired_rows[h]) * 24'(job_cols) * 24'(job_steps) <= returned_q));
  end

  a_fired_cleared :
  assert property (@(posedge clk) (rst_n && !flush && release_q) |-> (fired_rows == '0));

  a_clear_with_release :
  assert property (@(posedge clk) (rst_n && !flush && (|clear_half)) |-> (clear_half == release_half));

  // A flush or reset between a read and its data drops the data, so the check allows it.
  logic [1:0] cut_q;

  always_ff @(posedge clk) begin
    cut_q <= {cut_q[0], !rst_n || flush};
  end

  a_read_latency :
  assert property (@(posedge clk) (rst_n && !flush && acc_valid[0])
    |-> ##2 ((acc_rvalid == '1) || (cut_q != '0) || !rst_n || flush));

  // QUEUE WORDS
  // The tags of reads in flight and the step information queue have no reset. Each is read only
  // under a valid bit that resets, and must be known then.
  a_sum_tag_known :
  assert property (@(posedge clk) (rst_n && !flush && sum_tag_valid) |-> !$isunknown(sum_tag));

  a_info_known :
  assert property (@(posedge clk) (rst_n && !flush && info_valid) |-> !$isunknown(info_data));

  a_info_pop_valid :
  assert property (@(posedge clk) (rst_n && !flush && info_pop) |-> info_valid);

  // The merger's pipeline holds data without reset under valid bits of its own.
  a_pair_known :
  assert property (@(posedge clk) (rst_n && !flush && pair_valid && (pair_words != '0))
    |-> !$isunknown(pair_data[0]) && ((pair_words != 2'd2) || !$isunknown(pair_data[1])));

  // The parity of a merger stage is unknown as soon as one of its bits is.
  a_merge_valid_known :
  assert property (@(posedge clk) (rst_n && !flush) |-> !$isunknown(merge_valid));

  for (genvar s = 0; s < 4; s++) begin : g_merge_stage
    a_merge_stage_known :
    assert property (@(posedge clk) (rst_n && !flush && merge_valid[s]) |-> !$isunknown(merge_parity[s]));
  end

  // RELEASE
  a_release_own_half :
  assert property (@(posedge clk) (rst_n && !flush && (|release_half))
    |-> (active_q && (release_half == (2'b01 << job_half_q))));

  a_release_once :
  assert property (@(posedge clk) (rst_n && !flush && (|release_half)) |-> (releases_q == '0));

  a_done_after_release :
  assert property (@(posedge clk) (rst_n && !flush && done) |-> (active_q && (releases_q == 2'd1)));

  a_no_job_while_busy :
  assert property (@(posedge clk) (rst_n && !flush && job_ready) |-> (!active_q || done));

  // A flush is sampled in the antecedent of the next-cycle checks, since it clears their state.
  a_error_held :
  assert property (@(posedge clk) disable iff (!rst_n) (error && !flush) |=> error);

  // PARAMETER READS
  for (genvar p = 0; p < NUM_PE; p++) begin : g_param
    a_param_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (prm_valid[p] && !prm_ready[p] && !flush) |=> (prm_valid[p] && $stable(
        prm_addr[p]
    )));
  end

  // RECORDS
  a_seg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seg_valid && !seg_ready && !flush) |=> (seg_valid && $stable(
      seg_record
  )));

  // CHANNEL ORDER
  // Within a position the emitted channels must rise, and pairs must hold no event after a null slot.
  logic                 order_ok;
  logic                 dense_ok;
  logic                 have_last_q;
  logic [ EV_COL_W-1:0] last_col_q;
  logic [EV_CHAN_W-1:0] last_chan_q;
  logic                 have_last;
  logic [ EV_COL_W-1:0] last_col;
  logic [EV_CHAN_W-1:0] last_chan;

  always_comb begin
    logic       null_seen;
    cmb_event_t event_word;
    event_word = NULL_EVENT;
    order_ok   = 1'b1;
    dense_ok   = 1'b1;
    null_seen  = 1'b0;
    have_last  = have_last_q;
    last_col   = last_col_q;
    last_chan  = last_chan_q;
    for (int w = 0; w < 2; w++) begin
      if (w < int'(pair_words)) begin
        for (int i = 0; i < EVT_PER_WORD; i++) begin
          event_word = pair_data[w][32*i+:32];
          if (event_word == NULL_EVENT) begin
            null_seen = 1'b1;
          end else begin
            if (null_seen) begin
              dense_ok = 1'b0;
            end
            if (have_last && (event_word.col == last_col) && (event_word.chan <= last_chan)) begin
              order_ok = 1'b0;
            end
            have_last = 1'b1;
            last_col  = event_word.col;
            last_chan = event_word.chan;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      have_last_q <= 1'b0;
      last_col_q  <= '0;
      last_chan_q <= '0;
    end else if (pair_valid && pair_ready) begin
      have_last_q <= have_last && !pair_row_end;
      last_col_q  <= last_col;
      last_chan_q <= last_chan;
    end
  end

  a_channel_order :
  assert property (@(posedge clk) (rst_n && !flush && pair_valid && pair_ready) |-> order_ok);

  a_dense_pairs :
  assert property (@(posedge clk) (rst_n && !flush && pair_valid && pair_ready) |-> dense_ok);

  // RING OWNERSHIP
  // Published words stay untouched until the store frees them.
  logic [  RING_W:0] ring_size;
  logic [RING_W-1:0] ring_mask;
  logic [RING_W-1:0] free_ptr_q;
  logic [  RING_W:0] unfreed_q;
  logic [  RING_W:0] published;
  logic              write_ok0;
  logic              write_ok1;

  assign ring_size = (RING_W + 1)'(EVT_DEPTH) << ring_banks_log2;
  assign ring_mask = RING_W'(ring_size - 1'b1);
  assign published = (seg_valid && seg_ready)
      ? (RING_W + 1)'(seg_record.left_words + seg_record.body_words + seg_record.right_words) : '0;

  function automatic logic write_allowed(input logic [EVT_BANK_W-1:0] bank,
                                         input logic [EVT_AW-1:0] addr);
    logic [RING_W-1:0] word;
    logic [RING_W-1:0] distance;
    logic [RING_W-1:0] bank_mask;
    bank_mask = RING_W'((1 << ring_banks_log2) - 1);
    word      = (RING_W'(addr) << ring_banks_log2) | (RING_W'(bank - ring_bank) & bank_mask);
    distance  = (word - free_ptr_q) & ring_mask;
    return (RING_W + 1)'(distance) >= unfreed_q;
  endfunction

  assign write_ok0 = write_allowed(ring_bank0, ring_addr0);
  assign write_ok1 = write_allowed(ring_bank1, ring_addr1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      free_ptr_q <= '0;
      unfreed_q  <= '0;
    end else begin
      unfreed_q <= unfreed_q + published - (free_valid ? (RING_W + 1)'(free_words) : '0);
      if (free_valid) begin
        free_ptr_q <= (free_ptr_q + RING_W'(free_words)) & ring_mask;
      end
    end
  end

  a_free_only_published :
  assert property (@(posedge clk) (rst_n && !flush && free_valid)
    |-> ((RING_W + 1)'(free_words) <= unfreed_q));

  a_ring_write_owned0 :
  assert property (@(posedge clk) (rst_n && !flush && ring_valid0 && ring_ready0) |-> write_ok0);

  a_ring_write_owned1 :
  assert property (@(posedge clk) (rst_n && !flush && ring_valid1 && ring_ready1) |-> write_ok1);

  a_unfreed_in_ring :
  assert property (@(posedge clk) (rst_n && !flush) |-> unfreed_q <= ring_size);

endmodule

bind cmb_fire cmb_fire_chk #(
    .NUM_PE  (NUM_PE),
    .FLIGHT_W(FLIGHT_W),
    .INFO_W  (INFO_W),
    .STEP_W  (STEP_W)
) u_cmb_fire_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .desc           (desc),
    .geom           (geom),
    .ring_bank      (ring_bank),
    .ring_banks_log2(ring_banks_log2),
    .job_valid      (job.job_valid),
    .job_ready      (job.job_ready),
    .job_half       (job.job.half),
    .done           (job.done),
    .error          (job.error),
    .acc_valid      (acc_rd.valid),
    .acc_half       (acc_rd.half),
    .acc_rvalid     (acc_rd.rvalid),
    .prm_valid      (prm.valid),
    .prm_ready      (prm.ready),
    .prm_addr       (prm.addr),
    .fire_ready     (hazard.fire_ready),
    .release_half   (hazard.release_half),
    .clear_half     (hazard.clear_half),
    .fired_rows     (hazard.fired_rows),
    .job_rows       (job_q.rows),
    .job_cols       (job_q.cols),
    .job_steps      (steps_q),
    .ring_valid0    (ring_wr0.valid),
    .ring_ready0    (ring_wr0.ready),
    .ring_bank0     (ring_wr0.bank),
    .ring_addr0     (ring_wr0.addr),
    .ring_valid1    (ring_wr1.valid),
    .ring_ready1    (ring_wr1.ready),
    .ring_bank1     (ring_wr1.bank),
    .ring_addr1     (ring_wr1.addr),
    .seg_valid      (seg.valid),
    .seg_ready      (seg.ready),
    .seg_record     (seg.rec),
    .free_valid     (seg.free_valid),
    .free_words     (seg.free_words),
    .pair_valid     (pair_valid),
    .pair_ready     (pair_ready),
    .pair_words     (pair_words),
    .pair_data      (pair_data),
    .pair_row_end   (pair_row_end),
    .sum_tag_valid  (flight_valid_q[ACC_LATENCY-1]),
    .sum_tag        (flight_tag_q[ACC_LATENCY-1]),
    .info_valid     (info_valid),
    .info_pop       (info_pop),
    .info_data      ({
      info_chan,
      info_col,
      info_seg,
      info_seg_end,
      info_row_end,
      info_last,
      info_slot,
      info_chunk,
      info_chunk_end
    }),
    .merge_valid    ({u_merge.s4_valid_q, u_merge.s3_valid_q, u_merge.s2_valid_q, u_merge.s1_valid_q}),
    .merge_parity   ({
      ^u_merge.s4_q,
      ^u_merge.s3_q,
      ^{u_merge.s2_info_q, u_merge.s2_values_q, u_merge.s2_local_q, u_merge.s2_offset_q, u_merge.s2_total_q},
      ^{u_merge.s1_info_q, u_merge.s1_values_q, u_merge.s1_local_q, u_merge.s1_count_q}
    }),
    .step_valid     (step_valid),
    .step_conv      (!pw && !fc),
    .step_bank      (step_bank),
    .step_free      (step_free),
    .row_release    (row_release_q)
);
