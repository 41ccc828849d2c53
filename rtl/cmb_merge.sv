// Merge unit: residual add of two event lists and global average pooling.
module cmb_merge
  import cmb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
          cmb_merge_if.unit ctl,
          cmb_ebank_if.req  rd_a,
          cmb_ebank_if.req  rd_b,
          cmb_ebank_if.req  wr,
          cmb_seg_if.fire   seg
);

  localparam int RESULT_LANES = 2;
  localparam int QUEUE_ROOM = 32;  // both packer queues
  localparam int FLIGHT_W = 5;
  localparam int DENSE_DEPTH = 4;
  localparam int TAG_W = 24;

  typedef struct packed {
    logic                 is_end;
    logic                 dense;
    logic                 last;
    logic [1:0]           seg;
    logic [EV_CHAN_W-1:0] chan;
    logic [EV_COL_W-1:0]  col;
  } tag_t;

  // JOB
  // A job is registered as it is taken and launched a cycle later, so that the counts and bounds
  // derived from it start from flops rather than from the sequencer's descriptor.
  logic           busy_q;
  logic           launch_q;
  cmb_merge_job_t job_q;
  logic           start;
  logic           end_sent_q;
  logic           job_done;

  assign ctl.job_ready = !busy_q && !launch_q;
  assign start         = ctl.job_valid && ctl.job_ready;

  // COMMAND PARAMETERS
  // The sequencer's copies fan out from its descriptor register across the command processor, so
  // the merge takes its own at every job start and reads nothing else of them.
  logic               chan_major_q;
  cmb_act_e           act_q;
  logic        [ 7:0] relu6_code_q;
  logic signed [31:0] mult_a_q;
  logic signed [31:0] mult_b_q;
  logic        [ 5:0] shift_q;
  logic        [15:0] channels_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      chan_major_q <= 1'b0;
      act_q        <= ACT_NONE;
      relu6_code_q <= '0;
      mult_a_q     <= '0;
      mult_b_q     <= '0;
      shift_q      <= '0;
      channels_q   <= '0;
    end else if (start) begin
      chan_major_q <= ctl.chan_major;
      act_q        <= ctl.act;
      relu6_code_q <= ctl.relu6_code;
      mult_a_q     <= ctl.mult_a;
      mult_b_q     <= ctl.mult_b;
      shift_q      <= ctl.shift;
      channels_q   <= ctl.channels;
    end
  end

  // BUFFER SET
  // A residual add splits each set of buffers between A and B.
  logic [EVT_BANK_W-1:0] a_bank;
  logic [           1:0] buf_log2;

  assign a_bank   = EVT_BANK_W'(MERGE_A_BANK) + (job_q.buffer ? EVT_BANK_W'(MERGE_SET_BANKS) : '0);
  assign buf_log2 = (job_q.kind == MJ_ADD) ? 2'(MERGE_ADD_LOG2) : 2'(MERGE_BUF_LOG2);

  // STREAMS
  cmb_ebank_if b_rd ();
  cmb_ebank_if sum_rd ();
  cmb_ebank_if ring_wr ();
  cmb_ebank_if sum_wr ();

  cmb_event_t [             1:0]      a_head;
  logic       [             1:0][1:0] a_seg;
  logic       [             1:0]      a_valid;
  logic                               a_exhausted;
  logic       [             1:0]      a_left;
  logic       [             1:0]      a_pop;
  cmb_event_t [             1:0]      b_head;
  logic       [             1:0][1:0] b_seg;
  logic       [             1:0]      b_valid;
  logic                               b_exhausted;
  logic       [             1:0]      b_left;
  logic       [             1:0]      b_pop;
  cmb_event_t [EVT_PER_WORD-1:0]      a_word;
  logic       [             2:0]      a_first;
  logic       [             3:0]      a_count;
  logic       [             3:0]      sum_pop;

  cmb_merge_stream u_stream_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (launch_q && ((job_q.kind == MJ_ADD) || (job_q.kind == MJ_SUM))),
      .base_bank (a_bank),
      .banks_log2(buf_log2),
      .events    (job_q.a_events),
      .width     (job_q.width),
      .band      (job_q.band),
      .head      (a_head),
      .head_seg  (a_seg),
      .head_valid(a_valid),
      .exhausted (a_exhausted),
      .left_small(a_left),
      .pop       (a_pop),
      .word      (a_word),
      .word_first(a_first),
      .word_count(a_count),
      .word_pop  (sum_pop),
      .rd        (rd_a)
  );

  // The sums take whole words of stream A only.
  // verilator lint_off PINCONNECTEMPTY
  cmb_merge_stream u_stream_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (launch_q && (job_q.kind == MJ_ADD)),
      .base_bank (a_bank + EVT_BANK_W'(MERGE_B_BANK - MERGE_A_BANK)),
      .banks_log2(buf_log2),
      .events    (job_q.b_events),
      .width     (job_q.width),
      .band      (job_q.band),
      .head      (b_head),
      .head_seg  (b_seg),
      .head_valid(b_valid),
      .exhausted (b_exhausted),
      .left_small(b_left),
      .pop       (b_pop),
      .word      (),
      .word_first(),
      .word_count(),
      .word_pop  (4'd0),
      .rd        (b_rd)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ADD ORDERING
  logic        [FLIGHT_W-1:0]      flight_q;  // scaler lanes in use
  logic        [         5:0]      queued;
  logic                            room_q;
  logic                            adding;
  logic        [         1:0]      item_valid;
  logic signed [         1:0][7:0] item_a;
  logic signed [         1:0][7:0] item_b;
  cmb_event_t  [         1:0]      item_pos;
  logic        [         1:0][1:0] item_seg;

  // Room is judged a cycle early, so it keeps a place for the two results that cycle can start.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      room_q <= 1'b0;
    end else begin
      room_q <= (7'(queued) + 7'(flight_q) + 7'(2 * RESULT_LANES + 1)) <= 7'(QUEUE_ROOM);
    end
  end

  assign adding = busy_q && (job_q.kind == MJ_ADD) && !end_sent_q;

  cmb_merge_core u_core (
      .chan_major (chan_major_q),
      .enable     (adding && room_q),
      .a_head     (a_head),
      .a_seg      (a_seg),
      .a_valid    (a_valid),
      .a_exhausted(a_exhausted),
      .a_left     (a_left),
      .a_pop      (a_pop),
      .b_head     (b_head),
      .b_seg      (b_seg),
      .b_valid    (b_valid),
      .b_exhausted(b_exhausted),
      .b_left     (b_left),
      .b_pop      (b_pop),
      .item_valid (item_valid),
      .item_a     (item_a),
      .item_b     (item_b),
      .item_pos   (item_pos),
      .item_seg   (item_seg)
  );

  // POOLING SUMS
  logic                        sum_done;
  logic                        out_valid;
  logic                        out_ready;
  logic        [EV_CHAN_W-1:0] out_chan;
  logic signed [    SUM_W-1:0] out_sum;
  logic                        out_last;
  logic                        dense_room;

  cmb_merge_sum u_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (launch_q && (job_q.kind != MJ_ADD)),
      .kind        (job_q.kind),
      .channels    (channels_q),
      .done        (sum_done),
      .in_word     (a_word),
      .in_first    (a_first),
      .in_count    (a_count),
      .in_exhausted(a_exhausted),
      .in_pop      (sum_pop),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_chan    (out_chan),
      .out_sum     (out_sum),
      .out_last    (out_last),
      .sum_rd      (sum_rd),
      .sum_wr      (sum_wr)
  );

  assign out_ready = job_q.to_dense ? dense_room : room_q;

  // END TOKEN
  // The tile's end follows its last item through the scaler, so the packer closes the tile in order.
  // Exhausted streams show no head, so no item leaves beside the end and the ordering is not waited
  // for.
  logic send_end;

  assign send_end = busy_q && !end_sent_q && room_q
                    && (((job_q.kind == MJ_ADD) && a_exhausted && b_exhausted)
                        || ((job_q.kind == MJ_OUT) && !job_q.to_dense && out_valid && out_ready
                            && out_last));

  // SCALER LANES
  logic        [RESULT_LANES-1:0]            lane_in;
  tag_t        [RESULT_LANES-1:0]            lane_tag;
  logic signed [RESULT_LANES-1:0][SUM_W-1:0] lane_a;
  logic signed [RESULT_LANES-1:0][      7:0] lane_b;
  logic        [RESULT_LANES-1:0]            lane_out;
  tag_t        [RESULT_LANES-1:0]            lane_out_tag;
  logic signed [RESULT_LANES-1:0][      7:0] lane_value;

  always_comb begin
    lane_in  = '0;
    lane_tag = '0;
    lane_a   = '0;
    lane_b   = '0;
    if (busy_q && (job_q.kind == MJ_OUT)) begin
      lane_in[0]         = out_valid && out_ready;
      lane_a[0]          = out_sum;
      lane_tag[0].dense  = job_q.to_dense;
      lane_tag[0].last   = out_last;
      lane_tag[0].seg    = 2'd1;
      lane_tag[0].chan   = out_chan;
      lane_tag[1].is_end = 1'b1;
      lane_in[1]         = send_end;
    end else begin
      for (int l = 0; l < RESULT_LANES; l++) begin
        lane_in[l]       = item_valid[l];
        lane_a[l]        = SUM_W'(signed'(item_a[l]));
        lane_b[l]        = item_b[l];
        lane_tag[l].seg  = item_seg[l];
        lane_tag[l].chan = item_pos[l].chan;
        lane_tag[l].col  = item_pos[l].col;
      end
      if (send_end) begin
        lane_in[0]         = 1'b1;
        lane_tag[0].is_end = 1'b1;
      end
    end
  end

  for (genvar l = 0; l < RESULT_LANES; l++) begin : g_scale
    cmb_merge_scale #(
        .TAG_W(TAG_W)
    ) u_scale (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .act       (act_q),
        .relu6_code(relu6_code_q),
        .mult_a    (mult_a_q),
        .mult_b    (mult_b_q),
        .shift     (shift_q),
        .in_valid  (lane_in[l]),
        .in_tag    (lane_tag[l]),
        .in_a      (lane_a[l]),
        .in_b      (lane_b[l]),
        .out_valid (lane_out[l]),
        .out_tag   (lane_out_tag[l]),
        .out_value (lane_value[l])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(lane_in[0]) + FLIGHT_W'(lane_in[1])
                  - FLIGHT_W'(lane_out[0]) - FLIGHT_W'(lane_out[1]);
    end
  end

  // OUTPUT EVENTS
  logic       [1:0]      pack_valid;
  logic       [1:0]      pack_end;
  cmb_event_t [1:0]      pack_event;
  logic       [1:0][1:0] pack_seg;
  cmb_seg_t              tile;
  logic                  tile_push;

  always_comb begin
    for (int l = 0; l < RESULT_LANES; l++) begin
      pack_valid[l]       = lane_out[l] && !lane_out_tag[l].is_end && !lane_out_tag[l].dense
                            && (lane_value[l] != 8'sd0);
      pack_end[l] = lane_out[l] && lane_out_tag[l].is_end;
      pack_event[l].value = lane_value[l];
      pack_event[l].chan = lane_out_tag[l].chan;
      pack_event[l].row = '0;
      pack_event[l].col = lane_out_tag[l].col;
      pack_seg[l] = lane_out_tag[l].seg;
    end
  end

  assign tile_push = launch_q && ((job_q.kind == MJ_ADD) || ((job_q.kind == MJ_OUT)
                                                            && !job_q.to_dense));

  // A strip narrower than two bands has its right band start after the left band. Strips of a
  // merge are at most 128 columns wide.
  logic [7:0] right_start;
  logic       narrow;

  assign narrow = (13'(job_q.width) < 13'(2 * job_q.band));
  assign right_start = !narrow ? 8'(job_q.width - 12'(job_q.band))
                     : (job_q.width < 12'(job_q.band)) ? 8'(job_q.width) : 8'(job_q.band);

  always_comb begin
    tile             = '0;
    tile.row         = job_q.row;
    tile.strip       = job_q.strip;
    tile.slice       = job_q.slice;
    tile.col_base    = job_q.col_base;
    tile.chan_major  = chan_major_q;
    tile.body_first  = (job_q.width < 12'(job_q.band)) ? 8'(job_q.width) : 8'(job_q.band);
    tile.right_first = right_start;
  end

  cmb_merge_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (pack_valid),
      .in_end    (pack_end),
      .in_event  (pack_event),
      .in_seg    (pack_seg),
      .queued    (queued),
      .tile_valid(tile_push),
      .tile      (tile),
      .ring_wr   (ring_wr),
      .seg       (seg),
      .stall     (ctl.stall_output)
  );

  // DENSE VECTOR
  logic [               AXI_DW-1:0] bytes_q;
  logic [            AXI_STRBW-1:0] strb_q;
  logic                             beat_push;
  logic                             dense_in_ready;
  logic [$clog2(DENSE_DEPTH+1)-1:0] dense_count;
  logic [               AXI_DW-1:0] beat_bytes;
  logic [            AXI_STRBW-1:0] beat_strb;
  logic [                      3:0] byte_ix;
  logic                             dense_lane;

  assign dense_lane = lane_out[0] && lane_out_tag[0].dense;
  assign byte_ix    = lane_out_tag[0].chan[3:0];
  assign beat_push  = dense_lane && ((byte_ix == 4'hf) || lane_out_tag[0].last);
  assign dense_room = (dense_count < ($clog2(DENSE_DEPTH+1))'(DENSE_DEPTH - 1));

  always_comb begin
    beat_bytes               = bytes_q;
    beat_strb                = strb_q;
    beat_bytes[8*byte_ix+:8] = lane_value[0];
    beat_strb[byte_ix]       = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bytes_q <= '0;
      strb_q  <= '0;
    end else if (dense_lane) begin
      bytes_q <= beat_push ? '0 : beat_bytes;
      strb_q  <= beat_push ? '0 : beat_strb;
    end
  end

  cmb_fifo #(
      .WIDTH(AXI_DW + AXI_STRBW),
      .DEPTH(DENSE_DEPTH)
  ) u_dense (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (beat_push),
      .in_ready (dense_in_ready),
      .in_data  ({beat_bytes, beat_strb}),
      .out_valid(ctl.dense_valid),
      .out_ready(ctl.dense_ready),
      .out_data ({ctl.dense_data, ctl.dense_strb}),
      .count    (dense_count)
  );

  // BANK PORTS
  // The B stream and the sums share the second read port, ring and sum writes the write port.
  // A job uses one of each pair only.
  logic b_stream_q;

  assign rd_b.valid = b_stream_q ? b_rd.valid : sum_rd.valid;
  assign rd_b.write = 1'b0;
  assign rd_b.bank = b_stream_q ? b_rd.bank : sum_rd.bank;
  assign rd_b.addr = b_stream_q ? b_rd.addr : sum_rd.addr;
  assign rd_b.wdata = '0;
  assign b_rd.ready = b_stream_q && rd_b.ready;
  assign b_rd.rvalid = b_stream_q && rd_b.rvalid;
  assign b_rd.rdata = rd_b.rdata;
  assign sum_rd.ready = !b_stream_q && rd_b.ready;
  assign sum_rd.rvalid = !b_stream_q && rd_b.rvalid;
  assign sum_rd.rdata = rd_b.rdata;

  assign wr.valid = ring_wr.valid || sum_wr.valid;
  assign wr.write = 1'b1;
  assign wr.bank = ring_wr.valid ? ring_wr.bank : sum_wr.bank;
  assign wr.addr = ring_wr.valid ? ring_wr.addr : sum_wr.addr;
  assign wr.wdata = ring_wr.valid ? ring_wr.wdata : sum_wr.wdata;
  assign ring_wr.ready = wr.ready;
  assign ring_wr.rvalid = 1'b0;
  assign ring_wr.rdata = '0;
  assign sum_wr.ready = wr.ready && !ring_wr.valid;
  assign sum_wr.rvalid = 1'b0;
  assign sum_wr.rdata = '0;

  // JOB STATE
  assign job_done = busy_q && (((job_q.kind == MJ_ADD) && send_end)
                               || ((job_q.kind == MJ_OUT) && (job_q.to_dense ? (out_valid
                                   && out_ready && out_last) : send_end))
                               || (((job_q.kind == MJ_CLEAR) || (job_q.kind == MJ_SUM))
                                   && sum_done));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_q     <= 1'b0;
      launch_q   <= 1'b0;
      job_q      <= '0;
      end_sent_q <= 1'b0;
      b_stream_q <= 1'b0;
    end else begin
      launch_q <= start;
      if (start) begin
        job_q <= ctl.job;
      end
      if (launch_q) begin
        busy_q     <= 1'b1;
        end_sent_q <= 1'b0;
        b_stream_q <= (job_q.kind == MJ_ADD);
      end else if (job_done) begin
        busy_q     <= 1'b0;
        end_sent_q <= 1'b1;
      end
    end
  end

  assign ctl.done_valid = job_done;

  // COUNTERS
  // A residual add rescales every input event once, pooling every channel once.
  assign ctl.stat_events = 5'(a_pop) + 5'(b_pop) + 5'(sum_pop);
  assign ctl.stat_macs   = (busy_q && (job_q.kind == MJ_ADD)) ? 16'(a_pop) + 16'(b_pop)
                         : 16'(busy_q && (job_q.kind == MJ_OUT) && lane_in[0]);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_merge;
  assign unused_merge = dense_in_ready ^ (|b_rd.write) ^ (|b_rd.wdata) ^ sum_rd.write ^ (|sum_rd.wdata)
                        ^ ring_wr.write ^ sum_wr.write ^ ctl.active ^ item_pos[0].value[0]
                        ^ item_pos[1].value[0] ^ item_pos[0].row[0] ^ item_pos[1].row[0];
  // verilator lint_on UNUSEDSIGNAL

endmodule
