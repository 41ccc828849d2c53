// AXI read arbiter of the DMA: one ID per read channel, up to 16 bursts in flight.
module cmb_dma_rd
  import cmb_pkg::*;
#(
    parameter  int NUM_CH = 5,                           // channel c uses ID c
    localparam int SLOT_W = $clog2(MAX_OUTSTANDING),
    localparam int OUT_W  = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // flush
    input logic stop,   // an error elsewhere: issue nothing more

    // Channels whose job keeps its AXI errors to itself
    input logic [NUM_CH-1:0] deferred,

    // BURST REQUESTS
    input  logic [NUM_CH-1:0]             req_valid,
    output logic [NUM_CH-1:0]             req_ready,
    input  logic [NUM_CH-1:0][AXI_AW-1:0] req_addr,
    input  logic [NUM_CH-1:0][       7:0] req_len,

    // BEATS
    output logic [NUM_CH-1:0] beat_valid,
    input  logic [NUM_CH-1:0] beat_ready,
    output logic [AXI_DW-1:0] beat_data,
    output logic              beat_error,  // the beat offered carries SLVERR or DECERR

    // AXI READ
    output logic [AXI_IDW-1:0] arid,
    output logic [ AXI_AW-1:0] araddr,
    output logic [        7:0] arlen,
    output logic               arvalid,
    input  logic               arready,
    input  logic [AXI_IDW-1:0] rid,
    input  logic [ AXI_DW-1:0] rdata,
    input  logic [        1:0] rresp,
    input  logic               rlast,
    input  logic               rvalid,
    output logic               rready,

    // ERROR
    output logic                   error,        // a failing beat of a channel not deferred
    output cmb_err_e               error_cause,
    output cmb_chan_e              error_chan,
    output logic      [AXI_AW-1:0] error_addr,

    output logic [OUT_W-1:0] outstanding,
    output logic             idle
);

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    logic [AXI_DW-1:0]  data;
    logic [1:0]         resp;
    logic               last;
  } rbeat_t;

  localparam int RBEAT_W = $bits(rbeat_t);
  localparam logic [OUT_W-1:0] OUT_MAX = OUT_W'(MAX_OUTSTANDING);

  logic                                     bus_en_q;  // ports stay quiet in the cycle after reset
  logic   [          OUT_W-1:0]             outstanding_q;
  logic                                     ar_valid_q;
  logic   [        AXI_IDW-1:0]             ar_id_q;
  logic   [         AXI_AW-1:0]             ar_addr_q;
  logic   [                7:0]             ar_len_q;
  logic                                     ar_slot_free;
  logic                                     issue;
  logic   [         NUM_CH-1:0]             grant;
  logic   [        AXI_IDW-1:0]             grant_id;
  logic   [         AXI_AW-1:0]             grant_addr;
  logic   [                7:0]             grant_len;
  logic   [MAX_OUTSTANDING-1:0]             free_q;
  logic   [         SLOT_W-1:0]             new_slot;
  logic                                     fifo_rst_n;

  logic                                     skid_in_ready;
  logic                                     skid_valid;
  logic                                     skid_pop;
  rbeat_t                                   skid_in;
  rbeat_t                                   head;
  logic                                     head_known;  // the head's ID belongs to a channel
  logic                                     head_failed;  // SLVERR or DECERR
  logic                                     head_deferred;
  logic                                     head_error;
  logic                                     head_done;  // last beat of a burst leaves
  logic   [         NUM_CH-1:0]             slot_fifo_push;
  logic   [         NUM_CH-1:0]             slot_fifo_pop;
  logic   [         NUM_CH-1:0][SLOT_W-1:0] slot_fifo_head;
  logic   [         SLOT_W-1:0]             head_slot;
  logic   [         AXI_AW-1:0]             head_addr;

  assign fifo_rst_n = rst_n && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_en_q <= 1'b0;
    end else begin
      bus_en_q <= 1'b1;
    end
  end

  // ARBITRATION
  cmb_rr_arb #(
      .NUM_REQ(NUM_CH)
  ) u_arb (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .req    (req_valid),
      .advance(issue),
      .grant  (grant)
  );

  always_comb begin
    grant_id   = '0;
    grant_addr = '0;
    grant_len  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (grant[c]) begin
        grant_id   = AXI_IDW'(c);
        grant_addr = req_addr[c];
        grant_len  = req_len[c];
      end
    end
  end

  assign ar_slot_free = !ar_valid_q || arready;
  assign issue = (|req_valid) && ar_slot_free && (outstanding_q != OUT_MAX) && !stop && !head_error
                 && bus_en_q;
  assign req_ready = issue ? grant : '0;

  // ADDRESS REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (ar_slot_free) begin
      ar_valid_q <= issue;
      if (issue) begin
        ar_id_q   <= grant_id;
        ar_addr_q <= grant_addr;
        ar_len_q  <= grant_len;
      end
    end
  end

  assign arvalid = ar_valid_q;
  assign arid    = ar_id_q;
  assign araddr  = ar_addr_q;
  assign arlen   = ar_len_q;

  // BURSTS IN FLIGHT
  // A burst counts from its grant until its last beat leaves the skid buffer.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      outstanding_q <= '0;
    end else if (issue && !head_done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (head_done && !issue) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign outstanding = outstanding_q;
  assign idle        = (outstanding_q == '0);

  // BURST ADDRESSES
  // Every burst in flight holds a slot with its address, and each ID keeps its
  // slots in issue order, so a failing beat finds the address of its burst.
  always_comb begin
    new_slot = '0;
    for (int s = MAX_OUTSTANDING - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        new_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    head_slot = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (head.id == AXI_IDW'(c)) begin
        head_slot = slot_fifo_head[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_q <= '1;
    end else begin
      if (issue) begin
        free_q[new_slot] <= 1'b0;
      end
      if (head_done && head_known) begin
        free_q[head_slot] <= 1'b1;
      end
    end
  end

  cmb_ram_1r1w #(
      .WIDTH          (AXI_AW),
      .DEPTH          (MAX_OUTSTANDING),
      .REGISTERED_READ(1'b0)
  ) u_slot_addr (
      .clk  (clk),
      .we   (issue),
      .waddr(new_slot),
      .wdata(grant_addr),
      .re   (1'b1),
      .raddr(head_slot),
      .rdata(head_addr)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_slots

    assign slot_fifo_push[c] = issue && grant[c];
    assign slot_fifo_pop[c]  = head_done && head_known && (head.id == AXI_IDW'(c));

    // At most 16 bursts exist, so the slot FIFOs never fill and are
    // popped only when their ID has a beat.
    // verilator lint_off PINCONNECTEMPTY
    cmb_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(MAX_OUTSTANDING)
    ) u_slot_fifo (
        .clk      (clk),
        .rst_n    (fifo_rst_n),
        .in_valid (slot_fifo_push[c]),
        .in_ready (),
        .in_data  (new_slot),
        .out_valid(),
        .out_ready(slot_fifo_pop[c]),
        .out_data (slot_fifo_head[c]),
        .count    ()
    );
    // verilator lint_on PINCONNECTEMPTY

  end

  // READ DATA SKID
  assign skid_in = '{id: rid, data: rdata, resp: rresp, last: rlast};
  assign rready  = skid_in_ready && bus_en_q;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH(RBEAT_W),
      .DEPTH(2)
  ) u_skid (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (rvalid && rready),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data (head),
      .count    ()                   // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // BEAT ROUTING
  // After an error every beat is taken and dropped, so the bursts in flight drain. A failing
  // beat of a deferred channel goes to its engine like any other, marked with beat_error.
  assign head_known  = (head.id < AXI_IDW'(NUM_CH));
  assign head_failed = skid_valid && head.resp[1];
  assign head_error  = head_failed && !head_deferred;

  always_comb begin
    head_deferred = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (head.id == AXI_IDW'(c)) begin
        head_deferred = deferred[c];
      end
    end
  end

  // A stop withdraws the offered beat, since one that a stopped engine never takes blocks the flush.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      beat_valid[c] = skid_valid && !head_error && !stop && (head.id == AXI_IDW'(c));
    end
  end

  assign skid_pop = skid_valid && (stop || head_error || !head_known || |(beat_valid & beat_ready));
  assign head_done = skid_pop && head.last;
  assign beat_data = head.data;
  assign beat_error = head_failed;

  // ERROR REPORT
  // The cause, channel and address follow the head beat, so an engine that takes a failing
  // beat of a deferred job reads them with it.
  assign error = head_error && !stop;
  assign error_cause = head.resp[0] ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
  assign error_chan = cmb_chan_e'(head.id);
  assign error_addr = head_addr;

endmodule
