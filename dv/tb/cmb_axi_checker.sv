module cmb_axi_checker #(
  parameter int ID_WIDTH  = 4,
  parameter int MAX_BEATS = 16
) (
  input logic                clk,
  input logic                rst_n,

  input logic [ID_WIDTH-1:0] m_axi_awid,
  input logic [39:0]         m_axi_awaddr,
  input logic [7:0]          m_axi_awlen,
  input logic [2:0]          m_axi_awsize,
  input logic [1:0]          m_axi_awburst,
  input logic                m_axi_awvalid,
  input logic                m_axi_awready,

  input logic [127:0]        m_axi_wdata,
  input logic [15:0]         m_axi_wstrb,
  input logic                m_axi_wlast,
  input logic                m_axi_wvalid,
  input logic                m_axi_wready,

  input logic [ID_WIDTH-1:0] m_axi_bid,
  input logic [1:0]          m_axi_bresp,
  input logic                m_axi_bvalid,
  input logic                m_axi_bready,

  input logic [ID_WIDTH-1:0] m_axi_arid,
  input logic [39:0]         m_axi_araddr,
  input logic [7:0]          m_axi_arlen,
  input logic [2:0]          m_axi_arsize,
  input logic [1:0]          m_axi_arburst,
  input logic                m_axi_arvalid,
  input logic                m_axi_arready,

  input logic [ID_WIDTH-1:0] m_axi_rid,
  input logic [127:0]        m_axi_rdata,
  input logic [1:0]          m_axi_rresp,
  input logic                m_axi_rlast,
  input logic                m_axi_rvalid,
  input logic                m_axi_rready
);

  localparam int NUM_IDS = 1 << ID_WIDTH;

  // VIOLATION LOG
  // Set expect_violations while provoking a fault on purpose. Violations are
  // then logged for the test to inspect and do not fail the run.
  bit          expect_violations;
  int unsigned violations;
  string       violation_log[$];

  function automatic void report(string message);
    violations++;
    if (expect_violations) begin
      violation_log.push_back(message);
      $display("%t %m: expected violation: %s", $time, message);
    end else begin
      $error("%m: %s", message);
    end
  endfunction

  function automatic bit saw(string message);
    foreach (violation_log[i])
      if (violation_log[i] == message) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void clear_log();
    violation_log.delete();
  endfunction

  // BURST GEOMETRY
  function automatic bit crosses_4k(logic [39:0] addr, logic [7:0] len, logic [2:0] size);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned first = 64'(addr);
    longint unsigned last  = (first & ~(bytes - 1)) + (64'(len) + 1) * bytes - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  function automatic logic [15:0] beat_lanes(logic [39:0] addr, logic [2:0] size, int unsigned beat);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned start = (beat == 0) ? 64'(addr) : (64'(addr) & ~(bytes - 1)) + 64'(beat) * bytes;
    int unsigned     low   = 32'(start & 64'hf);
    int unsigned     high  = 32'((start & ~(bytes - 1)) & 64'hf) + 32'(bytes) - 1;
    logic [15:0]     lanes = '0;
    for (int unsigned lane = low; lane <= high && lane < 16; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // RESET STATE
  a_reset_manager: assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
    else report("manager valid or ready high in reset");

  a_reset_subordinate: assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !m_axi_rvalid && !m_axi_bvalid && !m_axi_arready && !m_axi_awready && !m_axi_wready)
    else report("subordinate valid or ready high in reset");

  // KNOWN CONTROL
  a_known_manager: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}))
    else report("X on manager valid or ready");

  a_known_subordinate: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axi_rvalid, m_axi_bvalid, m_axi_arready, m_axi_awready, m_axi_wready}))
    else report("X on subordinate valid or ready");

  a_known_ar: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
    else report("X on AR payload");

  a_known_aw: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
    else report("X on AW payload");

  a_known_w: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> !$isunknown({m_axi_wstrb, m_axi_wlast}))
    else report("X on W strobe or last");

  a_known_r: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid |-> !$isunknown({m_axi_rid, m_axi_rresp, m_axi_rlast}))
    else report("X on R id, resp or last");

  a_known_b: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> !$isunknown({m_axi_bid, m_axi_bresp}))
    else report("X on B payload");

  // VALID HELD UNTIL READY
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
    else report("ARVALID dropped before ARREADY");

  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
    else report("AWVALID dropped before AWREADY");

  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
    else report("WVALID dropped before WREADY");

  a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid)
    else report("RVALID dropped before RREADY");

  a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid)
    else report("BVALID dropped before BREADY");

  // PAYLOAD STABLE WHILE STALLED
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=>
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
    else report("AR payload changed while stalled");

  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=>
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
    else report("AW payload changed while stalled");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
    else report("W payload changed while stalled");

  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
    else report("R payload changed while stalled");

  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> $stable({m_axi_bid, m_axi_bresp}))
    else report("B payload changed while stalled");

  // BURST RULES
  a_ar_incr: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arburst == 2'b01)
    else report("AR burst type is not INCR");

  a_aw_incr: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awburst == 2'b01)
    else report("AW burst type is not INCR");

  a_ar_length: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> int'(m_axi_arlen) < MAX_BEATS)
    else report("AR burst too long");

  a_aw_length: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> int'(m_axi_awlen) < MAX_BEATS)
    else report("AW burst too long");

  a_ar_size: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize <= 3'd4)
    else report("AR size wider than the bus");

  a_aw_size: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize <= 3'd4)
    else report("AW size wider than the bus");

  a_ar_4k: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> !crosses_4k(m_axi_araddr, m_axi_arlen, m_axi_arsize))
    else report("AR burst crosses 4 KB");

  a_aw_4k: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> !crosses_4k(m_axi_awaddr, m_axi_awlen, m_axi_awsize))
    else report("AW burst crosses 4 KB");

  // BURST TRACKING
  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [39:0]         addr;
    logic [7:0]          len;
    logic [2:0]          size;
  } request_t;

  typedef struct packed {
    logic [15:0] strb;
    logic        last;
  } write_beat_t;

  request_t    aw_open[$];          // AWs still taking W beats
  write_beat_t w_early[$];          // W beats ahead of their AW
  int unsigned w_count;             // beats taken by aw_open[0]
  int unsigned b_due [NUM_IDS];     // write bursts complete, B not yet given
  request_t    ar_open[$];
  int unsigned r_count [NUM_IDS];

  // Expected WLAST and lanes of the next W beat, valid when its AW is known.
  logic                w_known;
  logic                w_last_expected;
  logic [15:0]         w_lanes;
  logic [NUM_IDS-1:0]  b_allowed;
  logic [NUM_IDS-1:0]  r_allowed;
  logic [NUM_IDS-1:0]  r_last_expected;

  int unsigned writes_issued;       // AWs accepted, B not yet taken
  int unsigned reads_open;
  int unsigned writes_open;

  // A W beat whose AW arrived earlier is checked by the assertions below, so
  // only beats that came ahead of their AW are checked here.
  function automatic void take_w_beat(write_beat_t beat, bit check);
    request_t    burst = aw_open[0];
    logic [15:0] lanes = beat_lanes(burst.addr, burst.size, w_count);
    bit          last  = (w_count == int'(burst.len));
    if (check && beat.last != last) report("WLAST on the wrong beat");
    if (check && (beat.strb & ~lanes) != '0) report("WSTRB outside the beat lanes");
    if (beat.last || last) begin
      b_due[burst.id]++;
      void'(aw_open.pop_front());
      w_count = 0;
    end else begin
      w_count++;
    end
  endfunction

  function automatic int first_read(logic [ID_WIDTH-1:0] id);
    foreach (ar_open[i])
      if (ar_open[i].id == id) return i;
    return -1;
  endfunction

  function automatic void take_r_beat();
    int index = first_read(m_axi_rid);
    if (index < 0) return;
    if (r_count[m_axi_rid] == int'(ar_open[index].len)) begin
      ar_open.delete(index);
      r_count[m_axi_rid] = 0;
    end else begin
      r_count[m_axi_rid]++;
    end
  endfunction

  always @(posedge clk) begin
    int index;

    if (!rst_n) begin
      aw_open.delete();
      w_early.delete();
      ar_open.delete();
      w_count = 0;
      writes_issued = 0;
      for (int i = 0; i < NUM_IDS; i++) begin
        b_due[i]   = 0;
        r_count[i] = 0;
      end
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_open.push_back('{m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize});
        writes_issued++;
      end

      if (m_axi_wvalid && m_axi_wready) begin
        if (w_known) take_w_beat('{m_axi_wstrb, m_axi_wlast}, 1'b0);
        else         w_early.push_back('{m_axi_wstrb, m_axi_wlast});
      end
      while (w_early.size() != 0 && aw_open.size() != 0) take_w_beat(w_early.pop_front(), 1'b1);

      if (m_axi_bvalid && m_axi_bready && b_due[m_axi_bid] != 0) begin
        b_due[m_axi_bid]--;
        writes_issued--;
      end

      if (m_axi_arvalid && m_axi_arready)
        ar_open.push_back('{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize});

      if (m_axi_rvalid && m_axi_rready) take_r_beat();
    end

    w_known <= rst_n && aw_open.size() != 0 && w_early.size() == 0;
    if (aw_open.size() != 0) begin
      w_last_expected <= (w_count == int'(aw_open[0].len));
      w_lanes         <= beat_lanes(aw_open[0].addr, aw_open[0].size, w_count);
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      index = first_read(ID_WIDTH'(i));
      b_allowed[i] <= rst_n && b_due[i] != 0;
      r_allowed[i] <= rst_n && index >= 0;
      if (index >= 0) r_last_expected[i] <= r_count[i] == int'(ar_open[index].len);
    end
    reads_open  <= ar_open.size();
    writes_open <= writes_issued;
  end

  a_w_last: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && w_known |-> m_axi_wlast == w_last_expected)
    else report("WLAST on the wrong beat");

  a_w_lanes: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && w_known |-> (m_axi_wstrb & ~w_lanes) == '0)
    else report("WSTRB outside the beat lanes");

  a_r_after_ar: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid |-> r_allowed[m_axi_rid])
    else report("RVALID with no read outstanding on its ID");

  a_r_last: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && r_allowed[m_axi_rid] |-> m_axi_rlast == r_last_expected[m_axi_rid])
    else report("RLAST on the wrong beat");

  a_b_after_w: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> b_allowed[m_axi_bid])
    else report("BVALID before its write burst completed");

endmodule
