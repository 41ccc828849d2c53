// Unit testbench of the event dispatcher in CONV, PW and FC mode.
module cmb_dispatch_tb #(
  parameter int NUM_PE        = 16,
  parameter int RANDOM_LAYERS = 12
);

  import cmb_pkg::*;

  localparam int GROUP_FILTERS = NUM_PE * LANES;
  localparam int SLICE_CH = NUM_PE * CH_PER_PE;
  localparam int MAX_H = 64;
  localparam int MAX_W = 128;
  localparam int MAX_C = 64;
  localparam int FRAME_ROWS = MAX_TILE_ROWS;
  localparam int FRAME_COLS = MAX_TILE_COLS;
  localparam int STALL_LIMIT = 5000;
  localparam int RUN_LIMIT = 1000000;  // cycles of one run, far above the longest scenario

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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

  // The per-PE banks are read only in DW layers, which this testbench does not run.
  assign pe_rd.rd_ready  = '0;
  assign pe_rd.rd_rvalid = '0;
  assign pe_rd.rd_rdata  = '0;

  cmb_dispatch_tb_ebank u_ebank (
    .clk  (clk),
    .rst_n(rst_n),
    .port (buf_rd)
  );

  cmb_dispatch_tb_array #(
    .NUM_PE(NUM_PE)
  ) u_array (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .issue (issue),
    .hazard(hazard)
  );

  // ERRORS
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  task automatic fail(string text);
    errors++;
    $error("tb: %s", text);
  endtask

  function automatic int total_errors();
    return int'(errors + u_ebank.errors + u_array.errors);
  endfunction

  // INTEGER HELPERS
  function automatic int floor_div(int a, int b);
    int q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) begin
      q--;
    end
    return q;
  endfunction

  function automatic int ceil_div(int a, int b);
    return -floor_div(-a, b);
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // LAYER
  typedef struct {
    string     name;
    cmb_mode_e mode;
    int        k;
    int        stride;
    int        pad;
    int        in_h;
    int        in_w;
    int        in_c;
    int        out_c;
    int        tile_h;
    int        tile_w;
    bit        carry;
    int        band_extra;     // extra right halo columns in the buffer
    int        density;        // percent of nonzero activations
    int        weight_base;
    int        banks_log2;
    int        empty_tile;     // carry tile whose rows are zeroed, or -1
    bit        int4;
    int        groups_e;       // PW
    int        groups_g;
    int        pe_filters;
    bit        pool2;          // PW: 2x2 pooling deals whole windows
    bit        pool3;          // PW with E = 1: 3x3 pooling, one more position per tile row
    int        fc_inputs;      // FC
    int        fc_ptr_base;
    int        blocks;         // streamed weights: blocks of block_channels, or 0
    int        block_channels;
    // derived
    int        out_h;
    int        out_w;
    int        passes_x;
    int        passes;
    int        slices;
    int        groups_full;
    int        tile_w3;
    int        group_words;
    int        channel_words;  // weight words per input channel sweep
    int        slice_ch;
  } layer_t;

  // Models and limits of the run
  typedef struct {
    int ready_percent;
    int gap_percent;
    int latency_min;
    int latency_max;
    int retire_lag_max;
    int fire_delay_min;
    int fire_delay_max;
    int abort_after;       // cycles before a flush or reset, or -1
    bit abort_with_reset;
    int reset_cycles;      // rising edges with rst_n low
    bit take_at_once;      // the first job must be taken in its first cycle
    int queue_depth;       // per PE
    int slow_pe;           // a PE that takes one operation every slow_interval cycles, or -1
    int slow_interval;
  } run_t;

  logic signed [7:0] act[MAX_H][MAX_W][MAX_C];

  function automatic void derive(ref layer_t layer);
    int first_slice_ch;
    layer.out_h = floor_div(layer.in_h + 2 * layer.pad - layer.k, layer.stride) + 1;
    layer.out_w = floor_div(layer.in_w + 2 * layer.pad - layer.k, layer.stride) + 1;
    if (layer.mode == MODE_FC) begin
      layer.out_h  = 1;
      layer.out_w  = 1;
      layer.tile_h = 1;
      layer.tile_w = 1;
    end
    layer.passes_x      = ceil_div(layer.k, 3);
    layer.passes        = layer.passes_x * layer.passes_x;
    layer.slice_ch      = (layer.mode == MODE_PW) ? layer.groups_g * layer.pe_filters : SLICE_CH;
    layer.slices        = (layer.mode == MODE_FC) ? 1 : ceil_div(layer.out_c, layer.slice_ch);
    layer.channel_words = layer.int4 ? ceil_div(layer.in_c, 2) : layer.in_c;
    if (layer.blocks > 0) begin
      layer.channel_words = layer.int4 ? layer.block_channels / 2 : layer.block_channels;
    end
    first_slice_ch      = min_int(layer.out_c, SLICE_CH);
    layer.groups_full   = ceil_div(first_slice_ch, GROUP_FILTERS);
    layer.tile_w3       = ceil_div(layer.tile_w, 3);
    layer.group_words   = ceil_div(layer.tile_h, 3) * layer.tile_w3;
  endfunction

  // A weight block holds the words of its own channels only, counted from its first channel.
  function automatic bit block_has(layer_t layer, int block, int c);
    if (layer.blocks == 0) return 1'b1;
    return (c >= block * layer.block_channels) && (c < (block + 1) * layer.block_channels);
  endfunction

  function automatic int channel_word(layer_t layer, int block, int c);
    int offset;
    offset = (layer.blocks == 0) ? c : c - block * layer.block_channels;
    return layer.int4 ? offset / 2 : offset;
  endfunction

  function automatic int slice_groups(layer_t layer, int slice);
    return ceil_div(min_int(SLICE_CH, layer.out_c - slice * SLICE_CH), GROUP_FILTERS);
  endfunction

  function automatic int group_filters(layer_t layer, int slice, int group);
    return max_int(0, min_int(GROUP_FILTERS, layer.out_c - (SLICE_CH * slice + GROUP_FILTERS * group)));
  endfunction

  // A scenario that breaks a limit of the design is a fault of the testbench.
  function automatic bit layer_fits(layer_t layer);
    int frame_h;
    int frame_w;
    if (layer.out_h < 1 || layer.out_w < 1) return 1'b0;
    if (layer.in_h > MAX_H || layer.in_w > MAX_W || layer.in_c > MAX_C) return 1'b0;
    if (layer.mode == MODE_FC) begin
      return layer.in_h <= FRAME_ROWS && layer.in_w <= FRAME_COLS &&
        layer.fc_ptr_base + ceil_div(layer.fc_inputs, 8) <= 256;
    end
    if (layer.mode == MODE_PW) begin
      if (layer.groups_e < 1 || layer.groups_e > 4 || layer.groups_e * layer.groups_g > NUM_PE) return 1'b0;
      if (layer.pe_filters < 1 || layer.pe_filters > CH_PER_PE || layer.carry) return 1'b0;
      if (layer.pool2 && (layer.tile_h % 2 != 0 || layer.tile_w % 2 != 0)) return 1'b0;
      if (layer.pool2 ? (layer.tile_h / 2) * (layer.tile_w / 2) > 7 * layer.groups_e
                      : layer.tile_h * layer.tile_w > ACC_DEPTH * layer.groups_e)
        return 1'b0;
      if (layer.pool3 && (layer.groups_e != 1 || layer.pool2 || (layer.tile_h + 1) * (layer.tile_w + 1) > ACC_DEPTH))
        return 1'b0;
      if (layer.slices > 255 || layer.slices * layer.channel_words + layer.weight_base > 256) return 1'b0;
      if ((min_int(layer.tile_w, layer.out_w) - 1) * layer.stride + 1 + layer.band_extra > FRAME_COLS) return 1'b0;
      // every position of the input tile full must fit the buffer
      frame_h = (min_int(layer.tile_h, layer.out_h) - 1) * layer.stride + 1;
      frame_w = (min_int(layer.tile_w, layer.out_w) - 1) * layer.stride + 1 + layer.band_extra;
      if (frame_h * frame_w * layer.in_c > (EVT_DEPTH * EVT_PER_WORD) << layer.banks_log2) return 1'b0;
      return frame_h <= FRAME_ROWS;
    end
    if (layer.groups_full * layer.group_words > ACC_DEPTH) return 1'b0;
    if (layer.tile_w3 > 63) return 1'b0;
    if ((layer.slices * layer.groups_full * layer.passes + 1) * layer.channel_words + layer.weight_base > 256)
      return 1'b0;
    if ((min_int(layer.tile_w, layer.out_w) - 1) * layer.stride + layer.k + layer.band_extra > FRAME_COLS) return 1'b0;
    if (layer.carry) begin
      if (layer.tile_h % 3 != 0 || layer.tile_h < layer.k - 1 || layer.slices != 1) return 1'b0;
      if (layer.tile_h * layer.stride + layer.k > FRAME_ROWS) return 1'b0;
    end else begin
      if ((min_int(layer.tile_h, layer.out_h) - 1) * layer.stride + layer.k > FRAME_ROWS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Only the layer's own extent is ever read.
  task automatic make_input(layer_t layer);
    for (int y = 0; y < layer.in_h; y++) begin
      for (int x = 0; x < layer.in_w; x++) begin
        for (int c = 0; c < MAX_C; c++) begin
          act[y][x][c] = '0;
          if (c < layer.in_c && int'($urandom_range(99)) < layer.density) begin
            act[y][x][c] = 8'(rand_range(1, 255));
          end
        end
      end
    end
  endtask

  // Input row y of a carry layer belongs to the tile of its topmost output, or to none.
  function automatic int carry_tile(layer_t layer, int y);
    int top;
    top = max_int(0, ceil_div(y + layer.pad - layer.k + 1, layer.stride));
    if (top >= layer.out_h) return -1;
    return top / layer.tile_h;
  endfunction

  // TILE BUFFER
  int ev_row      [         $];
  int ev_col      [         $];
  int ev_chan     [         $];
  int ev_value    [         $];
  int ev_at       [FRAME_ROWS] [FRAME_COLS][MAX_C];  // event index, or -1
  bit ev_at_clear;

  // Loads the events of one tile as the loader would: rows ascending, the columns of a row in a
  // random order, each event relative to the frame.
  task automatic load_tile(layer_t layer, int tile_index, int out_row, int rows, int out_col, int cols,
                           output int frame_row, output int frame_col);
    int y_first;
    int y_last;
    int x_first;
    int x_last;
    if (!ev_at_clear) begin
      for (int y = 0; y < FRAME_ROWS; y++) begin
        for (int x = 0; x < FRAME_COLS; x++) begin
          for (int c = 0; c < MAX_C; c++) begin
            ev_at[y][x][c] = -1;
          end
        end
      end
      ev_at_clear = 1'b1;
    end
    foreach (ev_row[n]) begin
      ev_at[ev_row[n]][ev_col[n]][ev_chan[n]] = -1;
    end
    ev_row.delete();
    ev_col.delete();
    ev_chan.delete();
    ev_value.delete();

    if (layer.mode == MODE_FC) begin
      frame_row = 0;
      y_first   = 0;
      y_last    = layer.in_h - 1;
    end else if (layer.carry) begin
      frame_row = out_row * layer.stride - layer.pad;
      y_first   = layer.in_h;
      y_last    = -1;
      for (int y = 0; y < layer.in_h; y++) begin
        if (carry_tile(layer, y) == tile_index) begin
          y_first = min_int(y_first, y);
          y_last  = max_int(y_last, y);
        end
      end
      if (y_last >= 0) begin
        frame_row = y_first;
      end
    end else begin
      frame_row = out_row * layer.stride - layer.pad;
      y_first   = max_int(0, frame_row);
      y_last    = min_int(layer.in_h - 1, (out_row + rows - 1) * layer.stride - layer.pad + layer.k - 1);
    end
    frame_col = out_col * layer.stride - layer.pad;
    x_first = max_int(0, frame_col);
    x_last = min_int(layer.in_w - 1, (out_col + cols - 1) * layer.stride - layer.pad + layer.k - 1 + layer.band_extra);
    x_last = min_int(x_last, frame_col + FRAME_COLS - 1);
    if (layer.mode == MODE_FC) begin
      x_last = layer.in_w - 1;
    end
    if (y_last - frame_row >= FRAME_ROWS) begin
      fail($sformatf("%s: tile %0d needs %0d input rows", layer.name, tile_index, y_last - frame_row + 1));
    end

    for (int y = y_first; y <= y_last; y++) begin
      int row_events[$];
      for (int x = x_first; x <= x_last; x++) begin
        for (int c = 0; c < layer.in_c; c++) begin
          if (act[y][x][c] != 0) begin
            row_events.push_back(x * MAX_C + c);
          end
        end
      end
      if ($urandom_range(1) == 1) begin
        row_events.shuffle();
      end
      foreach (row_events[i]) begin
        int x;
        int c;
        x = row_events[i] / MAX_C;
        c = row_events[i] % MAX_C;
        ev_at[y-frame_row][x-frame_col][c] = ev_row.size();
        ev_row.push_back(y - frame_row);
        ev_col.push_back(x - frame_col);
        ev_chan.push_back(c);
        ev_value.push_back(int'(act[y][x][c]));
      end
    end
  endtask

  task automatic write_buffer(int buffer, int first_bank, int banks_log2);
    int words;
    words = ceil_div(ev_row.size(), EVT_PER_WORD);
    if (words > (EVT_DEPTH << banks_log2)) begin
      fail($sformatf("tile of %0d events does not fit its buffer", ev_row.size()));
    end
    for (int w = 0; w < words; w++) begin
      logic [EVT_WORD_W-1:0] data;
      data = '0;
      for (int i = 0; i < EVT_PER_WORD; i++) begin
        int n;
        n = w * EVT_PER_WORD + i;
        if (n < ev_row.size()) begin
          cmb_event_t e;
          e.value = 8'(ev_value[n]);
          e.chan = EV_CHAN_W'(ev_chan[n]);
          e.row = EV_ROW_W'(ev_row[n]);
          e.col = EV_COL_W'(ev_col[n]);
          data[32*i+:32] = e;
        end
      end
      u_ebank.write_word(first_bank + (w % (1 << banks_log2)), w >> banks_log2, data);
    end
    u_ebank.set_buffer(1'(buffer), first_bank, 1 << banks_log2, words);
  endtask

  // REFERENCE MODEL
  int after_job;  // job whose half must be released before the next job issues, or -1

  function automatic bit block_held(layer_t layer, int block);
    return (layer.blocks > 0) && (block < layer.blocks - 1);
  endfunction

  // Walks every output of the tile (and the carry rows below it), every kernel position and
  // every channel, finds the event that feeds it and records the update it must cause.
  longint expected_macs[int];

  // PW: every output of the tile takes the events of its own input position, each in the group and
  // word of its position (or of its 2x2 window) and in every multiplier that holds a filter.
  task automatic expect_pw(layer_t layer, int job, int block, cmb_tile_job_t tj);
    int issues;
    int filters;
    int mults;
    int slice;
    longint macs;
    issues  = 0;
    macs    = 0;
    slice   = int'(tj.slice);
    filters = max_int(0, min_int(layer.slice_ch, layer.out_c - slice * layer.slice_ch));
    mults   = ceil_div(layer.pe_filters, 4);
    for (int r = 0; r < int'(tj.rows); r++) begin
      int oy;
      oy = int'(tj.out_row) + r;
      if (oy >= layer.out_h) break;
      for (int cl = 0; cl < int'(tj.cols); cl++) begin
        int ox;
        int y;
        int x;
        int group;
        int word;
        ox = int'(tj.out_col) + cl;
        if (ox >= layer.out_w) break;
        y = oy * layer.stride - int'(tj.frame_row);
        x = ox * layer.stride - int'(tj.frame_col);
        if (y < 0 || y >= FRAME_ROWS || x < 0 || x >= FRAME_COLS) continue;
        if (layer.pool2) begin
          int window;
          window = (r / 2) * (layer.tile_w / 2) + cl / 2;
          group  = window % layer.groups_e;
          word   = 4 * (window / layer.groups_e) + 2 * (r % 2) + cl % 2;
        end else begin
          int q;
          q     = r * (layer.pool3 ? layer.tile_w + 1 : layer.tile_w) + cl;
          group = q % layer.groups_e;
          word  = q / layer.groups_e;
        end
        for (int c = 0; c < layer.in_c; c++) begin
          int n;
          int waddr;
          int nibble;
          n = ev_at[y][x][c];
          if (n < 0 || !block_has(layer, block, c)) continue;
          waddr  = (layer.weight_base + slice * layer.channel_words + channel_word(layer, block, c)) % 256;
          nibble = layer.int4 ? c % 2 : 0;
          for (int m = 0; m < mults; m++) begin
            u_array.add_expected(job, u_array.make_key(int'(tj.half), m, word, m, waddr, ev_value[n], group, nibble,
                                                       1'b0, int'(tj.wsub)));
          end
          issues++;
          macs += longint'(filters);
        end
      end
    end
    u_array.set_job(job, int'(tj.half), issues, tj.unit_open, block_held(layer, block), after_job);
    expected_macs[job] = macs;
  endtask

  // FC: every event of the input list whose index is below fc_inputs, with its pointer word and slot.
  task automatic expect_fc(layer_t layer, int job, cmb_tile_job_t tj);
    int issues;
    issues = 0;
    foreach (ev_row[n]) begin
      longint index;
      int pointer;
      int slot;
      index = (longint'(ev_row[n]) * layer.in_w + longint'(ev_col[n])) * layer.in_c + longint'(ev_chan[n]);
      if (index >= longint'(layer.fc_inputs)) continue;
      pointer = (layer.fc_ptr_base + int'(index / 8)) % 256;
      slot    = int'(index % 8);
      u_array.add_expected(job, u_array.make_key(int'(tj.half), slot, 0, 0, pointer, ev_value[n], 0, 0, 1'b1,
                                                 int'(tj.wsub)));
      issues++;
    end
    u_array.set_job(job, int'(tj.half), issues);
    expected_macs[job] = 0;
  endtask

  task automatic expect_job(layer_t layer, int job, int block, cmb_tile_job_t tj);
    bit issued[int];
    int row_end;
    longint macs;
    if (layer.mode == MODE_PW) begin
      expect_pw(layer, job, block, tj);
      return;
    end
    if (layer.mode == MODE_FC) begin
      expect_fc(layer, job, tj);
      return;
    end
    macs = 0;
    row_end = int'(tj.rows) + (tj.spill ? layer.k - 1 : 0);
    for (int r = 0; r < row_end; r++) begin
      int oy;
      int half;
      int local_row;
      int epoch;
      oy = int'(tj.out_row) + r;
      if (oy >= layer.out_h) break;
      if (r < int'(tj.rows)) begin
        half      = int'(tj.half);
        local_row = r;
        epoch     = job;
      end else begin
        half      = 1 - int'(tj.half);
        local_row = r - layer.tile_h;
        epoch     = job + 1;
      end
      for (int cl = 0; cl < int'(tj.cols); cl++) begin
        int ox;
        ox = int'(tj.out_col) + cl;
        if (ox >= layer.out_w) break;
        for (int ky = 0; ky < layer.k; ky++) begin
          for (int kx = 0; kx < layer.k; kx++) begin
            int y;
            int x;
            y = oy * layer.stride - layer.pad + ky - int'(tj.frame_row);
            x = ox * layer.stride - layer.pad + kx - int'(tj.frame_col);
            if (y < 0 || y >= FRAME_ROWS || x < 0 || x >= FRAME_COLS) continue;
            for (int c = 0; c < layer.in_c; c++) begin
              int n;
              n = ev_at[y][x][c];
              if (n < 0 || !block_has(layer, block, c)) continue;
              for (int g = 0; g < int'(tj.groups); g++) begin
                int pass;
                int mult;
                int waddr;
                int bank;
                int addr;
                int nibble;
                pass = (ky / 3) * layer.passes_x + (kx / 3);
                mult = 3 * (ky % 3) + (kx % 3);
                waddr = (layer.weight_base + ((int'(tj.slice) * layer.groups_full + g) * layer.passes
                         + pass) * layer.channel_words + channel_word(layer, block, c)) % 256;
                bank = 3 * (local_row % 3) + (cl % 3);
                addr = ((local_row / 3) * layer.tile_w3 + cl / 3 + g * layer.group_words) % 32;
                nibble = layer.int4 ? c % 2 : 0;
                u_array.add_expected(epoch, u_array.make_key(half, bank, addr, mult, waddr, ev_value[n], 0, nibble, 1'b0,
                                                             int'(tj.wsub)));
                issued[(n*16+g)*16+pass] = 1'b1;
                macs += longint'(group_filters(layer, int'(tj.slice), g));
              end
            end
          end
        end
      end
    end
    u_array.set_job(job, int'(tj.half), issued.size(), tj.unit_open, block_held(layer, block), after_job);
    expected_macs[job] = macs;
  endtask

  // MONITOR
  int        jobs_done;
  int        jobs_taken;
  int        tokens_seen;
  longint    macs_seen                                                 [int];
  int        stall_hazard_total;
  int        stall_weight_total;
  int        stall_input_total;
  int        stall_block_total;
  int        events_total;
  int        progress;  // handshakes and releases seen
  int        loaded_events;  // buffer events times sweeps of the layer
  bit        monitor_skip;
  int        prev_event;
  bit        prev_token;
  int        prev_job;
  bit        prev_any_busy;
  bit        prev_not_ready;
  bit        prev_active;
  bit        prev_block_wait;  // the dispatcher had issued everything and a block was loading
  int        layer_jobs_taken;
  bit        busy_seen                                                 [     2];
  bit        job_active;
  longint    macs_layer;
  int        unit_issue_cycles;  // group issues of events
  int        monitor_cycles;
  int        first_issue_cycle;
  int        last_issue_cycle;
  cmb_mode_e layer_mode;
  int        unit_tokens                                               [NUM_PE];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      monitor_skip = 1'b1;
      busy_seen[0] = 1'b0;
      busy_seen[1] = 1'b0;
      job_active   = 1'b0;
      prev_event   = 0;
      prev_token   = 1'b0;
      prev_block_wait = 1'b0;
    end else begin
      int event_now;
      bit token_now;
      int group_tokens;
      bit finished;
      // Every job taken has passed its token, in PW through every group.
      finished = !job_active;
      if (layer_mode == MODE_PW) begin
        finished = 1'b1;
        for (int u = 0; u < u_array.unit_count(); u++) begin
          if (unit_tokens[u] != layer_jobs_taken) finished = 1'b0;
        end
      end
      // Event issues are counted per unit: every PE, or one PW group.
      event_now    = 0;
      token_now    = 1'b0;
      group_tokens = 0;
      for (int u = 0; u < u_array.unit_count(); u++) begin
        int p;
        p = u_array.unit_first(u);
        if (issue.valid[p] && issue.ready[p]) begin
          if (issue.item[p].token) begin
            group_tokens++;
            if (layer_mode == MODE_PW && !monitor_skip && jobs_done <= unit_tokens[u]) begin
              fail($sformatf("group %0d passed the token of job %0d before its done", u, unit_tokens[u]));
            end
            unit_tokens[u]++;
          end else begin
            event_now++;
          end
        end
      end
      if (layer_mode != MODE_PW) begin
        token_now = (group_tokens != 0);
      end
      if (!monitor_skip) begin
        // In PW the token enters the group queues inside the dispatcher, so done comes before
        // any group passes it on.
        if (layer_mode != MODE_PW && tile.done !== prev_token) fail("done does not follow the token issue");
        if (tile.stat_events !== 5'(prev_event)) fail("stat_events does not follow the event issues");
        if (tile.stat_events != '0) begin
          macs_seen[prev_job] += longint'(tile.stat_macs);
          macs_layer += longint'(tile.stat_macs);
        end else if (tile.stat_macs != '0) begin
          fail("stat_macs without an event");
        end
        if (tile.stat_stall_hazard && !prev_any_busy && layer_mode != MODE_PW) fail("hazard stall with no busy half");
        if (tile.stat_stall_weight && !prev_not_ready) fail("weight stall with every PE ready");
        if (tile.stat_stall_input && !prev_active) fail("input stall with no job");
        if (tile.stat_stall_hazard && tile.stat_stall_weight && layer_mode != MODE_PW) begin
          fail("hazard and weight stall together");
        end
        stall_hazard_total += int'(tile.stat_stall_hazard);
        stall_weight_total += int'(tile.stat_stall_weight);
        stall_input_total += int'(tile.stat_stall_input);
        if (tile.stat_stall_block !== prev_block_wait) begin
          fail($sformatf("stat_stall_block %b, expected %b", tile.stat_stall_block, prev_block_wait));
        end
        stall_block_total += int'(tile.stat_stall_block);
      end
      if (tile.done) jobs_done++;
      monitor_skip   = 1'b0;
      prev_event     = event_now;
      prev_token     = token_now;
      prev_job       = tokens_seen;
      prev_any_busy  = busy_seen[0] || busy_seen[1];
      prev_not_ready = (issue.ready != '1);
      prev_active    = job_active;
      prev_block_wait = tile.block_wait && !tile.job_valid && finished;
      events_total += event_now;
      monitor_cycles++;
      if (event_now != 0) begin
        unit_issue_cycles += event_now;
        if (first_issue_cycle < 0) first_issue_cycle = monitor_cycles;
        last_issue_cycle = monitor_cycles;
      end
      if (issue.valid != '0 || hazard.release_half != '0 || (buf_rd.valid && buf_rd.ready)) progress++;
      if (tile.job_valid && tile.job_ready) begin
        job_active = 1'b1;
        jobs_taken++;
        layer_jobs_taken++;
      end
      if (token_now) begin
        tokens_seen++;
        busy_seen[issue.item[0].token_half] = 1'b1;
        job_active = 1'b0;
      end
      for (int h = 0; h < 2; h++) begin
        if (hazard.release_half[h]) busy_seen[h] = 1'b0;
      end
    end
  end

  // DRIVER
  int   run_cycles;
  int   idle_cycles;
  int   last_progress;
  bit   aborted;
  run_t run;

  task automatic apply_models(run_t settings);
    u_array.ready_percent  = settings.ready_percent;
    u_array.latency_min    = settings.latency_min;
    u_array.latency_max    = settings.latency_max;
    u_array.retire_lag_max = settings.retire_lag_max;
    u_array.fire_delay_min = settings.fire_delay_min;
    u_array.fire_delay_max = settings.fire_delay_max;
    u_ebank.gap_percent    = settings.gap_percent;
    u_array.queue_depth    = settings.queue_depth;
    for (int p = 0; p < NUM_PE; p++) begin
      u_array.pe_interval[p] = (p == settings.slow_pe) ? settings.slow_interval : 1;
    end
  endtask

  function automatic run_t default_run();
    run_t settings;
    settings.ready_percent    = 100;
    settings.gap_percent      = 0;
    settings.latency_min      = 3;
    settings.latency_max      = 6;
    settings.retire_lag_max   = 4;
    settings.fire_delay_min   = 1;
    settings.fire_delay_max   = 8;
    settings.abort_after      = -1;
    settings.abort_with_reset = 1'b0;
    settings.reset_cycles     = 3;
    settings.take_at_once     = 1'b0;
    settings.queue_depth      = 8;
    settings.slow_pe          = -1;
    settings.slow_interval    = 1;
    return settings;
  endfunction

  // One clock, ending on the falling edge, where the outputs of the cycle have settled and new
  // inputs are seen at the next rising edge. An aborted run is flushed or reset in the cycle of a
  // buffer read grant, so that read returns after the flush. A run that makes no progress for
  // STALL_LIMIT cycles has hung and is ended by a reset, and so is one that keeps moving but runs
  // past RUN_LIMIT cycles, because activity alone does not mean it will end.
  task automatic tick();
    @(negedge clk);
    run_cycles++;
    if (progress != last_progress) begin
      last_progress = progress;
      idle_cycles   = 0;
    end else begin
      idle_cycles++;
    end
    if (!aborted && run_cycles > RUN_LIMIT) begin
      fail($sformatf("run past %0d cycles: %0d jobs done, %0d tokens", RUN_LIMIT, jobs_done,
                     tokens_seen));
      abort(1'b1);
    end else if (!aborted && idle_cycles > STALL_LIMIT) begin
      fail($sformatf(
           "hang after %0d cycles: %0d jobs done, %0d tokens, %0d halves released",
           run_cycles,
           jobs_done,
           tokens_seen,
           u_array.releases
           ));
      abort(1'b1);
    end else if (!aborted && run.abort_after >= 0 && run_cycles >= run.abort_after
                 && ((buf_rd.valid && buf_rd.ready) || run_cycles >= run.abort_after + 100)) begin
      abort(run.abort_with_reset);
    end
  endtask

  // Returns in the first cycle after the flush or reset, when a job may be offered.
  task automatic abort(bit with_reset);
    aborted         = 1'b1;
    tile.job_valid  = 1'b0;
    tile.block_wait = 1'b0;
    if (with_reset) begin
      rst_n = 1'b0;
      repeat (run.reset_cycles) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      flush = 1'b1;
    end
    @(negedge clk);
    flush = 1'b0;
    restart_scoreboard();
  endtask

  task automatic restart_scoreboard();
    u_array.clear();
    expected_macs.delete();
    macs_seen.delete();
    tokens_seen       = 0;
    jobs_done         = 0;
    layer_jobs_taken  = 0;
    macs_layer        = 0;
    unit_issue_cycles = 0;
    first_issue_cycle = -1;
    last_issue_cycle  = -1;
    for (int u = 0; u < NUM_PE; u++) unit_tokens[u] = 0;
  endtask

  task automatic set_layer(layer_t layer);
    cmb_desc_t d;
    cmb_geom_t g;
    d              = '0;
    d.ctrl.mode    = layer.mode;
    d.ctrl.int4    = layer.int4;
    d.ctrl.pool    = layer.pool2 ? POOL_2X2 : (layer.pool3 ? POOL_3X3 : POOL_NONE);
    d.groups_e     = 3'(layer.groups_e);
    d.groups_g     = 5'(layer.groups_g);
    d.pe_filters   = 6'(layer.pe_filters);
    d.fc_inputs    = 32'(layer.fc_inputs);
    d.fc_ptr_base  = 8'(layer.fc_ptr_base);
    d.ctrl.ksize   = 3'(layer.k);
    d.ctrl.stride2 = (layer.stride == 2);
    d.ctrl.pad     = 2'(layer.pad);
    d.ctrl.carry   = layer.carry;
    d.in_h         = 16'(layer.in_h);
    d.in_w         = 16'(layer.in_w);
    d.in_c         = 16'(layer.in_c);
    d.out_c        = 16'(layer.out_c);
    d.out_h        = 16'(layer.out_h);
    d.out_w        = 16'(layer.out_w);
    d.tile_h       = 8'(layer.tile_h);
    d.tile_w       = 8'(layer.tile_w);
    d.weight_base  = 8'(layer.weight_base);
    d.weight_sub   = 1'($urandom_range(1));
    g              = '0;
    g.passes       = 4'(layer.passes);
    g.passes_x     = 2'(layer.passes_x);
    g.slices       = 8'(layer.slices);
    g.groups       = 4'(layer.groups_full);
    g.groups_last  = 4'(slice_groups(layer, layer.slices - 1));
    g.tile_w3      = 6'(layer.tile_w3);
    g.group_words  = ACC_AW'(layer.group_words);
    g.strips       = 16'(ceil_div(layer.out_w, layer.tile_w));
    g.tiles        = 16'(ceil_div(layer.out_h, layer.tile_h));
    if (layer.mode != MODE_CONV) begin
      g.groups      = 4'd1;
      g.groups_last = 4'd1;
    end
    desc              = d;
    geom              = g;
    layer_mode        = layer.mode;
    u_array.mode      = int'(layer.mode);
    u_array.groups    = (layer.mode == MODE_PW) ? layer.groups_e : 1;
    u_array.group_pes = (layer.mode == MODE_PW) ? layer.groups_g : NUM_PE;
    u_array.mults     = (layer.mode == MODE_PW) ? ceil_div(layer.pe_filters, 4) : MULTS;
  endtask

  // Runs every work unit of a layer, strip by strip, tile by tile and slice by slice, and waits
  // until every half has fired. The first job is offered in the first cycle of the call.
  task automatic run_layer(layer_t layer, run_t settings);
    int job;
    int unit;
    int unit_last_job[$];
    int buffer_bank[2];
    int first_half;

    derive(layer);
    if (!layer_fits(layer)) begin
      fail($sformatf("%s: scenario breaks a limit of the design", layer.name));
      return;
    end
    run         = settings;
    run_cycles  = 0;
    idle_cycles = 0;
    aborted     = 1'b0;
    apply_models(settings);
    set_layer(layer);
    make_input(layer);
    restart_scoreboard();
    loaded_events  = 0;

    buffer_bank[0] = rand_range(0, EVT_BANKS - (2 << layer.banks_log2));
    buffer_bank[1] = buffer_bank[0] + (1 << layer.banks_log2);
    first_half     = (layer.mode == MODE_FC) ? 0 : int'($urandom_range(1));
    job            = 0;
    unit           = 0;

    for (int x0 = 0; x0 < layer.out_w && !aborted; x0 += layer.tile_w) begin
      for (int t = 0; t * layer.tile_h < layer.out_h && !aborted; t++) begin
        for (int s = 0; s < layer.slices && !aborted; s++) begin
          cmb_tile_job_t tj;
          int frame_row;
          int frame_col;
          int rows;
          int cols;
          int out_row;
          int out_col;
          int taken_before;

          rows = min_int(layer.tile_h, layer.out_h - t * layer.tile_h);
          cols = min_int(layer.tile_w, layer.out_w - x0);
          if (layer.carry && t == layer.empty_tile) begin
            for (int y = 0; y < layer.in_h; y++) begin
              if (carry_tile(layer, y) == t) begin
                for (int x = 0; x < layer.in_w; x++) begin
                  for (int c = 0; c < MAX_C; c++) begin
                    act[y][x][c] = '0;
                  end
                end
              end
            end
          end
          // 3x3 pooling adds a conv row above and a column left of every tile but the first
          out_row = t * layer.tile_h;
          out_col = x0;
          if (layer.pool3 && t > 0) begin
            out_row--;
            rows++;
          end
          if (layer.pool3 && x0 > 0) begin
            out_col--;
            cols++;
          end
          load_tile(layer, t, out_row, rows, out_col, cols, frame_row, frame_col);

          // the buffer of unit n is free once the jobs of unit n - 2 are done
          while (jobs_done < job - 1 && !aborted) tick();
          if (aborted) break;
          write_buffer(unit % 2, buffer_bank[unit%2], layer.banks_log2);

          for (int block = 0; block < max_int(layer.blocks, 1) && !aborted; block++) begin
            // A later block waits until the one before has drained from its half.
            if (block > 0) begin
              while ((jobs_done < job || !tile.drained[(first_half + unit) % 2]) && !aborted) tick();
              if (aborted) break;
            end

            // With an odd number of blocks, block 0 goes into the sub-bank of the job before it. As in
            // the design, its load waits until that job is done and its half has drained or fired.
            if (layer.blocks % 2 == 1 && block == 0 && job > 0) begin
              tile.block_wait = 1'b1;
              while ((jobs_done < job || !(tile.drained[(first_half + unit - 1) % 2]
                                           || u_array.job_released.exists(job - 1))) && !aborted) tick();
              if (aborted) break;
            end

            // The next block of a streamed layer ends its load before its job is offered.
            if (layer.blocks > 0 && job > 0) begin
              tile.block_wait = 1'b1;
              repeat ($urandom_range(1, 6)) tick();
              tile.block_wait = 1'b0;
              if (aborted) break;
            end

            tj                = '0;
            tj.half           = 1'((first_half + unit) % 2);
            tj.first_of_layer = (job == 0);
            tj.buf_bank       = EVT_BANK_W'(buffer_bank[unit%2]);
            tj.buf_banks_log2 = 3'(layer.banks_log2);
            tj.events         = 16'(ev_row.size());
            tj.frame_row      = 16'(frame_row);
            tj.frame_col      = 16'(frame_col);
            tj.out_row        = 16'(out_row);
            tj.out_col        = 16'(out_col);
            tj.rows           = 8'(rows);
            tj.cols           = 8'(cols);
            tj.slice          = 8'(s);
            tj.groups         = (layer.mode == MODE_CONV) ? 4'(slice_groups(layer, s)) : 4'd1;
            tj.spill          = layer.carry;
            tj.wsub           = desc.weight_sub ^ 1'(block % 2);
            if (layer.blocks > 0) begin
              tj.block_first    = 12'(block * layer.block_channels);
              tj.block_channels = 12'(layer.block_channels);
              tj.unit_open      = (block > 0);
            end
            after_job = (unit >= 2) ? unit_last_job[unit-2] : -1;
            expect_job(layer, job, block, tj);

            loaded_events += ev_row.size() * int'(tj.groups) * layer.passes;
            tile.job       = tj;
            tile.job_valid = 1'b1;
            taken_before   = jobs_taken;
            tick();
            if (job == 0 && settings.take_at_once && jobs_taken == taken_before) begin
              fail($sformatf("%s: first job not taken in the first cycle", layer.name));
            end
            while (jobs_taken == taken_before && !aborted) tick();
            tile.job_valid = 1'b0;
            // the following block often starts to load while this one runs
            tile.block_wait = (layer.blocks > 0) && ($urandom_range(1) == 1);
            job++;
          end
          unit_last_job.push_back(job - 1);
          unit++;
        end
      end
    end

    tile.block_wait = 1'b0;
    while ((jobs_done < job || u_array.releases < unit) && !aborted) begin
      tick();
    end
    if (aborted) return;

    // checks of the whole layer
    if (u_array.expected_size.exists(job) && u_array.expected_size[job] != 0) begin
      fail($sformatf("%s: carry into a tile that does not exist", layer.name));
    end
    if (u_array.actual.size() != 0) begin
      fail($sformatf("%s: %0d updates left unfired", layer.name, u_array.actual.size()));
    end
    // PW groups run in different jobs at a time, so their MACs are compared over the layer.
    if (layer.mode == MODE_PW) begin
      longint total;
      total = 0;
      for (int j = 0; j < job; j++) total += expected_macs[j];
      if (macs_layer != total) begin
        fail($sformatf("%s: layer counted %0d MACs, expected %0d", layer.name, macs_layer, total));
      end
    end
    for (int j = 0; j < job && layer.mode != MODE_PW; j++) begin
      longint seen;
      seen = macs_seen.exists(j) ? macs_seen[j] : 0;
      if (seen != expected_macs[j]) begin
        fail($sformatf("%s: job %0d counted %0d MACs, expected %0d", layer.name, j, seen, expected_macs[j]));
      end
    end
    repeat (3) @(negedge clk);
    if (tile.job_ready !== 1'b1 || hazard.fire_ready !== 2'b00) begin
      fail($sformatf(
           "%s: not idle at the end (job_ready %b, fire_ready %b)", layer.name, tile.job_ready, hazard.fire_ready));
    end
  endtask

  // SCENARIOS
  function automatic layer_t base_layer(string name);
    layer_t layer;
    layer.name        = name;
    layer.k           = 3;
    layer.stride      = 1;
    layer.pad         = 1;
    layer.in_h        = 12;
    layer.in_w        = 20;
    layer.in_c        = 4;
    layer.out_c       = GROUP_FILTERS;
    layer.tile_h      = 5;
    layer.tile_w      = 9;
    layer.carry       = 1'b0;
    layer.band_extra  = 0;
    layer.density     = 30;
    layer.weight_base = 17;
    layer.banks_log2  = 1;
    layer.empty_tile  = -1;
    layer.mode        = MODE_CONV;
    layer.int4        = 1'b0;
    layer.groups_e    = 1;
    layer.groups_g    = NUM_PE;
    layer.pe_filters  = CH_PER_PE;
    layer.pool2       = 1'b0;
    layer.pool3       = 1'b0;
    layer.fc_inputs   = 0;
    layer.fc_ptr_base = 0;
    layer.blocks         = 0;
    layer.block_channels = 0;
    return layer;
  endfunction

  task automatic finish_scenario(string name, int errors_before, bit extra_ok, string extra_text);
    int new_errors;
    new_errors = total_errors() - errors_before;
    if (!extra_ok) begin
      fail($sformatf("%s: %s", name, extra_text));
      new_errors++;
    end
    if (new_errors == 0) begin
      passed++;
      $display("PASS %s (%0d updates checked)", name, u_array.updates_checked);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, new_errors);
    end
  endtask

  string only;  // +SCENARIO=name runs that scenario alone

  // Further needs of the next scenario, cleared after it.
  int need_backlog;  // operations queued in one PE when a token is sent
  int need_units;  // group issues and retires in one cycle
  int need_busy_percent;  // group issue cycles between the first and the last issue

  task automatic scenario(layer_t layer, run_t settings, bit need_hazard_stall, bit need_weight_stall,
                          bit need_input_stall, bit need_drop);
    int errors_at_start;
    int events_before;
    int stall_hazard_before;
    int stall_weight_before;
    int stall_input_before;
    int stall_block_before;
    int jobs_before;
    bit ok;
    string why;
    if (only != "" && only != layer.name) begin
      need_backlog      = 0;
      need_units        = 0;
      need_busy_percent = 0;
      return;
    end
    errors_at_start         = total_errors();
    events_before           = events_total;
    stall_hazard_before     = stall_hazard_total;
    stall_weight_before     = stall_weight_total;
    stall_input_before      = stall_input_total;
    stall_block_before      = stall_block_total;
    jobs_before             = jobs_taken;
    u_array.updates_checked = 0;
    run_layer(layer, settings);
    ok  = 1'b1;
    why = "";
    if (need_hazard_stall && stall_hazard_total == stall_hazard_before) begin
      ok  = 1'b0;
      why = "no event waited for a busy half";
    end
    if (need_weight_stall && stall_weight_total == stall_weight_before) begin
      ok  = 1'b0;
      why = "no issue waited for the stager";
    end
    if (need_input_stall && stall_input_total == stall_input_before) begin
      ok  = 1'b0;
      why = "no wait for buffer words";
    end
    if (layer.blocks > 0 && !aborted && jobs_taken - jobs_before > 1 && stall_block_total == stall_block_before) begin
      ok  = 1'b0;
      why = "no wait for a weight block";
    end
    if (layer.blocks == 0 && stall_block_total != stall_block_before) begin
      ok  = 1'b0;
      why = "a block wait in a layer with resident weights";
    end
    if (need_drop && events_total - events_before >= loaded_events) begin
      ok  = 1'b0;
      why = "no event was dropped";
    end
    if (u_array.max_backlog_at_token < need_backlog) begin
      ok  = 1'b0;
      why = $sformatf("a PE held at most %0d operations when a token was sent", u_array.max_backlog_at_token);
    end
    if (u_array.max_units_per_cycle < need_units) begin
      ok  = 1'b0;
      why = $sformatf("at most %0d groups issued in one cycle", u_array.max_units_per_cycle);
    end
    if (u_array.max_retires_per_cycle < need_units) begin
      ok  = 1'b0;
      why = $sformatf("at most %0d retires in one cycle", u_array.max_retires_per_cycle);
    end
    if (need_busy_percent > 0) begin
      int span;
      int percent;
      span    = last_issue_cycle - first_issue_cycle + 1;
      percent = (span > 0) ? (100 * unit_issue_cycles) / (span * layer.groups_e) : 0;
      $display("%s: %0d group issues in %0d cycles, groups busy %0d %%", layer.name, unit_issue_cycles, span, percent);
      if (percent < need_busy_percent) begin
        ok  = 1'b0;
        why = $sformatf("groups busy %0d %% of the cycles, below %0d %%", percent, need_busy_percent);
      end
    end
    need_backlog      = 0;
    need_units        = 0;
    need_busy_percent = 0;
    finish_scenario(layer.name, errors_at_start, ok, why);
  endtask

  function automatic layer_t pw_layer(string name, int groups_e, int groups_g, int pe_filters);
    layer_t layer;
    layer            = base_layer(name);
    layer.mode       = MODE_PW;
    layer.k          = 1;
    layer.pad        = 0;
    layer.groups_e   = min_int(groups_e, NUM_PE);
    layer.groups_g   = min_int(groups_g, NUM_PE / layer.groups_e);
    layer.pe_filters = pe_filters;
    layer.in_h       = 9;
    layer.in_w       = 14;
    layer.in_c       = 20;
    layer.out_c      = layer.groups_g * pe_filters;
    layer.tile_h     = 3;
    layer.tile_w     = 7;
    layer.density    = 40;
    return layer;
  endfunction

  function automatic layer_t fc_layer(string name);
    layer_t layer;
    layer             = base_layer(name);
    layer.mode        = MODE_FC;
    layer.k           = 1;
    layer.pad         = 0;
    layer.in_h        = 3;
    layer.in_w        = 5;
    layer.in_c        = 24;
    layer.out_c       = 100;
    layer.density     = 40;
    layer.fc_inputs   = layer.in_h * layer.in_w * layer.in_c;
    layer.fc_ptr_base = 30;
    return layer;
  endfunction

  initial begin
    layer_t layer;
    run_t   settings;
    int     seed_errors;

    if (!$value$plusargs("SCENARIO=%s", only)) only = "";
    ev_at_clear       = 1'b0;
    monitor_cycles    = 0;
    need_backlog      = 0;
    need_units        = 0;
    need_busy_percent = 0;
    errors            = 0;
    passed            = 0;
    failed            = 0;
    rst_n             = 1'b0;
    flush             = 1'b0;
    tile.job_valid    = 1'b0;
    tile.block_wait   = 1'b0;
    tile.job          = '0;
    desc              = '0;
    geom              = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // interior, tile edges and padded borders, halo tiling over two strips
    layer = base_layer("halo_3x3");
    scenario(layer, default_run(), 0, 0, 0, 0);

    // stride 2 with a wide right band: those events reach nothing
    layer            = base_layer("stride2_drop");
    layer.stride     = 2;
    layer.in_h       = 17;
    layer.in_w       = 23;
    layer.tile_h     = 4;
    layer.tile_w     = 5;
    layer.band_extra = 2;
    layer.density    = 40;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // 5x5 as four passes
    layer        = base_layer("k5_passes");
    layer.k      = 5;
    layer.pad    = 2;
    layer.in_h   = 14;
    layer.in_w   = 16;
    layer.tile_h = 6;
    layer.tile_w = 8;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // 7x7 stride 2 as nine passes
    layer        = base_layer("k7_stride2");
    layer.k      = 7;
    layer.stride = 2;
    layer.pad    = 3;
    layer.in_h   = 19;
    layer.in_w   = 21;
    layer.tile_h = 4;
    layer.tile_w = 6;
    layer.in_c   = 2;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // INT4 weight words with an odd channel count over two groups and four passes
    layer        = base_layer("conv_int4");
    layer.int4   = 1'b1;
    layer.k      = 5;
    layer.pad    = 2;
    layer.in_c   = 7;
    layer.out_c  = GROUP_FILTERS + 9;
    layer.tile_h = 4;
    layer.tile_w = 6;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // two filter groups, the second one partly filled
    layer        = base_layer("two_groups");
    layer.out_c  = GROUP_FILTERS + GROUP_FILTERS / 2 + 3;
    layer.tile_h = 6;
    layer.tile_w = 7;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // two slices, the first with nine groups on a small tile
    layer             = base_layer("two_slices");
    layer.out_c       = SLICE_CH + GROUP_FILTERS + 5;
    layer.in_h        = 7;
    layer.in_w        = 8;
    layer.tile_h      = 3;
    layer.tile_w      = 3;
    layer.in_c        = 3;
    layer.weight_base = 3;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // eventless jobs only: every half still fires
    layer         = base_layer("eventless");
    layer.density = 0;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // carry over one strip of 3-row tiles, with an eventless tile in the middle
    layer            = base_layer("carry");
    layer.carry      = 1'b1;
    layer.in_h       = 15;
    layer.in_w       = 24;
    layer.tile_h     = 3;
    layer.tile_w     = 24;
    layer.empty_tile = 2;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // carry with slow fire: events of the last rows wait for the release of their half
    layer                   = base_layer("carry_wait");
    layer.carry             = 1'b1;
    layer.in_h              = 12;
    layer.in_w              = 16;
    layer.tile_h            = 3;
    layer.tile_w            = 16;
    settings                = default_run();
    settings.fire_delay_min = 150;
    settings.fire_delay_max = 300;
    scenario(layer, settings, 1, 0, 0, 0);

    // carry with 5x5 stride 2 and six-row tiles
    layer        = base_layer("carry_k5_stride2");
    layer.carry  = 1'b1;
    layer.k      = 5;
    layer.stride = 2;
    layer.pad    = 2;
    layer.in_h   = 30;
    layer.in_w   = 18;
    layer.tile_h = 6;
    layer.tile_w = 9;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // stager backpressure and bank conflicts
    layer                  = base_layer("backpressure");
    layer.carry            = 1'b1;
    layer.tile_h           = 3;
    layer.tile_w           = 10;
    layer.banks_log2       = 2;
    settings               = default_run();
    settings.ready_percent = 96;
    settings.gap_percent   = 60;
    settings.latency_max   = 20;
    scenario(layer, settings, 0, 1, 1, 0);

    // flush in mid-traffic, then a job in the first cycle after it
    layer                = base_layer("flush_mid");
    layer.carry          = 1'b1;
    layer.tile_h         = 3;
    layer.tile_w         = 20;
    settings             = default_run();
    settings.abort_after = 150;
    settings.gap_percent = 20;
    seed_errors          = total_errors();
    run_layer(layer, settings);
    layer.name            = "after_flush";
    settings              = default_run();
    settings.take_at_once = 1'b1;
    scenario(layer, settings, 0, 0, 0, 0);
    finish_scenario("flush_mid", seed_errors, 1, "");

    // reset in mid-traffic, then a job in the first cycle after it
    layer                     = base_layer("reset_mid");
    layer.carry               = 1'b1;
    layer.tile_h              = 3;
    layer.tile_w              = 20;
    settings                  = default_run();
    settings.abort_after      = 220;
    settings.abort_with_reset = 1'b1;
    seed_errors               = total_errors();
    run_layer(layer, settings);
    layer.name            = "after_reset";
    settings              = default_run();
    settings.take_at_once = 1'b1;
    scenario(layer, settings, 0, 0, 0, 0);
    finish_scenario("reset_mid", seed_errors, 1, "");

    // reset of one cycle in the middle of a PW layer, whose job record resets to CONV
    layer                     = pw_layer("reset_one_cycle", 2, NUM_PE / 2, 12);
    settings                  = default_run();
    settings.abort_after      = 120;
    settings.abort_with_reset = 1'b1;
    settings.reset_cycles     = 1;
    seed_errors               = total_errors();
    run_layer(layer, settings);
    layer.name            = "after_short_reset";
    settings              = default_run();
    settings.take_at_once = 1'b1;
    scenario(layer, settings, 0, 0, 0, 0);
    finish_scenario("reset_one_cycle", seed_errors, 1, "");

    // PW: one group of every PE, filters of the last PE partly missing
    layer       = pw_layer("pw_e1", 1, NUM_PE, CH_PER_PE);
    layer.out_c = layer.out_c - 5;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW 3x3 pooling with one group: tiles but the first take a row above and a column left
    layer        = pw_layer("pw_pool3", 1, NUM_PE, 24);
    layer.pool3  = 1'b1;
    layer.in_h   = 11;
    layer.in_w   = 13;
    layer.tile_h = 4;
    layer.tile_w = 4;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW stride 2 with extra right columns: odd rows and columns and the band reach nothing
    layer            = pw_layer("pw_e2_stride2", 2, NUM_PE / 2, 20);
    layer.stride     = 2;
    layer.in_h       = 13;
    layer.in_w       = 19;
    layer.band_extra = 1;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // PW three slices, the last one partly filled, and tiles with a short last strip
    layer        = pw_layer("pw_e3_slices", 3, 5, 12);
    layer.out_c  = 2 * layer.groups_g * layer.pe_filters + 17;
    layer.in_w   = 16;
    layer.tile_w = 6;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW INT4 with an odd channel count and a lane-partial last multiplier
    layer             = pw_layer("pw_e4_int4", 4, 4, 9);
    layer.int4        = 1'b1;
    layer.in_c        = 21;
    layer.out_c       = 2 * layer.groups_g * layer.pe_filters - 3;
    layer.weight_base = 200;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW 2x2 pooling: whole windows dealt to the groups
    layer        = pw_layer("pw_pool2", 3, 5, 32);
    layer.pool2  = 1'b1;
    layer.in_h   = 10;
    layer.in_w   = 15;
    layer.tile_h = 4;
    layer.tile_w = 6;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW 2x2 pooling with stride 2 and INT4
    layer        = pw_layer("pw_pool2_stride2", 2, 3, 7);
    layer.pool2  = 1'b1;
    layer.int4   = 1'b1;
    layer.stride = 2;
    layer.in_h   = 17;
    layer.in_w   = 21;
    layer.tile_h = 2;
    layer.tile_w = 8;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // PW with slow fire, random stager ready and lagging writes: words wait for their half
    // before the queues while several groups issue and retire in one cycle
    layer                   = pw_layer("pw_hazard", 4, 4, 16);
    layer.in_c              = 32;
    layer.in_h              = 8;
    layer.in_w              = 12;
    layer.tile_h            = 2;
    layer.tile_w            = 12;
    settings                = default_run();
    settings.ready_percent  = 90;
    settings.retire_lag_max = 10;
    settings.fire_delay_min = 150;
    settings.fire_delay_max = 300;
    need_units              = min_int(3, NUM_PE);
    scenario(layer, settings, 1, 1, 0, 0);

    // PW stager backpressure and bank grant gaps
    layer                  = pw_layer("pw_backpressure", 3, 5, 32);
    layer.banks_log2       = 2;
    settings               = default_run();
    settings.ready_percent = 92;
    settings.gap_percent   = 50;
    settings.latency_max   = 20;
    scenario(layer, settings, 0, 1, 1, 0);

    // PW 64 to 160 channels at half density: three groups must issue nearly every cycle
    layer            = pw_layer("pw_throughput", 3, 5, 32);
    layer.in_c       = 64;
    layer.in_h       = 12;
    layer.in_w       = 28;
    layer.tile_h     = 3;
    layer.tile_w     = 28 * layer.groups_e / 3;
    layer.density    = 50;
    layer.banks_log2 = 2;
    if (NUM_PE >= 15) need_busy_percent = 90;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // FC: every event broadcast with its pointer word and slot
    layer = fc_layer("fc_basic");
    scenario(layer, default_run(), 0, 0, 0, 0);

    // FC indices at or above fc_inputs are dropped
    layer           = fc_layer("fc_drop");
    layer.fc_inputs = layer.fc_inputs - 37;
    scenario(layer, default_run(), 0, 0, 0, 1);

    // FC with one slow PE: it still holds 20 or more operations when the token is sent, and the
    // half must not fire before it has caught up
    layer                  = fc_layer("fc_slow_pe");
    layer.in_c             = 40;
    layer.density          = 60;
    layer.fc_inputs        = layer.in_h * layer.in_w * layer.in_c;
    settings               = default_run();
    settings.queue_depth   = 32;
    settings.slow_pe       = NUM_PE - 1;
    settings.slow_interval = 6;
    need_backlog           = 20;
    scenario(layer, settings, 0, 1, 0, 0);

    // streamed weights: three blocks, the last one short, over two filter groups and two strips
    layer                = base_layer("conv_blocks");
    layer.in_c           = 10;
    layer.blocks         = 3;
    layer.block_channels = 4;
    layer.out_c          = GROUP_FILTERS + 5;
    layer.density        = 40;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // INT4 blocks over four passes, with a last block of one channel
    layer                = base_layer("conv_blocks_int4");
    layer.int4           = 1'b1;
    layer.k              = 5;
    layer.pad            = 2;
    layer.in_c           = 9;
    layer.blocks         = 3;
    layer.block_channels = 4;
    layer.tile_h         = 4;
    layer.tile_w         = 6;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // one block per unit, so every unit reloads the sub-bank of the unit before it
    layer                = base_layer("conv_one_block");
    layer.in_c           = 3;
    layer.blocks         = 1;
    layer.block_channels = 3;
    layer.density        = 50;
    scenario(layer, default_run(), 0, 0, 0, 0);

    // PW blocks in two groups, with slow fire so that later units wait for their halves
    layer                   = pw_layer("pw_blocks", 2, 4, 8);
    layer.in_c              = 20;
    layer.blocks            = 2;
    layer.block_channels    = 12;
    layer.out_c             = 2 * layer.groups_g * layer.pe_filters - 3;
    settings                = default_run();
    settings.fire_delay_min = 30;
    settings.fire_delay_max = 60;
    scenario(layer, settings, 0, 0, 0, 0);

    // random PW and FC layers
    for (int n = 0; n < RANDOM_LAYERS; n++) begin
      int tries;
      tries = 0;
      do begin
        layer = pw_layer($sformatf("random_pw_%0d", n), rand_range(1, 4), rand_range(1, 16), rand_range(1, CH_PER_PE));
        layer.stride = rand_range(1, 2);
        layer.pool2 = ($urandom_range(3) == 0);
        layer.int4 = ($urandom_range(1) == 1);
        layer.in_h = rand_range(1, 24);
        layer.in_w = rand_range(1, 40);
        layer.in_c = rand_range(1, MAX_C);
        layer.out_c = rand_range(1, 3 * layer.groups_g * layer.pe_filters);
        layer.tile_h = layer.pool2 ? 2 * rand_range(1, 4) : rand_range(1, 8);
        layer.tile_w = layer.pool2 ? 2 * rand_range(1, 8) : rand_range(1, 24);
        layer.band_extra = rand_range(0, 1);
        layer.density = rand_range(2, 70);
        layer.weight_base = rand_range(0, 60);
        layer.banks_log2 = rand_range(0, 2);
        derive(layer);
        tries++;
      end while (!layer_fits(
        layer
      ) && tries < 1000);
      settings                = default_run();
      settings.ready_percent  = rand_range(85, 100);
      settings.gap_percent    = rand_range(0, 60);
      settings.latency_min    = rand_range(1, 4);
      settings.latency_max    = settings.latency_min + rand_range(0, 20);
      settings.retire_lag_max = rand_range(0, 12);
      settings.fire_delay_min = rand_range(1, 20);
      settings.fire_delay_max = settings.fire_delay_min + rand_range(0, 100);
      $display("%s: E %0d G %0d F %0d S %0d pool %0d int4 %0d in %0dx%0dx%0d out_c %0d tile %0dx%0d", layer.name,
               layer.groups_e, layer.groups_g, layer.pe_filters, layer.stride, layer.pool2, layer.int4, layer.in_h,
               layer.in_w, layer.in_c, layer.out_c, layer.tile_h, layer.tile_w);
      scenario(layer, settings, 0, 0, 0, 0);
      if (n % 3 == 0) begin
        layer                  = fc_layer($sformatf("random_fc_%0d", n));
        layer.in_h             = rand_range(1, 6);
        layer.in_w             = rand_range(1, 12);
        layer.in_c             = rand_range(1, MAX_C);
        layer.density          = rand_range(2, 60);
        // The pointer table ends at word 255, which bounds the inputs of a random layer.
        layer.fc_inputs        = rand_range(1, min_int(layer.in_h * layer.in_w * layer.in_c, 8 * 255));
        layer.fc_ptr_base      = rand_range(0, 255 - ceil_div(layer.fc_inputs, 8));
        settings.slow_pe       = rand_range(0, NUM_PE - 1);
        settings.slow_interval = rand_range(1, 5);
        settings.queue_depth   = rand_range(2, 24);
        scenario(layer, settings, 0, 0, 0, 0);
      end
    end

    // random layers
    for (int n = 0; n < RANDOM_LAYERS; n++) begin
      int tries;
      tries = 0;
      do begin
        layer             = base_layer($sformatf("random_%0d", n));
        layer.k           = 1 + 2 * rand_range(1, 3);
        layer.stride      = rand_range(1, 2);
        layer.pad         = rand_range(0, min_int(3, layer.k - 1));
        layer.in_h        = rand_range(layer.k, 30);
        layer.in_w        = rand_range(layer.k, 40);
        layer.in_c        = rand_range(1, 8);
        layer.out_c       = rand_range(1, 3 * GROUP_FILTERS);
        layer.carry       = ($urandom_range(1) == 1);
        layer.tile_h      = layer.carry ? 3 * rand_range(1, 3) : rand_range(1, 8);
        layer.tile_w      = rand_range(1, 24);
        layer.band_extra  = rand_range(0, 2);
        layer.density     = rand_range(2, 60);
        layer.weight_base = rand_range(0, 40);
        layer.banks_log2  = rand_range(0, 2);
        layer.int4        = ($urandom_range(3) == 0);
        layer.blocks      = 0;
        if (!layer.carry && $urandom_range(2) == 0) begin
          layer.block_channels = layer.int4 ? 2 * rand_range(1, 4) : rand_range(1, layer.in_c);
          layer.blocks         = ceil_div(layer.in_c, layer.block_channels);
        end
        derive(layer);
        tries++;
      end while (!layer_fits(
        layer
      ) && tries < 1000);
      settings                = default_run();
      settings.ready_percent  = rand_range(90, 100);
      settings.gap_percent    = rand_range(0, 60);
      settings.latency_min    = rand_range(1, 4);
      settings.latency_max    = settings.latency_min + rand_range(0, 20);
      settings.retire_lag_max = rand_range(0, 12);
      settings.fire_delay_min = rand_range(1, 20);
      settings.fire_delay_max = settings.fire_delay_min + rand_range(0, 100);
      $display("%s: K %0d S %0d pad %0d in %0dx%0dx%0d out_c %0d tile %0dx%0d carry %0d blocks %0d of %0d",
               layer.name, layer.k, layer.stride, layer.pad, layer.in_h, layer.in_w, layer.in_c, layer.out_c,
               layer.tile_h, layer.tile_w, layer.carry, layer.blocks, layer.block_channels);
      scenario(layer, settings, 0, 0, 0, 0);
    end

    $display("dispatch: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || total_errors() != 0) begin
      $fatal(1, "dispatch unit test failed with %0d errors", total_errors());
    end
    $finish;
  end

endmodule
