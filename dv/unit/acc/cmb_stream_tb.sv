// Unit testbench of the weight stager, PE array and accumulators together, against sums of its own.
module cmb_stream_tb #(
  parameter int NUM_PE = 16
);

  import cmb_pkg::*;

  localparam int HALF_CYCLE = 5;
  localparam int RD_LATENCY = 2;
  localparam int DRAIN_LIMIT = 20000;
  localparam int ISSUE_LIMIT = 200000;
  localparam int FC_WORDS = 3;  // accumulator words of the FC neurons
  localparam int FC_NEURONS = FC_WORDS * ACC_BANKS * LANES * NUM_PE;

  typedef logic [WGT_WORD_W-1:0] word_t;
  typedef logic [LANES-1:0][SUM_W-1:0] lanes_t;

  typedef struct {
    cmb_issue_t  item;
    int unsigned gap;   // cycles without an item before this one
  } offer_t;

  typedef struct {
    bit       token;
    bit [1:0] halves;
  } retire_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #(HALF_CYCLE) clk = ~clk;
  end

  // DUT
  cmb_issue_if #(.NUM_PE(NUM_PE)) issue ();
  cmb_wrd_if #(.NUM_PE(NUM_PE)) wrd ();
  cmb_pe_if #(.NUM_PE(NUM_PE)) pe ();
  cmb_acc_rd_if #(.NUM_PE(NUM_PE)) acc_rd ();
  cmb_hazard_if #(.NUM_PE(NUM_PE)) hazard ();
  cmb_desc_t desc;
  logic [8:0] stat_macs;

  cmb_wstage #(
    .NUM_PE(NUM_PE)
  ) u_wstage (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .desc     (desc),
    .issue    (issue),
    .wrd      (wrd),
    .pe       (pe),
    .stat_macs(stat_macs)
  );

  cmb_pe_array #(
    .NUM_PE   (NUM_PE),
    .ACC_DEPTH(ACC_DEPTH)
  ) u_array (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .pe    (pe),
    .acc_rd(acc_rd),
    .hazard(hazard)
  );

  assign hazard.fire_ready = '0;
  assign hazard.read_clear = '0;

  // WEIGHT BANK MODEL
  // A grant in the request cycle, the word two cycles later, as the scratchpad arbiter gives them.
  word_t                                bank_word     [NUM_PE][2][WGT_DEPTH];
  logic        [NUM_PE-1:0]             grant_open;
  int unsigned                          grant_percent;
  logic        [NUM_PE-1:0]             read_pending;
  logic        [NUM_PE-1:0]             read_sub;
  logic        [NUM_PE-1:0][WGT_AW-1:0] read_addr;

  assign wrd.ready = wrd.valid & grant_open;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) begin
      grant_open[p]   <= ($urandom_range(99, 0) < grant_percent);
      read_pending[p] <= wrd.valid[p] && wrd.ready[p];
      read_sub[p]     <= wrd.sub[p];
      read_addr[p]    <= wrd.addr[p];
      wrd.rvalid[p]   <= read_pending[p];
      if (read_pending[p]) begin
        wrd.rdata[p] <= bank_word[p][read_sub[p]][read_addr[p]];
      end
    end
  end

  // EXPECTED SUMS
  localparam int HALF_WORDS = ACC_BANKS * LANES * ACC_DEPTH;

  logic            [SUM_W-1:0] model_sum           [];
  retire_t                     retires             [NUM_PE][$];
  offer_t                      offers              [NUM_PE][$];
  int unsigned                 errors;
  int unsigned                 sums_checked;
  int unsigned                 retires_checked;
  int unsigned                 fc_events_issued;
  int unsigned                 fc_retires_seen;
  longint unsigned             fc_entries_expected;
  longint unsigned             fc_entries_counted;
  longint unsigned             cycle;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // A new array holds unknown values, which would compare as neither equal nor unequal.
  function automatic void clear_model();
    model_sum = new[NUM_PE * 2 * HALF_WORDS];
    foreach (model_sum[i]) begin
      model_sum[i] = '0;
    end
  endfunction

  function automatic int model_index(int p, int half, int bank, int lane, int addr);
    return (((p * 2 + half) * ACC_BANKS + bank) * LANES + lane) * ACC_DEPTH + addr;
  endfunction

  // INT8: byte 9 l + m. INT4: nibble 36 (c mod 2) + 9 l + m, two's complement.
  function automatic int weight_of(word_t word, bit int4, bit parity, int l, int m);
    if (int4) begin
      int n;
      int v;
      n = 36 * int'(parity) + 9 * l + m;
      v = int'(word[4*n+:4]);
      return (v >= 8) ? v - 16 : v;
    end
    return int'($signed(word[8*(9*l+m)+:8]));
  endfunction

  // Placement outputs and int arguments of which a caller reads only some bits.
  // verilator lint_off UNUSEDSIGNAL

  // FULLY CONNECTED LAYER
  // Neuron n lives in PE (n div 4) mod NUM_PE, lane n mod 4, bank (n div 4 NUM_PE) mod 9 and
  // word n div 36 NUM_PE, which is the placement of the specification at 16 PEs.
  int          fc_weight     [][];  // [neuron][input]
  int unsigned fc_inputs;
  int unsigned fc_ptr_base;
  int unsigned fc_entry_base;
  bit          fc_sub;
  bit          fc_int4;

  function automatic void fc_place(int n, output int p, output int l, output int b, output int w);
    p = (n / LANES) % NUM_PE;
    l = n % LANES;
    b = (n / (LANES * NUM_PE)) % ACC_BANKS;
    w = n / (LANES * NUM_PE * ACC_BANKS);
  endfunction

  // Weights per PE: PE 0 dense, PE 1 none at all, the others sparse, so the entry lists differ
  // by far between PEs. A few inputs have no weight anywhere. A nonzero even_percent gives every
  // PE that density instead.
  function automatic void fc_make_weights(int unsigned inputs, int unsigned even_percent = 0);
    fc_inputs = inputs;
    fc_weight = new[FC_NEURONS];
    for (int n = 0; n < FC_NEURONS; n++) begin
      int p, l, b, w;
      int unsigned percent;
      fc_place(n, p, l, b, w);
      percent = (even_percent != 0) ? even_percent
              : (p == 0) ? 85 : (p == 1) ? 0 : (p % 3 == 2) ? 5 : 30;
      fc_weight[n] = new[inputs];
      for (int i = 0; i < inputs; i++) begin
        if ((i % 7 != 3) && ($urandom_range(99, 0) < percent)) begin
          if (fc_int4) begin
            unique case ($urandom_range(3, 0))
              0:       fc_weight[n][i] = -8;
              1:       fc_weight[n][i] = 7;
              default: fc_weight[n][i] = $urandom_range(14, 0) - 7;
            endcase
            if (fc_weight[n][i] == 0) fc_weight[n][i] = -1;
          end else begin
            do begin
              fc_weight[n][i] = $urandom_range(255, 0) - 128;
            end while (fc_weight[n][i] == 0);
          end
        end else begin
          fc_weight[n][i] = 0;
        end
      end
    end
  endfunction

  // Packs each PE's entries from the weights: pointer words at fc_ptr_base, entry words from
  // fc_entry_base, entry k of row r in bits 16 (9 r + k) and on, never two of one lane and bank.
  function automatic void fc_pack();
    for (int p = 0; p < NUM_PE; p++) begin
      int unsigned next;
      next = 0;
      for (int a = 0; a < WGT_DEPTH; a++) begin
        bank_word[p][fc_sub][a] = '0;
      end
      for (int i = 0; i < fc_inputs; i++) begin
        logic        [15:0] pending[ACC_BANKS][$];
        int unsigned        first;
        bit                 any;
        for (int n = 0; n < FC_NEURONS; n++) begin
          int pn, l, b, w;
          fc_place(n, pn, l, b, w);
          if ((pn == p) && (fc_weight[n][i] != 0)) begin
            pending[b].push_back({1'b1, 5'(w), 2'(l), 8'(fc_weight[n][i])});
          end
        end
        first = next;
        do begin
          word_t word;
          any  = 1'b0;
          word = '0;
          if (fc_int4) begin
            // INT4: 27 entries of 10 bits, entry k of row r in bits 10 (9 r + k) and on,
            // a zero weight for an empty entry.
            for (int k = 0; k < ACC_BANKS; k++) begin
              bit [LANES-1:0] used;
              used = '0;
              for (int r = 0; r < 3; r++) begin
                for (int j = 0; j < pending[k].size(); j++) begin
                  if (!used[pending[k][j][9:8]]) begin
                    used[pending[k][j][9:8]] = 1'b1;
                    word[10*(9*r+k)+:10] = {pending[k][j][13:10], pending[k][j][9:8],
                                            pending[k][j][3:0]};
                    pending[k].delete(j);
                    any = 1'b1;
                    break;
                  end
                end
              end
            end
          end else begin
            for (int r = 0; r < 2; r++) begin
              for (int k = 0; k < ACC_BANKS; k++) begin
                for (int j = 0; j < pending[k].size(); j++) begin
                  if ((r == 0) || !word[16*k+15] || (word[16*k+8+:2] != pending[k][j][9:8])) begin
                    word[16*(9*r+k)+:16] = pending[k][j];
                    pending[k].delete(j);
                    any = 1'b1;
                    break;
                  end
                end
              end
            end
          end
          if (any) begin
            if (fc_entry_base + next >= WGT_DEPTH) begin
              $fatal(1, "testbench: FC entries of PE %0d pass the sub-bank", p);
            end
            bank_word[p][fc_sub][fc_entry_base+next] = word;
            next++;
          end
        end while (any);
        bank_word[p][fc_sub][fc_ptr_base+i/8][36*(i%8)+:18] = {9'(next - first), 9'(first)};
      end
    end
  endfunction

  function automatic cmb_issue_t fc_item(int unsigned input_index, int value, int unsigned half);
    cmb_issue_t item;
    item                = '0;
    item.sub            = fc_sub;
    item.waddr          = WGT_AW'(fc_ptr_base + input_index / 8);
    item.fc_slot        = 3'(input_index % 8);
    item.op.value       = 8'(value);
    item.op.tgt[0].half = 1'(half);
    return item;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // ISSUE
  // An item is taken when valid and ready meet at an edge. It is then added to the expected sums
  // and to the expected retire order of its PE.
  function automatic void take(int p, cmb_issue_t item);
    retire_t expect_retire;
    expect_retire.token  = item.token;
    expect_retire.halves = '0;
    if (item.token) begin
      expect_retire.halves[item.token_half] = 1'b1;
    end else if (desc.ctrl.mode == MODE_FC) begin
      int input_index;
      input_index = (int'(item.waddr) - int'(fc_ptr_base)) * 8 + int'(item.fc_slot);
      expect_retire.halves[item.op.tgt[0].half] = 1'b1;
      fc_events_issued++;
      for (int n = 0; n < FC_NEURONS; n++) begin
        int pn, l, b, w;
        fc_place(n, pn, l, b, w);
        if ((pn == p) && (fc_weight[n][input_index] != 0)) begin
          fc_entries_expected++;
        end
        if (pn == p) begin
          model_sum[model_index(p, int'(item.op.tgt[0].half), b, l, w)] +=
              SUM_W'(fc_weight[n][input_index] * int'(item.op.value));
        end
      end
    end else begin
      word_t word;
      word = bank_word[p][item.sub][item.waddr];
      for (int m = 0; m < MULTS; m++) begin
        if (item.op.tgt[m].valid) begin
          expect_retire.halves[item.op.tgt[m].half] = 1'b1;
          for (int l = 0; l < LANES; l++) begin
            if (item.op.lane_en[l]) begin
              model_sum[model_index(
                  p,
                  int'(item.op.tgt[m].half),
                  int'(item.op.tgt[m].bank),
                  l,
                  int'(item.op.tgt[m].addr)
              )] += SUM_W'(weight_of(
                  word, desc.ctrl.int4, item.nibble, l, m
              ) * int'(item.op.value));
            end
          end
        end
      end
    end
    retires[p].push_back(expect_retire);
  endfunction

  int unsigned gap_left[NUM_PE];

  // Offers the queued items until every one is taken. With broadcast, an item goes to every PE in
  // one cycle and only when every PE is ready, as the dispatcher sends FC events.
  // With flush_at above zero, the stager and array are flushed in that cycle and everything
  // offered, in flight or summed so far is dropped.
  task automatic run_offers(bit broadcast, int unsigned flush_at = 0);
    int unsigned cycles;
    bit          busy;
    for (int p = 0; p < NUM_PE; p++) begin
      gap_left[p] = (offers[p].size() != 0) ? offers[p][0].gap : 0;
    end
    cycles = 0;
    do begin
      bit all_ready;
      all_ready = 1'b1;
      for (int p = 0; p < NUM_PE; p++) begin
        all_ready = all_ready && issue.ready[p] && (offers[p].size() != 0) && (gap_left[p] == 0);
      end
      for (int p = 0; p < NUM_PE; p++) begin
        issue.valid[p] = broadcast ? all_ready : ((offers[p].size() != 0) && (gap_left[p] == 0));
        issue.item[p]  = (offers[p].size() != 0) ? offers[p][0].item : '0;
        if (issue.valid[p] && issue.ready[p]) begin
          take(p, offers[p][0].item);
          void'(offers[p].pop_front());
          gap_left[p] = (offers[p].size() != 0) ? offers[p][0].gap : 0;
        end else if (gap_left[p] != 0) begin
          gap_left[p]--;
        end
      end
      @(posedge clk);
      #1;
      busy = 1'b0;
      for (int p = 0; p < NUM_PE; p++) begin
        busy = busy || (offers[p].size() != 0);
      end
      cycles++;
      if (cycles == ISSUE_LIMIT) begin
        fail("items still offered after the issue limit");
        break;
      end
      if (cycles == flush_at) begin
        issue.valid = '0;
        flush       = 1'b1;
        @(posedge clk);
        #1;
        flush = 1'b0;
        // The array's flush copies act in this cycle, which must carry no traffic.
        @(posedge clk);
        #1;
        for (int p = 0; p < NUM_PE; p++) begin
          offers[p].delete();
          retires[p].delete();
        end
        clear_model();
        busy = 1'b0;
      end
    end while (busy);
    issue.valid = '0;
  endtask

  // MONITOR
  // Retires and tokens in issue order, one retire per item and PE.
  int unsigned     ops_seen[NUM_PE];
  longint unsigned first_op[NUM_PE];
  longint unsigned last_op [NUM_PE];

  initial
    forever begin
      @(posedge clk);
      cycle++;
      // A counter register holds its start state until the first clock of reset.
      if (rst_n) fc_entries_counted += 64'(stat_macs);
      if (rst_n && !flush) begin
        for (int p = 0; p < NUM_PE; p++) begin
          logic [1:0] retire;
          retire = {hazard.retire[1][p], hazard.retire[0][p]};
          if (pe.valid[p]) begin
            if (ops_seen[p] == 0) begin
              first_op[p] = cycle;
            end
            last_op[p] = cycle;
            ops_seen[p]++;
          end
          if ((retire != '0) || hazard.token[p]) begin
            if (retires[p].size() == 0) begin
              fail($sformatf(
                   "PE %0d: retire %b token %b with no item in flight", p, retire, hazard.token[p]
                   ));
            end else begin
              retire_t expect_retire;
              expect_retire = retires[p].pop_front();
              retires_checked++;
              if (expect_retire.token) begin
                if (!hazard.token[p] || (retire != '0) ||
                  (expect_retire.halves != {hazard.token_half[p], !hazard.token_half[p]})) begin
                  fail($sformatf(
                       "PE %0d: expected token of halves %b, saw retire %b token %b",
                       p,
                       expect_retire.halves,
                       retire,
                       hazard.token[p]
                       ));
                end
              end else if (hazard.token[p] || (retire != expect_retire.halves)) begin
                fail($sformatf(
                     "PE %0d: expected retire %b, saw retire %b token %b",
                     p,
                     expect_retire.halves,
                     retire,
                     hazard.token[p]
                     ));
              end
              if ((desc.ctrl.mode == MODE_FC) && !expect_retire.token) begin
                fc_retires_seen++;
              end
            end
          end
        end
      end
    end

  task automatic drain();
    int unsigned wait_cycles;
    bit          busy;
    wait_cycles = 0;
    do begin
      busy = 1'b0;
      for (int p = 0; p < NUM_PE; p++) begin
        busy = busy || (retires[p].size() != 0);
      end
      if (busy) begin
        @(posedge clk);
        #1;
        wait_cycles++;
      end
    end while (busy && (wait_cycles < DRAIN_LIMIT));
    if (busy) begin
      fail("items still in flight after the drain limit");
    end
  endtask

  // FIRE READS
  // Reads every word of both halves through the fire port, then releases both halves.
  task automatic sweep_and_release();
    lanes_t expect_data[NUM_PE][$];
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < ACC_BANKS; b++) begin
        for (int a = 0; a < ACC_DEPTH + RD_LATENCY; a++) begin
          for (int p = 0; p < NUM_PE; p++) begin
            acc_rd.valid[p] = (a < ACC_DEPTH);
            acc_rd.half[p]  = 1'(h);
            acc_rd.bank[p]  = 4'(b);
            acc_rd.addr[p]  = ACC_AW'(a);
          end
          @(posedge clk);
          #1;
          for (int p = 0; p < NUM_PE; p++) begin
            if (acc_rd.rvalid[p]) begin
              lanes_t expect_lanes;
              int     a_read;
              a_read = a - (RD_LATENCY - 1);
              for (int l = 0; l < LANES; l++) begin
                expect_lanes[l] = model_sum[model_index(p, h, b, l, a_read)];
              end
              sums_checked++;
              if (acc_rd.rdata[p] !== expect_lanes) begin
                fail($sformatf(
                     "PE %0d half %0d bank %0d word %0d: read %h, expected %h",
                     p,
                     h,
                     b,
                     a_read,
                     acc_rd.rdata[p],
                     expect_lanes
                     ));
              end
            end
          end
        end
      end
    end
    acc_rd.valid        = '0;
    hazard.clear_half = 2'b11;
    @(posedge clk);
    #1;
    hazard.clear_half = '0;
    clear_model();
  endtask

  task automatic set_mode(cmb_mode_e mode, bit int4);
    desc.ctrl.mode = mode;
    desc.ctrl.int4 = int4;
    repeat (2) @(posedge clk);
    #1;
  endtask

  // STIMULUS
  // verilator lint_off UNUSEDSIGNAL
  function automatic int random_value();
    int value;
    do begin
      value = $urandom_range(255, 0) - 128;
    end while (value == 0);
    return value;
  endfunction

  // Random words, or under INT4 words whose nibbles are mostly the extremes -8 and 7.
  function automatic void fill_bank(bit sub, bit extremes);
    for (int p = 0; p < NUM_PE; p++) begin
      for (int a = 0; a < WGT_DEPTH; a++) begin
        for (int n = 0; n < WGT_WORD_W / 4; n++) begin
          int unsigned dice;
          dice = $urandom_range(3, 0);
          bank_word[p][sub][a][4*n+:4] = (extremes && (dice == 0)) ? 4'h8 :
                                         (extremes && (dice == 1)) ? 4'h7 : 4'($urandom);
        end
      end
    end
  endfunction

  // PW item: multiplier m writes bank m at one word, in one half, on every lane.
  function automatic cmb_issue_t pw_item(int unsigned half, int unsigned addr, bit sub,
                                         int unsigned waddr, bit parity);
    cmb_issue_t item;
    item            = '0;
    item.sub        = sub;
    item.waddr      = WGT_AW'(waddr);
    item.nibble     = parity;
    item.op.value   = 8'(random_value());
    item.op.lane_en = '1;
    for (int m = 0; m < MULTS; m++) begin
      item.op.tgt[m].valid = 1'b1;
      item.op.tgt[m].half  = 1'(half);
      item.op.tgt[m].bank  = 4'(m);
      item.op.tgt[m].addr  = ACC_AW'(addr);
    end
    return item;
  endfunction

  function automatic cmb_issue_t token_item(int unsigned half);
    cmb_issue_t item;
    item            = '0;
    item.token      = 1'b1;
    item.token_half = 1'(half);
    return item;
  endfunction

  function automatic void offer(int p, cmb_issue_t item, int unsigned gap = 0);
    offers[p].push_back('{item: item, gap: gap});
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  int unsigned tests_passed;
  int unsigned tests_failed;

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // TESTS
  // INT4 words of both nibble halves, the extremes -8 and 7 among them, in PW and CONV order.
  task automatic test_int4();
    int unsigned errors_before;
    errors_before = errors;
    fill_bank(1'b0, 1'b1);
    grant_percent = 70;
    for (int round = 0; round < 2; round++) begin
      set_mode(round == 0 ? MODE_PW : MODE_CONV, 1'b1);
      for (int p = 0; p < NUM_PE; p++) begin
        for (int k = 0; k < 200; k++) begin
          offer(p, pw_item(
                $urandom_range(
                    1, 0
                ),
                $urandom_range(
                    ACC_DEPTH - 1, 0
                ),
                1'b0,
                $urandom_range(
                    WGT_DEPTH - 1, 0
                ),
                1'(k % 2)
                ), $urandom_range(1, 0));
        end
        offer(p, token_item(0));
        offer(p, token_item(1));
      end
      run_offers(1'b0);
      drain();
      sweep_and_release();
    end
    set_mode(MODE_CONV, 1'b0);
    finish_test("int4", errors_before);
  endtask

  // Eight updates of one word per PE at distance d, with bubbles or with updates of another word
  // in between, every read granted so that the spacing reaches the accumulator unchanged.
  task automatic test_pw_distance();
    int unsigned errors_before;
    errors_before = errors;
    fill_bank(1'b1, 1'b0);
    grant_percent = 100;
    for (int int4 = 0; int4 < 2; int4++) begin
      set_mode(MODE_PW, 1'(int4));
      for (int d = 1; d <= 4; d++) begin
        for (int bubbles = 0; bubbles < 2; bubbles++) begin
          int unsigned addr;
          int unsigned half;
          addr = $urandom_range(ACC_DEPTH - 1, 0);
          half = $urandom_range(1, 0);
          for (int p = 0; p < NUM_PE; p++) begin
            for (int k = 0; k < 8 * d; k++) begin
              bit link;
              link = (k % d) == 0;
              if (link) begin
                offer(p, pw_item(half, addr, 1'b1, $urandom_range(WGT_DEPTH - 1, 0), 1'($urandom)),
                      ((bubbles != 0) && (k != 0)) ? d - 1 : 0);
              end else if (bubbles == 0) begin
                offer(p, pw_item(
                      half,
                      (addr + 1) % ACC_DEPTH,
                      1'b1,
                      $urandom_range(
                          WGT_DEPTH - 1, 0
                      ),
                      1'($urandom)
                      ));
              end
            end
            offer(p, token_item(half));
          end
          run_offers(1'b0);
          drain();
          sweep_and_release();
        end
      end
    end
    set_mode(MODE_CONV, 1'b0);
    finish_test("pw_distance", errors_before);
  endtask

  // Pointer and entry words of the next FC unit, settled in the stager's descriptor before any item.
  task automatic fc_lists_at(bit sub, int unsigned ptr_base, int unsigned entry_base);
    fc_sub             = sub;
    fc_ptr_base        = ptr_base;
    fc_entry_base      = entry_base;
    desc.fc_entry_base = 8'(fc_entry_base);
    repeat (2) @(posedge clk);
    #1;
  endtask

  // One FC work unit per half: events broadcast or offered per PE, in index order or at random,
  // with repeated and weightless inputs, and every PE's token behind its events.
  task automatic run_fc(int unsigned inputs, bit broadcast, bit shuffle, int unsigned grants,
                        int unsigned flush_at = 0);
    int unsigned order[$];
    fc_make_weights(inputs);
    fc_pack();
    grant_percent = grants;
    for (int i = 0; i < inputs; i++) begin
      if ($urandom_range(99, 0) < 70) begin
        order.push_back(i);
      end
    end
    order.push_back(inputs - 1);
    if (shuffle) begin
      order.shuffle();
      order.push_back(order[0]);
    end
    for (int h = 0; h < 2; h++) begin
      foreach (order[k]) begin
        int value;
        value = random_value();
        for (int p = 0; p < NUM_PE; p++) begin
          offer(p, fc_item(order[k], value, h));
        end
      end
      for (int p = 0; p < NUM_PE; p++) begin
        offer(p, token_item(h));
      end
    end
    run_offers(broadcast, flush_at);
    drain();
    sweep_and_release();
  endtask

  task automatic test_fc();
    int unsigned errors_before;
    errors_before = errors;
    set_mode(MODE_FC, 1'b0);
    for (int round = 0; round < 4; round++) begin
      fc_lists_at(1'(round), 0, 8);
      run_fc(36, round < 2, round % 2 == 1, (round < 2) ? 100 : 45);
    end
    set_mode(MODE_CONV, 1'b0);
    if (fc_retires_seen != fc_events_issued) begin
      fail($sformatf("%0d FC retires for %0d FC items", fc_retires_seen, fc_events_issued));
    end
    repeat (2) @(posedge clk);
    #1;
    if (fc_entries_counted != fc_entries_expected) begin
      fail($sformatf("%0d FC entries counted, %0d expected", fc_entries_counted, fc_entries_expected
           ));
    end
    finish_test("fc_streams", errors_before);
  endtask

  // INT4 entries, three to a multiplier, with weights of -8 and 7 among them.
  task automatic test_fc_int4();
    int unsigned errors_before;
    longint unsigned entries_before;
    longint unsigned counted_before;
    errors_before  = errors;
    entries_before = fc_entries_expected;
    counted_before = fc_entries_counted;
    fc_int4        = 1'b1;
    set_mode(MODE_FC, 1'b1);
    for (int round = 0; round < 3; round++) begin
      fc_lists_at(1'(round), 1, 8 + round);
      run_fc(40, round != 1, round == 2, (round == 0) ? 100 : 50);
    end
    fc_int4 = 1'b0;
    set_mode(MODE_CONV, 1'b0);
    if (fc_entries_counted - counted_before != fc_entries_expected - entries_before) begin
      fail($sformatf("%0d INT4 FC entries counted, %0d expected",
                     fc_entries_counted - counted_before, fc_entries_expected - entries_before));
    end
    finish_test("fc_int4", errors_before);
  endtask

  // A flush in the middle of the entry streams leaves nothing behind: the next layer's sums, retires
  // and tokens come out as if it ran alone.
  task automatic test_fc_flush();
    int unsigned errors_before;
    errors_before = errors;
    set_mode(MODE_FC, 1'b0);
    for (int round = 0; round < 3; round++) begin
      fc_lists_at(1'(round), 2, 9);
      run_fc(24, 1'b1, 1'b0, 80, 20 + 37 * round);
      run_fc(24, round == 1, 1'b0, 80);
    end
    set_mode(MODE_CONV, 1'b0);
    finish_test("fc_flush", errors_before);
  endtask

  // Short entry lists on every PE, few reads granted, and inputs in random order offered one by
  // one with gaps, so the next input's pointer read often comes up while an entry read waits for
  // its grant.
  task automatic test_fc_refused();
    int unsigned errors_before;
    errors_before = errors;
    set_mode(MODE_FC, 1'b0);
    fc_lists_at(1'b1, 0, 8);
    fc_make_weights(60, 10);
    fc_pack();
    grant_percent = 30;
    for (int h = 0; h < 2; h++) begin
      int unsigned order[60];
      foreach (order[i]) order[i] = i;
      order.shuffle();
      foreach (order[k]) begin
        int value;
        value = random_value();
        for (int p = 0; p < NUM_PE; p++) begin
          offer(p, fc_item(order[k], value, h), $urandom_range(8, 0));
        end
      end
      for (int p = 0; p < NUM_PE; p++) begin
        offer(p, token_item(h));
      end
    end
    run_offers(1'b0);
    drain();
    sweep_and_release();
    set_mode(MODE_CONV, 1'b0);
    finish_test("fc_refused", errors_before);
  endtask

  // With every read granted, a PE with long lists delivers one entry word per cycle but for the
  // cycles its pointer reads take.
  task automatic test_fc_rate();
    int unsigned errors_before;
    int unsigned idle;
    errors_before = errors;
    set_mode(MODE_FC, 1'b0);
    fc_lists_at(1'b0, 4, 16);
    fc_make_weights(30);
    fc_pack();
    grant_percent = 100;
    for (int i = 0; i < 30; i++) begin
      int value;
      value = random_value();
      for (int p = 0; p < NUM_PE; p++) begin
        offer(p, fc_item(i, value, 0));
      end
    end
    for (int p = 0; p < NUM_PE; p++) begin
      offer(p, token_item(0));
      ops_seen[p] = 0;
    end
    run_offers(1'b1);
    drain();
    idle = int'(last_op[0] - first_op[0] + 1) - ops_seen[0];
    $display("fc_rate: PE 0 gave %0d operations in %0d cycles", ops_seen[0],
             last_op[0] - first_op[0] + 1);
    if (idle > 4) begin
      fail($sformatf("PE 0 idle for %0d cycles within its entry stream, 4 pointer words", idle));
    end
    sweep_and_release();
    set_mode(MODE_CONV, 1'b0);
    finish_test("fc_rate", errors_before);
  endtask

  initial begin
    errors              = 0;
    sums_checked        = 0;
    retires_checked     = 0;
    fc_events_issued    = 0;
    fc_retires_seen     = 0;
    fc_entries_expected = 0;
    fc_entries_counted  = 0;
    fc_int4             = 1'b0;
    cycle               = 0;
    tests_passed        = 0;
    tests_failed        = 0;
    grant_percent       = 100;
    desc                = '0;
    flush               = 1'b0;
    issue.valid         = '0;
    issue.item          = '0;
    acc_rd.valid        = '0;
    acc_rd.half         = '0;
    acc_rd.bank         = '0;
    acc_rd.addr         = '0;
    hazard.clear_half = '0;
    clear_model();
    for (int p = 0; p < NUM_PE; p++) begin
      ops_seen[p] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    test_int4();
    test_pw_distance();
    if (fc_entries_counted != 0) begin
      fail("FC entries counted outside FC mode");
    end
    test_fc();
    test_fc_rate();
    test_fc_refused();
    test_fc_flush();
    test_fc_int4();

    if ((sums_checked == 0) || (retires_checked == 0) || (fc_events_issued == 0)) begin
      fail("no sum, retire or FC item was checked");
    end
    $display("cmb_stream_tb NUM_PE=%0d: %0d sums, %0d retires and tokens, %0d FC items checked",
             NUM_PE, sums_checked, retires_checked, fc_events_issued);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (errors != 0) begin
      $fatal(1, "cmb_stream_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
