module cmb_cov #(
  parameter int ID_WIDTH = 4
) (
  input logic                clk,
  input logic                rst_n,
  input logic [ID_WIDTH-1:0] m_axi_awid,
  input logic [39:0]         m_axi_awaddr,
  input logic                m_axi_awvalid,
  input logic                m_axi_awready,
  input logic                m_axi_wvalid,
  input logic                m_axi_wready,
  input logic [ID_WIDTH-1:0] m_axi_bid,
  input logic [1:0]          m_axi_bresp,
  input logic                m_axi_bvalid,
  input logic                m_axi_bready,
  input logic [ID_WIDTH-1:0] m_axi_arid,
  input logic [39:0]         m_axi_araddr,
  input logic [7:0]          m_axi_arlen,
  input logic                m_axi_arvalid,
  input logic                m_axi_arready,
  input logic [ID_WIDTH-1:0] m_axi_rid,
  input logic [1:0]          m_axi_rresp,
  input logic                m_axi_rlast,
  input logic                m_axi_rvalid,
  input logic                m_axi_rready,
  input logic                psel,
  input logic                penable,
  input logic                pwrite,
  input logic [11:0]         paddr,
  input logic [31:0]         pwdata,
  input logic                pready
);

  localparam logic [7:0] OP_LAYER = 8'h01;
  localparam logic [7:0] OP_MERGE = 8'h02;

  localparam logic [11:0] REG_CTRL         = 12'h004;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [11:0] REG_RING_SIZE    = 12'h018;
  localparam logic [11:0] REG_RING_HEAD    = 12'h01c;
  localparam logic [11:0] REG_ERR_CAUSE    = 12'h02c;

  typedef enum int {
    PHASE_FETCH,
    PHASE_AHEAD,
    PHASE_LOAD,
    PHASE_DISPATCH,
    PHASE_FIRE,
    PHASE_STORE,
    PHASE_MERGE
  } phase_e;

  // Abort and reset are placed by what the ports show at that moment, so dispatch and fire appear
  // together as compute.
  typedef enum int {
    STOP_IDLE,
    STOP_FETCH,
    STOP_LOAD,
    STOP_COMPUTE,
    STOP_STORE,
    STOP_MERGE,
    STOP_HALTED
  } stop_phase_e;

  typedef struct {
    logic [7:0]      opcode;
    longint unsigned descriptor;
    longint unsigned read_at;
    bit              decoded;
    longint unsigned region_low;
    longint unsigned region_high;
    longint unsigned table_low;
    longint unsigned descriptor_at;
    longint unsigned last_response;
    bit              sampled;
  } command_t;

  // CASE KNOWLEDGE
  string           case_dir;
  longint unsigned ring_base;
  int unsigned     ring_size;
  bit              started;
  bit              halted;
  longint unsigned last_cause;
  longint unsigned kept_cause;  // ERR_CAUSE kept by an abort while halted
  command_t        commands[int unsigned];
  int unsigned     last_slot;
  longint unsigned expected_causes[$];
  longint unsigned error_at[16];
  longint unsigned aw_open[16][$];
  int unsigned     reads_open[16];
  int unsigned     writes_open[16];
  logic            rst_seen;
  longint unsigned irq_at;  // last rise of irq
  bit              irq_high;
  bit              trace;  // +COV_TRACE prints the samples
  bit              stalled[80];

  // SAMPLED FIELDS
  int unsigned     mode;
  int unsigned     kernel;
  int unsigned     stride;
  int unsigned     weight;
  int unsigned     act;
  int unsigned     pool;
  int unsigned     order;
  int unsigned     merge_op;
  bit              carry;
  bit              halo;
  bit              strips;
  bit              joined;
  bit              slices;
  bit              streamed;
  int unsigned     cause_phase;
  int unsigned     stop_kind;
  int unsigned     stop_phase;
  int unsigned     channel;

  // COVERGROUPS
  covergroup cg_conv;
    cp_kernel: coverpoint kernel {bins k3 = {3}; bins k5 = {5}; bins k7 = {7};}
    cp_stride: coverpoint stride {bins s1 = {1}; bins s2 = {2};}
    cp_weight: coverpoint weight {bins int8 = {8}; bins int4 = {4};}
    cp_act: coverpoint act {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
    cp_pool: coverpoint pool {bins none = {0}; bins max2 = {1}; bins max3 = {2}; bins avg2 = {5}; bins avg3 = {6};}
    cp_order: coverpoint order {bins row = {0}; bins chan = {1};}
    x_config: cross cp_kernel, cp_stride, cp_weight, cp_act, cp_pool, cp_order;
  endgroup

  covergroup cg_pw;
    cp_stride: coverpoint stride {bins s1 = {1}; bins s2 = {2};}
    cp_weight: coverpoint weight {bins int8 = {8}; bins int4 = {4};}
    cp_act: coverpoint act {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
    cp_pool: coverpoint pool {bins none = {0}; bins max2 = {1}; bins max3 = {2}; bins avg2 = {5}; bins avg3 = {6};}
    cp_order: coverpoint order {bins row = {0}; bins chan = {1};}
    x_config: cross cp_stride, cp_weight, cp_act, cp_pool, cp_order;
  endgroup

  // FC takes neither stride 2 nor pooling.
  covergroup cg_dw;
    cp_stride: coverpoint stride {bins s1 = {1}; bins s2 = {2};}
    cp_weight: coverpoint weight {bins int8 = {8}; bins int4 = {4};}
    cp_act: coverpoint act {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
    cp_pool: coverpoint pool {bins none = {0}; bins max2 = {1}; bins max3 = {2}; bins avg2 = {5}; bins avg3 = {6};}
    cp_order: coverpoint order {bins row = {0}; bins chan = {1};}
    x_config: cross cp_stride, cp_weight, cp_act, cp_pool, cp_order;
  endgroup

  covergroup cg_fc;
    cp_weight: coverpoint weight {bins int8 = {8}; bins int4 = {4};}
    cp_act: coverpoint act {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
    cp_order: coverpoint order {bins row = {0}; bins chan = {1};}
    x_config: cross cp_weight, cp_act, cp_order;
  endgroup

  covergroup cg_merge;
    cp_op: coverpoint merge_op {bins add = {0}; bins gap_events = {1}; bins gap_dense = {2};}
    cp_act: coverpoint act {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
    cp_order: coverpoint order {bins row = {0}; bins chan = {1};}
    x_config: cross cp_op, cp_act, cp_order;
  endgroup

  // Streamed weights apply to CONV and PW only.
  covergroup cg_tiling;
    cp_mode: coverpoint mode {bins conv = {0}; bins pw = {1}; bins dw = {2};}
    cp_carry: coverpoint carry {bins carry = {1};}
    cp_halo: coverpoint halo {bins halo = {1};}
    cp_strips: coverpoint strips {bins strips = {1};}
    cp_joined: coverpoint joined {bins joined = {1};}
    cp_slices: coverpoint slices {bins slices = {1};}
    cp_streamed: coverpoint streamed {bins streamed = {1};}
    x_carry: cross cp_mode, cp_carry;
    x_halo: cross cp_mode, cp_halo;
    x_strips: cross cp_mode, cp_strips;
    x_joined: cross cp_mode, cp_joined;
    x_slices: cross cp_mode, cp_slices;
    x_streamed: cross cp_mode, cp_streamed;
  endgroup

  // Only the pairs that can occur are bins, because crosses here cannot leave out combinations.
  // No cause is raised in dispatch, and a PARAM error is raised by fire as it loads the parameters.
  covergroup cg_error;
    cp_cause_phase: coverpoint cause_phase {
      bins slverr_fetch = {(32'h01 << 3) | PHASE_FETCH};
      bins slverr_ahead = {(32'h01 << 3) | PHASE_AHEAD};
      bins slverr_load = {(32'h01 << 3) | PHASE_LOAD};
      bins slverr_store = {(32'h01 << 3) | PHASE_STORE};
      bins slverr_merge = {(32'h01 << 3) | PHASE_MERGE};
      bins decerr_fetch = {(32'h02 << 3) | PHASE_FETCH};
      bins decerr_ahead = {(32'h02 << 3) | PHASE_AHEAD};
      bins decerr_load = {(32'h02 << 3) | PHASE_LOAD};
      bins decerr_store = {(32'h02 << 3) | PHASE_STORE};
      bins decerr_merge = {(32'h02 << 3) | PHASE_MERGE};
      bins opcode_fetch = {(32'h03 << 3) | PHASE_FETCH};
      bins opcode_ahead = {(32'h03 << 3) | PHASE_AHEAD};
      bins desc_mode_fetch = {(32'h10 << 3) | PHASE_FETCH};
      bins desc_mode_ahead = {(32'h10 << 3) | PHASE_AHEAD};
      bins desc_shape_fetch = {(32'h11 << 3) | PHASE_FETCH};
      bins desc_shape_ahead = {(32'h11 << 3) | PHASE_AHEAD};
      bins desc_acc_fetch = {(32'h12 << 3) | PHASE_FETCH};
      bins desc_acc_ahead = {(32'h12 << 3) | PHASE_AHEAD};
      bins desc_tile_fetch = {(32'h13 << 3) | PHASE_FETCH};
      bins desc_tile_ahead = {(32'h13 << 3) | PHASE_AHEAD};
      bins desc_carry_fetch = {(32'h14 << 3) | PHASE_FETCH};
      bins desc_carry_ahead = {(32'h14 << 3) | PHASE_AHEAD};
      bins desc_strip_fetch = {(32'h15 << 3) | PHASE_FETCH};
      bins desc_strip_ahead = {(32'h15 << 3) | PHASE_AHEAD};
      bins desc_weights_fetch = {(32'h16 << 3) | PHASE_FETCH};
      bins desc_weights_ahead = {(32'h16 << 3) | PHASE_AHEAD};
      bins desc_buffer_fetch = {(32'h17 << 3) | PHASE_FETCH};
      bins desc_buffer_ahead = {(32'h17 << 3) | PHASE_AHEAD};
      bins desc_order_fetch = {(32'h18 << 3) | PHASE_FETCH};
      bins desc_order_ahead = {(32'h18 << 3) | PHASE_AHEAD};
      bins desc_groups_fetch = {(32'h19 << 3) | PHASE_FETCH};
      bins desc_groups_ahead = {(32'h19 << 3) | PHASE_AHEAD};
      bins desc_merge_fetch = {(32'h1a << 3) | PHASE_FETCH};
      bins param_fire = {(32'h1b << 3) | PHASE_FIRE};
      bins ibuf_load = {(32'h20 << 3) | PHASE_LOAD};
      bins ibuf_merge = {(32'h20 << 3) | PHASE_MERGE};
      bins out_store = {(32'h21 << 3) | PHASE_STORE};
      bins out_merge = {(32'h21 << 3) | PHASE_MERGE};
    }
  endgroup

  covergroup cg_stop;
    cp_kind: coverpoint stop_kind {bins abort = {0}; bins reset = {1};}
    cp_phase: coverpoint stop_phase {
      bins idle = {STOP_IDLE};
      bins fetch = {STOP_FETCH};
      bins load = {STOP_LOAD};
      bins compute = {STOP_COMPUTE};
      bins store = {STOP_STORE};
      bins merge = {STOP_MERGE};
      bins halted = {STOP_HALTED};
    }
    x_stop: cross cp_kind, cp_phase;
  endgroup

  covergroup cg_backpressure;
    cp_channel: coverpoint channel {
      bins ar_commands = {0};
      bins ar_weights = {1};
      bins ar_pointers = {2};
      bins ar_packets = {3};
      bins ar_dense = {4};
      bins aw_packets = {24};
      bins aw_pointers = {25};
      bins aw_dense = {26};
      bins w = {32};
      bins r_commands = {48};
      bins r_weights = {49};
      bins r_pointers = {50};
      bins r_packets = {51};
      bins r_dense = {52};
      bins b_packets = {72};
      bins b_pointers = {73};
      bins b_dense = {74};
    }
  endgroup

  cg_conv         conv_cov = new;
  cg_pw           pw_cov = new;
  cg_dw           dw_cov = new;
  cg_fc           fc_cov = new;
  cg_merge        merge_cov = new;
  cg_tiling       tiling_cov = new;
  cg_error        error_cov = new;
  cg_stop         stop_cov = new;
  cg_backpressure backpressure_cov = new;

  // CASE FILE
  // ERR_CAUSE reads follow the expect lines of the case in order, so each read takes the next expected value.
  initial begin
    int              fd;
    string           text;
    string           word;
    string           label;
    logic [11:0]     offset;
    longint unsigned value;
    longint unsigned mask;

    ring_base  = 0;
    ring_size  = 0;
    started    = 1'b0;
    halted     = 1'b0;
    last_cause = 0;
    kept_cause = 0;
    last_slot  = 0;
    rst_seen   = 1'b0;
    irq_at     = 0;
    irq_high   = 1'b0;
    trace      = $test$plusargs("COV_TRACE");
    foreach (error_at[id]) error_at[id] = 0;
    if ($value$plusargs("CASE=%s", case_dir)) begin
      fd = $fopen({case_dir, "/case.txt"}, "r");
      if (fd != 0) begin
        while ($fgets(text, fd) != 0) begin
          if ($sscanf(text, "%s %h %h %h %s", word, offset, value, mask, label) == 5 && word == "expect"
              && offset == REG_ERR_CAUSE)
            expected_causes.push_back(value & mask);
        end
        $fclose(fd);
      end
    end
  end

  // DESCRIPTORS
  function automatic logic [31:0] memory_word(longint unsigned addr, int unsigned index);
    logic [127:0] line = tb_top.u_mem.read_line(addr + 64'(16 * (64'(index) / 4)));
    return line[32*(index%4)+:32];
  endfunction

  function automatic longint unsigned memory_address(longint unsigned addr, int unsigned index);
    return {24'h0, memory_word(addr, index + 1)[7:0], memory_word(addr, index)};
  endfunction

  function automatic void decode_layer(int unsigned index);
    logic [31:0] control = memory_word(commands[index].descriptor, 0);
    logic [31:0] sizes = memory_word(commands[index].descriptor, 4);
    logic [31:0] tiles = memory_word(commands[index].descriptor, 5);
    logic [31:0] input_list = memory_word(commands[index].descriptor, 6);
    logic [31:0] channels = memory_word(commands[index].descriptor, 3);
    int unsigned slice_channels;

    commands[index].table_low   = memory_address(commands[index].descriptor, 19);
    commands[index].region_low  = memory_address(commands[index].descriptor, 21);
    commands[index].region_high = commands[index].region_low + 64'(memory_word(commands[index].descriptor, 23));

    mode   = 32'(control[1:0]);
    kernel = 32'(control[4:2]);
    stride = control[5] ? 2 : 1;
    weight = control[9] ? 4 : 8;
    act    = 32'(control[11:10]);
    pool   = (control[13:12] == 2'd0) ? 0 : 32'(control[13:12]) + (control[14] ? 4 : 0);
    order  = 32'(control[15]);

    slice_channels = (mode == 1) ? 32'(tiles[23:19]) * 32'(tiles[29:24]) : 576;
    carry    = control[8];
    halo     = !control[8] && (16'(tiles[15:8]) < sizes[31:16]);
    strips   = 16'(tiles[7:0]) < sizes[15:0];
    joined   = input_list[19:16] > 4'd1;
    slices   = 32'(channels[31:16]) > slice_channels;
    streamed = memory_word(commands[index].descriptor, 8)[23:16] != 8'd0;
  endfunction

  function automatic void decode_merge(int unsigned index);
    logic [31:0] control = memory_word(commands[index].descriptor, 0);

    commands[index].table_low   = memory_address(commands[index].descriptor, 8);
    commands[index].region_low  = memory_address(commands[index].descriptor, 10);
    commands[index].region_high = commands[index].region_low + 64'(memory_word(commands[index].descriptor, 12));

    merge_op = 32'(control[1:0]);
    act      = 32'(control[3:2]);
    order    = 32'(control[4]);
  endfunction

  // Packets go to the output region, pointer entries and the dense vector to the table, which is taken to be
  // the nearest table below the address.
  function automatic int owner(int unsigned id, longint unsigned addr);
    int              found = -1;
    longint unsigned nearest = 0;
    foreach (commands[index]) begin
      if (!commands[index].decoded) continue;
      if (id == 8 && addr >= commands[index].region_low && addr < commands[index].region_high) found = index;
      if (id != 8 && addr >= commands[index].table_low && commands[index].table_low >= nearest) begin
        nearest = commands[index].table_low;
        found   = index;
      end
    end
    return found;
  endfunction

  // A layer counts as run once a write of its own output is accepted, so layers refused by a check are
  // left out.
  function automatic void sample_command(int unsigned index);
    if (commands[index].opcode == OP_MERGE) begin
      decode_merge(index);
      merge_cov.sample();
      return;
    end
    decode_layer(index);
    case (mode)
      0: conv_cov.sample();
      1: pw_cov.sample();
      2: dw_cov.sample();
      default: fc_cov.sample();
    endcase
    if (mode != 3) tiling_cov.sample();
  endfunction

  // ERRORS
  function automatic bit found_ahead(int unsigned slot, longint unsigned found_at);
    int unsigned previous = (slot == 0) ? ring_size - 1 : slot - 1;
    if (!commands.exists(previous) || commands[previous].opcode != OP_LAYER) return 1'b0;
    return found_at < commands[previous].last_response;
  endfunction

  function automatic void sample_error(longint unsigned value);
    int unsigned     cause = 32'(value[7:0]);
    int unsigned     source = 32'(value[11:8]);
    int unsigned     slot = 32'(value[31:16]);
    bit              merge;
    longint unsigned found_at;
    phase_e          phase;

    if (!commands.exists(slot)) begin
      $display("COVERAGE error %h of slot %0d has no fetched command to place it", value, slot);
      return;
    end
    merge    = commands[slot].opcode == OP_MERGE;
    found_at = (cause <= 2) ? error_at[source] : commands[slot].descriptor_at;
    if (cause == 3) found_at = commands[slot].read_at;

    if (cause <= 2 && source == 0) phase = found_ahead(slot, found_at) ? PHASE_AHEAD : PHASE_FETCH;
    else if (cause <= 2 && merge) phase = PHASE_MERGE;
    else if (cause <= 2 && source == 1) phase = found_ahead(slot, found_at) ? PHASE_AHEAD : PHASE_LOAD;
    else if (cause <= 2 && source < 8) phase = PHASE_LOAD;
    else if (cause <= 2) phase = PHASE_STORE;
    else if (cause < 'h1b) phase = found_ahead(slot, found_at) ? PHASE_AHEAD : PHASE_FETCH;
    else if (cause == 'h1b) phase = PHASE_FIRE;
    else if (cause == 'h20) phase = merge ? PHASE_MERGE : PHASE_LOAD;
    else phase = merge ? PHASE_MERGE : PHASE_STORE;

    cause_phase = (cause << 3) | phase;
    error_cov.sample();
    if (trace) $display("COVERAGE error cause %02h phase %s", cause, phase.name());
  endfunction

  // ABORT AND RESET
  // A layer without traffic is computing until an interrupt follows its descriptor fetch. The interrupt is
  // tracked here, because the testbench drops its own record at the reset edge that this is sampled on.
  function automatic bit running();
    if (!commands.exists(last_slot) || !commands[last_slot].decoded) return 1'b0;
    return irq_at <= commands[last_slot].descriptor_at;
  endfunction

  function automatic void sample_stop_phase(stop_phase_e phase);
    stop_phase = phase;
    stop_cov.sample();
    if (trace) $display("COVERAGE stop %s %s", stop_kind == 0 ? "abort" : "reset", phase.name());
  endfunction

  function automatic void sample_stop(int unsigned kind);
    int unsigned reads = 0;
    int unsigned writes = 0;
    bit          merge = commands.exists(last_slot) && commands[last_slot].opcode == OP_MERGE;
    bit          placed = 1'b0;

    for (int id = 1; id < 8; id++) reads += reads_open[id];
    for (int id = 8; id < 16; id++) writes += writes_open[id];
    stop_kind = kind;

    if (halted) begin
      sample_stop_phase(STOP_HALTED);
      return;
    end
    if (merge && (reads != 0 || writes != 0)) begin
      sample_stop_phase(STOP_MERGE);
      return;
    end
    if (reads_open[0] != 0) begin
      sample_stop_phase(STOP_FETCH);
      placed = 1'b1;
    end
    if (reads != 0) begin
      sample_stop_phase(STOP_LOAD);
      placed = 1'b1;
    end
    if (writes != 0) begin
      sample_stop_phase(STOP_STORE);
      placed = 1'b1;
    end
    if (!placed) begin
      sample_stop_phase(running() ? STOP_COMPUTE : STOP_IDLE);
    end
  endfunction

  function automatic void sample_backpressure(int unsigned stalled_channel);
    channel = stalled_channel;
    backpressure_cov.sample();
    if (trace && !stalled[channel]) $display("COVERAGE stall on channel %0d", channel);
    stalled[channel] = 1'b1;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    logic [127:0]    line;
    longint unsigned addr;
    longint unsigned value;
    int unsigned     slot;
    int              index;

    rst_seen <= rst_n;

    if (rst_n !== 1'b1) begin
      if (rst_seen === 1'b1 && started) sample_stop(1);
      foreach (reads_open[id]) reads_open[id] = 0;
      foreach (writes_open[id]) writes_open[id] = 0;
      foreach (aw_open[id]) aw_open[id].delete();
      commands.delete();
      halted     = 1'b0;
      kept_cause = 0;
    end else begin
      if (tb_top.irq === 1'b1 && !irq_high) irq_at = tb_top.cycle;
      irq_high = tb_top.irq === 1'b1;

      // APB
      if (psel && penable && pready && pwrite) begin
        case (paddr)
          REG_RING_BASE_LO: ring_base = {24'h0, ring_base[39:32], pwdata[31:4], 4'h0};
          REG_RING_BASE_HI: ring_base = {24'h0, pwdata[7:0], ring_base[31:0]};
          REG_RING_SIZE:    ring_size = 32'(pwdata[15:0]);
          REG_RING_HEAD:    started = 1'b1;
          REG_CTRL: begin
            if (pwdata[1]) begin
              sample_stop(0);
              if (halted) kept_cause = last_cause;
              halted = 1'b0;
            end else if (pwdata[2]) begin
              halted = 1'b0;
            end
          end
          default: ;
        endcase
      end
      if (psel && penable && pready && !pwrite && paddr == REG_ERR_CAUSE && expected_causes.size() != 0) begin
        value = expected_causes.pop_front();
        if (value[7:0] != 8'h0 && value != kept_cause) begin
          last_cause = value;
          kept_cause = 0;
          sample_error(value);
          halted = 1'b1;
        end
      end

      // READS
      if (m_axi_arvalid && m_axi_arready) begin
        reads_open[m_axi_arid]++;
        if (m_axi_arid == '0) begin
          for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
            addr = 64'(m_axi_araddr) + 64'(16 * beat);
            if (ring_size != 0 && addr >= ring_base && addr < ring_base + 64'(16 * ring_size)) begin
              slot = 32'((addr - ring_base) >> 4);
              line = tb_top.u_mem.read_line(addr);
              commands[slot] = '{opcode: line[7:0], descriptor: {24'h0, line[71:32]}, read_at: tb_top.cycle, decoded: 1'b0,
                                 region_low: 0, region_high: 0, table_low: 0, descriptor_at: 0,
                                 last_response: 0, sampled: 1'b0};
            end
          end
          foreach (commands[entry]) begin
            if ((commands[entry].opcode == OP_LAYER || commands[entry].opcode == OP_MERGE)
                && commands[entry].descriptor == 64'(m_axi_araddr)) begin
              commands[entry].descriptor_at = tb_top.cycle;
              if (commands[entry].opcode == OP_LAYER) decode_layer(entry);
              else decode_merge(entry);
              commands[entry].decoded = 1'b1;
              last_slot = entry;
            end
          end
        end
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp != 2'b00) error_at[m_axi_rid] = tb_top.cycle;
        if (m_axi_rlast && reads_open[m_axi_rid] != 0) reads_open[m_axi_rid]--;
      end

      // WRITES
      if (m_axi_awvalid && m_axi_awready) begin
        writes_open[m_axi_awid]++;
        aw_open[m_axi_awid].push_back(64'(m_axi_awaddr));
        index = owner(32'(m_axi_awid), 64'(m_axi_awaddr));
        if (index >= 0 && !commands[index].sampled) begin
          sample_command(index);
          commands[index].sampled = 1'b1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != 2'b00) error_at[m_axi_bid] = tb_top.cycle;
        if (writes_open[m_axi_bid] != 0) writes_open[m_axi_bid]--;
        if (aw_open[m_axi_bid].size() != 0) begin
          index = owner(32'(m_axi_bid), aw_open[m_axi_bid].pop_front());
          if (index >= 0) commands[index].last_response = tb_top.cycle;
        end
      end

      // BACK-PRESSURE
      if (m_axi_arvalid && !m_axi_arready) begin
        sample_backpressure(32'(m_axi_arid));
      end
      if (m_axi_awvalid && !m_axi_awready) begin
        sample_backpressure(16 + 32'(m_axi_awid));
      end
      if (m_axi_wvalid && !m_axi_wready) begin
        sample_backpressure(32);
      end
      if (m_axi_rvalid && !m_axi_rready) begin
        sample_backpressure(48 + 32'(m_axi_rid));
      end
      if (m_axi_bvalid && !m_axi_bready) begin
        sample_backpressure(64 + 32'(m_axi_bid));
      end
    end
  end

endmodule
