// Fire lane of one PE: parameter RAM, bias, pooling, activation test, requantizer and step collector.
module cmb_fire_lane #(
    parameter  int QUEUE_DEPTH  = 4,
    parameter  int RESULT_DEPTH = 8,
    parameter  int SPREAD       = cmb_pkg::NUM_PE,              // channels between lanes in DW mode
    parameter  int STEP_W       = 7,                            // holds the FC steps of a layer
    localparam int CHAN_W       = cmb_pkg::EV_CHAN_W + 1,
    localparam int SLOT_W       = $clog2(cmb_pkg::MAX_GROUPS),
    localparam int QCOUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input cmb_pkg::cmb_act_e       act,
    input logic              [7:0] relu6_code,
    input logic                    pool_max,    // reduce each window to its largest biased sum
    input logic                    pool_avg,    // average the window's requantized outputs

    // PARAMETER LOAD
    input  logic                           load_start,
    input  logic [             STEP_W-1:0] load_words,
    input  logic                           load_stream,  // FC: words stream through the RAM
    input  logic [    cmb_pkg::WGT_AW-1:0] load_word,    // first parameter word of the slice
    input  logic                           load_sub,
    input  logic [             CHAN_W-1:0] chan_first,   // slice channel of lane 0 in word 0
    input  logic [             CHAN_W-1:0] chan_step,    // channels between words
    input  logic                           chan_spread,  // lanes SPREAD channels apart
    input  logic [             CHAN_W-1:0] chan_end,     // first channel not to requantize
    output logic                           load_done,
    output logic                           load_error,
    input  logic [             STEP_W-1:0] param_need,
    output logic                           param_have,
    output logic                           prm_valid,
    input  logic                           prm_ready,
    output logic                           prm_sub,
    output logic [    cmb_pkg::WGT_AW-1:0] prm_addr,
    input  logic                           prm_rvalid,
    input  logic [cmb_pkg::WGT_WORD_W-1:0] prm_rdata,

    // SUMS
    input  logic                                          sum_valid,
    input  logic [        SLOT_W-1:0]                     sum_slot,
    input  logic                                          sum_first,
    input  logic                                          sum_end,
    input  logic [               3:0]                     sum_count,
    input  logic [cmb_pkg::LANES-1:0][cmb_pkg::SUM_W-1:0] sum_data,
    output logic [      QCOUNT_W-1:0]                     queue_count,
    output logic                                          idle,

    // RESULTS
    output logic                           result_valid,
    input  logic                           result_ready,
    output logic [cmb_pkg::LANES-1:0][7:0] result_values
);

  import cmb_pkg::*;

  localparam int PARAM_W = 72;
  localparam int MULT_W = SUM_W - 1;
  localparam int SHIFT_W = 6;
  localparam int SCALE_W = MULT_W + SHIFT_W;
  localparam int BIAS_W = SUM_W + 1;  // bias and channel enable
  localparam int ENTRY_W = SLOT_W + 6 + LANES + LANES * SUM_W;
  localparam int RCOUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int TAG_W = LANE_W + 7;
  localparam int TOTAL_W = 12;  // nine INT8 outputs
  localparam int RECIP_W = 17;

  // LAYER SETTINGS
  // The settings are copied into every lane, so that no net from set-up reaches all the lanes. They
  // change only at a job's set-up, cycles before its first sum arrives.
  (* keep *)cmb_act_e       act_q;
  (* keep *)logic     [7:0] relu6_code_q;
  (* keep *)logic           pool_max_q;
  (* keep *)logic           pool_avg_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      act_q        <= ACT_NONE;
      relu6_code_q <= '0;
      pool_max_q   <= 1'b0;
      pool_avg_q   <= 1'b0;
    end else begin
      act_q        <= act;
      relu6_code_q <= relu6_code;
      pool_max_q   <= pool_max;
      pool_avg_q   <= pool_avg;
    end
  end

  // PARAMETER LOAD
  // A lane whose first channel lies at or past chan_end holds no channel in any word. It loads
  // nothing, and its sums and biases enter the queue as zeros, because its parameter words were
  // never written.
  logic                     channel_q;
  logic                     loading_q;
  logic                     loaded_q;
  logic [       STEP_W-1:0] request_count_q;
  logic [       STEP_W-1:0] response_count_q;
  logic [       STEP_W-1:0] pop_count_q;  // steps that left the queue, for streaming
  logic [       SLOT_W-1:0] write_slot_q;
  logic [       CHAN_W-1:0] response_chan_q;  // channel of lane 0 of the word in return
  logic                     window_open;
  logic                     param_write;
  logic [        LANES-1:0] chan_enable;
  logic [        LANES-1:0] mult_bad;
  logic [ LANES*BIAS_W-1:0] bias_wdata;
  logic [LANES*SCALE_W-1:0] scale_wdata;
  logic                     head_pop;
  logic                     head_end;

  // A streamed word may only overwrite the slot of a step that has left the queue.
  assign window_open = !load_stream || ((request_count_q - pop_count_q) < STEP_W'(MAX_GROUPS));
  assign prm_valid = loading_q && (request_count_q < load_words) && window_open;
  assign prm_sub = load_sub;
  assign prm_addr = load_word + WGT_AW'(request_count_q);
  assign load_done = loaded_q;
  assign param_write = loading_q && prm_rvalid && (response_count_q < load_words);
  assign param_have = !channel_q || (response_count_q > param_need);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      channel_q        <= 1'b0;
      loading_q        <= 1'b0;
      loaded_q         <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
      pop_count_q      <= '0;
      write_slot_q     <= '0;
      response_chan_q  <= '0;
    end else if (load_start) begin
      channel_q        <= (chan_first < chan_end);
      loading_q        <= (chan_first < chan_end);
      loaded_q         <= (chan_first >= chan_end);
      request_count_q  <= '0;
      response_count_q <= '0;
      pop_count_q      <= '0;
      write_slot_q     <= '0;
      response_chan_q  <= chan_first;
    end else begin
      if (prm_valid && prm_ready) begin
        request_count_q <= request_count_q + 1'b1;
      end
      if (param_write) begin
        response_count_q <= response_count_q + 1'b1;
        response_chan_q  <= response_chan_q + chan_step;
        write_slot_q     <= (write_slot_q == SLOT_W'(MAX_GROUPS - 1)) ? '0 : write_slot_q + 1'b1;
      end
      if (head_pop && head_end) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (loading_q && (response_count_q == load_words)) begin
        loading_q <= 1'b0;
        loaded_q  <= 1'b1;
      end
    end
  end

  // Channels at or above chan_end are disabled here, so they never reach the requantizer and their
  // multipliers, which the parameter image need not set, raise no error.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [SUM_W-1:0] mult;
      mult = prm_rdata[PARAM_W*k+32+:SUM_W];
      chan_enable[k] = (response_chan_q + (chan_spread ? CHAN_W'(SPREAD * k) : CHAN_W'(k)))
                       < chan_end;
      mult_bad[k] = chan_enable[k] && (mult <= 0);
      bias_wdata[BIAS_W*k+:BIAS_W] = {chan_enable[k], prm_rdata[PARAM_W*k+:SUM_W]};
      scale_wdata[SCALE_W*k+:SCALE_W] = {
        prm_rdata[PARAM_W*k+64+:SHIFT_W], prm_rdata[PARAM_W*k+32+:MULT_W]
      };
    end
  end

  assign load_error = param_write && (|mult_bad);

  // PARAMETER RAMS
  logic [ LANES*BIAS_W-1:0] bias_rdata;
  logic [LANES*SCALE_W-1:0] scale_rdata;
  logic [       SLOT_W-1:0] head_slot;

  // The bias is read as the sums arrive and registered beside them, so that the add starts from
  // registers. Its slot was written before the read was issued, and cannot be loaded again until
  // the step has left the queue.
  logic [ LANES*BIAS_W-1:0] bias_read;

  cmb_ram_1r1w #(
      .WIDTH          (LANES * BIAS_W),
      .DEPTH          (MAX_GROUPS),
      .REGISTERED_READ(1'b0)
  ) u_bias_ram (
      .clk  (clk),
      .we   (param_write),
      .waddr(write_slot_q),
      .wdata(bias_wdata),
      .re   (1'b1),
      .raddr(sum_slot),
      .rdata(bias_read)
  );

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      bias_rdata <= channel_q ? bias_read : '0;
    end
  end

  cmb_ram_1r1w #(
      .WIDTH          (LANES * SCALE_W),
      .DEPTH          (MAX_GROUPS),
      .REGISTERED_READ(1'b0)
  ) u_scale_ram (
      .clk  (clk),
      .we   (param_write),
      .waddr(write_slot_q),
      .wdata(scale_wdata),
      .re   (1'b1),
      .raddr(head_slot),
      .rdata(scale_rdata)
  );

  // SUM REGISTER
  // The sums are registered as they arrive from the accumulator. A lane without a channel takes
  // zeros.
  logic                         in_valid_q;
  logic [SLOT_W-1:0]            in_slot_q;
  logic                         in_first_q;
  logic                         in_end_q;
  logic [       3:0]            in_count_q;
  logic [ LANES-1:0][SUM_W-1:0] in_sums_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      in_slot_q  <= sum_slot;
      in_first_q <= sum_first;
      in_end_q   <= sum_end;
      in_count_q <= sum_count;
      in_sums_q  <= channel_q ? sum_data : '0;
    end
  end

  // BIAS
  // The biased sums are registered before the max-pool compare, because the add and the compare
  // in series fill more than a cycle. The read credits count this stage.
  logic                        bias_valid_q;
  logic [SLOT_W-1:0]           bias_slot_q;
  logic                        bias_first_q;
  logic                        bias_end_q;
  logic [       3:0]           bias_count_q;
  logic [ LANES-1:0]           bias_enable_q;  // channel below chan_end
  logic [ LANES-1:0][SUM_W-1:0] bias_sums_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bias_valid_q <= 1'b0;
    end else begin
      bias_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      bias_slot_q  <= in_slot_q;
      bias_first_q <= in_first_q;
      bias_end_q   <= in_end_q;
      bias_count_q <= in_count_q;
      for (int k = 0; k < LANES; k++) begin
        bias_enable_q[k] <= bias_rdata[BIAS_W*k+SUM_W];
        bias_sums_q[k]   <= in_sums_q[k] + bias_rdata[BIAS_W*k+:SUM_W];
      end
    end
  end

  // MAX POOLING
  // Max pooling compares the biased sums, because requantization with a positive multiplier keeps
  // their order. Only the window's last read enters the queue.
  logic                        skip_nonpositive;
  logic [LANES-1:0]            sum_requant;
  logic [LANES-1:0][SUM_W-1:0] sum_biased;
  logic [LANES-1:0][SUM_W-1:0] largest_q;
  logic                        queue_push;
  // verilator lint_off UNUSEDSIGNAL
  logic                        queue_in_ready;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  assign skip_nonpositive = (act_q == ACT_RELU) || (act_q == ACT_RELU6);
  assign queue_push       = bias_valid_q && (!pool_max_q || bias_end_q);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [SUM_W-1:0] x;
      x = bias_sums_q[k];
      if (pool_max_q && !bias_first_q && ($signed(largest_q[k]) > x)) begin
        x = largest_q[k];
      end
      sum_biased[k]  = x;
      sum_requant[k] = bias_enable_q[k] && (!skip_nonpositive || (x > 0));
    end
  end

  always_ff @(posedge clk) begin
    if (bias_valid_q) begin
      largest_q <= sum_biased;
    end
  end

  // SUM QUEUE
  logic                          head_valid;
  logic [ENTRY_W-1:0]            head_entry;
  logic                          head_first;
  logic [        3:0]            head_count;
  logic [  LANES-1:0]            head_requant;
  logic [  LANES-1:0][SUM_W-1:0] head_sums;

  cmb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .in_valid(queue_push),
      .in_ready(queue_in_ready),
      .in_data({
        bias_slot_q, bias_first_q || pool_max_q, bias_end_q, bias_count_q, sum_requant, sum_biased
      }),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_entry),
      .count(queue_count)
  );

  assign {head_slot, head_first, head_end, head_count, head_requant, head_sums} = head_entry;

  // SEQUENCER
  // Each step takes one requantizer slot per lane that needs it, and a step with none takes a single
  // empty slot so that its end still reaches the collector in order. A result slot is reserved at
  // the first step of each window.
  logic [   LANES-1:0] done_q;
  logic [   LANES-1:0] remaining;
  logic [  LANE_W-1:0] lane;
  logic                lane_found;
  logic                last_slot;
  logic                step_start;
  logic                reserve;
  logic [RCOUNT_W-1:0] reserved_q;
  logic                issue;
  logic                result_pop;

  assign remaining = head_requant & ~done_q;

  always_comb begin
    lane       = '0;
    lane_found = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (remaining[k]) begin
        lane       = LANE_W'(k);
        lane_found = 1'b1;
      end
    end
  end

  assign last_slot = (remaining & ~(LANES'(1) << lane)) == '0;
  assign step_start = (done_q == '0);
  assign issue      = head_valid && (!step_start || !head_first
                                     || (reserved_q < RCOUNT_W'(RESULT_DEPTH)));
  assign reserve = issue && step_start && head_first;
  assign head_pop = issue && last_slot;
  assign result_pop = result_valid && result_ready;
  assign idle = !in_valid_q && !bias_valid_q && !head_valid && (reserved_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q     <= '0;
      reserved_q <= '0;
    end else begin
      if (issue) begin
        done_q <= last_slot ? '0 : (done_q | (LANES'(1) << lane));
      end
      if (reserve && !result_pop) begin
        reserved_q <= reserved_q + 1'b1;
      end else if (!reserve && result_pop) begin
        reserved_q <= reserved_q - 1'b1;
      end
    end
  end

  // REQUANTIZER
  logic                      rq_valid;
  logic        [  TAG_W-1:0] rq_tag;
  logic signed [        7:0] rq_value;
  logic        [SCALE_W-1:0] lane_scale;

  assign lane_scale = scale_rdata[SCALE_W*lane+:SCALE_W];

  cmb_fire_requant #(
      .TAG_W(TAG_W)
  ) u_requant (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .act       (act_q),
      .relu6_code(relu6_code_q),
      .in_valid  (issue),
      .in_tag    ({head_end, head_count, last_slot, lane_found, lane}),
      .in_x      (head_sums[lane]),
      .in_mult   (lane_scale[MULT_W-1:0]),
      .in_shift  (lane_scale[MULT_W+:SHIFT_W]),
      .out_valid (rq_valid),
      .out_tag   (rq_tag),
      .out_value (rq_value)
  );

  // COLLECTOR
  logic [ LANES-1:0][        7:0] values_q;
  logic [ LANES-1:0][        7:0] values_next;
  logic [ LANES-1:0][TOTAL_W-1:0] totals_q;
  logic [ LANES-1:0][TOTAL_W-1:0] totals_next;
  logic                           out_window_end;
  logic [       3:0]              out_count;
  logic                           out_step_end;
  logic                           out_has_value;
  logic [LANE_W-1:0]              out_lane;
  logic                           finish;

  assign {out_window_end, out_count, out_step_end, out_has_value, out_lane} = rq_tag;
  assign finish = rq_valid && out_step_end && out_window_end;

  always_comb begin
    values_next = values_q;
    if (rq_valid && out_has_value) begin
      values_next[out_lane] = rq_value;
    end
    for (int k = 0; k < LANES; k++) begin
      totals_next[k] = totals_q[k] + TOTAL_W'($signed(values_next[k]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      values_q <= '0;
      totals_q <= '0;
    end else if (rq_valid) begin
      values_q <= out_step_end ? '0 : values_next;
      if (out_step_end) begin
        totals_q <= out_window_end ? '0 : totals_next;
      end
    end
  end

  // AVERAGE
  // The division by the window size is a multiply by a 16-bit reciprocal, one cycle after the
  // window's last output.
  logic                            final_valid_q;
  logic [  LANES-1:0][        7:0] final_values_q;
  logic [  LANES-1:0][TOTAL_W-1:0] final_totals_q;
  logic [RECIP_W-1:0]              final_recip_q;
  logic [  LANES-1:0][        7:0] final_values;
  logic [RECIP_W-1:0]              recip;

  always_comb begin
    unique case (out_count)
      4'd1: recip = 17'd65536;
      4'd2: recip = 17'd32768;
      4'd3: recip = 17'd21845;
      4'd4: recip = 17'd16384;
      4'd5: recip = 17'd13107;
      4'd6: recip = 17'd10923;
      4'd7: recip = 17'd9362;
      4'd8: recip = 17'd8192;
      4'd9: recip = 17'd7282;
      default: recip = 17'd0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      final_values_q <= values_next;
      final_totals_q <= totals_next;
      final_recip_q  <= recip;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [TOTAL_W+RECIP_W:0] scaled;
      scaled = $signed(final_totals_q[k]) * $signed({1'b0, final_recip_q}) +
          (TOTAL_W + RECIP_W + 1)'(1 << 15);
      final_values[k] = pool_avg_q ? 8'(scaled >>> 16) : final_values_q[k];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic                result_in_ready;  // for the bound checker
  logic [RCOUNT_W-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  cmb_fifo #(
      .WIDTH(LANES * 8),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (final_valid_q),
      .in_ready (result_in_ready),
      .in_data  (final_values),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result_values),
      .count    (result_count)
  );

endmodule
