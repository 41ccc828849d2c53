module tb_spad #(
    parameter int NUM_PE = cmb_pkg::NUM_PE,
    parameter int CYCLES = 24000
);
  import cmb_pkg::*;

  // PORTS UNDER TEST
  localparam int EVT_PORTS = 11;
  localparam logic [EVT_PORTS-1:0] READERS = 11'b10011001010;  // dma_rd, disp_rd, merge_rd0, merge_rd1, dma_rd1

  // Wait limits of the round-robin arbitration, in cycles with valid high and ready low. Banks 0
  // to 15 also serve the per-PE read and write ports.
  localparam int PE_BANKS = (NUM_PE < 16) ? NUM_PE : 16;
  localparam int EVT_MAX_WAIT = EVT_PORTS + 1;
  localparam int WGT_READ_MAX_WAIT = 4;
  localparam int WGT_DMA_MAX_WAIT = 1;

  // Read return slots: the event ports, the stager's and fire's reader of each PE, then the
  // per-PE event bank readers
  localparam int WGT_SLOT = EVT_PORTS;
  localparam int PE_SLOT = EVT_PORTS + 2 * NUM_PE;
  localparam int SLOTS = EVT_PORTS + 3 * NUM_PE;
  localparam int SLOT_W = $clog2(SLOTS);

  localparam int RESET_CYCLES = 4;
  localparam int MIN_DATA_CHECKS = CYCLES;

  typedef struct {
    int                    due;
    bit                    known;
    logic [WGT_WORD_W-1:0] data;
    int                    key;
  } expect_t;

  typedef struct {
    int pct;        // chance of a new request per idle cycle
    int banks;      // event banks in use, from bank_base
    int bank_base;
    int words;      // addresses in use, from 0
  } phase_t;

  string port_name[EVT_PORTS] = '{
      "dma_wr",
      "dma_rd",
      "ingest_wr",
      "disp_rd",
      "fire_wr0",
      "fire_wr1",
      "merge_rd0",
      "merge_rd1",
      "merge_wr",
      "ingest_wr_odd",
      "dma_rd1"
  };

  logic clk;
  logic rst_n;

  // INTERFACES AND DUT
  cmb_ebank_if ev_if[EVT_PORTS] ();
  cmb_wbank_if #(.NUM_PE(NUM_PE)) wgt_if ();
  cmb_wrd_if #(.NUM_PE(NUM_PE)) stage_if ();
  cmb_wrd_if #(.NUM_PE(NUM_PE)) fire_if ();
  cmb_pebank_if #(.NUM_PE(NUM_PE)) pe_if ();

  cmb_spad #(
      .NUM_PE(NUM_PE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .dma_wr       (ev_if[0]),
      .dma_rd       (ev_if[1]),
      .ingest_wr    (ev_if[2]),
      .disp_rd      (ev_if[3]),
      .fire_wr0     (ev_if[4]),
      .fire_wr1     (ev_if[5]),
      .merge_rd0    (ev_if[6]),
      .merge_rd1    (ev_if[7]),
      .merge_wr     (ev_if[8]),
      .ingest_wr_odd(ev_if[9]),
      .dma_rd1      (ev_if[10]),
      .pe_bank      (pe_if),
      .dma_wgt      (wgt_if),
      .stage_rd     (stage_if),
      .fire_rd      (fire_if)
  );

  // DRIVEN AND OBSERVED SIGNALS
  logic [EVT_PORTS-1:0]                 ev_valid;
  logic [EVT_PORTS-1:0][EVT_BANK_W-1:0] ev_bank;
  logic [EVT_PORTS-1:0][    EVT_AW-1:0] ev_addr;
  logic [EVT_PORTS-1:0][EVT_WORD_W-1:0] ev_wdata;
  logic [EVT_PORTS-1:0]                 ev_ready;
  logic [EVT_PORTS-1:0]                 ev_rvalid;
  logic [EVT_PORTS-1:0][EVT_WORD_W-1:0] ev_rdata;

  for (genvar r = 0; r < EVT_PORTS; r++) begin : g_ev
    assign ev_if[r].valid = ev_valid[r];
    assign ev_if[r].write = !READERS[r];
    assign ev_if[r].bank  = ev_bank[r];
    assign ev_if[r].addr  = ev_addr[r];
    assign ev_if[r].wdata = ev_wdata[r];
    assign ev_ready[r]    = ev_if[r].ready;
    assign ev_rvalid[r]   = ev_if[r].rvalid;
    assign ev_rdata[r]    = ev_if[r].rdata;
  end

  logic                  dma_valid;
  logic [    NUM_PE-1:0] dma_mask;
  logic                  dma_sub;
  logic [    WGT_AW-1:0] dma_addr;
  logic [WGT_WORD_W-1:0] dma_wdata;

  assign wgt_if.valid   = dma_valid;
  assign wgt_if.pe_mask = dma_mask;
  assign wgt_if.sub     = dma_sub;
  assign wgt_if.addr    = dma_addr;
  assign wgt_if.wdata   = dma_wdata;

  // Weight readers: index 0 is the stager, 1 is fire
  logic [1:0][NUM_PE-1:0]                 rd_valid;
  logic [1:0][NUM_PE-1:0]                 rd_sub;
  logic [1:0][NUM_PE-1:0][    WGT_AW-1:0] rd_addr;
  logic [1:0][NUM_PE-1:0]                 rd_ready;
  logic [1:0][NUM_PE-1:0]                 rd_rvalid;
  logic [1:0][NUM_PE-1:0][WGT_WORD_W-1:0] rd_rdata;

  assign stage_if.valid = rd_valid[0];
  assign stage_if.sub   = rd_sub[0];
  assign stage_if.addr  = rd_addr[0];
  assign fire_if.valid  = rd_valid[1];
  assign fire_if.sub    = rd_sub[1];
  assign fire_if.addr   = rd_addr[1];
  assign rd_ready[0]    = stage_if.ready;
  assign rd_rvalid[0]   = stage_if.rvalid;
  assign rd_rdata[0]    = stage_if.rdata;
  assign rd_ready[1]    = fire_if.ready;
  assign rd_rvalid[1]   = fire_if.rvalid;
  assign rd_rdata[1]    = fire_if.rdata;

  // Per-PE event bank ports
  logic [NUM_PE-1:0]                 pe_rd_valid;
  logic [NUM_PE-1:0][    EVT_AW-1:0] pe_rd_addr;
  logic [NUM_PE-1:0]                 pe_wr_valid;
  logic [NUM_PE-1:0][    EVT_AW-1:0] pe_wr_addr;
  logic [NUM_PE-1:0][EVT_WORD_W-1:0] pe_wr_data;

  assign pe_if.rd_valid = pe_rd_valid;
  assign pe_if.rd_addr  = pe_rd_addr;
  assign pe_if.wr_valid = pe_wr_valid;
  assign pe_if.wr_addr  = pe_wr_addr;
  assign pe_if.wr_data  = pe_wr_data;

  // REFERENCE MODEL
  logic [EVT_WORD_W-1:0] evt_mem[int];  // key bank * depth + address
  logic [WGT_WORD_W-1:0] wgt_mem[int];  // key (pe * 2 + sub) * depth + address

  expect_t pending[SLOTS][$];

  // COUNTS
  int cycle;
  int errors;
  int data_checks;
  int unknown_reads;
  int accepted_evt;
  int accepted_wgt;
  int resets_done;

  int port_taken[EVT_PORTS];
  int pe_rd_taken[NUM_PE];
  int pe_wr_taken[NUM_PE];
  int pe_rd_wait[NUM_PE];
  int pe_wr_wait[NUM_PE];
  int multi_writes;  // cycles with writes granted in several per-PE banks
  int pe_conflicts;  // cycles where a per-PE port waited on another requester of its bank
  int reader_taken[2][NUM_PE];

  int ev_wait[EVT_PORTS];
  int rd_wait[2][NUM_PE];
  int dma_wait;
  int longest_ev_wait;
  int longest_dma_wait;
  int longest_rd_wait;

  // TEST STATE
  phase_t phase;
  int phase_index;
  bit directed_check;
  bit directed_dma;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // HELPERS
  function automatic logic [WGT_WORD_W-1:0] random_word();
    logic [WGT_WORD_W-1:0] word;
    for (int i = 0; i < WGT_WORD_W / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic int pick(int limit);
    return int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic int evt_key(int bank, int addr);
    return bank * EVT_DEPTH + addr;
  endfunction

  function automatic int wgt_key(int pe, int sub, int addr);
    return (pe * 2 + sub) * WGT_DEPTH + addr;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_return(logic [SLOT_W-1:0] slot, logic rvalid, logic [WGT_WORD_W-1:0] rdata,
                              string who);
    expect_t head;
    if (rvalid) begin
      if (pending[slot].size() == 0) begin
        fail($sformatf("%s: rvalid with no read outstanding", who));
      end else begin
        head = pending[slot].pop_front();
        if (head.due != cycle) begin
          fail($sformatf(
               "%s: rvalid in cycle %0d for the read due in cycle %0d", who, cycle, head.due));
        end else if (!head.known) begin
          unknown_reads++;
        end else if (rdata !== head.data) begin
          fail($sformatf("%s: word %0d read %h, expected %h", who, head.key, rdata, head.data));
        end else begin
          data_checks++;
        end
      end
    end else if ((pending[slot].size() != 0) && (pending[slot][0].due <= cycle)) begin
      head = pending[slot].pop_front();
      fail($sformatf("%s: no rvalid for the read due in cycle %0d", who, head.due));
    end
  endtask

  // TRAFFIC PHASES
  // Phases move from spread traffic to one or two hot banks with few words (conflicts and
  // write-then-read of one word) and back, with dense and sparse valid patterns.
  function automatic phase_t phase_of(int index);
    phase_t next;
    case (index)
      0: next = '{pct: 60, banks: EVT_BANKS, bank_base: 0, words: 16};
      1: next = '{pct: 95, banks: 2, bank_base: pick(EVT_BANKS - 1), words: 4};
      2: next = '{pct: 20, banks: 4, bank_base: pick(EVT_BANKS - 3), words: 8};
      3: next = '{pct: 100, banks: EVT_BANKS, bank_base: 0, words: EVT_DEPTH};
      4: next = '{pct: 100, banks: 1, bank_base: pick(EVT_BANKS), words: 2};
      5: next = '{pct: 40, banks: 8, bank_base: pick(EVT_BANKS - 7), words: 32};
      6: next = '{pct: 80, banks: 3, bank_base: pick(EVT_BANKS - 2), words: 8};
      default: next = '{pct: 5, banks: EVT_BANKS, bank_base: 0, words: 16};
    endcase
    return next;
  endfunction

  // Reset windows in mid-traffic, and the first cycle after each one carries a directed access
  function automatic bit in_reset(int at);
    return (at < RESET_CYCLES)
        || ((at >= CYCLES / 3) && (at < CYCLES / 3 + RESET_CYCLES))
        || ((at >= (2 * CYCLES) / 3) && (at < (2 * CYCLES) / 3 + 1));
  endfunction

  // NEW REQUESTS
  task automatic new_event_request(int r);
    ev_valid[r] <= (pick(100) < phase.pct);
    ev_bank[r]  <= EVT_BANK_W'(phase.bank_base + pick(phase.banks));
    ev_addr[r]  <= EVT_AW'(pick(phase.words));
    ev_wdata[r] <= EVT_WORD_W'(random_word());
  endtask

  task automatic new_dma_request();
    logic [NUM_PE-1:0] mask;
    int shape;
    shape = pick(4);
    case (shape)
      0: mask = '1;
      1: mask = NUM_PE'(1) << pick(NUM_PE);
      default: mask = NUM_PE'($urandom());
    endcase
    if (mask == '0) begin
      mask[pick(NUM_PE)] = 1'b1;
    end
    dma_valid <= (pick(100) < phase.pct / 2);
    dma_mask  <= mask;
    dma_sub   <= 1'(pick(2));
    dma_addr  <= WGT_AW'(pick(phase.words));
    dma_wdata <= random_word();
  endtask

  // Per-PE requests reach only their own bank, and only banks below 16 exist for them.
  task automatic new_pe_read(int p);
    pe_rd_valid[p] <= (p < PE_BANKS) && (pick(100) < phase.pct);
    pe_rd_addr[p]  <= EVT_AW'(pick(phase.words));
  endtask

  task automatic new_pe_write(int p);
    pe_wr_valid[p] <= (p < PE_BANKS) && (pick(100) < phase.pct / 2);
    pe_wr_addr[p]  <= EVT_AW'(pick(phase.words));
    pe_wr_data[p]  <= EVT_WORD_W'(random_word());
  endtask

  task automatic new_weight_read(int k, int p);
    rd_valid[k][p] <= (pick(100) < phase.pct);
    rd_sub[k][p]   <= 1'(pick(2));
    rd_addr[k][p]  <= WGT_AW'(pick(phase.words));
  endtask

  // Directed access for the first cycle after a reset: every port to its own bank, reads of
  // words already written where the model has some.
  task automatic directed_requests(bit with_dma);
    int addrs[$];
    for (int r = 0; r < EVT_PORTS; r++) begin
      addrs.delete();
      for (int a = 0; a < EVT_DEPTH; a++) begin
        if (evt_mem.exists(evt_key(r, a))) begin
          addrs.push_back(a);
        end
      end
      ev_valid[r] <= 1'b1;
      ev_bank[r]  <= EVT_BANK_W'(r);
      ev_addr[r]  <= EVT_AW'((addrs.size() != 0) ? addrs[pick(addrs.size())] : pick(EVT_DEPTH));
      ev_wdata[r] <= EVT_WORD_W'(random_word());
    end
    dma_valid <= with_dma;
    dma_mask  <= '1;
    dma_sub   <= 1'(pick(2));
    dma_addr  <= WGT_AW'(pick(WGT_DEPTH));
    dma_wdata <= random_word();
    // Per-PE ports get banks that no event port uses in this cycle.
    for (int p = 0; p < NUM_PE; p++) begin
      pe_rd_valid[p] <= (p >= EVT_PORTS) && (p < PE_BANKS) && !with_dma;
      pe_rd_addr[p]  <= EVT_AW'(pick(EVT_DEPTH));
      pe_wr_valid[p] <= (p >= EVT_PORTS) && (p < PE_BANKS) && with_dma;
      pe_wr_addr[p]  <= EVT_AW'(pick(EVT_DEPTH));
      pe_wr_data[p]  <= EVT_WORD_W'(random_word());
    end
    for (int p = 0; p < NUM_PE; p++) begin
      rd_valid[0][p] <= !with_dma;
      rd_valid[1][p] <= !with_dma;
      rd_sub[0][p]   <= 1'b0;
      rd_sub[1][p]   <= 1'b1;
      rd_addr[0][p]  <= WGT_AW'(pick(phase.words));
      rd_addr[1][p]  <= WGT_AW'(pick(phase.words));
    end
  endtask

  // MONITOR AND DRIVER
  // Everything is sampled at the rising edge as the DUT sees it, and the next requests are
  // driven with nonblocking assignments.
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    ev_valid = '0;
    ev_bank = '0;
    ev_addr = '0;
    ev_wdata = '0;
    dma_valid = 1'b0;
    dma_mask = '0;
    dma_sub = 1'b0;
    dma_addr = '0;
    dma_wdata = '0;
    rd_valid = '0;
    rd_sub = '0;
    rd_addr = '0;
    pe_rd_valid = '0;
    pe_rd_addr = '0;
    pe_wr_valid = '0;
    pe_wr_addr = '0;
    pe_wr_data = '0;
    phase_index = 0;
    phase = phase_of(0);
    forever begin
      @(posedge clk);
      monitor_and_drive();
    end
  end

  task automatic monitor_and_drive();
    bit [EVT_BANKS-1:0] ev_bank_used;
    bit [NUM_PE-1:0][1:0] wgt_bank_used;
    logic [EVT_PORTS-1:0] ev_taken;
    logic dma_taken;
    logic [1:0][NUM_PE-1:0] rd_taken;
    logic [NUM_PE-1:0] pe_rd_grant;
    logic [NUM_PE-1:0] pe_wr_grant;
    logic [WGT_WORD_W-1:0] word;
    bit known;
    int key;

    ev_taken = ev_valid & ev_ready;
    dma_taken = dma_valid && wgt_if.ready;
    rd_taken = rd_valid & rd_ready;
    pe_rd_grant = pe_if.rd_ready;
    pe_wr_grant = pe_if.wr_ready;

    if (!rst_n) begin
      // No transfer in reset, and reads still in flight are lost
      if ((ev_ready != '0) || wgt_if.ready || (rd_ready != '0) || (pe_rd_grant != '0)
          || (pe_wr_grant != '0)) begin
        fail("ready asserted in reset");
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        pending[slot].delete();
      end
      ev_wait = '{default: 0};
      rd_wait = '{default: '{default: 0}};
      dma_wait = 0;
      pe_rd_wait = '{default: 0};
      pe_wr_wait = '{default: 0};
    end else begin

      // Directed access right after reset must be taken in its first cycle
      if (directed_check) begin
        if (ev_taken != '1) begin
          fail($sformatf("first cycle after reset: event ports taken %b", ev_taken));
        end
        if (directed_dma && !dma_taken) begin
          fail("first cycle after reset: multicast write not taken");
        end
        if (!directed_dma && (rd_taken != '1)) begin
          fail($sformatf("first cycle after reset: weight reads taken %b", rd_taken));
        end
        if ((pe_rd_grant != pe_rd_valid) || (pe_wr_grant != pe_wr_valid)) begin
          fail($sformatf(
               "first cycle after reset: per-PE reads %b of %b, writes %b of %b",
               pe_rd_grant,
               pe_rd_valid,
               pe_wr_grant,
               pe_wr_valid
               ));
        end
      end

      // Read returns, in order and on time
      for (int r = 0; r < EVT_PORTS; r++) begin
        if (READERS[r]) begin
          check_return(SLOT_W'(r), ev_rvalid[r], WGT_WORD_W'(ev_rdata[r]), port_name[r]);
        end else if (ev_rvalid[r]) begin
          fail($sformatf("%s: rvalid on a write port", port_name[r]));
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          check_return(SLOT_W'(WGT_SLOT + k * NUM_PE + p), rd_rvalid[k][p], rd_rdata[k][p],
                       $sformatf("%s[%0d]", (k == 0) ? "stage_rd" : "fire_rd", p));
        end
      end

      for (int p = 0; p < NUM_PE; p++) begin
        check_return(SLOT_W'(PE_SLOT + p), pe_if.rd_rvalid[p], WGT_WORD_W'(pe_if.rd_rdata[p]),
                     $sformatf("pe_rd[%0d]", p));
      end

      // Accepted event requests
      ev_bank_used = '0;
      for (int r = 0; r < EVT_PORTS; r++) begin
        if (ev_ready[r] && !ev_valid[r]) begin
          fail($sformatf("%s: ready without valid", port_name[r]));
        end
        if (ev_taken[r]) begin
          accepted_evt++;
          port_taken[r]++;
          if (ev_bank_used[ev_bank[r]]) begin
            fail($sformatf("%s: bank %0d served twice in one cycle", port_name[r], ev_bank[r]));
          end
          ev_bank_used[ev_bank[r]] = 1'b1;
          key = evt_key(int'(ev_bank[r]), int'(ev_addr[r]));
          if (READERS[r]) begin
            known = evt_mem.exists(key);
            word  = known ? WGT_WORD_W'(evt_mem[key]) : '0;
            pending[r].push_back('{due: cycle + SPAD_RD_LATENCY, known: known, data: word,
                                 key: key});
          end else begin
            evt_mem[key] = ev_wdata[r];
          end
        end
      end

      // Accepted per-PE requests, each in its own bank
      for (int p = 0; p < NUM_PE; p++) begin
        if ((pe_rd_grant[p] && !pe_rd_valid[p]) || (pe_wr_grant[p] && !pe_wr_valid[p])) begin
          fail($sformatf("per-PE port %0d: ready without valid", p));
        end
        if (p >= PE_BANKS) begin
          if (pe_rd_grant[p] || pe_wr_grant[p]) begin
            fail($sformatf("per-PE port %0d granted without a bank", p));
          end
          continue;
        end
        if (pe_rd_grant[p]) begin
          pe_rd_taken[p]++;
          if (ev_bank_used[p]) begin
            fail($sformatf("pe_rd[%0d]: bank %0d served twice in one cycle", p, p));
          end
          ev_bank_used[p] = 1'b1;
          key = evt_key(p, int'(pe_rd_addr[p]));
          known = evt_mem.exists(key);
          word = known ? WGT_WORD_W'(evt_mem[key]) : '0;
          pending[PE_SLOT+p].push_back('{due: cycle + SPAD_RD_LATENCY, known: known, data: word,
                                       key: key});
        end
        if (pe_wr_grant[p]) begin
          pe_wr_taken[p]++;
          if (ev_bank_used[p]) begin
            fail($sformatf("pe_wr[%0d]: bank %0d served twice in one cycle", p, p));
          end
          ev_bank_used[p] = 1'b1;
          evt_mem[evt_key(p, int'(pe_wr_addr[p]))] = pe_wr_data[p];
        end
        if ((pe_rd_valid[p] && !pe_rd_grant[p]) || (pe_wr_valid[p] && !pe_wr_grant[p])) begin
          for (int r = 0; r < EVT_PORTS; r++) begin
            if (ev_taken[r] && (ev_bank[r] == EVT_BANK_W'(p))) begin
              pe_conflicts++;
            end
          end
        end
      end
      if ($countones(pe_wr_grant) > 1) begin
        multi_writes++;
      end

      // Accepted weight requests
      wgt_bank_used = '0;
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          if (rd_ready[k][p] && !rd_valid[k][p]) begin
            fail($sformatf("weight reader %0d of PE %0d: ready without valid", k, p));
          end
          if (rd_taken[k][p]) begin
            accepted_wgt++;
            reader_taken[k][p]++;
            if (wgt_bank_used[p][rd_sub[k][p]]) begin
              fail($sformatf("PE %0d sub-bank %0d served twice in one cycle", p, rd_sub[k][p]));
            end
            wgt_bank_used[p][rd_sub[k][p]] = 1'b1;
            key = wgt_key(p, int'(rd_sub[k][p]), int'(rd_addr[k][p]));
            known = wgt_mem.exists(key);
            word = known ? wgt_mem[key] : '0;
            pending[WGT_SLOT+k*NUM_PE+p].push_back('{due: cycle + SPAD_RD_LATENCY, known: known,
                                                   data: word, key: key});
          end
        end
      end
      if (wgt_if.ready && !dma_valid) begin
        fail("dma_wgt: ready without valid");
      end
      if (dma_taken) begin
        accepted_wgt++;
        for (int p = 0; p < NUM_PE; p++) begin
          if (dma_mask[p]) begin
            if (wgt_bank_used[p][dma_sub]) begin
              fail($sformatf("PE %0d sub-bank %0d served twice in one cycle", p, dma_sub));
            end
            wgt_bank_used[p][dma_sub] = 1'b1;
            wgt_mem[wgt_key(p, int'(dma_sub), int'(dma_addr))] = dma_wdata;
          end
        end
      end

      // Round-robin wait limits
      for (int r = 0; r < EVT_PORTS; r++) begin
        ev_wait[r] = (ev_valid[r] && !ev_ready[r]) ? ev_wait[r] + 1 : 0;
        longest_ev_wait = (ev_wait[r] > longest_ev_wait) ? ev_wait[r] : longest_ev_wait;
        if (ev_wait[r] > EVT_MAX_WAIT) begin
          fail($sformatf("%s: waiting %0d cycles", port_name[r], ev_wait[r]));
        end
      end
      for (int p = 0; p < NUM_PE; p++) begin
        pe_rd_wait[p] = (pe_rd_valid[p] && !pe_rd_grant[p]) ? pe_rd_wait[p] + 1 : 0;
        pe_wr_wait[p] = (pe_wr_valid[p] && !pe_wr_grant[p]) ? pe_wr_wait[p] + 1 : 0;
        if ((pe_rd_wait[p] > EVT_MAX_WAIT) || (pe_wr_wait[p] > EVT_MAX_WAIT)) begin
          fail($sformatf(
               "per-PE port %0d: waiting %0d and %0d cycles", p, pe_rd_wait[p], pe_wr_wait[p]));
        end
      end
      dma_wait = (dma_valid && !dma_taken) ? dma_wait + 1 : 0;
      longest_dma_wait = (dma_wait > longest_dma_wait) ? dma_wait : longest_dma_wait;
      if (dma_wait > WGT_DMA_MAX_WAIT) begin
        fail($sformatf("dma_wgt: waiting %0d cycles", dma_wait));
      end
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          rd_wait[k][p]   = (rd_valid[k][p] && !rd_ready[k][p]) ? rd_wait[k][p] + 1 : 0;
          longest_rd_wait = (rd_wait[k][p] > longest_rd_wait) ? rd_wait[k][p] : longest_rd_wait;
          if (rd_wait[k][p] > WGT_READ_MAX_WAIT) begin
            fail($sformatf("weight reader %0d of PE %0d: waiting %0d cycles", k, p, rd_wait[k][p]));
          end
        end
      end
    end

    // Next cycle
    cycle++;
    if ((cycle * 8) / CYCLES != phase_index) begin
      phase_index = (cycle * 8) / CYCLES;
      phase = phase_of(phase_index);
    end
    rst_n <= !in_reset(cycle);
    directed_check = 1'b0;

    if (in_reset(cycle - 1) && !in_reset(cycle)) begin
      resets_done++;
      directed_dma   = resets_done[0];
      directed_check = 1'b1;
      directed_requests(directed_dma);
    end else begin
      // A request that was not taken holds; in reset the requesters go on at random
      for (int r = 0; r < EVT_PORTS; r++) begin
        if (!ev_valid[r] || ev_taken[r] || !rst_n) begin
          new_event_request(r);
        end
      end
      if (!dma_valid || dma_taken || !rst_n) begin
        new_dma_request();
      end
      for (int p = 0; p < NUM_PE; p++) begin
        if (!pe_rd_valid[p] || pe_rd_grant[p] || !rst_n) begin
          new_pe_read(p);
        end
        if (!pe_wr_valid[p] || pe_wr_grant[p] || !rst_n) begin
          new_pe_write(p);
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          if (!rd_valid[k][p] || rd_taken[k][p] || !rst_n) begin
            new_weight_read(k, p);
          end
        end
      end
    end

    if (cycle == CYCLES) begin
      finish_test();
    end
  endtask

  // SUMMARY
  task automatic finish_test();
    if (data_checks < MIN_DATA_CHECKS) begin
      fail($sformatf("only %0d data checks, expected at least %0d", data_checks, MIN_DATA_CHECKS));
    end
    for (int r = 0; r < EVT_PORTS; r++) begin
      if (port_taken[r] == 0) begin
        fail($sformatf("%s: no request taken", port_name[r]));
      end
    end
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (reader_taken[k][p] == 0) begin
          fail($sformatf("weight reader %0d of PE %0d: no request taken", k, p));
        end
      end
    end
    for (int p = 0; p < PE_BANKS; p++) begin
      if ((pe_rd_taken[p] == 0) || (pe_wr_taken[p] == 0)) begin
        fail($sformatf(
             "per-PE port %0d: %0d reads and %0d writes taken", p, pe_rd_taken[p], pe_wr_taken[p]));
      end
    end
    if ((multi_writes == 0) || (pe_conflicts == 0)) begin
      fail($sformatf(
           "%0d multi-bank write cycles and %0d conflicts with other ports seen",
           multi_writes,
           pe_conflicts
           ));
    end
    if (resets_done < 3) begin
      fail($sformatf("only %0d resets ended", resets_done));
    end
    $display("tb_spad: NUM_PE %0d, %0d cycles, %0d event and %0d weight requests taken", NUM_PE,
             CYCLES, accepted_evt, accepted_wgt);
    $display("tb_spad: %0d reads of unwritten words checked for timing only", unknown_reads);
    $display("tb_spad: %0d multi-bank per-PE write cycles, %0d per-PE waits behind another port",
             multi_writes, pe_conflicts);
    $display("tb_spad: longest waits %0d (event ports), %0d (multicast), %0d (weight reads)",
             longest_ev_wait, longest_dma_wait, longest_rd_wait);
    $display("spad: %0d passed, %0d failed", data_checks, errors);
    if (errors != 0 || data_checks == 0) begin
      $fatal(1, "tb_spad failed");
    end
    $display("PASS tb_spad");
    $finish;
  endtask

endmodule
