// Formal wrapper of the dense store's AXI write port against a well-behaved subordinate.
module cmb_dma_dense_wr_fml
  import cmb_pkg::*;
#(
    parameter bit AW_HELD = 1'b1  // check that AWVALID stays until AWREADY
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         stop,
    input logic                         start,
    input cmb_dma_job_t                 job,
    input logic                         done_ready,
    input logic                         in_valid,
    input logic         [   AXI_DW-1:0] in_data,
    input logic         [AXI_STRBW-1:0] in_strb,
    input logic                         awready,
    input logic                         wready,
    input logic                         bvalid,
    input logic         [          1:0] bresp
);

  localparam int COUNT_W = 6;

  logic                          busy;
  logic                          done_valid;
  cmb_dma_done_t                 done;
  logic                          in_ready;
  logic          [   AXI_AW-1:0] awaddr;
  logic          [          7:0] awlen;
  logic                          awvalid;
  logic          [   AXI_DW-1:0] wdata;
  logic          [AXI_STRBW-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          error;
  cmb_err_e                      error_cause;
  logic          [   AXI_AW-1:0] error_addr;
  logic                          idle;

  cmb_dma_dense_wr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .stop       (stop),
      .start      (start),
      .job        (job),
      .busy       (busy),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .done       (done),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .in_strb    (in_strb),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bvalid     (bvalid),
      .bresp      (bresp),
      .error      (error),
      .error_cause(error_cause),
      .error_addr (error_addr),
      .idle       (idle)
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
  logic [COUNT_W-1:0] aw_open_q;  // addresses without a response
  logic [COUNT_W-1:0] w_done_q;  // bursts whose last beat is out and whose response is not back

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_open_q <= '0;
      w_done_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_done_q  <= w_done_q + COUNT_W'(w_fire && wlast) - COUNT_W'(b_fire);
    end
  end

  // ENVIRONMENT
  // The subordinate answers a burst only after its address and last beat, the vector stream
  // holds a beat until it is taken, a job starts only while the engine is idle, and a flush comes
  // only once the engine is idle, as the DMA holds its flush until every transfer has finished.
  logic                 in_waiting_q;
  logic [   AXI_DW-1:0] in_data_q;
  logic [AXI_STRBW-1:0] in_strb_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_waiting_q <= 1'b0;
    end else begin
      in_waiting_q <= in_valid && !in_ready && !clear;
    end
    in_data_q <= in_data;
    in_strb_q <= in_strb;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (rst_n) begin
      if (bvalid) assume ((aw_open_q != '0) && (w_done_q != '0));
      if (in_waiting_q) assume (in_valid && (in_data == in_data_q) && (in_strb == in_strb_q));
      if (start) assume (!busy);
      if (clear) assume (idle);
    end
  end

  // CHOSEN BURST
  // One burst, picked by its place in the address order, has its length kept and its beats
  // counted. The places wrap, and fewer than 64 bursts are ever open, so every burst can be the
  // chosen one.
  logic [COUNT_W-1:0] chosen;
  logic [COUNT_W-1:0] aw_seen_q;
  logic [COUNT_W-1:0] w_seen_q;
  logic               chosen_open_q;  // its address is out and its last beat is not
  logic [        7:0] chosen_len_q;
  logic [        7:0] beat_q;

  always_ff @(posedge clk) begin
    chosen <= chosen;
    if (!rst_n || clear) begin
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

  // INDUCTION INVARIANTS
  // The length queue holds one entry for every burst whose address is out and whose last beat
  // is not, in address order.
  logic [COUNT_W-1:0] w_open;
  logic [COUNT_W-1:0] chosen_place;
  logic [        3:0] chosen_slot;

  assign w_open       = aw_seen_q - w_seen_q;
  assign chosen_place = chosen - w_seen_q;
  assign chosen_slot  = u_dut.u_lens.read_ptr_q + 4'(chosen_place);

  always_comb begin
    if (rst_n && started_q) begin
      assert (u_dut.outstanding_q == 5'(aw_open_q));
      assert (w_done_q <= aw_open_q);
      assert (w_open == aw_open_q - w_done_q);
      assert (5'(w_open) == u_dut.u_lens.count_q);
      assert (5'(aw_open_q) == u_dut.u_addrs.count_q);
      assert (u_dut.u_lens.write_ptr_q == u_dut.u_lens.read_ptr_q + 4'(u_dut.u_lens.count_q));
      assert (u_dut.u_addrs.write_ptr_q == u_dut.u_addrs.read_ptr_q + 4'(u_dut.u_addrs.count_q));
      assert (u_dut.beat_q == beat_q);
      if (u_dut.state_q != 2'd1) begin  // not running
        assert ((aw_open_q == '0) && (w_open == '0) && !u_dut.aw_waiting_q);
        assert (u_dut.failed_q || !u_dut.u_burst.active_q);
      end
      if (u_dut.empty_q) assert (u_dut.failed_q);
      assert (u_dut.u_burst.active_q == (u_dut.u_burst.left_q != '0));
      if (u_dut.u_burst.ar_held_q) assert (u_dut.aw_waiting_q && u_dut.aw_room);
      if (w_open == '0)
        assert (beat_q == '0);
        else assert (beat_q <= u_dut.len_head);
      assert (chosen_open_q == (chosen_place < w_open));
      if (chosen_open_q) assert (u_dut.u_lens.u_ram.mem[chosen_slot] == chosen_len_q);
    end
  end

  // AW HANDSHAKE
  logic                 aw_waiting_q;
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
      aw_waiting_q <= awvalid && !awready && !clear;
      w_waiting_q  <= wvalid && !wready && !clear;
    end
    awaddr_q <= awaddr;
    awlen_q  <= awlen;
    wdata_q  <= wdata;
    wstrb_q  <= wstrb;
    wlast_q  <= wlast;
  end

  // PORT RULES
  always_comb begin
    if (rst_n && started_q) begin
      assert (u_dut.aw_waiting_q == aw_waiting_q);
      if (AW_HELD && aw_waiting_q) assert (awvalid && (awaddr == awaddr_q) && (awlen == awlen_q));
      if (w_waiting_q)
        assert (wvalid && (wdata == wdata_q) && (wstrb == wstrb_q) && (wlast == wlast_q));
      assert (aw_open_q <= COUNT_W'(MAX_OUTSTANDING));
      if (awvalid) begin
        assert (awaddr[3:0] == 4'h0);
        assert (awlen < 8'(MAX_BURST));
        assert ((9'(awaddr[11:4]) + 9'(awlen)) <= 9'd255);
      end
      if (wvalid) assert (w_open != '0);
      if (u_dut.failed_q && (w_open != '0)) assert (wvalid);
      if (wvalid && (w_seen_q == chosen))
        assert (chosen_open_q && (wlast == (beat_q == chosen_len_q)));
    end
  end

endmodule
