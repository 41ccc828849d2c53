module tb_top #(
  parameter int NUM_PE_P    = 16,
  parameter int ACC_DEPTH_P = 28
);

  localparam int          ID_WIDTH    = 4;
  localparam int          MULTIPLIERS = 576;
  localparam int          MAX_BURSTS  = 16;
  localparam int          COMPLETION_SLACK = 32;  // last B response to completion, when no irq follows
  localparam logic [11:0] REG_STATUS  = 12'h008;
  localparam logic [11:0] REG_CNT_CYCLES = 12'h040;
  localparam logic [11:0] REG_CNT_EVENTS = 12'h044;
  localparam logic [11:0] REG_CNT_MACS_LO = 12'h048;
  localparam logic [11:0] REG_CNT_MACS_HI = 12'h04c;
  localparam logic [11:0] REG_CNT_STALL_HAZARD = 12'h050;
  localparam logic [11:0] REG_CNT_STALL_INPUT = 12'h054;
  localparam logic [11:0] REG_CNT_STALL_OUTPUT = 12'h058;
  localparam logic [11:0] REG_CNT_STALL_WEIGHT = 12'h05c;
  localparam logic [11:0] REG_CNT_LAYERS = 12'h060;
  localparam logic [11:0] REG_CNT_STALL_BLOCK = 12'h064;
  localparam logic [11:0] REG_RING_TAIL = 12'h020;
  localparam logic [11:0] REG_ERR_CAUSE = 12'h02c;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // AXI
  logic [ID_WIDTH-1:0] m_axi_awid;
  logic [39:0]         m_axi_awaddr;
  logic [7:0]          m_axi_awlen;
  logic [2:0]          m_axi_awsize;
  logic [1:0]          m_axi_awburst;
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic [127:0]        m_axi_wdata;
  logic [15:0]         m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic [ID_WIDTH-1:0] m_axi_bid;
  logic [1:0]          m_axi_bresp;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic [ID_WIDTH-1:0] m_axi_arid;
  logic [39:0]         m_axi_araddr;
  logic [7:0]          m_axi_arlen;
  logic [2:0]          m_axi_arsize;
  logic [1:0]          m_axi_arburst;
  logic                m_axi_arvalid;
  logic                m_axi_arready;
  logic [ID_WIDTH-1:0] m_axi_rid;
  logic [127:0]        m_axi_rdata;
  logic [1:0]          m_axi_rresp;
  logic                m_axi_rlast;
  logic                m_axi_rvalid;
  logic                m_axi_rready;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // DESIGN
  // The netlist has its sizes built in and takes no parameters.
`ifdef CMB_GATE
  cmb_top u_dut (
`else
  cmb_top #(
    .NUM_PE_P    (NUM_PE_P),
    .ACC_DEPTH_P (ACC_DEPTH_P)
  ) u_dut (
`endif
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .irq           (irq)
  );

  // MEMORY AND APB
  cmb_axi_mem #(
    .ID_WIDTH (ID_WIDTH)
  ) u_mem (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (m_axi_awid),
    .s_axi_awaddr  (m_axi_awaddr),
    .s_axi_awlen   (m_axi_awlen),
    .s_axi_awsize  (m_axi_awsize),
    .s_axi_awburst (m_axi_awburst),
    .s_axi_awvalid (m_axi_awvalid),
    .s_axi_awready (m_axi_awready),
    .s_axi_wdata   (m_axi_wdata),
    .s_axi_wstrb   (m_axi_wstrb),
    .s_axi_wlast   (m_axi_wlast),
    .s_axi_wvalid  (m_axi_wvalid),
    .s_axi_wready  (m_axi_wready),
    .s_axi_bid     (m_axi_bid),
    .s_axi_bresp   (m_axi_bresp),
    .s_axi_bvalid  (m_axi_bvalid),
    .s_axi_bready  (m_axi_bready),
    .s_axi_arid    (m_axi_arid),
    .s_axi_araddr  (m_axi_araddr),
    .s_axi_arlen   (m_axi_arlen),
    .s_axi_arsize  (m_axi_arsize),
    .s_axi_arburst (m_axi_arburst),
    .s_axi_arvalid (m_axi_arvalid),
    .s_axi_arready (m_axi_arready),
    .s_axi_rid     (m_axi_rid),
    .s_axi_rdata   (m_axi_rdata),
    .s_axi_rresp   (m_axi_rresp),
    .s_axi_rlast   (m_axi_rlast),
    .s_axi_rvalid  (m_axi_rvalid),
    .s_axi_rready  (m_axi_rready)
  );

  cmb_apb_bfm u_apb (
    .clk     (clk),
    .rst_n   (rst_n),
    .psel    (psel),
    .penable (penable),
    .pwrite  (pwrite),
    .paddr   (paddr),
    .pwdata  (pwdata),
    .pstrb   (pstrb),
    .pprot   (pprot),
    .pready  (pready),
    .prdata  (prdata),
    .pslverr (pslverr)
  );

`ifdef CMB_COVERAGE
  cmb_cov u_cov (.*);
`endif

  // RESULTS
  string       case_name;
  string       case_dir;
  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // CYCLES AND WATCHDOG
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit)
      $fatal(1, "FAIL %s: watchdog expired after %0d cycles", case_name, cycle);
  end

  // AXI MONITOR
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
  } burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } window_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned bytes;
    longint unsigned issued;
    longint unsigned accepted;
  } fetch_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned bytes;
    longint unsigned cycle;
  } response_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned bytes;
    int unsigned     id;
    longint unsigned cycle;
  } read_burst_t;

  burst_t          aw_queue[$];
  burst_t          aw_by_id[16][$];
  fetch_t          fetches[$];
  response_t       responses[$];
  read_burst_t     read_log[$];      // every accepted AR, in order
  longint signed   fetch_since;
  longint unsigned irq_rises[$];
  int unsigned     w_beat;
  int unsigned     reads_open;
  int unsigned     writes_open;
  window_t         windows[$];
  window_t         read_windows[$];
  longint signed   first_fetch;
  longint unsigned last_response;
  int unsigned     irq_writes_open;
  logic            irq_seen;

  function automatic bit in_window(longint unsigned addr);
    foreach (windows[i])
      if (addr >= windows[i].low && addr < windows[i].high) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_read_window(longint unsigned low, longint unsigned high);
    foreach (read_windows[i])
      if (low >= read_windows[i].low && high <= read_windows[i].high) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int read_window_index(longint unsigned addr);
    foreach (read_windows[i])
      if (addr >= read_windows[i].low && addr < read_windows[i].high) return i;
    return -1;
  endfunction

  function automatic bit read_id_known(logic [ID_WIDTH-1:0] id);
    return id inside {4'd0, 4'd1, 4'd2, 4'd3, 4'd4};
  endfunction

  function automatic bit write_id_known(logic [ID_WIDTH-1:0] id);
    return id inside {4'd8, 4'd9, 4'd10};
  endfunction

  always @(posedge clk) begin
    burst_t          burst;
    longint unsigned beat_addr;
    int unsigned     reads_next;
    int unsigned     writes_next;

    if (rst_n !== 1'b1) begin
      aw_queue.delete();
      foreach (aw_by_id[id]) aw_by_id[id].delete();
      fetches.delete();
      responses.delete();
      read_log.delete();
      irq_rises.delete();
      fetch_since = -1;
      w_beat      = 0;
      reads_open  = 0;
      writes_open = 0;
    end else begin
      reads_next  = reads_open;
      writes_next = writes_open;

      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arsize != 3'd4 || m_axi_araddr[3:0] != 4'h0)
          fail($sformatf("AR at %h: size %0d or address not 16-byte beats", m_axi_araddr, m_axi_arsize));
        if (!read_id_known(m_axi_arid)) fail($sformatf("AR at %h with ID %0d", m_axi_araddr, m_axi_arid));
        if (!in_read_window(64'(m_axi_araddr), 64'(m_axi_araddr) + 16 * (64'(m_axi_arlen) + 1)))
          fail($sformatf("AR at %h, %0d beats, ID %0d reads outside every region the case placed", m_axi_araddr,
                         m_axi_arlen + 1, m_axi_arid));
        read_log.push_back('{64'(m_axi_araddr), 16 * (64'(m_axi_arlen) + 1), int'(m_axi_arid), cycle});
        if (m_axi_arid == 4'd0 && first_fetch < 0) first_fetch = longint'(cycle);
        if (m_axi_arid == 4'd0) begin
          fetches.push_back('{64'(m_axi_araddr), 16 * (64'(m_axi_arlen) + 1),
                              fetch_since < 0 ? cycle : longint'(fetch_since), cycle});
          fetch_since = -1;
        end
        reads_next++;
      end else if (m_axi_arvalid && m_axi_arid == 4'd0 && fetch_since < 0) begin
        fetch_since = longint'(cycle);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_next--;

      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awsize != 3'd4 || m_axi_awaddr[3:0] != 4'h0)
          fail($sformatf("AW at %h: size %0d or address not 16-byte beats", m_axi_awaddr, m_axi_awsize));
        if (!write_id_known(m_axi_awid)) fail($sformatf("AW at %h with ID %0d", m_axi_awaddr, m_axi_awid));
        aw_queue.push_back('{64'(m_axi_awaddr), int'(m_axi_awlen), int'(m_axi_awid)});
        aw_by_id[m_axi_awid].push_back('{64'(m_axi_awaddr), int'(m_axi_awlen), int'(m_axi_awid)});
        writes_next++;
      end

      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_queue.size() == 0) begin
          fail("W beat sent before its AW");
        end else begin
          burst     = aw_queue[0];
          beat_addr = burst.addr + 64'(16 * w_beat);
          if (burst.id != 10 && m_axi_wstrb != 16'hffff)
            fail($sformatf("W beat at %h with ID %0d has strobes %h", beat_addr, burst.id, m_axi_wstrb));
          if (m_axi_wstrb != 16'h0 && !in_window(beat_addr))
            fail($sformatf("W beat at %h lies outside every output region and table", beat_addr));
          if (w_beat == burst.len) begin
            void'(aw_queue.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        writes_next--;
        last_response = cycle;
        if (aw_by_id[m_axi_bid].size() == 0) begin
          fail($sformatf("B response on ID %0d with no write burst open", m_axi_bid));
        end else begin
          burst = aw_by_id[m_axi_bid].pop_front();
          responses.push_back('{burst.addr, 16 * (64'(burst.len) + 1), cycle});
        end
      end

      if (reads_next > MAX_BURSTS) fail($sformatf("%0d read bursts outstanding", reads_next));
      if (writes_next > MAX_BURSTS) fail($sformatf("%0d write bursts outstanding", writes_next));
      reads_open  = reads_next;
      writes_open = writes_next;

      if (irq === 1'b1 && !irq_seen) begin
        irq_writes_open = u_mem.writes_outstanding();
        irq_rises.push_back(cycle);
      end
    end
    irq_seen <= irq === 1'b1;
  end

  // DENSE INGEST
  typedef struct {
    longint unsigned addr;
    longint unsigned cycle;
    bit              taken;
  } dense_beat_t;

  burst_t      dense_bursts[$];    // dense reads accepted and not yet finished
  int unsigned dense_beat;
  dense_beat_t dense_offers[$];    // every cycle a dense beat was offered, taken or held
  window_t     ingest_windows[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      dense_bursts.delete();
      dense_offers.delete();
      dense_beat = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rid == 4'd4 && dense_bursts.size() != 0) begin
        dense_offers.push_back('{dense_bursts[0].addr + 64'(16 * dense_beat), cycle, m_axi_rready});
        if (m_axi_rready) begin
          if (dense_beat == dense_bursts[0].len) begin
            void'(dense_bursts.pop_front());
            dense_beat = 0;
          end else begin
            dense_beat++;
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd4)
        dense_bursts.push_back('{64'(m_axi_araddr), int'(m_axi_arlen), 4});
    end
  end

  // RESET AND APB RULES
  // Every ready and valid output must be low in reset and in the cycle rst_n
  // rises. The first edge of a reset is left out, because a synchronous reset
  // needs it to clear the outputs.
  logic reset_sampled;

  always @(posedge clk) reset_sampled <= rst_n !== 1'b1;

  // FIRST CYCLES AFTER RESET
  // Cycle numbers are those of the sampling edge: reset_end is the first edge with rst_n high, and the
  // first cycle after reset is sampled at reset_end + 1.
  longint signed   reset_end;
  longint signed   last_setup;       // last APB setup phase
  longint signed   first_request;    // first AXI valid after reset_end
  string           first_request_text;
  logic [39:0]     first_fetch_seen;   // address of that request when it is a command fetch alone, else all ones

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      first_request = -1;
    end else begin
      if (reset_sampled) reset_end = longint'(cycle);
      if (psel && !penable) last_setup = longint'(cycle);
      if (first_request < 0 && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) begin
        first_request = longint'(cycle);
        first_request_text = m_axi_arvalid ? $sformatf("AR at %h with ID %0d, %s", m_axi_araddr, m_axi_arid,
                                                       m_axi_arready ? "accepted at once" : "held")
                                           : $sformatf("AW %b W %b", m_axi_awvalid, m_axi_wvalid);
        if (m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && m_axi_arid == 4'd0) first_fetch_seen = m_axi_araddr;
        else first_fetch_seen = '1;
      end
    end
  end

  a_reset_quiet: assert property (@(posedge clk)
    reset_sampled |->
      !pready && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
    else fail($sformatf("in reset: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b", pready,
                        m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready));

  a_no_wait_state: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    psel && penable |-> pready)
    else fail($sformatf("APB access at %h took a wait state", paddr));

  a_irq_known: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !$isunknown(irq))
    else fail("irq is unknown");

  // A netlist starts from X, so reset alone must make every control output
  // known, from the second edge of reset on.
  logic [7:0] controls;

  assign controls = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, pready, pslverr, irq};

  a_controls_known: assert property (@(posedge clk)
    reset_sampled || rst_n === 1'b1 |-> !$isunknown(controls))
    else fail($sformatf("control output unknown: awvalid %b wvalid %b bready %b arvalid %b rready %b pready %b pslverr %b irq %b",
                        m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, pready, pslverr, irq));

  // APB ACCESS
  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    u_apb.apb_read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %h answered with PSLVERR", addr));
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    bit slverr;
    u_apb.apb_write(addr, data, slverr);
    if (slverr) fail($sformatf("write of %h to %h answered with PSLVERR", data, addr));
  endtask

  task automatic reset_block(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A register write that moves IRQ_STATUS & IRQ_ENABLE from level_before to level_after. irq is the flop
  // of that term, so the edge after the access still samples the old level and the next one the new.
  // Sampling at the falling edge gives the value that the following rising edge takes.
  task automatic irq_write(logic [11:0] addr, logic [31:0] data, logic level_before, logic level_after);
    logic seen[2];
    reg_write(addr, data);
    for (int edge_index = 0; edge_index < 2; edge_index++) begin
      @(negedge clk);
      seen[edge_index] = irq;
    end
    if (seen[0] !== level_before || seen[1] !== level_after)
      fail($sformatf("write of %h to %h: irq at the two edges after the access %b %b, expected %b %b", data, addr,
                     seen[0], seen[1], level_before, level_after));
    else
      $display("%t write of %h to %h: irq %b then %b", $time, data, addr, seen[0], seen[1]);
  endtask

  // The read is queued as rst_n rises, so its setup phase must fall in the first cycle after reset.
  task automatic read_after_reset(logic [11:0] addr, logic [31:0] value, string label);
    logic [31:0] data;
    if (rst_n !== 1'b1 || reset_end < 0) begin
      fail($sformatf("%s: not right after a reset", label));
      return;
    end
    reg_read(addr, data);
    if (last_setup != reset_end + 1)
      fail($sformatf("%s: setup phase sampled %0d cycles after the edge that ended reset, not 1", label,
                     last_setup - reset_end));
    if (data !== value) fail($sformatf("%s: read %h, expected %h", label, data, value));
    else $display("%t %s: %h, read in the first cycle after reset", $time, label, data);
  endtask

  // After reset the block is disabled with an empty ring, so its first AXI request must be the fetch of the
  // first ring slot that software gives it.
  task automatic fetch_after_reset(longint unsigned slot, string label);
    if (first_request < 0) fail($sformatf("%s: no AXI request since reset", label));
    else if (64'(first_fetch_seen) != slot)
      fail($sformatf("%s: first AXI request after reset, %0d cycles after it: %s, not the fetch of %h", label,
                     first_request - reset_end, first_request_text, slot));
    else
      $display("%t %s: first AXI request %0d cycles after reset: %s", $time, label, first_request - reset_end,
               first_request_text);
  endtask

  // WAITS
  task automatic wait_irq(longint unsigned limit);
    longint unsigned start = cycle;
    while (irq !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("no interrupt after %0d cycles", limit));
        finish_case();
      end
    end
  endtask

  task automatic wait_idle(longint unsigned limit);
    longint unsigned start = cycle;
    logic [31:0]     status;
    forever begin
      reg_read(REG_STATUS, status);
      if (!status[0]) break;
      if (cycle - start > limit) begin
        fail($sformatf("STATUS still %h, busy, after %0d cycles", status, limit));
        finish_case();
      end
      repeat (16) @(posedge clk);
    end
  endtask

  task automatic wait_traffic(int unsigned reads, int unsigned writes, longint unsigned limit);
    longint unsigned start = cycle;
    while (u_mem.reads_outstanding() < reads || u_mem.writes_outstanding() < writes) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("never saw %0d reads and %0d writes outstanding at once", reads, writes));
        finish_case();
      end
    end
  endtask

  // A stretch with no AXI request pending or outstanding, as while a layer computes.
  task automatic wait_quiet(int unsigned cycles, longint unsigned limit);
    longint unsigned start = cycle;
    int unsigned     quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (u_mem.reads_outstanding() == 0 && u_mem.writes_outstanding() == 0 && !m_axi_arvalid && !m_axi_awvalid)
        quiet++;
      else
        quiet = 0;
      if (cycle - start > limit) begin
        fail($sformatf("never saw %0d cycles without AXI traffic", cycles));
        finish_case();
      end
    end
  endtask

  // OUTPUT COMPARE
  typedef struct {
    longint unsigned addr;
    longint unsigned size;
    int unsigned     strip;
    int unsigned     slice;
    int unsigned     row;
  } tile_t;

  function automatic string tile_name(tile_t tiles[$], longint unsigned addr);
    foreach (tiles[i]) begin
      if (addr >= tiles[i].addr && addr < tiles[i].addr + tiles[i].size) begin
        if (tiles[i].strip == 'hffff) return $sformatf("pad entry, byte %0d", addr - tiles[i].addr);
        return $sformatf("storage tile (strip %0d, slice %0d, row %0d), byte %0d", tiles[i].strip,
                         tiles[i].slice, tiles[i].row, addr - tiles[i].addr);
      end
    end
    return "past the last storage tile";
  endfunction

  task automatic compare(string label, longint unsigned base, longint unsigned bytes, string file, string map);
    int              fd;
    string           text;
    tile_t           tiles[$];
    tile_t           tile;
    longint unsigned addr;
    logic [127:0]    expected;
    logic [127:0]    seen;
    int unsigned     mismatches = 0;
    longint unsigned lines = 0;

    fd = $fopen({case_dir, "/", map}, "r");
    if (fd == 0) begin
      fail($sformatf("%s: cannot open %s", label, map));
      return;
    end
    while ($fgets(text, fd) != 0) begin
      if ($sscanf(text, "%h %h %h %h %h", tile.addr, tile.size, tile.strip, tile.slice, tile.row) == 5)
        tiles.push_back(tile);
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) begin
      fail($sformatf("%s: cannot open %s", label, file));
      return;
    end
    addr = base;
    while ($fgets(text, fd) != 0) begin
      if (text.len() > 0 && text.getc(0) == "@") begin
        if ($sscanf(text, "@%h", addr) != 1) fail($sformatf("%s: bad address line %s", label, text));
        continue;
      end
      if ($sscanf(text, "%h", expected) != 1) continue;
      seen = u_mem.read_line(addr);
      for (int lane = 0; lane < 16; lane++) begin
        if (seen[8*lane +: 8] !== expected[8*lane +: 8]) begin
          if (mismatches < 200)
            $display("MISMATCH %s %s at %h: expected %h, seen %h", label,
                     tile_name(tiles, addr + 64'(lane)), addr + 64'(lane), expected[8*lane +: 8],
                     seen[8*lane +: 8]);
          mismatches++;
        end
      end
      addr += 16;
      lines++;
    end
    $fclose(fd);

    if (lines * 16 != bytes) fail($sformatf("%s: %s holds %0d bytes, not %0d", label, file, lines * 16, bytes));
    if (mismatches != 0) fail($sformatf("%s: %0d bytes differ from the model", label, mismatches));
    else $display("%t compare %s: %0d bytes match", $time, label, bytes);
  endtask

  // COUNTERS
  task automatic read_counters(output longint unsigned values[10]);
    logic [31:0] data;
    logic [11:0] offsets[10] = '{REG_CNT_CYCLES, REG_CNT_EVENTS, REG_CNT_MACS_LO, REG_CNT_MACS_HI,
                                 REG_CNT_STALL_HAZARD, REG_CNT_STALL_INPUT, REG_CNT_STALL_OUTPUT,
                                 REG_CNT_STALL_WEIGHT, REG_CNT_LAYERS, REG_CNT_STALL_BLOCK};
    for (int i = 0; i < 10; i++) begin
      reg_read(offsets[i], data);
      values[i] = 64'(data);
    end
  endtask

  // CNT_CYCLES runs from the fetch of the layer's ring slot, or from the end of
  // the command before it when the slot was fetched ahead, to its completion.
  // Completion follows the layer's last B response and comes before the irq
  // of the INTERRUPT behind it, because commands complete in ring order. A
  // layer whose last work unit writes nothing completes well after its last B.
  task automatic check_counters(string label, longint unsigned values[10], longint unsigned model_macs,
                                longint unsigned model_events, longint unsigned model_layers, longint unsigned slot,
                                window_t outputs[2], bit streamed);
    longint unsigned macs;
    longint unsigned last_write = 0;
    longint unsigned earliest = 0;
    longint unsigned latest = 0;
    longint unsigned first_write = 0;
    longint unsigned previous = 0;
    longint unsigned start_low;
    longint unsigned start_high;
    longint unsigned lower;
    longint unsigned upper;
    bit              written = 1'b0;
    bit              fetched = 1'b0;
    bit              own;
    bit              earlier = 1'b0;
    bit              read_before[int];  // read windows of input reads up to the earlier response
    string           stall_names[5] = '{"CNT_STALL_HAZARD", "CNT_STALL_INPUT", "CNT_STALL_OUTPUT", "CNT_STALL_WEIGHT",
                                        "CNT_STALL_BLOCK"};
    int unsigned     stall_index[5] = '{4, 5, 6, 7, 9};

    macs = values[3] << 32 | values[2];
    $display("COUNTERS %s: CNT_CYCLES %0d CNT_EVENTS %0d CNT_MACS %0d stalls hazard %0d input %0d output %0d weight %0d block %0d CNT_LAYERS %0d",
             label, values[0], values[1], macs, values[4], values[5], values[6], values[7], values[9], values[8]);
    $display("COUNTERS %s: model issues %0d, effectual MACs %0d, layers %0d", label, model_events, model_macs,
             model_layers);

    if (values[1] != model_events)
      fail($sformatf("%s: CNT_EVENTS %0d, the model issues %0d events", label, values[1], model_events));
    if (macs != model_macs) fail($sformatf("%s: CNT_MACS %0d, the model counts %0d", label, macs, model_macs));
    if (values[8] != model_layers)
      fail($sformatf("%s: CNT_LAYERS %0d, the model completed %0d", label, values[8], model_layers));
    foreach (stall_index[i])
      if (values[stall_index[i]] > values[0])
        fail($sformatf("%s: %s %0d exceeds CNT_CYCLES %0d", label, stall_names[i], values[stall_index[i]], values[0]));
    // Only a layer that streams its weights waits for a weight block.
    if (!streamed && values[9] != 0)
      fail($sformatf("%s: CNT_STALL_BLOCK %0d in a command without streamed weights", label, values[9]));

    foreach (responses[i]) begin
      foreach (outputs[j]) begin
        if (responses[i].addr >= outputs[j].low && responses[i].addr < outputs[j].high
            && responses[i].cycle >= last_write) begin
          if (!written) first_write = responses[i].cycle;
          last_write = responses[i].cycle;
          written    = 1'b1;
        end
      end
    end
    if (!written) begin
      fail($sformatf("%s: no write response into the layer's output region or table", label));
      return;
    end
    foreach (fetches[i]) begin
      if (slot >= fetches[i].addr && slot < fetches[i].addr + fetches[i].bytes && fetches[i].accepted <= last_write)
      begin
        if (!fetched || fetches[i].issued < earliest) earliest = fetches[i].issued;
        if (!fetched || fetches[i].accepted > latest) latest = fetches[i].accepted;
        fetched = 1'b1;
      end
    end
    if (!fetched) begin
      fail($sformatf("%s: no fetch of ring slot %h before the layer's last write response", label, slot));
      return;
    end

    // A slot fetched ahead, while the command before it still ran, starts in the cycle after that command
    // completes. That lies after the earlier commands' last write response and no later than the layer's first
    // input read, because no input is read before the command before it has completed.
    // The command before may still load and fire work units that write nothing after its last write response
    // (a last conv strip of one column under 2x2 pooling), so its reads are told apart by their region. The
    // layer's first input read is a pointer entry or dense read in a region that no input read touched before
    // that response. When the layer reads a list read before, its first write response bounds the start instead.
    foreach (responses[i]) begin
      own = 1'b0;
      foreach (outputs[j])
        if (responses[i].addr >= outputs[j].low && responses[i].addr < outputs[j].high) own = 1'b1;
      if (!own && responses[i].cycle < first_write && responses[i].cycle >= previous) begin
        previous = responses[i].cycle;
        earlier  = 1'b1;
      end
    end
    if (earlier && latest < previous) begin
      start_low  = previous + 1;
      start_high = first_write;
      foreach (read_log[i])
        if (read_log[i].id inside {2, 3, 4} && read_log[i].cycle <= previous)
          read_before[read_window_index(read_log[i].addr)] = 1'b1;
      foreach (read_log[i]) begin
        if (read_log[i].id inside {2, 4} && read_log[i].cycle > previous
            && !read_before.exists(read_window_index(read_log[i].addr))) begin
          if (read_log[i].cycle < start_high) start_high = read_log[i].cycle;
          break;
        end
      end
      $display("COUNTERS %s: slot fetched ahead at cycle %0d, start from cycle %0d to %0d", label, latest, start_low,
               start_high);
    end else begin
      start_low  = earliest;
      start_high = latest;
    end

    lower = last_write - start_high + 1;
    upper = last_write + 64'(COMPLETION_SLACK) - start_low + 1;
    // IRQ_STATUS.CMD of the INTERRUPT behind the layer is set one cycle before irq rises.
    foreach (irq_rises[i]) begin
      if (irq_rises[i] > last_write) begin
        upper = irq_rises[i] - start_low;
        break;
      end
    end
    if (values[0] < lower || values[0] > upper)
      fail($sformatf("%s: CNT_CYCLES %0d outside %0d to %0d (slot fetched from cycle %0d to %0d, last B at %0d)",
                     label, values[0], lower, upper, earliest, latest, last_write));
    else
      $display("COUNTERS %s: CNT_CYCLES within %0d to %0d", label, lower, upper);
  endtask

  function automatic void stall_line(string label, longint unsigned values[10]);
    $display("UTILIZATION %s stalls of CNT_CYCLES %0d: hazard %0d input %0d output %0d weight %0d block %0d", label,
             values[0], values[4], values[5], values[6], values[7], values[9]);
  endfunction

  // RING COUNTERS
  // The counters hold only the last command's values, so while a ring of count LAYER and MERGE commands runs
  // (slots 0 to count - 1, one INTERRUPT behind them) the tail is polled and the counters are read as soon as it
  // moves. A tail that moves again while they are read, or past two counted commands at once, fails the case.
  longint unsigned snapshots[$];
  int unsigned     snapshot_count;
  longint unsigned network_macs;
  longint unsigned network_layer_cycles;

  task automatic collect_counters(int unsigned count);
    logic [31:0]     tail;
    logic [31:0]     again;
    longint unsigned values[10];
    int unsigned     done;

    snapshots.delete();
    snapshot_count = 0;
    while (snapshot_count < count) begin
      reg_read(REG_RING_TAIL, tail);
      done = (32'(tail[15:0]) < count) ? 32'(tail[15:0]) : count;
      if (done == snapshot_count) begin
        reg_read(REG_STATUS, again);
        if (again[1]) begin
          reg_read(REG_ERR_CAUSE, again);
          fail($sformatf("the ring halted at command %0d with ERR_CAUSE %h", snapshot_count, again));
          return;
        end
        continue;
      end
      if (done > snapshot_count + 1) begin
        fail($sformatf("commands %0d to %0d completed between two reads of RING_TAIL", snapshot_count, done - 1));
        return;
      end
      read_counters(values);
      reg_read(REG_RING_TAIL, again);
      if (again[15:0] != tail[15:0] && (32'(again[15:0]) < count || 32'(tail[15:0]) < count)) begin
        fail($sformatf("command %0d completed while the counters of command %0d were read", tail, done - 1));
        return;
      end
      foreach (values[i]) snapshots.push_back(values[i]);
      snapshot_count++;
      $display("%t counters of command %0d read back after cycle %0d", $time, done - 1, cycle);
    end
    network_macs = 0;
    network_layer_cycles = 0;
  endtask

  // One command of the ring: its cycles, utilization against the peak of its mode and its stalls by cause.
  function automatic void network_line(string label, longint unsigned values[10], longint signed peak, bit is_layer);
    longint unsigned macs = values[3] << 32 | values[2];
    real             used;
    string           peak_text;

    used = (values[0] == 0) ? 0.0 : 100.0 * real'(macs) / (real'(MULTIPLIERS) * real'(values[0]));
    peak_text = (peak < 0) ? "none given" : $sformatf("%.1f%%", real'(peak) / 10.0);
    if (is_layer) begin
      network_macs += macs;
      network_layer_cycles += values[0];
      $display("UTILIZATION network %s: CNT_CYCLES %0d, %.1f%% of 576 multipliers, peak %s, stalls hazard %0d input %0d output %0d weight %0d block %0d",
               label, values[0], used, peak_text, values[4], values[5], values[6], values[7], values[9]);
    end else begin
      $display("UTILIZATION network %s: CNT_CYCLES %0d, merge of %0d input events, stalls input %0d output %0d",
               label, values[0], values[1], values[5], values[6]);
    end
  endfunction

  // Sustained utilization: the layers' effectual MACs over 576 times the cycles from the first command fetch to
  // the last write response, and the frame time over the same span.
  task automatic network_figures(string label, longint unsigned model_macs, int unsigned target,
                                 longint unsigned frame_limit);
    longint unsigned busy;
    real             measured;

    if (first_fetch < 0 || last_response < longint'(first_fetch) || snapshot_count == 0) begin
      fail($sformatf("%s: no command fetch, write response or counters to measure from", label));
      return;
    end
    if (network_macs != model_macs)
      fail($sformatf("%s: the layers' CNT_MACS add up to %0d, the model's to %0d", label, network_macs, model_macs));
    busy = last_response - longint'(first_fetch) + 1;
    measured = 100.0 * real'(network_macs) / (real'(MULTIPLIERS) * real'(busy));
    $display("UTILIZATION %s sustained %.1f%% %s (%0d effectual MACs of the layers over 576 x %0d cycles from the first command fetch to the last write response)",
             label, measured, (target == 0) ? "with no target" : $sformatf("target %0d%%", target), network_macs, busy);
    $display("UTILIZATION %s frame %0d cycles %s, of which %0d in the layers' CNT_CYCLES", label, busy,
             (frame_limit == 0) ? "with no limit" : $sformatf("limit %0d", frame_limit), network_layer_cycles);
    if (target == 0) $display("UTILIZATION %s timing only, no target at this frame size", label);
    else if (measured < real'(target)) $display("UTILIZATION %s misses the %0d%% target", label, target);
    if (frame_limit != 0 && busy > frame_limit)
      $display("UTILIZATION %s frame time misses the %0d-cycle limit", label, frame_limit);
  endtask

  task automatic utilization(string label, longint unsigned model_macs, int unsigned target);
    longint unsigned values[10];
    longint unsigned busy;
    real             measured;
    real             modelled;
    real             counted;

    if (first_fetch < 0 || last_response < longint'(first_fetch)) begin
      fail($sformatf("%s: no command fetch or write response to measure from", label));
      return;
    end
    busy     = last_response - longint'(first_fetch) + 1;
    read_counters(values);
    measured = 100.0 * real'(values[3] << 32 | values[2]) / (real'(MULTIPLIERS) * real'(busy));
    modelled = 100.0 * real'(model_macs) / (real'(MULTIPLIERS) * real'(busy));
    counted = (values[0] == 0) ? 0.0 :
              100.0 * real'(values[3] << 32 | values[2]) / (real'(MULTIPLIERS) * real'(values[0]));
    $display("UTILIZATION %s %.1f%% target %0d%% (CNT_MACS %0d over 576 x %0d cycles from the first command fetch to the last write response)",
             label, measured, target, values[3] << 32 | values[2], busy);
    $display("UTILIZATION %s from the model's %0d effectual MACs %.1f%%, from CNT_MACS over CNT_CYCLES %.1f%%",
             label, model_macs, modelled, counted);
    stall_line(label, values);
    if (measured < real'(target))
      $display("UTILIZATION %s misses the %0d%% target", label, target);
  endtask

  // DEPTHWISE TIMELINE
  // Printout only. Internal signals are read here to show where a layer's cycles go, and never
  // for a check. Loads are input tiles, units are the dispatcher's tile jobs (tile and slice).
  typedef struct {
    longint signed taken;        // event load taken by the DMA
    longint signed pointer;      // first pointer read accepted after that
    longint signed first_beat;   // first and last event packet beat
    longint signed last_beat;
    longint signed done;
    longint signed idle_before;  // read channel cycles without a beat since the previous load's last beat
  } load_time_t;

  typedef struct {
    longint signed taken;        // tile job taken by the dispatcher
    longint signed first_issue;
    longint signed last_issue;
    longint signed hazard;       // cycles in which a stream of the unit waited for a fired half
    longint signed starved;      // cycles in which a stream of the unit waited for loaded words
    longint signed fire_start;
    longint signed fire_end;
  } unit_time_t;

  load_time_t      load_times[$];
  unit_time_t      unit_times[$];
  int unsigned     loads_done;
  int unsigned     fires_started;
  int unsigned     fires_ended;
  longint signed   weight_taken[$];
  longint signed   weight_done[$];
  longint unsigned read_idle;    // read channel cycles without a beat since the last event beat
  int unsigned     stream_unit[NUM_PE_P];

`ifndef CMB_GATE
  always @(posedge clk) begin
    bit hazard_seen[int];
    bit input_seen[int];
    int unit;

    hazard_seen.delete();
    input_seen.delete();

    if (rst_n !== 1'b1) begin
      load_times.delete();
      unit_times.delete();
      weight_taken.delete();
      weight_done.delete();
      loads_done    = 0;
      fires_started = 0;
      fires_ended   = 0;
      read_idle     = 0;
      foreach (stream_unit[p]) stream_unit[p] = 0;
    end else begin
      // DMA jobs
      if (u_dut.dma_ctl.job_valid && u_dut.dma_ctl.job_ready) begin
        if (u_dut.dma_ctl.job.kind == cmb_pkg::JOB_ELOAD)
          load_times.push_back('{longint'(cycle), -1, -1, -1, -1, -1});
        if (u_dut.dma_ctl.job.kind == cmb_pkg::JOB_WLOAD) weight_taken.push_back(longint'(cycle));
      end
      if (u_dut.dma_ctl.done_valid && u_dut.dma_ctl.done.kind == cmb_pkg::JOB_WLOAD)
        weight_done.push_back(longint'(cycle));

      // pointer reads and event beats
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd2)
        foreach (load_times[n])
          if (n >= loads_done && load_times[n].pointer < 0 && load_times[n].first_beat < 0) begin
            load_times[n].pointer = longint'(cycle);
            break;
          end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 4'd3 && loads_done < load_times.size()) begin
        if (load_times[loads_done].first_beat < 0) begin
          load_times[loads_done].first_beat  = longint'(cycle);
          load_times[loads_done].idle_before = longint'(read_idle);
        end
        load_times[loads_done].last_beat = longint'(cycle);
        read_idle = 0;
      end else if (!(m_axi_rvalid && m_axi_rready)) begin
        read_idle++;
      end
      if (u_dut.dma_ctl.done_valid && u_dut.dma_ctl.done.kind == cmb_pkg::JOB_ELOAD
          && loads_done < load_times.size()) begin
        load_times[loads_done].done = longint'(cycle);
        loads_done++;
      end

      // dispatch
      if (u_dut.tile.job_valid && u_dut.tile.job_ready)
        unit_times.push_back('{longint'(cycle), -1, -1, 0, 0, -1, -1});
      for (int p = 0; p < NUM_PE_P; p++) begin
        unit = int'(stream_unit[p]);
        if (unit < unit_times.size()) begin
          if (u_dut.u_dispatch.u_dw.event_issued[p]) begin
            if (unit_times[unit].first_issue < 0) unit_times[unit].first_issue = longint'(cycle);
            unit_times[unit].last_issue = longint'(cycle);
          end
          if (u_dut.u_dispatch.u_dw.stream_hazard[p]) hazard_seen[unit] = 1'b1;
          if (u_dut.u_dispatch.u_dw.stream_input[p]) input_seen[unit] = 1'b1;
        end
        if (u_dut.u_dispatch.u_dw.token_issued[p]) stream_unit[p]++;
      end
      foreach (hazard_seen[u]) unit_times[u].hazard++;
      foreach (input_seen[u]) unit_times[u].starved++;

      // fire
      if (u_dut.fire_job.job_valid && u_dut.fire_job.job_ready && fires_started < unit_times.size()) begin
        unit_times[fires_started].fire_start = longint'(cycle);
        fires_started++;
      end
      if (u_dut.fire_job.done && fires_ended < unit_times.size()) begin
        unit_times[fires_ended].fire_end = longint'(cycle);
        fires_ended++;
      end
    end
  end
`endif

  // Cycles count from the layer's first command fetch, and a step that did not happen prints -1.
  function automatic longint signed since_start(longint signed when);
    return (when < 0 || first_fetch < 0) ? -1 : when - first_fetch;
  endfunction

  task automatic timeline(string label);
    foreach (weight_taken[i])
      $display("TIMELINE %s weights %0d: taken %0d done %0d", label, i, since_start(weight_taken[i]),
               since_start(i < weight_done.size() ? weight_done[i] : -1));
    foreach (load_times[n])
      $display("TIMELINE %s load %0d: taken %0d pointer %0d beats %0d to %0d done %0d, read idle before %0d",
               label, n, since_start(load_times[n].taken), since_start(load_times[n].pointer),
               since_start(load_times[n].first_beat), since_start(load_times[n].last_beat),
               since_start(load_times[n].done), load_times[n].idle_before);
    foreach (unit_times[n])
      $display("TIMELINE %s unit %0d: taken %0d issue %0d to %0d hazard wait %0d input wait %0d fire %0d to %0d",
               label, n, since_start(unit_times[n].taken), since_start(unit_times[n].first_issue),
               since_start(unit_times[n].last_issue), unit_times[n].hazard, unit_times[n].starved,
               since_start(unit_times[n].fire_start), since_start(unit_times[n].fire_end));
  endtask

  // CARRY RELEASE WINDOW
  // Stimulus timing only. The window of unit k is open while its fire runs and unit k + 1 issues. It is read
  // from the same internal signals as the timeline and never decides a result of the block. A case that
  // gives unit k + 1 events in carry rows alone makes every such issue an update of the half under fire.
  typedef struct {
    longint unsigned addr;
    bit              is_write;
    longint unsigned cycle;
  } error_burst_t;

  error_burst_t  error_bursts[$];   // bursts that the memory model answers with an injected error
  int unsigned   release_unit;
  longint signed release_open;

  // The memory model takes the same decision for the same burst in this cycle.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      error_bursts.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready
          && u_mem.region_resp(m_axi_araddr, m_axi_arlen, m_axi_arsize, 1'b0) != 2'b00)
        error_bursts.push_back('{64'(m_axi_araddr), 1'b0, cycle});
      if (m_axi_awvalid && m_axi_awready
          && u_mem.region_resp(m_axi_awaddr, m_axi_awlen, m_axi_awsize, 1'b1) != 2'b00)
        error_bursts.push_back('{64'(m_axi_awaddr), 1'b1, cycle});
    end
  end

  function automatic bit release_window(int unsigned unit);
    return unit + 1 < unit_times.size() && unit_times[unit].fire_start >= 0 && unit_times[unit].fire_end < 0
           && unit_times[unit + 1].last_issue >= unit_times[unit].fire_start;
  endfunction

  function automatic bit fire_over(int unsigned unit);
    return unit < unit_times.size() && unit_times[unit].fire_end >= 0;
  endfunction

  task automatic wait_release(int unsigned unit, longint unsigned limit);
    longint unsigned start = cycle;
`ifdef CMB_GATE
    fail("wait_release: a netlist has no dispatcher or fire signals to time the stimulus by");
    finish_case();
`else
    while (!release_window(unit)) begin
      @(posedge clk);
      if (cycle - start > limit || fire_over(unit)) begin
        fail($sformatf("the fire of unit %0d never ran while unit %0d issued", unit, unit + 1));
        finish_case();
      end
    end
    release_unit = unit;
    release_open = longint'(cycle);
    $display("%t RELEASE window of unit %0d open at cycle %0d (%0d in the timeline): fire from cycle %0d, %s %0d",
             $time, unit, cycle, since_start(release_open), unit_times[unit].fire_start,
             $sformatf("unit %0d issuing from cycle", unit + 1), unit_times[unit + 1].first_issue);
`endif
  endtask

  // Stimulus timing only, as for the release window: returns once the dispatcher has taken count tile jobs
  // since the last reset.
  task automatic wait_job(int unsigned count, longint unsigned limit);
    longint unsigned start = cycle;
`ifdef CMB_GATE
    fail("wait_job: a netlist has no tile job signals to time the stimulus by");
    finish_case();
`else
    while (unit_times.size() < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("the dispatcher took no tile job %0d within %0d cycles", count, limit));
        finish_case();
      end
    end
    $display("%t tile job %0d taken at cycle %0d", $time, count, unit_times[count - 1].taken);
`endif
  endtask

  // An abort lands with the CTRL write just made, an error with the first burst after the window opened
  // that the memory model answers with an injected error.
  task automatic release_check(string label, string kind);
    longint signed at = -1;
    longint signed fire_end;
    string         what = kind;
    if (release_open < 0) begin
      fail($sformatf("%s: no release window was waited for", label));
      return;
    end
    if (kind == "abort") begin
      at = longint'(cycle);
    end else begin
      foreach (error_bursts[i])
        if (longint'(error_bursts[i].cycle) >= release_open) begin
          at   = longint'(error_bursts[i].cycle);
          what = $sformatf("%s error of the burst at %h", error_bursts[i].is_write ? "write" : "read",
                           error_bursts[i].addr);
          break;
        end
    end
    fire_end = unit_times[release_unit].fire_end;
    if (at < 0)
      fail($sformatf("%s: no burst met the injected error after the window opened", label));
    else if (fire_end >= 0 && at > fire_end)
      fail($sformatf("%s: the %s at cycle %0d came after the fire of unit %0d ended at cycle %0d", label, what, at,
                     release_unit, fire_end));
    else
      $display("%t RELEASE %s: %s at cycle %0d (%0d in the timeline), %0d cycles after the window opened, %s",
               $time, label, what, at, since_start(at), at - release_open,
               fire_end < 0 ? $sformatf("fire of unit %0d not ended", release_unit)
                            : $sformatf("fire of unit %0d ended at cycle %0d", release_unit, fire_end));
    timeline(label);
  endtask

  // DEPTHWISE CYCLE BOUND
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned events;
  } tile_span_t;

  tile_span_t tile_spans[$];

  // A tile's cycles run from the previous tile's last write response into its
  // storage tiles to its own. The first tile also carries the start-up, so it
  // is reported apart from the worst tile.
  task automatic cycle_bound(string label, longint unsigned bound, longint unsigned events, bit judged);
    longint unsigned values[10];
    longint unsigned previous;
    longint unsigned done;
    longint unsigned spent;
    real             allowed;
    real             worst_ratio = -1.0;
    int              worst_tile = -1;
    longint unsigned worst_spent = 0;
    real             worst_allowed = 0.0;
    longint unsigned worst_events = 0;
    longint unsigned later_spent = 0;
    real             later_allowed = 0.0;
    longint unsigned later = 0;
    longint unsigned first_spent = 0;

    read_counters(values);
    timeline(label);
    previous = (first_fetch < 0) ? 0 : 64'(first_fetch);
    foreach (tile_spans[t]) begin
      done = 0;
      foreach (responses[i])
        if (responses[i].addr >= tile_spans[t].low && responses[i].addr < tile_spans[t].high
            && responses[i].cycle > done)
          done = responses[i].cycle;
      if (done == 0) continue;
      spent    = (done > previous) ? done - previous : 0;
      previous = (done > previous) ? done : previous;
      allowed  = 1.2 * real'(tile_spans[t].events) / 16.0 + 300.0;
      if (t == 0) first_spent = spent;
      if (t > 0) begin
        later_spent   += spent;
        later_allowed += allowed;
        later++;
      end
      if ((t > 0 || tile_spans.size() == 1) && real'(spent) / allowed > worst_ratio) begin
        worst_ratio   = real'(spent) / allowed;
        worst_tile    = t;
        worst_spent   = spent;
        worst_allowed = allowed;
        worst_events  = tile_spans[t].events;
      end
    end
    $display("UTILIZATION %s CNT_CYCLES %0d bound %0d (%0d tiles, %0d events with halo, 1.2 x events / 16 + 300 per tile)",
             label, values[0], bound, tile_spans.size(), events);
    if (worst_tile < 0)
      fail($sformatf("%s: no write response into any tile's storage tiles", label));
    else
      $display("UTILIZATION %s worst tile %0d: %0d cycles between output completions, bound %.0f (%0d events)",
               label, worst_tile, worst_spent, worst_allowed, worst_events);
    $display("UTILIZATION %s first tile with the start-up: %0d cycles", label, first_spent);
    if (later != 0)
      $display("UTILIZATION %s tiles after the first: %0d cycles each against a bound of %.0f, on average", label,
               later_spent / later, later_allowed / real'(later));
    if (!judged) $display("UTILIZATION %s timing only, the sum is not a target here", label);
    else if (values[0] > bound) $display("UTILIZATION %s misses the bound", label);
    tile_spans.delete();
  endtask

  // READ ORDER
  function automatic bit first_read(window_t span, output longint unsigned at);
    at = 0;
    foreach (read_log[i]) begin
      if (read_log[i].addr < span.high && read_log[i].addr + read_log[i].bytes > span.low) begin
        at = read_log[i].cycle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit last_read(window_t span, output longint unsigned at);
    bit found = 1'b0;
    at = 0;
    foreach (read_log[i]) begin
      if (read_log[i].addr < span.high && read_log[i].addr + read_log[i].bytes > span.low) begin
        at    = read_log[i].cycle;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic bit last_write_response(window_t targets[2], output longint unsigned at);
    bit found = 1'b0;
    at = 0;
    foreach (responses[i]) begin
      foreach (targets[j]) begin
        if (responses[i].addr >= targets[j].low && responses[i].addr < targets[j].high && responses[i].cycle >= at)
        begin
          at    = responses[i].cycle;
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // The span is read ahead when its first read burst is accepted before the last write response of the layer
  // whose output lies in the targets, so before that layer completes. Whole asks the same of its last read burst.
  // Again asks for a further read of the span after that response.
  task automatic read_order(string label, string mode, window_t span, window_t targets[2]);
    longint unsigned read_at;
    longint unsigned write_at;
    longint unsigned last_at;

    if (!last_write_response(targets, write_at)) begin
      fail($sformatf("%s: no write response into %h to %h or %h to %h", label, targets[0].low, targets[0].high,
                     targets[1].low, targets[1].high));
      return;
    end
    if (!first_read(span, read_at)) begin
      fail($sformatf("%s: no read of %h to %h", label, span.low, span.high));
      return;
    end

    case (mode)
      "before": begin
        if (read_at < write_at) begin
          $display("PREFETCH %s: first read of %h to %h at cycle %0d, %0d cycles before the last write response at %0d",
                   label, span.low, span.high, read_at, write_at - read_at, write_at);
        end else begin
          $display("PREFETCH %s missing: first read of %h to %h at cycle %0d, last write response at %0d", label,
                   span.low, span.high, read_at, write_at);
          fail($sformatf("%s: %h to %h is not read ahead", label, span.low, span.high));
        end
      end
      "whole": begin
        void'(last_read(span, last_at));
        if (last_at < write_at) begin
          $display("PREFETCH %s: %h to %h read from cycle %0d to %0d, %0d cycles before the last write response at %0d",
                   label, span.low, span.high, read_at, last_at, write_at - last_at, write_at);
        end else begin
          $display("PREFETCH %s missing: last read of %h to %h at cycle %0d, last write response at %0d", label,
                   span.low, span.high, last_at, write_at);
          fail($sformatf("%s: %h to %h is not read ahead whole", label, span.low, span.high));
        end
      end
      "after": begin
        if (read_at > write_at)
          $display("ORDER %s: first read of %h to %h at cycle %0d, %0d cycles after the last write response at %0d",
                   label, span.low, span.high, read_at, read_at - write_at, write_at);
        else
          fail($sformatf("%s: %h to %h read at cycle %0d, before the last write response at %0d", label, span.low,
                         span.high, read_at, write_at));
      end
      "again": begin
        foreach (read_log[i]) begin
          if (read_log[i].addr < span.high && read_log[i].addr + read_log[i].bytes > span.low
              && read_log[i].cycle > write_at) begin
            $display("ORDER %s: %h to %h read again at cycle %0d, after the last write response at %0d", label,
                     span.low, span.high, read_log[i].cycle, write_at);
            return;
          end
        end
        fail($sformatf("%s: %h to %h not read again after the last write response at %0d", label, span.low,
                       span.high, write_at));
      end
      default: fail($sformatf("%s: read order %s is not before, whole, after or again", label, mode));
    endcase
  endtask

  task automatic wait_read(window_t span, longint unsigned limit);
    longint unsigned start = cycle;
    longint unsigned at;
    while (!first_read(span, at)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("no read of %h to %h after %0d cycles", span.low, span.high, limit));
        finish_case();
      end
    end
    $display("%t first read of %h to %h at cycle %0d", $time, span.low, span.high, at);
  endtask

  // ACTIVATION READS
  // Bytes read on the input pointer and packet IDs since the last mark, against the model's segment bytes.
  task automatic activation_reads(string label, longint unsigned bound, real target);
    longint unsigned pointer_bytes = u_mem.read_bytes[2];
    longint unsigned packet_bytes = u_mem.read_bytes[3];
    real             ratio;

    if (bound == 0) begin
      fail($sformatf("%s: the model names no input segment bytes", label));
      return;
    end
    ratio = real'(pointer_bytes + packet_bytes) / real'(bound);
    $display("ACT_READS bytes=%0d bound=%0d ratio=%.3f", pointer_bytes + packet_bytes, bound, ratio);
    $display("ACT_READS %s: %0d bytes of pointer entries and %0d of packets, target %.2f", label, pointer_bytes,
             packet_bytes, target);
    if (ratio > target) $display("ACT_READS %s misses the %.2f target", label, target);
  endtask

  task automatic counted_utilization(string label, longint unsigned model_macs, int unsigned target);
    longint unsigned values[10];
    longint unsigned macs;
    real             measured;

    read_counters(values);
    macs = values[3] << 32 | values[2];
    if (values[0] == 0) begin
      fail($sformatf("%s: CNT_CYCLES is zero", label));
      return;
    end
    measured = 100.0 * real'(macs) / (real'(MULTIPLIERS) * real'(values[0]));
    $display("UTILIZATION %s %.1f%% target %0d%% (CNT_MACS %0d over 576 x CNT_CYCLES %0d)", label, measured, target,
             macs, values[0]);
    $display("UTILIZATION %s from the model's %0d effectual MACs %.1f%%", label, model_macs,
             100.0 * real'(model_macs) / (real'(MULTIPLIERS) * real'(values[0])));
    stall_line(label, values);
    if (measured < real'(target)) $display("UTILIZATION %s misses the %0d%% target", label, target);
  endtask

  // INGEST RATE
  // A dense tile load spans its first to its last beat taken. Within it the block may hold RREADY low against an
  // offered dense beat for at most the limit. Cycles held before the first beat are reported apart.
  task automatic ingest_bound(string label, longint unsigned limit);
    longint unsigned beats;
    longint unsigned held;
    longint unsigned early;
    longint unsigned first;
    longint unsigned last;
    longint unsigned worst_held = 0;
    int              worst_tile = -1;

    if (ingest_windows.size() == 0) fail($sformatf("%s: no dense tile to measure", label));
    foreach (ingest_windows[t]) begin
      beats = 0;
      first = 0;
      last  = 0;
      foreach (dense_offers[i]) begin
        if (dense_offers[i].taken && dense_offers[i].addr >= ingest_windows[t].low
            && dense_offers[i].addr < ingest_windows[t].high) begin
          if (beats == 0) first = dense_offers[i].cycle;
          last = dense_offers[i].cycle;
          beats++;
        end
      end
      if (beats == 0) begin
        fail($sformatf("%s: no dense beat taken from %h to %h", label, ingest_windows[t].low,
                       ingest_windows[t].high));
        continue;
      end
      held  = 0;
      early = 0;
      foreach (dense_offers[i]) begin
        if (!dense_offers[i].taken && dense_offers[i].addr >= ingest_windows[t].low
            && dense_offers[i].addr < ingest_windows[t].high) begin
          if (dense_offers[i].cycle < first) early++;
          else if (dense_offers[i].cycle < last) held++;
        end
      end
      $display("RATE %s tile %0d: %0d beats in %0d cycles, RREADY held low %0d cycles within and %0d before the load",
               label, t, beats, last - first + 1, held, early);
      if (worst_tile < 0 || held > worst_held) begin
        worst_held = held;
        worst_tile = t;
      end
    end
    if (worst_tile >= 0) begin
      $display("RATE %s worst tile %0d: RREADY held low %0d cycles within its load, limit %0d", label, worst_tile,
               worst_held, limit);
      if (worst_held > limit) $display("RATE %s misses the limit", label);
    end
    ingest_windows.delete();
  endtask

  // MERGE RATE
  // Each stream's input events over the merge command's CNT_CYCLES.
  task automatic merge_rate(string label, longint unsigned events_a, longint unsigned events_b, real target);
    longint unsigned values[10];
    real             rate_a;
    real             rate_b;

    read_counters(values);
    if (values[0] == 0) begin
      fail($sformatf("%s: CNT_CYCLES is zero", label));
      return;
    end
    rate_a = real'(events_a) / real'(values[0]);
    rate_b = real'(events_b) / real'(values[0]);
    $display("RATE %s A %.3f B %.3f input events per cycle per stream, target %.1f (%0d and %0d events over CNT_CYCLES %0d)",
             label, rate_a, rate_b, target, events_a, events_b, values[0]);
    $display("RATE %s stalls of CNT_CYCLES %0d: input %0d output %0d", label, values[0], values[5], values[6]);
    if (rate_a < target || rate_b < target) $display("RATE %s misses the %.1f target", label, target);
  endtask

  // SCRIPT
  task automatic finish_case();
    if (u_mem.u_check.violations != 0) fail($sformatf("%0d AXI protocol violations", u_mem.u_check.violations));
    if (u_apb.violations != 0) fail($sformatf("%0d APB protocol violations", u_apb.violations));
    // Under Verilator the code after $finish still runs to the end of the time step, so the failure takes the
    // else branch.
    if (errors == 0) begin
      $display("PASS %s", case_name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", case_name, errors);
    end
  endtask

  task automatic run_script(string path);
    int              fd;
    int              number = 0;
    string           text;
    string           word;
    string           label;
    string           file;
    string           map;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    int unsigned     axi[9];
    window_t         outputs[2];
    window_t         span;
    longint unsigned values[10];
    longint unsigned index;
    longint signed   peak;
    int unsigned     streamed;
    int unsigned     is_layer;
    string           mode;
    real             ratio;
    logic [31:0]     data;
    bit              slverr;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", path);

    while ($fgets(text, fd) != 0) begin
      number++;
      if ($sscanf(text, "%s", word) != 1) continue;
      case (word)
        "name": void'($sscanf(text, "%s %s", word, case_name));

        "note": $write("%s", text);

        "watchdog": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          watchdog_limit = cycle + a;
        end

        "axi": begin
          if ($sscanf(text, "%s %d %d %d %d %d %d %d %d %d", word, axi[0], axi[1], axi[2], axi[3], axi[4],
                      axi[5], axi[6], axi[7], axi[8]) != 10)
            fail($sformatf("line %0d: %s", number, text));
          u_mem.set_latency(axi[0], axi[1]);
          u_mem.set_write_latency(axi[2], axi[3]);
          u_mem.set_backpressure(axi[4], axi[5], axi[6]);
          u_mem.set_rvalid_gap(axi[7]);
          u_mem.set_bvalid_gap(axi[8]);
        end

        "load": begin
          void'($sscanf(text, "%s %s", word, file));
          u_mem.load_hex({case_dir, "/", file});
        end

        "window": begin
          if ($sscanf(text, "%s %h %h", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          windows.push_back('{a, b});
        end

        "read_window": begin
          if ($sscanf(text, "%s %h %h", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          read_windows.push_back('{a, b});
        end

        "inject": begin
          if ($sscanf(text, "%s %h %h %d %d", word, a, b, c, d) != 5) fail($sformatf("line %0d: %s", number, text));
          if (d != 2 && d != 3) fail($sformatf("line %0d: response %0d is not SLVERR or DECERR", number, d));
          u_mem.inject_error(a, b, c != 0, 2'(d));
        end

        "clear_inject": u_mem.clear_errors();

        "fill": begin
          if ($sscanf(text, "%s %h %h %h", word, a, b, c) != 4) fail($sformatf("line %0d: %s", number, text));
          for (longint unsigned offset = 0; offset < b; offset += 16) u_mem.write_line(a + offset, {16{8'(c)}});
        end

        "write": begin
          if ($sscanf(text, "%s %h %h", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          reg_write(12'(a), 32'(b));
        end

        "expect": begin
          if ($sscanf(text, "%s %h %h %h %s", word, a, b, c, label) != 5) fail($sformatf("line %0d: %s", number, text));
          reg_read(12'(a), data);
          if ((64'(data) & c) != b) fail($sformatf("%s: expected %h under mask %h, seen %h", label, b, c, data));
          else $display("%t %s: %h", $time, label, data);
        end

        "expect_range": begin
          if ($sscanf(text, "%s %h %h %h %s", word, a, b, c, label) != 5) fail($sformatf("line %0d: %s", number, text));
          reg_read(12'(a), data);
          if (64'(data) < b || 64'(data) > c || data[3:0] != 4'h0)
            fail($sformatf("%s: expected a 16-byte aligned value from %h to %h, seen %h", label, b, c, data));
          else $display("%t %s: %h", $time, label, data);
        end

        // irq comes from a flop, so it shows a register change at the second edge after the access.
        "expect_irq": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          repeat (2) @(negedge clk);
          if (irq !== a[0]) fail($sformatf("irq is %b, expected %0d", irq, a));
        end

        "irq_write": begin
          if ($sscanf(text, "%s %h %h %d %d", word, a, b, c, d) != 5) fail($sformatf("line %0d: %s", number, text));
          irq_write(12'(a), 32'(b), c[0], d[0]);
        end

        "wait_irq": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          wait_irq(a);
          $display("%t irq after cycle %0d", $time, cycle);
        end

        "wait_idle": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          wait_idle(a);
        end

        "axi_idle": begin
          if (u_mem.reads_outstanding() != 0 || u_mem.writes_outstanding() != 0)
            fail($sformatf("%0d reads and %0d writes still outstanding", u_mem.reads_outstanding(),
                           u_mem.writes_outstanding()));
        end

        "irq_writes_idle": begin
          if (irq_writes_open != 0) fail($sformatf("irq rose with %0d writes outstanding", irq_writes_open));
        end

        "mark": begin
          u_mem.clear_counters();
          first_fetch   = -1;
          last_response = 0;
        end

        "no_data_traffic": begin
          for (int id = 1; id < 16; id++)
            if (u_mem.read_bytes[id] != 0) fail($sformatf("%0d bytes read on ID %0d", u_mem.read_bytes[id], id));
          if (u_mem.write_beats != 0) fail($sformatf("%0d bytes written", u_mem.write_beats * 16));
        end

        "wait_traffic": begin
          if ($sscanf(text, "%s %d %d %d", word, a, b, c) != 4) fail($sformatf("line %0d: %s", number, text));
          wait_traffic(32'(a), 32'(b), c);
          $display("%t %0d reads and %0d writes outstanding", $time, u_mem.reads_outstanding(),
                   u_mem.writes_outstanding());
        end

        "wait_quiet": begin
          if ($sscanf(text, "%s %d %d", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          wait_quiet(32'(a), b);
          $display("%t %0d cycles without AXI traffic", $time, a);
        end

        "wait_cycles": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          repeat (32'(a)) @(posedge clk);
        end

        "reset": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          reset_block(32'(a));
        end

        "read_after_reset": begin
          if ($sscanf(text, "%s %h %h %s", word, a, b, label) != 4) fail($sformatf("line %0d: %s", number, text));
          read_after_reset(12'(a), 32'(b), label);
        end

        "fetch_after_reset": begin
          if ($sscanf(text, "%s %h %s", word, a, label) != 3) fail($sformatf("line %0d: %s", number, text));
          fetch_after_reset(a, label);
        end

        "write_strb": begin
          if ($sscanf(text, "%s %h %h %h", word, a, b, c) != 4) fail($sformatf("line %0d: %s", number, text));
          u_apb.apb_write(12'(a), 32'(b), slverr, 4'(c));
          if (slverr) fail($sformatf("write of %h to %h with strobes %h answered with PSLVERR", b, a, c));
        end

        "expect_slverr": begin
          if ($sscanf(text, "%s %h %d", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          if (b != 0) begin
            u_apb.apb_write(12'(a), 32'hffff_ffff, slverr);
            if (!slverr) fail($sformatf("write to %h is not answered with PSLVERR", a));
          end else begin
            u_apb.apb_read(12'(a), data, slverr);
            if (!slverr || data !== 32'h0)
              fail($sformatf("read of %h: PSLVERR %b and data %h, expected an error and zero", a, slverr, data));
          end
          if (slverr) $display("%t access to %h answered with PSLVERR", $time, a);
        end

        "compare": begin
          if ($sscanf(text, "%s %s %h %h %s %s", word, label, a, b, file, map) != 6)
            fail($sformatf("line %0d: %s", number, text));
          compare(label, a, b, file, map);
        end

        "counters": begin
          if ($sscanf(text, "%s %s %d %d %d %h %h %h %h %h %d", word, label, a, b, c, d, outputs[0].low,
                      outputs[0].high, outputs[1].low, outputs[1].high, streamed) != 11)
            fail($sformatf("line %0d: %s", number, text));
          read_counters(values);
          check_counters(label, values, a, b, c, d, outputs, streamed != 0);
        end

        "collect_counters": begin
          if ($sscanf(text, "%s %d", word, a) != 2) fail($sformatf("line %0d: %s", number, text));
          collect_counters(32'(a));
        end

        "counters_at": begin
          if ($sscanf(text, "%s %s %d %d %d %d %h %h %h %h %h %d %d %d", word, label, index, a, b, c, d,
                      outputs[0].low, outputs[0].high, outputs[1].low, outputs[1].high, streamed, peak, is_layer) != 14)
            fail($sformatf("line %0d: %s", number, text));
          else if (index >= 64'(snapshot_count)) fail($sformatf("%s: no counters were read back for command %0d", label, index));
          else begin
            for (int i = 0; i < 10; i++) values[i] = snapshots[10*index+i];
            check_counters(label, values, a, b, c, d, outputs, streamed != 0);
            network_line(label, values, peak, is_layer != 0);
          end
        end

        "network": begin
          if ($sscanf(text, "%s %s %d %d %d", word, label, a, b, c) != 5) fail($sformatf("line %0d: %s", number, text));
          network_figures(label, a, 32'(b), c);
        end

        "utilization": begin
          if ($sscanf(text, "%s %s %d %d", word, label, a, b) != 4) fail($sformatf("line %0d: %s", number, text));
          utilization(label, a, 32'(b));
        end

        "wait_release": begin
          if ($sscanf(text, "%s %d %d", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          wait_release(32'(a), b);
        end

        "wait_job": begin
          if ($sscanf(text, "%s %d %d", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          wait_job(32'(a), b);
        end

        "release_check": begin
          if ($sscanf(text, "%s %s %s", word, label, mode) != 3) fail($sformatf("line %0d: %s", number, text));
          release_check(label, mode);
        end

        "dw_tile": begin
          if ($sscanf(text, "%s %d %h %h %d", word, a, b, c, d) != 5) fail($sformatf("line %0d: %s", number, text));
          tile_spans.push_back('{b, c, d});
        end

        "dw_bound": begin
          if ($sscanf(text, "%s %s %d %d", word, label, a, b) != 4) fail($sformatf("line %0d: %s", number, text));
          cycle_bound(label, a, b, 1'b1);
        end

        "dw_timing": begin
          if ($sscanf(text, "%s %s %d %d", word, label, a, b) != 4) fail($sformatf("line %0d: %s", number, text));
          cycle_bound(label, a, b, 1'b0);
        end

        "read_order": begin
          if ($sscanf(text, "%s %s %s %h %h %h %h %h %h", word, label, mode, span.low, span.high, outputs[0].low,
                      outputs[0].high, outputs[1].low, outputs[1].high) != 9)
            fail($sformatf("line %0d: %s", number, text));
          read_order(label, mode, span, outputs);
        end

        "no_reads": begin
          if ($sscanf(text, "%s %s %h %h", word, label, span.low, span.high) != 4)
            fail($sformatf("line %0d: %s", number, text));
          if (first_read(span, a)) fail($sformatf("%s: %h to %h read at cycle %0d", label, span.low, span.high, a));
          else $display("%t %s: no read of %h to %h", $time, label, span.low, span.high);
        end

        "wait_read": begin
          if ($sscanf(text, "%s %h %h %d", word, span.low, span.high, a) != 4)
            fail($sformatf("line %0d: %s", number, text));
          wait_read(span, a);
        end

        "act_reads": begin
          if ($sscanf(text, "%s %s %d %f", word, label, a, ratio) != 4) fail($sformatf("line %0d: %s", number, text));
          activation_reads(label, a, ratio);
        end

        "counted_utilization": begin
          if ($sscanf(text, "%s %s %d %d", word, label, a, b) != 4) fail($sformatf("line %0d: %s", number, text));
          counted_utilization(label, a, 32'(b));
        end

        "ingest_tile": begin
          if ($sscanf(text, "%s %h %h", word, a, b) != 3) fail($sformatf("line %0d: %s", number, text));
          ingest_windows.push_back('{a, b});
        end

        "ingest_bound": begin
          if ($sscanf(text, "%s %s %d", word, label, a) != 3) fail($sformatf("line %0d: %s", number, text));
          ingest_bound(label, a);
        end

        "merge_rate": begin
          if ($sscanf(text, "%s %s %d %d %f", word, label, a, b, ratio) != 5)
            fail($sformatf("line %0d: %s", number, text));
          merge_rate(label, a, b, ratio);
        end

        "end": begin
          $fclose(fd);
          return;
        end

        default: fail($sformatf("line %0d: unknown directive %s", number, word));
      endcase
    end
    $fclose(fd);
    fail("the script has no end line");
  endtask

  // MAIN
  initial begin
    rst_n           = 1'b0;
    case_name       = "unnamed";
    errors          = 0;
    cycle           = 0;
    watchdog_limit  = 2000000;
    w_beat          = 0;
    reads_open      = 0;
    writes_open     = 0;
    first_fetch     = -1;
    last_response   = 0;
    irq_writes_open = 0;
    irq_seen        = 1'b0;
    fetch_since     = -1;
    release_open    = -1;
    reset_sampled   = 1'b0;
    reset_end       = -1;
    last_setup      = -1;
    first_request   = -1;
    if (!$value$plusargs("CASE=%s", case_dir)) $fatal(1, "FAIL: no +CASE=directory");
    u_apb.set_timeout(64);
    reset_block(10);
    run_script({case_dir, "/case.txt"});
    finish_case();
  end

endmodule
