// Fire unit: reads a tile's sums, requantizes them and writes the nonzero outputs to the output ring.
module cmb_fire #(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    // Both serve every unit, and fire copies only some of their fields when it takes a job.
    // verilator lint_off UNUSEDSIGNAL
    input cmb_pkg::cmb_desc_t desc,
    input cmb_pkg::cmb_geom_t geom,
    // verilator lint_on UNUSEDSIGNAL
          cmb_fire_if.fire    job,
          cmb_wrd_if.req      prm,
          cmb_acc_rd_if.fire  acc_rd,
          cmb_hazard_if.fire  hazard,
          cmb_ebank_if.req    ring_wr0,
          cmb_ebank_if.req    ring_wr1,
          cmb_seg_if.fire     seg
);

  import cmb_pkg::*;

  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int NUM_BLOCKS = (NUM_PE > MULTS) ? NUM_PE : MULTS;
  localparam int CHAN_W = EV_CHAN_W + 1;
  localparam int SLOT_W = $clog2(MAX_GROUPS);
  // An FC step reads the 4 NUM_PE neurons of one bank and word, and a layer has at most the 4096
  // channels of any mode or the 28 words of 36 NUM_PE neurons, whichever is fewer. Filter groups
  // and PW banks are never more than 9.
  localparam int FC_NEURONS = (ACC_DEPTH * CH_PER_PE * NUM_PE < MAX_CHANNELS)
      ? ACC_DEPTH * CH_PER_PE * NUM_PE : MAX_CHANNELS;
  localparam int FC_STEPS = (FC_NEURONS + GROUP_CHANS - 1) / GROUP_CHANS;
  localparam int STEP_W = $clog2(((FC_STEPS > MAX_GROUPS) ? FC_STEPS : MAX_GROUPS) + 1);
  localparam int QUEUE_DEPTH = 7;  // covers the read credit loop
  localparam int RESULT_DEPTH = 12;  // covers the requantizer and collector latency
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ACC_LATENCY = 3;  // read issue to sums, through the group register
  localparam int FLIGHT_STAGES = ACC_LATENCY + 2;  // and the lane's sum and bias registers
  localparam int READ_GROUP = 4;  // PEs behind one copy of the read request
  localparam int READ_GROUPS = (NUM_PE + READ_GROUP - 1) / READ_GROUP;
  localparam int INFO_DEPTH = 16;  // steps between read and merger
  localparam int INFO_W = EV_CHAN_W + EV_COL_W + 13;
  localparam int FLIGHT_W = SLOT_W + 6;
  localparam int QUIET_CYCLES = 3;  // outstanding reads drain after a flush
  localparam int RING_W = EVT_AW + 3;

  if ((GROUP_CHANS & (GROUP_CHANS - 1)) != 0) begin : g_num_pe_check
    $error("cmb_fire needs a power-of-two NUM_PE");
  end

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PLAN,
    ST_WAIT,
    ST_LOAD,
    ST_SWEEP,
    ST_DRAIN,
    ST_ERROR,
    ST_EMPTY
  } state_e;

  state_e state_q;
  cmb_fire_job_t job_q;
  logic [1:0] quiet_q;
  logic accept_job;

  // JOB SETUP
  logic pw;
  logic fc;
  logic dw;
  logic chan_major;
  cmb_pool_e pool;
  logic pool_max;
  logic pool_avg;
  logic [3:0] pw_banks;  // ceil(F / 4)
  cmb_act_e act;
  logic [7:0] relu6_code;
  logic weight_sub;
  logic [2:0] groups_e;
  logic [4:0] groups_g;
  logic [5:0] filters;
  logic [1:0] band;
  logic [EVT_BANK_W-1:0] ring_bank;
  logic [2:0] ring_banks_log2;
  logic ring_chan_major;
  logic [7:0] sweep_pitch;
  logic [ACC_AW-1:0] tile_w3;
  logic [ACC_AW-1:0] group_words;
  logic [CHAN_W-1:0] chan_limit_q;
  logic [EV_CHAN_W-1:0] chan_base_q;
  logic [WGT_AW-1:0] param_word_q;
  logic [STEP_W-1:0] steps_q;  // filter groups, PW banks or FC steps
  logic [15:0] rec_row_q;  // first output row and column after pooling
  logic [11:0] rec_col_q;
  logic row_odd_q;
  logic col_odd_q;
  logic [7:0] pw_pitch_q;
  logic [7:0] pw_cols_q;
  logic [7:0] pw_rows_q;
  logic [15:0] pw_words_q;
  logic empty_q;  // pooling leaves the job without outputs
  logic [NUM_PE-1:0][CHAN_W-1:0] lane_chan_first;
  logic [NUM_PE-1:0][CHAN_W-1:0] lane_chan_end;
  logic [CHAN_W-1:0] lane_chan_step;
  logic [7:0] body_first;
  logic [7:0] right_first;
  logic [2:0][4:0] seg_chunks;
  logic [2:0][RING_W-1:0] seg_base_q;
  logic [2:0][15:0] seg_words_q;
  logic [RING_W-1:0] row_words_q;

  cmb_fire_setup #(
      .NUM_PE(NUM_PE),
      .STEP_W(STEP_W)
  ) u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .desc           (desc),
      .geom           (geom),
      .job_q          (job_q),
      .start          (accept_job),
      .setup          (state_q == ST_SETUP),
      .plan           (state_q == ST_PLAN),
      .settle         (state_q == ST_WAIT),
      .pw             (pw),
      .fc             (fc),
      .dw             (dw),
      .chan_major     (chan_major),
      .pool           (pool),
      .pool_max       (pool_max),
      .pool_avg       (pool_avg),
      .pw_banks       (pw_banks),
      .act            (act),
      .relu6_code     (relu6_code),
      .weight_sub     (weight_sub),
      .groups_e       (groups_e),
      .groups_g       (groups_g),
      .filters        (filters),
      .band           (band),
      .ring_bank      (ring_bank),
      .ring_banks_log2(ring_banks_log2),
      .ring_chan_major(ring_chan_major),
      .sweep_pitch    (sweep_pitch),
      .tile_w3        (tile_w3),
      .group_words    (group_words),
      .chan_limit_q   (chan_limit_q),
      .chan_base_q    (chan_base_q),
      .param_word_q   (param_word_q),
      .steps_q        (steps_q),
      .rec_row_q      (rec_row_q),
      .rec_col_q      (rec_col_q),
      .row_odd_q      (row_odd_q),
      .col_odd_q      (col_odd_q),
      .pw_pitch_q     (pw_pitch_q),
      .pw_cols_q      (pw_cols_q),
      .pw_rows_q      (pw_rows_q),
      .pw_words_q     (pw_words_q),
      .empty_q        (empty_q),
      .lane_chan_first(lane_chan_first),
      .lane_chan_end  (lane_chan_end),
      .lane_chan_step (lane_chan_step),
      .body_first     (body_first),
      .right_first    (right_first),
      .seg_chunks     (seg_chunks),
      .seg_base_q     (seg_base_q),
      .seg_words_q    (seg_words_q),
      .row_words_q    (row_words_q)
  );

  // LANE INTERFACE
  logic [NUM_PE-1:0]                    load_done;
  logic [NUM_PE-1:0]                    load_error;
  logic [NUM_PE-1:0]                    param_have;
  logic                                 load_start;
  logic [NUM_PE-1:0][QCOUNT_W-1:0]      queue_count;
  logic [NUM_PE-1:0]                    lane_idle;
  logic                                 gather_idle;
  logic [NUM_PE-1:0]                    result_valid;
  logic [NUM_PE-1:0]                    result_ready;
  logic [NUM_PE-1:0][   LANES-1:0][7:0] result_values;
  logic                                 step_pop;
  logic                                 chunk_pop;

  // CONTROL
  // FC parameters stream in while the sweep runs, so its sweep starts without waiting for them.
  // A PW job can hand its last storage tile to the store while the lanes still requantize
  // positions past the tile's last column, so the job ends only when the lanes are empty too.
  logic                                 sweep_start;
  logic                                 last_issued;
  logic                                 ring_done;
  logic                                 ring_done_q;
  logic                                 drained;
  logic                                 ring_stall;
  logic                                 error_q;
  logic                                 done_q;

  assign accept_job = job.job_valid && job.job_ready;
  assign drained    = (ring_done || ring_done_q) && (&lane_idle) && gather_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || sweep_start) begin
      ring_done_q <= 1'b0;
    end else if (ring_done) begin
      ring_done_q <= 1'b1;
    end
  end
  assign load_start  = (state_q == ST_WAIT) && hazard.fire_ready[job_q.half] && !empty_q;
  assign sweep_start = (state_q == ST_LOAD) && (fc || (&load_done)) && !(|load_error);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= ST_IDLE;
      quiet_q <= 2'(QUIET_CYCLES);
      error_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
      if ((|load_error) && (state_q != ST_ERROR)) begin
        state_q <= ST_ERROR;
        error_q <= 1'b1;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (accept_job) begin
              state_q <= ST_SETUP;
            end
          end
          ST_SETUP: begin
            state_q <= ST_PLAN;
          end
          ST_PLAN: begin
            state_q <= ST_WAIT;
          end
          ST_WAIT: begin
            if (load_start) begin
              state_q <= ST_LOAD;
            end else if (empty_q && hazard.fire_ready[job_q.half]) begin
              state_q <= ST_EMPTY;
            end
          end
          ST_EMPTY: begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
          ST_LOAD: begin
            if (sweep_start) begin
              state_q <= ST_SWEEP;
            end
          end
          ST_SWEEP: begin
            if (last_issued) begin
              state_q <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (drained) begin
              state_q <= ST_IDLE;
              done_q  <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_q <= '0;
    end else if (accept_job) begin
      job_q <= job.job;
    end
  end

  // ROW RELEASE
  // Under carry tiling the half is released row by row, and fire's reads clear the sums they
  // read. Only the depthwise streams enter a half under fire, so other modes keep the whole
  // release. A 2x2 pooled job with an odd row or column count never reads its last conv row or
  // column, so it keeps the whole release too, which clears those sums.
  logic carry_q;
  logic row_release_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      carry_q       <= 1'b0;
      row_release_q <= 1'b0;
    end else begin
      if (accept_job) begin
        carry_q <= desc.ctrl.carry;
      end
      if (state_q == ST_WAIT) begin
        row_release_q <= carry_q && dw && (pool != POOL_3X3) && (job_q.rows != '0)
            && (job_q.cols != '0) && !((pool == POOL_2X2) && (job_q.rows[0] || job_q.cols[0]));
      end
    end
  end

  assign job.job_ready         = (state_q == ST_IDLE) && (quiet_q == '0);
  assign job.done              = done_q;
  assign job.error             = error_q;
  assign job.stat_stall_output = ring_stall;

  // SWEEP
  logic                 step_valid;
  logic [          3:0] step_bank;
  logic [   ACC_AW-1:0] step_addr;
  logic [   SLOT_W-1:0] step_slot;
  logic [   STEP_W-1:0] step_need;
  logic                 step_first;
  logic                 step_end;
  logic [          3:0] step_count;
  logic                 step_last;
  logic                 step_free;
  logic                 info_push;
  logic [EV_CHAN_W-1:0] info_in_chan;
  logic [ EV_COL_W-1:0] info_in_col;
  logic [          1:0] info_in_seg;
  logic                 info_in_seg_end;
  logic                 info_in_row_end;
  logic [          2:0] info_in_slot;
  logic [          3:0] info_in_chunk;
  logic                 info_in_chunk_end;
  logic                 issue;
  logic                 credit_ok;
  logic                 info_in_ready;

  cmb_fire_sweep #(
      .NUM_PE(NUM_PE),
      .STEP_W(STEP_W)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .prepare       (state_q == ST_WAIT),
      .start         (sweep_start),
      .pw            (pw),
      .fc            (fc),
      .chan_major    (chan_major),
      .pool          (pool),
      .rows          (fc ? 8'd1 : job_q.rows),
      .cols          (fc ? 8'd1 : job_q.cols),
      .row_odd       (row_odd_q),
      .col_odd       (col_odd_q),
      .groups        (steps_q),
      .words         (pw_words_q),
      .pitch         (sweep_pitch),
      .band          (band),
      .tile_w3       (tile_w3),
      .group_words   (group_words),
      .chan_base     (chan_base_q),
      .advance       (issue),
      .step_valid    (step_valid),
      .step_bank     (step_bank),
      .step_addr     (step_addr),
      .step_slot     (step_slot),
      .step_need     (step_need),
      .step_first    (step_first),
      .step_end      (step_end),
      .step_count    (step_count),
      .step_last     (step_last),
      .step_free     (step_free),
      .info_push     (info_push),
      .info_chan     (info_in_chan),
      .info_col      (info_in_col),
      .info_seg      (info_in_seg),
      .info_seg_end  (info_in_seg_end),
      .info_row_end  (info_in_row_end),
      .info_slot     (info_in_slot),
      .info_chunk    (info_in_chunk),
      .info_chunk_end(info_in_chunk_end)
  );

  // READ CREDITS
  // A read is issued only when every lane queue can take it together with the reads in flight,
  // because the accumulator port has no backpressure.
  logic [FLIGHT_STAGES-1:0]             flight_valid_q;
  logic [ACC_LATENCY-1:0][FLIGHT_W-1:0] flight_tag_q;
  logic [ACC_LATENCY-1:0]               flight_last_q;
  logic [ACC_LATENCY-1:0]               flight_row_q;  // last read of a row or pooled row
  logic [     QCOUNT_W:0]               in_flight;
  logic [     SLOT_W-1:0]               sum_slot;
  logic                                 sum_first;
  logic                                 sum_end;
  logic [            3:0]               sum_count;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < FLIGHT_STAGES; s++) begin
      in_flight = in_flight + (QCOUNT_W + 1)'(flight_valid_q[s]);
    end
  end

  always_comb begin
    credit_ok = 1'b1;
    for (int p = 0; p < NUM_PE; p++) begin
      if ((QCOUNT_W + 1)'(queue_count[p]) + in_flight >= (QCOUNT_W + 1)'(QUEUE_DEPTH)) begin
        credit_ok = 1'b0;
      end
    end
  end

  // Under the row release, updates of the next tile enter the half while it is swept, and a
  // slice has one read port per half. Those updates reach only the tile's rows 0 and 1, in banks
  // 0 to 5, so reads of these banks pause while any of them is in flight, which the half's
  // readiness shows, and reads of banks 6 to 8 go on. The readiness is registered on the way in,
  // and an update takes at least five cycles from its issue to a slice's read stage, longer than
  // the three that a read issued behind the last ready cycle needs to leave it. The sweep keeps the
  // step's row class in a register of its own, since the bank comes too late for the issue. The row
  // release is set for depthwise jobs only, whose banks follow the row and column.
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= hazard.fire_ready[job_q.half];
    end
  end

  assign issue = (state_q == ST_SWEEP) && step_valid && credit_ok && info_in_ready && (&param_have)
      && (ready_q || !row_release_q || step_free);
  assign last_issued = issue && step_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_valid_q <= '0;
      flight_last_q  <= '0;
      flight_row_q   <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[FLIGHT_STAGES-2:0], issue};
      flight_last_q  <= {flight_last_q[ACC_LATENCY-2:0], last_issued};
      flight_row_q   <= {flight_row_q[ACC_LATENCY-2:0], issue && step_end && info_in_row_end};
    end
  end

  always_ff @(posedge clk) begin
    flight_tag_q <= {flight_tag_q[ACC_LATENCY-2:0], {step_slot, step_first, step_end, step_count}};
  end

  assign {sum_slot, sum_first, sum_end, sum_count} = flight_tag_q[ACC_LATENCY-1];

  // READ REQUEST COPIES
  // Each group of PEs takes the read request from a copy of its own, so that no net reaches all the
  // accumulators. The copies are kept apart in synthesis, which would otherwise join them.
  for (genvar g = 0; g < READ_GROUPS; g++) begin : g_read_group

    (* keep *) logic              read_valid_q;
    (* keep *) logic              read_half_q;
    (* keep *) logic [       3:0] read_bank_q;
    (* keep *) logic [ACC_AW-1:0] read_addr_q;
    (* keep *) logic              read_clear_q;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        read_valid_q <= 1'b0;
        read_half_q  <= 1'b0;
        read_bank_q  <= '0;
        read_addr_q  <= '0;
        read_clear_q <= 1'b0;
      end else begin
        read_valid_q <= issue;
        read_half_q  <= job_q.half;
        read_bank_q  <= step_bank;
        read_addr_q  <= step_addr;
        read_clear_q <= row_release_q;
      end
    end

    for (genvar p = g * READ_GROUP; p < (g + 1) * READ_GROUP && p < NUM_PE; p++) begin : g_acc_rd
      assign acc_rd.valid[p]      = read_valid_q;
      assign acc_rd.half[p]       = read_half_q;
      assign acc_rd.bank[p]       = read_bank_q;
      assign acc_rd.addr[p]       = read_addr_q;
      assign hazard.read_clear[p] = read_clear_q;
    end

  end

  // RELEASE
  // The half is released once its last read has returned, because the accumulator clears the
  // half's valid bits in the release cycle. A job without outputs releases it unread. Under the
  // row release the reads have cleared every sum already, and the half may hold updates of its
  // next tile by then, so the release clears nothing.
  logic [1:0] release_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      release_q <= '0;
    end else begin
      release_q <= '0;
      if ((flight_valid_q[ACC_LATENCY-1] && flight_last_q[ACC_LATENCY-1])
          || ((state_q == ST_WAIT) && empty_q && hazard.fire_ready[job_q.half])) begin
        release_q[job_q.half] <= 1'b1;
      end
    end
  end

  assign hazard.release_half = release_q;
  assign hazard.clear_half   = row_release_q ? 2'b00 : release_q;

  // FIRED ROWS
  // A row counts once its last read has returned, two cycles after the accumulators wrote the
  // clears of its words. The dispatcher registers the count before its streams compare with it,
  // and an update takes several more cycles from the issue to the read stage of its slice, so no
  // update reads a word of the row before the word's clear is written.
  logic [7:0] fired_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fired_q <= '0;
    end else if (|release_q) begin
      fired_q <= '0;
    end else if (row_release_q && flight_valid_q[ACC_LATENCY-1] && flight_row_q[ACC_LATENCY-1]) begin
      fired_q <= fired_q + ((pool == POOL_2X2) ? 8'd2 : 8'd1);
    end
  end

  assign hazard.fired_rows[0] = job_q.half ? 8'd0 : fired_q;
  assign hazard.fired_rows[1] = job_q.half ? fired_q : 8'd0;

  // STEP INFO
  logic                            info_valid;
  logic                            info_pop;
  logic [           EV_CHAN_W-1:0] info_chan;
  logic [            EV_COL_W-1:0] info_col;
  logic [                     1:0] info_seg;
  logic                            info_seg_end;
  logic                            info_row_end;
  logic                            info_last;
  logic [                     2:0] info_slot;
  logic [                     3:0] info_chunk;
  logic                            info_chunk_end;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(INFO_DEPTH+1)-1:0] info_count;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  cmb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .in_valid(issue && info_push),
      .in_ready(info_in_ready),
      .in_data({
        info_in_chan,
        info_in_col,
        info_in_seg,
        info_in_seg_end,
        info_in_row_end,
        step_last,
        info_in_slot,
        info_in_chunk,
        info_in_chunk_end
      }),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data({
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
      .count(info_count)
  );

  // FIRE LANES
  for (genvar p = 0; p < NUM_PE; p++) begin : g_lane
    cmb_fire_lane #(
        .QUEUE_DEPTH (QUEUE_DEPTH),
        .RESULT_DEPTH(RESULT_DEPTH),
        .SPREAD      (NUM_PE),
        .STEP_W      (STEP_W)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .act          (act),
        .relu6_code   (relu6_code),
        .pool_max     (pool_max),
        .pool_avg     (pool_avg),
        .load_start   (load_start),
        .load_words   (steps_q),
        .load_stream  (fc),
        .load_word    (param_word_q),
        .load_sub     (weight_sub),
        .chan_first   (lane_chan_first[p]),
        .chan_step    (lane_chan_step),
        .chan_spread  (dw),
        .chan_end     (lane_chan_end[p]),
        .load_done    (load_done[p]),
        .load_error   (load_error[p]),
        .param_need   (step_need),
        .param_have   (param_have[p]),
        .prm_valid    (prm.valid[p]),
        .prm_ready    (prm.ready[p]),
        .prm_sub      (prm.sub[p]),
        .prm_addr     (prm.addr[p]),
        .prm_rvalid   (prm.rvalid[p]),
        .prm_rdata    (prm.rdata[p]),
        .sum_valid    (flight_valid_q[ACC_LATENCY-1] && acc_rd.rvalid[p]),
        .sum_slot     (sum_slot),
        .sum_first    (sum_first),
        .sum_end      (sum_end),
        .sum_count    (sum_count),
        .sum_data     (acc_rd.rdata[p]),
        .queue_count  (queue_count[p]),
        .idle         (lane_idle[p]),
        .result_valid (result_valid[p]),
        .result_ready (result_ready[p]),
        .result_values(result_values[p])
    );
  end

  // PW GATHER
  logic                                  gather_valid;
  logic [NUM_BLOCKS-1:0][LANES-1:0][7:0] gather_values;
  logic [ EV_CHAN_W-1:0]                 gather_chan;
  logic [  EV_COL_W-1:0]                 gather_col;
  logic [           1:0]                 gather_seg;
  logic                                  gather_seg_end;
  logic                                  gather_row_end;
  logic                                  gather_last;
  logic [    NUM_PE-1:0]                 gather_ready;

  cmb_fire_gather #(
      .NUM_PE    (NUM_PE),
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gather (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .enable      (pw && !chan_major),
      .start       (sweep_start),
      .groups_e    (groups_e),
      .groups_g    (groups_g),
      .filters     (filters),
      .banks       (pw_banks),
      .pitch       (pw_pitch_q),
      .cols        (pw_cols_q),
      .rows        (pw_rows_q),
      .band        (band),
      .chan_base   (chan_base_q),
      .lane_valid  (result_valid),
      .lane_values (result_values),
      .lane_ready  (gather_ready),
      .idle        (gather_idle),
      .step_valid  (gather_valid),
      .step_values (gather_values),
      .step_chan   (gather_chan),
      .step_col    (gather_col),
      .step_seg    (gather_seg),
      .step_seg_end(gather_seg_end),
      .step_row_end(gather_row_end),
      .step_last   (gather_last),
      .step_pop    (step_pop && pw)
  );

  // CHANNEL ORDER
  // A DW step holds channel p + NUM_PE k of the group in lane k of PE p, so its results are
  // taken by lane, then by PE, to give the merger and the collector rising channels.
  logic [NUM_PE-1:0][LANES-1:0][7:0] ordered_values;

  always_comb begin
    for (int c = 0; c < GROUP_CHANS; c++) begin
      if (dw) begin
        ordered_values[c/LANES][c%LANES] = result_values[c%NUM_PE][c/NUM_PE];
      end else begin
        ordered_values[c/LANES][c%LANES] = result_values[c/LANES][c%LANES];
      end
    end
  end

  // MERGER INPUT
  // Conv, DW and FC steps take one result of every lane, PW steps one gathered PE.
  logic [NUM_BLOCKS-1:0]                 merge_valid;
  logic [NUM_BLOCKS-1:0][LANES-1:0][7:0] merge_values;
  logic                                  merge_info_valid;
  logic [ EV_CHAN_W-1:0]                 merge_chan;
  logic [  EV_COL_W-1:0]                 merge_col;
  logic [           1:0]                 merge_seg;
  logic                                  merge_seg_end;
  logic                                  merge_row_end;
  logic                                  merge_last;

  always_comb begin
    merge_valid  = '1;
    merge_values = '0;
    if (pw) begin
      merge_values     = gather_values;
      merge_info_valid = gather_valid && !chan_major;
      merge_chan       = gather_chan;
      merge_col        = gather_col;
      merge_seg        = gather_seg;
      merge_seg_end    = gather_seg_end;
      merge_row_end    = gather_row_end;
      merge_last       = gather_last;
    end else begin
      merge_valid[NUM_PE-1:0]  = result_valid;
      merge_values[NUM_PE-1:0] = ordered_values;
      merge_info_valid         = info_valid && !chan_major;
      merge_chan               = info_chan;
      merge_col                = info_col;
      merge_seg                = info_seg;
      merge_seg_end            = info_seg_end;
      merge_row_end            = info_row_end;
      merge_last               = info_last;
    end
  end

  assign info_pop = chan_major ? chunk_pop : (step_pop && !pw);


  always_comb begin
    if (chan_major) begin
      result_ready = {NUM_PE{chunk_pop}};
    end else if (pw) begin
      result_ready = gather_ready;
    end else begin
      result_ready = {NUM_PE{step_pop}};
    end
  end

  // MERGER
  logic                       pair_valid;
  logic                       pair_ready;
  logic [1:0]                 pair_words;
  logic [1:0][EVT_WORD_W-1:0] pair_data;
  logic [1:0]                 pair_seg;
  logic                       pair_seg_end;
  logic                       pair_row_end;
  logic                       pair_last;

  cmb_fire_merge #(
      .NUM_PE(NUM_BLOCKS)
  ) u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .lane_valid  (merge_valid),
      .lane_values (merge_values),
      .info_valid  (merge_info_valid),
      .info_chan   (merge_chan),
      .info_col    (merge_col),
      .info_seg    (merge_seg),
      .info_seg_end(merge_seg_end),
      .info_row_end(merge_row_end),
      .info_last   (merge_last),
      .step_pop    (step_pop),
      .out_valid   (pair_valid),
      .out_ready   (pair_ready),
      .out_words   (pair_words),
      .out_data    (pair_data),
      .out_seg     (pair_seg),
      .out_seg_end (pair_seg_end),
      .out_row_end (pair_row_end),
      .out_last    (pair_last)
  );

  // CHANNEL-MAJOR ROWS
  logic                       dir_valid;
  logic                       dir_ready;
  logic [1:0]                 dir_words;
  logic [1:0][    RING_W-1:0] dir_offset;
  logic [1:0][EVT_WORD_W-1:0] dir_data;
  logic                       dir_row_end;
  logic                       dir_last;

  cmb_fire_chunk #(
      .NUM_PE(NUM_PE)
  ) u_chunk (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .pw            (pw),
      .groups_g      (groups_g),
      .filters       (filters),
      .chans         (chan_limit_q),
      .chan_base     (chan_base_q),
      .seg_chunks    (seg_chunks),
      .seg_base      (seg_base_q),
      .lane_valid    (result_valid),
      .lane_values   (ordered_values),
      .info_valid    (info_valid && chan_major),
      .info_chan     (info_chan),
      .info_col      (info_col),
      .info_seg      (info_seg),
      .info_slot     (info_slot),
      .info_chunk    (info_chunk),
      .info_chunk_end(info_chunk_end),
      .info_row_end  (info_row_end),
      .info_last     (info_last),
      .step_pop      (chunk_pop),
      .out_valid     (dir_valid),
      .out_ready     (dir_ready),
      .out_words     (dir_words),
      .out_offset    (dir_offset),
      .out_data      (dir_data),
      .out_row_end   (dir_row_end),
      .out_last      (dir_last)
  );

  // OUTPUT RING
  cmb_fire_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .start          (sweep_start),
      .ring_bank      (ring_bank),
      .ring_banks_log2(ring_banks_log2),
      .out_row        (rec_row_q),
      .out_col        (rec_col_q),
      .strip          (fc ? 16'd0 : job_q.strip),
      .slice          (fc ? 8'd0 : job_q.slice),
      .chan_major     (ring_chan_major),
      .body_first     (body_first),
      .right_first    (right_first),
      .in_valid       (pair_valid),
      .in_ready       (pair_ready),
      .in_words       (pair_words),
      .in_data        (pair_data),
      .in_seg         (pair_seg),
      .in_seg_end     (pair_seg_end),
      .in_row_end     (pair_row_end),
      .in_last        (pair_last),
      .dir_mode       (chan_major),
      .dir_valid      (dir_valid),
      .dir_ready      (dir_ready),
      .dir_words      (dir_words),
      .dir_offset     (dir_offset),
      .dir_data       (dir_data),
      .dir_row_end    (dir_row_end),
      .dir_last       (dir_last),
      .dir_row_words  (row_words_q),
      .dir_seg_words  (seg_words_q),
      .ring_wr0       (ring_wr0),
      .ring_wr1       (ring_wr1),
      .seg            (seg),
      .stall          (ring_stall),
      .done           (ring_done)
  );

endmodule
