// Dense ingest: turns dense INT8 beats into events for the input buffer, skipping zeros.
module cmb_ingest
  import cmb_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
          cmb_dense_if.ingest dense,
          cmb_ebank_if.req    even_wr,
          cmb_ebank_if.req    odd_wr
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int RUN_W = 20;
  localparam int PIX_W = RUN_W + 1;

  // JOB
  logic [EV_CHAN_W:0] in_c_q;
  logic [        3:0] pixel_log2_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_c_q       <= '0;
      pixel_log2_q <= '0;
    end else if (dense.start) begin
      in_c_q       <= dense.in_c;
      pixel_log2_q <= dense.pixel_log2;
    end
  end

  // PIPELINE CONTROL
  logic beat_valid_q;
  logic lane_valid_q;
  logic rank_valid_q;
  logic pack_valid_q;
  logic pack_ready;
  logic beat_move;
  logic lane_move;
  logic rank_move;
  logic pack_move;

  assign pack_move   = pack_valid_q && pack_ready;
  assign rank_move   = rank_valid_q && (!pack_valid_q || pack_move);
  assign lane_move   = lane_valid_q && (!rank_valid_q || rank_move);
  assign beat_move   = beat_valid_q && (!lane_valid_q || lane_move);
  assign dense.ready = !beat_valid_q || beat_move;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || dense.start) begin
      beat_valid_q <= 1'b0;
      lane_valid_q <= 1'b0;
      rank_valid_q <= 1'b0;
      pack_valid_q <= 1'b0;
    end else begin
      if (dense.ready) beat_valid_q <= dense.valid;
      if (!lane_valid_q || lane_move) lane_valid_q <= beat_valid_q;
      if (!rank_valid_q || rank_move) rank_valid_q <= lane_valid_q;
      if (!pack_valid_q || pack_move) pack_valid_q <= rank_valid_q;
    end
  end

  // BEAT REGISTER
  logic        [  AXI_DW-1:0] beat_data_q;
  logic signed [     RUN_W:0] beat_offset_q;
  logic        [   RUN_W-1:0] beat_run_q;
  logic        [EV_ROW_W-1:0] beat_row_q;
  logic        [EV_COL_W-1:0] beat_col_q;
  logic                       beat_empty_q;
  logic                       beat_last_q;

  always_ff @(posedge clk) begin
    if (dense.valid && dense.ready) begin
      beat_data_q   <= dense.data;
      beat_offset_q <= dense.offset;
      beat_run_q    <= dense.run_bytes;
      beat_row_q    <= dense.row;
      beat_col_q    <= dense.col;
      beat_empty_q  <= dense.empty;
      beat_last_q   <= dense.last;
    end
  end

  // LANE DECODE
  // Byte k of the beat is byte offset + k of the row run: pixel (offset + k) >> log2, channel the rest.
  cmb_event_t [BEAT_BYTES-1:0] lane_event;
  logic       [BEAT_BYTES-1:0] lane_keep;

  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      logic signed [     RUN_W:0] index;
      logic        [EV_COL_W-1:0] pixel;
      logic        [   PIX_W-1:0] chan;
      logic signed [         7:0] value;
      index = beat_offset_q + (RUN_W + 1)'(k);
      pixel = EV_COL_W'(PIX_W'(index) >> pixel_log2_q);
      chan = PIX_W'(index) & ((PIX_W'(1) << pixel_log2_q) - 1'b1);
      value = beat_data_q[8*k+:8];
      lane_keep[k] = !beat_empty_q && !index[RUN_W] && (PIX_W'(index) < PIX_W'(beat_run_q))
                     && (chan < PIX_W'(in_c_q)) && (value != 8'sd0);
      lane_event[k].value = value;
      lane_event[k].chan = EV_CHAN_W'(chan);
      lane_event[k].row = beat_row_q;
      lane_event[k].col = beat_col_q + EV_COL_W'(pixel);
    end
  end

  cmb_event_t [BEAT_BYTES-1:0] lane_event_q;
  logic       [BEAT_BYTES-1:0] lane_keep_q;
  logic                        lane_last_q;

  always_ff @(posedge clk) begin
    if (beat_move) begin
      lane_event_q <= lane_event;
      lane_keep_q  <= lane_keep;
      lane_last_q  <= beat_last_q;
    end
  end

  // RANKS
  // The place of every kept byte among the kept bytes before it is registered ahead of the pack.
  logic       [BEAT_BYTES-1:0][COUNT_W-1:0] lane_rank;
  cmb_event_t [BEAT_BYTES-1:0]              rank_event_q;
  logic       [BEAT_BYTES-1:0]              rank_keep_q;
  logic       [BEAT_BYTES-1:0][COUNT_W-1:0] rank_q;
  logic       [   COUNT_W-1:0]              rank_count_q;
  logic                                     rank_last_q;

  always_comb begin
    logic [COUNT_W-1:0] seen;
    seen = '0;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      lane_rank[k] = seen;
      seen         = seen + COUNT_W'(lane_keep_q[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_move) begin
      rank_event_q <= lane_event_q;
      rank_keep_q  <= lane_keep_q;
      rank_q       <= lane_rank;
      rank_count_q <= lane_rank[BEAT_BYTES-1] + COUNT_W'(lane_keep_q[BEAT_BYTES-1]);
      rank_last_q  <= lane_last_q;
    end
  end

  // COMPACTION
  cmb_event_t [BEAT_BYTES-1:0] packed_event;

  always_comb begin
    packed_event = '0;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (rank_keep_q[k]) packed_event[rank_q[k][COUNT_W-2:0]] = rank_event_q[k];
    end
  end

  cmb_event_t [BEAT_BYTES-1:0] pack_event_q;
  logic       [   COUNT_W-1:0] pack_count_q;
  logic                        pack_last_q;

  always_ff @(posedge clk) begin
    if (rank_move) begin
      pack_event_q <= packed_event;
      pack_count_q <= rank_count_q;
      pack_last_q  <= rank_last_q;
    end
  end

  // BUFFER WRITES
  // Consecutive words of the buffer lie in different banks, so two words can be written in one
  // cycle through the two ports.
  cmb_ingest_buf #(
      .LANES_IN(BEAT_BYTES)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (flush),
      .stop          (dense.stop),
      .start         (dense.start),
      .buf_bank      (dense.buf_bank),
      .buf_banks_log2(dense.buf_banks_log2),
      .complete      (dense.complete),
      .overflow      (dense.overflow),
      .events        (dense.events),
      .in_valid      (pack_valid_q),
      .in_ready      (pack_ready),
      .in_events     (pack_event_q),
      .in_count      (pack_count_q),
      .in_end        (pack_last_q),
      .even_valid    (even_wr.valid),
      .even_ready    (even_wr.ready),
      .even_bank     (even_wr.bank),
      .even_addr     (even_wr.addr),
      .even_data     (even_wr.wdata),
      .odd_valid     (odd_wr.valid),
      .odd_ready     (odd_wr.ready),
      .odd_bank      (odd_wr.bank),
      .odd_addr      (odd_wr.addr),
      .odd_data      (odd_wr.wdata)
  );

  assign even_wr.write = 1'b1;
  assign odd_wr.write  = 1'b1;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_read;
  assign unused_read = even_wr.rvalid ^ odd_wr.rvalid ^ (|even_wr.rdata) ^ (|odd_wr.rdata);
  // verilator lint_on UNUSEDSIGNAL

endmodule
