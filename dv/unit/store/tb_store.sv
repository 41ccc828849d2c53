module tb_store;
  import cmb_pkg::*;

  localparam int MAX_LAYERS = 16;
  localparam int MAX_JOBS = 4096;
  localparam int MAX_RECORDS = 16384;
  localparam int MAX_RING = 65536;
  localparam int MAX_ENTRIES = 32768;
  localparam int MAX_REGION = 65536;
  localparam int MAX_TABLE = 16384;
  localparam longint unsigned LAYER_CYCLES = 400000;
  localparam int GUARD_LINES = 4;
  localparam logic [127:0] GUARD = {16{8'ha5}};

  localparam int EXPECT_CLEAN = 0;
  localparam int EXPECT_OVERFLOW = 1;
  localparam int EXPECT_EVT_ERROR = 2;
  localparam int EXPECT_PTR_ERROR = 3;
  localparam int EXPECT_STOP = 4;
  localparam int EXPECT_RESET = 5;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic flush;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // CASE DATA
  string               case_dir;
  logic        [ 31:0] sizes                    [          8];
  logic        [511:0] configs                  [ MAX_LAYERS];
  logic        [159:0] jobs                     [   MAX_JOBS];
  logic        [159:0] records                  [MAX_RECORDS];
  logic        [255:0] ring_words               [   MAX_RING];
  logic        [ 39:0] entries                  [MAX_ENTRIES];
  logic        [127:0] region                   [ MAX_REGION];
  logic        [127:0] table_image              [  MAX_TABLE];

  int unsigned         ring_ready_percent = 100;
  int unsigned         seg_gap_percent = 0;
  int unsigned         job_gap_percent = 0;
  int unsigned         done_ready_percent = 100;
  int unsigned         min_outstanding = 0;
  int unsigned         min_rate_permille = 0;
  int unsigned         failures = 0;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // DUT
  cmb_desc_t                     desc;
  cmb_geom_t                     geom;
  logic                          job_valid;
  logic                          job_ready;
  cmb_dma_job_t                  job;
  logic                          done_valid;
  logic                          done_ready;
  // The error cause, channel and address of a done are checked on the status ports instead.
  // verilator lint_off UNUSEDSIGNAL
  cmb_dma_done_t                 done;
  // verilator lint_on UNUSEDSIGNAL
  logic                          stop;
  logic                          error;
  cmb_err_e                      error_cause;
  cmb_chan_e                     error_chan;
  logic          [         39:0] error_addr;
  logic                          idle;

  logic          [  AXI_IDW-1:0] awid;
  logic          [   AXI_AW-1:0] awaddr;
  logic          [          7:0] awlen;
  logic                          awvalid;
  logic                          awready;
  logic          [   AXI_DW-1:0] wdata;
  logic          [AXI_STRBW-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic          [  AXI_IDW-1:0] bid;
  logic          [          1:0] bresp;
  logic                          bvalid;
  logic                          bready;

  cmb_seg_if seg_if ();
  cmb_ebank_if ring_if ();
  cmb_ebank_if ring1_if ();

  cmb_dma_store u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .desc       (desc),
      .geom       (geom),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job        (job),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .done       (done),
      .seg        (seg_if),
      .ring_rd    (ring_if),
      .ring_rd1   (ring1_if),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready),
      .stop       (stop),
      .error      (error),
      .error_cause(error_cause),
      .error_chan (error_chan),
      .error_addr (error_addr),
      .idle       (idle)
  );

  // MEMORY
  logic [AXI_IDW-1:0] unused_rid;
  logic [ AXI_DW-1:0] unused_rdata;
  logic [        1:0] unused_rresp;
  logic               unused_rlast;
  logic               unused_rvalid;
  logic               unused_arready;

  cmb_axi_mem #(
      .ID_WIDTH(AXI_IDW)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (3'd4),
      .s_axi_awburst(2'b01),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   ('0),
      .s_axi_araddr ('0),
      .s_axi_arlen  ('0),
      .s_axi_arsize (3'd4),
      .s_axi_arburst(2'b01),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(unused_arready),
      .s_axi_rid    (unused_rid),
      .s_axi_rdata  (unused_rdata),
      .s_axi_rresp  (unused_rresp),
      .s_axi_rlast  (unused_rlast),
      .s_axi_rvalid (unused_rvalid),
      .s_axi_rready (1'b0)
  );

  // OUTPUT RING BANKS
  // Reads take the word at the grant and return it two cycles later, as the scratchpad does.
  // The two read ports are granted independently, so either may go first.
  logic [EVT_WORD_W-1:0] ring_mem       [EVT_BANKS] [EVT_DEPTH];
  logic                  grant_q;
  logic [           1:0] ring_rvalid_q;
  logic [EVT_WORD_W-1:0] ring_rdata_q   [        2];
  logic                  grant1_q;
  logic [           1:0] ring1_rvalid_q;
  logic [EVT_WORD_W-1:0] ring1_rdata_q  [        2];

  assign ring_if.ready   = ring_if.valid && grant_q && rst_n;
  assign ring_if.rvalid  = ring_rvalid_q[1];
  assign ring_if.rdata   = ring_rdata_q[1];
  assign ring1_if.ready  = ring1_if.valid && grant1_q && rst_n;
  assign ring1_if.rvalid = ring1_rvalid_q[1];
  assign ring1_if.rdata  = ring1_rdata_q[1];

  always @(posedge clk) begin
    grant_q  <= ($urandom_range(99) < ring_ready_percent);
    grant1_q <= ($urandom_range(99) < ring_ready_percent);
    if (!rst_n) begin
      ring_rvalid_q  <= '0;
      ring1_rvalid_q <= '0;
    end else begin
      ring_rvalid_q[0] <= ring_if.valid && ring_if.ready;
      ring_rvalid_q[1] <= ring_rvalid_q[0];
      if (ring_if.valid && ring_if.ready) begin
        if (ring_if.write) fail("the store wrote the output ring");
        ring_rdata_q[0] <= ring_mem[ring_if.bank][ring_if.addr];
      end
      ring_rdata_q[1]   <= ring_rdata_q[0];
      ring1_rvalid_q[0] <= ring1_if.valid && ring1_if.ready;
      ring1_rvalid_q[1] <= ring1_rvalid_q[0];
      if (ring1_if.valid && ring1_if.ready) begin
        if (ring1_if.write) fail("the store wrote the output ring");
        ring1_rdata_q[0] <= ring_mem[ring1_if.bank][ring1_if.addr];
      end
      ring1_rdata_q[1] <= ring1_rdata_q[0];
    end
  end

  // LAYER STATE
  int unsigned             layer;
  logic            [511:0] cfg;
  longint unsigned         out_region;
  longint unsigned         region_bytes;
  longint unsigned         out_ptab;
  int unsigned             ring_size;
  int unsigned             layer_jobs;
  int unsigned             first_job;
  int unsigned             expect_kind;
  bit                      abort;
  bit                      fresh_reset;  // the layer starts in the first cycle after a reset
  int unsigned             dones;
  int unsigned             ring_head;
  longint unsigned         ring_written;
  longint unsigned         ring_freed;
  int unsigned             free_expect                                                       [$];

  function automatic longint unsigned field(logic [511:0] value, int offset, int width);
    return longint'((value >> offset) & ((512'd1 << width) - 1));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Indices are plain integers, wider than the tables they select from.
  function automatic longint unsigned job_field(int unsigned index, int offset, int width);
    return longint'((jobs[index] >> offset) & ((160'd1 << width) - 1));
  endfunction

  function automatic longint unsigned rec_field(int unsigned index, int offset, int width);
    return longint'((records[index] >> offset) & ((160'd1 << width) - 1));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // WRITE MONITOR
  // Tracks every burst from AW to B, marks acknowledged beats, and keeps the first error response.
  // The monitors update queues and counters with blocking assignments, because later statements
  // of the same step read them.
  // verilator lint_off BLKSEQ
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } burst_t;

  burst_t                        evt_bursts          [$];
  burst_t                        ptr_bursts          [$];
  bit                            acked               [longint unsigned];
  int unsigned                   outstanding;
  bit                            saw_b_error;
  longint unsigned               b_error_addr;
  logic            [AXI_IDW-1:0] b_error_id;
  logic            [        1:0] b_error_resp;
  int unsigned                   b_error_outstanding;
  longint unsigned               w_beats;
  longint unsigned               first_w_cycle;
  longint unsigned               last_w_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr  = 64'(awaddr);
        burst.beats = int'(awlen) + 1;
        if (awid == AXI_IDW'(CHAN_EVT_WR)) begin
          if (burst.addr < out_region || burst.addr + 16 * burst.beats > out_region + region_bytes)
            fail($sformatf(
                 "packet burst %h of %0d beats leaves the output region", awaddr, burst.beats));
          evt_bursts.push_back(burst);
        end else begin
          if (burst.addr < out_ptab || burst.addr >= out_ptab + 16 * field(cfg, 264, 24))
            fail($sformatf("pointer write %h outside the table", awaddr));
          ptr_bursts.push_back(burst);
        end
        outstanding++;
      end

      if (wvalid && wready) begin
        if (w_beats == 0) first_w_cycle = cycle;
        last_w_cycle = cycle;
        w_beats++;
      end

      if (bvalid && bready) begin
        burst_t burst;
        if (bid == AXI_IDW'(CHAN_EVT_WR) && evt_bursts.size() != 0) begin
          burst = evt_bursts.pop_front();
        end else if (bid == AXI_IDW'(CHAN_PTR_WR) && ptr_bursts.size() != 0) begin
          burst = ptr_bursts.pop_front();
        end else begin
          fail($sformatf("response with ID %0d and no write outstanding", bid));
          burst = '{0, 0};
        end
        if (bresp != 2'b00 && !saw_b_error) begin
          saw_b_error         = 1'b1;
          b_error_addr        = burst.addr;
          b_error_id          = bid;
          b_error_resp        = bresp;
          b_error_outstanding = outstanding;
        end
        for (int unsigned beat = 0; beat < burst.beats; beat++) acked[burst.addr+16*beat] = 1'b1;
        outstanding--;
      end
    end
  end

  // RING SPACE RETURNED BY THE STORE
  always @(posedge clk) begin
    if (rst_n && seg_if.free_valid) begin
      ring_freed += 64'(seg_if.free_words);
      if (free_expect.size() == 0) begin
        fail("ring words freed with no record outstanding");
      end else begin
        if (int'(seg_if.free_words) != free_expect[0])
          fail($sformatf(
               "freed %0d ring words, the record had %0d", seg_if.free_words, free_expect[0]));
        void'(free_expect.pop_front());
      end
    end
  end
  // verilator lint_on BLKSEQ

  // JOB DRIVER
  // Every driver works on the falling edge: it sets its inputs there and reads a ready that the
  // next rising edge will take, so no simulator can race it against the DUT's registers.
  task automatic drive_jobs();
    for (int unsigned j = first_job; j < first_job + layer_jobs && !abort; j++) begin
      if (fresh_reset && j == first_job) begin
        if (!job_ready) fail("job refused in the first cycle after reset");
      end else begin
        while (!abort && $urandom_range(99) < job_gap_percent) @(negedge clk);
      end
      job                = '0;
      job.kind           = JOB_ESTORE;
      job.tag            = 4'(job_field(j, 12, 4));
      job.records        = 8'(job_field(j, 0, 8));
      job.first_of_layer = 1'(job_field(j, 8, 1));
      job_valid          = 1'b1;
      while (!job_ready && !abort) @(negedge clk);
      @(negedge clk);
      job_valid = 1'b0;
    end
  endtask

  // FIRE MODEL
  // Writes each record's words into free ring space, then offers the record.
  task automatic drive_records();
    for (int unsigned j = first_job; j < first_job + layer_jobs && !abort; j++) begin
      int unsigned count = int'(job_field(j, 0, 8));
      int unsigned first = int'(job_field(j, 16, 24));
      for (int unsigned r = first; r < first + count && !abort; r++) begin
        int unsigned left = int'(rec_field(r, 52, 16));
        int unsigned body = int'(rec_field(r, 68, 16));
        int unsigned right = int'(rec_field(r, 84, 16));
        int unsigned total = left + body + right;
        int unsigned word = int'(rec_field(r, 100, 32));
        int unsigned start = ring_head;
        while (!abort && (ring_written - ring_freed + 64'(total) > 64'(ring_size))) @(negedge clk);
        while (!abort && $urandom_range(99) < seg_gap_percent) @(negedge clk);
        if (abort) break;
        for (int unsigned w = 0; w < total; w++) begin
          int unsigned index = (start + w) % ring_size;
          logic [EVT_BANK_W-1:0] bank = desc.ring_bank
                                        + EVT_BANK_W'(index % (1 << desc.ring_banks_log2));
          ring_mem[bank][index>>desc.ring_banks_log2] = ring_words[word+w];
        end
        ring_written += 64'(total);
        ring_head = (start + total) % ring_size;
        if (total != 0) free_expect.push_back(total);

        seg_if.rec.row           = 16'(rec_field(r, 0, 16));
        seg_if.rec.strip         = 16'(rec_field(r, 16, 16));
        seg_if.rec.slice         = 8'(rec_field(r, 32, 8));
        seg_if.rec.col_base      = 12'(rec_field(r, 40, 12));
        seg_if.rec.chan_major    = 1'(rec_field(r, 132, 1));
        seg_if.rec.body_first    = 8'(rec_field(r, 133, 8));
        seg_if.rec.right_first   = 8'(rec_field(r, 141, 8));
        seg_if.rec.start_word    = 11'(start);
        seg_if.rec.first_of_unit = (r == first);
        seg_if.rec.last_of_unit  = (r == first + count - 1);
        seg_if.rec.left_words    = 16'(left);
        seg_if.rec.body_words    = 16'(body);
        seg_if.rec.right_words   = 16'(right);
        seg_if.valid             = 1'b1;
        while (!seg_if.ready && !abort) @(negedge clk);
        @(negedge clk);
        seg_if.valid = 1'b0;
      end
    end
  endtask

  // COMPLETIONS
  task automatic take_dones();
    int unsigned next = first_job;
    while (!abort && dones < layer_jobs) begin
      @(negedge clk);
      done_ready = ($urandom_range(99) < done_ready_percent);
      if (done_valid && done_ready) begin
        longint unsigned data_addr = job_field(next, 40, 40);
        int unsigned     beats = int'(job_field(next, 80, 24));
        int unsigned     ent_first = int'(job_field(next, 104, 24));
        int unsigned     ent_count = int'(job_field(next, 128, 16));
        if (done.kind != JOB_ESTORE || done.tag != 4'(job_field(
                next, 12, 4
            )) || done.error || done.events != '0)
          fail($sformatf(
               "done kind %0d tag %0d events %0d error %0d for job %0d",
               done.kind,
               done.tag,
               done.events,
               done.error,
               next
               ));
        for (int unsigned b = 0; b < beats; b++)
        if (!acked.exists(data_addr + 16 * b))
          fail($sformatf("job %0d done before the response for beat %h", next, data_addr + 16 * b));
        for (int unsigned e = ent_first; e < ent_first + ent_count; e++)
        if (!acked.exists(64'(entries[e])))
          fail($sformatf("job %0d done before the response for entry %h", next, entries[e]));
        next++;
        @(negedge clk);
        dones++;
        done_ready = 1'b0;
      end
    end
    done_ready = 1'b0;
  endtask

  // ERROR AND STOP WATCH
  task automatic watch();
    longint unsigned start = cycle;
    bit stopped = 1'b0;
    while (!abort) begin
      @(negedge clk);
      if (expect_kind == EXPECT_CLEAN) begin
        if (dones == layer_jobs) break;
        if (error) begin
          fail($sformatf("unexpected error %s at %h", error_cause.name(), error_addr));
          abort = 1'b1;
        end
      end else begin
        // Stop is a single-cycle pulse here, so the engine must hold it itself.
        stop = 1'b0;
        if (expect_kind == EXPECT_STOP && w_beats >= field(cfg, 416, 24) && !stopped) begin
          stop    = 1'b1;
          stopped = 1'b1;
        end
        if ((error || stopped) && idle) abort = 1'b1;
        if (expect_kind == EXPECT_RESET && w_beats >= field(cfg, 416, 24)) abort = 1'b1;
      end
      if (cycle - start > LAYER_CYCLES) begin
        fail($sformatf(
             "layer %0d timed out after %0d cycles, %0d of %0d jobs done",
             layer,
             LAYER_CYCLES,
             dones,
             layer_jobs
             ));
        abort = 1'b1;
      end
    end
  endtask

  // CHECKS
  task automatic check_images();
    int unsigned beats = int'(field(cfg, 192, 24));
    int unsigned reg_first = int'(field(cfg, 216, 24));
    int unsigned tab_first = int'(field(cfg, 240, 24));
    int unsigned tab_count = int'(field(cfg, 264, 24));
    int unsigned bad = 0;
    for (int unsigned b = 0; b < beats; b++) begin
      logic [127:0] got = u_mem.read_line(out_region + 16 * b);
      if (got !== region[reg_first+b]) begin
        if (bad < 8)
          fail($sformatf(
               "region beat %0d at %h: got %h, expected %h",
               b,
               out_region + 16 * b,
               got,
               region[reg_first+b]
               ));
        bad++;
      end
    end
    for (int unsigned e = 0; e < tab_count; e++) begin
      logic [127:0] got = u_mem.read_line(out_ptab + 16 * e);
      if (got !== table_image[tab_first+e]) begin
        if (bad < 16)
          fail($sformatf(
               "table entry %0d at %h: got %h, expected %h",
               e,
               out_ptab + 16 * e,
               got,
               table_image[tab_first+e]
               ));
        bad++;
      end
    end
    check_guards(beats, tab_count);
    if (bad != 0) fail($sformatf("layer %0d: %0d lines differ from the model", layer, bad));
  endtask

  task automatic check_guards(int unsigned beats, int unsigned tab_count);
    for (int unsigned g = 0; g < GUARD_LINES; g++) begin
      longint unsigned data_line = out_region + 16 * (64'(beats) + 64'(g));
      longint unsigned table_line = out_ptab + 16 * (64'(tab_count) + 64'(g));
      if (u_mem.read_line(data_line) !== GUARD)
        fail($sformatf("line %h past the layer's data was written", data_line));
      if (u_mem.read_line(table_line) !== GUARD)
        fail($sformatf("line %h past the table was written", table_line));
    end
  endtask

  task automatic check_error();
    longint unsigned expected_addr = field(cfg, 376, 40);
    unique case (expect_kind)
      EXPECT_OVERFLOW: begin
        if (error_cause != ERR_OUT_OVERFLOW || error_chan != CHAN_EVT_WR || 64'(error_addr) != expected_addr)
          fail($sformatf(
               "overflow reported as %s on %s at %h, expected the beat at %h",
               error_cause.name(),
               error_chan.name(),
               error_addr,
               expected_addr
               ));
        if (saw_b_error) fail("a write failed in the overflow case");
      end
      EXPECT_EVT_ERROR, EXPECT_PTR_ERROR: begin
        cmb_err_e cause = (field(cfg, 292, 2) == 2) ? ERR_AXI_SLVERR : ERR_AXI_DECERR;
        cmb_chan_e chan = (expect_kind == EXPECT_EVT_ERROR) ? CHAN_EVT_WR : CHAN_PTR_WR;
        longint unsigned lo = field(cfg, 296, 40);
        if (!saw_b_error) fail("the injected error response never came");
        if (b_error_resp != 2'(field(cfg, 292, 2)) || b_error_id != AXI_IDW'(chan))
          fail($sformatf("first error response %b on ID %0d", b_error_resp, b_error_id));
        if (error_cause != cause || error_chan != chan || 64'(error_addr) != b_error_addr)
          fail($sformatf(
               "error reported as %s on %s at %h, expected %s on %s at %h",
               error_cause.name(),
               error_chan.name(),
               error_addr,
               cause.name(),
               chan.name(),
               b_error_addr
               ));
        if (b_error_addr > lo)
          fail($sformatf(
               "the failing burst %h does not hold the injected address %h", b_error_addr, lo));
        if (expect_kind == EXPECT_PTR_ERROR && 64'(error_addr) != expected_addr)
          fail($sformatf("pointer error at %h, expected %h", error_addr, expected_addr));
        if (expect_kind == EXPECT_EVT_ERROR && b_error_outstanding < 2)
          fail($sformatf("only %0d write outstanding when the error came", b_error_outstanding));
      end
      default: begin
        if (error) fail($sformatf("stop raised error %s", error_cause.name()));
      end
    endcase
    if (u_mem.writes_outstanding() != 0)
      fail($sformatf("idle with %0d writes still open at the memory", u_mem.writes_outstanding()));
    if (outstanding != 0) fail($sformatf("idle with %0d responses missing", outstanding));
  endtask

  // Resets the engine and the memory together with writes and ring reads in flight. The next
  // layer then offers its first job in the first cycle after the reset ends.
  task automatic reset_in_traffic();
    if (outstanding == 0) fail("no write was in flight at the reset");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    evt_bursts.delete();
    ptr_bursts.delete();
    free_expect.delete();
    acked.delete();
    outstanding  = 0;
    ring_written = ring_freed;
    rst_n        = 1'b1;
    @(negedge clk);
    fresh_reset = 1'b1;
  endtask

  // LAYER
  task automatic run_layer(int unsigned index);
    int unsigned beats;
    int unsigned tab_count;
    layer                 = index;
    cfg                   = configs[index];
    out_region            = field(cfg, 0, 40);
    region_bytes          = field(cfg, 40, 32);
    out_ptab              = field(cfg, 72, 40);
    layer_jobs            = int'(field(cfg, 160, 16));
    first_job             = int'(field(cfg, 176, 16));
    expect_kind           = int'(field(cfg, 288, 4));
    beats                 = int'(field(cfg, 192, 24));
    tab_count             = int'(field(cfg, 264, 24));

    desc                  = '0;
    desc.out_region_lo    = out_region[31:0];
    desc.out_region_hi    = 32'(out_region[39:32]);
    desc.out_region_bytes = 32'(region_bytes);
    desc.out_ptab_lo      = out_ptab[31:0];
    desc.out_ptab_hi      = 32'(out_ptab[39:32]);
    desc.ring_bank        = 5'(field(cfg, 112, 5));
    desc.ring_banks_log2  = 3'(field(cfg, 117, 3));
    geom                  = '0;
    geom.strips           = 16'(field(cfg, 120, 16));
    geom.out_strips       = 16'(field(cfg, 120, 16));
    geom.slices           = 8'(field(cfg, 136, 8));
    geom.pooled_h         = 16'(field(cfg, 144, 16));
    ring_size             = EVT_DEPTH << desc.ring_banks_log2;
    ring_head             = int'(field(cfg, 440, 11)) % ring_size;

    // Guard lines past the data (or the region, when it overflows) and the table catch stray writes.
    if (expect_kind == EXPECT_OVERFLOW) beats = int'((region_bytes + 15) >> 4);
    for (int unsigned g = 0; g < GUARD_LINES; g++) begin
      u_mem.write_line(out_region + 16 * (64'(beats) + 64'(g)), GUARD);
      u_mem.write_line(out_ptab + 16 * (64'(tab_count) + 64'(g)), GUARD);
    end
    if (expect_kind == EXPECT_EVT_ERROR || expect_kind == EXPECT_PTR_ERROR)
      u_mem.inject_error(field(cfg, 296, 40), field(cfg, 336, 40), 1'b1, 2'(field(cfg, 292, 2)));

    abort       = 1'b0;
    dones       = 0;
    saw_b_error = 1'b0;
    w_beats     = 0;
    acked.delete();
    if (!fresh_reset) @(negedge clk);

    fork
      drive_jobs();
      drive_records();
      take_dones();
      watch();
    join
    fresh_reset = 1'b0;

    if (expect_kind == EXPECT_CLEAN) begin
      repeat (4) @(negedge clk);
      if (!idle) fail($sformatf("layer %0d: not idle after its last done", index));
      if (u_mem.writes_outstanding() != 0) fail("writes still open after the last done");
      check_images();
      if (min_rate_permille != 0) begin
        longint unsigned span = last_w_cycle - first_w_cycle + 1;
        $display("layer %0d: %0d W beats in %0d cycles", index, w_beats, span);
        if (w_beats * 1000 < span * min_rate_permille)
          fail($sformatf(
               "write rate %0d beats in %0d cycles is under %0d per mille",
               w_beats,
               span,
               min_rate_permille
               ));
      end
    end else if (expect_kind == EXPECT_RESET) begin
      reset_in_traffic();
    end else begin
      check_error();
      if (expect_kind == EXPECT_OVERFLOW) check_guards(beats, tab_count);
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      stop  = 1'b0;
      @(negedge clk);
      if (error) fail("error still set after flush");
      if (!idle) fail("not idle after flush");
      u_mem.clear_errors();
      ring_written = ring_freed;
      free_expect.delete();
    end
    $display("layer %0d: %0d jobs, %0d beats, outcome %0d checked", index, layer_jobs, w_beats,
             expect_kind);
  endtask

  // MAIN
  initial begin
    int unsigned value;
    if (!$value$plusargs("CASE=%s", case_dir)) $fatal(1, "no +CASE=folder given");
    if ($value$plusargs("RING_READY=%d", value)) ring_ready_percent = value;
    if ($value$plusargs("SEG_GAP=%d", value)) seg_gap_percent = value;
    if ($value$plusargs("JOB_GAP=%d", value)) job_gap_percent = value;
    if ($value$plusargs("DONE_READY=%d", value)) done_ready_percent = value;
    if ($value$plusargs("MIN_OUTSTANDING=%d", value)) min_outstanding = value;
    if ($value$plusargs("MIN_RATE=%d", value)) min_rate_permille = value;

    $readmemh({case_dir, "/sizes.hex"}, sizes);
    $readmemh({case_dir, "/config.hex"}, configs, 0, sizes[0] - 1);
    $readmemh({case_dir, "/jobs.hex"}, jobs, 0, sizes[1] - 1);
    $readmemh({case_dir, "/records.hex"}, records, 0, sizes[2] - 1);
    $readmemh({case_dir, "/ring.hex"}, ring_words, 0, (sizes[3] == 0) ? 0 : sizes[3] - 1);
    $readmemh({case_dir, "/region.hex"}, region, 0, (sizes[4] == 0) ? 0 : sizes[4] - 1);
    $readmemh({case_dir, "/table.hex"}, table_image, 0, sizes[5] - 1);
    $readmemh({case_dir, "/entries.hex"}, entries);

    rst_n        = 1'b0;
    fresh_reset  = 1'b0;
    flush        = 1'b0;
    stop         = 1'b0;
    desc         = '0;
    geom         = '0;
    job_valid    = 1'b0;
    job          = '0;
    done_ready   = 1'b0;
    seg_if.valid = 1'b0;
    seg_if.rec   = '0;
    ring_written = 0;
    ring_freed   = 0;
    outstanding  = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int unsigned l = 0; l < sizes[0]; l++) run_layer(l);

    if (min_outstanding != 0 && u_mem.max_writes < min_outstanding)
      fail($sformatf(
           "at most %0d writes were outstanding, expected %0d", u_mem.max_writes, min_outstanding));
    $display("most writes outstanding: %0d", u_mem.max_writes);
    if (failures == 0) $display("PASS tb_store %s", case_dir);
    else $fatal(1, "FAIL tb_store %s, %0d failures", case_dir, failures);
    $finish;
  end

endmodule
