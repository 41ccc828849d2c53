// Unit testbench of the PE array and accumulators against a model of every sum.
module cmb_acc_tb #(
  parameter int NUM_PE    = 16,
  parameter int ACC_DEPTH = 28
);

  import cmb_pkg::*;

  localparam int RD_LATENCY = 2;
  localparam int HALF_CYCLE = 5;
  localparam int DRAIN_LIMIT = 64;  // cycles for every item to retire

  typedef logic [LANES-1:0][MULTS-1:0][7:0] weights_t;
  typedef logic [LANES-1:0][SUM_W-1:0] lanes_t;

  typedef struct {
    bit       token;
    bit [1:0] halves;  // the token's half as a one-hot mask
  } item_t;

  typedef struct {
    longint unsigned due;
    lanes_t          data;
    int unsigned     half;
    int unsigned     bank;
    int unsigned     addr;
  } read_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #(HALF_CYCLE) clk = ~clk;
  end

  // DUT
  cmb_pe_if #(.NUM_PE(NUM_PE)) pe ();
  cmb_acc_rd_if #(.NUM_PE(NUM_PE)) acc_rd ();
  cmb_hazard_if #(.NUM_PE(NUM_PE)) hazard ();

  cmb_pe_array #(
    .NUM_PE   (NUM_PE),
    .ACC_DEPTH(ACC_DEPTH)
  ) u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .pe    (pe),
    .acc_rd(acc_rd),
    .hazard(hazard)
  );

  assign hazard.fire_ready = '0;

  // MODEL
  // Sums of every PE, half, bank, lane and word, in one flat array that model_index() addresses.
  localparam int HALF_WORDS = ACC_BANKS * LANES * ACC_DEPTH;
  localparam int MODEL_WORDS = NUM_PE * 2 * HALF_WORDS;

  logic            [ SUM_W-1:0]             model_sum        [];
  item_t                                    items            [NUM_PE] [$];
  read_t                                    reads            [NUM_PE] [$];
  int unsigned                              inflight         [NUM_PE] [2];

  int unsigned                              errors;
  int unsigned                              reads_checked;
  int unsigned                              items_checked;
  longint unsigned                          cycle;

  // STAGED INPUTS
  // Tests stage the inputs of the next cycle, and step() applies them for one clock.
  logic            [NUM_PE-1:0]             stage_valid;
  logic            [NUM_PE-1:0]             stage_token;
  logic            [NUM_PE-1:0]             stage_token_half;
  cmb_lane_op_t    [NUM_PE-1:0]             stage_op;
  weights_t        [NUM_PE-1:0]             stage_weight;
  logic            [NUM_PE-1:0]             stage_rd_valid;
  logic            [NUM_PE-1:0]             stage_rd_half;
  logic            [NUM_PE-1:0][       3:0] stage_rd_bank;
  logic            [NUM_PE-1:0][ACC_AW-1:0] stage_rd_addr;
  logic            [       1:0]             stage_release;
  logic            [NUM_PE-1:0]             stage_rd_clear;
  logic                                     stage_flush;
  lanes_t                                   stage_rd_expect  [NUM_PE];
  lanes_t                                   drive_rd_expect  [NUM_PE];

  function automatic void clear_stage();
    stage_valid      = '0;
    stage_token      = '0;
    stage_token_half = '0;
    stage_op         = '0;
    stage_weight     = '0;
    stage_rd_valid   = '0;
    stage_rd_half    = '0;
    stage_rd_bank    = '0;
    stage_rd_addr    = '0;
    stage_release    = '0;
    stage_rd_clear   = '0;
    stage_flush      = 1'b0;
  endfunction

  task automatic step();
    pe.valid            = stage_valid;
    pe.token            = stage_token;
    pe.token_half       = stage_token_half;
    pe.op               = stage_op;
    pe.weight           = stage_weight;
    for (int p = 0; p < NUM_PE; p++) begin
      pe.value[p] = {(LANES * 3 - 1) {stage_op[p].value}};
    end
    acc_rd.valid        = stage_rd_valid;
    acc_rd.half         = stage_rd_half;
    acc_rd.bank         = stage_rd_bank;
    acc_rd.addr         = stage_rd_addr;
    hazard.clear_half   = stage_release;
    hazard.read_clear   = stage_rd_clear;
    flush               = stage_flush;
    drive_rd_expect     = stage_rd_expect;
    @(posedge clk);
    #1;
    clear_stage();
  endtask

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic int model_index(int p, int half, int bank, int lane, int addr);
    return (((p * 2 + half) * ACC_BANKS + bank) * LANES + lane) * ACC_DEPTH + addr;
  endfunction

  // A new array holds unknown values, which would compare as neither equal nor unequal.
  function automatic void clear_model();
    model_sum = new[MODEL_WORDS];
    foreach (model_sum[i]) begin
      model_sum[i] = '0;
    end
  endfunction

  function automatic void drop_in_flight();
    for (int p = 0; p < NUM_PE; p++) begin
      items[p].delete();
      reads[p].delete();
      inflight[p][0] = 0;
      inflight[p][1] = 0;
    end
  endfunction

  // MONITOR
  // Samples what the array sampled at this edge, and its outputs of the cycle that ends.
  initial
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        drop_in_flight();
      end else begin
        for (int p = 0; p < NUM_PE; p++) begin
          logic [1:0] retire;
          retire = {hazard.retire[1][p], hazard.retire[0][p]};

          // retire and tokens, in issue order
          if ((retire != '0) || hazard.token[p]) begin
            if (items[p].size() == 0) begin
              fail($sformatf(
                   "PE %0d: retire %b token %b with nothing in flight", p, retire, hazard.token[p]
                   ));
            end else begin
              item_t item;
              item = items[p].pop_front();
              items_checked++;
              if (item.token) begin
                if (!hazard.token[p] || (retire != '0) ||
                  (item.halves != {hazard.token_half[p], !hazard.token_half[p]})) begin
                  fail($sformatf(
                       "PE %0d: expected token of halves %b, saw retire %b token %b half %b",
                       p,
                       item.halves,
                       retire,
                       hazard.token[p],
                       hazard.token_half[p]
                       ));
                end
              end else if (hazard.token[p] || (retire != item.halves)) begin
                fail($sformatf(
                     "PE %0d: expected retire %b, saw retire %b token %b",
                     p,
                     item.halves,
                     retire,
                     hazard.token[p]
                     ));
              end
              for (int h = 0; h < 2; h++) begin
                if (retire[h] && (inflight[p][h] != 0)) begin
                  inflight[p][h]--;
                end
              end
            end
          end

          // fire reads
          if (acc_rd.rvalid[p]) begin
            if ((reads[p].size() == 0) || (reads[p][0].due != cycle)) begin
              fail($sformatf("PE %0d: read data without a request %0d cycles before", p, RD_LATENCY
                   ));
            end else begin
              read_t read;
              read = reads[p].pop_front();
              reads_checked++;
              if (acc_rd.rdata[p] !== read.data) begin
                fail($sformatf(
                     "PE %0d half %0d bank %0d word %0d: read %h, expected %h",
                     p,
                     read.half,
                     read.bank,
                     read.addr,
                     acc_rd.rdata[p],
                     read.data
                     ));
              end
            end
          end else if ((reads[p].size() != 0) && (reads[p][0].due == cycle)) begin
            fail($sformatf("PE %0d: no read data %0d cycles after the request", p, RD_LATENCY));
            void'(reads[p].pop_front());
          end
          if (acc_rd.valid[p]) begin
            reads[p].push_back('{due: cycle + 64'(RD_LATENCY), data: drive_rd_expect[p],
                               half: 32'(acc_rd.half[p]), bank: 32'(acc_rd.bank[p]),
                               addr: 32'(acc_rd.addr[p])});
          end
        end
        if (flush) begin
          drop_in_flight();
        end
      end
    end

  // STIMULUS
  // Index arguments are ints, of which an index reads only the low bits.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [7:0] random_value();
    logic [7:0] value;
    do begin
      value = 8'($urandom);
    end while (value == '0);
    return value;
  endfunction

  function automatic weights_t random_weights();
    weights_t weight;
    for (int l = 0; l < LANES; l++) begin
      for (int m = 0; m < MULTS; m++) begin
        weight[l][m] = 8'($urandom);
      end
    end
    return weight;
  endfunction

  // Targets of one operation: nine banks in random order, so every valid target has its own bank.
  // half_mode 0 and 1 pick that half, 2 a random half per target.
  function automatic cmb_pe_op_t random_op(int unsigned addr_span, int unsigned half_mode,
                                           int unsigned valid_percent);
    cmb_pe_op_t  op;
    int unsigned bank[ACC_BANKS];
    bit          any;
    for (int b = 0; b < ACC_BANKS; b++) begin
      bank[b] = b;
    end
    for (int b = ACC_BANKS - 1; b > 0; b--) begin
      int unsigned j;
      int unsigned t;
      j       = $urandom_range(b, 0);
      t       = bank[b];
      bank[b] = bank[j];
      bank[j] = t;
    end
    op         = '0;
    op.value   = random_value();
    op.lane_en = ($urandom_range(3, 0) == 0) ? 4'($urandom_range(15, 1)) : '1;
    any        = 1'b0;
    for (int m = 0; m < MULTS; m++) begin
      op.tgt[m].valid = ($urandom_range(99, 0) < valid_percent);
      op.tgt[m].half  = (half_mode == 2) ? 1'($urandom) : 1'(half_mode);
      op.tgt[m].bank  = 4'(bank[m]);
      op.tgt[m].addr  = ACC_AW'($urandom_range(addr_span - 1, 0));
      any             = any | op.tgt[m].valid;
    end
    if (!any) begin
      op.tgt[$urandom_range(MULTS-1, 0)].valid = 1'b1;
    end
    return op;
  endfunction

  // One sum in every bank: the same half and word for all nine targets. In PW order multiplier m
  // writes bank m.
  function automatic cmb_pe_op_t word_op(int unsigned half, int unsigned addr, bit pw = 1'b0);
    cmb_pe_op_t op;
    op = random_op(1, half, 100);
    for (int m = 0; m < MULTS; m++) begin
      op.tgt[m].addr = ACC_AW'(addr);
      if (pw) begin
        op.tgt[m].bank = 4'(m);
      end
    end
    return op;
  endfunction

  // A CONV or PW operation as the stager hands it on: the shared targets on every enabled lane,
  // retiring the halves it targets.
  function automatic cmb_lane_op_t lane_op(cmb_pe_op_t op);
    cmb_lane_op_t result;
    result       = '0;
    result.value = op.value;
    for (int m = 0; m < MULTS; m++) begin
      result.tgt[m].half = op.tgt[m].half;
      result.tgt[m].bank = op.tgt[m].bank;
      for (int l = 0; l < LANES; l++) begin
        result.tgt[m].addr[l]    = op.tgt[m].addr;
        result.tgt[m].lane_en[l] = op.tgt[m].valid && op.lane_en[l];
      end
      if (op.tgt[m].valid) begin
        result.retire[op.tgt[m].half] = 1'b1;
      end
    end
    return result;
  endfunction

  // A depthwise event on one lane: a 3x3 window of outputs whose first column is col0, multiplier
  // 3 ky + kx on output row 2 - ky and column col0 + 2 - kx, placed as in CONV mode with three
  // words per accumulator row.
  function automatic cmb_lane_op_t dw_op(int unsigned half, int unsigned lane, int unsigned col0);
    cmb_pe_op_t op;
    op         = '0;
    op.value   = random_value();
    op.lane_en = 4'(1 << lane);
    for (int m = 0; m < MULTS; m++) begin
      int unsigned row;
      int unsigned col;
      row             = 2 - m / 3;
      col             = col0 + 2 - m % 3;
      op.tgt[m].valid = 1'b1;
      op.tgt[m].half  = 1'(half);
      op.tgt[m].bank  = 4'(3 * (row % 3) + (col % 3));
      op.tgt[m].addr  = ACC_AW'(col / 3);
    end
    return lane_op(op);
  endfunction

  // An FC entry word: multiplier k writes bank k, each lane at its own word, all in one half.
  function automatic cmb_lane_op_t fc_op(int unsigned half, int unsigned addr_span, bit last,
                                         int unsigned lane_percent);
    cmb_lane_op_t op;
    op       = '0;
    op.value = random_value();
    if (last) begin
      op.retire[half] = 1'b1;
    end
    for (int k = 0; k < MULTS; k++) begin
      op.tgt[k].half = 1'(half);
      op.tgt[k].bank = 4'(k);
      for (int l = 0; l < LANES; l++) begin
        op.tgt[k].lane_en[l] = ($urandom_range(99, 0) < lane_percent);
        op.tgt[k].addr[l]    = ACC_AW'($urandom_range(addr_span - 1, 0));
      end
    end
    return op;
  endfunction

  // Items count from their first operation to the retire on their last, so an FC item's earlier
  // operations start the count and only the last one adds to the retire order.
  function automatic void stage_update(int p, cmb_lane_op_t op, weights_t weight, bit first = 1'b1,
                                       int unsigned item_half = 0);
    item_t item;
    item.token      = 1'b0;
    item.halves     = op.retire;
    stage_valid[p]  = 1'b1;
    stage_op[p]     = op;
    stage_weight[p] = weight;
    for (int m = 0; m < MULTS; m++) begin
      for (int l = 0; l < LANES; l++) begin
        if (op.tgt[m].lane_en[l]) begin
          model_sum[model_index(p, int'(op.tgt[m].half), int'(op.tgt[m].bank), l,
                                int'(op.tgt[m].addr[l]))] +=
              SUM_W'($signed(weight[l][m]) * $signed(op.value));
        end
      end
    end
    if (first) begin
      for (int h = 0; h < 2; h++) begin
        if ((op.retire == '0) ? (h == item_half) : op.retire[h]) begin
          inflight[p][h]++;
        end
      end
    end
    if (op.retire != '0) begin
      items[p].push_back(item);
    end
  endfunction

  function automatic void stage_token_item(int p, int unsigned half);
    item_t item;
    item.token          = 1'b1;
    item.halves         = (half != 0) ? 2'b10 : 2'b01;
    stage_token[p]      = 1'b1;
    stage_token_half[p] = 1'(half);
    items[p].push_back(item);
  endfunction

  function automatic void stage_read(int p, int unsigned half, int unsigned bank,
                                     int unsigned addr, bit clear = 1'b0);
    if (inflight[p][half] != 0) begin
      fail($sformatf("testbench: read of PE %0d half %0d staged with updates in flight", p, half));
    end
    stage_rd_valid[p] = 1'b1;
    stage_rd_half[p]  = 1'(half);
    stage_rd_bank[p]  = 4'(bank);
    stage_rd_addr[p]  = ACC_AW'(addr);
    stage_rd_clear[p] = clear;
    for (int l = 0; l < LANES; l++) begin
      stage_rd_expect[p][l] = model_sum[model_index(p, half, bank, l, addr)];
      if (clear) begin
        model_sum[model_index(p, half, bank, l, addr)] = '0;
      end
    end
  endfunction

  function automatic void stage_release_half(int unsigned half);
    stage_release[half] = 1'b1;
    for (int i = 0; i < MODEL_WORDS; i++) begin
      if ((i / HALF_WORDS) % 2 == half) begin
        model_sum[i] = '0;
      end
    end
  endfunction

  function automatic bit idle();
    for (int p = 0; p < NUM_PE; p++) begin
      if ((items[p].size() != 0) || (reads[p].size() != 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One cycle of random traffic: an operation, a token or a bubble per PE. With read_half at 0 or 1
  // every PE also reads a random word of that half.
  function automatic void random_cycle(int unsigned addr_span, int unsigned half_mode,
                                       int unsigned op_percent, int unsigned token_percent,
                                       int read_half);
    for (int p = 0; p < NUM_PE; p++) begin
      int unsigned dice;
      dice = $urandom_range(99, 0);
      if (dice < op_percent) begin
        stage_update(p, lane_op(random_op(addr_span, half_mode, $urandom_range(100, 20))),
                     random_weights());
      end else if (dice < op_percent + token_percent) begin
        stage_token_item(p, (half_mode == 2) ? $urandom_range(1, 0) : half_mode);
      end
      if (read_half >= 0) begin
        stage_read(p, read_half, $urandom_range(ACC_BANKS - 1, 0), $urandom_range(ACC_DEPTH - 1, 0
                   ));
      end
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // PHASES
  // A test is a list of phases, and one loop runs them all.
  typedef enum {
    PH_BEGIN,
    PH_END,
    PH_RESET,
    PH_TRAFFIC,
    PH_CHAIN,
    PH_DW,
    PH_FC,
    PH_DRAIN,
    PH_SWEEP,
    PH_ROW_SWEEP,
    PH_RELEASE
  } phase_e;

  typedef enum {
    END_NONE,
    END_FLUSH,
    END_RESET
  } ending_e;

  typedef struct packed {
    phase_e      kind;
    int unsigned cycles;
    int unsigned addr_span;
    int unsigned half_mode;      // 0 or 1, or 2 for a random half per target
    int unsigned op_percent;
    int unsigned token_percent;
    int          read_half;      // -1 for no reads
    ending_e     ending;
    int unsigned distance;
    bit          bubbles;
    bit          across;
    int unsigned value;          // half mask, or the index of a test name
  } phase_t;

  phase_t phases    [$];
  string  test_names[$];

  function automatic void add(phase_e kind, int unsigned value = 0, int unsigned cycles = 0,
                              int unsigned addr_span = ACC_DEPTH, int unsigned half_mode = 2,
                              int unsigned op_percent = 0, int unsigned token_percent = 0,
                              int read_half = -1, ending_e ending = END_NONE,
                              int unsigned distance = 0, bit bubbles = 1'b0, bit across = 1'b0);
    phases.push_back('{kind, cycles, addr_span, half_mode, op_percent, token_percent, read_half,
                     ending, distance, bubbles, across, value});
  endfunction

  function automatic void add_traffic(
      int unsigned cycles, int unsigned addr_span, int unsigned half_mode, int unsigned op_percent,
      int unsigned token_percent, int read_half = -1, ending_e ending = END_NONE);
    add(PH_TRAFFIC, 0, cycles, addr_span, half_mode, op_percent, token_percent, read_half, ending);
  endfunction

  function automatic void add_chain(int unsigned distance, bit bubbles, bit across,
                                    int unsigned op_percent, bit pw = 1'b0);
    add(PH_CHAIN, 32'(pw), 0, ACC_DEPTH, 2, op_percent, 0, -1, END_NONE, distance, bubbles, across);
  endfunction

  function automatic void add_fc(int unsigned cycles, int unsigned addr_span,
                                 int unsigned half_mode, int unsigned op_percent,
                                 int read_half = -1);
    add(PH_FC, 0, cycles, addr_span, half_mode, op_percent, 0, read_half);
  endfunction

  function automatic void add_test(string name);
    add(PH_END, test_names.size());
    test_names.push_back(name);
  endfunction

  // Drains, reads both halves and releases both.
  function automatic void add_check_and_release();
    add(PH_DRAIN);
    add(PH_SWEEP, 3);
    add(PH_RELEASE, 3);
  endfunction

  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned errors_at_begin;

  task automatic run_phase(phase_t phase);
    case (phase.kind)
      PH_BEGIN: begin
        errors_at_begin = errors;
      end

      PH_END: begin
        if (errors == errors_at_begin) begin
          tests_passed++;
          $display("PASS %s", test_names[phase.value]);
        end else begin
          tests_failed++;
          $display("FAIL %s (%0d errors)", test_names[phase.value], errors - errors_at_begin);
        end
      end

      PH_RESET: begin
        rst_n = 1'b0;
        repeat (3) step();
        rst_n = 1'b1;
        clear_model();
        drop_in_flight();
      end

      // Flush or reset come in the last cycle, together with that cycle's traffic.
      PH_TRAFFIC: begin
        for (int c = 0; c < phase.cycles; c++) begin
          random_cycle(phase.addr_span, phase.half_mode, phase.op_percent, phase.token_percent,
                       phase.read_half);
          if ((c == phase.cycles - 1) && (phase.ending == END_FLUSH)) begin
            stage_flush = 1'b1;
            clear_model();
          end
          step();
        end
        // The array's flush copies act in the next cycle, which must carry no traffic.
        if (phase.ending == END_FLUSH) begin
          step();
        end
      end

      // Eight updates of one word in every bank, at the given distance, with bubbles or with
      // updates of the next word in between. Across halves the chain alternates halves on the same
      // word, so one half sees distance d and the other 2d. Below 100 % some PEs skip a link.
      PH_CHAIN: begin
        int unsigned addr;
        int unsigned other;
        int unsigned first_half;
        addr       = $urandom_range(ACC_DEPTH - 1, 0);
        other      = (addr + 1) % ACC_DEPTH;
        first_half = $urandom_range(1, 0);
        for (int k = 0; k < 8 * phase.distance; k++) begin
          bit          link;
          int unsigned half;
          link = (k % phase.distance) == 0;
          half = phase.across ? (first_half ^ ((k / phase.distance) % 2)) : first_half;
          for (int p = 0; p < NUM_PE; p++) begin
            if (link && ($urandom_range(99, 0) < phase.op_percent)) begin
              stage_update(p, lane_op(word_op(half, addr, phase.value[0])), random_weights());
            end else if (!link && !phase.bubbles && (ACC_DEPTH > 1)) begin
              stage_update(p, lane_op(word_op(half, other, phase.value[0])), random_weights());
            end
          end
          step();
        end
      end

      // Depthwise streams along an output row. Each PE takes events of one channel at columns
      // 0, 1, 2 and on, so a sum is updated again one and two events later. The gap puts one
      // bubble between events (1), an event of a second channel on another lane (2), or random
      // bubbles (3).
      PH_DW: begin
        int unsigned lane[NUM_PE];
        int unsigned other[NUM_PE];
        int unsigned half;
        int unsigned columns;
        half    = $urandom_range(1, 0);
        columns = 3 * ((ACC_DEPTH < 4) ? ACC_DEPTH : 4) - 2;
        for (int p = 0; p < NUM_PE; p++) begin
          lane[p]  = $urandom_range(LANES - 1, 0);
          other[p] = (lane[p] + 1 + $urandom_range(LANES - 2, 0)) % LANES;
        end
        for (int k = 0; k < columns; k++) begin
          for (int p = 0; p < NUM_PE; p++) begin
            stage_update(p, dw_op(half, lane[p], k), random_weights());
          end
          step();
          if (phase.distance == 1) begin
            step();
          end else if (phase.distance == 2) begin
            for (int p = 0; p < NUM_PE; p++) begin
              stage_update(p, dw_op(half, other[p], k), random_weights());
            end
            step();
          end else if ((phase.distance == 3) && ($urandom_range(1, 0) == 0)) begin
            repeat ($urandom_range(2, 1)) step();
          end
        end
      end

      // FC entry streams. Every PE works through items of its own length, one operation per entry
      // word, and an item without entry words is one operation that only retires. PEs 0 and 3
      // take long lists, the others short or empty ones. Open items are finished at the end.
      PH_FC: begin
        int unsigned left     [NUM_PE];
        int unsigned item_half[NUM_PE];
        bit          empty    [NUM_PE];
        bit          open;
        for (int p = 0; p < NUM_PE; p++) begin
          left[p] = 0;
        end
        for (int c = 0; open || (c < phase.cycles); c++) begin
          open = 1'b0;
          for (int p = 0; p < NUM_PE; p++) begin
            if (((c < phase.cycles) && ($urandom_range(
                    99, 0
                ) < phase.op_percent)) || ((c >= phase.cycles) && (left[p] != 0))) begin
              bit first;
              first = (left[p] == 0);
              if (first) begin
                int unsigned words;
                words = (p % 4 == 0) ? $urandom_range(24, 6) :
                    (($urandom_range(2, 0) == 0) ? 0 : $urandom_range(2, 1));
                empty[p] = (words == 0);
                left[p] = empty[p] ? 1 : words;
                item_half[p] = (phase.half_mode == 2) ? $urandom_range(1, 0) : phase.half_mode;
              end
              stage_update(p, fc_op(item_half[p], phase.addr_span, left[p] == 1, empty[p] ? 0 : 40),
                           random_weights(), first, item_half[p]);
              left[p]--;
            end
            open = open || (left[p] != 0);
            if ((phase.read_half >= 0) && (c < phase.cycles)) begin
              stage_read(p, phase.read_half, $urandom_range(ACC_BANKS - 1, 0), $urandom_range(
                         ACC_DEPTH - 1, 0));
            end
          end
          step();
        end
      end

      PH_DRAIN: begin
        int unsigned wait_cycles;
        wait_cycles = 0;
        while (!idle()) begin
          if (wait_cycles == DRAIN_LIMIT) begin
            fail("items or reads still in flight after the drain limit");
            drop_in_flight();
            break;
          end
          step();
          wait_cycles++;
        end
      end

      // Reads every word of the halves in every PE, one read per PE and cycle.
      PH_SWEEP: begin
        for (int h = 0; h < 2; h++) begin
          if (phase.value[h]) begin
            for (int b = 0; b < ACC_BANKS; b++) begin
              for (int a = 0; a < ACC_DEPTH; a++) begin
                for (int p = 0; p < NUM_PE; p++) begin
                  stage_read(p, h, b, a);
                end
                step();
              end
            end
          end
        end
        for (int c = 0; c < RD_LATENCY; c++) begin
          step();
        end
      end

      // Clearing reads of every word of one half, as fire sweeps a tile under carry tiling, nine
      // words at a time. Between the runs of reads every PE adds to words already read, as the
      // next tile's updates do below the fired rows, and the reads go on once those have retired.
      // Up to three such words per operation, in distinct banks.
      PH_ROW_SWEEP: begin
        int unsigned half;
        int unsigned words;
        half  = phase.value;
        words = ACC_BANKS * ACC_DEPTH;
        for (int first = 0; first < words; first += ACC_BANKS) begin
          int unsigned read_words;
          for (int i = first; (i < first + ACC_BANKS) && (i < words); i++) begin
            for (int p = 0; p < NUM_PE; p++) begin
              stage_read(p, half, i % ACC_BANKS, i / ACC_BANKS, 1'b1);
            end
            step();
          end
          read_words = (first + ACC_BANKS < words) ? first + ACC_BANKS : words;
          repeat (RD_LATENCY) step();
          for (int c = 0; c < $urandom_range(6, 0); c++) begin
            for (int p = 0; p < NUM_PE; p++) begin
              if ($urandom_range(99, 0) < phase.op_percent) begin
                cmb_pe_op_t op;
                op = random_op(1, half, 0);
                for (int m = 0; m < MULTS; m++) begin
                  op.tgt[m].valid = 1'b0;
                end
                for (int k = 0; k < 3; k++) begin
                  int unsigned word;
                  word = $urandom_range(read_words - 1, 0);
                  for (int m = 0; m < MULTS; m++) begin
                    if (int'(op.tgt[m].bank) == word % ACC_BANKS) begin
                      op.tgt[m].valid = 1'b1;
                      op.tgt[m].addr  = ACC_AW'(word / ACC_BANKS);
                    end
                  end
                end
                stage_update(p, lane_op(op), random_weights());
              end
            end
            step();
          end
          while (!idle()) begin
            step();
          end
        end
      end

      PH_RELEASE: begin
        for (int h = 0; h < 2; h++) begin
          if (phase.value[h]) begin
            stage_release_half(h);
          end
        end
        step();
      end

      default: begin
        fail("unknown phase");
      end
    endcase
  endtask

  // TESTS
  function automatic void build_program();
    add(PH_RESET);
    add(PH_SWEEP, 3);

    // same-sum updates at distances 1 to 4 and beyond
    add(PH_BEGIN);
    for (int d = 1; d <= 5; d++) begin
      for (int bubbles = 0; bubbles < 2; bubbles++) begin
        for (int across = 0; across < 2; across++) begin
          add_chain(d, 1'(bubbles), 1'(across), 100);
          add_check_and_release();
        end
      end
    end
    add_test("distance");

    // the same, with PW targets: multiplier m on bank m, every lane at one word
    add(PH_BEGIN);
    for (int d = 1; d <= 4; d++) begin
      for (int bubbles = 0; bubbles < 2; bubbles++) begin
        add_chain(d, 1'(bubbles), 1'b0, 100, 1'b1);
        add_check_and_release();
      end
    end
    add_test("pw_distance");

    // depthwise windows of one channel at neighbouring columns, with bubbles and a second channel
    add(PH_BEGIN);
    for (int round = 0; round < 3; round++) begin
      for (int gap = 0; gap < 4; gap++) begin
        add(PH_DW, 0, 0, ACC_DEPTH, 2, 100, 0, -1, END_NONE, gap);
        add_check_and_release();
      end
    end
    add_test("dw_windows");

    // FC entry words with a word per lane, items of very different lengths per PE, empty items,
    // and fire reading the other half meanwhile
    add(PH_BEGIN);
    for (int round = 0; round < 6; round++) begin
      add_fc(150, ((round % 2 == 0) && (ACC_DEPTH > 2)) ? 2 : ACC_DEPTH, 2, 50 + 10 * round);
      add_check_and_release();
    end
    for (int half = 0; half < 2; half++) begin
      add_traffic(60, ACC_DEPTH, half, 80, 0);
      add(PH_DRAIN);
      add_fc(200, ACC_DEPTH, 1 - half, 90, half);
      add_check_and_release();
    end
    add_test("fc_lanes");

    // the same sum with links missing at random, as in a depthwise stream
    add(PH_BEGIN);
    for (int round = 0; round < 20; round++) begin
      add_chain(1, 1'b1, 1'b0, 60);
      add_chain(2, 1'b1, 1'b1, 60);
      add_check_and_release();
    end
    add_test("mixed_distance");

    for (int span = 0; span < 2; span++) begin
      add(PH_BEGIN);
      for (int round = 0; round < 10; round++) begin
        add_traffic(200, ((span == 0) && (ACC_DEPTH > 2)) ? 2 : ACC_DEPTH, 2, 70, 5);
        add(PH_DRAIN);
        add(PH_SWEEP, 3);
        add(PH_RELEASE, $urandom_range(3, 0));
      end
      add(PH_RELEASE, 3);
      add_test((span == 0) ? "random_narrow" : "random_wide");
    end

    // a released half reads as zero and takes updates from the next cycle on
    add(PH_BEGIN);
    for (int half = 0; half < 2; half++) begin
      add_traffic(100, ACC_DEPTH, 2, 80, 0);
      add(PH_DRAIN);
      add(PH_RELEASE, 1 << half);
      add(PH_SWEEP, 3);
      add(PH_RELEASE, 1 << half);
      add_traffic(50, ACC_DEPTH, half, 80, 0);
      add(PH_DRAIN);
      add(PH_SWEEP, 3);
    end
    add(PH_RELEASE, 3);
    add(PH_SWEEP, 3);
    add_test("release");

    // fire reads one half while the other accumulates
    add(PH_BEGIN);
    for (int half = 0; half < 2; half++) begin
      add_traffic(100, ACC_DEPTH, half, 80, 0);
      add(PH_DRAIN);
      add_traffic(300, ACC_DEPTH, 1 - half, 80, 5, half);
      add(PH_DRAIN);
      add(PH_SWEEP, 3);
      add(PH_RELEASE, 1 << half);
    end
    add(PH_RELEASE, 3);
    add_test("overlap");

    // a half swept with clearing reads takes the next tile's updates behind the sweep, and holds
    // only those afterwards, with no release
    add(PH_BEGIN);
    for (int half = 0; half < 2; half++) begin
      add_traffic(100, ACC_DEPTH, 2, 80, 0);
      add(PH_DRAIN);
      add(PH_ROW_SWEEP, half, 0, ACC_DEPTH, half, 60);
      add(PH_DRAIN);
      add(PH_SWEEP, 3);
    end
    add(PH_RELEASE, 3);
    add_test("row_release");

    // tokens right behind operations, back to back and between bubbles
    add(PH_BEGIN);
    for (int round = 0; round < 50; round++) begin
      add_traffic(1, ACC_DEPTH, 2, 100, 0);
      add_traffic(1, ACC_DEPTH, 2, 0, 100);
      add_traffic($urandom_range(3, 0), ACC_DEPTH, 2, 30, 50);
    end
    add_check_and_release();
    add_test("tokens");

    // flush and reset while half 0 is read and half 1 updated
    add(PH_BEGIN);
    for (int round = 0; round < 4; round++) begin
      add_traffic(60, ACC_DEPTH, 0, 80, 5);
      add(PH_DRAIN);
      add_traffic(40 + round, ACC_DEPTH, 1, 80, 5, 0, (round % 2 == 0) ? END_FLUSH : END_NONE);
      if (round % 2 != 0) begin
        add(PH_RESET);
      end
      add(PH_SWEEP, 3);
      add_traffic(60, ACC_DEPTH, 2, 80, 5);
      add_check_and_release();
    end
    add_test("flush_and_reset");
  endfunction

  initial begin
    errors          = 0;
    reads_checked   = 0;
    items_checked   = 0;
    cycle           = 0;
    tests_passed    = 0;
    tests_failed    = 0;
    errors_at_begin = 0;
    rst_n           = 1'b0;
    flush           = 1'b0;
    clear_stage();
    clear_model();
    stage_rd_expect = '{default: '0};
    drive_rd_expect = '{default: '0};

    build_program();
    foreach (phases[i]) begin
      run_phase(phases[i]);
    end

    if ((reads_checked == 0) || (items_checked == 0)) begin
      fail("no read or retire was checked");
    end
    $display(
        "cmb_acc_tb NUM_PE=%0d ACC_DEPTH=%0d: %0d reads and %0d retire or token pulses checked",
        NUM_PE, ACC_DEPTH, reads_checked, items_checked);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (errors != 0) begin
      $fatal(1, "cmb_acc_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
