// Unit testbench of the command processor.
// The reference model computes in int and longint and narrows into the job fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_cmdproc;
  import cmb_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_CTRL = 12'h004;
  localparam logic [11:0] R_STATUS = 12'h008;
  localparam logic [11:0] R_RING_BASE_LO = 12'h010;
  localparam logic [11:0] R_RING_BASE_HI = 12'h014;
  localparam logic [11:0] R_RING_SIZE = 12'h018;
  localparam logic [11:0] R_RING_HEAD = 12'h01C;
  localparam logic [11:0] R_RING_TAIL = 12'h020;
  localparam logic [11:0] R_IRQ_STATUS = 12'h024;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] R_ERR_CAUSE = 12'h02C;
  localparam logic [11:0] R_ERR_ADDR_LO = 12'h030;
  localparam logic [11:0] R_ERR_ADDR_HI = 12'h034;
  localparam logic [11:0] R_LAST_TAG = 12'h038;
  localparam logic [11:0] R_CNT_CYCLES = 12'h040;
  localparam logic [11:0] R_CNT_EVENTS = 12'h044;
  localparam logic [11:0] R_CNT_MACS_LO = 12'h048;
  localparam logic [11:0] R_CNT_MACS_HI = 12'h04C;
  localparam logic [11:0] R_CNT_STALL_HAZARD = 12'h050;
  localparam logic [11:0] R_CNT_STALL_INPUT = 12'h054;
  localparam logic [11:0] R_CNT_STALL_OUTPUT = 12'h058;
  localparam logic [11:0] R_CNT_STALL_WEIGHT = 12'h05C;
  localparam logic [11:0] R_CNT_LAYERS = 12'h060;
  localparam logic [11:0] R_CNT_STALL_BLOCK = 12'h064;

  localparam int NUM_REGS = 24;
  localparam logic [11:0] REG_ADDR[NUM_REGS] = '{
      R_ID,
      R_CTRL,
      R_STATUS,
      R_RING_BASE_LO,
      R_RING_BASE_HI,
      R_RING_SIZE,
      R_RING_HEAD,
      R_RING_TAIL,
      R_IRQ_STATUS,
      R_IRQ_ENABLE,
      R_ERR_CAUSE,
      R_ERR_ADDR_LO,
      R_ERR_ADDR_HI,
      R_LAST_TAG,
      R_CNT_CYCLES,
      R_CNT_EVENTS,
      R_CNT_MACS_LO,
      R_CNT_MACS_HI,
      R_CNT_STALL_HAZARD,
      R_CNT_STALL_INPUT,
      R_CNT_STALL_OUTPUT,
      R_CNT_STALL_WEIGHT,
      R_CNT_LAYERS,
      R_CNT_STALL_BLOCK
  };
  localparam logic [31:0] REG_RESET[NUM_REGS] = '{
      32'h434D_4201,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_CLEAR = 32'h4;
  localparam logic [31:0] ST_BUSY = 32'h1;
  localparam logic [31:0] ST_HALTED = 32'h2;
  localparam logic [31:0] ST_ABORTING = 32'h4;
  localparam logic [31:0] IRQ_CMD = 32'h1;
  localparam logic [31:0] IRQ_ERROR = 32'h2;
  localparam logic [31:0] IRQ_ABORTED = 32'h4;

  localparam logic [39:0] RING_ADDR = 40'h01_0000_1000;
  localparam logic [39:0] DESC_AREA = 40'h02_0000_0000;

  // CLOCK AND RESET
  // Cycles are numbered by the models: cycle n is the one that ends at the n-th rising edge.
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT AND MODELS
  cmb_apb_if apb ();
  cmb_dma_ctl_if dma ();
  cmb_tile_if tile ();
  cmb_fire_if fire ();
  cmb_merge_if merge ();
  cmb_desc_t       desc;
  cmb_geom_t       geom;
  logic            flush;
  logic            flush_dispatch;
  logic            flush_fire;
  logic            irq;
  logic            store_active;
  logic            fire_records;
  logic      [8:0] stage_macs;

  cmb_cmdproc dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb       (apb),
      .dma       (dma),
      .tile      (tile),
      .fire      (fire),
      .merge     (merge),
      .stage_macs(stage_macs),
      .desc      (desc),
      .geom      (geom),
      .flush_dma     (flush),
      .flush_ingest  (),
      .flush_merge   (),
      .flush_dispatch(flush_dispatch),
      .flush_wstage  (),
      .flush_pe_array(),
      .flush_fire    (flush_fire),
      .irq       (irq)
  );

  cmdproc_dma_model u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .store_release(fire_records),
      .store_active (store_active),
      .dma          (dma)
  );

  cmdproc_disp_model u_disp (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush_dispatch),
      .dw        (desc.ctrl.mode == MODE_DW),
      .tile      (tile),
      .stage_macs(stage_macs)
  );

  cmdproc_fire_model u_fire (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush_fire),
      .store_active(store_active),
      .records_out (fire_records),
      .fire        (fire)
  );

  // RESULTS
  int    test_errors;
  int    passed;
  int    failed;
  string test_name;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      $error("%s: FAIL %s", test_name, what);
      test_errors++;
    end
  endfunction

  function automatic void check_eq(input longint actual, input longint expected, input string what);
    check(actual == expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
    $display("[%0t] test %s", $time, name);
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      passed++;
      $display("[%0t] %s: PASS", $time, test_name);
    end else begin
      failed++;
      $display("[%0t] %s: FAILED with %0d errors", $time, test_name, test_errors);
    end
  endtask

  // READ DATA OUTSIDE READS
  // prdata must be zero except in the access phase of a read.
  always @(posedge clk) begin
    if (rst_n && !(apb.psel && apb.penable && !apb.pwrite) && (apb.prdata !== '0)) begin
      check(1'b0, $sformatf("prdata 0x%0h outside the access phase of a read", apb.prdata));
    end
  end

  // JOBS TAKEN WITH A DONE OF THEIR KIND
  int take_at_done[6];

  always @(posedge clk) begin
    if (rst_n && dma.job_valid && dma.job_ready && dma.done_valid
        && (dma.job.kind == dma.done.kind)) begin
      take_at_done[int'(dma.job.kind)]++;
    end
  end

  // APB DRIVER
  // Requests change on the falling edge, so they never race the DUT's sampling edge.
  initial begin
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = write ? wdata : '0;
    apb.pstrb   = write ? strb : '0;
    @(negedge clk);
    apb.penable = 1'b1;
    waited      = 0;
    forever begin
      @(posedge clk);
      if (apb.pready === 1'b1) break;
      waited++;
      if (waited > 100) begin
        check(0, $sformatf("APB access to %03h never completed", addr));
        break;
      end
    end
    rdata  = apb.prdata;
    slverr = apb.pslverr;
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit          slverr;
    apb_access(1'b1, addr, data, strb, unused, slverr);
    check(!slverr, $sformatf("PSLVERR on write to %03h", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    check(!slverr, $sformatf("PSLVERR on read of %03h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, value, $sformatf("%s (register %03h)", what, addr));
  endtask

  // RESET
  task automatic do_reset(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(apb.pready === 1'b0, "PREADY high in reset");
    end
    rst_n = 1'b1;
    // rst_n is sampled high at the next edge; PREADY stays low up to that edge
    check(apb.pready === 1'b0, "PREADY high in the cycle reset ends");
    u_dma.log_q.delete();
    u_dma.flushes      = 0;
    u_dma.flushes_busy = 0;
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    dut.u_merge.clear_totals();
    @(negedge clk);
  endtask

  // LAYER DESCRIPTOR
  typedef struct {
    int          mode;
    int          k;
    int          s2;
    int          pad;
    int          carry;
    int          int4;
    int          act;
    int          pool;
    int          pool_avg;
    int          chan_major;
    int          in_dense;
    int          in_chan_major;
    int          relu6;
    int          in_w;
    int          in_h;
    int          in_c;
    int          out_c;
    int          out_w;
    int          out_h;
    int          tile_w;
    int          tile_h;
    int          ge;
    int          gg;
    int          pf;
    int          in_strip_w;
    int          in_band;
    int          in_join;
    int          in_slices;
    int          out_band;
    int          ibuf_bank;
    int          ibuf_log2;
    int          ring_bank;
    int          ring_log2;
    int          weight_sub;
    int          weight_base;
    int          param_base;
    int          weight_words;
    int          param_words;
    int          blocks;
    int          block_channels;
    int          fc_ptr_base;
    int          fc_entry_base;
    longint      fc_inputs;
    logic [39:0] dense_addr;
    logic [39:0] weight_addr;
    logic [39:0] param_addr;
    logic [39:0] in_ptab;
    logic [39:0] out_ptab;
    logic [39:0] out_region;
    logic [31:0] out_region_bytes;
    int          poke_word;         // a word to OR poke_value into, or -1
    logic [31:0] poke_value;
  } layer_t;

  // A 12x10 3x3 layer in two strips of carry tiles
  function automatic layer_t base_layer();
    layer_t l;
    l.mode = 0;
    l.k = 3;
    l.s2 = 0;
    l.pad = 1;
    l.carry = 1;
    l.int4 = 0;
    l.act = 1;
    l.pool = 0;
    l.pool_avg = 0;
    l.chan_major = 0;
    l.in_dense = 0;
    l.in_chan_major = 0;
    l.relu6 = 0;
    l.in_w = 12;
    l.in_h = 10;
    l.in_c = 16;
    l.out_c = 64;
    l.out_w = 12;
    l.out_h = 10;
    l.tile_w = 6;
    l.tile_h = 3;
    l.ge = 0;
    l.gg = 0;
    l.pf = 0;
    l.in_strip_w = 6;
    l.in_band = 1;
    l.in_join = 1;
    l.in_slices = 1;
    l.out_band = 1;
    l.ibuf_bank = 0;
    l.ibuf_log2 = 1;
    l.ring_bank = 8;
    l.ring_log2 = 2;
    l.weight_sub = 0;
    l.weight_base = 0;
    l.param_base = 128;
    l.weight_words = 16;
    l.param_words = 1;
    l.blocks = 0;
    l.block_channels = 0;
    l.fc_ptr_base = 0;
    l.fc_entry_base = 0;
    l.fc_inputs = 0;
    l.dense_addr = 40'h07_0000_0000;
    l.weight_addr = 40'h03_0000_0000;
    l.param_addr = 40'h03_0001_0000;
    l.in_ptab = 40'h04_0000_0000;
    l.out_ptab = 40'h05_0000_0000;
    l.out_region = 40'h06_0000_0000;
    l.out_region_bytes = 32'h0010_0000;
    l.poke_word = -1;
    l.poke_value = '0;
    return l;
  endfunction

  // A 12x10 1x1 layer of 160 channels in three groups of five PEs, two strips of 6x4 tiles
  function automatic layer_t pw_layer();
    layer_t l;
    l          = base_layer();
    l.mode     = 1;
    l.k        = 1;
    l.pad      = 0;
    l.carry    = 0;
    l.out_c    = 160;
    l.tile_w   = 6;
    l.tile_h   = 4;
    l.ge       = 3;
    l.gg       = 5;
    l.pf       = 32;
    l.in_band  = 0;
    l.out_band = 0;
    return l;
  endfunction

  // An FC layer of 100 neurons on an 8x4 input in two storage strips
  function automatic layer_t fc_layer();
    layer_t l;
    l               = base_layer();
    l.mode          = 3;
    l.k             = 1;
    l.pad           = 0;
    l.carry         = 0;
    l.in_w          = 8;
    l.in_h          = 4;
    l.out_c         = 100;
    l.out_w         = 1;
    l.out_h         = 1;
    l.tile_w        = 0;
    l.tile_h        = 0;
    l.in_strip_w    = 4;
    l.in_join       = 2;
    l.in_band       = 1;
    l.out_band      = 0;
    l.fc_inputs     = 400;
    l.fc_ptr_base   = 0;
    l.fc_entry_base = 50;
    l.weight_words  = 120;
    l.param_base    = 128;
    l.param_words   = 9;
    return l;
  endfunction

  // A 12x10 depthwise layer of 64 channels in two strips of carry tiles. Its input buffer
  // fields lie outside the event banks, which DW does not read.
  function automatic layer_t dw_layer();
    layer_t l;
    l           = base_layer();
    l.mode      = 2;
    l.in_c      = 64;
    l.out_c     = 64;
    l.ibuf_bank = 24;
    l.ibuf_log2 = 3;
    l.ring_bank = 16;
    l.ring_log2 = 2;
    l.weight_words = 9;
    return l;
  endfunction

  typedef logic [31:0] words_t[32];

  function automatic words_t pack_layer(input layer_t l);
    words_t w;
    foreach (w[i]) w[i] = '0;
    w[0]  = 32'(l.mode) | (32'(l.k) << 2) | (32'(l.s2) << 5) | (32'(l.pad) << 6)
            | (32'(l.carry) << 8) | (32'(l.int4) << 9) | (32'(l.act) << 10) | (32'(l.pool) << 12)
            | (32'(l.pool_avg) << 14) | (32'(l.chan_major) << 15) | (32'(l.in_dense) << 16)
            | (32'(l.in_chan_major) << 17) | (32'(l.relu6) << 24);
    w[2] = 32'(l.in_w) | (32'(l.in_h) << 16);
    w[3] = 32'(l.in_c) | (32'(l.out_c) << 16);
    w[4] = 32'(l.out_w) | (32'(l.out_h) << 16);
    w[5]  = 32'(l.tile_w) | (32'(l.tile_h) << 8) | (32'(l.ge) << 16) | (32'(l.gg) << 19)
            | (32'(l.pf) << 24);
    w[6]  = 32'(l.in_strip_w) | (32'(l.in_band) << 12) | (32'(l.in_join) << 16)
            | (32'(l.in_slices) << 24);
    w[7] = 32'(l.out_band);
    w[8] = 32'(l.block_channels) | (32'(l.blocks) << 16);
    w[10] = 32'(l.ibuf_bank) | (32'(l.ibuf_log2) << 5) | (32'(l.ring_bank) << 8)
            | (32'(l.ring_log2) << 13);
    w[11] = 32'(l.weight_sub) | (32'(l.weight_base) << 8) | (32'(l.param_base) << 16);
    w[12] = 32'(l.weight_words) | (32'(l.param_words) << 16);
    w[13] = l.weight_addr[31:0];
    w[14] = 32'(l.weight_addr[39:32]);
    w[15] = l.param_addr[31:0];
    w[16] = 32'(l.param_addr[39:32]);
    w[17] = l.in_ptab[31:0];
    w[18] = 32'(l.in_ptab[39:32]);
    w[19] = l.out_ptab[31:0];
    w[20] = 32'(l.out_ptab[39:32]);
    w[21] = l.out_region[31:0];
    w[22] = 32'(l.out_region[39:32]);
    w[23] = l.out_region_bytes;
    w[24] = l.dense_addr[31:0];
    w[25] = 32'(l.dense_addr[39:32]);
    w[28] = 32'(l.fc_ptr_base) | (32'(l.fc_entry_base) << 8);
    w[29] = 32'(l.fc_inputs);
    if (l.poke_word >= 0) w[l.poke_word] = w[l.poke_word] | l.poke_value;
    return w;
  endfunction

  function automatic void place_words(input logic [39:0] addr, input words_t w, input int beats);
    for (int b = 0; b < beats; b++) begin
      u_dma.write_beat(addr + 40'(16 * b), {w[4*b+3], w[4*b+2], w[4*b+1], w[4*b]});
    end
  endfunction

  // COMMAND RING
  logic [39:0] ring_base;
  int          ring_size;
  int          ring_head;

  task automatic ring_init(input logic [39:0] base, input int size);
    ring_base = base;
    ring_size = size;
    ring_head = 0;
    wr(R_RING_BASE_LO, base[31:0]);
    wr(R_RING_BASE_HI, 32'(base[39:32]));
    wr(R_RING_SIZE, 32'(size));
  endtask

  function automatic logic [39:0] slot_addr(input int slot);
    return ring_base + 40'(16 * slot);
  endfunction

  // Writes the command into the slot at the head; the head register is written separately.
  function automatic int put_cmd(input logic [7:0] opcode, input logic [15:0] tag,
                                 input logic [39:0] addr);
    int slot;
    slot = ring_head;
    u_dma.write_beat(slot_addr(slot), {32'd0, 24'd0, addr[39:32], addr[31:0], tag, 8'd0, opcode});
    ring_head = (ring_head + 1) % ring_size;
    return slot;
  endfunction

  task automatic push_cmd(input logic [7:0] opcode, input logic [15:0] tag, input logic [39:0] addr,
                          output int slot);
    slot = put_cmd(opcode, tag, addr);
    wr(R_RING_HEAD, 32'(ring_head));
  endtask

  task automatic wait_tail(input int value, input int limit = 20000);
    logic [31:0] data;
    int          polls;
    polls = 0;
    forever begin
      rd(R_RING_TAIL, data);
      if (data == 32'(value)) break;
      polls++;
      if (polls * 4 > limit) begin
        check(0, $sformatf("RING_TAIL stays %0d, expected %0d", data, value));
        break;
      end
    end
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value,
                             input int limit = 20000);
    logic [31:0] data;
    int          polls;
    polls = 0;
    forever begin
      rd(R_STATUS, data);
      if ((data & mask) == value) break;
      polls++;
      if (polls * 4 > limit) begin
        check(0, $sformatf("STATUS %0h never matched %0h under mask %0h", data, value, mask));
        break;
      end
    end
  endtask

  // REFERENCE MODEL
  function automatic int cdiv(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int imin(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint imax64(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // Output-channel slices of a layer
  function automatic int layer_slices(input layer_t l);
    if (l.mode == 3) return 1;
    if (l.mode == 1) return cdiv(l.out_c, l.gg * l.pf);
    return cdiv(l.out_c, 576);
  endfunction

  // Filter groups of a slice's tile jobs
  function automatic int slice_groups(input layer_t l, input int slice);
    if (l.mode == 1 || l.mode == 3) return 1;
    return cdiv(imin(576, l.out_c - 576 * slice), 64);
  endfunction

  function automatic cmb_geom_t expect_geom(input layer_t l);
    cmb_geom_t g;
    int        rows;
    int        cols;
    int        slices;
    g             = '0;
    g.passes      = (l.k == 5) ? 4 : (l.k == 7) ? 9 : 1;
    g.passes_x    = (l.k == 5) ? 2 : (l.k == 7) ? 3 : 1;
    slices        = layer_slices(l);
    g.slices      = 8'(slices);
    g.groups      = 4'((l.mode == 0 || l.mode == 2) ? imin(9, cdiv(l.out_c, 64)) : 1);
    g.groups_last = 4'(slice_groups(l, slices - 1));
    rows          = l.tile_h + ((l.pool == 2) ? 1 : 0);
    cols          = l.tile_w + ((l.pool == 2) ? 1 : 0);
    g.tile_w3     = 6'(cdiv(cols, 3));
    g.group_words = 5'(cdiv(rows, 3) * cdiv(cols, 3));
    g.strips      = 16'((l.mode == 3) ? 1 : cdiv(l.out_w, l.tile_w));
    g.tiles       = 16'((l.mode == 3) ? 1 : cdiv(l.out_h, l.tile_h));
    g.pooled_h    = 16'((l.pool == 1) ? l.out_h / 2 : (l.pool == 2) ? cdiv(l.out_h, 2) : l.out_h);
    g.pooled_w    = 16'((l.pool == 1) ? l.out_w / 2 : (l.pool == 2) ? cdiv(l.out_w, 2) : l.out_w);
    g.in_strips   = 16'(cdiv(l.in_w, l.in_strip_w));
    // storage strips of the output list, ceil(pooled width / output strip width)
    if (l.mode == 3) g.out_strips = 16'd1;
    else if (l.pool == 0) g.out_strips = g.strips;
    else g.out_strips = 16'(cdiv(int'(g.pooled_w), l.tile_w / 2));
    return g;
  endfunction

  // Input tile of carry row y: the tile that holds its topmost output.
  function automatic int carry_tile(input layer_t l, input int y);
    int s;
    int a;
    int top;
    s   = l.s2 ? 2 : 1;
    a   = y + l.pad - l.k + 1;
    top = (a <= 0) ? 0 : cdiv(a, s);
    return imin(cdiv(l.out_h, l.tile_h) - 1, top / l.tile_h);
  endfunction

  // Storage tiles of a work unit: output rows after pooling whose window starts in the tile.
  function automatic int pooled_rows(input layer_t l, input int row0, input int body);
    int count;
    count = 0;
    if (l.pool == 0) return body;
    for (int py = 0; 2 * py < l.out_h; py++) begin
      if (l.pool == 1) begin
        if ((2 * py >= row0) && (2 * py + 1 <= row0 + body - 1)) count++;
      end else begin
        if ((2 * py >= row0) && (2 * py <= row0 + body - 1)) count++;
      end
    end
    return count;
  endfunction

  typedef struct {
    bit            dw;
    logic [7:0]    param_base;
    logic [15:0]   param_words;
    cmb_dma_job_t  dma_q[$];
    int            unit_tile[$];  // input tile index of each work unit
    cmb_tile_job_t tile_q[$];
    cmb_fire_job_t fire_q[$];
  } expect_t;

  function automatic void expect_layer(input layer_t l, input logic [39:0] slot,
                                       input logic [39:0] desc_addr, output expect_t e);
    cmb_dma_job_t j;
    cmb_tile_job_t tj;
    cmb_fire_job_t fj;
    int s;
    int strips;
    int tiles;
    int slices;
    int unit;
    int itile;
    int right_halo;
    bit fc;
    fc         = (l.mode == 3);
    e.dw       = (l.mode == 2);
    s          = l.s2 ? 2 : 1;
    strips     = fc ? 1 : cdiv(l.out_w, l.tile_w);
    tiles      = fc ? 1 : cdiv(l.out_h, l.tile_h);
    slices     = layer_slices(l);
    right_halo = l.k - 1 - l.pad - (s - 1);

    j          = '0;
    j.kind     = JOB_FETCH;
    j.addr     = slot;
    j.beats    = 8'd1;
    e.dma_q.push_back(j);
    j = '0;
    j.kind = JOB_FETCH;
    j.addr = desc_addr;
    j.beats = 8'd8;
    e.dma_q.push_back(j);
    j = '0;
    j.kind = JOB_WLOAD;
    j.addr = l.weight_addr;
    j.words = 16'(l.weight_words);
    j.image_pes = 5'((l.mode == 1) ? l.gg : 16);
    j.copies = 3'((l.mode == 1) ? l.ge : 1);
    j.sub = l.weight_sub[0];
    j.dst_addr = 8'(l.weight_base);
    e.dma_q.push_back(j);
    j.addr = l.param_addr;
    j.words = 16'(l.param_words);
    j.dst_addr = 8'(l.param_base);
    e.dma_q.push_back(j);
    e.param_base  = 8'(l.param_base);
    e.param_words = 16'(l.param_words);

    unit  = 0;
    itile = 0;
    for (int sj = 0; sj < strips; sj++) begin
      for (int t = 0; t < tiles; t++) begin
        int ext_r;
        int ext_c;
        int body_r;
        int body_c;
        int out_row;
        int out_col;
        int rows;
        int frame_row;
        int first;
        int last;
        // only the field widths of these reach the jobs
        // verilator lint_off UNUSEDSIGNAL
        int cols;
        int bank;
        // verilator lint_on UNUSEDSIGNAL
        ext_r   = (l.pool == 2 && t > 0) ? 1 : 0;
        ext_c   = (l.pool == 2 && sj > 0) ? 1 : 0;
        body_r  = fc ? 1 : imin(l.tile_h, l.out_h - t * l.tile_h);
        body_c  = fc ? 1 : imin(l.tile_w, l.out_w - sj * l.tile_w);
        out_row = fc ? 0 : t * l.tile_h - ext_r;
        out_col = fc ? 0 : sj * l.tile_w - ext_c;
        rows    = body_r + ext_r;
        cols    = body_c + ext_c;
        if (fc) begin
          // the whole input list in one tile
          frame_row = 0;
          first     = 0;
          last      = l.in_h - 1;
        end else if (l.carry) begin
          // a tile that owns no input row gets the empty range where its rows would start
          first = -1;
          last  = -1;
          for (int y = 0; y < l.in_h; y++) begin
            if (carry_tile(l, y) < t) last = y;
            if ((carry_tile(l, y) == t) && (first < 0)) first = y;
            if (carry_tile(l, y) == t) last = y;
          end
          if (first < 0) first = last + 1;
          frame_row = first;
        end else begin
          frame_row = out_row * s - l.pad;
          first     = imax(0, frame_row);
          last      = imin(l.in_h - 1, (out_row + rows - 1) * s - l.pad + l.k - 1);
        end
        // DW buffers are the lower and upper halves of the per-PE banks.
        if (e.dw) bank = itile % 2;
        else bank = l.ibuf_bank + ((itile % 2) ? (1 << l.ibuf_log2) : 0);

        j    = '0;
        if (l.in_dense) begin
          j.kind      = JOB_DLOAD;
          j.addr      = l.dense_addr;
          j.col_first = 16'(imax(0, out_col * s - l.pad));
          j.col_last  = 16'(imin(l.in_w - 1, (out_col + cols - 1) * s - l.pad + l.k - 1));
        end else begin
          j.kind        = JOB_ELOAD;
          j.addr        = l.in_ptab;
          j.strip_first = 16'(sj * l.in_join);
          j.strip_join  = 4'(l.in_join);
          j.strips      = 16'(cdiv(l.in_w, l.in_strip_w));
          j.slices      = 8'(l.in_slices);
          j.rows        = 16'(l.in_h);
          j.left_band   = (l.pad > 0) || (l.pool == 2);
          j.right_band  = (right_halo > 0);
        end
        j.row_first      = 16'(first);
        j.row_last       = 16'(last);
        j.frame_row      = 16'(frame_row);
        j.frame_col      = 16'(out_col * s - l.pad);
        j.buf_bank       = 5'(bank);
        j.buf_banks_log2 = e.dw ? 3'd0 : 3'(l.ibuf_log2);
        e.dma_q.push_back(j);

        for (int sl = 0; sl < slices; sl++) begin
          tj                = '0;
          tj.half           = unit[0];
          tj.first_of_layer = (unit == 0);
          tj.buf_bank       = 5'(bank);
          tj.buf_banks_log2 = e.dw ? 3'd0 : 3'(l.ibuf_log2);
          tj.frame_row      = 16'(frame_row);
          tj.frame_col      = 16'(out_col * s - l.pad);
          tj.out_row        = 16'(out_row);
          tj.out_col        = 16'(out_col);
          tj.rows           = 8'(rows);
          tj.cols           = 8'(cols);
          tj.slice          = 8'(sl);
          tj.groups         = 4'(slice_groups(l, sl));
          tj.spill          = l.carry && (t != tiles - 1);
          tj.wsub           = 1'(l.weight_sub);
          e.tile_q.push_back(tj);
          e.unit_tile.push_back(itile);

          fj = '0;
          fj.half    = unit[0];
          fj.out_row = 16'(out_row);
          fj.out_col = 16'(out_col);
          fj.rows    = 8'(rows);
          fj.cols    = 8'(cols);
          fj.slice   = 8'(sl);
          fj.groups  = 4'(slice_groups(l, sl));
          fj.strip   = 16'(sj);
          e.fire_q.push_back(fj);

          j      = '0;
          j.kind = JOB_ESTORE;
          j.addr = l.out_region;
          if (fc) j.records = 8'd1;
          else if (l.pool == 1 && body_c < 2) j.records = 8'd0;
          else j.records = 8'(pooled_rows(l, t * l.tile_h, body_r));
          j.first_of_layer = (unit == 0);
          e.dma_q.push_back(j);
          unit++;
        end
        itile++;
      end
    end
  endfunction

  // Overlap seen over all layers: event loads issued before the previous tile's last dispatch
  // done, and tile jobs given before the previous unit's fire done.
  int prefetched_loads;
  // Event loads taken while the one before them was still open
  int queued_loads;
  int early_dispatches;
  // Units that found their half, or a store slot, still held by the unit two back.
  int half_waits;
  int store_waits;
  // Tile jobs given while the layer's parameters were still loading
  int early_tiles;
  // DW tile jobs given while the previous job was still open
  int dw_open_overlaps;

  // Compares the logs of one layer with the model; job tags are the DUT's own choice. Jobs of
  // one kind keep their order, while jobs of different kinds overlap within these rules:
  // - a tile job follows its tile's event load done, the previous tile done and the fire
  //   done of the unit two back, whose half it takes;
  // - a fire job follows its unit's tile done and the previous fire done;
  // - a store follows its unit's fire job and the done of the store two back;
  // - an event load follows the previous load done and the last tile done of the tile two
  //   back, whose buffer it takes.
  task automatic check_layer_jobs(input expect_t e, input int dma_from);
    longint        load_cycle [$];
    longint        load_done  [$];
    logic   [15:0] load_events[$];
    longint        store_cycle[$];
    longint        store_done [$];
    int            last_unit  [$];  // last work unit of each input tile
    int            n;
    check_eq(u_dma.log_q.size() - dma_from, e.dma_q.size(), "DMA jobs of the layer");
    for (int k = 0; k < 6; k++) begin
      cmb_dma_job_t got [$];
      cmb_dma_job_t want[$];
      for (int i = dma_from; i < u_dma.log_q.size(); i++) begin
        if (int'(u_dma.log_q[i].job.kind) == k) begin
          got.push_back(u_dma.log_q[i].job);
          if (k == int'(JOB_ELOAD)) begin
            load_cycle.push_back(u_dma.log_q[i].cycle);
            load_done.push_back(u_dma.log_q[i].done_cycle);
            load_events.push_back(u_dma.log_q[i].events);
          end
          if (k == int'(JOB_ESTORE)) begin
            store_cycle.push_back(u_dma.log_q[i].cycle);
            store_done.push_back(u_dma.log_q[i].done_cycle);
          end
        end
      end
      foreach (e.dma_q[i]) if (int'(e.dma_q[i].kind) == k) want.push_back(e.dma_q[i]);
      check_eq(got.size(), want.size(), $sformatf("DMA jobs of kind %0d", k));
      n = imin(got.size(), want.size());
      for (int i = 0; i < n; i++) begin
        cmb_dma_job_t x;
        x     = want[i];
        x.tag = got[i].tag;
        if (got[i] !== x) begin
          check(0, $sformatf("DMA job %0d of kind %0d: got %p, expected %p", i, k, got[i], x));
        end
      end
    end

    // dispatch waits for the weights only, fire for the parameters too
    for (int i = dma_from; i < u_dma.log_q.size(); i++) begin
      if (u_dma.log_q[i].job.kind == JOB_WLOAD) begin
        bit params;
        params = (u_dma.log_q[i].job.dst_addr == e.param_base) && (u_dma.log_q[i].job.words
                                                                     == e.param_words);
        foreach (u_disp.log_q[u]) begin
          if (!params) begin
            check(u_disp.log_q[u].cycle > u_dma.log_q[i].done_cycle, $sformatf(
                  "tile job %0d before the weights were loaded", u));
          end else if (u_disp.log_q[u].cycle < u_dma.log_q[i].done_cycle) begin
            early_tiles++;
          end
        end
        if (params) begin
          foreach (u_fire.log_q[u]) begin
            check(u_fire.log_q[u].cycle > u_dma.log_q[i].done_cycle, $sformatf(
                  "fire job %0d before the parameters were loaded", u));
          end
        end
      end
    end

    check_eq(u_disp.log_q.size(), e.tile_q.size(), "tile jobs of the layer");
    check_eq(u_fire.log_q.size(), e.fire_q.size(), "fire jobs of the layer");
    n = imin(u_disp.log_q.size(), e.tile_q.size());
    n = imin(n, u_fire.log_q.size());
    n = imin(n, store_cycle.size());
    if (n < e.tile_q.size()) return;
    foreach (e.unit_tile[u]) begin
      if (e.unit_tile[u] >= last_unit.size()) last_unit.push_back(u);
      else last_unit[e.unit_tile[u]] = u;
    end
    if (last_unit.size() != load_cycle.size()) return;

    for (int u = 0; u < n; u++) begin
      cmb_tile_job_t x;
      int            t;
      longint        given;
      t        = e.unit_tile[u];
      x        = e.tile_q[u];
      // A DW job carries no event count, because its streams follow the loader's own.
      x.events = e.dw ? '0 : load_events[t];
      given    = u_disp.log_q[u].cycle;
      if (u_disp.log_q[u].job !== x) begin
        check(0, $sformatf("tile job %0d: got %p, expected %p", u, u_disp.log_q[u].job, x));
      end
      if (u_fire.log_q[u].job !== e.fire_q[u]) begin
        check(0, $sformatf("fire job %0d: got %p, expected %p", u, u_fire.log_q[u].job, e.fire_q[u]
              ));
      end

      // A DW job may run while its tile loads, once the load has been taken.
      if (e.dw) check(given > load_cycle[t], $sformatf("tile job %0d before its input load was taken", u));
      else check(given > load_done[t], $sformatf("tile job %0d before its input load done", u));
      // The DW dispatcher holds two open jobs, the others one.
      if (e.dw && u > 1) begin
        check(given > u_disp.log_q[u-2].done_cycle, $sformatf(
              "tile job %0d while two DW jobs were open", u));
      end
      if (e.dw && u > 0 && given < u_disp.log_q[u-1].done_cycle) dw_open_overlaps++;
      if (u > 0) begin
        if (!e.dw) begin
          check(given > u_disp.log_q[u-1].done_cycle, $sformatf(
                "tile job %0d before the previous tile done", u));
        end
        if (given < u_fire.log_q[u-1].done_cycle) early_dispatches++;
      end
      if (u > 1) begin
        check(given > u_fire.log_q[u-2].done_cycle, $sformatf(
              "tile job %0d before its half was fired", u));
        if (u_disp.log_q[u-1].done_cycle < u_fire.log_q[u-2].done_cycle) half_waits++;
      end

      check(u_fire.log_q[u].cycle > u_disp.log_q[u].done_cycle, $sformatf(
            "fire job %0d before its tile done", u));
      if (u > 0) begin
        check(u_fire.log_q[u].cycle > u_fire.log_q[u-1].done_cycle, $sformatf(
              "fire job %0d before the previous fire done", u));
      end

      check(store_cycle[u] > u_fire.log_q[u].cycle, $sformatf(
            "store of unit %0d before its fire job", u));
      if (u > 1) begin
        check(store_cycle[u] > store_done[u-2], $sformatf(
              "store of unit %0d while two stores were open", u));
        if (u_fire.log_q[u].cycle < store_done[u-2]) store_waits++;
      end
    end

    // The event loader holds two loads.
    foreach (load_cycle[t]) begin
      if (t > 0) begin
        if (load_cycle[t] < load_done[t-1]) queued_loads++;
        if (load_cycle[t] < u_disp.log_q[last_unit[t-1]].done_cycle) prefetched_loads++;
      end
      if (t > 1) begin
        check(load_cycle[t] > load_done[t-2], $sformatf(
              "input load %0d while two loads were open", t));
        check(load_cycle[t] > u_disp.log_q[last_unit[t-2]].done_cycle, $sformatf(
              "input load %0d before its buffer was free", t));
      end
    end
  endtask

  // Runs a layer from an empty ring slot to its completion and checks every job, the
  // geometry and the counters.
  task automatic run_layer(input layer_t l, input logic [15:0] tag, input logic [39:0] desc_addr);
    expect_t        e;
    words_t         w;
    int             slot;
    int             dma_from;
    longint         fetch_cycle;
    logic    [31:0] layers_before;
    logic    [31:0] data;
    logic    [31:0] macs_hi;
    w = pack_layer(l);
    place_words(desc_addr, w, 8);
    rd(R_CNT_LAYERS, layers_before);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    u_disp.clear_totals();
    u_fire.sum_output = 0;
    dma_from = u_dma.log_q.size();
    push_cmd(OP_LAYER, tag, desc_addr, slot);
    wait_tail((slot + 1) % ring_size, 200000);
    expect_layer(l, slot_addr(slot), desc_addr, e);
    check_layer_jobs(e, dma_from);

    // outputs held for the units
    check(
        desc === cmb_desc_t'({w[31], w[30], w[29], w[28], w[27], w[26], w[25], w[24], w[23],
                                w[22], w[21], w[20], w[19], w[18], w[17], w[16], w[15], w[14],
                                w[13], w[12], w[11], w[10], w[9], w[8], w[7], w[6], w[5], w[4],
                                w[3], w[2], w[1], w[0]}),
        "desc output differs from DRAM");
    check(geom === expect_geom(l), $sformatf("geom %p, expected %p", geom, expect_geom(l)));

    // counters
    fetch_cycle = (u_dma.log_q.size() > dma_from) ? u_dma.log_q[dma_from].cycle : 0;
    expect_reg(R_LAST_TAG, 32'(tag), "LAST_TAG after the layer");
    expect_reg(R_CNT_LAYERS, layers_before + 1, "CNT_LAYERS");
    // the layer completes once its last store and its last fire are done
    expect_reg(R_CNT_CYCLES, 32'(imax64(u_dma.last_store_done_cycle, u_fire.last_done_cycle)
                                 - fetch_cycle + 1), "CNT_CYCLES");
    expect_reg(R_CNT_EVENTS, 32'(u_disp.sum_events), "CNT_EVENTS");
    expect_reg(R_CNT_MACS_LO, u_disp.sum_macs[31:0], "CNT_MACS_LO");
    rd(R_CNT_MACS_HI, macs_hi);
    check_eq(macs_hi, u_disp.sum_macs[63:32], "CNT_MACS_HI");
    expect_reg(R_CNT_STALL_HAZARD, 32'(u_disp.sum_hazard), "CNT_STALL_HAZARD");
    expect_reg(R_CNT_STALL_INPUT, 32'(u_disp.sum_input), "CNT_STALL_INPUT");
    expect_reg(R_CNT_STALL_WEIGHT, 32'(u_disp.sum_weight), "CNT_STALL_WEIGHT");
    expect_reg(R_CNT_STALL_BLOCK, 32'(u_disp.sum_block), "CNT_STALL_BLOCK");
    expect_reg(R_CNT_STALL_OUTPUT, 32'(u_fire.sum_output), "CNT_STALL_OUTPUT");
    rd(R_STATUS, data);
    check_eq(data, 0, "STATUS after the layer");
  endtask

  // Expects the command in the slot to halt the ring with the cause and channel given.
  task automatic expect_halt(input int slot, input cmb_err_e cause, input cmb_chan_e chan,
                             input logic [39:0] addr, input string what);
    logic [31:0] data;
    wait_status(ST_HALTED, ST_HALTED);
    rd(R_STATUS, data);
    check_eq(data, ST_HALTED, {what, ": STATUS"});
    expect_reg(R_ERR_CAUSE, {16'(slot), 4'd0, 4'(chan), 8'(cause)}, {what, ": ERR_CAUSE"});
    expect_reg(R_ERR_ADDR_LO, addr[31:0], {what, ": ERR_ADDR_LO"});
    expect_reg(R_ERR_ADDR_HI, 32'(addr[39:32]), {what, ": ERR_ADDR_HI"});
    expect_reg(R_RING_TAIL, 32'(slot), {what, ": RING_TAIL stays on the failing command"});
    rd(R_IRQ_STATUS, data);
    check(data[1], {what, ": IRQ_STATUS.ERROR"});
  endtask

  // CLEAR counts the failing command as completed.
  task automatic clear_error(input int slot, input string what);
    logic [31:0] data;
    wr(R_IRQ_STATUS, IRQ_ERROR);
    wr(R_CTRL, CTRL_ENABLE | CTRL_CLEAR);
    wait_tail((slot + 1) % ring_size, 200);
    rd(R_STATUS, data);
    check_eq(data & ST_HALTED, 0, {what, ": HALTED after CLEAR"});
    expect_reg(R_ERR_CAUSE, 0, {what, ": ERR_CAUSE after CLEAR"});
  endtask

  // TESTS
  task automatic t_reset_values();
    logic [31:0] data;
    begin_test("reset_values");
    do_reset();
    for (int i = 0; i < NUM_REGS; i++) begin
      rd(REG_ADDR[i], data);
      check_eq(data, REG_RESET[i], $sformatf("reset value of %03h", REG_ADDR[i]));
    end
    check(irq === 1'b0, "irq after reset");
    check(flush === 1'b0, "flush after reset");
    check(dma.job_valid === 1'b0, "job offered after reset");
    end_test();
  endtask

  // An access whose access phase is the first cycle after the one in which reset is released
  task automatic t_first_cycle_access();
    begin_test("first_cycle_access");
    for (int kind = 0; kind < 2; kind++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      // setup phase in the cycle in which rst_n rises
      rst_n       = 1'b1;
      apb.psel    = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite  = (kind == 1);
      apb.paddr   = (kind == 1) ? R_IRQ_ENABLE : R_ID;
      apb.pwdata  = 32'h5;
      apb.pstrb   = (kind == 1) ? 4'hf : 4'h0;
      check(apb.pready === 1'b0, "PREADY high in the cycle reset ends");
      @(negedge clk);
      apb.penable = 1'b1;
      @(posedge clk);
      check(apb.pready === 1'b1, "PREADY low in the first access after reset");
      check(apb.pslverr === 1'b0, "PSLVERR in the first access after reset");
      if (kind == 0) check_eq(apb.prdata, 32'h434D_4201, "ID read in the first access");
      @(negedge clk);
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
      apb.pwrite  = 1'b0;
      if (kind == 1) expect_reg(R_IRQ_ENABLE, 32'h5, "IRQ_ENABLE written in the first access");
    end
    end_test();
  endtask

  task automatic t_register_access();
    logic [31:0] data;
    logic [31:0] saved[NUM_REGS];
    bit slverr;
    logic [11:0] unmapped[8] = '{
        12'h00C,
        12'h03C,
        12'h068,
        12'h06C,
        12'h0FC,
        12'h400,
        12'h800,
        12'hFFC
    };
    begin_test("register_access");
    do_reset();

    // control bits act before any ring is set up, so that nothing is fetched
    wr(R_CTRL, CTRL_ENABLE | CTRL_CLEAR);
    expect_reg(R_CTRL, CTRL_ENABLE, "CTRL.CLEAR reads zero");
    wr(R_CTRL, 32'hFFFF_FFF8);
    expect_reg(R_CTRL, 32'h0, "CTRL upper bits read zero");

    // read-write fields and their masks
    wr(R_RING_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(R_RING_BASE_LO, 32'hFFFF_FFF0, "RING_BASE_LO bits 3:0 read zero");
    wr(R_RING_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(R_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI is 8 bits");
    wr(R_RING_SIZE, 32'hFFFF_FFFF);
    expect_reg(R_RING_SIZE, 32'h0000_FFFF, "RING_SIZE is 16 bits");
    wr(R_RING_HEAD, 32'h0001_2345);
    expect_reg(R_RING_HEAD, 32'h0000_2345, "RING_HEAD is 16 bits");
    wr(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(R_IRQ_ENABLE, 32'h7, "IRQ_ENABLE is 3 bits");
    wr(R_IRQ_ENABLE, 32'h0);

    // byte strobes
    wr(R_RING_BASE_LO, 32'h1234_5670);
    wr(R_RING_BASE_LO, 32'hAABB_CCDD, 4'b0100);
    expect_reg(R_RING_BASE_LO, 32'h12BB_5670, "RING_BASE_LO with PSTRB 0100");
    wr(R_RING_SIZE, 32'h0000_0040);
    wr(R_RING_HEAD, 32'h0000_0021);
    wr(R_RING_HEAD, 32'h0000_FF05, 4'b0001);
    expect_reg(R_RING_HEAD, 32'h0000_0005, "RING_HEAD with PSTRB 0001");
    wr(R_RING_HEAD, 32'h0000_0100, 4'b0000);
    expect_reg(R_RING_HEAD, 32'h0000_0005, "RING_HEAD with no strobe");
    wr(R_IRQ_ENABLE, 32'h0000_0007, 4'b1110);
    expect_reg(R_IRQ_ENABLE, 32'h0, "IRQ_ENABLE with byte 0 not strobed");

    // ring rules
    wr(R_RING_HEAD, 32'h0000_0040);
    expect_reg(R_RING_HEAD, 32'h0000_0005, "RING_HEAD at RING_SIZE is ignored");
    wr(R_RING_HEAD, 32'h0000_003F);
    expect_reg(R_RING_HEAD, 32'h0000_003F, "RING_HEAD at RING_SIZE - 1");
    wr(R_RING_BASE_LO, 32'h0000_1000);
    expect_reg(R_RING_HEAD, 32'h0, "RING_BASE_LO write clears RING_HEAD");
    expect_reg(R_RING_TAIL, 32'h0, "RING_BASE_LO write clears RING_TAIL");

    // read-only registers ignore writes without error
    for (int i = 0; i < NUM_REGS; i++) rd(REG_ADDR[i], saved[i]);
    foreach (REG_ADDR[i]) begin
      if (REG_ADDR[i] inside {R_ID, R_STATUS, R_RING_TAIL, R_ERR_CAUSE, R_ERR_ADDR_LO,
                              R_ERR_ADDR_HI, R_LAST_TAG, R_CNT_CYCLES, R_CNT_EVENTS,
                              R_CNT_MACS_LO, R_CNT_MACS_HI, R_CNT_STALL_HAZARD,
                              R_CNT_STALL_INPUT, R_CNT_STALL_OUTPUT, R_CNT_STALL_WEIGHT,
                              R_CNT_LAYERS, R_CNT_STALL_BLOCK}) begin
        wr(REG_ADDR[i], 32'hFFFF_FFFF);
        expect_reg(REG_ADDR[i], saved[i], "read-only register after a write");
      end
    end

    // unmapped addresses
    for (int i = 0; i < NUM_REGS; i++) rd(REG_ADDR[i], saved[i]);
    foreach (unmapped[i]) begin
      apb_access(1'b0, unmapped[i], '0, '0, data, slverr);
      check(slverr, $sformatf("no PSLVERR on read of unmapped %03h", unmapped[i]));
      check_eq(data, 0, $sformatf("PRDATA of unmapped %03h", unmapped[i]));
      apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hf, data, slverr);
      check(slverr, $sformatf("no PSLVERR on write to unmapped %03h", unmapped[i]));
    end
    for (int i = 0; i < NUM_REGS; i++) begin
      expect_reg(REG_ADDR[i], saved[i], "register after unmapped writes");
    end

    // address bits 1:0 are ignored
    expect_reg(12'h003, 32'h434D_4201, "ID at offset 3");

    // W1C and the interrupt level; an abort while idle sets ABORTED
    wr(R_CTRL, CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 200);
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "IRQ_STATUS.ABORTED after an idle abort");
    check(irq === 1'b0, "irq with IRQ_ENABLE clear");
    wr(R_IRQ_ENABLE, IRQ_ABORTED);
    @(negedge clk);
    check(irq === 1'b1, "irq with ABORTED enabled");
    wr(R_IRQ_STATUS, 32'h0);
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "W1C write of zero");
    wr(R_IRQ_STATUS, IRQ_ABORTED, 4'b1110);
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "W1C write with byte 0 not strobed");
    wr(R_IRQ_STATUS, IRQ_CMD | IRQ_ERROR);
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "W1C of other bits");
    wr(R_IRQ_STATUS, IRQ_ABORTED);
    expect_reg(R_IRQ_STATUS, 32'h0, "W1C of ABORTED");
    @(negedge clk);
    check(irq === 1'b0, "irq after W1C");
    wr(R_IRQ_ENABLE, 32'h0);
    end_test();
  endtask

  // irq leaves a flop of its own, a cycle behind IRQ_STATUS and IRQ_ENABLE. A write returns at
  // the falling edge after its access edge, where the register already holds the new value.
  task automatic t_irq_register();
    begin_test("irq_register");
    do_reset();
    wr(R_CTRL, CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 200);
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "IRQ_STATUS.ABORTED after an idle abort");

    // enable, then clear the status
    wr(R_IRQ_ENABLE, IRQ_ABORTED);
    check(irq === 1'b0, "irq in the cycle after IRQ_ENABLE is written");
    @(negedge clk);
    check(irq === 1'b1, "irq two cycles after IRQ_ENABLE is written");
    wr(R_IRQ_STATUS, IRQ_ABORTED);
    check(irq === 1'b1, "irq in the cycle after the W1C");
    @(negedge clk);
    check(irq === 1'b0, "irq two cycles after the W1C");

    // disable with the status set
    wr(R_CTRL, CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 200);
    @(negedge clk);
    check(irq === 1'b1, "irq with ABORTED set again");
    wr(R_IRQ_ENABLE, 32'h0);
    check(irq === 1'b1, "irq in the cycle after IRQ_ENABLE is cleared");
    @(negedge clk);
    check(irq === 1'b0, "irq two cycles after IRQ_ENABLE is cleared");

    // reset clears it at the first edge
    wr(R_IRQ_ENABLE, IRQ_ABORTED);
    repeat (2) @(negedge clk);
    check(irq === 1'b1, "irq before reset");
    rst_n = 1'b0;
    @(negedge clk);
    check(irq === 1'b0, "irq after the first edge of reset");
    do_reset(2);
    check(irq === 1'b0, "irq after reset");
    end_test();
  endtask

  task automatic t_ring_wrap();
    int          slot;
    int          fetches;
    int          expect_slot[$];
    logic [31:0] data;
    begin_test("ring_wrap");
    do_reset();
    ring_init(RING_ADDR, 3);
    wr(R_IRQ_ENABLE, IRQ_CMD);
    wr(R_CTRL, CTRL_ENABLE);
    for (int round = 0; round < 4; round++) begin
      int n;
      n = (round == 0) ? 2 : 1 + (round % 2);
      for (int c = 0; c < n; c++) begin
        slot = put_cmd((c % 2) ? OP_BARRIER : OP_INTERRUPT, 16'(16'h100 + 2 * round + c), '0);
        expect_slot.push_back(slot);
      end
      wr(R_RING_HEAD, 32'(ring_head));
      wait_tail(ring_head, 2000);
      expect_reg(R_LAST_TAG, 32'(16'h100 + 2 * round + n - 1), "LAST_TAG after a batch");
      expect_reg(R_RING_HEAD, 32'(ring_head), "RING_HEAD unchanged by the block");
    end
    rd(R_IRQ_STATUS, data);
    check_eq(data & IRQ_CMD, IRQ_CMD, "IRQ_STATUS.CMD after INTERRUPT commands");
    check(irq === 1'b1, "irq with CMD enabled");

    // every command slot is fetched once, in ring order with wrap
    fetches = 0;
    foreach (u_dma.log_q[i]) begin
      if (u_dma.log_q[i].job.kind == JOB_FETCH) begin
        if (fetches < expect_slot.size()) begin
          check_eq(u_dma.log_q[i].job.addr, slot_addr(expect_slot[fetches]), $sformatf(
                   "fetch %0d address", fetches));
          check_eq(u_dma.log_q[i].job.beats, 1, "command fetch beats");
        end
        fetches++;
      end else begin
        check(0, "a job other than a fetch for BARRIER or INTERRUPT");
      end
    end
    check_eq(fetches, expect_slot.size(), "command fetches");
    check(expect_slot[2] == 2 && expect_slot[3] == 0, "test did not wrap the ring");
    wr(R_RING_HEAD, 32'd3);
    expect_reg(R_RING_HEAD, 32'(ring_head), "RING_HEAD of RING_SIZE ignored");
    end_test();
  endtask

  // INTERRUPT raises irq only once the layer before it has completed, and with the tail
  // and the tag already showing the INTERRUPT as completed.
  task automatic t_barrier_interrupt_order();
    layer_t        l;
    int            slot_barrier;
    int            slot_irq;
    longint        irq_cycle;
    longint        barrier_fetch;
    longint        irq_fetch;
    logic   [15:0] tail_at_irq;
    logic   [15:0] tag_at_irq;
    words_t        w;
    begin_test("barrier_interrupt_order");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_IRQ_ENABLE, IRQ_CMD);
    wr(R_CTRL, CTRL_ENABLE);
    l = base_layer();
    w = pack_layer(l);
    place_words(DESC_AREA, w, 8);
    void'(put_cmd(OP_LAYER, 16'h0011, DESC_AREA));
    slot_barrier = put_cmd(OP_BARRIER, 16'h0022, '0);
    slot_irq     = put_cmd(OP_INTERRUPT, 16'h0033, '0);
    irq_cycle    = -1;
    fork
      begin
        wr(R_RING_HEAD, 32'(ring_head));
      end
      begin
        int limit;
        limit = 0;
        while (irq !== 1'b1 && limit < 100000) begin
          @(negedge clk);
          limit++;
        end
        // seen at the falling edge, so it is high in the cycle after the last rising edge
        if (irq === 1'b1) irq_cycle = u_dma.cycle + 1;
        tail_at_irq = dut.u_regs.ring_tail_q;
        tag_at_irq  = dut.u_regs.last_tag_q;
      end
    join
    check(irq_cycle >= 0, "irq never rose");
    check_eq(tail_at_irq, slot_irq + 1, "RING_TAIL when irq rises");
    check_eq(tag_at_irq, 16'h0033, "LAST_TAG when irq rises");
    check(u_dma.last_store_done_cycle < irq_cycle, "irq before the layer's last store");
    barrier_fetch = -1;
    irq_fetch     = -1;
    foreach (u_dma.log_q[i]) begin
      if (u_dma.log_q[i].job.kind == JOB_FETCH && u_dma.log_q[i].job.addr == slot_addr(
              slot_barrier
          ))
        barrier_fetch = u_dma.log_q[i].cycle;
      if (u_dma.log_q[i].job.kind == JOB_FETCH && u_dma.log_q[i].job.addr == slot_addr(slot_irq))
        irq_fetch = u_dma.log_q[i].cycle;
    end
    // The BARRIER may be read ahead while the layer runs, but nothing past it.
    check(barrier_fetch >= 0, "BARRIER never fetched");
    check(irq_fetch > u_dma.last_store_done_cycle, "INTERRUPT fetched before the layer completed");
    check(irq_fetch > barrier_fetch, "INTERRUPT fetched before the BARRIER");
    end_test();
  endtask

  task automatic t_bad_opcode();
    logic [7:0] opcodes[3] = '{8'h00, 8'h05, 8'hFF};
    int         slot;
    begin_test("bad_opcode");
    do_reset();
    ring_init(RING_ADDR, 4);
    wr(R_CTRL, CTRL_ENABLE);
    foreach (opcodes[i]) begin
      push_cmd(opcodes[i], 16'(16'h0A0 + i), '0, slot);
      expect_halt(slot, ERR_BAD_OPCODE, CHAN_NONE, '0, $sformatf("opcode %02h", opcodes[i]));
      clear_error(slot, $sformatf("opcode %02h", opcodes[i]));
    end
    check_eq(u_dma.flushes, 3, "one flush per error");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    push_cmd(OP_INTERRUPT, 16'h0BEE, '0, slot);
    wait_tail(ring_head, 2000);
    expect_reg(R_LAST_TAG, 32'h0BEE, "a clean command after CLEAR");
    end_test();
  endtask

  // One field of a valid descriptor broken at a time
  typedef struct {
    string    name;
    layer_t   layer;
    cmb_err_e code;
  } desc_case_t;

  function automatic void add_case(ref desc_case_t cases[$], input string name, input layer_t l,
                                   input cmb_err_e code);
    desc_case_t c;
    c.name  = name;
    c.layer = l;
    c.code  = code;
    cases.push_back(c);
  endfunction

  function automatic void desc_cases(ref desc_case_t cases[$]);
    layer_t b;
    layer_t p;
    layer_t f;
    layer_t d;
    layer_t l;
    b   = base_layer();
    // mode, kernel, stride, padding, pooling, activation and reserved fields
    l   = b;
    l.k = 4;
    add_case(cases, "CONV kernel 4", l, ERR_DESC_MODE);
    l = b;
    l.pad = 3;
    add_case(cases, "pad above K-1", l, ERR_DESC_MODE);
    l = b;
    l.pool = 3;
    add_case(cases, "pooling 3", l, ERR_DESC_MODE);
    l = b;
    l.act = 3;
    add_case(cases, "activation 3", l, ERR_DESC_MODE);
    l = b;
    l.act = 2;
    l.relu6 = 0;
    add_case(cases, "ReLU6 code zero", l, ERR_DESC_MODE);
    l = b;
    l.mode = 3;
    l.k = 1;
    l.pad = 0;
    l.int4 = 1;
    l.carry = 1;
    add_case(cases, "INT4 FC with carry", l, ERR_DESC_MODE);
    l = b;
    l.mode = 2;
    l.k = 5;
    add_case(cases, "DW kernel 5", l, ERR_DESC_MODE);
    l = b;
    l.poke_word = 1;
    l.poke_value = 32'h1;
    add_case(cases, "reserved word 1", l, ERR_DESC_MODE);
    l = b;
    l.poke_word = 0;
    l.poke_value = 32'h0010_0000;
    add_case(cases, "reserved bit in word 0", l, ERR_DESC_MODE);
    l = b;
    l.poke_word = 14;
    l.poke_value = 32'h100;
    add_case(cases, "reserved bits of word 14", l, ERR_DESC_MODE);
    l = b;
    l.poke_word = 31;
    l.poke_value = 32'h8000_0000;
    add_case(cases, "reserved word 31", l, ERR_DESC_MODE);
    // output size and zero sizes
    l = b;
    l.out_h = 9;
    add_case(cases, "out_h not from in_h", l, ERR_DESC_SHAPE);
    l = b;
    l.out_w = 13;
    add_case(cases, "out_w not from in_w", l, ERR_DESC_SHAPE);
    l = b;
    l.in_c = 0;
    add_case(cases, "in_c zero", l, ERR_DESC_SHAPE);
    l = b;
    l.out_c = 4097;
    add_case(cases, "out_c over 4096", l, ERR_DESC_SHAPE);
    // accumulator capacity
    l = b;
    l.out_c = 576;
    l.tile_w = 12;
    l.in_strip_w = 12;
    add_case(cases, "9 groups x 4 words", l, ERR_DESC_ACC);
    l = b;
    l.carry = 0;
    l.out_c = 128;
    l.tile_h = 9;
    l.tile_w = 24;
    add_case(cases, "2 groups x 24 words", l, ERR_DESC_ACC);
    // input frame
    l = b;
    l.carry = 0;
    l.tile_h = 31;
    add_case(cases, "halo tile of 33 rows", l, ERR_DESC_TILE);
    l = b;
    l.k = 5;
    l.pad = 0;
    l.out_w = 8;
    l.out_h = 6;
    l.tile_w = 3;
    l.in_strip_w = 3;
    l.tile_h = 30;
    add_case(cases, "carry tile of 34 rows", l, ERR_DESC_TILE);
    l = b;
    l.s2 = 1;
    l.out_w = 6;
    l.out_h = 5;
    l.tile_w = 64;
    l.in_strip_w = 128;
    l.carry = 0;
    add_case(cases, "tile of 129 columns", l, ERR_DESC_TILE);
    // carry geometry
    l = b;
    l.tile_h = 4;
    add_case(cases, "carry tile_h not a multiple of 3", l, ERR_DESC_CARRY);
    l = b;
    l.k = 7;
    l.pad = 3;
    add_case(cases, "carry tile_h below K-1", l, ERR_DESC_CARRY);
    l = b;
    l.pool = 1;
    l.tile_w = 6;
    add_case(cases, "carry tile_h odd under 2x2 pooling", l, ERR_DESC_CARRY);
    l = b;
    l.pool = 2;
    l.tile_h = 6;
    add_case(cases, "carry with 3x3 pooling", l, ERR_DESC_CARRY);
    l = b;
    l.out_c = 640;
    add_case(cases, "carry with two slices", l, ERR_DESC_CARRY);
    // strips and bands
    l = b;
    l.in_strip_w = 5;
    add_case(cases, "strip width", l, ERR_DESC_STRIP);
    l = b;
    l.in_band = 0;
    add_case(cases, "band below the left halo", l, ERR_DESC_STRIP);
    l = b;
    l.pad = 0;
    l.out_w = 10;
    l.out_h = 8;
    add_case(cases, "band below the right halo", l, ERR_DESC_STRIP);
    l = b;
    l.pad = 0;
    l.in_w = 8;
    l.out_w = 6;
    l.out_h = 8;
    add_case(cases, "one strip with a storage strip right of it", l, ERR_DESC_STRIP);
    l = b;
    l.in_strip_w = 2;
    l.in_join = 3;
    l.in_band = 2;
    add_case(cases, "input strips narrower than two bands", l, ERR_DESC_STRIP);
    l = b;
    l.tile_w = 4;
    l.in_strip_w = 4;
    l.out_band = 3;
    add_case(cases, "output strips narrower than two bands", l, ERR_DESC_STRIP);
    // weights and parameters
    l = b;
    l.weight_base = 250;
    l.param_base = 0;
    l.param_words = 1;
    add_case(cases, "weights past word 255", l, ERR_DESC_WEIGHTS);
    l = b;
    l.param_base = 10;
    add_case(cases, "parameters over the weights", l, ERR_DESC_WEIGHTS);
    l = b;
    l.param_base = 255;
    l.param_words = 2;
    add_case(cases, "parameters past word 255", l, ERR_DESC_WEIGHTS);
    // buffers
    l = b;
    l.ibuf_bank = 26;
    add_case(cases, "input buffers past bank 27", l, ERR_DESC_BUFFER);
    l = b;
    l.ring_bank = 2;
    add_case(cases, "ring over the input buffers", l, ERR_DESC_BUFFER);
    l = b;
    l.ring_bank = 24;
    l.ring_log2 = 3;
    add_case(cases, "ring past bank 27", l, ERR_DESC_BUFFER);
    l = b;
    l.ring_log2 = 4;
    add_case(cases, "ring of 16 banks", l, ERR_DESC_BUFFER);
    l = b;
    l.out_c = 576;
    l.ring_log2 = 0;
    add_case(cases, "ring shorter than an output row", l, ERR_DESC_BUFFER);
    // order and pooling
    l = b;
    l.carry = 0;
    l.pool = 1;
    l.tile_h = 4;
    l.tile_w = 5;
    l.in_strip_w = 5;
    add_case(cases, "odd tile under pooling", l, ERR_DESC_ORDER);
    // groups and slices
    l = b;
    l.in_slices = 0;
    add_case(cases, "in_slices zero", l, ERR_DESC_GROUPS);
    l = b;
    l.mode = 1;
    l.k = 1;
    l.pad = 0;
    l.carry = 0;
    l.ge = 2;
    l.gg = 9;
    l.pf = 4;
    l.in_band = 0;
    l.out_w = 12;
    l.out_h = 10;
    add_case(cases, "PW E x G of 18", l, ERR_DESC_GROUPS);
    // two failing checks report the first of the table
    l = b;
    l.act = 3;
    l.out_h = 9;
    add_case(cases, "mode and shape", l, ERR_DESC_MODE);
    l = b;
    l.out_h = 9;
    l.out_c = 576;
    l.tile_w = 12;
    add_case(cases, "shape and capacity", l, ERR_DESC_SHAPE);
    l = b;
    l.carry = 0;
    l.tile_h = 31;
    l.out_c = 128;
    add_case(cases, "capacity and frame", l, ERR_DESC_ACC);
    l = b;
    l.tile_h = 32;
    add_case(cases, "frame and carry", l, ERR_DESC_TILE);
    l = b;
    l.tile_h = 4;
    l.in_strip_w = 5;
    add_case(cases, "carry and strip", l, ERR_DESC_CARRY);
    l = b;
    l.in_strip_w = 5;
    l.weight_base = 250;
    add_case(cases, "strip and weights", l, ERR_DESC_STRIP);
    l = b;
    l.param_base = 10;
    l.ring_bank = 2;
    add_case(cases, "weights and buffers", l, ERR_DESC_WEIGHTS);
    l = b;
    l.carry = 0;
    l.pool = 1;
    l.tile_h = 4;
    l.tile_w = 5;
    l.in_strip_w = 5;
    l.ring_bank = 2;
    add_case(cases, "buffers and order", l, ERR_DESC_BUFFER);
    l = b;
    l.carry = 0;
    l.pool = 1;
    l.tile_h = 4;
    l.tile_w = 5;
    l.in_strip_w = 5;
    l.in_slices = 0;
    add_case(cases, "order and groups", l, ERR_DESC_ORDER);
    // PW limits
    p   = pw_layer();
    l   = p;
    l.k = 3;
    add_case(cases, "PW kernel 3", l, ERR_DESC_MODE);
    l = p;
    l.pad = 1;
    add_case(cases, "PW padding 1", l, ERR_DESC_MODE);
    l = p;
    l.s2 = 1;
    add_case(cases, "PW stride 2 with the stride-1 size", l, ERR_DESC_SHAPE);
    l = p;
    l.ge = 1;
    l.tile_w = 6;
    l.tile_h = 5;
    add_case(cases, "PW tile of 30 positions for one group", l, ERR_DESC_ACC);
    l = p;
    l.ge = 1;
    l.tile_w = 6;
    l.tile_h = 6;
    l.pool = 1;
    add_case(cases, "PW 9 pooling windows for one group", l, ERR_DESC_ACC);
    l = p;
    l.ge = 1;
    l.gg = 8;
    l.tile_w = 6;
    l.tile_h = 4;
    l.pool = 2;
    add_case(cases, "PW 3x3 pooling tile of 5 x 7 positions", l, ERR_DESC_ACC);
    l = p;
    l.s2 = 1;
    l.in_w = 130;
    l.out_w = 65;
    l.out_h = 5;
    l.tile_w = 65;
    l.tile_h = 1;
    l.in_strip_w = 130;
    l.ge = 4;
    l.gg = 4;
    l.pf = 8;
    add_case(cases, "PW stride-2 tile of 129 columns", l, ERR_DESC_TILE);
    l = p;
    l.in_strip_w = 12;
    add_case(cases, "PW strip width", l, ERR_DESC_STRIP);
    l = p;
    l.ge = 1;
    l.gg = 16;
    l.pf = 36;
    l.out_c = 576;
    l.tile_h = 4;
    l.tile_w = 6;
    l.ring_log2 = 0;
    add_case(cases, "PW ring shorter than a row of 576 channels", l, ERR_DESC_BUFFER);
    l = p;
    l.chan_major = 1;
    add_case(cases, "PW channel-major with three groups", l, ERR_DESC_ORDER);
    l = p;
    l.ge = 0;
    add_case(cases, "PW E of zero", l, ERR_DESC_GROUPS);
    l = p;
    l.ge = 5;
    l.gg = 2;
    add_case(cases, "PW E of 5", l, ERR_DESC_GROUPS);
    l = p;
    l.gg = 0;
    add_case(cases, "PW G of zero", l, ERR_DESC_GROUPS);
    l = p;
    l.pf = 0;
    add_case(cases, "PW F of zero", l, ERR_DESC_GROUPS);
    l = p;
    l.ge = 1;
    l.pf = 37;
    add_case(cases, "PW F of 37", l, ERR_DESC_GROUPS);
    l = p;
    l.gg = 1;
    l.pf = 1;
    l.ge = 1;
    l.out_c = 300;
    add_case(cases, "PW 300 slices", l, ERR_DESC_GROUPS);
    l = p;
    l.pad = 1;
    l.out_w = 11;
    add_case(cases, "PW mode and shape", l, ERR_DESC_MODE);
    l = p;
    l.ge = 1;
    l.tile_h = 5;
    l.in_strip_w = 12;
    add_case(cases, "PW capacity and strip", l, ERR_DESC_ACC);
    // FC limits
    f = fc_layer();
    l = f;
    l.s2 = 1;
    add_case(cases, "FC stride 2", l, ERR_DESC_MODE);
    l = f;
    l.pool = 1;
    add_case(cases, "FC with pooling", l, ERR_DESC_MODE);
    l = f;
    l.carry = 1;
    add_case(cases, "FC with carry", l, ERR_DESC_MODE);
    l = f;
    l.in_dense = 1;
    add_case(cases, "FC on dense input", l, ERR_DESC_MODE);
    l = f;
    l.pad = 1;
    add_case(cases, "FC padding 1", l, ERR_DESC_MODE);
    l = f;
    l.out_w = 2;
    add_case(cases, "FC out_w of 2", l, ERR_DESC_SHAPE);
    l = f;
    l.out_h = 0;
    add_case(cases, "FC out_h of 0", l, ERR_DESC_SHAPE);
    l = f;
    l.fc_inputs = 0;
    add_case(cases, "FC no inputs", l, ERR_DESC_SHAPE);
    l = f;
    l.int4 = 1;
    l.blocks = 2;
    l.block_channels = 32;
    add_case(cases, "INT4 FC streamed weights", l, ERR_DESC_MODE);
    l = f;
    l.int4 = 1;
    l.out_w = 2;
    add_case(cases, "INT4 FC out_w of 2", l, ERR_DESC_SHAPE);
    l = f;
    l.in_h = 33;
    add_case(cases, "FC input of 33 rows", l, ERR_DESC_TILE);
    l = f;
    l.in_w = 129;
    l.in_strip_w = 65;
    add_case(cases, "FC input of 129 columns", l, ERR_DESC_TILE);
    l = f;
    l.in_join = 3;
    add_case(cases, "FC join past the list", l, ERR_DESC_STRIP);
    l = f;
    l.in_strip_w = 3;
    add_case(cases, "FC join short of the width", l, ERR_DESC_STRIP);
    l = f;
    l.in_strip_w = 0;
    add_case(cases, "FC strip width zero", l, ERR_DESC_STRIP);
    l = f;
    l.in_band = 3;
    add_case(cases, "FC strips narrower than two bands", l, ERR_DESC_STRIP);
    l = f;
    l.fc_ptr_base = 250;
    l.fc_inputs = 49;
    add_case(cases, "FC pointer words past word 255", l, ERR_DESC_WEIGHTS);
    l = f;
    l.fc_inputs = 64'h1_0000;
    add_case(cases, "FC 65536 inputs", l, ERR_DESC_WEIGHTS);
    l = f;
    l.out_c = 4096;
    l.ring_log2 = 1;
    add_case(cases, "FC ring shorter than 4096 neurons", l, ERR_DESC_BUFFER);
    l = f;
    l.in_slices = 0;
    add_case(cases, "FC in_slices zero", l, ERR_DESC_GROUPS);
    l = f;
    l.in_h = 33;
    l.in_join = 3;
    add_case(cases, "FC frame and strip", l, ERR_DESC_TILE);
    l = f;
    l.fc_inputs = 0;
    l.in_w = 129;
    add_case(cases, "FC shape and frame", l, ERR_DESC_SHAPE);
    // reserved bits that were missed once
    l = b;
    l.poke_word = 8;
    l.poke_value = 32'h0000_8000;
    add_case(cases, "reserved bits of word 8", l, ERR_DESC_MODE);
    // depthwise limits, one code each in table order
    d = dw_layer();
    l = d;
    l.int4 = 1;
    l.in_dense = 1;
    l.in_strip_w = 5;
    l.in_band = 0;
    add_case(cases, "DW INT4 on dense input", l, ERR_DESC_MODE);
    l = d;
    l.in_dense = 1;
    l.in_strip_w = 5;
    l.in_band = 0;
    add_case(cases, "DW dense input", l, ERR_DESC_MODE);
    l = d;
    l.int4 = 1;
    l.out_c = 32;
    l.ring_bank = 0;
    add_case(cases, "DW INT4 out_c other than in_c", l, ERR_DESC_SHAPE);
    l = d;
    l.int4 = 1;
    l.blocks = 2;
    l.block_channels = 32;
    add_case(cases, "DW INT4 streamed weights", l, ERR_DESC_MODE);
    l = d;
    l.out_c = 32;
    add_case(cases, "DW out_c other than in_c", l, ERR_DESC_SHAPE);
    l = d;
    l.in_c = 576;
    l.out_c = 576;
    l.tile_w = 12;
    l.in_strip_w = 12;
    add_case(cases, "DW 9 groups x 4 words", l, ERR_DESC_ACC);
    l = d;
    l.carry = 0;
    l.in_c = 16;
    l.out_c = 16;
    l.in_h = 40;
    l.out_h = 40;
    l.tile_h = 31;
    add_case(cases, "DW input of 33 rows", l, ERR_DESC_TILE);
    l = d;
    l.in_c = 640;
    l.out_c = 640;
    add_case(cases, "DW carry over two slices", l, ERR_DESC_CARRY);
    l = d;
    l.in_band = 0;
    add_case(cases, "DW band below the halo", l, ERR_DESC_STRIP);
    l = d;
    l.weight_base = 250;
    add_case(cases, "DW weights past word 255", l, ERR_DESC_WEIGHTS);
    // images shorter than the words the streams read, G9 = ceil(out_c / 64)
    l = d;
    l.in_c = 128;
    l.out_c = 128;
    l.weight_words = 1;
    l.param_words = 2;
    add_case(cases, "DW weights short of slices x G9", l, ERR_DESC_WEIGHTS);
    l.weight_words = 2;
    l.param_words = 1;
    add_case(cases, "DW parameters short of slices x G9", l, ERR_DESC_WEIGHTS);
    l = d;
    l.int4 = 1;
    l.in_c = 320;
    l.out_c = 320;
    l.weight_words = 2;
    l.param_words = 5;
    add_case(cases, "DW INT4 weights short of slices x ceil(G9 / 2)", l, ERR_DESC_WEIGHTS);
    l = d;
    l.carry = 0;
    l.in_c = 640;
    l.out_c = 640;
    l.weight_words = 17;
    l.param_words = 18;
    add_case(cases, "DW weights short over two slices", l, ERR_DESC_WEIGHTS);
    l.weight_words = 18;
    l.param_words = 17;
    add_case(cases, "DW parameters short over two slices", l, ERR_DESC_WEIGHTS);
    l = d;
    l.out_c = 32;
    l.weight_words = 0;
    add_case(cases, "DW shape ahead of short weights", l, ERR_DESC_SHAPE);
    l = d;
    l.ring_bank = 12;
    l.param_words = 0;
    add_case(cases, "DW short parameters ahead of the ring", l, ERR_DESC_WEIGHTS);
    l = d;
    l.ring_bank = 12;
    add_case(cases, "DW ring in banks 12 to 15", l, ERR_DESC_BUFFER);
    l = d;
    l.ring_bank = 14;
    add_case(cases, "DW ring across bank 16", l, ERR_DESC_BUFFER);
    l = d;
    l.ring_bank = 24;
    l.ring_log2 = 3;
    add_case(cases, "DW ring past bank 27", l, ERR_DESC_BUFFER);
    // ceil(6 x 576 / 8) + 3 = 435 words against one bank of 256
    l = d;
    l.carry = 0;
    l.in_c = 576;
    l.out_c = 576;
    l.param_words = 9;
    l.ring_log2 = 0;
    add_case(cases, "DW ring shorter than a row of a slice", l, ERR_DESC_BUFFER);
    l = d;
    l.carry = 0;
    l.pool = 1;
    add_case(cases, "DW 2x2 pooling of odd tiles", l, ERR_DESC_ORDER);
    l = d;
    l.in_slices = 0;
    add_case(cases, "DW in_slices zero", l, ERR_DESC_GROUPS);
    // streamed weights refused with carry tiling and in DW mode
    l = b;
    l.blocks = 2;
    l.block_channels = 8;
    add_case(cases, "streamed weights with carry", l, ERR_DESC_CARRY);
    l = d;
    l.blocks = 2;
    l.block_channels = 32;
    add_case(cases, "DW streamed weights", l, ERR_DESC_MODE);
    l = b;
    l.carry = 0;
    l.blocks = 2;
    l.block_channels = 0;
    add_case(cases, "weight blocks of no channels", l, ERR_DESC_WEIGHTS);
    l.block_channels = 7;
    add_case(cases, "weight blocks short of in_c", l, ERR_DESC_WEIGHTS);
    l.blocks = 3;
    l.block_channels = 8;
    add_case(cases, "weight block past in_c", l, ERR_DESC_WEIGHTS);
    l.blocks = 2;
    l.int4 = 1;
    l.block_channels = 9;
    add_case(cases, "odd INT4 weight blocks", l, ERR_DESC_WEIGHTS);
    // A channel-major row takes 128 x (1 + 1 + 1) words, over a one-bank ring of 256. The
    // row-major rule asks for only ceil(6 x 128 / 8) + 3 = 99 words.
    l = b;
    l.chan_major = 1;
    l.out_c = 128;
    l.ring_log2 = 0;
    add_case(cases, "channel-major row over the ring", l, ERR_DESC_BUFFER);
    l = p;
    l.ge = 2;
    l.gg = 8;
    l.pf = 4;
    l.pool = 2;
    l.tile_h = 2;
    l.in_band = 1;
    add_case(cases, "PW with 3x3 pooling and two groups", l, ERR_DESC_ORDER);
    // 3x3 pooling moves the input tile of a later strip S columns left
    l = p;
    l.ge = 1;
    l.pool = 2;
    l.tile_h = 2;
    add_case(cases, "PW 3x3 pooling in two strips without a band", l, ERR_DESC_STRIP);
    l = b;
    l.carry = 0;
    l.tile_h = 4;
    l.pool = 2;
    add_case(cases, "3x3 pooling in two strips with a band of pad", l, ERR_DESC_STRIP);
  endfunction

  task automatic t_desc_errors();
    desc_case_t        cases    [$];
    int                slot;
    int                dma_from;
    logic       [39:0] addr;
    begin_test("desc_errors");
    do_reset();
    ring_init(RING_ADDR, 16);
    wr(R_CTRL, CTRL_ENABLE);
    desc_cases(cases);
    foreach (cases[i]) begin
      addr = DESC_AREA + 40'(128 * i);
      place_words(addr, pack_layer(cases[i].layer), 8);
      dma_from = u_dma.log_q.size();
      push_cmd(OP_LAYER, 16'(i), addr, slot);
      expect_halt(slot, cases[i].code, CHAN_NONE, '0, cases[i].name);
      for (int k = dma_from; k < u_dma.log_q.size(); k++) begin
        check(u_dma.log_q[k].job.kind == JOB_FETCH, {
              cases[i].name, ": job issued after a bad descriptor"});
      end
      check(u_disp.log_q.size() == 0, {cases[i].name, ": tile job after a bad descriptor"});
      clear_error(slot, cases[i].name);
    end
    check_eq(u_dma.flushes, cases.size(), "one flush per descriptor error");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");

    push_cmd(OP_BARRIER, 16'h0E03, '0, slot);
    wait_tail(ring_head, 2000);
    expect_reg(R_LAST_TAG, 32'h0E03, "a clean command after the errors");
    end_test();
  endtask

  // A layer needs a halo band only where the list has one. With one strip there is no band on
  // the left, and a list whose strips end with the layer's last strip has none on the right,
  // so these layers run whatever in_band holds.
  task automatic t_missing_bands();
    layer_t l;
    begin_test("missing_bands");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);

    // 5x5 and 7x7 without padding on a list of one storage strip
    l = base_layer();
    l.k = 5;
    l.pad = 0;
    l.carry = 0;
    l.in_w = 10;
    l.in_h = 8;
    l.in_c = 4;
    l.out_w = 6;
    l.out_h = 4;
    l.tile_w = 10;
    l.tile_h = 4;
    l.in_strip_w = 10;
    l.in_band = 3;
    l.weight_words = 16;
    run_layer(l, 16'h1301, DESC_AREA + 40'h1300);
    l.k = 7;
    l.out_w = 4;
    l.out_h = 2;
    l.tile_h = 2;
    l.weight_words = 36;
    run_layer(l, 16'h1302, DESC_AREA + 40'h1400);

    // 3x3 with pad 1 in one strip on a list of one storage strip without bands
    l = base_layer();
    l.tile_w = 12;
    l.in_strip_w = 12;
    l.in_band = 0;
    run_layer(l, 16'h1303, DESC_AREA + 40'h1500);

    // one strip that joins both storage strips of the list
    l = base_layer();
    l.pad = 0;
    l.out_w = 10;
    l.out_h = 8;
    l.tile_w = 12;
    l.in_join = 2;
    l.in_band = 0;
    run_layer(l, 16'h1304, DESC_AREA + 40'h1600);
    end_test();
  endtask

  task automatic t_layers();
    layer_t        l;
    logic   [31:0] counters[NUM_REGS];
    begin_test("layers");
    do_reset();
    prefetched_loads = 0;
    queued_loads     = 0;
    early_dispatches = 0;
    half_waits       = 0;
    store_waits      = 0;
    early_tiles      = 0;
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);

    // two strips of 3-row carry tiles at stride 1
    l = base_layer();
    run_layer(l, 16'h1001, DESC_AREA);

    // two strips of carry tiles at stride 2, from the other weight sub-bank
    l = base_layer();
    l.s2 = 1;
    l.in_h = 13;
    l.out_w = 6;
    l.out_h = 7;
    l.tile_w = 3;
    l.tile_h = 3;
    l.in_strip_w = 6;
    l.weight_sub = 1;
    run_layer(l, 16'h1002, DESC_AREA + 40'h100);

    // halo tiles, two slices, two storage strips per consumer strip, 2x2 pooling
    l = base_layer();
    l.carry = 0;
    l.in_w = 8;
    l.in_h = 9;
    l.out_w = 8;
    l.out_h = 9;
    l.out_c = 640;
    l.tile_w = 4;
    l.tile_h = 2;
    l.pool = 1;
    l.in_strip_w = 2;
    l.in_join = 2;
    l.weight_words = 200;
    l.param_base = 200;
    l.param_words = 10;
    l.in_slices = 3;
    run_layer(l, 16'h1003, DESC_AREA + 40'h200);

    // PW: three slices of 160 channels, weights multicast to three groups, INT4 weights
    l = pw_layer();
    l.out_c = 400;
    l.int4 = 1;
    run_layer(l, 16'h1011, DESC_AREA + 40'h500);

    // PW at stride 2 in three strips, two groups of eight PEs, slices of 32 channels
    l = pw_layer();
    l.s2 = 1;
    l.in_w = 18;
    l.in_h = 9;
    l.out_w = 9;
    l.out_h = 5;
    l.tile_w = 3;
    l.tile_h = 2;
    l.in_strip_w = 6;
    l.ge = 2;
    l.gg = 8;
    l.pf = 4;
    l.out_c = 70;
    l.weight_sub = 1;
    run_layer(l, 16'h1012, DESC_AREA + 40'h600);

    // PW with carry tiles, one group of sixteen PEs
    l = pw_layer();
    l.carry = 1;
    l.tile_h = 3;
    l.tile_w = 6;
    l.ge = 1;
    l.gg = 16;
    l.pf = 36;
    l.out_c = 500;
    l.ring_log2 = 3;
    l.ring_bank = 16;
    run_layer(l, 16'h1013, DESC_AREA + 40'h700);

    // FC on a list of two storage strips and two slices
    l = fc_layer();
    l.in_slices = 2;
    run_layer(l, 16'h1014, DESC_AREA + 40'h800);

    // FC on one strip of one row, with tile fields that are not read
    l = fc_layer();
    l.in_w = 20;
    l.in_h = 1;
    l.in_strip_w = 20;
    l.in_join = 1;
    l.tile_w = 7;
    l.tile_h = 5;
    l.out_c = 4096;
    l.ring_log2 = 3;
    l.ring_bank = 16;
    l.weight_sub = 1;
    run_layer(l, 16'h1015, DESC_AREA + 40'h900);

    // INT4 CONV weights
    l = base_layer();
    l.int4 = 1;
    run_layer(l, 16'h1016, DESC_AREA + 40'hA00);

    // INT4 FC entries, 4,096 neurons
    l = fc_layer();
    l.int4 = 1;
    l.out_c = 4096;
    l.ring_log2 = 3;
    l.ring_bank = 16;
    run_layer(l, 16'h101E, DESC_AREA + 40'h1200);

    // dense input, clipped at the left and right edges
    l = base_layer();
    l.in_dense = 1;
    l.in_strip_w = 5;
    l.in_band = 0;
    run_layer(l, 16'h1017, DESC_AREA + 40'hB00);

    // channel-major output of a CONV layer in two slices, an FC layer and a PW layer
    l = base_layer();
    l.carry = 0;
    l.chan_major = 1;
    l.out_c = 640;
    l.ring_log2 = 3;
    l.ring_bank = 16;
    run_layer(l, 16'h1018, DESC_AREA + 40'hC00);
    l = fc_layer();
    l.chan_major = 1;
    run_layer(l, 16'h101C, DESC_AREA + 40'h1000);
    l = pw_layer();
    l.ge = 1;
    l.chan_major = 1;
    run_layer(l, 16'h101D, DESC_AREA + 40'h1100);

    // 2x2 pooling with a last strip of one column, which stores nothing
    l = base_layer();
    l.carry = 0;
    l.in_w = 9;
    l.out_w = 9;
    l.tile_w = 4;
    l.tile_h = 2;
    l.in_strip_w = 4;
    l.pool = 1;
    run_layer(l, 16'h101B, DESC_AREA + 40'hF00);

    // PW with 2x2 pooling dealt by windows, and with 3x3 pooling in one group
    l = pw_layer();
    l.pool = 1;
    l.tile_h = 2;
    run_layer(l, 16'h1019, DESC_AREA + 40'hD00);
    l = pw_layer();
    l.pool = 2;
    l.ge = 1;
    l.tile_h = 2;
    l.tile_w = 6;
    l.in_band = 1;
    run_layer(l, 16'h101A, DESC_AREA + 40'hE00);

    // 5x5 halo tiles with 3x3 pooling, whose tiles overlap by a row and a column
    l = base_layer();
    l.carry = 0;
    l.k = 5;
    l.pad = 2;
    l.in_w = 16;
    l.in_h = 11;
    l.out_w = 16;
    l.out_h = 11;
    l.tile_w = 6;
    l.tile_h = 4;
    l.pool = 2;
    l.in_strip_w = 6;
    l.in_band = 3;
    l.weight_words = 64;
    l.ibuf_bank = 4;
    l.ibuf_log2 = 0;
    run_layer(l, 16'h1004, DESC_AREA + 40'h300);

    // 5x5 carry tiles, whose first input tile is taller than the others
    l = base_layer();
    l.k = 5;
    l.pad = 1;
    l.in_w = 14;
    l.in_h = 14;
    l.out_w = 12;
    l.out_h = 12;
    l.tile_h = 6;
    l.tile_w = 6;
    l.in_strip_w = 6;
    l.in_band = 3;
    run_layer(l, 16'h1005, DESC_AREA + 40'h400);

    // a slow fire holds the halves, then slow write-backs hold the store slots
    l = base_layer();
    u_dma.max_events = 12;
    u_fire.max_delay = 300;
    run_layer(l, 16'h1006, DESC_AREA);
    check(half_waits > 0, "no tile job waited for its half");
    u_fire.max_delay  = 10;
    u_dma.store_delay = 400;
    run_layer(l, 16'h1007, DESC_AREA);
    check(store_waits > 0, "no store waited for a free slot");
    u_dma.max_events  = 300;
    u_dma.store_delay = 0;

    // the layers above overlap loads with dispatch, and dispatch with fire
    check(prefetched_loads > 0, "no input load was issued ahead of the previous tile's dispatch");
    check(queued_loads > 0, "no event load was queued behind an open one");
    check(early_dispatches > 0, "no tile job was given ahead of the previous unit's fire");
    check(early_tiles > 0, "no tile job was given while the parameters were loading");

    // counters hold their values across a command that is not a layer
    for (int i = 0; i < NUM_REGS; i++) begin
      if (REG_ADDR[i] >= R_CNT_CYCLES) rd(REG_ADDR[i], counters[i]);
    end
    void'(put_cmd(OP_BARRIER, 16'h1008, '0));
    wr(R_RING_HEAD, 32'(ring_head));
    wait_tail(ring_head, 2000);
    for (int i = 0; i < NUM_REGS; i++) begin
      if (REG_ADDR[i] >= R_CNT_CYCLES)
        expect_reg(REG_ADDR[i], counters[i], "counter after a BARRIER");
    end
    end_test();
  endtask

  task automatic t_abort();
    layer_t        l;
    int            slot;
    int            fetches;
    logic   [31:0] data;
    begin_test("abort");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    l = base_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    void'(put_cmd(OP_LAYER, 16'h2001, DESC_AREA));
    void'(put_cmd(OP_INTERRUPT, 16'h2002, '0));
    void'(put_cmd(OP_LAYER, 16'h2003, DESC_AREA));
    wr(R_RING_HEAD, 32'(ring_head));

    // abort in the middle of the first layer, while an event load is in flight
    u_dma.max_delay = 40;
    for (int i = 0; i < 20000 && !(u_disp.log_q.size() >= 2 && (u_dma.loads.size() > 0)); i++) begin
      @(negedge clk);
    end
    check(u_disp.log_q.size() >= 2 && (u_dma.loads.size() > 0), "no event load in flight to abort");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    u_dma.max_delay = 12;
    fetches = 0;
    foreach (u_dma.log_q[i]) if (u_dma.log_q[i].job.kind == JOB_FETCH) fetches++;
    rd(R_STATUS, data);
    check((data & ST_ABORTING) != 0 || (data & ST_BUSY) == 0, "ABORTING not shown");
    wait_status(ST_BUSY | ST_ABORTING, 0, 2000);
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after abort");
    expect_reg(R_CTRL, 0, "CTRL.ENABLE after abort");
    expect_reg(R_IRQ_STATUS, IRQ_ABORTED, "IRQ_STATUS after abort");
    check_eq(u_dma.flushes, 1, "flushes after abort");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    foreach (u_dma.log_q[i]) if (u_dma.log_q[i].job.kind == JOB_FETCH) fetches--;
    check_eq(fetches, 0, "fetches after the abort");
    expect_reg(R_LAST_TAG, 0, "LAST_TAG after abort");

    // abort while halted drops the failing command too
    wr(R_IRQ_STATUS, IRQ_ABORTED);
    wr(R_CTRL, CTRL_ENABLE);
    push_cmd(8'h77, 16'h2004, '0, slot);
    expect_halt(slot, ERR_BAD_OPCODE, CHAN_NONE, '0, "bad opcode before abort");
    wr(R_CTRL, CTRL_ABORT | CTRL_CLEAR);
    wait_status(ST_BUSY | ST_ABORTING | ST_HALTED, 0, 2000);
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after abort while halted");
    rd(R_IRQ_STATUS, data);
    check(data[2], "IRQ_STATUS.ABORTED after abort while halted");

    // the ring runs clean after re-enabling
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    run_layer(l, 16'h2005, DESC_AREA);
    end_test();
  endtask

  task automatic t_dma_error();
    layer_t        l;
    layer_t        l2;
    int            slot;
    int            loads;
    logic   [31:0] data;
    begin_test("dma_error");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_IRQ_ENABLE, IRQ_ERROR);
    wr(R_CTRL, CTRL_ENABLE);

    // an event load fails in the middle of a layer
    l = base_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    u_dma.arm_error(JOB_ELOAD, 2, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'hA5_1234_5670);
    push_cmd(OP_LAYER, 16'h3001, DESC_AREA, slot);
    expect_halt(slot, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'hA5_1234_5670, "event load SLVERR");
    check(irq === 1'b1, "irq on error");
    // stores of earlier units may still go out, but no load follows the failing one
    loads = 0;
    foreach (u_dma.log_q[i]) if (u_dma.log_q[i].job.kind == JOB_ELOAD) loads++;
    check_eq(loads, 3, "event loads up to the failing one");
    check_eq(u_dma.flushes, 1, "flushes after the error");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    check_eq(u_disp.log_q.size(), 2 * 1, "tile jobs before the failing load");

    // a CTRL write without CLEAR leaves the block halted
    wr(R_CTRL, CTRL_ENABLE);
    repeat (4) @(negedge clk);
    rd(R_STATUS, data);
    check((data & ST_HALTED) != 0, "still halted after a CTRL write without CLEAR");
    clear_error(slot, "event load SLVERR");

    // a descriptor fetch fails
    u_dma.arm_error(JOB_FETCH, 1, ERR_AXI_DECERR, CHAN_CMD, 40'h00_0000_2000);
    push_cmd(OP_LAYER, 16'h3002, DESC_AREA, slot);
    expect_halt(slot, ERR_AXI_DECERR, CHAN_CMD, 40'h00_0000_2000, "descriptor DECERR");
    clear_error(slot, "descriptor DECERR");
    check_eq(u_dma.flushes, 2, "flushes after the second error");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");

    // the next layer runs clean
    wr(R_IRQ_ENABLE, 32'h0);
    l2 = base_layer();
    l2.s2 = 1;
    l2.in_h = 13;
    l2.out_w = 6;
    l2.out_h = 7;
    l2.tile_w = 3;
    l2.in_strip_w = 6;
    run_layer(l2, 16'h3003, DESC_AREA + 40'h100);
    end_test();
  endtask

  // A W1C write and a new status event on the same bit in one cycle leave the bit set. The
  // gap between the abort and the clearing write is swept until the two meet.
  longint mon_cycle;
  longint set_cycle;
  longint clear_cycle;

  // The stamps are plain variables that the test task reads after the edge.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    mon_cycle++;
    if (dut.irq_aborted_set === 1'b1) set_cycle = mon_cycle;
    if (apb.psel && apb.penable && apb.pwrite && apb.pready && (apb.paddr == R_IRQ_STATUS)
        && apb.pstrb[0] && apb.pwdata[2])
      clear_cycle = mon_cycle;
  end
  /* verilator lint_on BLKSEQ */

  task automatic t_w1c_collision();
    logic [31:0] data;
    int          met;
    begin_test("w1c_collision");
    do_reset();
    met = 0;
    for (int gap = 0; gap < 8; gap++) begin
      set_cycle   = -1;
      clear_cycle = -1;
      wr(R_CTRL, CTRL_ABORT);
      repeat (gap) @(negedge clk);
      wr(R_IRQ_STATUS, IRQ_ABORTED);
      wait_status(ST_BUSY | ST_ABORTING, 0, 200);
      rd(R_IRQ_STATUS, data);
      check(set_cycle > 0 && clear_cycle > 0, "abort or clear not seen");
      if (set_cycle == clear_cycle) met++;
      check_eq(
          data & IRQ_ABORTED, (set_cycle >= clear_cycle) ? IRQ_ABORTED : 0, $sformatf(
          "ABORTED with the set in cycle %0d and the clear in cycle %0d", set_cycle, clear_cycle));
      wr(R_IRQ_STATUS, IRQ_ABORTED);
    end
    check(met > 0, "no gap made the set and the clear meet");
    end_test();
  endtask

  // A parameter error found by fire halts the ring with ERR_PARAM.
  task automatic t_fire_error();
    layer_t l;
    int     slot;
    begin_test("fire_error");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    l = base_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    u_fire.arm_error(1);
    push_cmd(OP_LAYER, 16'h4001, DESC_AREA, slot);
    expect_halt(slot, ERR_PARAM, CHAN_NONE, '0, "fire parameter error");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    end_test();
  endtask

  // A reset in the middle of a layer leaves every register at its reset value.
  task automatic t_reset_mid_layer();
    layer_t        l;
    logic   [31:0] data;
    begin_test("reset_mid_layer");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    l = base_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    void'(put_cmd(OP_LAYER, 16'h5001, DESC_AREA));
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 20000 && u_disp.log_q.size() < 2; i++) @(negedge clk);
    do_reset(3);
    for (int i = 0; i < NUM_REGS; i++) begin
      rd(REG_ADDR[i], data);
      check_eq(data, REG_RESET[i], $sformatf("value of %03h after a reset in mid-layer", REG_ADDR[i]
               ));
    end
    repeat (50) @(negedge clk);
    check_eq(u_dma.log_q.size() + u_disp.log_q.size() + u_fire.log_q.size(), 0,
             "jobs after reset without commands");
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    run_layer(l, 16'h5002, DESC_AREA);
    end_test();
  endtask

  // ENABLE cleared during a layer lets the layer finish and fetches nothing more. A BARRIER
  // read ahead before that is dropped and fetched again once the block is enabled.
  task automatic t_disable();
    layer_t l;
    int     fetches;
    longint disabled_cycle;
    longint enabled_cycle;
    int     refetched;
    begin_test("disable");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    l = base_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    void'(put_cmd(OP_LAYER, 16'h6001, DESC_AREA));
    void'(put_cmd(OP_BARRIER, 16'h6002, '0));
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 20000 && u_disp.log_q.size() < 2; i++) @(negedge clk);
    // ring registers ignore writes while busy, RING_HEAD does not
    wr(R_RING_BASE_LO, 32'h0000_5000);
    wr(R_RING_BASE_HI, 32'h0000_0033);
    wr(R_RING_SIZE, 32'h0000_0003);
    wr(R_RING_HEAD, 32'(ring_head));
    expect_reg(R_RING_BASE_LO, RING_ADDR[31:0], "RING_BASE_LO written while busy");
    expect_reg(R_RING_BASE_HI, 32'(RING_ADDR[39:32]), "RING_BASE_HI written while busy");
    expect_reg(R_RING_SIZE, 32'd8, "RING_SIZE written while busy");
    expect_reg(R_RING_HEAD, 32'(ring_head), "RING_HEAD written while busy");
    wr(R_CTRL, 32'h0);
    disabled_cycle = u_dma.cycle;
    wait_tail(1, 100000);
    wait_status(ST_BUSY, 0, 2000);
    repeat (100) @(negedge clk);
    expect_reg(R_RING_TAIL, 1, "RING_TAIL while disabled");
    expect_reg(R_LAST_TAG, 16'h6001, "LAST_TAG of the layer that finished");
    fetches = 0;
    foreach (u_dma.log_q[i]) begin
      if ((u_dma.log_q[i].job.kind == JOB_FETCH) && (u_dma.log_q[i].cycle > disabled_cycle)) begin
        fetches++;
      end
    end
    check_eq(fetches, 0, "fetches while disabled");
    wr(R_CTRL, CTRL_ENABLE);
    enabled_cycle = u_dma.cycle;
    wait_tail(2, 2000);
    expect_reg(R_LAST_TAG, 16'h6002, "LAST_TAG after re-enabling");
    refetched = 0;
    foreach (u_dma.log_q[i]) begin
      if ((u_dma.log_q[i].job.kind == JOB_FETCH) && (u_dma.log_q[i].cycle > enabled_cycle)
          && (u_dma.log_q[i].job.addr == slot_addr(1))) begin
        refetched++;
      end
    end
    check_eq(refetched, 1, "BARRIER fetches after re-enabling");
    end_test();
  endtask

  // MERGE
  localparam logic [39:0] MERGE_AREA = 40'h08_0000_0000;

  // Descriptor words read by the merge sequencer model: op, number of loads, events per load
  function automatic words_t merge_words(input int op, input int loads, input int events);
    words_t w;
    foreach (w[i]) w[i] = '0;
    w[0] = 32'(op);
    w[1] = 32'(loads);
    w[2] = 32'(events);
    return w;
  endfunction

  // Runs a merge to its completion and checks its jobs, its retirement and the counters.
  task automatic run_merge(input int loads, input int events, input logic [15:0] tag,
                           input logic [39:0] addr);
    int            slot;
    int            dma_from;
    longint        fetch_cycle;
    logic   [31:0] layers_before;
    logic   [31:0] macs_hi;
    place_words(addr, merge_words(0, loads, events), 4);
    rd(R_CNT_LAYERS, layers_before);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    u_disp.clear_totals();
    u_fire.sum_output = 0;
    dut.u_merge.clear_totals();
    dma_from   = u_dma.log_q.size();
    push_cmd(OP_MERGE, tag, addr, slot);
    wait_tail((slot + 1) % ring_size, 200000);

    // the command fetch, then the merge's own jobs in order: descriptor, loads, store
    check_eq(u_dma.log_q.size() - dma_from, 3 + loads, "DMA jobs of the merge");
    if (u_dma.log_q.size() - dma_from == 3 + loads) begin
      check(
          u_dma.log_q[dma_from].job.kind == JOB_FETCH
            && u_dma.log_q[dma_from].job.addr == slot_addr(
          slot), "command fetch of the merge");
      check(
          u_dma.log_q[dma_from+1].job.kind == JOB_FETCH
            && u_dma.log_q[dma_from+1].job.addr == addr
            && u_dma.log_q[dma_from+1].job.beats == 8'd4,
          "merge descriptor fetch");
      for (int i = 0; i < loads; i++) begin
        check(u_dma.log_q[dma_from+2+i].job.kind == JOB_ELOAD, $sformatf("merge load %0d", i));
      end
      check(u_dma.log_q[dma_from+2+loads].job.kind == JOB_DSTORE, "merge store");
      check_eq(dut.u_merge.jobs_q.size(), 2 + loads, "jobs the merge sequencer saw taken");
      foreach (dut.u_merge.jobs_q[i]) begin
        check(dut.u_merge.jobs_q[i] === u_dma.log_q[dma_from+1+i].job, $sformatf(
              "merge job %0d reached the DMA changed", i));
      end
    end
    check_eq(u_disp.log_q.size() + u_fire.log_q.size(), 0, "tile or fire jobs in a merge");

    fetch_cycle = u_dma.log_q[dma_from].cycle;
    expect_reg(R_LAST_TAG, 32'(tag), "LAST_TAG after the merge");
    expect_reg(R_CNT_LAYERS, layers_before + 1, "CNT_LAYERS after the merge");
    expect_reg(R_CNT_CYCLES, 32'(dut.u_merge.done_cycle - fetch_cycle + 1), "merge CNT_CYCLES");
    expect_reg(R_CNT_EVENTS, 32'(dut.u_merge.sum_events), "merge CNT_EVENTS");
    expect_reg(R_CNT_MACS_LO, 32'(dut.u_merge.sum_macs), "merge CNT_MACS_LO");
    rd(R_CNT_MACS_HI, macs_hi);
    check_eq(macs_hi, 0, "merge CNT_MACS_HI");
    expect_reg(R_CNT_STALL_INPUT, 32'(dut.u_merge.sum_input), "merge CNT_STALL_INPUT");
    expect_reg(R_CNT_STALL_OUTPUT, 32'(dut.u_merge.sum_output), "merge CNT_STALL_OUTPUT");
    expect_reg(R_CNT_STALL_HAZARD, 0, "merge CNT_STALL_HAZARD");
    expect_reg(R_CNT_STALL_WEIGHT, 0, "merge CNT_STALL_WEIGHT");
    expect_reg(R_CNT_STALL_BLOCK, 0, "merge CNT_STALL_BLOCK");
    if (loads > 0 && events > 0) check(dut.u_merge.sum_events > 0, "the merge issued no events");
  endtask

  task automatic t_merge();
    int          slot;
    int          taken;
    int          loads;
    logic [31:0] data;
    logic [31:0] counters[NUM_REGS];
    begin_test("merge");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);

    // merges around a layer, in either order, with no barrier between them
    run_merge(3, 40, 16'h7001, MERGE_AREA);
    run_layer(pw_layer(), 16'h7002, DESC_AREA);
    run_merge(1, 200, 16'h7003, MERGE_AREA + 40'h100);
    run_merge(0, 0, 16'h7004, MERGE_AREA + 40'h200);
    check_eq(dut.u_merge.starts, 3, "merge starts");

    // counters hold across a BARRIER after a merge
    run_merge(2, 30, 16'h7005, MERGE_AREA);
    for (int i = 0; i < NUM_REGS; i++) begin
      if (REG_ADDR[i] >= R_CNT_CYCLES) rd(REG_ADDR[i], counters[i]);
    end
    push_cmd(OP_BARRIER, 16'h7006, '0, slot);
    wait_tail(ring_head, 2000);
    for (int i = 0; i < NUM_REGS; i++) begin
      if (REG_ADDR[i] >= R_CNT_CYCLES)
        expect_reg(REG_ADDR[i], counters[i], "counter after a BARRIER that follows a merge");
    end

    // a descriptor the merge sequencer refuses halts the ring with its code
    place_words(MERGE_AREA + 40'h300, merge_words(3, 2, 10), 4);
    push_cmd(OP_MERGE, 16'h7007, MERGE_AREA + 40'h300, slot);
    expect_halt(slot, ERR_DESC_MERGE, CHAN_NONE, '0, "merge descriptor refused");
    expect_reg(R_LAST_TAG, 32'h7006, "LAST_TAG after a refused merge");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "merge descriptor refused");

    // an AXI error in the second load of a merge
    u_dma.arm_error(JOB_ELOAD, 1, ERR_AXI_DECERR, CHAN_EVT_RD, 40'h12_3456_7890);
    place_words(MERGE_AREA + 40'h400, merge_words(0, 4, 10), 4);
    push_cmd(OP_MERGE, 16'h7008, MERGE_AREA + 40'h400, slot);
    expect_halt(slot, ERR_AXI_DECERR, CHAN_EVT_RD, 40'h12_3456_7890, "merge load DECERR");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "merge load DECERR");

    // abort in the middle of a merge drops it and the commands behind it
    place_words(MERGE_AREA + 40'h500, merge_words(0, 15, 400), 4);
    void'(put_cmd(OP_MERGE, 16'h7009, MERGE_AREA + 40'h500));
    void'(put_cmd(OP_INTERRUPT, 16'h700A, '0));
    dut.u_merge.clear_totals();
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 20000 && dut.u_merge.jobs_q.size() < 3; i++) @(negedge clk);
    check(dut.u_merge.jobs_q.size() >= 3, "the merge never reached its loads");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 2000);
    taken = dut.u_merge.jobs_q.size();
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after a merge abort");
    rd(R_IRQ_STATUS, data);
    check_eq(data & (IRQ_ABORTED | IRQ_CMD), IRQ_ABORTED,
             "IRQ_STATUS after a merge abort, with the INTERRUPT behind it dropped");
    expect_reg(R_LAST_TAG, 32'h7006, "LAST_TAG after a merge abort");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    repeat (100) @(negedge clk);
    check_eq(dut.u_merge.jobs_q.size(), taken, "merge jobs after the abort");
    loads = 0;
    foreach (dut.u_merge.jobs_q[i]) if (dut.u_merge.jobs_q[i].kind == JOB_ELOAD) loads++;
    check(loads < 15, "the aborted merge ran all its loads");

    // the ring runs clean after re-enabling
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    run_merge(2, 20, 16'h700B, MERGE_AREA);
    run_layer(fc_layer(), 16'h700C, DESC_AREA + 40'h100);
    end_test();
  endtask

  // Errors and aborts in PW, FC and dense-input layers
  task automatic t_mode_errors();
    layer_t l;
    int     slot;
    int     tiles;
    begin_test("mode_errors");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);

    // the only input load of an FC layer fails
    l = fc_layer();
    place_words(DESC_AREA, pack_layer(l), 8);
    u_dma.arm_error(JOB_ELOAD, 0, ERR_AXI_SLVERR, CHAN_PTR_RD, 40'h00_0000_4440);
    push_cmd(OP_LAYER, 16'h8001, DESC_AREA, slot);
    expect_halt(slot, ERR_AXI_SLVERR, CHAN_PTR_RD, 40'h00_0000_4440, "FC load SLVERR");
    check_eq(u_disp.log_q.size(), 0, "FC tile job after its failed load");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "FC load SLVERR");

    // fire finds a bad multiplier in the FC unit
    u_fire.arm_error(0);
    push_cmd(OP_LAYER, 16'h8002, DESC_AREA, slot);
    expect_halt(slot, ERR_PARAM, CHAN_NONE, '0, "FC parameter error");
    clear_error(slot, "FC parameter error");

    // the second dense load of a CONV layer fails
    l = base_layer();
    l.in_dense = 1;
    l.in_strip_w = 5;
    l.in_band = 0;
    place_words(DESC_AREA + 40'h300, pack_layer(l), 8);
    u_disp.log_q.delete();
    u_dma.arm_error(JOB_DLOAD, 1, ERR_AXI_SLVERR, CHAN_DENSE_RD, 40'h07_0000_0100);
    push_cmd(OP_LAYER, 16'h8008, DESC_AREA + 40'h300, slot);
    expect_halt(slot, ERR_AXI_SLVERR, CHAN_DENSE_RD, 40'h07_0000_0100, "dense load SLVERR");
    check(u_disp.log_q.size() <= 1, "a tile job for the tile whose dense load failed");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "dense load SLVERR");

    // the weight load of a PW layer fails
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    l = pw_layer();
    place_words(DESC_AREA + 40'h100, pack_layer(l), 8);
    u_dma.arm_error(JOB_WLOAD, 0, ERR_AXI_DECERR, CHAN_WEIGHT, 40'h03_0000_0000);
    push_cmd(OP_LAYER, 16'h8003, DESC_AREA + 40'h100, slot);
    expect_halt(slot, ERR_AXI_DECERR, CHAN_WEIGHT, 40'h03_0000_0000, "PW weight DECERR");
    check_eq(u_disp.log_q.size(), 0, "PW tile job after its failed weight load");
    clear_error(slot, "PW weight DECERR");

    // abort a PW layer of three slices after its first units
    l.out_c = 400;
    place_words(DESC_AREA + 40'h200, pack_layer(l), 8);
    void'(put_cmd(OP_LAYER, 16'h8004, DESC_AREA + 40'h200));
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 20000 && u_disp.log_q.size() < 3; i++) @(negedge clk);
    check(u_disp.log_q.size() >= 3, "the PW layer never reached its third unit");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 2000);
    tiles = u_disp.log_q.size();
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after a PW abort");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    repeat (100) @(negedge clk);
    check_eq(u_disp.log_q.size(), tiles, "tile jobs after the abort");

    // an abort while the FC unit is in fire, then the ring runs clean
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    u_fire.max_delay = 400;
    u_fire.log_q.delete();
    void'(put_cmd(OP_LAYER, 16'h8005, DESC_AREA));
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 20000 && u_fire.log_q.size() < 1; i++) @(negedge clk);
    check(u_fire.log_q.size() == 1, "the FC unit never reached fire");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 2000);
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after an FC abort");
    u_fire.max_delay = 10;
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    run_layer(pw_layer(), 16'h8006, DESC_AREA + 40'h100);
    run_layer(fc_layer(), 16'h8007, DESC_AREA);
    end_test();
  endtask

  // DEPTHWISE
  // Loads into the per-PE bank halves, per-bank counts into the tile jobs, two open tile jobs,
  // then an overflow, an AXI error and an abort in the middle of DW layers.
  task automatic t_dw();
    layer_t l;
    int     slot;
    int     loads;
    int     tiles;
    int     dma_from;
    begin_test("dw");
    do_reset();
    prefetched_loads = 0;
    dw_open_overlaps = 0;
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);

    // two strips of carry tiles, input buffer fields outside the banks
    l = dw_layer();
    run_layer(l, 16'hD001, DESC_AREA);

    // stride 2, halo tiling, three slices of 1200 channels
    l = dw_layer();
    l.carry = 0;
    l.s2 = 1;
    l.in_w = 12;
    l.in_h = 13;
    l.out_w = 6;
    l.out_h = 7;
    l.tile_w = 3;
    l.tile_h = 3;
    l.in_strip_w = 6;
    l.in_c = 1200;
    l.out_c = 1200;
    l.weight_words = 27;
    l.param_words = 27;
    run_layer(l, 16'hD002, DESC_AREA + 40'h100);

    // the same with INT4 weights, five words a slice
    l.int4 = 1;
    l.weight_words = 15;
    run_layer(l, 16'hD00A, DESC_AREA + 40'h180);

    // 3x3 max pooling in channel-major order
    l = dw_layer();
    l.carry = 0;
    l.pool = 2;
    l.chan_major = 1;
    l.tile_w = 4;
    l.tile_h = 4;
    l.in_strip_w = 4;
    l.in_band = 2;
    l.ring_log2 = 0;
    run_layer(l, 16'hD003, DESC_AREA + 40'h200);

    // a fast fire lets the next job in while the streams still run the last one
    u_fire.max_delay = 2;
    u_fire.max_lag   = 1;
    run_layer(dw_layer(), 16'hD004, DESC_AREA);
    u_fire.max_delay = 10;
    u_fire.max_lag   = 6;
    check(dw_open_overlaps > 0, "no DW tile job was given while the previous one was open");
    check(prefetched_loads > 0, "no DW load was issued ahead of the previous tile's dispatch");

    // the loader finds a bank over 1,024 events in the third tile
    l = dw_layer();
    place_words(DESC_AREA + 40'h300, pack_layer(l), 8);
    u_disp.log_q.delete();
    u_dma.arm_error(JOB_ELOAD, 2, ERR_IBUF_OVERFLOW, CHAN_NONE, '0);
    dma_from = u_dma.log_q.size();
    push_cmd(OP_LAYER, 16'hD005, DESC_AREA + 40'h300, slot);
    expect_halt(slot, ERR_IBUF_OVERFLOW, CHAN_NONE, '0, "DW input overflow");
    loads = 0;
    for (int i = dma_from; i < u_dma.log_q.size(); i++) begin
      if (u_dma.log_q[i].job.kind == JOB_ELOAD) loads++;
    end
    check_eq(loads, 3, "DW loads up to the one that overflowed");
    // A depthwise tile is dispatched once its load is taken, and the error reaches the sequencer a
    // few cycles after the DMA shows it, so the tile that overflows may have its job already. No
    // job may follow the flush, and none may name a later tile.
    check(u_disp.log_q.size() <= 3, "a DW tile job for a tile after the one that overflowed");
    foreach (u_disp.log_q[i]) begin
      check(u_disp.log_q[i].cycle < u_dma.flush_cycle, "a DW tile job taken after the flush");
    end
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "DW input overflow");

    // an event packet read fails in the second tile of a sliced layer
    l = dw_layer();
    l.carry = 0;
    l.in_c = 1200;
    l.out_c = 1200;
    l.tile_h = 2;
    l.ring_log2 = 3;
    l.weight_words = 27;
    l.param_words = 27;
    place_words(DESC_AREA + 40'h380, pack_layer(l), 8);
    u_disp.log_q.delete();
    u_dma.arm_error(JOB_ELOAD, 1, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'h04_0000_1230);
    push_cmd(OP_LAYER, 16'hD006, DESC_AREA + 40'h380, slot);
    expect_halt(slot, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'h04_0000_1230, "DW load SLVERR");
    check(u_disp.log_q.size() <= 3, "a DW tile job for the tile whose load failed");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    clear_error(slot, "DW load SLVERR");

    // abort once the dispatcher holds DW jobs, then the ring runs clean
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    void'(put_cmd(OP_LAYER, 16'hD007, DESC_AREA + 40'h380));
    wr(R_RING_HEAD, 32'(ring_head));
    for (int i = 0; i < 40000 && u_disp.log_q.size() < 4; i++) @(negedge clk);
    check(u_disp.log_q.size() >= 4, "the DW layer never reached its fourth unit");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    wait_status(ST_BUSY | ST_ABORTING, 0, 4000);
    tiles = u_disp.log_q.size();
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after a DW abort");
    check_eq(u_dma.flushes_busy, 0, "flush while the DMA was busy");
    repeat (100) @(negedge clk);
    check_eq(u_disp.log_q.size(), tiles, "tile jobs after the abort");
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    run_layer(dw_layer(), 16'hD008, DESC_AREA);
    end_test();
  endtask

  // READ-AHEAD
  // Completions as the testbench sees them: the cycle of each, the later of the last store and
  // last fire done seen by then, and CNT_CYCLES as latched by it.
  longint completion_cycle    [$];
  longint completion_last_done[$];
  longint completion_count    [$];
  bit     completed;

  // Cycles in which a read-ahead job and a job of the layer were offered together
  int     contended;

  always @(negedge clk) begin
    if (rst_n && dut.ahead_job_valid && dut.seq_job_valid) contended++;
    if (completed) completion_count.push_back(longint'(dut.cnt_cycles));
    completed = rst_n && dut.tag_write;
    if (completed) begin
      completion_cycle.push_back(u_dma.cycle + 1);
      completion_last_done.push_back(imax64(u_dma.last_store_done_cycle, u_fire.last_done_cycle));
    end
  end

  function automatic void clear_completions();
    completion_cycle.delete();
    completion_last_done.delete();
    completion_count.delete();
  endfunction

  // Deferred jobs of the log from an index on, with their tags cleared
  function automatic void ahead_jobs(input int from, ref cmb_dma_job_t jobs[$]);
    jobs.delete();
    for (int i = from; i < u_dma.log_q.size(); i++) begin
      if (u_dma.log_q[i].job.deferred) begin
        cmb_dma_job_t j;
        j     = u_dma.log_q[i].job;
        j.tag = '0;
        jobs.push_back(j);
      end
    end
  endfunction

  // A layer read ahead: its slot and descriptor, and its weights and parameters when loaded
  function automatic void expect_ahead(input layer_t l, input int slot,
                                       input logic [39:0] desc_addr, input bit weights,
                                       ref cmb_dma_job_t jobs[$]);
    expect_t e;
    expect_layer(l, slot_addr(slot), desc_addr, e);
    for (int i = 0; i < (weights ? 4 : 2); i++) begin
      cmb_dma_job_t j;
      j          = e.dma_q[i];
      j.deferred = 1'b1;
      jobs.push_back(j);
    end
  endfunction

  // Log index of the first job from an index on that matches, or -1
  function automatic int find_job(input int from, input cmb_job_e kind, input bit deferred,
                                  input logic [39:0] addr);
    for (int i = from; i < u_dma.log_q.size(); i++) begin
      if ((u_dma.log_q[i].job.kind == kind) && (u_dma.log_q[i].job.deferred == deferred)
          && (u_dma.log_q[i].job.addr == addr)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Three layers with no barrier: B, on the other sub-bank, is read ahead with its weights while
  // A runs, and C, on B's sub-bank, only up to its descriptor check while B runs.
  // The DMA model holds a second event load or store until the done of the one before it, and
  // takes it in the cycle that done arrives. The checker's open-job counts must let it through.
  task automatic t_take_at_done();
    layer_t l;
    begin_test("take_at_done");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    foreach (take_at_done[k]) take_at_done[k] = 0;
    u_dma.take_on_done  = 1'b1;
    u_dma.ready_percent = 100;
    u_dma.load_delay    = 100;
    u_dma.store_delay   = 200;

    run_layer(base_layer(), 16'hF001, DESC_AREA);
    l = base_layer();
    l.carry = 0;
    l.tile_h = 2;
    l.out_c = 640;
    l.ring_log2 = 3;
    run_layer(l, 16'hF002, DESC_AREA + 40'h100);

    u_dma.take_on_done  = 1'b0;
    u_dma.ready_percent = 70;
    u_dma.load_delay    = 0;
    u_dma.store_delay   = 0;
    $display("[%0t] take_at_done: event loads %0d, stores %0d", $time, take_at_done[JOB_ELOAD],
             take_at_done[JOB_ESTORE]);
    check(take_at_done[JOB_ELOAD] > 0, "no event load was taken with an event load done");
    check(take_at_done[JOB_ESTORE] > 0, "no store was taken with a store done");
    end_test();
  endtask

  task automatic t_prefetch();
    layer_t              a;
    layer_t              b;
    layer_t              c;
    expect_t             ea;
    expect_t             eb;
    int                  slot_a;
    int                  slot_b;
    int                  slot_c;
    int                  dma_from;
    int                  fetches;
    int                  index;
    cmb_dma_job_t        got      [$];
    cmb_dma_job_t        want     [$];
    cmb_dma_job_t        own      [$];
    words_t              w;
    logic         [31:0] data;
    begin_test("prefetch");
    do_reset();
    ring_init(RING_ADDR, 8);
    wr(R_CTRL, CTRL_ENABLE);
    clear_completions();
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    dma_from            = u_dma.log_q.size();
    contended           = 0;
    // a slow job port, so that read-ahead jobs meet jobs of the layer
    u_dma.ready_percent = 25;

    a                   = base_layer();
    b                   = pw_layer();
    b.weight_sub        = 1;
    b.weight_addr       = 40'h03_0002_0000;
    b.param_addr        = 40'h03_0003_0000;
    c                   = base_layer();
    c.weight_sub        = 1;
    c.weight_addr       = 40'h03_0004_0000;
    c.param_addr        = 40'h03_0005_0000;
    w                   = pack_layer(c);
    place_words(DESC_AREA, pack_layer(a), 8);
    place_words(DESC_AREA + 40'h100, pack_layer(b), 8);
    place_words(DESC_AREA + 40'h200, w, 8);
    slot_a = put_cmd(OP_LAYER, 16'hE001, DESC_AREA);
    slot_b = put_cmd(OP_LAYER, 16'hE002, DESC_AREA + 40'h100);
    slot_c = put_cmd(OP_LAYER, 16'hE003, DESC_AREA + 40'h200);
    wr(R_RING_HEAD, 32'(ring_head));

    // The port is held while a read-ahead job waits, until a job of the layer waits beside it. A
    // random ready pattern alone lets the two miss each other for some seeds.
    for (int cycle = 0; (cycle < 20000) && (contended == 0); cycle++) begin
      @(negedge clk);
      u_dma.ready_percent = dut.ahead_job_valid ? 0 : 25;
    end
    u_dma.ready_percent = 25;

    wait_tail(slot_c + 1, 400000);
    wait_status(ST_BUSY, 0, 2000);
    u_dma.ready_percent = 70;
    expect_reg(R_LAST_TAG, 32'hE003, "LAST_TAG after the chain");
    expect_reg(R_CNT_LAYERS, 3, "CNT_LAYERS after the chain");
    check_eq(completion_cycle.size(), 3, "completions");
    check_eq(completion_count.size(), 3, "counter latches");
    if ((completion_cycle.size() != 3) || (completion_count.size() != 3)) begin
      end_test();
      return;
    end

    // B's slot, descriptor, weights and parameters, then C's slot and descriptor
    ahead_jobs(dma_from, got);
    expect_ahead(b, slot_b, DESC_AREA + 40'h100, 1'b1, want);
    expect_ahead(c, slot_c, DESC_AREA + 40'h200, 1'b0, want);
    check_eq(got.size(), want.size(), "read-ahead jobs");
    foreach (want[i]) begin
      if ((i < got.size()) && (got[i] !== want[i])) begin
        check(0, $sformatf("read-ahead job %0d: got %p, expected %p", i, got[i], want[i]));
      end
    end
    index = find_job(dma_from, JOB_WLOAD, 1'b1, b.param_addr);
    check((index >= 0) && (u_dma.log_q[index].cycle < completion_cycle[0]),
          "B's parameters were not read ahead while A ran");
    index = find_job(dma_from, JOB_FETCH, 1'b1, slot_addr(slot_c));
    check(
        (index >= 0) && (u_dma.log_q[index].cycle > completion_cycle[0])
          && (u_dma.log_q[index].cycle < completion_cycle[1]),
        "C's slot was not read ahead while B ran");

    // Only A fetches its slot and descriptor itself, B loads no weights of its own, and C loads
    // its weights once B, on the same sub-bank, has completed.
    expect_layer(a, slot_addr(slot_a), DESC_AREA, ea);
    expect_layer(b, slot_addr(slot_b), DESC_AREA + 40'h100, eb);
    fetches = 0;
    own.delete();
    for (int i = dma_from; i < u_dma.log_q.size(); i++) begin
      if (!u_dma.log_q[i].job.deferred && (u_dma.log_q[i].job.kind == JOB_FETCH)) fetches++;
      if (!u_dma.log_q[i].job.deferred && (u_dma.log_q[i].job.kind == JOB_WLOAD)) begin
        own.push_back(u_dma.log_q[i].job);
        if (u_dma.log_q[i].job.sub) begin
          check(u_dma.log_q[i].cycle > completion_cycle[1], "C's weights before B completed");
        end
      end
    end
    check_eq(fetches, 2, "fetches not read ahead");
    check_eq(own.size(), 4, "weight and parameter loads not read ahead");
    if (own.size() == 4) begin
      check(
          (own[0].addr == a.weight_addr) && (own[1].addr == a.param_addr)
            && (own[2].addr == c.weight_addr) && (own[3].addr == c.param_addr),
          "weight loads of the layers that were not loaded ahead");
    end

    // B's units start after A completed, C's after B
    check_eq(u_disp.log_q.size(), 2 * ea.tile_q.size() + eb.tile_q.size(),
             "tile jobs of the chain");
    if (u_disp.log_q.size() > ea.tile_q.size() + eb.tile_q.size()) begin
      check(u_disp.log_q[ea.tile_q.size()].cycle > completion_cycle[0],
            "B's first tile job before A completed");
      check(
          u_disp.log_q[ea.tile_q.size()].job.first_of_layer && u_disp.log_q[ea.tile_q.size()].job.wsub,
          "B's first tile job");
      check(u_disp.log_q[ea.tile_q.size()+eb.tile_q.size()].cycle > completion_cycle[1],
            "C's first tile job before B completed");
    end

    // A counts from its slot fetch, B and C from the cycle after the layer before them completed
    check_eq(completion_count[0], completion_last_done[0] - u_dma.log_q[dma_from].cycle + 1,
             "A's CNT_CYCLES");
    check_eq(completion_count[1], completion_last_done[1] - completion_cycle[0], "B's CNT_CYCLES");
    check_eq(completion_count[2], completion_last_done[2] - completion_cycle[1], "C's CNT_CYCLES");

    check(
        desc === cmb_desc_t'({w[31], w[30], w[29], w[28], w[27], w[26], w[25], w[24], w[23],
                                w[22], w[21], w[20], w[19], w[18], w[17], w[16], w[15], w[14],
                                w[13], w[12], w[11], w[10], w[9], w[8], w[7], w[6], w[5], w[4],
                                w[3], w[2], w[1], w[0]}),
        "desc output after the chain");
    check(geom === expect_geom(c), $sformatf("geom %p, expected %p", geom, expect_geom(c)));
    rd(R_STATUS, data);
    check_eq(data, 0, "STATUS after the chain");
    $display("[%0t] prefetch: %0d cycles with a read-ahead job and a layer job offered together",
             $time, contended);
    check(contended > 0, "no read-ahead job met a job of the layer at the port");
    end_test();
  endtask

  // Errors met while reading ahead are reported on the next command once the layer before it
  // has completed. An error of the running layer, and an abort, drop what was read ahead.
  task automatic t_prefetch_errors();
    layer_t        a;
    layer_t        b;
    layer_t        bad;
    int            slot_a;
    int            slot_b;
    int            dma_from;
    int            index;
    int            polls;
    logic   [31:0] layers_before;
    logic   [31:0] data;
    begin_test("prefetch_errors");
    do_reset();
    ring_init(RING_ADDR, 16);
    wr(R_IRQ_ENABLE, IRQ_ERROR);
    wr(R_CTRL, CTRL_ENABLE);
    a             = base_layer();
    b             = base_layer();
    b.weight_sub  = 1;
    b.weight_addr = 40'h03_0002_0000;
    b.param_addr  = 40'h03_0003_0000;
    bad           = b;
    bad.out_w     = 11;
    place_words(DESC_AREA, pack_layer(a), 8);
    place_words(DESC_AREA + 40'h100, pack_layer(b), 8);
    place_words(DESC_AREA + 40'h200, pack_layer(bad), 8);

    // SLVERR on the weights read ahead: A completes, then B halts the ring
    dma_from = u_dma.log_q.size();
    u_dma.arm_error(JOB_WLOAD, 2, ERR_AXI_SLVERR, CHAN_WEIGHT, 40'h03_0002_0040);
    rd(R_CNT_LAYERS, layers_before);
    slot_a = put_cmd(OP_LAYER, 16'hE101, DESC_AREA);
    slot_b = put_cmd(OP_LAYER, 16'hE102, DESC_AREA + 40'h100);
    wr(R_RING_HEAD, 32'(ring_head));
    wait_tail(slot_b, 200000);
    expect_halt(slot_b, ERR_AXI_SLVERR, CHAN_WEIGHT, 40'h03_0002_0040, "weights read ahead");
    expect_reg(R_LAST_TAG, 32'hE101, "LAST_TAG once the weights read ahead failed");
    expect_reg(R_CNT_LAYERS, layers_before + 1, "CNT_LAYERS once the weights read ahead failed");
    check(find_job(dma_from, JOB_WLOAD, 1'b1, b.weight_addr) >= 0,
          "B's weights were not read ahead");
    check(find_job(dma_from, JOB_WLOAD, 1'b1, b.param_addr) < 0,
          "parameters read after the failing weights");
    clear_error(slot_b, "weights read ahead");

    // DECERR on the slot read ahead
    u_dma.arm_error(JOB_FETCH, 2, ERR_AXI_DECERR, CHAN_CMD, slot_addr(ring_head + 1));
    slot_a = put_cmd(OP_LAYER, 16'hE103, DESC_AREA);
    slot_b = put_cmd(OP_LAYER, 16'hE104, DESC_AREA + 40'h100);
    wr(R_RING_HEAD, 32'(ring_head));
    wait_tail(slot_b, 200000);
    expect_halt(slot_b, ERR_AXI_DECERR, CHAN_CMD, slot_addr(slot_b), "slot read ahead");
    expect_reg(R_LAST_TAG, 32'hE103, "LAST_TAG once the slot read ahead failed");
    clear_error(slot_b, "slot read ahead");

    // a descriptor that fails its check ahead
    slot_a = put_cmd(OP_LAYER, 16'hE105, DESC_AREA);
    slot_b = put_cmd(OP_LAYER, 16'hE106, DESC_AREA + 40'h200);
    wr(R_RING_HEAD, 32'(ring_head));
    wait_tail(slot_b, 200000);
    expect_halt(slot_b, ERR_DESC_SHAPE, CHAN_NONE, '0, "descriptor checked ahead");
    expect_reg(R_LAST_TAG, 32'hE105, "LAST_TAG once the descriptor checked ahead failed");
    clear_error(slot_b, "descriptor checked ahead");

    // a bad opcode read ahead
    slot_a = put_cmd(OP_LAYER, 16'hE107, DESC_AREA);
    slot_b = put_cmd(8'h07, 16'hE108, '0);
    wr(R_RING_HEAD, 32'(ring_head));
    wait_tail(slot_b, 200000);
    expect_halt(slot_b, ERR_BAD_OPCODE, CHAN_NONE, '0, "opcode read ahead");
    expect_reg(R_LAST_TAG, 32'hE107, "LAST_TAG once the opcode read ahead failed");
    clear_error(slot_b, "opcode read ahead");

    // an error of the running layer: B is fetched again after CLEAR
    dma_from = u_dma.log_q.size();
    u_dma.arm_error(JOB_ELOAD, 6, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'hA5_0000_0100);
    slot_a = put_cmd(OP_LAYER, 16'hE109, DESC_AREA);
    slot_b = put_cmd(OP_LAYER, 16'hE10A, DESC_AREA + 40'h100);
    wr(R_RING_HEAD, 32'(ring_head));
    expect_halt(slot_a, ERR_AXI_SLVERR, CHAN_EVT_RD, 40'hA5_0000_0100,
                "error of the running layer");
    check(find_job(dma_from, JOB_FETCH, 1'b1, slot_addr(slot_b)) >= 0,
          "B's slot was not read ahead before the error");
    dma_from = u_dma.log_q.size();
    clear_error(slot_a, "error of the running layer");
    wait_tail(slot_b + 1, 200000);
    expect_reg(R_LAST_TAG, 32'hE10A, "LAST_TAG of the layer after the failing one");
    check(find_job(dma_from, JOB_FETCH, 1'b0, slot_addr(slot_b)) >= 0,
          "B's slot was not fetched again");
    check(find_job(dma_from, JOB_WLOAD, 1'b0, b.weight_addr) >= 0,
          "B's weights were not loaded again");

    // an abort while B's weights are read ahead
    dma_from = u_dma.log_q.size();
    slot_a   = put_cmd(OP_LAYER, 16'hE10B, DESC_AREA);
    slot_b   = put_cmd(OP_LAYER, 16'hE10C, DESC_AREA + 40'h100);
    wr(R_RING_HEAD, 32'(ring_head));
    index = -1;
    polls = 0;
    while (index < 0 && polls < 200000) begin
      @(negedge clk);
      index = find_job(dma_from, JOB_WLOAD, 1'b1, b.weight_addr);
      polls++;
    end
    check(index >= 0, "B's weights were not read ahead before the abort");
    wr(R_CTRL, CTRL_ENABLE | CTRL_ABORT);
    wait_status(ST_BUSY, 0, 20000);
    rd(R_IRQ_STATUS, data);
    check(data[2], "IRQ_STATUS.ABORTED after the abort");
    expect_reg(R_RING_TAIL, 32'(ring_head), "RING_TAIL after the abort");
    expect_reg(R_CTRL, 32'h0, "CTRL.ENABLE after the abort");
    expect_reg(R_LAST_TAG, 32'hE10A, "LAST_TAG after the abort");
    wr(R_IRQ_STATUS, 32'h7);
    wr(R_CTRL, CTRL_ENABLE);
    u_disp.log_q.delete();
    u_fire.log_q.delete();
    run_layer(b, 16'hE10D, DESC_AREA + 40'h100);
    end_test();
  endtask

  // MAIN
  string only;
  string skip;

  function automatic bit selected(string name);
    return (only == "" || only == name) && skip != name;
  endfunction

  initial begin
    rst_n  = 1'b0;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("TEST=%s", only)) only = "";
    if (!$value$plusargs("SKIP=%s", skip)) skip = "";
    repeat (3) @(negedge clk);

    if (selected("reset_values")) t_reset_values();
    if (selected("first_cycle_access")) t_first_cycle_access();
    if (selected("register_access")) t_register_access();
    if (selected("irq_register")) t_irq_register();
    if (selected("ring_wrap")) t_ring_wrap();
    if (selected("barrier_interrupt_order")) t_barrier_interrupt_order();
    if (selected("bad_opcode")) t_bad_opcode();
    if (selected("desc_errors")) t_desc_errors();
    if (selected("missing_bands")) t_missing_bands();
    if (selected("layers")) t_layers();
    if (selected("abort")) t_abort();
    if (selected("dma_error")) t_dma_error();
    if (selected("reset_mid_layer")) t_reset_mid_layer();
    if (selected("disable")) t_disable();
    if (selected("w1c_collision")) t_w1c_collision();
    if (selected("fire_error")) t_fire_error();
    if (selected("merge")) t_merge();
    if (selected("mode_errors")) t_mode_errors();
    if (selected("dw")) t_dw();
    if (selected("prefetch")) t_prefetch();
    if (selected("prefetch_errors")) t_prefetch_errors();
    if (selected("take_at_done")) t_take_at_done();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "cmdproc unit tests failed");
    $display("PASS tb_cmdproc");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (4_000_000) @(posedge clk);
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
