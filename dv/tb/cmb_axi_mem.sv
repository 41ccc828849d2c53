module cmb_axi_mem #(
  parameter int ID_WIDTH   = 4,
  parameter int MAX_READS  = 32,
  parameter int MAX_WRITES = 32,
  parameter int W_DEPTH    = 64      // W beats held ahead of their AW
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic [ID_WIDTH-1:0] s_axi_awid,
  input  logic [39:0]         s_axi_awaddr,
  input  logic [7:0]          s_axi_awlen,
  input  logic [2:0]          s_axi_awsize,
  input  logic [1:0]          s_axi_awburst,
  input  logic                s_axi_awvalid,
  output logic                s_axi_awready,

  input  logic [127:0]        s_axi_wdata,
  input  logic [15:0]         s_axi_wstrb,
  input  logic                s_axi_wlast,
  input  logic                s_axi_wvalid,
  output logic                s_axi_wready,

  output logic [ID_WIDTH-1:0] s_axi_bid,
  output logic [1:0]          s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,

  input  logic [ID_WIDTH-1:0] s_axi_arid,
  input  logic [39:0]         s_axi_araddr,
  input  logic [7:0]          s_axi_arlen,
  input  logic [2:0]          s_axi_arsize,
  input  logic [1:0]          s_axi_arburst,
  input  logic                s_axi_arvalid,
  output logic                s_axi_arready,

  output logic [ID_WIDTH-1:0] s_axi_rid,
  output logic [127:0]        s_axi_rdata,
  output logic [1:0]          s_axi_rresp,
  output logic                s_axi_rlast,
  output logic                s_axi_rvalid,
  input  logic                s_axi_rready
);

  localparam int              NUM_IDS    = 1 << ID_WIDTH;
  localparam longint unsigned ADDR_MASK  = (64'd1 << 40) - 1;
  localparam logic [1:0]      OKAY       = 2'b00;
  localparam logic [127:0]    ERROR_DATA = {4{32'hdead_beef}};

  // STORAGE
  logic [127:0] lines [longint unsigned];    // keyed by byte address / 16

  // SETTINGS
  int unsigned read_latency_min  = 4;
  int unsigned read_latency_max  = 40;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 20;
  int unsigned ar_stall_percent  = 0;
  int unsigned aw_stall_percent  = 0;
  int unsigned w_stall_percent   = 0;
  int unsigned r_gap_percent     = 0;
  int unsigned b_gap_percent     = 0;
  bit          interleave        = 1'b1;

  initial begin
    int unsigned value;
    if ($value$plusargs("AXI_LAT_MIN=%d", value))   read_latency_min  = value;
    if ($value$plusargs("AXI_LAT_MAX=%d", value))   read_latency_max  = value;
    if ($value$plusargs("AXI_WLAT_MIN=%d", value))  write_latency_min = value;
    if ($value$plusargs("AXI_WLAT_MAX=%d", value))  write_latency_max = value;
    if ($value$plusargs("AXI_AR_STALL=%d", value))  ar_stall_percent  = value;
    if ($value$plusargs("AXI_AW_STALL=%d", value))  aw_stall_percent  = value;
    if ($value$plusargs("AXI_W_STALL=%d", value))   w_stall_percent   = value;
    if ($value$plusargs("AXI_R_GAP=%d", value))     r_gap_percent     = value;
    if ($value$plusargs("AXI_B_GAP=%d", value))     b_gap_percent     = value;
    if ($value$plusargs("AXI_INTERLEAVE=%d", value)) interleave       = value != 0;
    check_settings();
  end

  // STATISTICS
  longint unsigned read_bytes  [NUM_IDS];    // by ARID
  longint unsigned write_bytes [NUM_IDS];    // strobed bytes by AWID
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  int unsigned     max_reads;
  int unsigned     max_writes;

  // ERROR REGIONS
  typedef struct packed {
    logic [63:0] low;
    logic [63:0] high;
    logic        is_write;
    logic [1:0]  resp;
  } error_region_t;

  error_region_t error_regions[$];

  // BURST STATE
  typedef struct packed {
    logic [31:0]         tag;
    logic [ID_WIDTH-1:0] id;
    logic [39:0]         addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          resp;
    logic [63:0]         due;      // first cycle the data or response may go out
    logic [8:0]          beat;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
  } write_beat_t;

  longint unsigned cycle;
  int unsigned     next_tag = 0;

  burst_t      reads[$];
  burst_t      aw_wait[$];       // AW accepted, W beats still to come
  write_beat_t w_beats[$];
  burst_t      b_pending[$];     // all beats in, B not yet taken

  logic        ar_ready_q;
  logic        aw_ready_q;
  logic        w_ready_q;
  logic        r_valid_q;
  logic        b_valid_q;
  logic [31:0] r_tag;
  logic [31:0] b_tag;
  logic        r_locked;
  logic [31:0] r_lock_tag;

  // Ready and valid outputs drop as soon as reset is asserted, ahead of the
  // clock edge that clears the registers behind them.
  assign s_axi_arready = ar_ready_q & rst_n;
  assign s_axi_awready = aw_ready_q & rst_n;
  assign s_axi_wready  = w_ready_q & rst_n;
  assign s_axi_rvalid  = r_valid_q & rst_n;
  assign s_axi_bvalid  = b_valid_q & rst_n;

  // SETTINGS
  function automatic void check_settings();
    if (read_latency_min == 0 || read_latency_max < read_latency_min)
      $error("%m: read latency %0d to %0d is not a valid range", read_latency_min, read_latency_max);
    if (write_latency_min == 0 || write_latency_max < write_latency_min)
      $error("%m: write latency %0d to %0d is not a valid range", write_latency_min, write_latency_max);
    if (ar_stall_percent > 100 || aw_stall_percent > 100 || w_stall_percent > 100 ||
        r_gap_percent > 100 || b_gap_percent > 100)
      $error("%m: a stall or gap percentage is over 100");
  endfunction

  // Latency counts cycles from the address handshake to the first RVALID.
  function automatic void set_latency(int unsigned min, int unsigned max);
    read_latency_min = min;
    read_latency_max = max;
    check_settings();
  endfunction

  // Latency counts cycles from the last W beat (or the AW, if later) to BVALID.
  function automatic void set_write_latency(int unsigned min, int unsigned max);
    write_latency_min = min;
    write_latency_max = max;
    check_settings();
  endfunction

  function automatic void set_backpressure(int unsigned ar_percent, int unsigned aw_percent,
                                           int unsigned w_percent);
    ar_stall_percent = ar_percent;
    aw_stall_percent = aw_percent;
    w_stall_percent  = w_percent;
    check_settings();
  endfunction

  function automatic void set_rvalid_gap(int unsigned percent);
    r_gap_percent = percent;
    check_settings();
  endfunction

  function automatic void set_bvalid_gap(int unsigned percent);
    b_gap_percent = percent;
    check_settings();
  endfunction

  function automatic void set_interleave(bit enable);
    interleave = enable;
  endfunction

  function automatic void inject_error(longint unsigned addr_lo, longint unsigned addr_hi,
                                       bit is_write, logic [1:0] resp);
    if (resp != 2'b10 && resp != 2'b11) $error("%m: injected response %b is not SLVERR or DECERR", resp);
    if (addr_hi < addr_lo) $error("%m: error region %h to %h is empty", addr_lo, addr_hi);
    error_regions.push_back('{addr_lo, addr_hi, is_write, resp});
  endfunction

  function automatic void clear_errors();
    error_regions.delete();
  endfunction

  function automatic void clear_counters();
    for (int i = 0; i < NUM_IDS; i++) begin
      read_bytes[i]  = 0;
      write_bytes[i] = 0;
    end
    read_beats   = 0;
    write_beats  = 0;
    read_bursts  = 0;
    write_bursts = 0;
    max_reads    = 0;
    max_writes   = 0;
  endfunction

  function automatic int unsigned reads_outstanding();
    return reads.size();
  endfunction

  function automatic int unsigned writes_outstanding();
    return aw_wait.size() + b_pending.size();
  endfunction

  initial clear_counters();

  // BACKDOOR ACCESS
  function automatic logic [127:0] read_line(longint unsigned addr);
    longint unsigned key = (addr & ADDR_MASK) >> 4;
    return lines.exists(key) ? lines[key] : '0;
  endfunction

  function automatic void write_line(longint unsigned addr, logic [127:0] data);
    lines[(addr & ADDR_MASK) >> 4] = data;
  endfunction

  function automatic void write_strobed(longint unsigned addr, logic [127:0] data, logic [15:0] strb);
    logic [127:0] line = read_line(addr);
    for (int lane = 0; lane < 16; lane++)
      if (strb[lane]) line[8*lane +: 8] = data[8*lane +: 8];
    write_line(addr, line);
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned addr);
    logic [127:0] line = read_line(addr);
    return line[8*addr[3:0] +: 8];
  endfunction

  function automatic void write_byte(longint unsigned addr, logic [7:0] data);
    write_strobed(addr, {16{data}}, 16'd1 << addr[3:0]);
  endfunction

  function automatic logic [31:0] read_word32(longint unsigned addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void write_word32(longint unsigned addr, logic [31:0] data);
    for (int i = 0; i < 4; i++) write_byte(addr + 64'(i), data[8*i +: 8]);
  endfunction

  // HEX FILES
  function automatic string trim(string text);
    int first = 0;
    int last;
    for (int i = 0; i + 1 < text.len(); i++) begin
      if (text.getc(i) == "/" && text.getc(i + 1) == "/") begin
        text = text.substr(0, i - 1);
        break;
      end
    end
    last = text.len() - 1;
    while (first <= last && text.getc(first) inside {" ", "\t", "\n", "\r"}) first++;
    while (last >= first && text.getc(last) inside {" ", "\t", "\n", "\r"}) last--;
    return (first > last) ? "" : text.substr(first, last);
  endfunction

  task automatic load_hex(string path);
    int              fd;
    int              number = 0;
    string           text;
    longint unsigned addr = 0;
    logic [127:0]    word;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("%m: cannot open %s", path);
      return;
    end

    while ($fgets(text, fd) != 0) begin
      number++;
      text = trim(text);
      if (text.len() == 0) continue;
      if (text.getc(0) == "@") begin
        if ($sscanf(text, "@%h", addr) != 1 || addr[3:0] != 4'h0) begin
          $error("%m: %s line %0d: address is not a 16-byte aligned hex number", path, number);
          break;
        end
      end else if ($sscanf(text, "%h", word) == 1 && !$isunknown(word)) begin
        write_line(addr, word);
        addr += 16;
      end else begin
        $error("%m: %s line %0d: not a 128-bit hex word", path, number);
        break;
      end
    end
    $fclose(fd);
  endtask

  // Partial lines at either end are written whole, from the line start.
  task automatic dump_region(string path, longint unsigned base, longint unsigned bytes);
    int              fd;
    longint unsigned first = base >> 4;
    longint unsigned last  = (base + bytes - 1) >> 4;

    if (bytes == 0) begin
      $error("%m: empty dump region");
      return;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("%m: cannot write %s", path);
      return;
    end

    $fdisplay(fd, "@%h", 40'(first << 4));
    for (longint unsigned line = first; line <= last; line++)
      $fdisplay(fd, "%h", read_line(line << 4));
    $fclose(fd);
  endtask

  // BURST HELPERS
  function automatic longint unsigned beat_address(logic [39:0] addr, logic [2:0] size, logic [8:0] beat);
    longint unsigned bytes = 64'd1 << size;
    if (beat == 0) return 64'(addr);
    return ((64'(addr) & ~(bytes - 1)) + 64'(beat) * bytes) & ADDR_MASK;
  endfunction

  function automatic logic [15:0] beat_lanes(logic [39:0] addr, logic [2:0] size, logic [8:0] beat);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned start = beat_address(addr, size, beat);
    int unsigned     low   = 32'(start & 64'hf);
    int unsigned     high  = 32'((start & ~(bytes - 1)) & 64'hf) + 32'(bytes) - 1;
    logic [15:0]     lanes = '0;
    for (int unsigned lane = low; lane <= high && lane < 16; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  function automatic logic [1:0] region_resp(logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                             bit is_write);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned first = 64'(addr);
    longint unsigned last  = (first & ~(bytes - 1)) + (64'(len) + 1) * bytes - 1;
    foreach (error_regions[i])
      if (error_regions[i].is_write == is_write && first <= error_regions[i].high &&
          last >= error_regions[i].low)
        return error_regions[i].resp;
    return OKAY;
  endfunction

  function automatic logic [63:0] due_after(int unsigned min, int unsigned max);
    return cycle + 64'($urandom_range(max, min)) - 1;
  endfunction

  function automatic bit random_percent(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A burst type other than INCR is reported by the checker and then served
  // as INCR, so the run goes on to show what the manager does next.
  function automatic burst_t new_burst(logic [ID_WIDTH-1:0] id, logic [39:0] addr, logic [7:0] len,
                                       logic [2:0] size, bit is_write);
    burst_t burst;
    burst.tag  = next_tag;
    burst.id   = id;
    burst.addr = addr;
    burst.len  = len;
    burst.size = size;
    burst.resp = region_resp(addr, len, size, is_write);
    burst.due  = is_write ? '0 : due_after(read_latency_min, read_latency_max);
    burst.beat = '0;
    next_tag++;
    return burst;
  endfunction

  // Only the oldest burst of each ID may send, which keeps responses in
  // order per ID. Without interleave a started burst runs to its last beat.
  function automatic int pick_read();
    int                 candidates[$];
    logic [NUM_IDS-1:0] seen = '0;
    if (random_percent(r_gap_percent)) return -1;
    foreach (reads[i]) begin
      if (r_locked) begin
        if (reads[i].tag == r_lock_tag) return i;
      end else if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic int pick_write_response();
    int                 candidates[$];
    logic [NUM_IDS-1:0] seen = '0;
    if (random_percent(b_gap_percent)) return -1;
    foreach (b_pending[i]) begin
      if (!seen[b_pending[i].id]) begin
        seen[b_pending[i].id] = 1'b1;
        if (b_pending[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic int find_tag(const ref burst_t bursts[$], logic [31:0] tag);
    foreach (bursts[i])
      if (bursts[i].tag == tag) return i;
    return -1;
  endfunction

  // CYCLE COUNT
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else        cycle <= cycle + 1;
  end

  // READ SIDE
  always @(posedge clk) begin
    int     index;
    burst_t burst;

    if (!rst_n) begin
      reads.delete();
      ar_ready_q <= 1'b0;
      r_valid_q  <= 1'b0;
      r_locked   = 1'b0;
    end else begin
      // address
      if (s_axi_arvalid && s_axi_arready) begin
        reads.push_back(new_burst(s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, 1'b0));
        read_bursts++;
      end

      // beat taken
      if (r_valid_q && s_axi_rready) begin
        index = find_tag(reads, r_tag);
        burst = reads[index];
        read_beats++;
        read_bytes[burst.id] += $countones(beat_lanes(burst.addr, burst.size, burst.beat));
        if (burst.beat == 9'(burst.len)) begin
          reads.delete(index);
          r_locked = 1'b0;
        end else begin
          burst.beat++;
          reads[index] = burst;
        end
      end

      // next beat
      if (!r_valid_q || s_axi_rready) begin
        index = pick_read();
        if (index >= 0) begin
          burst       = reads[index];
          r_valid_q   <= 1'b1;
          s_axi_rid   <= burst.id;
          s_axi_rdata <= (burst.resp == OKAY) ? read_line(beat_address(burst.addr, burst.size, burst.beat))
                                              : ERROR_DATA;
          s_axi_rresp <= burst.resp;
          s_axi_rlast <= burst.beat == 9'(burst.len);
          r_tag       = burst.tag;
          r_locked    = !interleave && burst.beat != 9'(burst.len);
          r_lock_tag  = burst.tag;
        end else begin
          r_valid_q <= 1'b0;
        end
      end

      if (reads.size() > max_reads) max_reads = reads.size();
      ar_ready_q <= reads.size() < MAX_READS && !random_percent(ar_stall_percent);
    end
  end

  // WRITE SIDE
  always @(posedge clk) begin
    int              index;
    burst_t          burst;
    write_beat_t     beat;
    longint unsigned addr;
    logic [15:0]     strb;

    if (!rst_n) begin
      aw_wait.delete();
      w_beats.delete();
      b_pending.delete();
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      // address
      if (s_axi_awvalid && s_axi_awready) begin
        aw_wait.push_back(new_burst(s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, 1'b1));
        write_bursts++;
      end

      // Data is matched to AWs in order and a burst ends on its AWLEN. A wrong
      // WLAST is left to the checker.
      if (s_axi_wvalid && s_axi_wready) w_beats.push_back('{s_axi_wdata, s_axi_wstrb});
      while (aw_wait.size() != 0 && w_beats.size() != 0) begin
        beat  = w_beats.pop_front();
        burst = aw_wait[0];
        addr  = beat_address(burst.addr, burst.size, burst.beat);
        strb  = beat.strb & beat_lanes(burst.addr, burst.size, burst.beat);
        if (burst.resp == OKAY) write_strobed(addr, beat.data, strb);
        write_beats++;
        write_bytes[burst.id] += $countones(strb);
        if (burst.beat == 9'(burst.len)) begin
          burst.due = due_after(write_latency_min, write_latency_max);
          b_pending.push_back(burst);
          void'(aw_wait.pop_front());
        end else begin
          burst.beat++;
          aw_wait[0] = burst;
        end
      end

      // response taken
      if (b_valid_q && s_axi_bready) b_pending.delete(find_tag(b_pending, b_tag));

      // next response
      if (!b_valid_q || s_axi_bready) begin
        index = pick_write_response();
        if (index >= 0) begin
          b_valid_q   <= 1'b1;
          s_axi_bid   <= b_pending[index].id;
          s_axi_bresp <= b_pending[index].resp;
          b_tag       = b_pending[index].tag;
        end else begin
          b_valid_q <= 1'b0;
        end
      end

      if (writes_outstanding() > max_writes) max_writes = writes_outstanding();
      aw_ready_q <= writes_outstanding() < MAX_WRITES && !random_percent(aw_stall_percent);
      w_ready_q  <= w_beats.size() < W_DEPTH && !random_percent(w_stall_percent);
    end
  end

  // PROTOCOL CHECKS
  cmb_axi_checker #(
    .ID_WIDTH  (ID_WIDTH),
    .MAX_BEATS (16)
  ) u_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awid    (s_axi_awid),
    .m_axi_awaddr  (s_axi_awaddr),
    .m_axi_awlen   (s_axi_awlen),
    .m_axi_awsize  (s_axi_awsize),
    .m_axi_awburst (s_axi_awburst),
    .m_axi_awvalid (s_axi_awvalid),
    .m_axi_awready (s_axi_awready),
    .m_axi_wdata   (s_axi_wdata),
    .m_axi_wstrb   (s_axi_wstrb),
    .m_axi_wlast   (s_axi_wlast),
    .m_axi_wvalid  (s_axi_wvalid),
    .m_axi_wready  (s_axi_wready),
    .m_axi_bid     (s_axi_bid),
    .m_axi_bresp   (s_axi_bresp),
    .m_axi_bvalid  (s_axi_bvalid),
    .m_axi_bready  (s_axi_bready),
    .m_axi_arid    (s_axi_arid),
    .m_axi_araddr  (s_axi_araddr),
    .m_axi_arlen   (s_axi_arlen),
    .m_axi_arsize  (s_axi_arsize),
    .m_axi_arburst (s_axi_arburst),
    .m_axi_arvalid (s_axi_arvalid),
    .m_axi_arready (s_axi_arready),
    .m_axi_rid     (s_axi_rid),
    .m_axi_rdata   (s_axi_rdata),
    .m_axi_rresp   (s_axi_rresp),
    .m_axi_rlast   (s_axi_rlast),
    .m_axi_rvalid  (s_axi_rvalid),
    .m_axi_rready  (s_axi_rready)
  );

endmodule
