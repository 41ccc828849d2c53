`timescale 1ns / 1ps

module tb_merge;

  import cmb_pkg::*;

  localparam longint unsigned TIMEOUT = 200_000;
  localparam int RING_WORDS = EVT_DEPTH << MERGE_RING_LOG2;

  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  cmb_merge_if ctl ();
  cmb_ebank_if rd_a ();
  cmb_ebank_if rd_b ();
  cmb_ebank_if wr ();
  cmb_seg_if seg ();

  cmb_merge dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .ctl  (ctl),
      .rd_a (rd_a),
      .rd_b (rd_b),
      .wr   (wr),
      .seg  (seg)
  );

  longint unsigned cycle;
  int              failures;
  int unsigned     stall;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // EVENT BANKS
  // Reads return two cycles after the grant. Grants come at random when a stall is set. A bank
  // grants one port a cycle, as a scratchpad bank does, and a clash of the second read port with
  // the write port is settled at random.
  logic [EVT_WORD_W-1:0] bank   [EVT_BANKS] [EVT_DEPTH];
  logic                  gate_a;
  logic                  gate_b;
  logic                  gate_w;
  logic                  pick_b;
  logic                  clash_ab;
  logic                  clash_aw;
  logic                  clash_bw;
  logic [           1:0] pipe_a;
  logic [           1:0] pipe_b;
  logic [EVT_WORD_W-1:0] data_a [        2];
  logic [EVT_WORD_W-1:0] data_b [        2];
  int                    read_set;  // set of input buffers of the last job
  bit                    read_add;

  assign clash_ab    = rd_a.valid && gate_a && rd_b.valid && gate_b && (rd_a.bank == rd_b.bank);
  assign clash_aw    = rd_a.valid && gate_a && wr.valid && gate_w && (rd_a.bank == wr.bank);
  assign clash_bw    = rd_b.valid && gate_b && wr.valid && gate_w && (rd_b.bank == wr.bank);
  assign rd_a.ready  = rd_a.valid && gate_a;
  assign rd_b.ready  = rd_b.valid && gate_b && !clash_ab && !(clash_bw && !pick_b);
  assign wr.ready    = wr.valid && gate_w && !clash_aw && !(clash_bw && pick_b);
  assign rd_a.rvalid = pipe_a[1];
  assign rd_a.rdata  = data_a[1];
  assign rd_b.rvalid = pipe_b[1];
  assign rd_b.rdata  = data_b[1];
  assign wr.rvalid   = 1'b0;
  assign wr.rdata    = '0;

  always @(posedge clk) begin
    gate_a <= ($urandom_range(99) >= stall);
    gate_b <= ($urandom_range(99) >= stall);
    gate_w <= ($urandom_range(99) >= stall);
    pick_b <= 1'($urandom);
    if (!rst_n) begin
      pipe_a <= '0;
      pipe_b <= '0;
    end else begin
      pipe_a    <= {pipe_a[0], rd_a.valid && rd_a.ready};
      pipe_b    <= {pipe_b[0], rd_b.valid && rd_b.ready};
      data_a[1] <= data_a[0];
      data_b[1] <= data_b[0];
      if (rd_a.valid && rd_a.ready) begin
        if (rd_a.write) fail("write on read port A");
        if ((rd_a.bank < 8 * read_set) || (rd_a.bank >= 8 * read_set + (read_add ? 4 : 8)))
          fail($sformatf("stream A read bank %0d outside its buffer", rd_a.bank));
        data_a[0] <= bank[rd_a.bank][rd_a.addr];
      end
      if (rd_b.valid && rd_b.ready) begin
        if (rd_b.write) fail("write on read port B");
        // Port B also reads the pooling sums, so it is checked in adds only.
        if (read_add && ((rd_b.bank < 8 * read_set + 4) || (rd_b.bank >= 8 * read_set + 8)))
          fail($sformatf("stream B read bank %0d outside its buffer", rd_b.bank));
        data_b[0] <= bank[rd_b.bank][rd_b.addr];
      end
      if (wr.valid && wr.ready) begin
        if (!wr.write) fail("read on the write port");
        bank[wr.bank][wr.addr] <= wr.wdata;
      end
    end
  end

  // STORE SIDE
  // Records are checked against the expected ones, their words read from the ring banks and
  // freed a few cycles later.
  typedef struct {
    logic [15:0]           row;
    logic [15:0]           strip;
    logic [7:0]            slice;
    logic [11:0]           col_base;
    logic                  chan_major;
    logic [7:0]            body_first;
    logic [7:0]            right_first;
    int                    words[3];
    logic [EVT_WORD_W-1:0] data[$];
  } record_t;

  record_t                        expected     [$];
  logic    [AXI_DW+AXI_STRBW-1:0] beats        [$];
  int                             records_seen;
  int                             beats_seen;
  int                             free_pending [$];

  always @(posedge clk) begin
    seg.ready <= ($urandom_range(99) >= stall);
    ctl.dense_ready <= ($urandom_range(99) >= stall);
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seg.free_valid <= 1'b0;
      seg.free_words <= '0;
      free_pending.delete();
    end else begin
      seg.free_valid <= 1'b0;
      if ((free_pending.size() != 0) && ($urandom_range(3) == 0)) begin
        seg.free_valid <= 1'b1;
        seg.free_words <= 12'(free_pending.pop_front());
      end
      if (seg.valid && seg.ready) check_record(seg.rec);
      if (ctl.dense_valid && ctl.dense_ready) check_beat({ctl.dense_data, ctl.dense_strb});
    end
  end

  function automatic void check_record(cmb_seg_t rec);
    record_t want;
    int      total;
    int      word;
    records_seen++;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected record row %0d strip %0d", rec.row, rec.strip));
      return;
    end
    want = expected.pop_front();
    if (rec.row !== want.row || rec.strip !== want.strip || rec.slice !== want.slice
        || rec.col_base !== want.col_base || !rec.first_of_unit || !rec.last_of_unit)
      fail($sformatf(
           "record row %0d strip %0d slice %0d column %0d, expected %0d %0d %0d %0d",
           rec.row,
           rec.strip,
           rec.slice,
           rec.col_base,
           want.row,
           want.strip,
           want.slice,
           want.col_base
           ));
    if (rec.chan_major !== want.chan_major || rec.body_first !== want.body_first
        || rec.right_first !== want.right_first)
      fail($sformatf(
           "record row %0d: order %0d, body from %0d, right band from %0d, expected %0d %0d %0d",
           rec.row,
           rec.chan_major,
           rec.body_first,
           rec.right_first,
           want.chan_major,
           want.body_first,
           want.right_first
           ));
    if (int'(rec.left_words) != want.words[0] || int'(rec.body_words) != want.words[1]
        || int'(rec.right_words) != want.words[2])
      fail($sformatf(
           "record row %0d: segment words %0d %0d %0d, expected %0d %0d %0d",
           rec.row,
           rec.left_words,
           rec.body_words,
           rec.right_words,
           want.words[0],
           want.words[1],
           want.words[2]
           ));
    total = int'(rec.left_words) + int'(rec.body_words) + int'(rec.right_words);
    for (int i = 0; i < total && i < want.data.size(); i++) begin
      logic [EVT_WORD_W-1:0] got;
      word = (int'(rec.start_word) + i) % RING_WORDS;
      got  = bank[MERGE_RING_BANK+word%8][word/8];
      if (got !== want.data[i])
        fail($sformatf(
             "record row %0d ring word %0d is %h, expected %h", rec.row, i, got, want.data[i]));
    end
    if (total != 0) free_pending.push_back(total);
  endfunction

  function automatic void check_beat(logic [AXI_DW+AXI_STRBW-1:0] beat);
    beats_seen++;
    if (beats.size() == 0) begin
      fail("unexpected dense beat");
      return;
    end
    if (beat !== beats[0])
      fail($sformatf("dense beat %0d is %h, expected %h", beats_seen - 1, beat, beats[0]));
    void'(beats.pop_front());
  endfunction

  // JOBS
  int unsigned jobs;
  int unsigned dones;

  always @(posedge clk) begin
    if (rst_n && ctl.done_valid) dones++;
    if (rst_n && ctl.job_valid && ctl.job_ready) ctl.job_valid <= 1'b0;
  end

  task automatic wait_done();
    longint unsigned start = cycle;
    while (ctl.job_valid || (dones != jobs)) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("timeout: %0d jobs, %0d done", jobs, dones));
        return;
      end
    end
  endtask

  task automatic wait_output();
    longint unsigned start = cycle;
    while ((expected.size() != 0) || (beats.size() != 0)) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("timeout: %0d records and %0d beats not seen", expected.size(), beats.size()
             ));
        return;
      end
    end
  endtask

  // SCRIPT
  int              script;
  string           dir;
  longint unsigned rate_cycle;
  int unsigned     rate_dones;

  task automatic run_script();
    string                    command;
    logic    [          63:0] v       [11];
    logic    [EVT_WORD_W-1:0] word;
    logic    [    AXI_DW-1:0] data;
    record_t                  rec;
    forever begin
      if ($fscanf(script, "%s", command) != 1) begin
        fail("script ends without end");
        return;
      end
      case (command)
        "end":       return;
        "cfg": begin
          // the configuration of a merge holds until its last output has left
          wait_output();
          for (int i = 0; i < 9; i++) void'($fscanf(script, "%h", v[i]));
          ctl.act        = cmb_act_e'(v[1]);
          ctl.relu6_code = 8'(v[2]);
          ctl.chan_major = v[3][0];
          ctl.mult_a     = 32'(v[4]);
          ctl.mult_b     = 32'(v[5]);
          ctl.shift      = 6'(v[6]);
          ctl.channels   = 16'(v[7]);
          stall          = int'(v[8]);
        end
        "load": begin
          void'($fscanf(script, "%h %h %h", v[0], v[1], word));
          bank[int'(v[0])][int'(v[1])] = word;
        end
        "job": begin
          @(posedge clk);
          for (int i = 0; i < 11; i++) void'($fscanf(script, "%h", v[i]));
          ctl.job.kind     <= cmb_merge_job_e'(v[0]);
          ctl.job.a_events <= 16'(v[1]);
          ctl.job.b_events <= 16'(v[2]);
          ctl.job.width    <= 12'(v[3]);
          ctl.job.band     <= 2'(v[4]);
          ctl.job.col_base <= 12'(v[5]);
          ctl.job.row      <= 16'(v[6]);
          ctl.job.strip    <= 16'(v[7]);
          ctl.job.slice    <= 8'(v[8]);
          ctl.job.to_dense <= v[9][0];
          ctl.job.buffer   <= v[10][0];
          read_set         = int'(v[10][0]);
          read_add         = (v[0] == 0);
          ctl.job_valid    <= 1'b1;
          jobs++;
        end
        "wait_done": wait_done();
        "expect_rec": begin
          for (int i = 0; i < 10; i++) void'($fscanf(script, "%h", v[i]));
          rec.row = 16'(v[0]);
          rec.strip = 16'(v[1]);
          rec.slice = 8'(v[2]);
          rec.col_base = 12'(v[3]);
          rec.words[0] = int'(v[4]);
          rec.words[1] = int'(v[5]);
          rec.words[2] = int'(v[6]);
          rec.chan_major = v[7][0];
          rec.body_first = 8'(v[8]);
          rec.right_first = 8'(v[9]);
          rec.data.delete();
          for (int i = 0; i < int'(v[4] + v[5] + v[6]); i++) begin
            void'($fscanf(script, "%s %h", command, word));
            rec.data.push_back(word);
          end
          expected.push_back(rec);
        end
        "expect_beat": begin
          void'($fscanf(script, "%h %h", data, v[0]));
          beats.push_back({data, AXI_STRBW'(v[0])});
        end
        "rate_begin": begin
          rate_cycle = cycle;
          rate_dones = dones;
        end
        "rate_end": begin
          longint unsigned cycles;
          void'($fscanf(script, "%h %h", v[0], v[1]));
          cycles = cycle - rate_cycle;
          $display("%0d input events in %0d cycles", v[0], cycles);
          // the job's input events at the given rate, plus the pipeline
          if (cycles > v[0] / v[1] + 100) fail($sformatf("fewer than %0d input events a cycle", v[1]));
        end
        "check":     wait_output();
        default: begin
          fail({"unknown script command ", command});
          return;
        end
      endcase
    end
  endtask

  initial begin
    rst_n                = 1'b0;
    flush                = 1'b0;
    failures             = 0;
    stall                = 0;
    jobs                 = 0;
    dones                = 0;
    records_seen         = 0;
    beats_seen           = 0;
    ctl.active           = 1'b1;
    ctl.job_valid        = 1'b0;
    ctl.job              = '0;
    ctl.out_region       = '0;
    ctl.out_region_bytes = '0;
    ctl.out_ptab         = '0;
    ctl.strips           = '0;
    ctl.slices           = '0;
    ctl.rows             = '0;
    for (int b = 0; b < EVT_BANKS; b++)
    for (int a = 0; a < EVT_DEPTH; a++) bank[b][a] = {8{32'hdead_0001}};
    if (!$value$plusargs("DIR=%s", dir)) begin
      $error("no +DIR= given");
      $finish;
    end
    script = $fopen({dir, "/script.txt"}, "r");
    if (script == 0) begin
      $error("cannot open %s/script.txt", dir);
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_script();
    repeat (20) @(posedge clk);
    if (expected.size() != 0 || beats.size() != 0) fail("output missing at the end");
    if (failures == 0)
      $display("PASS tb_merge %s: %0d records, %0d dense beats", dir, records_seen, beats_seen);
    else $error("tb_merge %s: %0d checks failed", dir, failures);
    $finish;
  end

endmodule
