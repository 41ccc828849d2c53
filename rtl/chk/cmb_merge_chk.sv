// Assertions of the merge unit: handshakes, result order, queue room and port ownership.
module cmb_merge_chk
  import cmb_pkg::EVT_BANK_W, cmb_pkg::EVT_AW, cmb_pkg::EVT_WORD_W, cmb_pkg::cmb_event_t;
  import cmb_pkg::cmb_merge_job_t, cmb_pkg::cmb_seg_t, cmb_pkg::AXI_DW, cmb_pkg::AXI_STRBW;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // JOBS
    input logic           job_valid,
    input logic           job_ready,
    input cmb_merge_job_t job,
    input logic           done_valid,
    input logic           busy,
    input logic           sum_done,
    input logic [96:0]    params,  // command parameters read by the rescale and output stages
    input logic [96:0]    copies,  // the merge's own copies of them
    input logic           start,
    input logic           launch,
    input logic           chan_major,

    // STREAMS AND ITEMS
    input logic       [1:0]      a_valid,
    input logic                  a_exhausted,
    input logic       [1:0]      a_pop,
    input logic       [3:0]      word_pop,
    input logic       [1:0]      b_valid,
    input logic                  b_exhausted,
    input logic       [1:0]      b_pop,
    input logic       [1:0]      item_valid,
    input cmb_event_t [1:0]      item_pos,
    input logic       [1:0][1:0] item_seg,
    input logic       [4:0]      flight,
    input logic       [5:0]      queued,

    // PORTS
    input logic                      b_stream,
    input logic                      sum_rd_valid,
    input logic                      b_rd_valid,
    input logic                      ring_wr_valid,
    input logic                      sum_wr_valid,
    input logic                      wr_valid,
    input logic                      wr_ready,
    input logic     [EVT_BANK_W-1:0] wr_bank,
    input logic     [    EVT_AW-1:0] wr_addr,
    input logic     [EVT_WORD_W-1:0] wr_wdata,
    input logic                      seg_valid,
    input logic                      seg_ready,
    input cmb_seg_t                  seg_rec,
    input logic                      dense_valid,
    input logic                      dense_ready,
    input logic     [    AXI_DW-1:0] dense_data,
    input logic     [ AXI_STRBW-1:0] dense_strb
);

  import cmb_pkg::*;

  localparam int KEY_W = 2 + EV_CHAN_W + EV_COL_W;
  localparam int QUEUE_ROOM = 32;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [KEY_W-1:0] key_of(logic [1:0] seg, cmb_event_t e);
    return chan_major ? {seg, e.chan, e.col} : {seg, e.col, e.chan};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // HANDSHAKES
  a_job_held :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job));

  a_job_when_idle :
  assert property (start |-> !busy && !launch);

  // A job launches the cycle after it is taken, and runs from then on.
  a_launch_after_start :
  assert property (start |=> launch);

  a_launch_once :
  assert property (launch |-> !busy ##1 busy && !launch);

  a_done_busy :
  assert property (done_valid |-> busy);

  // The pooling sums work only inside a job, so a reset or flush must leave them idle.
  a_sum_done_busy :
  assert property (sum_done |-> busy);

  a_sum_ports_busy :
  assert property ((sum_rd_valid || sum_wr_valid) |-> busy);

  // COMMAND PARAMETERS
  a_params_stable :
  assert property (rst_n_q && busy && $past(busy) |-> $stable(params));

  a_params_copied :
  assert property (busy |-> (copies == params));

  a_wr_held :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable({wr_bank, wr_addr, wr_wdata}));

  a_seg_held :
  assert property (seg_valid && !seg_ready |=> seg_valid && $stable(seg_rec));

  // A flush empties the beat queue at the edge that samples it, so the beat it drops is not
  // held into the next cycle. A halted dense store leaves its last beats queued until then.
  a_dense_held :
  assert property (dense_valid && !dense_ready && !flush |=> dense_valid && $stable(
      {dense_data, dense_strb}
  ));

  a_dense_strobes :
  assert property (dense_valid |-> dense_strb[0] && ((dense_strb & (dense_strb + 1'b1)) == '0));

  // STREAMS
  // A stream gives up only the events its window shows.
  a_pop_a :
  assert property ((a_pop != '0 |-> a_valid[0]) and (a_pop == 2'd2 |-> a_valid[1]) and (a_pop != 2'd3));

  // The sums take whole words of stream A, never beside the window's pops.
  a_word_pop_alone :
  assert property (word_pop != '0 |-> a_pop == '0);

  a_pop_b :
  assert property ((b_pop != '0 |-> b_valid[0]) and (b_pop == 2'd2 |-> b_valid[1]) and (b_pop != 2'd3));

  // The end token of a residual add relies on this.
  a_exhausted_quiet :
  assert property ((a_exhausted |-> (a_valid == '0)) and (b_exhausted |-> (b_valid == '0)));

  a_end_alone :
  assert property (a_exhausted && b_exhausted |-> (item_valid == '0));

  // ORDER
  // The positions of one storage tile leave in strictly ascending order, so none leaves twice.
  logic             seen_q;
  logic [KEY_W-1:0] last_q;
  logic [KEY_W-1:0] key0;
  logic [KEY_W-1:0] key1;

  assign key0 = key_of(item_seg[0], item_pos[0]);
  assign key1 = key_of(item_seg[1], item_pos[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      seen_q <= 1'b0;
      last_q <= '0;
    end else if (item_valid[1]) begin
      seen_q <= 1'b1;
      last_q <= key1;
    end else if (item_valid[0]) begin
      seen_q <= 1'b1;
      last_q <= key0;
    end
  end

  a_item_pair :
  assert property (item_valid[1] |-> item_valid[0] && (key0 < key1));

  a_item_order :
  assert property (item_valid[0] && seen_q |-> (last_q < key0));

  // ROOM
  // The result queues take no back pressure, so what is queued and in flight never passes their room.
  a_queue_room :
  assert property ((int'(queued) + int'(flight)) <= QUEUE_ROOM);

  // PORT OWNERSHIP
  a_rd_b_owner :
  assert property ((b_rd_valid |-> b_stream) and(sum_rd_valid |-> !b_stream));

  a_wr_owner :
  assert property (!(ring_wr_valid && sum_wr_valid));

endmodule

bind cmb_merge cmb_merge_chk u_cmb_merge_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .job_valid    (ctl.job_valid),
    .job_ready    (ctl.job_ready),
    .job          (ctl.job),
    .done_valid   (ctl.done_valid),
    .busy         (busy_q),
    .sum_done     (sum_done),
    .params       ({ctl.act, ctl.relu6_code, ctl.chan_major, ctl.mult_a, ctl.mult_b, ctl.shift,
                    ctl.channels}),
    .copies       ({act_q, relu6_code_q, chan_major_q, mult_a_q, mult_b_q, shift_q, channels_q}),
    .start        (start),
    .launch       (launch_q),
    .chan_major   (chan_major_q),
    .a_valid      (a_valid),
    .a_exhausted  (a_exhausted),
    .a_pop        (a_pop),
    .word_pop     (sum_pop),
    .b_valid      (b_valid),
    .b_exhausted  (b_exhausted),
    .b_pop        (b_pop),
    .item_valid   (item_valid),
    .item_pos     (item_pos),
    .item_seg     (item_seg),
    .flight       (flight_q),
    .queued       (queued),
    .b_stream     (b_stream_q),
    .sum_rd_valid (sum_rd.valid),
    .b_rd_valid   (b_rd.valid),
    .ring_wr_valid(ring_wr.valid),
    .sum_wr_valid (sum_wr.valid),
    .wr_valid     (wr.valid),
    .wr_ready     (wr.ready),
    .wr_bank      (wr.bank),
    .wr_addr      (wr.addr),
    .wr_wdata     (wr.wdata),
    .seg_valid    (seg.valid),
    .seg_ready    (seg.ready),
    .seg_rec      (seg.rec),
    .dense_valid  (ctl.dense_valid),
    .dense_ready  (ctl.dense_ready),
    .dense_data   (ctl.dense_data),
    .dense_strb   (ctl.dense_strb)
);
