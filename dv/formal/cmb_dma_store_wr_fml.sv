// Formal wrapper of the event store's AXI write port against a well-behaved subordinate.
module cmb_dma_store_wr_fml
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
#(
    parameter int LIMIT = 4  // write bursts in flight, small enough for the bound to reach
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [     AXI_AW-1:0] out_region,
    input logic       [           31:0] out_region_bytes,
    input logic                         stop,
    input logic                         beat_valid,
    input logic       [     AXI_DW-1:0] beat_data,
    input logic                         bound_valid,
    input logic       [JOB_BEATS_W-1:0] bound_beats,
    input logic                         ptr_valid,
    input store_ptr_t                   ptr,
    input logic       [      SLOTS-1:0] slot_first,
    input logic                         awready,
    input logic                         wready,
    input logic       [    AXI_IDW-1:0] bid,
    input logic       [            1:0] bresp,
    input logic                         bvalid,
    input logic                         bready
);

  localparam int COUNT_W = 6;
  localparam int PTR_W = $clog2(LIMIT);

  logic                      beat_ready;
  logic                      bound_ready;
  logic                      ptr_ready;
  logic                      data_done_valid;
  logic                      data_done_slot;
  logic                      ptr_done_valid;
  logic                      ptr_done_slot;
  logic      [    SLOTS-1:0] slot_quiet;
  logic      [  AXI_IDW-1:0] awid;
  logic      [   AXI_AW-1:0] awaddr;
  logic      [          7:0] awlen;
  logic                      awvalid;
  logic      [   AXI_DW-1:0] wdata;
  logic      [AXI_STRBW-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      halt;
  logic                      error;
  cmb_err_e                  error_cause;
  cmb_chan_e                 error_chan;
  logic      [   AXI_AW-1:0] error_addr;
  logic                      writes_idle;

  cmb_dma_store_wr #(
      .OUTSTANDING(LIMIT)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_region      (out_region),
      .out_region_bytes(out_region_bytes),
      .stop            (stop),
      .beat_valid      (beat_valid),
      .beat_ready      (beat_ready),
      .beat_data       (beat_data),
      .bound_valid     (bound_valid),
      .bound_ready     (bound_ready),
      .bound_beats     (bound_beats),
      .ptr_valid       (ptr_valid),
      .ptr_ready       (ptr_ready),
      .ptr             (ptr),
      .slot_first      (slot_first),
      .data_done_valid (data_done_valid),
      .data_done_slot  (data_done_slot),
      .ptr_done_valid  (ptr_done_valid),
      .ptr_done_slot   (ptr_done_slot),
      .slot_quiet      (slot_quiet),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awvalid         (awvalid),
      .awready         (awready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .wvalid          (wvalid),
      .wready          (wready),
      .bid             (bid),
      .bresp           (bresp),
      .bvalid          (bvalid),
      .bready          (bready),
      .halt            (halt),
      .error           (error),
      .error_cause     (error_cause),
      .error_chan      (error_chan),
      .error_addr      (error_addr),
      .writes_idle     (writes_idle)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // TRANSFERS IN FLIGHT
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               b_ptr;
  logic [COUNT_W-1:0] evt_open_q;  // addresses without a response, per ID
  logic [COUNT_W-1:0] ptr_open_q;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign b_ptr   = (bid == AXI_IDW'(CHAN_PTR_WR));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_open_q <= '0;
      ptr_open_q <= '0;
    end else begin
      evt_open_q <= evt_open_q + COUNT_W'(aw_fire && (awid == AXI_IDW'(CHAN_EVT_WR)))
                    - COUNT_W'(b_fire && !b_ptr);
      ptr_open_q <= ptr_open_q + COUNT_W'(aw_fire && (awid == AXI_IDW'(CHAN_PTR_WR)))
                    - COUNT_W'(b_fire && b_ptr);
    end
  end

  // CHOSEN BURST
  // One burst, picked by its place in the address order, has its length kept and its beats
  // counted. The places wrap, and fewer than 64 bursts are ever open, so every burst can be the
  // chosen one.
  logic [COUNT_W-1:0] chosen;
  logic [COUNT_W-1:0] aw_seen_q;
  logic [COUNT_W-1:0] w_seen_q;
  logic               chosen_open_q;
  logic [        7:0] chosen_len_q;
  logic [        7:0] beat_q;
  logic [COUNT_W-1:0] w_open;

  assign w_open = aw_seen_q - w_seen_q;

  always_ff @(posedge clk) begin
    chosen <= chosen;
    if (!rst_n) begin
      aw_seen_q     <= '0;
      w_seen_q      <= '0;
      chosen_open_q <= 1'b0;
      beat_q        <= '0;
    end else begin
      if (aw_fire) aw_seen_q <= aw_seen_q + 1'b1;
      if (aw_fire && (aw_seen_q == chosen)) begin
        chosen_open_q <= 1'b1;
        chosen_len_q  <= awlen;
      end
      if (w_fire) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
        if (wlast) w_seen_q <= w_seen_q + 1'b1;
        if (wlast && (w_seen_q == chosen)) chosen_open_q <= 1'b0;
      end
    end
  end

  // SUBORDINATE
  // It answers an ID only for a burst of that ID whose last beat is out. The IDs of the bursts
  // whose beats are still due are kept in address order, with the head at place zero.
  logic [          LIMIT-1:0] due_ptr_q;
  logic [        COUNT_W-1:0] evt_written_q;  // last beat out, response not back, per ID
  logic [        COUNT_W-1:0] ptr_written_q;
  logic                       w_done;
  logic                       w_done_ptr;

  assign w_done     = w_fire && wlast;
  assign w_done_ptr = due_ptr_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_written_q <= '0;
      ptr_written_q <= '0;
    end else begin
      for (int k = 0; k < LIMIT; k++) begin
        if (w_done) due_ptr_q[k] <= (k + 1 < LIMIT) ? due_ptr_q[k+1] : 1'b0;
        if (aw_fire && (COUNT_W'(k) == w_open - COUNT_W'(w_done))) begin
          due_ptr_q[k] <= (awid == AXI_IDW'(CHAN_PTR_WR));
        end
      end
      evt_written_q <= evt_written_q + COUNT_W'(w_done && !w_done_ptr) - COUNT_W'(b_fire && !b_ptr);
      ptr_written_q <= ptr_written_q + COUNT_W'(w_done && w_done_ptr) - COUNT_W'(b_fire && b_ptr);
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (rst_n && bvalid) begin
      assume ((bid == AXI_IDW'(CHAN_EVT_WR)) || (bid == AXI_IDW'(CHAN_PTR_WR)));
      assume (b_ptr ? (ptr_written_q != '0) : (evt_written_q != '0));
    end
  end

  // STATE INVARIANTS
  // Every FIFO keeps its write pointer its count ahead of the read pointer, and every burst
  // counted by a slot waits in the address register or in a response queue. The bursts whose
  // beats are due match the W order queue, and each ID's open count splits into those and the
  // bursts that wait for their response.
  localparam int OUT_W = $clog2(LIMIT + 1);

  logic [  SLOTS-1:0][OUT_W:0] queued;
  logic [COUNT_W-1:0]          chosen_place;
  logic [  PTR_W-1:0]          chosen_slot;

  assign chosen_place = chosen - w_seen_q;
  assign chosen_slot  = u_dut.u_order_fifo.read_ptr_q + PTR_W'(chosen_place);

  logic [COUNT_W-1:0] due_evt;  // bursts of each ID whose beats are still due
  logic [COUNT_W-1:0] due_ptr;

  always_comb begin
    due_evt = '0;
    due_ptr = '0;
    for (int k = 0; k < LIMIT; k++) begin
      if (k < int'(w_open)) begin
        due_evt = due_evt + COUNT_W'(!due_ptr_q[k]);
        due_ptr = due_ptr + COUNT_W'(due_ptr_q[k]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      queued[s] = (OUT_W + 1)'(u_dut.awvalid_q && (u_dut.aw_slot_q == 1'(s)));
      for (int k = 0; k < LIMIT; k++) begin
        if (k < int'(u_dut.u_evt_b_fifo.count_q)) begin
          queued[s] = queued[s] + (OUT_W + 1)'(u_dut.u_evt_b_fifo.u_ram.mem[PTR_W'(
            u_dut.u_evt_b_fifo.read_ptr_q + PTR_W'(k))][AXI_AW] == 1'(s));
        end
        if (k < int'(u_dut.u_ptr_b_fifo.count_q)) begin
          queued[s] = queued[s] + (OUT_W + 1)'(u_dut.u_ptr_b_fifo.u_ram.mem[PTR_W'(
            u_dut.u_ptr_b_fifo.read_ptr_q + PTR_W'(k))][AXI_AW] == 1'(s));
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      assert (u_dut.u_order_fifo.write_ptr_q
              == PTR_W'(u_dut.u_order_fifo.read_ptr_q + PTR_W'(u_dut.u_order_fifo.count_q)));
      assert (u_dut.u_evt_b_fifo.write_ptr_q
              == PTR_W'(u_dut.u_evt_b_fifo.read_ptr_q + PTR_W'(u_dut.u_evt_b_fifo.count_q)));
      assert (u_dut.u_ptr_b_fifo.write_ptr_q
              == PTR_W'(u_dut.u_ptr_b_fifo.read_ptr_q + PTR_W'(u_dut.u_ptr_b_fifo.count_q)));
      assert (u_dut.u_beat_fifo.write_ptr_q
              == 5'(u_dut.u_beat_fifo.read_ptr_q + 5'(u_dut.u_beat_fifo.count_q)));
      assert (u_dut.u_ptrw_fifo.write_ptr_q
              == 2'(u_dut.u_ptrw_fifo.read_ptr_q + 2'(u_dut.u_ptrw_fifo.count_q)));
      if (awvalid) assert (u_dut.aw_ptr_q == (awid == AXI_IDW'(CHAN_PTR_WR)));
      assert (u_dut.out_total <= (OUT_W + 1)'(LIMIT));
      assert (u_dut.u_beat_fifo.count_q <= 6'd32);
      assert (u_dut.u_order_fifo.count_q <= (OUT_W)'(LIMIT));
      assert (u_dut.u_evt_b_fifo.count_q <= (OUT_W)'(LIMIT));
      assert (u_dut.u_ptr_b_fifo.count_q <= (OUT_W)'(LIMIT));
      assert (u_dut.u_ptrw_fifo.count_q <= 3'd4);
      assert (COUNT_W'(u_dut.u_evt_b_fifo.count_q) == evt_open_q);
      assert (COUNT_W'(u_dut.u_ptr_b_fifo.count_q) == ptr_open_q);
      assert (COUNT_W'(u_dut.u_order_fifo.count_q) == w_open);
      assert (w_open <= evt_open_q + ptr_open_q);
      assert ((evt_written_q <= evt_open_q) && (ptr_written_q <= ptr_open_q));
      assert (evt_written_q + due_evt == evt_open_q);
      assert (ptr_written_q + due_ptr == ptr_open_q);
      for (int k = 0; k < LIMIT; k++) begin
        if (k < int'(w_open)) begin
          assert (u_dut.u_order_fifo.u_ram.mem[PTR_W'(u_dut.u_order_fifo.read_ptr_q
                                                      + PTR_W'(k))][4] == due_ptr_q[k]);
        end
      end
      for (int s = 0; s < SLOTS; s++) assert (queued[s] == (OUT_W + 1)'(u_dut.out_count_q[s]));
      assert (u_dut.w_beat_q == 4'(beat_q));
      assert (u_dut.page_len_q == ((u_dut.next_addr_q[11:8] == 4'hf)
                                   ? 5'(MAX_BURST) - 5'(u_dut.next_addr_q[7:4]) : 5'(MAX_BURST)));
      if (u_dut.cand_valid_q) begin
        assert ((u_dut.cand_len_q != '0) && (u_dut.cand_len_q <= 5'(MAX_BURST)));
        assert ((9'(u_dut.cand_addr_q[11:4]) + 9'(u_dut.cand_len_q)) <= 9'd256);
      end
      if (w_open == '0)
        assert (beat_q == '0);
        else assert (beat_q <= 8'(u_dut.order_head.len));
      assert (chosen_open_q == (chosen_place < w_open));
      if (chosen_open_q)
        assert (8'(u_dut.u_order_fifo.u_ram.mem[chosen_slot][3:0]) == chosen_len_q);
    end
  end

  // A cover run of this harness reaches the limit in step 5, inside the base case of the proof.
  always_comb begin
    if (rst_n && started_q) cover (u_dut.out_total == (OUT_W + 1)'(LIMIT));
  end

  // HANDSHAKES
  logic                 aw_waiting_q;
  logic [  AXI_IDW-1:0] awid_q;
  logic [   AXI_AW-1:0] awaddr_q;
  logic [          7:0] awlen_q;
  logic                 w_waiting_q;
  logic [   AXI_DW-1:0] wdata_q;
  logic [AXI_STRBW-1:0] wstrb_q;
  logic                 wlast_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting_q <= 1'b0;
      w_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= awvalid && !awready;
      w_waiting_q  <= wvalid && !wready;
    end
    awid_q   <= awid;
    awaddr_q <= awaddr;
    awlen_q  <= awlen;
    wdata_q  <= wdata;
    wstrb_q  <= wstrb;
    wlast_q  <= wlast;
  end

  // PORT RULES
  always_comb begin
    if (rst_n && started_q) begin
      if (aw_waiting_q) begin
        assert (awvalid && (awid == awid_q) && (awaddr == awaddr_q) && (awlen == awlen_q));
      end
      if (w_waiting_q) begin
        assert (wvalid && (wdata == wdata_q) && (wstrb == wstrb_q) && (wlast == wlast_q));
      end
      assert ((evt_open_q + ptr_open_q) <= COUNT_W'(LIMIT));
      if (awvalid) begin
        assert ((awid == AXI_IDW'(CHAN_EVT_WR)) || (awid == AXI_IDW'(CHAN_PTR_WR)));
        assert (awlen < 8'(MAX_BURST));
        assert ((9'(awaddr[11:4]) + 9'(awlen)) <= 9'd255);
      end
      if (wvalid) assert ((w_open != '0) && (u_dut.order_head.is_ptr == w_done_ptr));
      if (wvalid && (w_seen_q == chosen)) begin
        assert (chosen_open_q && (wlast == (beat_q == chosen_len_q)));
      end
    end
  end

endmodule
