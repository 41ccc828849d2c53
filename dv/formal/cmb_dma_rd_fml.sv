// Formal wrapper of the DMA read port against a well-behaved AXI subordinate.
module cmb_dma_rd_fml
  import cmb_pkg::*;
#(
    parameter  int NUM_CH = 5,
    localparam int OUT_W  = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           stop,
    input logic [ NUM_CH-1:0]             deferred,
    input logic [ NUM_CH-1:0]             req_valid,
    input logic [ NUM_CH-1:0][AXI_AW-1:0] req_addr,
    input logic [ NUM_CH-1:0][       7:0] req_len,
    input logic [ NUM_CH-1:0]             beat_ready,
    input logic                           arready,
    input logic [AXI_IDW-1:0]             rid,
    input logic [ AXI_DW-1:0]             rdata,
    input logic [        1:0]             rresp,
    input logic                           rlast,
    input logic                           rvalid
);

  localparam int IDS = 1 << AXI_IDW;

  logic      [ NUM_CH-1:0] req_ready;
  logic      [ NUM_CH-1:0] beat_valid;
  logic      [ AXI_DW-1:0] beat_data;
  logic                    beat_error;
  logic      [AXI_IDW-1:0] arid;
  logic      [ AXI_AW-1:0] araddr;
  logic      [        7:0] arlen;
  logic                    arvalid;
  logic                    rready;
  logic                    error;
  cmb_err_e                error_cause;
  cmb_chan_e               error_chan;
  logic      [ AXI_AW-1:0] error_addr;
  logic      [  OUT_W-1:0] outstanding;
  logic                    idle;

  cmb_dma_rd #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .stop       (stop),
      .deferred   (deferred),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_addr   (req_addr),
      .req_len    (req_len),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_error (beat_error),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arvalid    (arvalid),
      .arready    (arready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready),
      .error      (error),
      .error_cause(error_cause),
      .error_chan (error_chan),
      .error_addr (error_addr),
      .outstanding(outstanding),
      .idle       (idle)
  );

  // RESET
  logic started_q = 1'b0;
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    started_q      <= 1'b1;
    out_of_reset_q <= rst_n;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // BURSTS IN FLIGHT
  // Counted per ID from the address handshake to the last read beat on the bus, and from the
  // grant to the engines' last beat inside the port.
  localparam int COUNT_W = OUT_W + 1;

  logic                            ar_fire;
  logic                            r_fire;
  logic [    IDS-1:0][COUNT_W-1:0] bus_q;
  logic [ NUM_CH-1:0][COUNT_W-1:0] granted_q;
  logic [COUNT_W+3:0]              bus_total;
  logic [COUNT_W+3:0]              granted_total;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bus_q     <= '0;
      granted_q <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        bus_q[i] <= bus_q[i] + COUNT_W'(ar_fire && (arid == AXI_IDW'(i)))
                    - COUNT_W'(r_fire && rlast && (rid == AXI_IDW'(i)));
      end
      for (int c = 0; c < NUM_CH; c++) begin
        granted_q[c] <= granted_q[c] + COUNT_W'(req_valid[c] && req_ready[c])
                        - COUNT_W'(u_dut.head_done && (u_dut.head.id == AXI_IDW'(c)));
      end
    end
  end

  always_comb begin
    bus_total     = '0;
    granted_total = '0;
    for (int i = 0; i < IDS; i++) bus_total = bus_total + (COUNT_W + 4)'(bus_q[i]);
    for (int c = 0; c < NUM_CH; c++) granted_total = granted_total + (COUNT_W + 4)'(granted_q[c]);
  end

  // SUBORDINATE
  // It answers only IDs with a burst in flight, and a flush comes only once the port is idle,
  // as the command processor waits for the DMA before it flushes.
  always_comb begin
    if (rst_n) begin
      if (rvalid) assume (bus_q[rid] != '0);
      if (clear) assume (idle);
    end
  end

  // AR HANDSHAKE
  logic               ar_waiting_q;
  logic [AXI_IDW-1:0] ar_id_q;
  logic [ AXI_AW-1:0] ar_addr_q;
  logic [        7:0] ar_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= arvalid && !arready;
    end
    ar_id_q   <= arid;
    ar_addr_q <= araddr;
    ar_len_q  <= arlen;
  end

  // INDUCTION INVARIANTS
  // A granted burst waits in the address register, is on the bus, or has its last beat in the
  // skid buffer. The skid fields are taken from the packed beat, ID at the top and last at bit 0.
  localparam int RBEAT_W = AXI_IDW + AXI_DW + 3;

  logic [       1:0][RBEAT_W-1:0] skid_entry;
  logic [       1:0]              skid_held;
  logic [       1:0][AXI_IDW-1:0] skid_id;
  logic [       1:0]              skid_last;
  logic [NUM_CH-1:0][COUNT_W-1:0] skid_lasts;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      skid_entry[k] = u_dut.u_skid.u_ram.mem[u_dut.u_skid.read_ptr_q ^ 1'(k)];
      skid_held[k]  = (u_dut.u_skid.count_q > 2'(k));
      skid_id[k]    = skid_entry[k][RBEAT_W-1-:AXI_IDW];
      skid_last[k]  = skid_entry[k][0];
    end
    for (int c = 0; c < NUM_CH; c++) begin
      skid_lasts[c] = '0;
      for (int k = 0; k < 2; k++) begin
        skid_lasts[c] = skid_lasts[c]
                        + COUNT_W'(skid_held[k] && skid_last[k] && (skid_id[k] == AXI_IDW'(c)));
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      assert (u_dut.u_skid.count_q <= 2'd2);
      assert (u_dut.u_skid.write_ptr_q == (u_dut.u_skid.read_ptr_q ^ u_dut.u_skid.count_q[0]));
      for (int i = 0; i < IDS; i++) assert (bus_q[i] <= COUNT_W'(MAX_OUTSTANDING));
      for (int c = 0; c < NUM_CH; c++) assert (granted_q[c] <= COUNT_W'(MAX_OUTSTANDING));
      for (int i = NUM_CH; i < IDS; i++) assert (bus_q[i] == '0);
      for (int k = 0; k < 2; k++) begin
        if (skid_held[k]) assert (skid_id[k] < AXI_IDW'(NUM_CH));
      end
      if (skid_held[0] && !skid_last[0]) begin
        assert ((bus_q[skid_id[0]] != '0) || (skid_held[1] && skid_last[1] && (skid_id[1] == skid_id[0])));
      end
      if (skid_held[1] && !skid_last[1]) assert (bus_q[skid_id[1]] != '0);
      for (int c = 0; c < NUM_CH; c++) begin
        assert (granted_q[c] == bus_q[c] + COUNT_W'(u_dut.ar_valid_q && (u_dut.ar_id_q == AXI_IDW'(c)))
                + skid_lasts[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_slot_count
    always_comb begin
      if (rst_n && started_q) begin
        assert (COUNT_W'(u_dut.g_slots[c].u_slot_fifo.count_q) == granted_q[c]);
      end
    end
  end

  // PORT RULES
  always_comb begin
    if (started_q && !out_of_reset_q) begin
      assert (!arvalid && !rready);
    end
    if (rst_n && started_q) begin
      if (ar_waiting_q) begin
        assert (arvalid);
        assert ((arid == ar_id_q) && (araddr == ar_addr_q) && (arlen == ar_len_q));
      end
      if (arvalid) assert (arid < AXI_IDW'(NUM_CH));
      assert (bus_total <= (COUNT_W + 4)'(MAX_OUTSTANDING));
      assert (granted_total <= (COUNT_W + 4)'(MAX_OUTSTANDING));
      assert ((COUNT_W + 4)'(outstanding) == granted_total);
      for (int c = 0; c < NUM_CH; c++) begin
        if (beat_valid[c]) assert (u_dut.head.id == AXI_IDW'(c));
        if (u_dut.skid_valid && (u_dut.head.id == AXI_IDW'(c))) assert (granted_q[c] != '0);
      end
    end
  end

endmodule
