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
    input  cmb_event_t in_event,
    input  logic       in_valid,
    input  logic       in_exhausted,
    output logic       in_pop,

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

  typedef enum logic [1:0] {
    R_IDLE,
    R_READ,
    R_WAIT,
    R_WRITE
  } rmw_e;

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

  // COLLECTOR
  // Events of one word are added up here while the previous word's read-modify-write runs. Each
  // event waits a cycle in a stage register, so that the sums start from flops.
  logic                                     stage_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  cmb_event_t                               stage_q;  // value and channel
  // verilator lint_on UNUSEDSIGNAL
  logic                                     stage_take;
  logic                                     collect_q;
  logic       [     GROUP_W-1:0]            collect_group_q;
  logic       [EVT_PER_WORD-1:0][SUM_W-1:0] collect_sums_q;
  logic                                     handover;
  logic                                     in_group;
  logic       [     GROUP_W-1:0]            in_grp;
  rmw_e                                     rmw_q;
  logic       [     GROUP_W-1:0]            rmw_group_q;
  logic       [EVT_PER_WORD-1:0][SUM_W-1:0] rmw_add_q;
  logic       [  EVT_WORD_W-1:0]            rmw_word_q;
  logic                                     summing;

  assign summing = active_q && (kind_q == MJ_SUM);
  assign in_grp = stage_q.chan[EV_CHAN_W-1:3];
  assign in_group = collect_q && (collect_group_q == in_grp);
  assign handover = collect_q && (rmw_q == R_IDLE)
                    && ((stage_valid_q && !in_group) || (in_exhausted && !stage_valid_q));
  assign stage_take = summing && stage_valid_q && (!collect_q || in_group || handover);
  assign in_pop = summing && in_valid && (!stage_valid_q || stage_take);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else if (in_pop) begin
      stage_valid_q <= 1'b1;
      stage_q       <= in_event;
    end else if (stage_take) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      collect_q       <= 1'b0;
      collect_group_q <= '0;
      collect_sums_q  <= '0;
    end else begin
      if (handover) begin
        collect_q      <= 1'b0;
        collect_sums_q <= '0;
      end
      if (stage_take) begin
        collect_q       <= 1'b1;
        collect_group_q <= in_grp;
        for (int l = 0; l < EVT_PER_WORD; l++) begin
          if (stage_q.chan[2:0] == 3'(l)) begin
            collect_sums_q[l] <= (handover ? '0 : collect_sums_q[l]) + SUM_W'(stage_q.value);
          end else if (handover) begin
            collect_sums_q[l] <= '0;
          end
        end
      end
    end
  end

  // READ-MODIFY-WRITE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rmw_q       <= R_IDLE;
      rmw_group_q <= '0;
      rmw_add_q   <= '0;
      rmw_word_q  <= '0;
    end else begin
      case (rmw_q)
        R_IDLE: begin
          if (handover) begin
            rmw_q       <= R_READ;
            rmw_group_q <= collect_group_q;
            rmw_add_q   <= collect_sums_q;
          end
        end
        R_READ:  if (sum_rd.ready) rmw_q <= R_WAIT;
        R_WAIT: begin
          if (sum_rd.rvalid) begin
            rmw_q <= R_WRITE;
            for (int l = 0; l < EVT_PER_WORD; l++) begin
              rmw_word_q[SUM_W*l+:SUM_W] <= sum_rd.rdata[SUM_W*l+:SUM_W] + rmw_add_q[l];
            end
          end
        end
        R_WRITE: if (sum_wr.ready) rmw_q <= R_IDLE;
        default: rmw_q <= R_IDLE;
      endcase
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
    if (rmw_q == R_READ) begin
      sum_rd.valid = 1'b1;
      sum_rd.bank  = group_bank(rmw_group_q);
      sum_rd.addr  = group_addr(rmw_group_q);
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
    if (rmw_q == R_WRITE) begin
      sum_wr.valid = 1'b1;
      sum_wr.bank  = group_bank(rmw_group_q);
      sum_wr.addr  = group_addr(rmw_group_q);
      sum_wr.wdata = rmw_word_q;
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
      MJ_SUM:   finished = in_exhausted && !stage_valid_q && !collect_q && (rmw_q == R_IDLE);
      MJ_OUT:   finished = out_valid && out_ready && out_last;
      default:  finished = 1'b1;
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
