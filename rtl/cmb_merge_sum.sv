// Global average pooling sums: clearing, per-channel read-modify-write and the final read-out.
module cmb_merge_sum
  import cmb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  start,
    input  cmb_merge_job_e        kind,
    input  logic           [15:0] channels,
    output logic                  done,      // one pulse when the job has finished

    // INPUT EVENTS
    input  cmb_event_t [1:0] in_event,
    input  logic       [1:0] in_valid,      // event 1 only with event 0
    input  logic             in_exhausted,
    output logic       [1:0] in_pop,        // 0 to 2

    // SUMS OUT
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic        [EV_CHAN_W-1:0] out_chan,
    output logic signed [    SUM_W-1:0] out_sum,
    output logic                        out_last,

    cmb_ebank_if.req sum_rd,
    cmb_ebank_if.req sum_wr
);

  localparam int GROUP_W = EV_CHAN_W - 3;  // eight channels share a word
  localparam int RD_DEPTH = 2;
  localparam int CREDIT_W = $clog2(RD_DEPTH + 1);
  localparam int HAND_DEPTH = 2;
  localparam int WB_DEPTH = 4;
  localparam int WB_PTR_W = $clog2(WB_DEPTH);
  localparam int WB_COUNT_W = $clog2(WB_DEPTH + 1);

  typedef logic [EVT_PER_WORD-1:0][SUM_W-1:0] sums_t;

  logic                       active_q;
  cmb_merge_job_e             kind_q;
  logic           [     15:0] last_chan_q;
  logic           [GROUP_W:0] groups_q;  // words of both banks

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [EVT_BANK_W-1:0] group_bank(input logic [GROUP_W-1:0] group);
    return EVT_BANK_W'(MERGE_SUM_BANK) + EVT_BANK_W'(group[0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [EVT_AW-1:0] group_addr(input logic [GROUP_W-1:0] group);
    return EVT_AW'(group >> 1);
  endfunction

  // CLEAR
  logic [GROUP_W:0] clear_q;  // next group to zero
  logic             clear_write;

  assign clear_write = active_q && (kind_q == MJ_CLEAR) && (clear_q != groups_q);

  // STAGE
  // Up to two input events wait here a cycle, so that the collector's sums start from flops.
  logic                          summing;
  logic       [1:0]              stage_valid_q;  // slot 1 only with slot 0
  // verilator lint_off UNUSEDSIGNAL
  cmb_event_t [1:0]              stage_q;  // value and channel
  // verilator lint_on UNUSEDSIGNAL
  logic       [1:0][GROUP_W-1:0] stage_group;
  logic       [1:0][        2:0] stage_lane;
  logic       [1:0]              kept;  // events left in the stage after this cycle
  logic       [1:0]              pop_count;

  assign summing = active_q && (kind_q == MJ_SUM);

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      stage_group[e] = stage_q[e].chan[EV_CHAN_W-1:3];
      stage_lane[e]  = stage_q[e].chan[2:0];
    end
  end

  // COLLECTOR
  // A run of events in one word is added up here, and the word goes to the read-modify-write
  // pipeline once when the run ends. A position's events come in ascending channel order, so its
  // events of one word arrive together.
  logic                hand_ready;
  logic                collect_q;
  logic  [GROUP_W-1:0] collect_group_q;
  sums_t               collect_sums_q;  // zero while no run is open
  logic  [GROUP_W-1:0] run_group;
  logic                first_in_run;
  logic                second_in_run;
  logic                second_with_first;
  logic                take_first;
  logic                take_second;
  logic                close;
  logic  [        1:0] to_run;
  logic  [        1:0] to_next;
  sums_t               run_sums;
  sums_t               next_sums;
  logic  [GROUP_W-1:0] next_group;

  assign run_group         = collect_q ? collect_group_q : stage_group[0];
  assign first_in_run      = stage_valid_q[0] && (stage_group[0] == run_group);
  assign second_with_first = stage_valid_q[1] && (stage_group[1] == stage_group[0]);
  assign second_in_run     = first_in_run && second_with_first;

  // A run closes when an event of another word is taken or when the input is spent. An event
  // that would close a second run in the same cycle waits in the stage.
  always_comb begin
    take_first  = 1'b0;
    take_second = 1'b0;
    close       = 1'b0;
    if (summing) begin
      if (first_in_run) begin
        take_first = 1'b1;
        if (second_in_run) begin
          take_second = 1'b1;
        end else if (stage_valid_q[1] && hand_ready) begin
          take_second = 1'b1;
          close       = 1'b1;
        end
      end else if (stage_valid_q[0]) begin
        if (hand_ready) begin
          take_first  = 1'b1;
          take_second = second_with_first;
          close       = 1'b1;
        end
      end else if (collect_q && in_exhausted && hand_ready) begin
        close = 1'b1;
      end
    end
  end

  assign to_run     = {take_second && second_in_run, take_first && first_in_run};
  assign to_next    = {take_second && !second_in_run, take_first && !first_in_run};
  assign next_group = to_next[0] ? stage_group[0] : stage_group[1];

  // The two events of a lane are added first, so each sum takes one carry chain.
  always_comb begin
    for (int l = 0; l < EVT_PER_WORD; l++) begin
      logic signed [EV_VALUE_W:0] run_delta;
      logic signed [EV_VALUE_W:0] next_delta;
      run_delta  = '0;
      next_delta = '0;
      for (int e = 0; e < 2; e++) begin
        if (to_run[e] && (stage_lane[e] == 3'(l))) begin
          run_delta = run_delta + (EV_VALUE_W + 1)'(stage_q[e].value);
        end
        if (to_next[e] && (stage_lane[e] == 3'(l))) begin
          next_delta = next_delta + (EV_VALUE_W + 1)'(stage_q[e].value);
        end
      end
      run_sums[l]  = collect_sums_q[l] + SUM_W'(run_delta);
      next_sums[l] = SUM_W'(next_delta);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      collect_q       <= 1'b0;
      collect_group_q <= '0;
      collect_sums_q  <= '0;
    end else if (close) begin
      collect_q       <= (to_next != '0);
      collect_group_q <= next_group;
      collect_sums_q  <= next_sums;
    end else if (take_first) begin
      collect_q       <= 1'b1;
      collect_group_q <= run_group;
      collect_sums_q  <= run_sums;
    end
  end

  // STAGE REFILL
  always_comb begin
    if (take_second) begin
      kept = 2'd0;
    end else if (take_first) begin
      kept = 2'(stage_valid_q[1]);
    end else begin
      kept = 2'(stage_valid_q[0]) + 2'(stage_valid_q[1]);
    end
    pop_count = '0;
    if (summing) begin
      if ((kept == 2'd0) && in_valid[1]) pop_count = 2'd2;
      else if ((kept != 2'd2) && in_valid[0]) pop_count = 2'd1;
    end
  end

  assign in_pop = pop_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      stage_valid_q <= '0;
      stage_q       <= '0;
    end else begin
      case (kept)
        2'd0: begin
          stage_valid_q <= {pop_count == 2'd2, pop_count != 2'd0};
          stage_q       <= in_event;
        end
        2'd1: begin
          stage_valid_q <= {pop_count != 2'd0, 1'b1};
          stage_q[0]    <= take_first ? stage_q[1] : stage_q[0];
          stage_q[1]    <= in_event[0];
        end
        default: ;
      endcase
    end
  end

  // HANDOVER
  logic                hand_valid;
  logic                hand_pop;
  logic  [GROUP_W-1:0] hand_group;
  sums_t               hand_sums;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(GROUP_W + EVT_WORD_W),
      .DEPTH(HAND_DEPTH)
  ) u_hand (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (close),
      .in_ready (hand_ready),
      .in_data  ({run_group, run_sums}),
      .out_valid(hand_valid),
      .out_ready(hand_pop),
      .out_data ({hand_group, hand_sums}),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // READ-MODIFY-WRITE
  // One word a cycle: the read is granted, its data arrives two cycles later, the sum waits in
  // the write buffer for the write port. A later run of a word still in the buffer, or written
  // after its own read was granted, would read a stale sum, so it takes the newer one instead.
  logic                                wait_valid_q;  // read granted in the last cycle
  logic  [   GROUP_W-1:0]              wait_group_q;
  sums_t                               wait_sums_q;
  logic                                land_valid_q;  // read data arrives
  logic  [   GROUP_W-1:0]              land_group_q;
  sums_t                               land_sums_q;
  logic                                land_fwd_q;  // the word was written while read
  sums_t                               land_fwd_data_q;
  logic  [  WB_DEPTH-1:0][GROUP_W-1:0] wb_group_q;
  sums_t [  WB_DEPTH-1:0]              wb_data_q;
  logic  [  WB_PTR_W-1:0]              wb_head_q;
  logic  [  WB_PTR_W-1:0]              wb_tail_q;
  logic  [WB_COUNT_W-1:0]              wb_count_q;
  logic                                wb_write;
  logic                                wb_written;
  logic                                sum_read;
  logic                                read_room;
  logic                                read_hazard;
  logic                                land_from_buffer;
  sums_t                               buffer_sums;
  sums_t                               base;
  sums_t                               result;

  // A read is asked for only with room for its result, so arriving data never waits. It is held
  // back while the buffer's head writes the same word, so a read and a write of one word are never
  // granted together.
  assign read_room   = (WB_COUNT_W + 1)'(wait_valid_q) + (WB_COUNT_W + 1)'(land_valid_q)
                       + (WB_COUNT_W + 1)'(wb_count_q) < (WB_COUNT_W + 1)'(WB_DEPTH);
  assign wb_write = summing && (wb_count_q != '0);
  assign read_hazard = wb_write && (wb_group_q[wb_head_q] == hand_group);
  assign sum_read = summing && hand_valid && read_room && !read_hazard;
  assign hand_pop = sum_read && sum_rd.ready;
  assign wb_written = wb_write && sum_wr.ready;

  // The newest sum of the word wins: the buffer in age order, then a write seen while waiting.
  always_comb begin
    land_from_buffer = 1'b0;
    buffer_sums      = '0;
    for (int k = 0; k < WB_DEPTH; k++) begin
      logic [WB_PTR_W-1:0] slot;
      slot = wb_head_q + WB_PTR_W'(k);
      if ((WB_COUNT_W'(k) < wb_count_q) && (wb_group_q[slot] == land_group_q)) begin
        land_from_buffer = 1'b1;
        buffer_sums      = wb_data_q[slot];
      end
    end
    if (land_from_buffer) base = buffer_sums;
    else if (land_fwd_q) base = land_fwd_data_q;
    else base = sums_t'(sum_rd.rdata);
    for (int l = 0; l < EVT_PER_WORD; l++) begin
      result[l] = base[l] + land_sums_q[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wait_valid_q <= 1'b0;
      land_valid_q <= 1'b0;
      land_fwd_q   <= 1'b0;
      wb_head_q    <= '0;
      wb_tail_q    <= '0;
      wb_count_q   <= '0;
    end else begin
      wait_valid_q <= hand_pop;
      land_valid_q <= wait_valid_q;
      land_fwd_q   <= wait_valid_q && wb_written && (wb_group_q[wb_head_q] == wait_group_q);
      if (land_valid_q) wb_tail_q <= wb_tail_q + 1'b1;
      if (wb_written) wb_head_q <= wb_head_q + 1'b1;
      wb_count_q <= wb_count_q + WB_COUNT_W'(land_valid_q) - WB_COUNT_W'(wb_written);
    end
  end

  always_ff @(posedge clk) begin
    wait_group_q    <= hand_group;
    wait_sums_q     <= hand_sums;
    land_group_q    <= wait_group_q;
    land_sums_q     <= wait_sums_q;
    land_fwd_data_q <= wb_data_q[wb_head_q];
    if (land_valid_q) begin
      wb_group_q[wb_tail_q] <= land_group_q;
      wb_data_q[wb_tail_q]  <= result;
    end
  end

  // READ-OUT
  // Words are read ahead into a small queue and handed out one channel a cycle.
  logic [     GROUP_W:0] read_q;  // next group to read
  logic [  CREDIT_W-1:0] credit_q;
  logic                  out_read;
  logic                  word_valid;
  logic [EVT_WORD_W-1:0] word_head;
  logic                  word_pop;
  logic [ EV_CHAN_W-1:0] chan_q;
  logic                  reading;

  assign reading  = active_q && (kind_q == MJ_OUT);
  assign out_read = reading && (read_q != groups_q) && (credit_q != CREDIT_W'(RD_DEPTH));

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(EVT_WORD_W),
      .DEPTH(RD_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n && !flush && !start),
      .in_valid (sum_rd.rvalid && reading),
      .in_ready (),                           // the credit keeps a place for every read
      .in_data  (sum_rd.rdata),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_head),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_valid = reading && word_valid;
  assign out_chan  = chan_q;
  assign out_sum   = word_head[SUM_W*chan_q[2:0]+:SUM_W];
  assign out_last  = (16'(chan_q) == last_chan_q);
  assign word_pop  = out_valid && out_ready && ((chan_q[2:0] == 3'd7) || out_last);

  // BANK PORTS
  always_comb begin
    sum_rd.valid = 1'b0;
    sum_rd.bank  = '0;
    sum_rd.addr  = '0;
    if (sum_read) begin
      sum_rd.valid = 1'b1;
      sum_rd.bank  = group_bank(hand_group);
      sum_rd.addr  = group_addr(hand_group);
    end else if (out_read) begin
      sum_rd.valid = 1'b1;
      sum_rd.bank  = group_bank(read_q[GROUP_W-1:0]);
      sum_rd.addr  = group_addr(read_q[GROUP_W-1:0]);
    end
  end

  assign sum_rd.write = 1'b0;
  assign sum_rd.wdata = '0;

  always_comb begin
    sum_wr.valid = 1'b0;
    sum_wr.bank  = '0;
    sum_wr.addr  = '0;
    sum_wr.wdata = '0;
    if (wb_write) begin
      sum_wr.valid = 1'b1;
      sum_wr.bank  = group_bank(wb_group_q[wb_head_q]);
      sum_wr.addr  = group_addr(wb_group_q[wb_head_q]);
      sum_wr.wdata = wb_data_q[wb_head_q];
    end else if (clear_write) begin
      sum_wr.valid = 1'b1;
      sum_wr.bank  = group_bank(clear_q[GROUP_W-1:0]);
      sum_wr.addr  = group_addr(clear_q[GROUP_W-1:0]);
    end
  end

  assign sum_wr.write = 1'b1;

  // JOB STATE
  logic finished;

  always_comb begin
    case (kind_q)
      MJ_CLEAR: finished = (clear_q == groups_q);
      MJ_SUM:
      finished = in_exhausted && (stage_valid_q == '0) && !collect_q && !hand_valid
                 && !wait_valid_q && !land_valid_q && (wb_count_q == '0);
      MJ_OUT: finished = out_valid && out_ready && out_last;
      default: finished = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q    <= 1'b0;
      kind_q      <= MJ_CLEAR;
      last_chan_q <= '0;
      groups_q    <= '0;
      clear_q     <= '0;
      read_q      <= '0;
      credit_q    <= '0;
      chan_q      <= '0;
    end else if (start) begin
      active_q    <= 1'b1;
      kind_q      <= kind;
      last_chan_q <= channels - 1'b1;
      groups_q    <= (GROUP_W + 1)'((17'(channels) + 17'd7) >> 3);
      clear_q     <= '0;
      read_q      <= '0;
      credit_q    <= '0;
      chan_q      <= '0;
    end else begin
      if (active_q && finished) active_q <= 1'b0;
      if (clear_write && sum_wr.ready) clear_q <= clear_q + 1'b1;
      if (out_read && sum_rd.ready) read_q <= read_q + 1'b1;
      credit_q <= credit_q + CREDIT_W'(out_read && sum_rd.ready) - CREDIT_W'(word_pop);
      if (out_valid && out_ready) chan_q <= chan_q + 1'b1;
    end
  end

  assign done = active_q && finished;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_write_port;
  assign unused_write_port = sum_wr.rvalid ^ (|sum_wr.rdata);
  // verilator lint_on UNUSEDSIGNAL

endmodule
