// Fire lane of one PE: parameter RAM, bias, activation test, requantizer and step collector.
module cmb_fire_lane #(
    parameter  int NUM_PE       = cmb_pkg::NUM_PE,
    parameter  int PE_INDEX     = 0,
    parameter  int QUEUE_DEPTH  = 4,
    parameter  int RESULT_DEPTH = 8,
    localparam int SLICE_CHANS  = NUM_PE * cmb_pkg::CH_PER_PE,
    localparam int GROUP_CHANS  = NUM_PE * cmb_pkg::LANES,
    localparam int LIMIT_W      = $clog2(SLICE_CHANS + 1),
    localparam int GROUP_W      = $clog2(cmb_pkg::MAX_GROUPS + 1),
    localparam int QCOUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input cmb_pkg::cmb_act_e       act,
    input logic              [7:0] relu6_code,

    // PARAMETER LOAD
    input  logic                           load_start,
    input  logic [            GROUP_W-1:0] load_groups,
    input  logic [    cmb_pkg::WGT_AW-1:0] load_word,    // first parameter word of the slice
    input  logic                           load_sub,
    input  logic [            LIMIT_W-1:0] chan_limit,   // channels of the slice below out_c
    output logic                           load_done,
    output logic                           load_error,
    output logic                           prm_valid,
    input  logic                           prm_ready,
    output logic                           prm_sub,
    output logic [    cmb_pkg::WGT_AW-1:0] prm_addr,
    input  logic                           prm_rvalid,
    input  logic [cmb_pkg::WGT_WORD_W-1:0] prm_rdata,

    // SUMS
    input  logic                                          sum_valid,
    input  logic [       GROUP_W-1:0]                     sum_group,
    input  logic [cmb_pkg::LANES-1:0][cmb_pkg::SUM_W-1:0] sum_data,
    output logic [      QCOUNT_W-1:0]                     queue_count,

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
  localparam int ENTRY_W = GROUP_W + LANES + LANES * SUM_W;
  localparam int RCOUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int TAG_W = LANE_W + 2;
  localparam int PARAM_AW = $clog2(MAX_GROUPS);
  localparam logic [LIMIT_W:0] PE_CHAN = (LIMIT_W + 1)'(LANES * PE_INDEX);
  localparam logic [LIMIT_W:0] GROUP_STEP = (LIMIT_W + 1)'(GROUP_CHANS);

  // PARAMETER LOAD
  logic                     loading_q;
  logic                     loaded_q;
  logic [      GROUP_W-1:0] request_count_q;
  logic [      GROUP_W-1:0] response_count_q;
  logic [        LIMIT_W:0] response_chan_q;  // first channel of the word in return
  logic                     param_write;
  logic [        LANES-1:0] chan_enable;
  logic [        LANES-1:0] mult_bad;
  logic [ LANES*BIAS_W-1:0] bias_wdata;
  logic [LANES*SCALE_W-1:0] scale_wdata;

  assign prm_valid = loading_q && (request_count_q < load_groups);
  assign prm_sub = load_sub;
  assign prm_addr = load_word + WGT_AW'(request_count_q);
  assign load_done = loaded_q;
  assign param_write = loading_q && prm_rvalid && (response_count_q < load_groups);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      loading_q        <= 1'b0;
      loaded_q         <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
      response_chan_q  <= '0;
    end else if (load_start) begin
      loading_q        <= 1'b1;
      loaded_q         <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
      response_chan_q  <= PE_CHAN;
    end else begin
      if (prm_valid && prm_ready) begin
        request_count_q <= request_count_q + 1'b1;
      end
      if (param_write) begin
        response_count_q <= response_count_q + 1'b1;
        response_chan_q  <= response_chan_q + GROUP_STEP;
      end
      if (loading_q && (response_count_q == load_groups)) begin
        loading_q <= 1'b0;
        loaded_q  <= 1'b1;
      end
    end
  end

  // Channels at or above out_c are disabled here, so they never reach the requantizer and their
  // multipliers, which the parameter image leaves at zero, raise no error.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [SUM_W-1:0] mult;
      mult = prm_rdata[PARAM_W*k+32+:SUM_W];
      chan_enable[k] = (response_chan_q + (LIMIT_W + 1)'(k)) < (LIMIT_W + 1)'(chan_limit);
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
  logic [      GROUP_W-1:0] head_group;

  cmb_ram_1r1w #(
      .WIDTH          (LANES * BIAS_W),
      .DEPTH          (MAX_GROUPS),
      .REGISTERED_READ(1'b0)
  ) u_bias_ram (
      .clk  (clk),
      .we   (param_write),
      .waddr(PARAM_AW'(response_count_q)),
      .wdata(bias_wdata),
      .re   (1'b1),
      .raddr(PARAM_AW'(sum_group)),
      .rdata(bias_rdata)
  );

  cmb_ram_1r1w #(
      .WIDTH          (LANES * SCALE_W),
      .DEPTH          (MAX_GROUPS),
      .REGISTERED_READ(1'b0)
  ) u_scale_ram (
      .clk  (clk),
      .we   (param_write),
      .waddr(PARAM_AW'(response_count_q)),
      .wdata(scale_wdata),
      .re   (1'b1),
      .raddr(PARAM_AW'(head_group)),
      .rdata(scale_rdata)
  );

  // BIAS AND ACTIVATION TEST
  logic                        skip_nonpositive;
  logic [LANES-1:0]            sum_requant;
  logic [LANES-1:0][SUM_W-1:0] sum_biased;
  // verilator lint_off UNUSEDSIGNAL
  logic                        queue_in_ready;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  assign skip_nonpositive = (act == ACT_RELU) || (act == ACT_RELU6);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [SUM_W-1:0] x;
      x              = sum_data[k] + bias_rdata[BIAS_W*k+:SUM_W];
      sum_biased[k]  = x;
      sum_requant[k] = bias_rdata[BIAS_W*k+SUM_W] && (!skip_nonpositive || (x > 0));
    end
  end

  // SUM QUEUE
  logic                          head_valid;
  logic                          head_pop;
  logic [ENTRY_W-1:0]            head_entry;
  logic [  LANES-1:0]            head_requant;
  logic [  LANES-1:0][SUM_W-1:0] head_sums;

  cmb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (sum_valid),
      .in_ready (queue_in_ready),
      .in_data  ({sum_group, sum_requant, sum_biased}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_entry),
      .count    (queue_count)
  );

  assign {head_group, head_requant, head_sums} = head_entry;

  // SEQUENCER
  // Each step takes one requantizer slot per lane that needs it, and a step with none takes a single
  // empty slot so that its end still reaches the collector in order.
  logic [   LANES-1:0] done_q;
  logic [   LANES-1:0] remaining;
  logic [  LANE_W-1:0] lane;
  logic                lane_found;
  logic                last_slot;
  logic                step_start;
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

  assign last_slot  = (remaining & ~(LANES'(1) << lane)) == '0;
  assign step_start = (done_q == '0);
  assign issue      = head_valid && (!step_start || (reserved_q < RCOUNT_W'(RESULT_DEPTH)));
  assign head_pop   = issue && last_slot;
  assign result_pop = result_valid && result_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q     <= '0;
      reserved_q <= '0;
    end else begin
      if (issue) begin
        done_q <= last_slot ? '0 : (done_q | (LANES'(1) << lane));
      end
      if ((issue && step_start) && !result_pop) begin
        reserved_q <= reserved_q + 1'b1;
      end else if (!(issue && step_start) && result_pop) begin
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
      .act       (act),
      .relu6_code(relu6_code),
      .in_valid  (issue),
      .in_tag    ({last_slot, lane_found, lane}),
      .in_x      (head_sums[lane]),
      .in_mult   (lane_scale[MULT_W-1:0]),
      .in_shift  (lane_scale[MULT_W+:SHIFT_W]),
      .out_valid (rq_valid),
      .out_tag   (rq_tag),
      .out_value (rq_value)
  );

  // COLLECTOR
  logic [   LANES-1:0][7:0] values_q;
  logic [   LANES-1:0][7:0] values_next;
  logic                     out_step_end;
  logic                     out_has_value;
  logic [  LANE_W-1:0]      out_lane;
  // verilator lint_off UNUSEDSIGNAL
  logic                     result_in_ready;  // for the bound checker
  logic [RCOUNT_W-1:0]      result_count;
  // verilator lint_on UNUSEDSIGNAL

  assign {out_step_end, out_has_value, out_lane} = rq_tag;

  always_comb begin
    values_next = values_q;
    if (rq_valid && out_has_value) begin
      values_next[out_lane] = rq_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      values_q <= '0;
    end else if (rq_valid) begin
      values_q <= out_step_end ? '0 : values_next;
    end
  end

  cmb_fifo #(
      .WIDTH(LANES * 8),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (rq_valid && out_step_end),
      .in_ready (result_in_ready),
      .in_data  (values_next),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result_values),
      .count    (result_count)
  );

endmodule
