`timescale 1ns / 1ps

module tb_ingest;

  import cmb_pkg::*;

  localparam int RUNS = 60;
  localparam longint unsigned TIMEOUT = 100_000;
  localparam int DENSE_SLACK = 16;  // cycles past one a beat, from the first to the last beat

  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cmb_dense_if dense ();
  cmb_ebank_if even_wr ();
  cmb_ebank_if odd_wr ();

  cmb_ingest dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .dense  (dense),
      .even_wr(even_wr),
      .odd_wr (odd_wr)
  );

  int              failures;
  int unsigned     stall;
  longint unsigned cycle;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // BUFFER
  // Each port is gated on its own, so one port can take its word while the other waits.
  logic [EVT_WORD_W-1:0] written[int];
  logic                  even_gate;
  logic                  odd_gate;

  assign even_wr.ready  = even_wr.valid && even_gate;
  assign even_wr.rvalid = 1'b0;
  assign even_wr.rdata  = '0;
  assign odd_wr.ready   = odd_wr.valid && odd_gate;
  assign odd_wr.rvalid  = 1'b0;
  assign odd_wr.rdata   = '0;

  always @(posedge clk) begin
    even_gate <= ($urandom_range(99) >= stall);
    odd_gate  <= ($urandom_range(99) >= stall);
    if (rst_n && even_wr.valid && even_wr.ready) begin
      if (!even_wr.write) fail("even port used for a read");
      if (written.exists({even_wr.bank, even_wr.addr})) fail("buffer word written twice");
      written[{even_wr.bank, even_wr.addr}] = even_wr.wdata;
    end
    if (rst_n && odd_wr.valid && odd_wr.ready) begin
      if (!odd_wr.write) fail("odd port used for a read");
      if (written.exists({odd_wr.bank, odd_wr.addr})) fail("buffer word written twice");
      written[{odd_wr.bank, odd_wr.addr}] = odd_wr.wdata;
    end
  end

  // HELD WORDS
  // A word offered to a bank stays, unchanged, until the bank takes it or the ingest is flushed.
  typedef logic [EVT_BANK_W+EVT_AW+EVT_WORD_W-1:0] offer_t;

  logic   even_waiting_q;
  logic   odd_waiting_q;
  offer_t even_offer_q;
  offer_t odd_offer_q;

  always @(posedge clk) begin
    if (rst_n && !flush && even_waiting_q
        && !(even_wr.valid && ({even_wr.bank, even_wr.addr, even_wr.wdata} === even_offer_q)))
      fail("even word withdrawn before its bank took it");
    if (rst_n && !flush && odd_waiting_q
        && !(odd_wr.valid && ({odd_wr.bank, odd_wr.addr, odd_wr.wdata} === odd_offer_q)))
      fail("odd word withdrawn before its bank took it");
    even_waiting_q <= rst_n && !flush && even_wr.valid && !even_wr.ready;
    odd_waiting_q  <= rst_n && !flush && odd_wr.valid && !odd_wr.ready;
    even_offer_q   <= {even_wr.bank, even_wr.addr, even_wr.wdata};
    odd_offer_q    <= {odd_wr.bank, odd_wr.addr, odd_wr.wdata};
  end

  // EXPECTED EVENTS
  // Every byte of every run is looked at on its own: its pixel and channel come from its place in the run.
  logic [31:0] expect_events[$];

  function automatic void expect_run(logic [AXI_DW-1:0] beats[$], int first, int run_bytes,
                                     int pixel_log2, int in_c, int row, int col);
    for (int i = 0; i < run_bytes; i++) begin
      int         at = first + i;
      logic [7:0] value = beats[at/16][8*(at%16)+:8];
      int         pixel = i / (1 << pixel_log2);
      int         chan = i % (1 << pixel_log2);
      if (value != 0 && chan < in_c)
        expect_events.push_back({value, 12'(chan), 5'(row), 7'(col + pixel)});
    end
  endfunction

  // BEATS
  typedef struct {
    logic [AXI_DW-1:0] data;
    int                offset;
    int                run_bytes;
    int                row;
    int                col;
    logic              empty;
  } beat_t;

  beat_t queue[$];
  int    gaps;  // percent of cycles without a beat

  always @(posedge clk) begin
    if (!rst_n) begin
      dense.valid <= 1'b0;
    end else begin
      if (dense.valid && dense.ready && (queue.size() != 0)) void'(queue.pop_front());
      if ((queue.size() != 0) && ($urandom_range(99) >= gaps)) begin
        dense.valid     <= 1'b1;
        dense.data      <= queue[0].data;
        dense.offset    <= 21'(queue[0].offset);
        dense.run_bytes <= 20'(queue[0].run_bytes);
        dense.row       <= 5'(queue[0].row);
        dense.col       <= 7'(queue[0].col);
        dense.empty     <= queue[0].empty;
        dense.last      <= queue[0].empty;
      end else begin
        dense.valid <= 1'b0;
      end
    end
  end

  // One job: rows of random runs, then the end. The runs start anywhere in their first beat.
  task automatic start_job(int pixel_log2, int in_c, int rows, int pixels, int density,
                           int log2_banks);
    written.delete();
    expect_events.delete();
    dense.buf_bank       <= 5'(4);
    dense.buf_banks_log2 <= 3'(log2_banks);
    dense.in_c           <= 13'(in_c);
    dense.pixel_log2     <= 4'(pixel_log2);
    dense.start          <= 1'b1;
    @(posedge clk);
    dense.start <= 1'b0;
    for (int r = 0; r < rows; r++) begin
      logic [AXI_DW-1:0] beats[$];
      int first = $urandom_range(15);
      int run_bytes = pixels << pixel_log2;
      int count = (first + run_bytes + 15) / 16;
      int col = $urandom_range(127 - pixels);
      for (int b = 0; b < count; b++) begin
        logic [AXI_DW-1:0] data;
        for (int k = 0; k < 16; k++)
        data[8*k+:8] = ($urandom_range(99) < density) ? 8'($urandom_range(1, 255)) : 8'd0;
        beats.push_back(data);
        queue.push_back('{data: data, offset: 16 * b - first, run_bytes: run_bytes, row: r,
                        col: col, empty: 1'b0});
      end
      expect_run(beats, first, run_bytes, pixel_log2, in_c, r, col);
    end
  endtask

  function automatic logic [EVT_WORD_W-1:0] expected_word(int w);
    logic [EVT_WORD_W-1:0] want = '0;
    for (int e = 0; e < 8 && 8 * w + e < expect_events.size(); e++)
      want[32*e+:32] = expect_events[8*w+e];
    return want;
  endfunction

  function automatic int word_key(int w, int log2_banks);
    return {5'(4 + w % (1 << log2_banks)), 8'(w >> log2_banks)};
  endfunction

  task automatic run_job(int pixel_log2, int in_c, int rows, int pixels, int density,
                         int log2_banks, bit measure);
    int              events;
    int              words;
    longint unsigned first_beat;
    longint unsigned last_beat;
    longint unsigned beats_in;
    start_job(pixel_log2, in_c, rows, pixels, density, log2_banks);
    beats_in = queue.size();
    queue.push_back('{data: '0, offset: 0, run_bytes: 0, row: 0, col: 0, empty: 1'b1});
    first_beat = 0;
    last_beat  = 0;
    while (!(dense.complete && queue.size() == 0 && !dense.valid)) begin
      @(posedge clk);
      if (dense.valid && dense.ready && !dense.empty) begin
        if (first_beat == 0) first_beat = cycle;
        last_beat = cycle;
      end
      if (dense.overflow) break;
    end
    if (measure) begin
      longint unsigned cycles = last_beat - first_beat + 1;
      $display("%0d beats in %0d cycles, %0d events", beats_in, cycles, expect_events.size());
      if (cycles > beats_in + DENSE_SLACK) fail("a beat was held back past the dense ingest bound");
    end
    if (dense.events !== 16'(expect_events.size()))
      fail($sformatf("%0d events counted, expected %0d", dense.events, expect_events.size()));
    events = expect_events.size();
    words  = (events + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [EVT_WORD_W-1:0] want = expected_word(w);
      int key = word_key(w, log2_banks);
      if (!written.exists(key)) fail($sformatf("word %0d not written", w));
      else if (written[key] !== want)
        fail($sformatf("word %0d is %h, expected %h", w, written[key], want));
    end
    if (written.size() != words)
      fail($sformatf("%0d words written, expected %0d", written.size(), words));
  endtask

  // Stop while both ports offer a word and the banks refuse every word. The two words offered
  // are written once the banks take words again, and no other word is.
  task automatic stop_job();
    longint unsigned start = cycle;
    offer_t          even_held;
    offer_t          odd_held;
    int              words;
    stall = 100;
    gaps  = 0;
    start_job(4, 16, 4, 100, 100, 2);
    while (!(even_wr.valid && odd_wr.valid)) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail("no word offered on both ports");
        return;
      end
    end
    even_held = {even_wr.bank, even_wr.addr, even_wr.wdata};
    odd_held  = {odd_wr.bank, odd_wr.addr, odd_wr.wdata};
    dense.stop <= 1'b1;
    stall = 0;
    repeat (100) @(posedge clk);
    words = (expect_events.size() + 7) / 8;
    foreach (written[key]) begin
      int w = -1;
      for (int i = 0; i < words; i++) if (word_key(i, 2) == key) w = i;
      if (w < 0) fail($sformatf("buffer word %h written after the stop is no word of the tile", key));
      else if (written[key] !== expected_word(w))
        fail($sformatf("word %0d is %h, expected %h", w, written[key], expected_word(w)));
    end
    if (!written.exists(int'(even_held[EVT_WORD_W+:EVT_BANK_W+EVT_AW])))
      fail("the even word offered at the stop was never written");
    if (!written.exists(int'(odd_held[EVT_WORD_W+:EVT_BANK_W+EVT_AW])))
      fail("the odd word offered at the stop was never written");
    if (written.size() != 2)
      fail($sformatf("%0d words written after the stop, expected the 2 offered", written.size()));

    queue.delete();
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush      <= 1'b0;
    dense.stop <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    rst_n       = 1'b0;
    flush       = 1'b0;
    failures    = 0;
    stall       = 0;
    gaps        = 0;
    dense.start = 1'b0;
    dense.stop  = 1'b0;
    dense.valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Decode: pixel sizes of 1 to 64 bytes, padded channels, stalls and gaps.
    stall = 20;
    gaps  = 20;
    for (int j = 0; j < RUNS; j++) begin
      automatic int pixel_log2 = $urandom_range(6);
      automatic int in_c = $urandom_range(1, 1 << pixel_log2);
      run_job(pixel_log2, in_c, $urandom_range(1, 8), $urandom_range(
              1, 64 >> (pixel_log2 > 3 ? 3 : 0)), $urandom_range(0, 100), $urandom_range(3), 1'b0);
    end

    // Rate: with the banks always taking words, a beat goes in every cycle whatever its zeros.
    stall = 0;
    gaps  = 0;
    run_job(2, 3, 16, 100, 20, 3, 1'b1);
    run_job(0, 1, 16, 120, 40, 3, 1'b1);
    run_job(4, 16, 4, 120, 100, 2, 1'b1);
    run_job(4, 16, 2, 120, 70, 1, 1'b1);
    run_job(0, 1, 32, 120, 100, 3, 1'b1);
    run_job(3, 8, 8, 120, 95, 2, 1'b1);

    // Back pressure: the banks refuse most words while every byte is an event, so both write
    // queues fill.
    stall = 70;
    gaps  = 0;
    run_job(4, 16, 4, 100, 100, 2, 1'b0);
    run_job(0, 1, 8, 120, 90, 3, 1'b0);
    stall = 0;

    // An all-zero tile gives an empty list.
    run_job(2, 3, 4, 64, 0, 0, 1'b0);

    // Stop with words waiting on the banks, then a whole tile after the flush.
    stop_job();
    run_job(2, 3, 4, 64, 60, 1, 1'b0);

    if (failures == 0) $display("PASS tb_ingest");
    else $error("tb_ingest: %0d checks failed", failures);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT * 100);
    $error("tb_ingest: timeout");
    $finish;
  end

endmodule
