module tb_bfm_selftest;

  localparam int              ID_WIDTH        = 4;
  localparam int              NUM_IDS         = 1 << ID_WIDTH;
  localparam int              MAX_READS       = 32;
  localparam int              MAX_WRITES      = 32;
  localparam longint unsigned WINDOW_BASE     = 64'h80_0000_3000;
  localparam int unsigned     WINDOW_LINES    = 1024;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam logic [1:0]      INCR            = 2'b01;
  localparam logic [1:0]      WRAP            = 2'b10;
  localparam logic [1:0]      OKAY            = 2'b00;
  localparam logic [1:0]      SLVERR          = 2'b10;
  localparam logic [1:0]      DECERR          = 2'b11;
  localparam logic [31:0]     APB_ID          = 32'h434d_4231;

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

  cmb_axi_mem #(
    .ID_WIDTH   (ID_WIDTH),
    .MAX_READS  (MAX_READS),
    .MAX_WRITES (MAX_WRITES)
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

  cmb_apb_bfm u_apb (.*);

  // RESULTS
  int unsigned errors;
  logic [31:0] apb_unused;
  logic [39:0] fault_addr;
  logic [127:0] fault_data;
  bit          four_state;
  logic        x_probe;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A two-state simulator reads X as 0, and the X checks are skipped there.
  initial begin
    x_probe    = 1'bx;
    four_state = $isunknown(x_probe);
  end

  // WATCHDOG
  longint unsigned cycle;
  int unsigned     since_reset;      // clock edges sampled out of reset

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    since_reset <= (rst_n === 1'b1) ? since_reset + 1 : 0;
  end

  initial cycle = 0;

  // SCRIPTED AXI MANAGER
  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [39:0]         addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } request_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [63:0]         addr;
    logic [31:0]         len;
    logic [31:0]         size;
    logic [1:0]          resp;         // expected
    logic                check;
    logic [31:0]         beat;
    logic [63:0]         first_cycle;  // first R beat taken
  } open_t;

  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [63:0]         cycle;
  } accept_t;

  typedef struct packed {
    logic [63:0] low;
    logic [63:0] high;
    logic        is_write;
    logic [1:0]  resp;
  } region_t;

  request_t ar_queue[$];
  request_t aw_queue[$];
  beat_t    w_queue[$];
  open_t    open_reads[$];
  open_t    open_writes[$];
  region_t  regions[$];
  accept_t  ar_accepts[$];

  // Manager randomness
  int unsigned valid_gap_percent    = 20;
  int unsigned rready_stall_percent = 20;
  int unsigned bready_stall_percent = 20;

  bit          monitor_checks = 1'b1;   // off while faults are provoked on purpose
  bit          stop_traffic;
  int unsigned reset_count;

  // Reference memory and line locks
  logic [7:0]  ref_bytes    [longint unsigned];
  int unsigned line_readers [longint unsigned];
  int unsigned line_writers [longint unsigned];
  bit          line_unknown [longint unsigned];

  // Observations
  longint unsigned read_bursts_done;
  longint unsigned write_bursts_done;
  longint unsigned read_beats_seen;
  longint unsigned write_beats_sent;
  int unsigned     error_read_beats;
  int unsigned     error_writes;
  int unsigned     interleaved_beats;
  int unsigned     reordered_bursts;
  longint unsigned read_bytes_seen  [NUM_IDS];
  longint unsigned write_bytes_sent [NUM_IDS];
  int unsigned     reads_in_flight;
  int unsigned     writes_in_flight;
  int unsigned     max_reads_in_flight;
  int unsigned     max_writes_in_flight;
  int unsigned     read_latency_min;
  int unsigned     read_latency_max;
  int unsigned     last_read_span;         // cycles from first to last beat
  int unsigned     last_write_latency;     // cycles from the later of AW and WLAST to B
  longint unsigned write_event_cycle;
  int unsigned     ar_stalls;
  int unsigned     aw_stalls;
  int unsigned     w_stalls;
  int              first_arvalid_edge;

  function automatic void clear_observations();
    read_bursts_done     = 0;
    write_bursts_done    = 0;
    read_beats_seen      = 0;
    write_beats_sent     = 0;
    error_read_beats     = 0;
    error_writes         = 0;
    interleaved_beats    = 0;
    reordered_bursts     = 0;
    max_reads_in_flight  = 0;
    max_writes_in_flight = 0;
    read_latency_min     = '1;
    read_latency_max     = 0;
    ar_stalls            = 0;
    aw_stalls            = 0;
    w_stalls             = 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      read_bytes_seen[i]  = 0;
      write_bytes_sent[i] = 0;
    end
  endfunction

  // BURST GEOMETRY
  function automatic longint unsigned first_byte_of(longint unsigned addr, int unsigned size, int unsigned beat);
    longint unsigned bytes   = 64'd1 << size;
    longint unsigned aligned = addr - (addr % bytes);
    return (beat == 0) ? addr : aligned + beat * bytes;
  endfunction

  function automatic logic [15:0] lanes_of(longint unsigned addr, int unsigned size, int unsigned beat);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned start = first_byte_of(addr, size, beat);
    longint unsigned stop  = start - (start % bytes) + bytes - 1;
    logic [15:0]     lanes = '0;
    for (longint unsigned byte_addr = start; byte_addr <= stop; byte_addr++) lanes[4'(byte_addr % 16)] = 1'b1;
    return lanes;
  endfunction

  function automatic longint unsigned last_byte_of(longint unsigned addr, int unsigned len, int unsigned size);
    return first_byte_of(addr, size, len) - (first_byte_of(addr, size, len) % (64'd1 << size)) +
           (64'd1 << size) - 1;
  endfunction

  function automatic longint unsigned burst_bytes(longint unsigned addr, int unsigned len, int unsigned size);
    return (64'(len) + 1) * (64'd1 << size) - (addr % (64'd1 << size));
  endfunction

  function automatic bit crosses_page(longint unsigned addr, int unsigned len, int unsigned size);
    return (addr / 4096) != (last_byte_of(addr, len, size) / 4096);
  endfunction

  function automatic logic [1:0] expected_resp(longint unsigned addr, int unsigned len, int unsigned size,
                                               bit is_write);
    longint unsigned last = last_byte_of(addr, len, size);
    foreach (regions[i])
      if (regions[i].is_write == is_write && addr <= regions[i].high && last >= regions[i].low)
        return regions[i].resp;
    return OKAY;
  endfunction

  function automatic void inject(longint unsigned low, longint unsigned high, bit is_write, logic [1:0] resp);
    regions.push_back('{low, high, is_write, resp});
    u_mem.inject_error(low, high, is_write, resp);
  endfunction

  function automatic void clear_injected();
    regions.delete();
    u_mem.clear_errors();
  endfunction

  // REFERENCE MEMORY
  function automatic logic [7:0] ref_byte(longint unsigned addr);
    return ref_bytes.exists(addr) ? ref_bytes[addr] : 8'h00;
  endfunction

  function automatic void ref_line(longint unsigned addr, logic [127:0] data);
    for (int i = 0; i < 16; i++) ref_bytes[addr + 64'(i)] = data[8*i +: 8];
  endfunction

  function automatic void lock_lines(longint unsigned addr, int unsigned len, int unsigned size, bit is_write,
                                     bit take);
    for (longint unsigned line = addr / 16; line <= last_byte_of(addr, len, size) / 16; line++) begin
      if (is_write) begin
        if (!line_writers.exists(line)) line_writers[line] = 0;
        line_writers[line] = take ? line_writers[line] + 1 : line_writers[line] - 1;
      end else begin
        if (!line_readers.exists(line)) line_readers[line] = 0;
        line_readers[line] = take ? line_readers[line] + 1 : line_readers[line] - 1;
      end
    end
  endfunction

  function automatic bit lines_free(longint unsigned addr, int unsigned len, int unsigned size, bit is_write);
    for (longint unsigned line = addr / 16; line <= last_byte_of(addr, len, size) / 16; line++) begin
      if (line_unknown.exists(line)) return 1'b0;
      if (line_writers.exists(line) && line_writers[line] != 0) return 1'b0;
      if (is_write && line_readers.exists(line) && line_readers[line] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ISSUE
  function automatic void issue_read(logic [ID_WIDTH-1:0] id, longint unsigned addr, int unsigned len,
                                     int unsigned size = 4, logic [1:0] burst = INCR, bit check = 1'b1);
    open_t entry;
    entry.id          = id;
    entry.addr        = addr;
    entry.len         = len;
    entry.size        = size;
    entry.resp        = expected_resp(addr, len, size, 1'b0);
    entry.check       = check;
    entry.beat        = '0;
    entry.first_cycle = '0;
    lock_lines(addr, len, size, 1'b0, 1'b1);
    open_reads.push_back(entry);
    ar_queue.push_back('{id, addr[39:0], len[7:0], size[2:0], burst});
  endfunction

  // With w_first set, every W beat is accepted before the AW is presented.
  task automatic issue_write(logic [ID_WIDTH-1:0] id, longint unsigned addr, int unsigned len,
                             int unsigned size = 4, bit w_first = 1'b0, bit partial = 1'b0,
                             logic [1:0] burst = INCR, int bad_last = -1);
    open_t       entry;
    beat_t       beats[$];
    int unsigned epoch = reset_count;

    entry.id          = id;
    entry.addr        = addr;
    entry.len         = len;
    entry.size        = size;
    entry.resp        = expected_resp(addr, len, size, 1'b1);
    entry.check       = 1'b1;
    entry.beat        = '0;
    entry.first_cycle = '0;

    for (int unsigned beat = 0; beat <= len; beat++) begin
      logic [127:0]    data  = {$urandom, $urandom, $urandom, $urandom};
      logic [15:0]     lanes = lanes_of(addr, size, beat);
      logic [15:0]     strb  = partial ? lanes & 16'($urandom) : lanes;
      longint unsigned line  = first_byte_of(addr, size, beat) & ~64'hf;
      bit              last  = (bad_last >= 0) ? (beat == bad_last) : (beat == len);
      if (entry.resp == OKAY)
        for (int lane = 0; lane < 16; lane++)
          if (strb[lane]) ref_bytes[line + 64'(lane)] = data[8*lane +: 8];
      write_bytes_sent[id] += $countones(strb);
      write_beats_sent++;
      beats.push_back('{data, strb, last});
    end

    lock_lines(addr, len, size, 1'b1, 1'b1);
    open_writes.push_back(entry);
    if (w_first) begin
      foreach (beats[i]) w_queue.push_back(beats[i]);
      while (w_queue.size() != 0 && epoch == reset_count) @(posedge clk);
      @(posedge clk);
      if (epoch != reset_count) return;
      aw_queue.push_back('{id, addr[39:0], len[7:0], size[2:0], burst});
    end else begin
      aw_queue.push_back('{id, addr[39:0], len[7:0], size[2:0], burst});
      foreach (beats[i]) w_queue.push_back(beats[i]);
    end
  endtask

  // CHANNEL DRIVERS
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_queue.delete();
      m_axi_arvalid <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) void'(ar_queue.pop_front());
      if (!m_axi_arvalid || m_axi_arready) begin
        if (ar_queue.size() != 0 && !chance(valid_gap_percent)) begin
          m_axi_arvalid <= 1'b1;
          {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst} <= ar_queue[0];
        end else begin
          m_axi_arvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      m_axi_awvalid <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) void'(aw_queue.pop_front());
      if (!m_axi_awvalid || m_axi_awready) begin
        if (aw_queue.size() != 0 && !chance(valid_gap_percent)) begin
          m_axi_awvalid <= 1'b1;
          {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst} <= aw_queue[0];
        end else begin
          m_axi_awvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_queue.delete();
      m_axi_wvalid <= 1'b0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) void'(w_queue.pop_front());
      if (!m_axi_wvalid || m_axi_wready) begin
        if (w_queue.size() != 0 && !chance(valid_gap_percent)) begin
          m_axi_wvalid <= 1'b1;
          {m_axi_wdata, m_axi_wstrb, m_axi_wlast} <= w_queue[0];
        end else begin
          m_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_rready <= !chance(rready_stall_percent);
      m_axi_bready <= !chance(bready_stall_percent);
    end
  end

  // RESPONSE MONITORS
  function automatic void take_read_beat();
    int    index = -1;
    open_t entry;

    foreach (open_reads[i]) begin
      if (open_reads[i].id == m_axi_rid) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      if (monitor_checks) fail($sformatf("R beat on ID %0d with no read open", m_axi_rid));
      return;
    end
    entry = open_reads[index];

    foreach (open_reads[i]) begin
      if (i != index && open_reads[i].beat != 0) begin
        interleaved_beats++;
        break;
      end
    end

    if (monitor_checks) begin
      if (m_axi_rresp !== entry.resp)
        fail($sformatf("read %h ID %0d beat %0d: RRESP %b, expected %b",
                       entry.addr, entry.id, entry.beat, m_axi_rresp, entry.resp));
      if (m_axi_rlast !== (entry.beat == entry.len))
        fail($sformatf("read %h ID %0d beat %0d: RLAST %b", entry.addr, entry.id, entry.beat, m_axi_rlast));
      if (entry.check && entry.resp == OKAY) begin
        longint unsigned line  = first_byte_of(entry.addr, entry.size, entry.beat) & ~64'hf;
        logic [15:0]     lanes = lanes_of(entry.addr, entry.size, entry.beat);
        for (int lane = 0; lane < 16; lane++)
          if (lanes[lane] && m_axi_rdata[8*lane +: 8] !== ref_byte(line + 64'(lane)))
            fail($sformatf("read %h ID %0d beat %0d byte %h: got %h, expected %h", entry.addr, entry.id,
                           entry.beat, line + 64'(lane), m_axi_rdata[8*lane +: 8], ref_byte(line + 64'(lane))));
      end
    end

    if (entry.beat == 0) begin
      entry.first_cycle = cycle;
      foreach (ar_accepts[i]) begin
        if (ar_accepts[i].id == entry.id) begin
          int unsigned latency = int'(cycle - ar_accepts[i].cycle);
          if (latency < read_latency_min) read_latency_min = latency;
          if (latency > read_latency_max) read_latency_max = latency;
          ar_accepts.delete(i);
          break;
        end
      end
    end

    read_beats_seen++;
    if (m_axi_rresp != OKAY) error_read_beats++;
    if (entry.beat == entry.len) begin
      last_read_span = int'(cycle - entry.first_cycle);
      if (index != 0) reordered_bursts++;
      read_bytes_seen[entry.id] += burst_bytes(entry.addr, entry.len, entry.size);
      lock_lines(entry.addr, entry.len, entry.size, 1'b0, 1'b0);
      open_reads.delete(index);
      read_bursts_done++;
    end else begin
      entry.beat++;
      open_reads[index] = entry;
    end
  endfunction

  function automatic void take_write_response();
    int index = -1;
    foreach (open_writes[i]) begin
      if (open_writes[i].id == m_axi_bid) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      if (monitor_checks) fail($sformatf("B on ID %0d with no write open", m_axi_bid));
      return;
    end
    if (monitor_checks && m_axi_bresp !== open_writes[index].resp)
      fail($sformatf("write %h ID %0d: BRESP %b, expected %b", open_writes[index].addr, m_axi_bid,
                     m_axi_bresp, open_writes[index].resp));
    if (m_axi_bresp != OKAY) error_writes++;
    last_write_latency = int'(cycle - write_event_cycle);
    lock_lines(open_writes[index].addr, open_writes[index].len, open_writes[index].size, 1'b1, 1'b0);
    open_writes.delete(index);
    write_bursts_done++;
  endfunction

  // A write cut short by reset may have reached memory in part, so its
  // lines are left out of every later data check.
  function automatic void drop_open_bursts();
    foreach (open_writes[i])
      for (longint unsigned line = open_writes[i].addr / 16;
           line <= last_byte_of(open_writes[i].addr, open_writes[i].len, open_writes[i].size) / 16; line++)
        line_unknown[line] = 1'b1;
    open_reads.delete();
    open_writes.delete();
    ar_accepts.delete();
    line_readers.delete();
    line_writers.delete();
  endfunction

  always @(posedge clk) begin
    int reads;
    int writes;

    if (!rst_n) begin
      if (open_reads.size() != 0 || open_writes.size() != 0 || ar_accepts.size() != 0) drop_open_bursts();
      reads_in_flight  <= 0;
      writes_in_flight <= 0;
      if (monitor_checks && (m_axi_arready || m_axi_awready || m_axi_wready || m_axi_rvalid || m_axi_bvalid))
        fail("memory ready or valid high in reset");
    end else begin
      reads  = reads_in_flight;
      writes = writes_in_flight;
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) reads--;
        take_read_beat();
      end
      if (m_axi_bvalid && m_axi_bready) begin
        writes--;
        take_write_response();
      end
      if (m_axi_arvalid && m_axi_arready) begin
        reads++;
        ar_accepts.push_back('{m_axi_arid, cycle});
      end
      if (m_axi_awvalid && m_axi_awready) writes++;
      if ((m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready && m_axi_wlast))
        write_event_cycle = cycle;
      if (m_axi_arvalid && !m_axi_arready) ar_stalls++;
      if (m_axi_awvalid && !m_axi_awready) aw_stalls++;
      if (m_axi_wvalid && !m_axi_wready) w_stalls++;
      if (reads > MAX_READS || writes > MAX_WRITES)
        fail($sformatf("memory took %0d reads and %0d writes at once", reads, writes));
      if (reads > max_reads_in_flight) max_reads_in_flight = reads;
      if (writes > max_writes_in_flight) max_writes_in_flight = writes;
      reads_in_flight  <= reads;
      writes_in_flight <= writes;
      if (m_axi_arvalid && first_arvalid_edge < 0) first_arvalid_edge = since_reset;
      if (monitor_checks && (u_mem.u_check.reads_open != reads_in_flight ||
                             u_mem.u_check.writes_open != writes_in_flight))
        fail($sformatf("checker counts %0d reads and %0d writes open, manager %0d and %0d",
                       u_mem.u_check.reads_open, u_mem.u_check.writes_open, reads_in_flight, writes_in_flight));
    end
  end

  // TRAFFIC
  function automatic bit manager_idle();
    return open_reads.size() == 0 && open_writes.size() == 0 && ar_queue.size() == 0 && aw_queue.size() == 0 &&
           w_queue.size() == 0;
  endfunction

  task automatic wait_idle(int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!manager_idle()) begin
      @(posedge clk);
      if (++waited == limit) begin
        fail($sformatf("traffic not drained after %0d cycles: %0d reads and %0d writes open", limit,
                       open_reads.size(), open_writes.size()));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic random_traffic(int unsigned bursts, int unsigned write_percent, int unsigned max_open,
                                int unsigned id_count = NUM_IDS, int unsigned w_first_percent = 5);
    for (int unsigned n = 0; n < bursts && !stop_traffic; n++) begin
      bit              write = chance(write_percent);
      int unsigned     size;
      int unsigned     len;
      longint unsigned addr;
      int unsigned     tries = 0;

      while (open_reads.size() + open_writes.size() >= max_open && !stop_traffic) @(posedge clk);

      forever begin
        size = chance(85) ? 4 : $urandom_range(3);
        len  = $urandom_range(15);
        addr = WINDOW_BASE + 64'($urandom_range(WINDOW_LINES - 1)) * 16;
        if (chance(15)) addr += 64'($urandom_range(15));
        while (len != 0 && crosses_page(addr, len, size)) len--;
        if (lines_free(addr, len, size, write) || stop_traffic) break;
        if (++tries % 8 == 0) @(posedge clk);
      end
      if (stop_traffic) break;

      if (write) issue_write(ID_WIDTH'($urandom_range(id_count - 1)), addr, len, size,
                             chance(w_first_percent), chance(25));
      else       issue_read(ID_WIDTH'($urandom_range(id_count - 1)), addr, len, size);
      if (chance(30)) @(posedge clk);
    end
  endtask

  task automatic reset_all(int unsigned cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    reset_count++;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Every line of the window must match the reference, except lines that a
  // reset left in doubt.
  function automatic void check_window();
    for (longint unsigned line = WINDOW_BASE / 16; line < WINDOW_BASE / 16 + 64'(WINDOW_LINES); line++) begin
      logic [127:0] expected;
      if (line_unknown.exists(line)) continue;
      for (int i = 0; i < 16; i++) expected[8*i +: 8] = ref_byte(line * 16 + 64'(i));
      if (u_mem.read_line(line * 16) !== expected)
        fail($sformatf("line %h: memory %h, reference %h", line * 16, u_mem.read_line(line * 16), expected));
    end
  endfunction

  function automatic void check_counters(string phase);
    if (u_mem.read_bursts != read_bursts_done || u_mem.read_beats != read_beats_seen)
      fail($sformatf("%s: memory counted %0d read bursts and %0d beats, manager %0d and %0d", phase,
                     u_mem.read_bursts, u_mem.read_beats, read_bursts_done, read_beats_seen));
    if (u_mem.write_bursts != write_bursts_done || u_mem.write_beats != write_beats_sent)
      fail($sformatf("%s: memory counted %0d write bursts and %0d beats, manager %0d and %0d", phase,
                     u_mem.write_bursts, u_mem.write_beats, write_bursts_done, write_beats_sent));
    for (int id = 0; id < NUM_IDS; id++) begin
      if (u_mem.read_bytes[id] != read_bytes_seen[id])
        fail($sformatf("%s: ID %0d read %0d bytes, manager saw %0d", phase, id, u_mem.read_bytes[id],
                       read_bytes_seen[id]));
      if (u_mem.write_bytes[id] != write_bytes_sent[id])
        fail($sformatf("%s: ID %0d wrote %0d bytes, manager sent %0d", phase, id, u_mem.write_bytes[id],
                       write_bytes_sent[id]));
    end
    if (u_mem.max_reads != max_reads_in_flight || u_mem.max_writes != max_writes_in_flight)
      fail($sformatf("%s: memory saw %0d reads and %0d writes outstanding, manager %0d and %0d", phase,
                     u_mem.max_reads, u_mem.max_writes, max_reads_in_flight, max_writes_in_flight));
  endfunction

  function automatic void start_phase(string name);
    $display("%t phase: %s", $time, name);
    u_mem.clear_counters();
    clear_observations();
  endfunction

  // SCRIPTED APB SUBORDINATE
  logic [31:0] apb_scratch [2];
  int unsigned apb_wait;
  int unsigned apb_max_wait = 3;
  int unsigned apb_completed;
  int unsigned apb_writes;
  bit          apb_stall;
  bit          apb_drive_x;
  logic        apb_ready;
  logic        apb_error;
  logic [31:0] apb_value;

  assign apb_ready = psel && penable && apb_wait == 0 && !apb_stall;
  assign pready    = apb_ready;
  assign pslverr   = apb_ready && apb_error;
  assign prdata    = (apb_ready && !pwrite && !apb_drive_x) ? apb_value : 'x;

  always_comb begin
    apb_error = 1'b0;
    apb_value = '0;
    if (paddr[1:0] != 2'b00 || paddr >= 12'h100) begin
      apb_error = 1'b1;
    end else begin
      case (paddr)
        12'h000: begin apb_value = APB_ID; apb_error = pwrite; end
        12'h004: apb_value = apb_scratch[0];
        12'h008: apb_value = apb_scratch[1];
        12'h00c: begin apb_value = apb_writes; apb_error = pwrite; end
        12'h010: begin apb_value = {29'd0, pprot}; apb_error = pwrite; end
        default: apb_value = '0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_wait       <= 0;
      apb_scratch[0] <= '0;
      apb_scratch[1] <= '0;
      apb_writes     <= 0;
    end else begin
      if (psel && !penable) apb_wait <= $urandom_range(apb_max_wait);
      else if (psel && penable && apb_wait != 0) apb_wait <= apb_wait - 1;
      if (psel && penable && !pwrite && pstrb != 4'h0) fail("APB read with PSTRB set");
      if (apb_ready) begin
        apb_completed++;
        if (pwrite && !apb_error) begin
          apb_writes <= apb_writes + 1;
          for (int i = 0; i < 4; i++) begin
            if (pstrb[i] && paddr == 12'h004) apb_scratch[0][8*i +: 8] <= pwdata[8*i +: 8];
            if (pstrb[i] && paddr == 12'h008) apb_scratch[1][8*i +: 8] <= pwdata[8*i +: 8];
          end
        end
      end
    end
  end

  task automatic apb_expect_read(logic [11:0] addr, logic [31:0] expected, bit expected_error = 1'b0);
    logic [31:0] data;
    bit          slverr;
    u_apb.apb_read(addr, data, slverr);
    if (slverr != expected_error) fail($sformatf("APB read %h: PSLVERR %b", addr, slverr));
    if (!expected_error && data !== expected)
      fail($sformatf("APB read %h: %h, expected %h", addr, data, expected));
  endtask

  task automatic apb_expect_write(logic [11:0] addr, logic [31:0] data, bit expected_error = 1'b0,
                                  logic [3:0] strb = 4'hf);
    bit slverr;
    u_apb.apb_write(addr, data, slverr, strb);
    if (slverr != expected_error) fail($sformatf("APB write %h: PSLVERR %b", addr, slverr));
  endtask

  // TESTS
  task automatic test_hex_files();
    int           fd;
    string        text;
    string        scratch = "build";
    string        load_path;
    string        dump_path;
    logic [127:0] saved [3];

    $display("%t phase: hex files and backdoor", $time);
    void'($value$plusargs("BFM_SCRATCH=%s", scratch));
    load_path = {scratch, "/bfm_selftest_load.hex"};
    dump_path = {scratch, "/bfm_selftest_dump.hex"};
    fd = $fopen(load_path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s, set +BFM_SCRATCH to an existing folder", load_path));
      return;
    end
    $fdisplay(fd, "// two records");
    $fdisplay(fd, "@0000001000");
    $fdisplay(fd, "00112233445566778899aabbccddeeff");
    $fdisplay(fd, "  0f0e0d0c0b0a09080706050403020100  ");
    $fdisplay(fd, "");
    $fdisplay(fd, "@0000002000   // second");
    $fdisplay(fd, "ffeeddccbbaa99887766554433221100");
    $fclose(fd);
    u_mem.load_hex(load_path);

    if (u_mem.read_byte(64'h1000) !== 8'hff) fail("load_hex: byte 0 is not bits 7:0 of the word");
    if (u_mem.read_byte(64'h100f) !== 8'h00) fail("load_hex: byte 15 is not bits 127:120 of the word");
    if (u_mem.read_word32(64'h1010) !== 32'h0302_0100) fail("load_hex: second word");
    if (u_mem.read_line(64'h2000) !== 128'hffeeddccbbaa99887766554433221100) fail("load_hex: second record");
    if (u_mem.read_line(64'h1020) !== '0) fail("unwritten line does not read as zero");

    u_mem.write_word32(64'h1022, 32'ha1b2_c3d4);
    if (u_mem.read_byte(64'h1022) !== 8'hd4 || u_mem.read_byte(64'h1025) !== 8'ha1)
      fail("write_word32 is not little-endian");
    if (u_mem.read_word32(64'h1022) !== 32'ha1b2_c3d4) fail("read_word32 after write_word32");
    u_mem.write_byte(64'h102f, 8'h5a);
    if (u_mem.read_line(64'h1020) !== 128'h5a00_0000_0000_0000_0000_a1b2_c3d4_0000)
      fail("write_byte lane placement");

    for (int i = 0; i < 3; i++) saved[i] = u_mem.read_line(64'h1000 + 64'(16 * i));
    u_mem.dump_region(dump_path, 64'h1004, 40);
    fd = $fopen(dump_path, "r");
    void'($fgets(text, fd));
    $fclose(fd);
    if (u_mem.trim(text) != "@0000001000") fail($sformatf("dump_region address record: '%s'", text));
    for (int i = 0; i < 3; i++) u_mem.write_line(64'h1000 + 64'(16 * i), '1);
    u_mem.load_hex(dump_path);
    for (int i = 0; i < 3; i++)
      if (u_mem.read_line(64'h1000 + 64'(16 * i)) !== saved[i]) fail($sformatf("dump and reload, line %0d", i));
  endtask

  function automatic void preload_window();
    for (int unsigned line = 0; line < WINDOW_LINES; line++) begin
      logic [127:0] data = {$urandom, $urandom, $urandom, $urandom};
      u_mem.write_line(WINDOW_BASE + 64'(line) * 16, data);
      ref_line(WINDOW_BASE + 64'(line) * 16, data);
    end
  endfunction

  task automatic test_first_cycle();
    logic [31:0] data;
    bit          slverr;

    $display("%t phase: access in the first cycle after reset", $time);
    valid_gap_percent  = 0;
    @(negedge clk);
    rst_n = 1'b1;
    issue_read(4'd1, WINDOW_BASE, 3);
    u_apb.apb_read(12'h000, data, slverr);
    if (slverr || data !== APB_ID) fail("APB read in the first cycle after reset");
    wait_idle();
    valid_gap_percent = 20;
    if (first_arvalid_edge != 1) fail($sformatf("first ARVALID seen at edge %0d after reset", first_arvalid_edge));
  endtask

  task automatic test_directed();
    int unsigned gaps;

    start_phase("directed bursts");
    u_mem.set_latency(1, 1);
    u_mem.set_write_latency(1, 1);

    issue_write(4'd2, WINDOW_BASE + 64'h100, 15);
    wait_idle();
    issue_read(4'd2, WINDOW_BASE + 64'h100, 15);
    wait_idle();

    // narrow and unaligned
    issue_write(4'd3, WINDOW_BASE + 64'h203, 6, 0);
    issue_write(4'd3, WINDOW_BASE + 64'h212, 3, 2, 1'b0, 1'b1);
    issue_write(4'd4, WINDOW_BASE + 64'h227, 4);
    wait_idle();
    issue_read(4'd3, WINDOW_BASE + 64'h200, 3);
    issue_read(4'd5, WINDOW_BASE + 64'h205, 9, 1);
    wait_idle();

    // W before AW, back to back
    issue_write(4'd6, WINDOW_BASE + 64'h400, 7, 4, 1'b1);
    issue_write(4'd6, WINDOW_BASE + 64'h480, 0, 4, 1'b1);
    issue_write(4'd7, WINDOW_BASE + 64'h500, 3);
    wait_idle();
    issue_read(4'd6, WINDOW_BASE + 64'h400, 15);
    wait_idle();

    // top of the address space, ending on the last byte of a page
    issue_write(4'd8, 64'hff_ffff_ff00, 15);
    wait_idle();
    issue_read(4'd8, 64'hff_ffff_ff00, 15);
    wait_idle();

    // latency and RVALID gaps, one burst at a time with the ready inputs held high
    rready_stall_percent = 0;
    bready_stall_percent = 0;
    u_mem.set_latency(7, 7);
    u_mem.set_write_latency(5, 5);
    issue_write(4'd9, WINDOW_BASE + 64'h600, 15);
    wait_idle();
    if (last_write_latency != 5) fail($sformatf("write latency %0d, set to 5", last_write_latency));
    read_latency_min = '1;
    read_latency_max = 0;
    issue_read(4'd9, WINDOW_BASE + 64'h600, 15);
    wait_idle();
    if (read_latency_min != 7 || read_latency_max != 7)
      fail($sformatf("read latency %0d to %0d, set to 7", read_latency_min, read_latency_max));
    if (last_read_span != 15) fail($sformatf("16 beats took %0d cycles without gaps", last_read_span + 1));
    // About 60 gap cycles are expected over four bursts at 50 %.
    u_mem.set_rvalid_gap(50);
    gaps = 0;
    for (int i = 0; i < 4; i++) begin
      issue_read(4'd9, WINDOW_BASE + 64'h600, 15);
      wait_idle();
      gaps += last_read_span - 15;
    end
    if (gaps < 10) fail($sformatf("%0d RVALID gap cycles in 64 beats at 50 %%", gaps));
    u_mem.set_rvalid_gap(0);
    rready_stall_percent = 20;
    bready_stall_percent = 20;

    check_counters("directed bursts");
    check_window();
  endtask

  task automatic test_random(string name, bit interleave, int unsigned bursts);
    start_phase(name);
    u_mem.set_interleave(interleave);
    u_mem.set_latency(1, 60);
    u_mem.set_write_latency(1, 30);
    u_mem.set_backpressure(30, 30, 30);
    u_mem.set_rvalid_gap(20);
    u_mem.set_bvalid_gap(20);
    random_traffic(bursts, 40, 48);
    wait_idle();

    if (read_bursts_done == 0 || write_bursts_done == 0) fail($sformatf("%s: no traffic", name));
    if (interleave && interleaved_beats == 0) fail($sformatf("%s: no interleaved read beats", name));
    if (!interleave && interleaved_beats != 0)
      fail($sformatf("%s: %0d read beats interleaved", name, interleaved_beats));
    if (reordered_bursts == 0) fail($sformatf("%s: reads never completed out of order across IDs", name));
    if (ar_stalls == 0 || aw_stalls == 0 || w_stalls == 0)
      fail($sformatf("%s: backpressure missing, %0d AR, %0d AW and %0d W stall cycles", name, ar_stalls,
                     aw_stalls, w_stalls));
    $display("%t   %0d reads, %0d writes, %0d interleaved beats, %0d reordered bursts", $time,
             read_bursts_done, write_bursts_done, interleaved_beats, reordered_bursts);
    check_counters(name);
    check_window();
  endtask

  task automatic test_outstanding();
    start_phase("outstanding limits");
    u_mem.set_interleave(1'b1);
    u_mem.set_latency(150, 200);
    u_mem.set_write_latency(150, 200);
    u_mem.set_backpressure(0, 0, 0);
    u_mem.set_rvalid_gap(0);
    u_mem.set_bvalid_gap(0);
    valid_gap_percent = 0;
    for (int i = 0; i < 40; i++) issue_read(ID_WIDTH'(i), WINDOW_BASE + 64'(i) * 64, 3);
    for (int i = 0; i < 40; i++) issue_write(ID_WIDTH'(i), WINDOW_BASE + 64'h2000 + 64'(i) * 64, 3);
    wait_idle();
    valid_gap_percent = 20;

    if (read_latency_min < 150) fail($sformatf("read latency %0d, set to at least 150", read_latency_min));
    if (max_reads_in_flight != MAX_READS || max_writes_in_flight != MAX_WRITES)
      fail($sformatf("peak of %0d reads and %0d writes outstanding, expected %0d and %0d",
                     max_reads_in_flight, max_writes_in_flight, MAX_READS, MAX_WRITES));
    check_counters("outstanding limits");
    check_window();
  endtask

  task automatic test_errors();
    longint unsigned read_low  = WINDOW_BASE + 64'h800;
    longint unsigned write_low = WINDOW_BASE + 64'hc00;

    start_phase("injected errors");
    u_mem.set_latency(1, 20);
    u_mem.set_write_latency(1, 10);
    inject(read_low, read_low + 64'h3f, 1'b0, SLVERR);
    inject(write_low, write_low + 64'hff, 1'b1, DECERR);

    issue_read(4'd1, read_low - 64'h40, 3);            // ends just below the region
    issue_read(4'd2, read_low - 64'h40, 4);            // last beat inside
    issue_read(4'd3, read_low + 64'h3f, 0, 0);         // last byte
    issue_read(4'd4, read_low + 64'h40, 7);            // just above
    issue_read(4'd5, write_low, 15);                   // write region does not fail reads
    issue_write(4'd6, write_low + 64'hf8, 0, 3);       // inside
    issue_write(4'd7, write_low - 64'h100, 15);        // ends just below
    issue_write(4'd8, read_low, 3);                    // read region does not fail writes
    wait_idle();
    if (error_read_beats != 5 + 1) fail($sformatf("%0d read beats with an error, expected 6", error_read_beats));
    if (error_writes != 1) fail($sformatf("%0d writes with an error, expected 1", error_writes));

    // the failed write must leave memory as it was
    issue_read(4'd9, write_low + 64'hf0, 0);
    wait_idle();

    // B stays in order within an ID when a younger write is ready first
    u_mem.set_write_latency(1, 40);
    for (int i = 0; i < 8; i++) begin
      issue_write(4'd10, write_low + 64'(16 * i), 0);
      issue_write(4'd10, write_low + 64'h200 + 64'(16 * i), 0);
    end
    wait_idle();
    if (error_writes != 9) fail($sformatf("%0d writes with an error, expected 9", error_writes));

    clear_injected();
    issue_read(4'd2, read_low - 64'h40, 4);
    issue_write(4'd6, write_low + 64'hf8, 0, 3);
    wait_idle();
    if (error_read_beats != 6 || error_writes != 9) fail("error responses after clear_errors");
    check_counters("injected errors");
    check_window();
  endtask

  task automatic test_reset_in_traffic();
    int unsigned waited = 0;
    bit          reached = 1'b0;

    start_phase("reset in mid-traffic");
    u_mem.set_latency(20, 80);
    u_mem.set_write_latency(10, 40);
    u_mem.set_backpressure(10, 10, 40);
    stop_traffic = 1'b0;

    fork
      random_traffic(400, 50, 48, NUM_IDS, 0);
      begin
        while (!reached && waited < 5000) begin
          @(posedge clk);
          waited++;
          reached = u_mem.reads_outstanding() >= 12 && u_mem.aw_wait.size() != 0 && u_mem.aw_wait[0].beat != 0;
        end
        if (!reached) fail("never reached 12 reads and a half-sent write burst outstanding");
        stop_traffic = 1'b1;
        reset_all(5);
      end
    join

    if (u_mem.reads_outstanding() != 0 || u_mem.writes_outstanding() != 0)
      fail("memory kept bursts across reset");
    if (!manager_idle()) fail("manager kept bursts across reset");
    check_window();

    // W beats held ahead of their AW are dropped too, or the next burst takes them
    for (int beat = 0; beat < 2; beat++)
      w_queue.push_back('{{$urandom, $urandom, $urandom, $urandom}, 16'hffff, beat == 1});
    while (w_queue.size() != 0) @(posedge clk);
    reset_all();

    stop_traffic = 1'b0;
    start_phase("traffic after reset");
    random_traffic(200, 50, 32);
    wait_idle();
    check_counters("traffic after reset");
    check_window();
  endtask

  task automatic test_apb();
    logic [31:0] shadow [2];
    bit          slverr;
    int unsigned writes = 0;

    $display("%t phase: APB", $time);
    apb_max_wait = 3;
    apb_expect_read(12'h000, APB_ID);
    apb_expect_write(12'h004, 32'h1234_5678);
    apb_expect_read(12'h004, 32'h1234_5678);
    apb_expect_write(12'h004, 32'haabb_ccdd, 1'b0, 4'b0101);
    apb_expect_read(12'h004, 32'h12bb_56dd);
    apb_expect_write(12'h000, 32'hffff_ffff, 1'b1);
    apb_expect_read(12'h000, APB_ID);
    apb_expect_read(12'h200, 'x, 1'b1);
    apb_expect_read(12'h006, 'x, 1'b1);
    u_apb.set_prot(3'b011);
    apb_expect_read(12'h010, 32'd3);
    u_apb.set_prot(3'b000);
    apb_expect_read(12'h00c, 32'd2);

    shadow[0] = 32'h12bb_56dd;
    shadow[1] = '0;
    writes    = 2;
    for (int n = 0; n < 200; n++) begin
      int unsigned which = $urandom_range(1);
      logic [11:0] addr  = (which != 0) ? 12'h008 : 12'h004;
      apb_max_wait = (n < 50) ? 0 : $urandom_range(5);
      if (chance(50)) begin
        logic [31:0] value = $urandom;
        logic [3:0]  strb  = 4'($urandom);
        apb_expect_write(addr, value, 1'b0, strb);
        for (int i = 0; i < 4; i++) if (strb[i]) shadow[which][8*i +: 8] = value[8*i +: 8];
        writes++;
      end else begin
        apb_expect_read(addr, shadow[which]);
      end
      if (chance(20)) repeat ($urandom_range(3)) @(posedge clk);
    end
    apb_expect_read(12'h00c, writes);
    @(posedge clk);
    if (u_apb.transfers != apb_completed)
      fail($sformatf("APB manager finished %0d transfers, subordinate %0d", u_apb.transfers, apb_completed));

    // reset during a stretched transfer
    apb_stall = 1'b1;
    fork
      u_apb.apb_read(12'h004, apb_unused, slverr);
      begin
        repeat (6) @(posedge clk);
        reset_all();
      end
    join
    apb_stall = 1'b0;
    if (!u_apb.last_aborted || !slverr) fail("APB transfer not abandoned at reset");
    apb_expect_read(12'h004, '0);
    apb_expect_read(12'h000, APB_ID);
  endtask

  task automatic expect_violation(string message, bit apb = 1'b0);
    repeat (4) @(posedge clk);
    if (apb ? !u_apb.saw(message) : !u_mem.u_check.saw(message))
      fail($sformatf("checker missed: %s", message));
    else
      $display("%t   caught: %s", $time, message);
    u_mem.u_check.clear_log();
    u_apb.clear_log();
  endtask

  task automatic stall_ar_and_force(bit change_payload);
    u_mem.set_backpressure(100, 0, 0);
    issue_read(4'd1, WINDOW_BASE, 1, 4, INCR, 1'b0);
    while (!m_axi_arvalid) @(posedge clk);
    @(negedge clk);
    fault_addr = m_axi_araddr ^ 40'h100;
    if (change_payload) force m_axi_araddr = fault_addr;
    else                force m_axi_arvalid = 1'b0;
    @(negedge clk);
    release m_axi_araddr;
    release m_axi_arvalid;
    u_mem.set_backpressure(0, 0, 0);
  endtask

  task automatic test_checker_faults();
    bit slverr;

    $display("%t phase: protocol faults", $time);
    monitor_checks = 1'b0;
    u_mem.u_check.expect_violations = 1'b1;
    u_apb.expect_violations = 1'b1;
    u_mem.set_latency(1, 4);
    u_mem.set_write_latency(1, 4);
    u_mem.set_backpressure(0, 0, 0);
    u_mem.set_rvalid_gap(0);
    u_mem.set_bvalid_gap(0);
    valid_gap_percent    = 0;
    rready_stall_percent = 0;
    bready_stall_percent = 0;

    reset_all();
    issue_read(4'd1, WINDOW_BASE, 3, 4, WRAP, 1'b0);
    expect_violation("AR burst type is not INCR");
    wait_idle();

    issue_write(4'd1, WINDOW_BASE + 64'h100, 3, 4, 1'b0, 1'b0, WRAP);
    expect_violation("AW burst type is not INCR");
    wait_idle();

    issue_read(4'd1, WINDOW_BASE + 64'h200, 31, 4, INCR, 1'b0);
    expect_violation("AR burst too long");
    wait_idle();

    issue_write(4'd1, WINDOW_BASE + 64'h400, 16);
    expect_violation("AW burst too long");
    wait_idle();

    issue_read(4'd1, 64'h80_0000_4ff0, 1, 4, INCR, 1'b0);
    expect_violation("AR burst crosses 4 KB");
    wait_idle();

    issue_write(4'd1, 64'h80_0000_4fe0, 3);
    expect_violation("AW burst crosses 4 KB");
    wait_idle();

    stall_ar_and_force(1'b0);
    expect_violation("ARVALID dropped before ARREADY");
    reset_all();

    stall_ar_and_force(1'b1);
    expect_violation("AR payload changed while stalled");
    reset_all();

    // WLAST early, with the AW ahead of the data and behind it
    u_mem.set_backpressure(0, 0, 100);
    issue_write(4'd2, WINDOW_BASE + 64'h600, 2, 4, 1'b0, 1'b0, INCR, 0);
    repeat (6) @(posedge clk);
    u_mem.set_backpressure(0, 0, 0);
    expect_violation("WLAST on the wrong beat");
    reset_all();

    issue_write(4'd2, WINDOW_BASE + 64'h600, 2, 4, 1'b1, 1'b0, INCR, 1);
    expect_violation("WLAST on the wrong beat");
    reset_all();

    // strobes outside a narrow beat
    issue_write(4'd2, WINDOW_BASE + 64'h700, 0, 1);
    @(negedge clk);
    force m_axi_wstrb = 16'hffff;
    while (!(m_axi_wvalid && m_axi_wready)) @(negedge clk);
    @(negedge clk);
    release m_axi_wstrb;
    expect_violation("WSTRB outside the beat lanes");
    reset_all();

    // payload changes while stalled
    u_mem.set_backpressure(0, 0, 100);
    issue_write(4'd2, WINDOW_BASE + 64'h680, 0);
    while (!m_axi_wvalid) @(posedge clk);
    @(negedge clk);
    fault_data = ~m_axi_wdata;
    force m_axi_wdata = fault_data;
    @(negedge clk);
    release m_axi_wdata;
    u_mem.set_backpressure(0, 0, 0);
    expect_violation("W payload changed while stalled");
    reset_all();

    rready_stall_percent = 100;
    issue_read(4'd3, WINDOW_BASE, 0, 4, INCR, 1'b0);
    while (!m_axi_rvalid) @(posedge clk);
    @(negedge clk);
    fault_data = ~m_axi_rdata;
    force u_mem.s_axi_rdata = fault_data;
    @(negedge clk);
    release u_mem.s_axi_rdata;
    expect_violation("R payload changed while stalled");
    @(negedge clk);
    force u_mem.s_axi_rvalid = 1'b0;
    @(negedge clk);
    release u_mem.s_axi_rvalid;
    expect_violation("RVALID dropped before RREADY");
    rready_stall_percent = 0;
    reset_all();

    bready_stall_percent = 100;
    issue_write(4'd3, WINDOW_BASE + 64'h680, 0);
    while (!m_axi_bvalid) @(posedge clk);
    @(negedge clk);
    fault_data[1:0] = ~m_axi_bresp;
    force u_mem.s_axi_bresp = fault_data[1:0];
    @(negedge clk);
    release u_mem.s_axi_bresp;
    expect_violation("B payload changed while stalled");
    bready_stall_percent = 0;
    reset_all();

    // handshake signals high in reset
    @(negedge clk);
    rst_n = 1'b0;
    reset_count++;
    repeat (2) @(negedge clk);
    force m_axi_arvalid = 1'b1;
    force u_mem.s_axi_arready = 1'b1;
    @(negedge clk);
    release m_axi_arvalid;
    release u_mem.s_axi_arready;
    @(negedge clk);
    rst_n = 1'b1;
    if (!u_mem.u_check.saw("manager valid or ready high in reset"))
      fail("checker missed: manager valid or ready high in reset");
    expect_violation("subordinate valid or ready high in reset");
    reset_all();

    // subordinate side
    @(negedge clk);
    force u_mem.s_axi_rvalid = 1'b1;
    @(negedge clk);
    release u_mem.s_axi_rvalid;
    expect_violation("RVALID with no read outstanding on its ID");
    reset_all();

    @(negedge clk);
    force u_mem.s_axi_bvalid = 1'b1;
    @(negedge clk);
    release u_mem.s_axi_bvalid;
    expect_violation("BVALID before its write burst completed");
    reset_all();

    force u_mem.s_axi_rlast = 1'b0;
    issue_read(4'd3, WINDOW_BASE, 0, 4, INCR, 1'b0);
    while (!(m_axi_rvalid && m_axi_rready)) @(posedge clk);
    @(negedge clk);
    release u_mem.s_axi_rlast;
    expect_violation("RLAST on the wrong beat");
    reset_all();

    if (four_state) begin
      @(negedge clk);
      force m_axi_awvalid = 1'bx;
      @(negedge clk);
      release m_axi_awvalid;
      expect_violation("X on manager valid or ready");
      reset_all();

      apb_drive_x = 1'b1;
      u_apb.apb_read(12'h004, apb_unused, slverr);
      apb_drive_x = 1'b0;
      expect_violation("X on PRDATA with PREADY", 1'b1);
    end else begin
      $display("%t   two-state simulator: X checks skipped", $time);
    end

    u_apb.set_timeout(20);
    apb_stall = 1'b1;
    u_apb.apb_read(12'h004, apb_unused, slverr);
    apb_stall = 1'b0;
    u_apb.set_timeout(1000);
    if (!u_apb.last_aborted || !slverr) fail("APB timeout did not abandon the transfer");
    expect_violation("PREADY low for 20 cycles at address 004", 1'b1);
    reset_all();

    u_mem.u_check.expect_violations = 1'b0;
    u_apb.expect_violations = 1'b0;
    monitor_checks       = 1'b1;
    valid_gap_percent    = 20;
    rready_stall_percent = 20;
    bready_stall_percent = 20;
  endtask

  // MAIN
  initial begin
    int unsigned mem_violations;
    int unsigned apb_violations;

    rst_n = 1'b0;
    first_arvalid_edge = -1;
    clear_observations();
    repeat (5) @(posedge clk);

    test_hex_files();
    preload_window();
    test_first_cycle();
    test_directed();
    test_random("random traffic, interleaved", 1'b1, 600);
    test_random("random traffic, whole bursts", 1'b0, 400);
    test_outstanding();
    test_errors();
    test_reset_in_traffic();
    test_apb();

    mem_violations = u_mem.u_check.violations;
    apb_violations = u_apb.violations;
    if (mem_violations != 0 || apb_violations != 0)
      fail($sformatf("%0d AXI and %0d APB protocol violations in legal traffic", mem_violations,
                     apb_violations));

    test_checker_faults();

    // clean traffic after the faults
    start_phase("final traffic");
    mem_violations = u_mem.u_check.violations;
    apb_violations = u_apb.violations;
    u_mem.set_latency(1, 30);
    u_mem.set_backpressure(20, 20, 20);
    random_traffic(150, 50, 32);
    apb_expect_write(12'h008, 32'hcafe_f00d);
    apb_expect_read(12'h008, 32'hcafe_f00d);
    wait_idle();
    check_counters("final traffic");
    check_window();
    if (u_mem.u_check.violations != mem_violations || u_apb.violations != apb_violations)
      fail("protocol violations in the final traffic");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
