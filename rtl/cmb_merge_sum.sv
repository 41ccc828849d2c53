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
    input  cmb_event_t [EVT_PER_WORD-1:0] in_word,
    input  logic       [             2:0] in_first,      // first event of in_word not taken
    input  logic       [             3:0] in_count,      // events of in_word left to take
    input  logic                          in_exhausted,
    output logic       [             3:0] in_pop,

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
  localparam int HAND_DEPTH = 4;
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

  // RUNS
  // A run is a sequence of input events of one word of sums. Every cycle takes the events of the
  // input word that follow its first one in that one's word of sums, so a run costs a cycle more
  // only where it crosses an input word. A position's events come in ascending channel order,
  // so the events of one word of sums arrive together.
  localparam int DELTA_W = EV_VALUE_W + 3;  // eight values

  logic                                 summing;
  logic [EVT_PER_WORD-1:0][GROUP_W-1:0] word_group;
  logic [EVT_PER_WORD-1:0][        2:0] word_lane;
  logic [EVT_PER_WORD-1:0]              chain;  // events taken this cycle
  logic [     GROUP_W-1:0]              first_group;
  logic                                 run_open_q;
  logic [     GROUP_W-1:0]              run_group_q;
  logic                                 new_run;
  logic                                 hand_room;
  logic                                 proceed;
  logic                                 finish;
  logic [             3:0]              taken;

  assign summing = active_q && (kind_q == MJ_SUM);

  always_comb begin
    for (int i = 0; i < EVT_PER_WORD; i++) begin
      word_group[i] = in_word[i].chan[EV_CHAN_W-1:3];
      word_lane[i]  = in_word[i].chan[2:0];
    end
    first_group = word_group[in_first];
  end

  // Neighbours are compared rather than each event against the first, which keeps the slot
  // select off the chain.
  always_comb begin
    for (int i = 0; i < EVT_PER_WORD; i++) begin
      logic in_range;
      in_range = (3'(i) >= in_first) && (4'(i) < (4'(in_first) + in_count));
      if (i == 0) begin
        chain[i] = in_range;
      end else begin
        chain[i] = in_range
                   && ((3'(i) == in_first) || (chain[i-1] && (word_group[i] == word_group[i-1])));
      end
    end
  end

  // A new run closes the open one, which needs a place in the handover queue.
  assign new_run = run_open_q && (first_group != run_group_q);
  assign proceed = summing && (in_count != '0) && (!new_run || hand_room);
  assign finish  = summing && (in_count == '0) && in_exhausted && run_open_q && hand_room;

  always_comb begin
    taken = '0;
    for (int i = 0; i < EVT_PER_WORD; i++) taken = taken + 4'(chain[i]);
  end

  assign in_pop = proceed ? taken : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      run_open_q  <= 1'b0;
      run_group_q <= '0;
    end else if (finish) begin
      run_open_q <= 1'b0;
    end else if (proceed) begin
      run_open_q  <= 1'b1;
      run_group_q <= first_group;
    end
  end

  // COLLECTOR
  // The taken events are registered, their values added up per lane in the next cycle and the
  // lane sums added to the run's sums in the one after. A closing run leaves for the handover
  // queue with the sums it has so far, and the new run starts from its first values.
  logic                                     take_close_q;
  logic  [     GROUP_W-1:0]                 take_group_q;
  logic  [EVT_PER_WORD-1:0]                 take_q;
  logic  [EVT_PER_WORD-1:0][           2:0] take_lane_q;
  logic  [EVT_PER_WORD-1:0][EV_VALUE_W-1:0] take_value_q;
  logic  [EVT_PER_WORD-1:0][   DELTA_W-1:0] delta;
  logic                                     close_q;
  logic  [     GROUP_W-1:0]                 close_group_q;
  logic  [EVT_PER_WORD-1:0][   DELTA_W-1:0] delta_q;
  sums_t                                    collect_sums_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      take_close_q <= 1'b0;
      take_group_q <= '0;
      take_q       <= '0;
    end else begin
      take_close_q <= (proceed && new_run) || finish;
      take_group_q <= run_group_q;
      take_q       <= proceed ? chain : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < EVT_PER_WORD; i++) begin
      take_lane_q[i]  <= word_lane[i];
      take_value_q[i] <= in_word[i].value;
    end
  end

  // A run can pass from one position to the next and repeat a channel, so a lane adds up every
  // taken value that names it, in a tree of pairs.
  always_comb begin
    for (int l = 0; l < EVT_PER_WORD; l++) begin
      logic [EVT_PER_WORD-1:0][DELTA_W-1:0] part;
      logic [             3:0][DELTA_W-1:0] pair;
      logic [             1:0][DELTA_W-1:0] quad;
      for (int i = 0; i < EVT_PER_WORD; i++) begin
        part[i] = (take_q[i] && (take_lane_q[i] == 3'(l)))
                  ? DELTA_W'(signed'(take_value_q[i])) : '0;
      end
      for (int j = 0; j < 4; j++) pair[j] = part[2*j] + part[2*j+1];
      for (int j = 0; j < 2; j++) quad[j] = pair[2*j] + pair[2*j+1];
      delta[l] = quad[0] + quad[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      close_q        <= 1'b0;
      close_group_q  <= '0;
      delta_q        <= '0;
      collect_sums_q <= '0;
    end else begin
      close_q       <= take_close_q;
      close_group_q <= take_group_q;
      delta_q       <= delta;
      for (int l = 0; l < EVT_PER_WORD; l++) begin
        collect_sums_q[l] <= (close_q ? '0 : collect_sums_q[l]) + SUM_W'(signed'(delta_q[l]));
      end
    end
  end

  // HANDOVER
  logic                             hand_valid;
  logic                             hand_pop;
  logic  [             GROUP_W-1:0] hand_group;
  sums_t                            hand_sums;
  logic  [$clog2(HAND_DEPTH+1)-1:0] hand_count;

  // A close decided now is pushed two cycles later, so places are kept for those on their way.
  assign hand_room = (32'(hand_count) + 32'(take_close_q) + 32'(close_q)) < HAND_DEPTH;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(GROUP_W + EVT_WORD_W),
      .DEPTH(HAND_DEPTH)
  ) u_hand (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (close_q),
      .in_ready (),                                 // hand_room keeps a place for every close
      .in_data  ({close_group_q, collect_sums_q}),
      .out_valid(hand_valid),
      .out_ready(hand_pop),
      .out_data ({hand_group, hand_sums}),
      .count    (hand_count)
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
  logic                                land_fwd_q;  // a newer sum replaces the read data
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
  logic                                wait_from_buffer;
  sums_t                               buffer_sums;
  sums_t                               base;
  sums_t                               result;

  // A read is asked for only with room for its result, so arriving data never waits. The room
  // cannot shrink before the grant, so the read stays up until granted. A read and a write of one
  // word meet in one bank, which grants one of them a cycle, and the forwarding covers the write
  // when the read goes first.
  assign read_room = (WB_COUNT_W + 1)'(wait_valid_q) + (WB_COUNT_W + 1)'(land_valid_q)
                     + (WB_COUNT_W + 1)'(wb_count_q) < (WB_COUNT_W + 1)'(WB_DEPTH);
  assign wb_write = summing && (wb_count_q != '0);
  assign sum_read = summing && hand_valid && read_room;
  assign hand_pop = sum_read && sum_rd.ready;
  assign wb_written = wb_write && sum_wr.ready;

  // FORWARDING
  // The newer sum is chosen a cycle before the read data arrives, so the add starts from a
  // two-way select. Every write after the grant comes from the buffer as it is in that cycle or
  // from the sum landing then. Runs that follow each other are of different words, so the sum
  // landing then is never the one wanted.
  always_comb begin
    wait_from_buffer = 1'b0;
    buffer_sums      = '0;
    for (int k = 0; k < WB_DEPTH; k++) begin
      logic [WB_PTR_W-1:0] slot;
      slot = wb_head_q + WB_PTR_W'(k);
      if ((WB_COUNT_W'(k) < wb_count_q) && (wb_group_q[slot] == wait_group_q)) begin
        wait_from_buffer = 1'b1;
        buffer_sums      = wb_data_q[slot];
      end
    end
  end

  assign base = land_fwd_q ? land_fwd_data_q : sums_t'(sum_rd.rdata);

  always_comb begin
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
      land_fwd_q   <= wait_valid_q && wait_from_buffer;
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
    land_fwd_data_q <= buffer_sums;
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
      finished = in_exhausted && !run_open_q && !take_close_q && !close_q && !hand_valid
                 && !wait_valid_q
                 && !land_valid_q && (wb_count_q == '0);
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
