module cmb_dispatch_dw_tb #(
  parameter int NUM_PE = 16
);
  import cmb_pkg::*;

  localparam int SLICE_CHANS = CH_PER_PE * NUM_PE;
  localparam int GROUP_CHANS = LANES * NUM_PE;
  localparam int CYCLE_LIMIT = 400000;

  typedef struct {
    string name;
    int    in_h;
    int    in_w;
    int    channels;
    int    stride;
    int    pad;
    int    tile_h;
    int    tile_w;
    bit    carry;
    bit    int4;
    int    density;      // percent of nonzero inputs
    int    sparse_pe;    // PE whose channels are empty in the first two tiles, or -1
    int    ready_pct;    // stager queue ready per cycle
    int    grant_pct;    // bank read grants per cycle
    int    write_pct;    // loader word writes per cycle and bank
    int    fire_min;
    int    fire_max;
    bit    row_release;  // fire counts the rows it has cleared, one every one to three cycles
    int    queue_depth;
    bit    need_full;    // some cycle must issue to every PE
    bit    need_ahead;   // a PE must wait two jobs ahead while another issues
    int    abort_after;  // cycles before a flush or reset ends the layer, 0 to run it whole
    bit    abort_flush;  // flush instead of reset
  } layer_t;

  typedef struct {
    int half;
    int out_row;
    int out_col;
    int rows;
    int cols;
    int slice;
    int frame_row;
    int frame_col;
    int row_first;  // input rows loaded, absolute
    int row_last;
    int col_first;
    int col_last;
    bit spill;
  } job_t;

  logic clk;
  logic rst_n;
  logic flush;

  // DUT
  cmb_desc_t desc;
  cmb_geom_t geom;

  cmb_tile_if tile ();
  cmb_ebank_if buf_rd ();
  cmb_pebank_if #(.NUM_PE(NUM_PE)) pe_rd ();
  cmb_issue_if #(.NUM_PE(NUM_PE)) issue ();
  cmb_hazard_if #(.NUM_PE(NUM_PE)) hazard ();

  cmb_dispatch #(
    .NUM_PE(NUM_PE)
  ) dut (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .desc  (desc),
    .geom  (geom),
    .tile  (tile),
    .buf_rd(buf_rd),
    .pe_rd (pe_rd),
    .issue (issue),
    .hazard(hazard)
  );

  // The shared buffer port must stay idle in DW mode.
  assign buf_rd.ready  = 1'b1;
  assign buf_rd.rvalid = 1'b0;
  assign buf_rd.rdata  = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STATE
  layer_t ly;
  job_t jobs[$];
  int out_h;
  int out_w;
  int slices;
  int group_words;
  int tile_w3;
  int weight_base;
  bit weight_sub;
  int inputs[int];  // key (y * 256 + x) * 4096 + c
  logic [EVT_WORD_W-1:0] bank_mem[NUM_PE][EVT_DEPTH];
  int expected[int][string];  // per job, update key and count
  int actual[int][string];
  int expect_events;
  int expect_macs;
  int seen_events;
  longint seen_macs;
  int max_per_cycle;
  bit ahead_seen;
  int errors;
  int total_errors;
  int passed;
  int cycle;
  int jobs_done;
  int tokens_sent[NUM_PE];
  int tokens_back[NUM_PE];
  int releases;
  int half_job[2][$];  // jobs of each half, oldest first
  int fired[2];  // rows the fire model has cleared in each half
  int early_updates;  // updates into a half while it was fired
  int stalls_hazard;

  task automatic fail(string text);
    errors++;
    $error("%s: %s", ly.name, text);
  endtask

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Channel counts are written for 16 PEs and scaled to the array, so that every PE holds as many
  // channels and every layer as many slices and groups.
  function automatic int chans(int channels_16);
    return ceil_div(channels_16 * NUM_PE, 16);
  endfunction

  function automatic int floor_div(int a, int b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic int value_at(int y, int x, int c);
    int key;
    if (y < 0 || x < 0 || y >= ly.in_h || x >= ly.in_w) return 0;
    key = (y * 256 + x) * 4096 + c;
    return inputs.exists(key) ? inputs[key] : 0;
  endfunction

  // EXPECTED UPDATES
  // Written from the output side: every output of the work unit's tile, every kernel position and
  // channel of the slice, and the input that feeds it.
  function automatic string update_key(int pe, int half, int bank, int addr, int mult, int lane, int waddr, int nibble,
                                       int value);
    return
      $sformatf("p%0d h%0d b%0d a%0d m%0d l%0d w%0d n%0d v%0d", pe, half, bank, addr, mult, lane, waddr, nibble, value);
  endfunction

  function automatic int owner_tile(int y);
    int top;
    top = ceil_div(y + ly.pad - 2 + ly.stride * 64, ly.stride) - 64;
    if (top < 0) top = 0;
    return top / ly.tile_h;
  endfunction

  task automatic expect_unit(int j);
    job_t jb;
    int   first_c;
    int   last_c;
    int   c_in;
    int   g;
    int   widx;
    int   g9;
    jb      = jobs[j];
    g9      = ceil_div((ly.channels < SLICE_CHANS) ? ly.channels : SLICE_CHANS, GROUP_CHANS);
    first_c = jb.slice * SLICE_CHANS;
    last_c  = first_c + SLICE_CHANS;
    if (last_c > ly.channels) last_c = ly.channels;
    for (int r = 0; r < jb.rows; r++) begin
      for (int cc = 0; cc < jb.cols; cc++) begin
        for (int ky = 0; ky < 3; ky++) begin
          for (int kx = 0; kx < 3; kx++) begin
            int iy;
            int ix;
            iy = (jb.out_row + r) * ly.stride - ly.pad + ky;
            ix = (jb.out_col + cc) * ly.stride - ly.pad + kx;
            if (ix < jb.col_first || ix > jb.col_last) continue;
            for (int c = first_c; c < last_c; c++) begin
              int v;
              v = value_at(iy, ix, c);
              if (v == 0) continue;
              c_in = c - first_c;
              g    = c_in / GROUP_CHANS;
              widx = ly.int4 ? jb.slice * ceil_div(g9, 2) + g / 2 : jb.slice * 9 + g;
              expected[j][update_key(
                c%NUM_PE,
                jb.half,
                3*(r%3)+(cc%3),
                (r/3)*tile_w3+(cc/3)+g*group_words,
                3*ky+kx,
                (c/NUM_PE)%4,
                weight_base + widx,
                ly.int4 ? g % 2 : 0,
                v
              )]++;
            end
          end
        end
      end
    end
  endtask

  // Issues and products, from the input side: each loaded event of the slice against the outputs
  // of its job's tile and, under carry, the spill rows below it.
  task automatic expect_counts(int j);
    job_t jb;
    int   row_end;
    jb      = jobs[j];
    row_end = jb.out_row + jb.rows + (jb.spill ? 2 : 0);
    if (row_end > out_h) row_end = out_h;
    for (int y = jb.row_first; y <= jb.row_last; y++) begin
      for (int x = jb.col_first; x <= jb.col_last; x++) begin
        for (int c = jb.slice * SLICE_CHANS; c < ly.channels && c < (jb.slice + 1) * SLICE_CHANS; c++) begin
          int reached;
          if (value_at(y, x, c) == 0) continue;
          reached = 0;
          for (int oy = jb.out_row; oy < row_end; oy++) begin
            for (int ox = jb.out_col; ox < jb.out_col + jb.cols; ox++) begin
              int ky;
              int kx;
              ky = y - (oy * ly.stride - ly.pad);
              kx = x - (ox * ly.stride - ly.pad);
              if (ky >= 0 && ky < 3 && kx >= 0 && kx < 3) reached++;
            end
          end
          if (reached != 0) begin
            expect_events++;
            expect_macs += reached;
          end
        end
      end
    end
  endtask

  // LOADER
  // Queues a job's events for its buffer of every PE bank: rows ascending, then columns, then
  // channels, events of channel c into bank c mod N and region c div 36N, the last word of a
  // region filled with nulls. Region r of S starts at word r floor(128 / S) of the half. The
  // words are written later, at a random rate and with the regions of a bank interleaved,
  // while the job may already run. The job's half starts over with no word written, as when
  // its load is taken.
  typedef struct {
    int                    half;
    int                    region;
    int                    word;
    logic [EVT_WORD_W-1:0] data;
  } pending_t;

  pending_t              pending_writes[NUM_PE][$];
  int                    writes_left   [2];
  logic [1:0][NUM_PE-1:0][DW_REGIONS-1:0][EVT_AW-1:0] words_written;
  logic [1:0]                         half_loaded;
  bit                    written       [NUM_PE][EVT_DEPTH];

  function automatic int region_words();
    return 128 / slices;
  endfunction

  task automatic load_job(int j);
    job_t        jb;
    logic [31:0] list[NUM_PE][DW_REGIONS][$];
    int          h;
    int          most;
    jb = jobs[j];
    h  = j % 2;
    for (int y = jb.row_first; y <= jb.row_last; y++) begin
      for (int x = jb.col_first; x <= jb.col_last; x++) begin
        for (int c = 0; c < ly.channels; c++) begin
          int v;
          v = value_at(y, x, c);
          if (v == 0) continue;
          list[c%NUM_PE][c/SLICE_CHANS].push_back({8'(v), 12'(c), 5'(y - jb.frame_row), 7'(x - jb.frame_col)});
        end
      end
    end
    writes_left[h]   = 0;
    words_written[h] = '0;
    half_loaded[h]   = 1'b0;
    for (int p = 0; p < NUM_PE; p++) begin
      most = 0;
      for (int w = 0; w < 128; w++) written[p][h*128+w] = 1'b0;
      for (int r = 0; r < slices; r++) begin
        if (list[p][r].size() > 8 * region_words())
          fail($sformatf("PE %0d region %0d: %0d events over the region", p, r, list[p][r].size()));
        if (ceil_div(list[p][r].size(), 8) > most) most = ceil_div(list[p][r].size(), 8);
      end
      for (int w = 0; w < most; w++) begin
        for (int r = 0; r < slices; r++) begin
          logic [EVT_WORD_W-1:0] word;
          if (8 * w >= list[p][r].size()) continue;
          word = '0;
          for (int k = 0; k < 8; k++) begin
            if (8 * w + k < list[p][r].size()) word[32*k+:32] = list[p][r][8*w+k];
          end
          pending_writes[p].push_back('{half: h, region: r, word: r * region_words() + w, data: word});
          writes_left[h]++;
        end
      end
    end
    if (writes_left[h] == 0) half_loaded[h] = 1'b1;
  endtask

  task automatic clear_loader();
    for (int p = 0; p < NUM_PE; p++) pending_writes[p].delete();
    writes_left   = '{0, 0};
    words_written = '0;
    half_loaded   = '0;
  endtask

  // Words of a bank are written in order, one a cycle at most, and a half is loaded once every
  // bank has its words. Writes happen on the falling edge, so the counts are stable at the
  // rising edge where the dispatcher samples them.
  always @(negedge clk) begin
    if (rst_n && !flush) begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (pending_writes[p].size() != 0 && $urandom_range(99) < ly.write_pct) begin
          pending_t wr;
          wr = pending_writes[p].pop_front();
          bank_mem[p][wr.half*128+wr.word] = wr.data;
          written[p][wr.half*128+wr.word]  = 1'b1;
          words_written[wr.half][p][wr.region] = words_written[wr.half][p][wr.region] + 1'b1;
          writes_left[wr.half]--;
          if (writes_left[wr.half] == 0) half_loaded[wr.half] = 1'b1;
        end
      end
    end
  end

  assign pe_rd.wr_words = words_written;
  assign pe_rd.wr_done  = half_loaded;

  // PE BANK MODEL
  logic [NUM_PE-1:0]                 grant_q;
  logic [       1:0][    NUM_PE-1:0] pending_q;
  logic [NUM_PE-1:0][    EVT_AW-1:0] addr_q;
  logic [NUM_PE-1:0][EVT_WORD_W-1:0] rdata_q;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_rd.rd_ready[p] = rst_n && pe_rd.rd_valid[p] && grant_q[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) begin
      grant_q[p] <= ($urandom_range(99) < ly.grant_pct);
      if (pe_rd.rd_ready[p] && !written[p][pe_rd.rd_addr[p]]) begin
        fail($sformatf("PE %0d: word %0d read before it is written", p, pe_rd.rd_addr[p]));
      end
      if (pe_rd.rd_ready[p]) addr_q[p] <= pe_rd.rd_addr[p];
      if (pending_q[0][p]) rdata_q[p] <= bank_mem[p][addr_q[p]];
    end
    pending_q[0] <= rst_n ? pe_rd.rd_ready : '0;
    pending_q[1] <= rst_n ? pending_q[0] : '0;
  end

  assign pe_rd.rd_rvalid = pending_q[1];
  assign pe_rd.rd_rdata  = rdata_q;

  // STAGER AND ACCUMULATOR MODEL
  typedef struct {
    cmb_issue_t item;
    int         due;
  } queued_t;

  queued_t              queue        [NUM_PE]                                                                   [$];
  int                   fire_step    [     2];
  int                   release_due  [     2];
  bit                   release_wait [     2];
  int                   release_cycle[     2];  // fire_ready still shows the half for a cycle after its release

  logic    [NUM_PE-1:0] ready_bits;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      issue.ready[p] = rst_n && (queue[p].size() < ly.queue_depth) && ready_bits[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) ready_bits[p] <= ($urandom_range(99) < ly.ready_pct);
  end

  // An update into a half that fire is reading belongs to the half's next job, and may reach only
  // rows that fire has cleared. The row is taken back from the target's bank and word.
  task automatic record_item(int p, cmb_issue_t item);
    int lane;
    int epoch;
    int row;
    lane = -1;
    for (int l = 0; l < LANES; l++) if (item.op.lane_en[l]) lane = (lane == -1) ? l : 99;
    if (lane < 0 || lane > 3) fail($sformatf("PE %0d: lanes %b", p, item.op.lane_en));
    for (int m = 0; m < MULTS; m++) begin
      if (!item.op.tgt[m].valid) continue;
      if (half_job[item.op.tgt[m].half].size() == 0) begin
        fail($sformatf("PE %0d: update of half %0d with no job open", p, item.op.tgt[m].half));
        continue;
      end
      epoch = half_job[item.op.tgt[m].half][0];
      if (release_wait[item.op.tgt[m].half]) begin
        row = 3 * ((int'(item.op.tgt[m].addr) % group_words) / tile_w3) + int'(item.op.tgt[m].bank) / 3;
        if ((row >= fired[item.op.tgt[m].half]) || (row >= 2)) begin
          fail($sformatf("PE %0d: update of row %0d of half %0d under fire, with %0d rows cleared", p, row,
                         item.op.tgt[m].half, fired[item.op.tgt[m].half]));
        end
        if (half_job[item.op.tgt[m].half].size() < 2) begin
          fail($sformatf("PE %0d: update of half %0d under fire with no next job", p, item.op.tgt[m].half));
          continue;
        end
        epoch = half_job[item.op.tgt[m].half][1];
        early_updates++;
      end
      actual[epoch][update_key(
        p,
        item.op.tgt[m].half,
        item.op.tgt[m].bank,
        item.op.tgt[m].addr,
        m,
        lane,
        item.waddr,
        item.nibble,
        item.op.value
      )]++;
    end
  endtask

  task automatic check_epoch(int h);
    int j;
    int bad;
    int want[string];
    int seen[string];
    j   = half_job[h].pop_front();
    bad = 0;
    for (int p = 0; p < NUM_PE; p++) begin
      if (tokens_back[p] < j + 1) fail($sformatf("job %0d fired before PE %0d returned its token", j, p));
    end
    if (expected.exists(j)) want = expected[j];
    if (actual.exists(j)) seen = actual[j];
    foreach (want[k]) begin
      if (!seen.exists(k) || seen[k] != want[k]) begin
        if (bad < 4)
          fail($sformatf("job %0d: update %s expected %0d times, seen %0d", j, k, want[k], seen.exists(k) ? seen[k] : 0
               ));
        bad++;
      end else begin
        passed++;
      end
    end
    foreach (seen[k]) begin
      if (!want.exists(k)) begin
        if (bad < 8) fail($sformatf("job %0d: update %s not expected (%0d times)", j, k, seen[k]));
        bad++;
      end
    end
  endtask

  always_ff @(posedge clk) begin
    logic [1:0][NUM_PE-1:0] retire;
    logic [NUM_PE-1:0] token;
    logic [NUM_PE-1:0] token_half;
    logic [1:0] release_now;
    retire      = '0;
    token       = '0;
    token_half  = '0;
    release_now = '0;
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PE; p++) queue[p].delete();
      release_wait  = '{0, 0};
      release_cycle = '{-10, -10};
    end else begin
      cycle++;
      for (int p = 0; p < NUM_PE; p++) begin
        if (issue.valid[p] && issue.ready[p]) begin
          queue[p].push_back('{item: issue.item[p], due: cycle + $urandom_range(6, 2)});
          if (!issue.item[p].token) record_item(p, issue.item[p]);
          if (issue.item[p].token) begin
            if (issue.item[p].token_half != 1'(jobs[tokens_sent[p]].half)) begin
              fail($sformatf("PE %0d: token of job %0d for half %0d", p, tokens_sent[p], issue.item[p].token_half));
            end
            tokens_sent[p]++;
          end
        end
        if (queue[p].size() != 0 && queue[p][0].due <= cycle) begin
          queued_t head;
          head = queue[p].pop_front();
          if (head.item.token) begin
            token[p]      = 1'b1;
            token_half[p] = head.item.token_half;
            tokens_back[p]++;
          end else begin
            for (int m = 0; m < MULTS; m++) begin
              if (head.item.op.tgt[m].valid) retire[head.item.op.tgt[m].half][p] = 1'b1;
            end
          end
        end
      end

      // Fire waits a random time after fire_ready, checks the half's updates and releases it.
      // Under the row release it counts the tile's rows meanwhile and releases once all are read.
      for (int h = 0; h < 2; h++) begin
        if (hazard.fire_ready[h] && !release_wait[h] && (cycle > release_cycle[h] + 1)) begin
          release_wait[h] = 1'b1;
          release_due[h]  = cycle + $urandom_range(ly.fire_max, ly.fire_min);
          fire_step[h]    = cycle + $urandom_range(3, 1);
        end else if (release_wait[h] && ly.row_release && (fired[h] < jobs[half_job[h][0]].rows)
                     && (fire_step[h] <= cycle)) begin
          fired[h]++;
          fire_step[h] = cycle + $urandom_range(3, 1);
        end else if (release_wait[h] && release_due[h] <= cycle
                     && (!ly.row_release || (fired[h] == jobs[half_job[h][0]].rows))) begin
          release_wait[h]  = 1'b0;
          release_now[h]   = 1'b1;
          release_cycle[h] = cycle;
          releases++;
          check_epoch(h);
        end
      end

      // Counters follow the issue by a cycle.
      seen_events += tile.stat_events;
      seen_macs += tile.stat_macs;
      if (tile.stat_events > max_per_cycle) max_per_cycle = tile.stat_events;
      if (tile.stat_stall_hazard) stalls_hazard++;
      if (tile.done) begin
        for (int p = 0; p < NUM_PE; p++) begin
          if (tokens_sent[p] < jobs_done + 1)
            fail($sformatf("done of job %0d before PE %0d sent its token", jobs_done, p));
        end
        jobs_done++;
      end

      // A PE blocked two jobs ahead of the half being fired while another PE still issues.
      for (int p = 0; p < NUM_PE; p++) begin
        if (dut.u_dw.stream_hazard[p] && tokens_sent[p] >= 2) begin
          for (int q = 0; q < NUM_PE; q++) begin
            if (q != p && dut.u_dw.event_issued[q] && tokens_sent[q] < tokens_sent[p]) ahead_seen = 1'b1;
          end
        end
      end
    end
    hazard.retire       <= retire;
    hazard.token        <= token;
    hazard.token_half   <= token_half;
    hazard.release_half <= release_now;
    for (int h = 0; h < 2; h++) begin
      hazard.fired_rows[h] <= 8'(fired[h]);
      if (release_now[h] || !rst_n || flush) fired[h] = 0;
    end
  end

  // LAYER SET-UP
  task automatic plan_layer();
    int tiles;
    int strips;
    out_h       = (ly.in_h + 2 * ly.pad - 3) / ly.stride + 1;
    out_w       = (ly.in_w + 2 * ly.pad - 3) / ly.stride + 1;
    slices      = ceil_div(ly.channels, SLICE_CHANS);
    tile_w3     = ceil_div(ly.tile_w, 3);
    group_words = ceil_div(ly.tile_h, 3) * tile_w3;
    weight_base = $urandom_range(40);
    weight_sub  = 1'($urandom_range(1));
    tiles       = ceil_div(out_h, ly.tile_h);
    strips      = ceil_div(out_w, ly.tile_w);
    jobs.delete();
    for (int s = 0; s < strips; s++) begin
      for (int t = 0; t < tiles; t++) begin
        for (int sl = 0; sl < slices; sl++) begin
          job_t jb;
          jb.half      = jobs.size() % 2;
          jb.out_row   = t * ly.tile_h;
          jb.out_col   = s * ly.tile_w;
          jb.rows      = (out_h - jb.out_row < ly.tile_h) ? out_h - jb.out_row : ly.tile_h;
          jb.cols      = (out_w - jb.out_col < ly.tile_w) ? out_w - jb.out_col : ly.tile_w;
          jb.slice     = sl;
          jb.col_first = jb.out_col * ly.stride - ly.pad;
          jb.col_last  = (jb.out_col + jb.cols - 1) * ly.stride - ly.pad + 2;
          jb.frame_col = jb.col_first;
          if (ly.carry) begin
            jb.row_first = -1;
            jb.row_last  = -2;
            for (int y = 0; y < ly.in_h; y++) begin
              if (owner_tile(y) == t) begin
                if (jb.row_first < 0) jb.row_first = y;
                jb.row_last = y;
              end
            end
            if (jb.row_first < 0) begin
              jb.row_first = 0;
              jb.row_last  = -1;
            end
            jb.spill = (t != tiles - 1);
          end else begin
            jb.row_first = jb.out_row * ly.stride - ly.pad;
            jb.row_last  = (jb.out_row + jb.rows - 1) * ly.stride - ly.pad + 2;
            jb.spill     = 1'b0;
          end
          jb.frame_row = jb.row_first;
          if (jb.col_first < 0) jb.col_first = 0;
          if (jb.col_last >= ly.in_w) jb.col_last = ly.in_w - 1;
          if (jb.row_first < 0) jb.row_first = 0;
          if (jb.row_last >= ly.in_h) jb.row_last = ly.in_h - 1;
          jobs.push_back(jb);
        end
      end
    end
  endtask

  task automatic make_inputs();
    inputs.delete();
    for (int y = 0; y < ly.in_h; y++) begin
      for (int x = 0; x < ly.in_w; x++) begin
        for (int c = 0; c < ly.channels; c++) begin
          int v;
          if (c % NUM_PE == ly.sparse_pe && y < 2 * ly.tile_h * ly.stride) continue;
          if ($urandom_range(99) >= ly.density) continue;
          v = $urandom_range(254) - 127;
          if (v == 0) v = 1;
          inputs[(y*256+x)*4096+c] = v;
        end
      end
    end
  endtask

  task automatic set_desc();
    cmb_desc_t d;
    cmb_geom_t g;
    d              = '0;
    d.ctrl.mode    = MODE_DW;
    d.ctrl.ksize   = 3'd3;
    d.ctrl.stride2 = (ly.stride == 2);
    d.ctrl.pad     = 2'(ly.pad);
    d.ctrl.carry   = ly.carry;
    d.ctrl.int4    = ly.int4;
    d.in_h         = 16'(ly.in_h);
    d.in_w         = 16'(ly.in_w);
    d.in_c         = 16'(ly.channels);
    d.out_c        = 16'(ly.channels);
    d.out_h        = 16'(out_h);
    d.out_w        = 16'(out_w);
    d.tile_h       = 8'(ly.tile_h);
    d.tile_w       = 8'(ly.tile_w);
    d.weight_base  = 8'(weight_base);
    d.weight_sub   = weight_sub;
    g              = '0;
    g.passes       = 4'd1;
    g.passes_x     = 2'd1;
    g.slices       = 8'(slices);
    g.groups       = 4'(ceil_div((ly.channels < SLICE_CHANS) ? ly.channels : SLICE_CHANS, GROUP_CHANS));
    g.tile_w3      = 6'(tile_w3);
    g.group_words  = ACC_AW'(group_words);
    desc           = d;
    geom           = g;
  endtask

  // RUN ONE LAYER
  task automatic run(layer_t layer, bit reset_first = 1'b1);
    int edges;
    bit first_taken;
    int next_job;
    int start_cycle;
    ly = layer;
    errors = 0;
    passed = 0;
    expect_events = 0;
    expect_macs = 0;
    seen_events = 0;
    seen_macs = 0;
    max_per_cycle = 0;
    ahead_seen = 0;
    jobs_done = 0;
    releases = 0;
    early_updates = 0;
    fired = '{0, 0};
    stalls_hazard = 0;
    tokens_sent = '{default: 0};
    tokens_back = '{default: 0};
    expected.delete();
    actual.delete();
    half_job[0].delete();
    half_job[1].delete();
    if (reset_first) rst_n = 1'b0;
    flush = 1'b0;
    clear_loader();
    tile.job_valid = 1'b0;
    tile.job = '0;
    plan_layer();
    make_inputs();
    set_desc();
    for (int j = 0; j < jobs.size(); j++) begin
      expect_unit(j);
      expect_counts(j);
      half_job[jobs[j].half].push_back(j);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start_cycle = cycle;
    edges = 0;
    first_taken = 1'b0;

    // Jobs are offered as the sequencer would: job j only after job j - 2 is done, because it
    // reuses that job's buffer.
    next_job = 0;
    while ((releases < jobs.size()) && (cycle - start_cycle < CYCLE_LIMIT)) begin
      if (!tile.job_valid && next_job < jobs.size() && jobs_done >= next_job - 1) begin
        cmb_tile_job_t tj;
        load_job(next_job);
        tj = '0;
        tj.half = jobs[next_job].half[0];
        tj.first_of_layer = (next_job == 0);
        tj.buf_bank = EVT_BANK_W'(next_job % 2);
        tj.frame_row = 16'(jobs[next_job].frame_row);
        tj.frame_col = 16'(jobs[next_job].frame_col);
        tj.out_row = 16'(jobs[next_job].out_row);
        tj.out_col = 16'(jobs[next_job].out_col);
        tj.rows = 8'(jobs[next_job].rows);
        tj.cols = 8'(jobs[next_job].cols);
        tj.slice = 8'(jobs[next_job].slice);
        tj.groups = 4'(ceil_div(((ly.channels - SLICE_CHANS * jobs[next_job].slice) < SLICE_CHANS) ?
                                ly.channels - SLICE_CHANS * jobs[next_job].slice : SLICE_CHANS, GROUP_CHANS));
        tj.spill = jobs[next_job].spill;
        tj.wsub = desc.weight_sub;
        tile.job = tj;
        tile.job_valid = 1'b1;
        next_job++;
      end
      @(posedge clk);
      edges++;
      if (tile.job_valid && tile.job_ready) begin
        if (edges == 1) first_taken = 1'b1;
        #1 tile.job_valid = 1'b0;
      end
      @(negedge clk);
      if (ly.abort_after != 0 && edges >= ly.abort_after) begin
        if (ly.abort_flush) begin
          flush = 1'b1;
          tile.job_valid = 1'b0;
          @(negedge clk);
          flush = 1'b0;
          clear_loader();
        end else begin
          rst_n = 1'b0;
          tile.job_valid = 1'b0;
        end
        if (!first_taken) fail("the first job was not taken in the first cycle");
        $display("%-16s stopped by a %s after %0d cycles: %s", ly.name, ly.abort_flush ? "flush" : "reset",
                 ly.abort_after, (errors == 0) ? "pass" : "FAIL");
        total_errors += errors;
        return;
      end
    end

    // CHECKS
    repeat (4) @(negedge clk);
    if (releases != jobs.size()) fail($sformatf("%0d of %0d halves fired (time-out)", releases, jobs.size()));
    if (jobs_done != jobs.size()) fail($sformatf("%0d done pulses for %0d jobs", jobs_done, jobs.size()));
    if (seen_events != expect_events) fail($sformatf("stat_events %0d, expected %0d", seen_events, expect_events));
    if (seen_macs != expect_macs) fail($sformatf("stat_macs %0d, expected %0d", seen_macs, expect_macs));
    if (ly.need_full && max_per_cycle != NUM_PE) fail($sformatf("at most %0d issues in a cycle", max_per_cycle));
    if (ly.need_ahead && !ahead_seen) fail("no PE waited two jobs ahead while another issued");
    if (ly.need_ahead && stalls_hazard == 0) fail("no hazard stall counted");
    if (expect_events == 0) fail("no events in the layer");
    if (ly.row_release && (early_updates == 0)) fail("no update entered a half under fire");
    if (!first_taken) fail("the first job was not taken in the first cycle");
    $display(
      "%-16s %0d jobs, %0d issues, %0d products, %0d updates checked (%0d under fire), at most %0d issues a cycle, %0d hazard stall cycles: %s",
      ly.name, jobs.size(), seen_events, seen_macs, passed, early_updates, max_per_cycle, stalls_hazard,
      (errors == 0) ? "pass" : "FAIL");
    total_errors += errors;
  endtask

  function automatic layer_t base(string name);
    layer_t l;
    l.name        = name;
    l.in_h        = 10;
    l.in_w        = 12;
    l.channels    = chans(64);
    l.stride      = 1;
    l.pad         = 1;
    l.tile_h      = 4;
    l.tile_w      = 6;
    l.carry       = 0;
    l.int4        = 0;
    l.density     = 30;
    l.sparse_pe   = -1;
    l.ready_pct   = 80;
    l.grant_pct   = 80;
    l.write_pct   = 50;
    l.fire_min    = 1;
    l.fire_max    = 12;
    l.row_release = 0;
    l.queue_depth = 8;
    l.need_full   = 0;
    l.need_ahead  = 0;
    l.abort_after = 0;
    l.abort_flush = 0;
    return l;
  endfunction

  // SCENARIOS
  initial begin
    layer_t l;
    total_errors   = 0;
    rst_n          = 1'b0;
    flush          = 1'b0;
    ly             = base("reset");
    tile.job_valid = 1'b0;
    tile.job       = '0;

    run(base("halo_s1_p1"));

    l = base("halo_s2_p1");
    l.stride = 2;
    l.in_h = 13;
    l.in_w = 15;
    l.tile_h = 3;
    l.tile_w = 4;
    run(l);

    l = base("halo_s1_p0");
    l.pad = 0;
    l.channels = chans(40);
    run(l);

    l = base("carry_s1");
    l.carry = 1;
    l.tile_h = 3;
    l.in_h = 14;
    run(l);

    // The next tile's updates enter a half while fire reads it, below the rows fire has cleared.
    l = base("carry_row_release");
    l.carry = 1;
    l.tile_h = 3;
    l.in_h = 14;
    l.density = 60;
    l.fire_min = 30;
    l.fire_max = 60;
    l.row_release = 1;
    run(l);

    l = base("carry_s2_row_release");
    l.carry = 1;
    l.stride = 2;
    l.pad = 0;
    l.in_h = 35;
    l.in_w = 13;
    l.tile_h = 3;
    l.density = 60;
    l.fire_min = 200;
    l.fire_max = 300;
    l.row_release = 1;
    run(l);

    l = base("carry_s2_p0");
    l.carry = 1;
    l.stride = 2;
    l.pad = 0;
    l.in_h = 17;
    l.in_w = 13;
    l.tile_h = 3;
    run(l);

    l = base("int4_groups");
    l.int4 = 1;
    l.channels = chans(200);
    l.in_h = 7;
    l.in_w = 8;
    l.tile_h = 3;
    l.tile_w = 5;
    l.density = 20;
    run(l);

    // Nine groups in a full slice, so each slice ends on a word with one group.
    l = base("int4_two_slices");
    l.int4 = 1;
    l.channels = chans(1100);
    l.in_h = 5;
    l.in_w = 6;
    l.tile_h = 3;
    l.tile_w = 3;
    l.density = 10;
    run(l);

    l = base("two_slices");
    l.channels = chans(600);
    l.in_h = 5;
    l.in_w = 6;
    l.tile_h = 3;
    l.tile_w = 3;
    l.density = 15;
    run(l);

    // Three and eight slices: a region of 42 and of 16 words, streams of each slice in their own
    // region while the loader interleaves the regions' words slowly.
    l = base("three_slices");
    l.channels = chans(1500);
    l.in_h = 5;
    l.in_w = 6;
    l.tile_h = 3;
    l.tile_w = 3;
    l.density = 15;
    l.write_pct = 20;
    run(l);

    l = base("eight_slices");
    l.channels = chans(4096);
    l.in_h = 4;
    l.in_w = 5;
    l.tile_h = 2;
    l.tile_w = 3;
    l.density = 10;
    l.write_pct = 30;
    run(l);

    l = base("backpressure");
    l.ready_pct = 30;
    l.grant_pct = 30;
    l.queue_depth = 3;
    run(l);

    // a flush and a reset in mid-layer, each followed by a whole layer
    l = base("flush_mid");
    l.carry = 1;
    l.tile_h = 3;
    l.abort_after = 150;
    l.abort_flush = 1;
    run(l);
    l = base("after_flush");
    l.carry = 1;
    l.tile_h = 3;
    run(l, 1'b0);

    l = base("reset_mid");
    l.abort_after = 97;
    run(l);
    run(base("after_reset"));

    l = base("full_rate");
    l.ready_pct = 100;
    l.grant_pct = 100;
    l.write_pct = 100;
    l.density = 60;
    l.in_h = 8;
    l.in_w = 16;
    l.tile_h = 6;
    l.tile_w = 16;
    l.queue_depth = 16;
    l.need_full = 1;
    run(l);

    l = base("run_ahead");
    l.carry = 1;
    l.tile_h = 3;
    l.in_h = 15;
    l.in_w = 12;
    l.density = 70;
    l.sparse_pe = 0;
    l.ready_pct = 100;
    l.grant_pct = 100;
    l.write_pct = 100;
    l.fire_min = 80;
    l.fire_max = 120;
    l.need_ahead = 1;
    run(l);

    $display("dispatch_dw: %0d errors", total_errors);
    if (total_errors != 0) $fatal(1, "FAIL cmb_dispatch_dw_tb");
    $display("PASS cmb_dispatch_dw_tb");
    $finish;
  end

endmodule
