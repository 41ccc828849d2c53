`timescale 1ns / 1ps

module tb_dma
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
#(
    parameter int NUM_PE = 16
);

  import cmb_pkg::*;

  localparam longint unsigned TIMEOUT = 400_000;
  localparam int DW_BANKS = NUM_PE;

  logic      clk;
  logic      rst_n;
  logic      flush;
  cmb_desc_t desc;
  cmb_geom_t geom;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  cmb_axi_if axi ();
  cmb_dma_ctl_if ctl ();
  cmb_ebank_if evt_wr ();
  cmb_ebank_if evt_rd ();
  cmb_ebank_if evt_rd1 ();
  cmb_wbank_if #(.NUM_PE(NUM_PE)) wgt_wr ();
  cmb_seg_if seg ();
  cmb_dense_if dense ();
  cmb_merge_if merge ();
  cmb_ebank_if ingest_wr ();
  cmb_ebank_if ingest_wr_odd ();
  cmb_pebank_if #(.NUM_PE(NUM_PE)) pe_wr ();

  cmb_dma #(
      .NUM_PE(NUM_PE)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .desc  (desc),
      .geom  (geom),
      .axi   (axi),
      .ctl   (ctl),
      .evt_wr(evt_wr),
      .evt_rd(evt_rd),
      .evt_rd1(evt_rd1),
      .wgt_wr(wgt_wr),
      .seg   (seg),
      .dense (dense),
      .merge (merge),
      .pe_wr (pe_wr)
  );

  cmb_ingest u_ingest (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .dense  (dense),
      .even_wr(ingest_wr),
      .odd_wr (ingest_wr_odd)
  );

  // MEMORY
  cmb_axi_mem mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (axi.awid),
      .s_axi_awaddr (axi.awaddr),
      .s_axi_awlen  (axi.awlen),
      .s_axi_awsize (axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata  (axi.wdata),
      .s_axi_wstrb  (axi.wstrb),
      .s_axi_wlast  (axi.wlast),
      .s_axi_wvalid (axi.wvalid),
      .s_axi_wready (axi.wready),
      .s_axi_bid    (axi.bid),
      .s_axi_bresp  (axi.bresp),
      .s_axi_bvalid (axi.bvalid),
      .s_axi_bready (axi.bready),
      .s_axi_arid   (axi.arid),
      .s_axi_araddr (axi.araddr),
      .s_axi_arlen  (axi.arlen),
      .s_axi_arsize (axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid    (axi.rid),
      .s_axi_rdata  (axi.rdata),
      .s_axi_rresp  (axi.rresp),
      .s_axi_rlast  (axi.rlast),
      .s_axi_rvalid (axi.rvalid),
      .s_axi_rready (axi.rready)
  );

  // CYCLES
  longint unsigned cycle;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // WRITE COUNTS
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned wlast_count;
  int unsigned aw_beats;  // beats that the accepted addresses announce

  always @(posedge clk) begin
    if (rst_n && axi.awvalid && axi.awready) begin
      aw_count++;
      aw_beats += int'(axi.awlen) + 1;
    end
    if (rst_n && axi.wvalid && axi.wready) begin
      w_count++;
      if (axi.wlast) wlast_count++;
    end
  end

  // EVENT BANKS
  int unsigned evt_stall;
  logic evt_gate;
  logic [EVT_WORD_W-1:0] evt_written[logic [EVT_BANK_W+EVT_AW-1:0]];

  logic ingest_gate;
  longint unsigned ingest_beats;
  longint unsigned ingest_first;  // cycles of the first and last beat since ingest_begin
  longint unsigned ingest_last;

  assign evt_wr.ready    = evt_wr.valid && evt_gate;
  assign ingest_wr.ready = ingest_wr.valid && ingest_gate;
  assign ingest_wr.rvalid = 1'b0;
  assign ingest_wr.rdata  = '0;
  assign ingest_wr_odd.ready  = ingest_wr_odd.valid && ingest_gate;
  assign ingest_wr_odd.rvalid = 1'b0;
  assign ingest_wr_odd.rdata  = '0;

  always @(posedge clk) begin
    evt_gate    <= ($urandom_range(99) >= evt_stall);
    ingest_gate <= ($urandom_range(99) >= evt_stall);
    if (rst_n && evt_wr.valid && evt_wr.ready) begin
      if (!evt_wr.write) fail("event buffer port used for a read");
      if (evt_written.exists({evt_wr.bank, evt_wr.addr}))
        fail($sformatf("event bank %0d word %0d written twice", evt_wr.bank, evt_wr.addr));
      evt_written[{evt_wr.bank, evt_wr.addr}] = evt_wr.wdata;
    end
    if (rst_n && ingest_wr.valid && ingest_wr.ready) begin
      if (!ingest_wr.write) fail("ingest port used for a read");
      if (evt_written.exists({ingest_wr.bank, ingest_wr.addr}))
        fail($sformatf("event bank %0d word %0d written twice", ingest_wr.bank, ingest_wr.addr));
      evt_written[{ingest_wr.bank, ingest_wr.addr}] = ingest_wr.wdata;
    end
    if (rst_n && ingest_wr_odd.valid && ingest_wr_odd.ready) begin
      if (!ingest_wr_odd.write) fail("ingest port used for a read");
      if (evt_written.exists({ingest_wr_odd.bank, ingest_wr_odd.addr}))
        fail($sformatf("event bank %0d word %0d written twice", ingest_wr_odd.bank, ingest_wr_odd.addr));
      evt_written[{ingest_wr_odd.bank, ingest_wr_odd.addr}] = ingest_wr_odd.wdata;
    end
    if (rst_n && dense.valid && dense.ready && !dense.empty) begin
      if (ingest_beats == 0) ingest_first = cycle;
      ingest_last = cycle;
      ingest_beats++;
    end
  end

  // HELD REQUESTS
  // A word offered to the input buffer and a beat offered to ingest stay offered, unchanged,
  // until taken. Only a flush or reset withdraws them. The end of a dense job carries no data.
  localparam int DENSE_RUN_W = 20;
  localparam int DENSE_OFFER_W = AXI_DW + 2 * DENSE_RUN_W + 1 + EV_ROW_W + EV_COL_W + 2;

  logic                                    evt_waiting;
  logic [EVT_BANK_W+EVT_AW+EVT_WORD_W-1:0] evt_offer;
  logic                                    dense_waiting;
  logic [           DENSE_OFFER_W-1:0]     dense_offer;
  logic [           DENSE_OFFER_W-1:0]     dense_now;

  assign dense_now = {
    dense.empty ? AXI_DW'(0) : dense.data,
    dense.offset,
    dense.run_bytes,
    dense.row,
    dense.col,
    dense.empty,
    dense.last
  };

  always @(posedge clk) begin
    if (rst_n && evt_waiting && !(evt_wr.valid && {evt_wr.bank, evt_wr.addr, evt_wr.wdata} === evt_offer))
      fail($sformatf("event bank %0d word %0d withdrawn or changed while waiting", evt_offer[EVT_AW+EVT_WORD_W+:EVT_BANK_W],
                     evt_offer[EVT_WORD_W+:EVT_AW]));
    if (rst_n && dense_waiting && !(dense.valid && dense_now === dense_offer))
      fail("dense beat withdrawn or changed while waiting for ingest");
    evt_waiting   <= rst_n && !flush && evt_wr.valid && !evt_wr.ready;
    evt_offer     <= {evt_wr.bank, evt_wr.addr, evt_wr.wdata};
    dense_waiting <= rst_n && !flush && dense.valid && !dense.ready;
    dense_offer   <= dense_now;
  end

  // PER-PE BANKS
  // Every bank grants on its own, so a multi-bank write is often taken in part.
  int unsigned pe_stall;
  logic [DW_BANKS-1:0] pe_gate;
  logic [EVT_WORD_W-1:0] pe_written[logic [11:0]];
  longint unsigned pkt_beats;
  longint unsigned pkt_first;
  longint unsigned pkt_last;
  longint unsigned pkt_held;  // cycles a packet beat waited for the loader

  assign pe_wr.wr_ready = pe_wr.wr_valid & pe_gate;

  always @(posedge clk) begin
    for (int b = 0; b < DW_BANKS; b++) begin
      pe_gate[b] <= ($urandom_range(99) >= pe_stall);
      if (rst_n && pe_wr.wr_valid[b] && pe_wr.wr_ready[b]) begin
        if (pe_written.exists({4'(b), pe_wr.wr_addr[b]}))
          fail($sformatf("PE bank %0d word %0d written twice", b, pe_wr.wr_addr[b]));
        pe_written[{4'(b), pe_wr.wr_addr[b]}] = pe_wr.wr_data[b];
      end
    end
    if (rst_n && axi.rvalid && !axi.rready && (axi.rid == AXI_IDW'(CHAN_EVT_RD))) pkt_held++;
    if (rst_n && axi.rvalid && axi.rready && (axi.rid == AXI_IDW'(CHAN_EVT_RD))) begin
      if (pkt_beats == 0) pkt_first = cycle;
      pkt_last = cycle;
      pkt_beats++;
    end
  end

  // DENSE VECTOR
  // Beats of a dense store come from a queue that the script fills, as the merge unit would.
  logic [AXI_DW+AXI_STRBW-1:0] vector[$];

  assign merge.active           = 1'b0;
  assign merge.chan_major       = 1'b0;
  assign merge.out_region       = '0;
  assign merge.out_region_bytes = '0;
  assign merge.out_ptab         = '0;
  assign merge.strips           = '0;
  assign merge.slices           = '0;
  assign merge.rows             = '0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      if (flush) vector.delete();
      merge.dense_valid <= 1'b0;
      merge.dense_data  <= '0;
      merge.dense_strb  <= '0;
    end else begin
      if (merge.dense_valid && merge.dense_ready) void'(vector.pop_front());
      merge.dense_valid <= (vector.size() != 0);
      {merge.dense_data, merge.dense_strb} <= (vector.size() != 0) ? vector[0] : '0;
    end
  end

  // The store engine's ring reads get zero data two cycles after the grant.
  logic [1:0] ring_pipe;
  logic [1:0] ring_pipe1;

  assign evt_rd1.ready  = evt_rd1.valid;
  assign evt_rd1.rvalid = ring_pipe1[1];
  assign evt_rd1.rdata  = '0;

  always @(posedge clk) begin
    if (!rst_n) ring_pipe1 <= '0;
    else ring_pipe1 <= {ring_pipe1[0], evt_rd1.valid && evt_rd1.ready && !evt_rd1.write};
  end

  assign evt_rd.ready  = evt_rd.valid;
  assign evt_rd.rvalid = ring_pipe[1];
  assign evt_rd.rdata  = '0;

  always @(posedge clk) begin
    if (!rst_n) ring_pipe <= '0;
    else ring_pipe <= {ring_pipe[0], evt_rd.valid && evt_rd.ready && !evt_rd.write};
  end

  assign seg.valid = 1'b0;
  assign seg.rec   = '0;

  // WEIGHT BANKS
  int unsigned                  wgt_stall;
  logic                         wgt_gate;
  logic        [WGT_WORD_W-1:0] wgt_written[logic [15:0]];

  assign wgt_wr.ready = wgt_wr.valid && wgt_gate;

  always @(posedge clk) begin
    wgt_gate <= ($urandom_range(99) >= wgt_stall);
    if (rst_n && wgt_wr.valid && wgt_wr.ready) begin
      for (int pe = 0; pe < NUM_PE; pe++) begin
        if (wgt_wr.pe_mask[pe])
          wgt_written[{4'(pe), 3'(wgt_wr.sub), 1'b0, wgt_wr.addr}] = wgt_wr.wdata;
      end
    end
  end

  // FETCHED BEATS
  logic [AXI_DW:0] fetched[$];

  always @(posedge clk) begin
    if (rst_n && ctl.fetch_valid) fetched.push_back({ctl.fetch_last, ctl.fetch_data});
  end

  // JOBS AND COMPLETIONS
  cmb_dma_job_t  job_queue  [$];
  int unsigned   jobs_taken;
  int unsigned   dones;
  cmb_dma_done_t done_seen  [logic [3:0]];
  logic          error_seen;

  // A job is active from its hand-over to its completion, and the DMA must
  // not report idle in between.
  always @(posedge clk) begin
    if (rst_n && !flush && ctl.idle && (jobs_taken != dones))
      fail($sformatf("idle with %0d jobs taken and %0d completed", jobs_taken, dones));

    if (!rst_n || flush) begin
      ctl.job_valid <= 1'b0;
      ctl.job       <= '0;
      if (flush) job_queue.delete();
    end else begin
      if (ctl.job_valid && ctl.job_ready) begin
        void'(job_queue.pop_front());
        jobs_taken++;
      end
      ctl.job_valid <= (job_queue.size() != 0);
      ctl.job       <= (job_queue.size() != 0) ? job_queue[0] : '0;
    end

    if (rst_n && ctl.done_valid) begin
      if (done_seen.exists(ctl.done.tag))
        fail($sformatf("second completion for tag %0d", ctl.done.tag));
      done_seen[ctl.done.tag] = ctl.done;
      dones++;
    end
    if (rst_n && ctl.error) error_seen = 1'b1;
  end

  // SCRIPT
  string           dir;
  int              script;
  int              failures;
  longint unsigned rate_cycle;
  longint unsigned rate_beats;

  function automatic string path(string name);
    return {dir, "/", name};
  endfunction

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  task automatic wait_until_done();
    longint unsigned start = cycle;
    while (!((job_queue.size() == 0 && !ctl.job_valid && dones == jobs_taken)
             || (ctl.error && dones == jobs_taken && ctl.idle))) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf(
             "timeout: %0d jobs taken, %0d done, %0d queued", jobs_taken, dones, job_queue.size()));
        return;
      end
    end
  endtask

  task automatic check_evt(string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [EVT_BANK_W-1:0] bank;
    logic [EVT_AW-1:0] addr;
    logic [EVT_WORD_W-1:0] data;
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    for (int i = 0; i < rows; i++) begin
      if ($fscanf(fd, "%h %h %h", bank, addr, data) != 3) begin
        fail({"bad line in ", name});
        break;
      end
      if (!evt_written.exists({bank, addr}))
        fail($sformatf("%s: bank %0d word %0d not written", name, bank, addr));
      else if (evt_written[{bank, addr}] !== data)
        fail($sformatf(
             "%s: bank %0d word %0d is %h, expected %h",
             name,
             bank,
             addr,
             evt_written[{
               bank, addr
             }],
             data
             ));
    end
    $fclose(fd);
    if (evt_written.size() != rows)
      fail($sformatf("%s: %0d words written, expected %0d", name, evt_written.size(), rows));
    else $display("%s: %0d event words match", name, rows);
  endtask

  task automatic check_pe(string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [3:0] bank;
    logic [EVT_AW-1:0] addr;
    logic [EVT_WORD_W-1:0] data;
    int bad = 0;
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    for (int i = 0; i < rows; i++) begin
      if ($fscanf(fd, "%h %h %h", bank, addr, data) != 3) begin
        fail({"bad line in ", name});
        break;
      end
      if (!pe_written.exists({bank, addr})) begin
        bad++;
        if (bad < 5) fail($sformatf("%s: PE bank %0d word %0d not written", name, bank, addr));
      end else if (pe_written[{bank, addr}] !== data) begin
        bad++;
        if (bad < 5)
          fail($sformatf("%s: PE bank %0d word %0d is %h, expected %h", name, bank, addr,
                         pe_written[{bank, addr}], data));
      end
    end
    $fclose(fd);
    if (evt_written.size() != 0)
      fail($sformatf("%s: %0d interleaved buffer words written", name, evt_written.size()));
    if (pe_written.size() != rows)
      fail($sformatf("%s: %0d PE bank words written, expected %0d", name, pe_written.size(), rows));
    else if (bad == 0) $display("%s: %0d PE bank words match", name, rows);
  endtask

  task automatic check_wgt(string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [3:0] pe;
    logic sub;
    logic [WGT_AW-1:0] addr;
    logic [WGT_WORD_W-1:0] data;
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    for (int i = 0; i < rows; i++) begin
      if ($fscanf(fd, "%h %h %h %h", pe, sub, addr, data) != 4) begin
        fail({"bad line in ", name});
        break;
      end
      if (!wgt_written.exists({pe, 3'(sub), 1'b0, addr}))
        fail($sformatf("%s: PE %0d sub %0d word %0d not written", name, pe, sub, addr));
      else if (wgt_written[{pe, 3'(sub), 1'b0, addr}] !== data)
        fail($sformatf("%s: PE %0d sub %0d word %0d differs", name, pe, sub, addr));
    end
    $fclose(fd);
    if (wgt_written.size() != rows)
      fail($sformatf("%s: %0d words written, expected %0d", name, wgt_written.size(), rows));
    else $display("%s: %0d weight words match", name, rows);
  endtask

  task automatic check_fetch(string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [AXI_DW-1:0] data;
    logic last;
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    if (fetched.size() != rows)
      fail($sformatf("%s: %0d beats fetched, expected %0d", name, fetched.size(), rows));
    for (int i = 0; i < rows && i < fetched.size(); i++) begin
      if ($fscanf(fd, "%h %h", data, last) != 2) begin
        fail({"bad line in ", name});
        break;
      end
      if (fetched[i] !== {last, data}) fail($sformatf("%s: beat %0d differs", name, i));
    end
    $fclose(fd);
    $display("%s: %0d fetched beats checked", name, rows);
  endtask

  task automatic check_mem(string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [AXI_AW-1:0] addr;
    logic [AXI_DW-1:0] data;
    int bad = 0;
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    for (int i = 0; i < rows; i++) begin
      if ($fscanf(fd, "%h %h", addr, data) != 2) begin
        fail({"bad line in ", name});
        break;
      end
      if (mem.read_line(64'(addr)) !== data) begin
        bad++;
        if (bad < 5)
          fail($sformatf("%s: line %h is %h, expected %h", name, addr, mem.read_line(64'(addr)), data));
      end
    end
    $fclose(fd);
    if (bad != 0) fail($sformatf("%s: %0d lines differ", name, bad));
    else $display("%s: %0d memory lines match", name, rows);
  endtask

  task automatic wait_tag(logic [3:0] tag);
    longint unsigned start = cycle;
    while (!done_seen.exists(tag)) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("timeout waiting for tag %0d", tag));
        return;
      end
    end
  endtask

  // Words of one half of the per-PE banks, which are then forgotten, so that a later tile may
  // write the half again.
  task automatic check_pe_half(logic half, string name, int rows);
    int fd = $fopen(path(name), "r");
    logic [3:0] bank;
    logic [EVT_AW-1:0] addr;
    logic [EVT_WORD_W-1:0] data;
    int bad = 0;
    int written;
    logic [11:0] keys[$];
    if (fd == 0) begin
      fail({"cannot open ", name});
      return;
    end
    for (int i = 0; i < rows; i++) begin
      if ($fscanf(fd, "%h %h %h", bank, addr, data) != 3) begin
        fail({"bad line in ", name});
        break;
      end
      if (!pe_written.exists({bank, addr})) begin
        bad++;
        if (bad < 5) fail($sformatf("%s: PE bank %0d word %0d not written", name, bank, addr));
      end else if (pe_written[{bank, addr}] !== data) begin
        bad++;
        if (bad < 5)
          fail($sformatf("%s: PE bank %0d word %0d is %h, expected %h", name, bank, addr,
                         pe_written[{bank, addr}], data));
      end
    end
    $fclose(fd);
    foreach (pe_written[key]) begin
      if (key[EVT_AW-1] == half) keys.push_back(key);
    end
    foreach (keys[k]) pe_written.delete(keys[k]);
    written = keys.size();
    if (written != rows)
      fail($sformatf("%s: %0d PE bank words written in half %0d, expected %0d", name, written, half, rows));
    else if (bad == 0) $display("%s: %0d PE bank words match", name, rows);
  endtask

  task automatic expect_done(string tag_text, string events_text, string error_text);
    logic [ 3:0] tag;
    logic [15:0] events;
    logic        error;
    void'($sscanf(tag_text, "%h", tag));
    void'($sscanf(error_text, "%h", error));
    if (!done_seen.exists(tag)) begin
      fail($sformatf("no completion for tag %0d", tag));
      return;
    end
    if (done_seen[tag].error !== error)
      fail($sformatf(
           "tag %0d: completion error flag %0b, expected %0b", tag, done_seen[tag].error, error));
    if (events_text != "x") begin
      void'($sscanf(events_text, "%h", events));
      if (done_seen[tag].events !== events)
        fail($sformatf("tag %0d: %0d events, expected %0d", tag, done_seen[tag].events, events));
    end
  endtask

  task automatic expect_error(logic [7:0] cause, logic [3:0] chan, logic [AXI_AW-1:0] addr);
    longint unsigned start = cycle;
    while (!ctl.error) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail("timeout waiting for the error");
        return;
      end
    end
    if (ctl.error_cause !== cmb_err_e'(cause) || ctl.error_chan !== cmb_chan_e'(chan) || ctl.error_addr !== addr)
      fail($sformatf(
           "error cause %h channel %0d address %h, expected %h %0d %h",
           ctl.error_cause,
           ctl.error_chan,
           ctl.error_addr,
           cause,
           chan,
           addr
           ));
    else $display("error cause %h channel %0d address %h as expected", cause, chan, addr);
  endtask

  task automatic do_flush();
    longint unsigned start = cycle;
    while (!ctl.idle) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail("timeout waiting for idle before flush");
        return;
      end
    end
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    if (ctl.error) fail("error still shown after flush");
    error_seen = 1'b0;
    jobs_taken = 0;
    dones      = 0;
  endtask

  // Reset in the middle of traffic drops every job and transfer, in the
  // memory model too, as the block and its memory side reset together.
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    job_queue.delete();
    vector.delete();
    evt_written.delete();
    wgt_written.delete();
    fetched.delete();
    done_seen.delete();
    pe_written.delete();
    jobs_taken = 0;
    dones      = 0;
    error_seen = 1'b0;
    rst_n <= 1'b1;
  endtask

  task automatic run_script();
    string               command;
    string               a;
    string               b;
    string               c;
    logic         [63:0] v       [22];
    cmb_dma_job_t        job;

    forever begin
      if ($fscanf(script, "%s", command) != 1) begin
        fail("script ends without end");
        return;
      end
      case (command)
        "end":            return;
        "latency": begin
          void'($fscanf(script, "%h %h", v[0], v[1]));
          mem.set_latency(int'(v[0]), int'(v[1]));
        end
        "rgap": begin
          void'($fscanf(script, "%h", v[0]));
          mem.set_rvalid_gap(int'(v[0]));
        end
        "ar_stall": begin
          void'($fscanf(script, "%h", v[0]));
          mem.set_backpressure(int'(v[0]), 0, 0);
        end
        "aw_stall": begin
          void'($fscanf(script, "%h", v[0]));
          mem.set_backpressure(0, int'(v[0]), 0);
        end
        // Stop changes just after a rising edge, as a register output would.
        "stop": begin
          void'($fscanf(script, "%h", v[0]));
          @(posedge clk);
          ctl.stop <= v[0][0];
        end
        // The address channel is sampled on falling edges, away from the updates.
        "await_aw": begin
          longint unsigned start = cycle;
          do begin
            @(negedge clk);
            if (cycle - start > TIMEOUT) begin
              fail("timeout waiting for AWVALID");
              break;
            end
          end while (!axi.awvalid);
        end
        "expect_aw_held": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          for (int i = 0; i < int'(v[0]); i++) begin
            @(negedge clk);
            if (!axi.awvalid || axi.awready) begin
              fail($sformatf("AWVALID %0b AWREADY %0b in cycle %0d of the stall", axi.awvalid,
                             axi.awready, i));
              break;
            end
            if (axi.awaddr !== AXI_AW'(v[1]) || axi.awlen !== 8'(v[2]))
              fail($sformatf("address %h length %0d offered, expected %h %0d", axi.awaddr,
                             axi.awlen, v[1], v[2]));
            if (axi.wvalid) fail("a W beat ahead of its address");
          end
        end
        "w_stall": begin
          void'($fscanf(script, "%h", v[0]));
          mem.set_backpressure(0, 0, int'(v[0]));
        end
        "count_writes": begin
          aw_count    = 0;
          aw_beats    = 0;
          w_count     = 0;
          wlast_count = 0;
        end
        // Every burst whose address went out is finished, whatever its beats carry.
        "expect_writes_whole": begin
          if (aw_count == 0 || w_count != aw_beats || wlast_count != aw_count)
            fail($sformatf("%0d addresses of %0d beats, %0d beats and %0d last beats written",
                           aw_count, aw_beats, w_count, wlast_count));
          else $display("%0d addresses and their %0d beats written", aw_count, w_count);
        end
        "expect_writes": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          if (aw_count != int'(v[0]) || w_count != int'(v[1]) || wlast_count != int'(v[2]))
            fail($sformatf("%0d addresses, %0d beats and %0d last beats, expected %0d %0d %0d",
                           aw_count, w_count, wlast_count, v[0], v[1], v[2]));
          else $display("%0d addresses and %0d write beats as expected", aw_count, w_count);
        end
        "evt_stall": begin
          void'($fscanf(script, "%h", v[0]));
          evt_stall = int'(v[0]);
        end
        "wgt_stall": begin
          void'($fscanf(script, "%h", v[0]));
          wgt_stall = int'(v[0]);
        end
        "decerr", "slverr": begin
          void'($fscanf(script, "%h %h", v[0], v[1]));
          mem.inject_error(v[0], v[1], 1'b0, (command == "decerr") ? 2'b11 : 2'b10);
        end
        "clear_errors":   mem.clear_errors();
        "clear_counters": mem.clear_counters();
        "chan_major": begin
          void'($fscanf(script, "%h", v[0]));
          desc.ctrl.in_chan_major = v[0][0];
        end
        "job": begin
          for (int i = 0; i < 22; i++) void'($fscanf(script, "%h", v[i]));
          job                = '0;
          job.kind           = cmb_job_e'(v[0]);
          job.tag            = 4'(v[1]);
          job.addr           = AXI_AW'(v[2]);
          job.beats          = 8'(v[3]);
          job.words          = 16'(v[4]);
          job.image_pes      = 5'(v[5]);
          job.copies         = 3'(v[6]);
          job.sub            = v[7][0];
          job.dst_addr       = WGT_AW'(v[8]);
          job.row_first      = 16'(v[9]);
          job.row_last       = 16'(v[10]);
          job.strip_first    = 16'(v[11]);
          job.strip_join     = 4'(v[12]);
          job.strips         = 16'(v[13]);
          job.slices         = 8'(v[14]);
          job.rows           = 16'(v[15]);
          job.frame_row      = 16'(v[16]);
          job.frame_col      = 16'(v[17]);
          job.left_band      = v[18][0];
          job.right_band     = v[19][0];
          job.buf_bank       = EVT_BANK_W'(v[20]);
          job.buf_banks_log2 = 3'(v[21]);
          job_queue.push_back(job);
        end
        "wait":           wait_until_done();
        // The port holds a request that is not taken in this cycle.
        "expect_waiting": begin
          void'($fscanf(script, "%s", a));
          @(negedge clk);
          if (a == "evt" && !(evt_wr.valid && !evt_wr.ready))
            fail($sformatf("no input buffer word waiting (valid %0b ready %0b)", evt_wr.valid, evt_wr.ready));
          else if (a == "dense" && !(dense.valid && !dense.ready))
            fail($sformatf("no dense beat waiting (valid %0b ready %0b)", dense.valid, dense.ready));
          else if (a == "wgt" && !(wgt_wr.valid && !wgt_wr.ready))
            fail($sformatf("no weight word waiting (valid %0b ready %0b)", wgt_wr.valid, wgt_wr.ready));
          else if (a != "evt" && a != "dense" && a != "wgt") fail({"unknown port ", a});
        end
        "expect_pending": begin
          void'($fscanf(script, "%h", v[0]));
          if (done_seen.exists(4'(v[0]))) fail($sformatf("tag %0d completed early", v[0]));
        end
        "wait_tag": begin
          void'($fscanf(script, "%h", v[0]));
          wait_tag(4'(v[0]));
        end
        "check_pe_half": begin
          void'($fscanf(script, "%h %s %h", v[0], a, v[1]));
          check_pe_half(v[0][0], a, int'(v[1]));
        end
        "expect_done": begin
          void'($fscanf(script, "%s %s %s", a, b, c));
          expect_done(a, b, c);
        end
        "check_evt", "check_wgt", "check_fetch", "check_pe": begin
          void'($fscanf(script, "%s %h", a, v[0]));
          if (command == "check_evt") check_evt(a, int'(v[0]));
          else if (command == "check_pe") check_pe(a, int'(v[0]));
          else if (command == "check_wgt") check_wgt(a, int'(v[0]));
          else check_fetch(a, int'(v[0]));
        end
        "clear": begin
          evt_written.delete();
          pe_written.delete();
          wgt_written.delete();
          fetched.delete();
        end
        "expect_error": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          expect_error(8'(v[0]), 4'(v[1]), AXI_AW'(v[2]));
        end
        "expect_no_error": begin
          if (error_seen || ctl.error) fail("an error was reported");
        end
        "expect_drained": begin
          if (mem.reads_outstanding() != 0)
            fail($sformatf(
                 "%0d reads still outstanding with the error shown", mem.reads_outstanding()));
          if (!ctl.idle) fail("not idle with the error shown");
        end
        "flush":          do_flush();
        "reset": begin
          void'($fscanf(script, "%h", v[0]));
          do_reset(int'(v[0]));
        end
        "hold": begin
          void'($fscanf(script, "%h", v[0]));
          repeat (int'(v[0])) @(posedge clk);
        end
        "expect_queued": begin
          void'($fscanf(script, "%h", v[0]));
          if (job_queue.size() != int'(v[0]))
            fail($sformatf("%0d jobs still queued, expected %0d", job_queue.size(), v[0]));
        end
        "rate_begin": begin
          rate_cycle = cycle;
          rate_beats = mem.read_beats;
        end
        "rate_end": begin
          longint unsigned beats = mem.read_beats - rate_beats;
          longint unsigned cycles = cycle - rate_cycle;
          void'($fscanf(script, "%h", v[0]));
          $display("read rate: %0d beats in %0d cycles (%0d per mille)", beats, cycles,
                   beats * 1000 / cycles);
          if (beats * 1000 < v[0] * cycles) fail($sformatf("read rate below %0d per mille", v[0]));
        end
        "dw": begin
          void'($fscanf(script, "%h", v[0]));
          desc.ctrl.mode = v[0][0] ? MODE_DW : MODE_CONV;
        end
        "out_c": begin
          void'($fscanf(script, "%h", v[0]));
          desc.out_c = 16'(v[0]);
        end
        "expect_region_words": begin
          void'($fscanf(script, "%h", v[0]));
          for (int bank = 0; bank < DW_BANKS; bank++) begin
            for (int region = 0; region < DW_REGIONS; region++) begin
              void'($fscanf(script, "%h", v[1]));
              if (pe_wr.wr_words[v[0][0]][bank][region] !== EVT_AW'(v[1]))
                fail($sformatf("half %0d bank %0d region %0d: %0d words counted, expected %0d", v[0][0], bank,
                               region, pe_wr.wr_words[v[0][0]][bank][region], v[1]));
            end
          end
          if (pe_wr.wr_done[v[0][0]] !== 1'b1) fail($sformatf("half %0d not loaded", v[0][0]));
        end
        "pe_stall": begin
          void'($fscanf(script, "%h", v[0]));
          pe_stall = int'(v[0]);
        end
        "pkt_rate_begin": begin
          pkt_beats = 0;
          pkt_held  = 0;
        end
        "pkt_rate_end": begin
          longint unsigned beats = pkt_beats;
          longint unsigned cycles = pkt_last - pkt_first + 1;
          void'($fscanf(script, "%h", v[0]));
          $display("packet beats: %0d in %0d cycles from the first (%0d per mille), %0d cycles held",
                   beats, cycles, beats * 1000 / cycles, pkt_held);
          if (beats * 1000 < v[0] * cycles)
            fail($sformatf("packet beat rate below %0d per mille", v[0]));
        end
        "dense_desc": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          desc.dense_row_stride  = 32'(v[0]);
          desc.dense_pixel_bytes = 32'(v[1]);
          desc.in_c              = 16'(v[2]);
        end
        "dload": begin
          for (int i = 0; i < 10; i++) void'($fscanf(script, "%h", v[i]));
          job                = '0;
          job.kind           = JOB_DLOAD;
          job.tag            = 4'(v[0]);
          job.addr           = AXI_AW'(v[1]);
          job.row_first      = 16'(v[2]);
          job.row_last       = 16'(v[3]);
          job.col_first      = 16'(v[4]);
          job.col_last       = 16'(v[5]);
          job.frame_row      = 16'(v[6]);
          job.frame_col      = 16'(v[7]);
          job.buf_bank       = EVT_BANK_W'(v[8]);
          job.buf_banks_log2 = 3'(v[9]);
          job_queue.push_back(job);
        end
        "vector": begin
          void'($fscanf(script, "%h", v[0]));
          for (int i = 0; i < int'(v[0]); i++) begin
            logic [AXI_DW-1:0] data;
            logic [AXI_STRBW-1:0] strb;
            void'($fscanf(script, "%h %h", data, strb));
            vector.push_back({data, strb});
          end
        end
        "dstore": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          job       = '0;
          job.kind  = JOB_DSTORE;
          job.tag   = 4'(v[0]);
          job.addr  = AXI_AW'(v[1]);
          job.bytes = 16'(v[2]);
          job_queue.push_back(job);
        end
        "write_error": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], v[2]));
          mem.inject_error(v[0], v[1], 1'b1, v[2][0] ? 2'b11 : 2'b10);
        end
        "bwait": begin
          longint unsigned start = cycle;
          while (mem.writes_outstanding() != 0) begin
            @(posedge clk);
            if (cycle - start > TIMEOUT) begin
              fail("timeout waiting for write responses");
              break;
            end
          end
        end
        "check_mem": begin
          void'($fscanf(script, "%s %h", a, v[0]));
          check_mem(a, int'(v[0]));
        end
        "ingest_begin":   ingest_beats = 0;
        "ingest_end": begin
          longint unsigned beats = ingest_beats;
          longint unsigned cycles = ingest_last - ingest_first + 1;
          void'($fscanf(script, "%h", v[0]));
          $display("ingest rate: %0d beats in %0d cycles from the first (%0d per mille)", beats,
                   cycles, beats * 1000 / cycles);
          if (beats * 1000 < v[0] * cycles)
            fail($sformatf("ingest rate below %0d per mille", v[0]));
        end
        "time_end": begin
          longint unsigned beats = mem.read_beats - rate_beats;
          longint unsigned cycles = cycle - rate_cycle;
          void'($fscanf(script, "%h", v[0]));
          $display("load: %0d cycles from the job to its completion, %0d beats, at most %0d reads in flight",
                   cycles, beats, mem.max_reads);
          if (cycles > v[0]) fail($sformatf("load took over %0d cycles", v[0]));
        end
        "poke": begin
          void'($fscanf(script, "%h %h", v[0], v[1]));
          void'($fscanf(script, "%h", v[2]));
          mem.lines[v[0] >> 4] = {v[1], v[2]};
        end
        "expect_ptr_bytes": begin
          void'($fscanf(script, "%h", v[0]));
          $display("pointer entry bytes read: %0d", mem.read_bytes[CHAN_PTR_RD]);
          if (mem.read_bytes[CHAN_PTR_RD] > v[0])
            fail($sformatf("%0d pointer entry bytes read, at most %0d expected",
                           mem.read_bytes[CHAN_PTR_RD], v[0]));
        end
        "expect_max_reads": begin
          void'($fscanf(script, "%h", v[0]));
          $display("most reads outstanding: %0d", mem.max_reads);
          if (mem.max_reads != int'(v[0]))
            fail($sformatf("most reads outstanding %0d, expected %0d", mem.max_reads, v[0]));
        end
        default: begin
          fail({"unknown script command ", command});
          return;
        end
      endcase
    end
  endtask

  initial begin
    rst_n        = 1'b0;
    flush        = 1'b0;
    desc         = '0;
    geom         = '0;
    ctl.stop     = 1'b0;
    ingest_beats = 0;
    evt_stall    = 0;
    pe_stall     = 0;
    pkt_beats    = 0;
    pkt_held     = 0;
    wgt_stall    = 0;
    aw_count     = 0;
    w_count      = 0;
    wlast_count  = 0;
    failures     = 0;
    jobs_taken   = 0;
    dones        = 0;
    error_seen   = 1'b0;
    if (!$value$plusargs("DIR=%s", dir)) begin
      $error("no +DIR= given");
      $finish;
    end
    mem.load_hex(path("mem.hex"));
    script = $fopen(path("script.txt"), "r");
    if (script == 0) begin
      $error("cannot open %s", path("script.txt"));
      $finish;
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_script();
    repeat (20) @(posedge clk);
    // Assertion failures are the simulator's to report and count in its exit code.
    if (failures == 0) $display("tb_dma %s: script checks passed", dir);
    else $error("tb_dma %s: %0d script checks failed", dir, failures);
    $finish;
  end

endmodule
