// Fire unit: reads a tile's sums, requantizes them and writes the nonzero outputs to the output ring.
module cmb_fire #(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    // Both serve every unit, and fire reads only some of their fields.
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

  localparam int SLICE_CHANS = NUM_PE * CH_PER_PE;
  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int LIMIT_W = $clog2(SLICE_CHANS + 1);
  localparam int GROUP_W = $clog2(MAX_GROUPS + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int RESULT_DEPTH = 8;
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ACC_LATENCY = 2;  // read request to sums
  localparam int INFO_DEPTH = 16;  // steps between read and merger
  localparam int INFO_W = GROUP_W + EV_COL_W + 5;
  localparam int QUIET_CYCLES = 3;  // outstanding reads drain after a flush
  localparam int BASE_W = 20;

  if ((GROUP_CHANS & (GROUP_CHANS - 1)) != 0) begin : g_num_pe_check
    $error("cmb_fire needs a power-of-two NUM_PE");
  end

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_WAIT,
    ST_LOAD,
    ST_SWEEP,
    ST_DRAIN,
    ST_ERROR
  } state_e;

  state_e                        state_q;
  cmb_fire_job_t                 job_q;
  logic          [          1:0] quiet_q;
  logic                          accept_job;

  // JOB SETUP
  logic          [   BASE_W-1:0] slice_base;
  logic signed   [     BASE_W:0] slice_left;
  logic          [  LIMIT_W-1:0] chan_limit_q;
  logic          [EV_CHAN_W-1:0] chan_base_q;
  logic          [   WGT_AW-1:0] param_word_q;
  logic          [  GROUP_W-1:0] groups;

  assign groups     = GROUP_W'(job_q.groups);
  assign slice_base = BASE_W'(job_q.slice) * BASE_W'(SLICE_CHANS);
  assign slice_left = $signed({1'b0, BASE_W'(desc.out_c)}) - $signed({1'b0, slice_base});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      chan_limit_q <= '0;
      chan_base_q  <= '0;
      param_word_q <= '0;
    end else if (state_q == ST_SETUP) begin
      if (slice_left <= 0) begin
        chan_limit_q <= '0;
      end else if (slice_left >= (BASE_W + 1)'(SLICE_CHANS)) begin
        chan_limit_q <= LIMIT_W'(SLICE_CHANS);
      end else begin
        chan_limit_q <= LIMIT_W'(slice_left);
      end
      chan_base_q  <= slice_base[EV_CHAN_W-1:0];
      param_word_q <= desc.param_base + WGT_AW'(job_q.slice * geom.groups);
    end
  end

  // LANE INTERFACE
  logic [NUM_PE-1:0]                    load_done;
  logic [NUM_PE-1:0]                    load_error;
  logic                                 load_start;
  logic [NUM_PE-1:0][QCOUNT_W-1:0]      queue_count;
  logic [NUM_PE-1:0]                    result_valid;
  logic [NUM_PE-1:0][   LANES-1:0][7:0] result_values;
  logic                                 step_pop;

  // CONTROL
  logic                                 sweep_start;
  logic                                 last_issued;
  logic                                 ring_done;
  logic                                 ring_stall;
  logic                                 error_q;
  logic                                 done_q;

  assign accept_job  = job.job_valid && job.job_ready;
  assign load_start  = (state_q == ST_WAIT) && hazard.fire_ready[job_q.half];
  assign sweep_start = (state_q == ST_LOAD) && (&load_done) && !(|load_error);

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
      case (state_q)
        ST_IDLE: begin
          if (accept_job) begin
            state_q <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          state_q <= ST_WAIT;
        end
        ST_WAIT: begin
          if (load_start) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (|load_error) begin
            state_q <= ST_ERROR;
            error_q <= 1'b1;
          end else if (sweep_start) begin
            state_q <= ST_SWEEP;
          end
        end
        ST_SWEEP: begin
          if (last_issued) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (ring_done) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_q <= '0;
    end else if (accept_job) begin
      job_q <= job.job;
    end
  end

  assign job.job_ready         = (state_q == ST_IDLE) && (quiet_q == '0);
  assign job.done              = done_q;
  assign job.error             = error_q;
  assign job.stat_stall_output = ring_stall;

  // SWEEP
  logic                step_valid;
  logic [         3:0] step_bank;
  logic [  ACC_AW-1:0] step_addr;
  logic [ GROUP_W-1:0] step_group;
  logic [EV_COL_W-1:0] step_col;
  logic [         1:0] step_seg;
  logic                step_seg_end;
  logic                step_row_end;
  logic                step_last;
  logic                issue;
  logic                credit_ok;
  logic                info_in_ready;

  cmb_fire_sweep u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (sweep_start),
      .rows        (job_q.rows),
      .cols        (job_q.cols),
      .groups      (groups),
      .band        (desc.out_band),
      .tile_w3     (geom.tile_w3[ACC_AW-1:0]),
      .group_words (geom.group_words),
      .advance     (issue),
      .step_valid  (step_valid),
      .step_bank   (step_bank),
      .step_addr   (step_addr),
      .step_group  (step_group),
      .step_col    (step_col),
      .step_seg    (step_seg),
      .step_seg_end(step_seg_end),
      .step_row_end(step_row_end),
      .step_last   (step_last)
  );

  // READ CREDITS
  // A read is issued only when every lane queue can take it together with the reads in flight,
  // because the accumulator port has no backpressure.
  logic [ACC_LATENCY-1:0]              flight_valid_q;
  logic [ACC_LATENCY-1:0][GROUP_W-1:0] flight_group_q;
  logic [ACC_LATENCY-1:0]              flight_last_q;
  logic [     QCOUNT_W:0]              in_flight;

  assign in_flight = (QCOUNT_W + 1)'(flight_valid_q[0]) + (QCOUNT_W + 1)'(flight_valid_q[1]);

  always_comb begin
    credit_ok = 1'b1;
    for (int p = 0; p < NUM_PE; p++) begin
      if ((QCOUNT_W + 1)'(queue_count[p]) + in_flight >= (QCOUNT_W + 1)'(QUEUE_DEPTH)) begin
        credit_ok = 1'b0;
      end
    end
  end

  assign issue       = (state_q == ST_SWEEP) && step_valid && credit_ok && info_in_ready;
  assign last_issued = issue && step_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_valid_q <= '0;
      flight_last_q  <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[ACC_LATENCY-2:0], issue};
      flight_last_q  <= {flight_last_q[ACC_LATENCY-2:0], last_issued};
    end
  end

  always_ff @(posedge clk) begin
    flight_group_q <= {flight_group_q[ACC_LATENCY-2:0], step_group};
  end

  for (genvar p = 0; p < NUM_PE; p++) begin : g_acc_rd
    assign acc_rd.valid[p] = issue;
    assign acc_rd.half[p]  = job_q.half;
    assign acc_rd.bank[p]  = step_bank;
    assign acc_rd.addr[p]  = step_addr;
  end

  // RELEASE
  // The half is released once its last read has returned, because the accumulator clears the
  // half's valid bits in the release cycle.
  logic [1:0] release_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      release_q <= '0;
    end else begin
      release_q <= '0;
      if (flight_valid_q[ACC_LATENCY-1] && flight_last_q[ACC_LATENCY-1]) begin
        release_q[job_q.half] <= 1'b1;
      end
    end
  end

  assign hazard.release_half = release_q;

  // STEP INFO
  logic                            info_valid;
  logic [             GROUP_W-1:0] info_group;
  logic [            EV_COL_W-1:0] info_col;
  logic [                     1:0] info_seg;
  logic                            info_seg_end;
  logic                            info_row_end;
  logic                            info_last;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(INFO_DEPTH+1)-1:0] info_count;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  cmb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (issue),
      .in_ready (info_in_ready),
      .in_data  ({step_group, step_col, step_seg, step_seg_end, step_row_end, step_last}),
      .out_valid(info_valid),
      .out_ready(step_pop),
      .out_data ({info_group, info_col, info_seg, info_seg_end, info_row_end, info_last}),
      .count    (info_count)
  );

  // FIRE LANES
  for (genvar p = 0; p < NUM_PE; p++) begin : g_lane
    cmb_fire_lane #(
        .NUM_PE      (NUM_PE),
        .PE_INDEX    (p),
        .QUEUE_DEPTH (QUEUE_DEPTH),
        .RESULT_DEPTH(RESULT_DEPTH)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .act          (desc.ctrl.act),
        .relu6_code   (desc.ctrl.relu6_code),
        .load_start   (load_start),
        .load_groups  (groups),
        .load_word    (param_word_q),
        .load_sub     (desc.weight_sub),
        .chan_limit   (chan_limit_q),
        .load_done    (load_done[p]),
        .load_error   (load_error[p]),
        .prm_valid    (prm.valid[p]),
        .prm_ready    (prm.ready[p]),
        .prm_sub      (prm.sub[p]),
        .prm_addr     (prm.addr[p]),
        .prm_rvalid   (prm.rvalid[p]),
        .prm_rdata    (prm.rdata[p]),
        .sum_valid    (flight_valid_q[ACC_LATENCY-1] && acc_rd.rvalid[p]),
        .sum_group    (flight_group_q[ACC_LATENCY-1]),
        .sum_data     (acc_rd.rdata[p]),
        .queue_count  (queue_count[p]),
        .result_valid (result_valid[p]),
        .result_ready (step_pop),
        .result_values(result_values[p])
    );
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
      .NUM_PE(NUM_PE)
  ) u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .chan_base   (chan_base_q),
      .lane_valid  (result_valid),
      .lane_values (result_values),
      .info_valid  (info_valid),
      .info_group  (info_group),
      .info_col    (info_col),
      .info_seg    (info_seg),
      .info_seg_end(info_seg_end),
      .info_row_end(info_row_end),
      .info_last   (info_last),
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

  // OUTPUT RING
  cmb_fire_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .start          (sweep_start),
      .ring_bank      (desc.ring_bank),
      .ring_banks_log2(desc.ring_banks_log2),
      .out_row        (job_q.out_row),
      .out_col        (job_q.out_col[11:0]),
      .strip          (job_q.strip),
      .slice          (job_q.slice),
      .in_valid       (pair_valid),
      .in_ready       (pair_ready),
      .in_words       (pair_words),
      .in_data        (pair_data),
      .in_seg         (pair_seg),
      .in_seg_end     (pair_seg_end),
      .in_row_end     (pair_row_end),
      .in_last        (pair_last),
      .ring_wr0       (ring_wr0),
      .ring_wr1       (ring_wr1),
      .seg            (seg),
      .stall          (ring_stall),
      .done           (ring_done)
  );

endmodule
