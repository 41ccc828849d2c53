// Unit testbench of the weight stager with a weight bank model that grants at random.
module cmb_wstage_tb #(
  parameter int NUM_PE = 16
);

  import cmb_pkg::*;

  localparam int HALF_CYCLE = 5;
  localparam int DRAIN_LIMIT = 200;

  typedef logic [LANES-1:0][MULTS-1:0][7:0] weights_t;

  typedef struct {
    bit           token;
    bit           token_half;
    cmb_lane_op_t op;
    weights_t     weight;
  } expect_t;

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
  cmb_desc_t desc;
  logic [8:0] stat_macs;

  cmb_wstage #(
    .NUM_PE(NUM_PE)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .desc     (desc),
    .issue    (issue),
    .wrd      (wrd),
    .pe       (pe),
    .stat_macs(stat_macs)
  );

  // WEIGHT BANK MODEL
  // A grant in the request cycle, the word two cycles later, as the scratchpad arbiter gives them.
  logic        [WGT_WORD_W-1:0]             bank_word     [NUM_PE][2][WGT_DEPTH];
  logic        [    NUM_PE-1:0]             grant_open;
  int unsigned                              grant_percent;
  logic        [    NUM_PE-1:0]             read_pending;
  logic        [    NUM_PE-1:0]             read_sub;
  logic        [    NUM_PE-1:0][WGT_AW-1:0] read_addr;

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

  // SCOREBOARD
  expect_t                  expected          [NUM_PE][$];
  logic        [NUM_PE-1:0] issue_taken;
  int unsigned              errors;
  int unsigned              outputs_checked;
  int unsigned              outputs_in_window;
  bit                       count_outputs;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // INT8: byte 9 l + m. INT4: nibble 36 (c mod 2) + 9 l + m, sign-extended.
  function automatic weights_t unpack(logic [WGT_WORD_W-1:0] word, bit int4, bit parity);
    weights_t weight;
    for (int l = 0; l < LANES; l++) begin
      for (int m = 0; m < MULTS; m++) begin
        if (int4) begin
          int n;
          n            = 36 * int'(parity) + 9 * l + m;
          weight[l][m] = {{4{word[4*n+3]}}, word[4*n+:4]};
        end else begin
          weight[l][m] = word[8*(9*l+m)+:8];
        end
      end
    end
    return weight;
  endfunction

  // Targets shared by the lanes become one address per lane, enabled on the item's lanes.
  function automatic cmb_lane_op_t expected_op(cmb_pe_op_t op);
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

  initial
    forever begin
      @(posedge clk);
      issue_taken = issue.valid & issue.ready;
      if (rst_n && (stat_macs !== '0)) begin
        fail("FC entry count outside FC mode");
      end
      if (rst_n) begin
        for (int p = 0; p < NUM_PE; p++) begin
          if (issue_taken[p]) begin
            expect_t item;
            item.token = issue.item[p].token;
            item.token_half = issue.item[p].token_half;
            item.op = expected_op(issue.item[p].op);
            item.weight = unpack(
                bank_word[p][issue.item[p].sub][issue.item[p].waddr],
                desc.ctrl.int4,
                issue.item[p].nibble
            );
            expected[p].push_back(item);
          end
          if (pe.valid[p] || pe.token[p]) begin
            if (count_outputs) begin
              outputs_in_window++;
            end
            if (expected[p].size() == 0) begin
              fail($sformatf("PE %0d: output with nothing issued", p));
            end else begin
              expect_t item;
              item = expected[p].pop_front();
              outputs_checked++;
              if (item.token) begin
                if (!pe.token[p] || pe.valid[p] || (pe.token_half[p] != item.token_half)) begin
                  fail($sformatf("PE %0d: expected token of half %0d", p, item.token_half));
                end
              end else if (!pe.valid[p] || pe.token[p] || (pe.op[p] !== item.op) ||
                         (pe.weight[p] !== item.weight)) begin
                fail($sformatf("PE %0d: operation or weights differ from the issued item", p));
              end
            end
          end
        end
      end
      if (!rst_n || flush) begin
        for (int p = 0; p < NUM_PE; p++) begin
          expected[p].delete();
        end
      end
    end

  // The queue's ready must not follow valid: flip valid in mid-cycle and look again.
  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        logic [NUM_PE-1:0] ready_before;
        ready_before = issue.ready;
        issue.valid  = ~issue.valid;
        #1;
        if (issue.ready != ready_before) begin
          fail("issue ready changed with issue valid");
        end
        issue.valid = ~issue.valid;
      end
    end

  // STIMULUS
  function automatic cmb_issue_t random_item(int unsigned token_percent);
    cmb_issue_t item;
    item       = '0;
    item.token = ($urandom_range(99, 0) < token_percent);
    if (item.token) begin
      item.token_half = 1'($urandom);
    end else begin
      item.sub        = 1'($urandom);
      item.waddr      = WGT_AW'($urandom);
      item.nibble     = 1'($urandom);
      item.op.lane_en = 4'($urandom);
      item.op.value   = 8'($urandom);
      for (int m = 0; m < MULTS; m++) begin
        item.op.tgt[m] = $bits(cmb_tgt_t)'($urandom);
      end
    end
    return item;
  endfunction

  // Drives items at random for the given cycles. An item stays offered until it is taken.
  task automatic traffic(int unsigned cycles, int unsigned valid_percent,
                         int unsigned token_percent);
    for (int c = 0; c < cycles; c++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!issue.valid[p] || issue_taken[p]) begin
          issue.valid[p] = ($urandom_range(99, 0) < valid_percent);
          issue.item[p]  = random_item(token_percent);
        end
      end
      @(posedge clk);
      #1;
    end
    issue.valid = '0;
  endtask

  function automatic bit idle();
    for (int p = 0; p < NUM_PE; p++) begin
      if (expected[p].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (!idle()) begin
      if (wait_cycles == DRAIN_LIMIT) begin
        fail("items still in the stager after the drain limit");
        break;
      end
      @(posedge clk);
      #1;
      wait_cycles++;
    end
  endtask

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

  task automatic test_random_grants();
    int unsigned errors_before;
    errors_before = errors;
    for (int round = 0; round < 4; round++) begin
      grant_percent = 20 + 20 * round;
      traffic(500, 70, 15);
      drain();
    end
    finish_test("random_grants", errors_before);
  endtask

  // With every request granted, each PE takes and delivers one item per cycle.
  task automatic test_throughput();
    int unsigned errors_before;
    int unsigned window;
    errors_before = errors;
    grant_percent = 100;
    window        = 200;
    issue.valid   = '1;
    for (int p = 0; p < NUM_PE; p++) begin
      issue.item[p] = random_item(10);
    end
    repeat (10) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < NUM_PE; p++) begin
        issue.item[p] = random_item(10);
      end
    end
    outputs_in_window = 0;
    count_outputs     = 1'b1;
    repeat (window) begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!issue.ready[p]) begin
          fail($sformatf("PE %0d: queue full with every read granted", p));
        end
      end
      @(posedge clk);
      #1;
      for (int p = 0; p < NUM_PE; p++) begin
        issue.item[p] = random_item(10);
      end
    end
    count_outputs = 1'b0;
    issue.valid   = '0;
    if (outputs_in_window != window * NUM_PE) begin
      fail($sformatf("%0d outputs in %0d cycles on %0d PEs", outputs_in_window, window, NUM_PE));
    end
    drain();
    finish_test("throughput", errors_before);
  endtask

  task automatic test_flush();
    int unsigned errors_before;
    errors_before = errors;
    grant_percent = 60;
    for (int round = 0; round < 4; round++) begin
      traffic(50 + 7 * round, 80, 20);
      flush = 1'b1;
      @(posedge clk);
      #1;
      flush = 1'b0;
      traffic(1 + round, 80, 20);
      drain();
      traffic(50, 80, 20);
      drain();
    end
    finish_test("flush", errors_before);
  endtask

  // Both nibble halves of random words, whose nibbles take every value from -8 to 7.
  task automatic test_int4();
    int unsigned errors_before;
    errors_before  = errors;
    desc.ctrl.int4 = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    for (int round = 0; round < 3; round++) begin
      grant_percent = 40 + 30 * round;
      traffic(400, 80, 10);
      drain();
    end
    desc.ctrl.int4 = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    finish_test("int4", errors_before);
  endtask

  initial begin
    errors            = 0;
    outputs_checked   = 0;
    outputs_in_window = 0;
    count_outputs     = 1'b0;
    tests_passed      = 0;
    tests_failed      = 0;
    grant_percent     = 50;
    desc              = '0;
    issue.valid       = '0;
    issue.item        = '0;
    flush             = 1'b0;
    for (int p = 0; p < NUM_PE; p++) begin
      for (int s = 0; s < 2; s++) begin
        for (int a = 0; a < WGT_DEPTH; a++) begin
          for (int w = 0; w < WGT_WORD_W / 32; w++) begin
            bank_word[p][s][a][32*w+:32] = $urandom;
          end
        end
      end
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_random_grants();
    test_throughput();
    test_flush();
    test_int4();

    if (outputs_checked == 0) begin
      fail("no output was checked");
    end
    $display("cmb_wstage_tb NUM_PE=%0d: %0d outputs checked", NUM_PE, outputs_checked);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (errors != 0) begin
      $fatal(1, "cmb_wstage_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
