// Unit testbench of the fire unit.
module tb_fire #(
    parameter int NUM_PE = 16
);

  import cmb_pkg::*;
  import fire_tb_pkg::*;

  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int SLICE_CHANS = NUM_PE * CH_PER_PE;
  localparam int JOB_TIMEOUT = 400000;

  typedef enum int {
    PARAM_RANDOM,
    PARAM_CORNER,
    PARAM_UNIT,
    PARAM_SCALES
  } param_style_e;

  typedef enum int {
    SUMS_WIDE,
    SUMS_SMALL,
    SUMS_ZERO,
    SUMS_FULL,
    SUMS_NEGATIVE
  } sum_style_e;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  cmb_desc_t desc;
  cmb_geom_t geom;

  cmb_fire_if job ();
  cmb_wrd_if #(.NUM_PE(NUM_PE)) prm ();
  cmb_acc_rd_if #(.NUM_PE(NUM_PE)) acc_rd ();
  cmb_hazard_if #(.NUM_PE(NUM_PE)) hazard ();
  cmb_ebank_if ring_wr0 ();
  cmb_ebank_if ring_wr1 ();
  cmb_seg_if seg ();

  cmb_fire #(
      .NUM_PE(NUM_PE)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .desc    (desc),
      .geom    (geom),
      .job     (job),
      .prm     (prm),
      .acc_rd  (acc_rd),
      .hazard  (hazard),
      .ring_wr0(ring_wr0),
      .ring_wr1(ring_wr1),
      .seg     (seg)
  );

  // MODELS
  logic [1:0] fire_ready_q;

  assign hazard.fire_ready = fire_ready_q;
  assign hazard.retire     = '0;
  assign hazard.token      = '0;
  assign hazard.token_half = '0;

  fire_acc_model #(
      .NUM_PE(NUM_PE)
  ) u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .fire_ready  (fire_ready_q),
      .clear_half  (hazard.clear_half),
      .read_clear  (hazard.read_clear),
      .acc_rd      (acc_rd)
  );

  fire_wbank_model #(
      .NUM_PE(NUM_PE)
  ) u_wbank (
      .clk  (clk),
      .rst_n(rst_n),
      .prm  (prm)
  );

  fire_ring_model u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_bank      (desc.ring_bank),
      .ring_banks_log2(desc.ring_banks_log2),
      .wr0            (ring_wr0),
      .wr1            (ring_wr1)
  );

  fire_store_model u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .ring_bank      (desc.ring_bank),
      .ring_banks_log2(desc.ring_banks_log2),
      .seg            (seg)
  );

  // HAZARD MODEL
  // The half of an accepted job becomes ready after a random delay and drops when fire releases it.
  // When the job releases its half row by row, the half also drops its readiness for a few cycles
  // now and then while the job reads it, as it does while updates of the next tile are in flight,
  // and fire must pause its reads.
  int   ready_delay;
  bit   ready_pending;
  logic ready_half;
  int   expected_reads;
  int   releases;
  int   accepted_jobs;
  int   pause_left;
  int   pauses;
  bit   row_release;  // the job's half is released row by row
  int   job_rows;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fire_ready_q <= '0;
      ready_pending = 1'b0;
      releases      = 0;
      pause_left    = 0;
    end else begin
      if (job.job_valid && job.job_ready) begin
        ready_pending = 1'b1;
        ready_half    = job.job.half;
        ready_delay   = urange(0, 12);
        job_rows      = int'(job.job.rows);
        row_release   = desc.ctrl.carry && (desc.ctrl.mode == MODE_DW) && (desc.ctrl.pool != POOL_3X3)
            && (job.job.rows != 0) && (job.job.cols != 0)
            && !((desc.ctrl.pool == POOL_2X2) && (job.job.rows[0] || job.job.cols[0]));
        accepted_jobs++;
      end else if (ready_pending) begin
        if (ready_delay == 0) begin
          fire_ready_q[ready_half] <= 1'b1;
          ready_pending = 1'b0;
        end else begin
          ready_delay--;
        end
      end else if (pause_left != 0) begin
        pause_left--;
        if (pause_left == 0) fire_ready_q[ready_half] <= 1'b1;
      end else if (row_release && fire_ready_q[ready_half] && (u_acc.reads != 0)
                   && !(|hazard.release_half) && (urange(0, 15) == 0)) begin
        fire_ready_q[ready_half] <= 1'b0;
        pause_left = urange(1, 6);
        pauses++;
      end
      for (int h = 0; h < 2; h++) begin
        if (hazard.release_half[h]) begin
          releases++;
          fire_ready_q[h] <= 1'b0;
          pause_left = 0;
          if (u_acc.reads != expected_reads) begin
            fail($sformatf(
                 "half %0d released after %0d of %0d reads", h, u_acc.reads, expected_reads));
          end
          if (hazard.clear_half != (row_release ? 2'b00 : hazard.release_half)) begin
            fail($sformatf("release of half %0d clears %b", h, hazard.clear_half));
          end
          if (row_release && (expected_reads != 0) && (int'(hazard.fired_rows[h]) != job_rows)) begin
            fail($sformatf("half %0d released with %0d of %0d rows fired", h, hazard.fired_rows[h],
                           job_rows));
          end
        end
      end
      if (job.stat_stall_output) begin
        stall_cycles++;
      end
    end
  end

  // TEST PLAN
  // Each test only adds steps to the plan, and one executor runs them. The simulator inlines every
  // call of a task, so the timed tasks are kept to a few call sites.
  typedef enum int {
    STEP_LAYER,
    STEP_ERROR,
    STEP_ABORT,
    STEP_MEASURE,
    STEP_RING_START,
    STEP_RING_CHECK,
    STEP_KNOBS
  } step_kind_e;

  typedef struct {
    step_kind_e   kind;
    string        name;
    cmb_act_e     act;
    int           relu6_code;
    int           out_c;
    int           band;
    int           tile_h;
    int           tile_w;
    int           ring_bank;
    int           ring_log2;
    int           weight_sub;
    int           param_base;
    param_style_e style;
    int           layer_h;
    int           layer_w;
    sum_style_e   sums;
    int           zero_pct;
    int           arg;         // bad multiplier, abort by reset, bias style
    int           knobs[5];
    cmb_mode_e    mode;
    int           groups_e;
    int           groups_g;
    int           filters;
    cmb_pool_e    pool;
    bit           pool_avg;
    bit           chan_major;
    bit           carry;
  } step_t;

  step_t plan[$];

  function automatic step_t layer_step(
      string name, cmb_act_e act, int relu6_code, int out_c, int band, int tile_rows, int tile_cols,
      int ring_bank, int ring_log2, int weight_sub, int param_base, param_style_e style,
      int layer_h, int layer_w, sum_style_e sums, int zero_pct);
    step_t st;
    st.kind       = STEP_LAYER;
    st.name       = name;
    st.act        = act;
    st.relu6_code = relu6_code;
    st.out_c      = out_c;
    st.band       = band;
    st.tile_h     = tile_rows;
    st.tile_w     = tile_cols;
    st.ring_bank  = ring_bank;
    st.ring_log2  = ring_log2;
    st.weight_sub = weight_sub;
    st.param_base = param_base;
    st.style      = style;
    st.layer_h    = layer_h;
    st.layer_w    = layer_w;
    st.sums       = sums;
    st.zero_pct   = zero_pct;
    st.arg        = 0;
    st.knobs      = '{70, 80, 70, 20, 8};
    st.mode       = MODE_CONV;
    st.groups_e   = 1;
    st.groups_g   = 1;
    st.filters    = 1;
    st.pool       = POOL_NONE;
    st.pool_avg   = 1'b0;
    st.chan_major = 1'b0;
    st.carry      = 1'b0;
    return st;
  endfunction

  // PW, FC and pooled layers start from a conv layer step and change these fields.
  function automatic void add_pw(string name, cmb_act_e act, int out_c, int groups_e, int groups_g,
                                 int filters, int band, int tile_rows, int tile_cols, int layer_h,
                                 int layer_w, cmb_pool_e pool, bit pool_avg, sum_style_e sums);
    step_t st;
    st = layer_step(
        name,
        act,
        urange(
            1, 127
        ),
        out_c,
        band,
        tile_rows,
        tile_cols,
        8,
        2,
        urange(
            0, 1
        ),
        urange(
            0, 20
        ),
        PARAM_RANDOM,
        layer_h,
        layer_w,
        sums,
        15
    );
    st.mode = MODE_PW;
    st.groups_e = groups_e;
    st.groups_g = groups_g;
    st.filters = filters;
    st.pool = pool;
    st.pool_avg = pool_avg;
    plan.push_back(st);
  endfunction

  function automatic void add_pool(string name, cmb_act_e act, int out_c, int band, int tile_rows,
                                   int tile_cols, int layer_h, int layer_w, cmb_pool_e pool,
                                   bit pool_avg, param_style_e style, sum_style_e sums);
    step_t st;
    st = layer_step(
        name,
        act,
        urange(
            1, 127
        ),
        out_c,
        band,
        tile_rows,
        tile_cols,
        4,
        2,
        urange(
            0, 1
        ),
        urange(
            0, 20
        ),
        style,
        layer_h,
        layer_w,
        sums,
        15
    );
    st.pool = pool;
    st.pool_avg = pool_avg;
    plan.push_back(st);
  endfunction

  function automatic void add_fc(string name, cmb_act_e act, int out_c, int band,
                                 param_style_e style, sum_style_e sums);
    step_t st;
    st = layer_step(
        name,
        act,
        urange(
            1, 127
        ),
        out_c,
        band,
        1,
        1,
        8,
        3,
        urange(
            0, 1
        ),
        urange(
            0, 100
        ),
        style,
        1,
        1,
        sums,
        15
    );
    st.mode = MODE_FC;
    plan.push_back(st);
  endfunction

  function automatic void add_layer(string name, cmb_act_e act, int relu6_code, int out_c, int band,
                                    int tile_rows, int tile_cols, int ring_bank, int ring_log2,
                                    int weight_sub, int param_base, param_style_e style,
                                    int layer_h, int layer_w, sum_style_e sums, int zero_pct);
    plan.push_back(layer_step(
                   name,
                   act,
                   relu6_code,
                   out_c,
                   band,
                   tile_rows,
                   tile_cols,
                   ring_bank,
                   ring_log2,
                   weight_sub,
                   param_base,
                   style,
                   layer_h,
                   layer_w,
                   sums,
                   zero_pct
                   ));
  endfunction

  function automatic void add_step(step_kind_e kind, step_t base, int arg);
    step_t st;
    st      = base;
    st.kind = kind;
    st.arg  = arg;
    plan.push_back(st);
  endfunction

  function automatic void add_knobs(int wgt, int ring, int seg_ready, int store_delay,
                                    int free_delay);
    step_t st;
    st = layer_step("knobs", ACT_NONE, 0, 1, 0, 1, 1, 0, 0, 0, 0, PARAM_RANDOM, 1, 1, SUMS_WIDE, 0);
    st.kind = STEP_KNOBS;
    st.knobs = '{wgt, ring, seg_ready, store_delay, free_delay};
    plan.push_back(st);
  endfunction

  // CHANNEL PLACEMENT
  // CONV and DW layers share the accumulator words and parameter words of a slice and group. Lane
  // k of PE p holds filter 4 p + k in CONV mode and channel p + NUM_PE k in DW mode (section
  // Slices of the interface specification).
  function automatic bit spatial(cmb_mode_e mode);
    return (mode == MODE_CONV) || (mode == MODE_DW);
  endfunction

  function automatic int slice_chan(cmb_mode_e mode, int slice, int g, int p, int k);
    if (mode == MODE_DW) return SLICE_CHANS * slice + GROUP_CHANS * g + NUM_PE * k + p;
    return SLICE_CHANS * slice + GROUP_CHANS * g + LANES * p + k;
  endfunction

  // LAYER SET-UP
  int layer_groups;  // groups of a full slice
  int layer_slices;
  int slice_chans;
  int pw_banks;
  int fc_steps;
  int overlap;  // 3x3 pooling adds a conv row above and a column left of later tiles

  function automatic void setup_layer(step_t st);
    int tile_w3;
    int rows3;
    desc                 = '0;
    geom                 = '0;
    overlap              = (st.pool == POOL_3X3) ? 1 : 0;
    desc.ctrl.mode       = st.mode;
    desc.ctrl.ksize      = spatial(st.mode) ? 3'd3 : 3'd1;
    desc.ctrl.act        = st.act;
    desc.ctrl.relu6_code = 8'(st.relu6_code);
    desc.ctrl.pool       = st.pool;
    desc.ctrl.pool_avg   = st.pool_avg;
    desc.ctrl.chan_major = st.chan_major;
    desc.ctrl.carry      = st.carry;
    desc.out_c           = 16'(st.out_c);
    desc.out_h           = 16'(st.layer_h);
    desc.out_w           = 16'(st.layer_w);
    desc.tile_h          = 8'(st.tile_h);
    desc.tile_w          = 8'(st.tile_w);
    desc.groups_e        = 3'(st.groups_e);
    desc.groups_g        = 5'(st.groups_g);
    desc.pe_filters      = 6'(st.filters);
    desc.out_band        = 2'(st.band);
    desc.ring_bank       = 5'(st.ring_bank);
    desc.ring_banks_log2 = 3'(st.ring_log2);
    desc.weight_sub      = 1'(st.weight_sub);
    desc.param_base      = 8'(st.param_base);
    tile_w3              = (st.tile_w + overlap + 2) / 3;
    rows3                = (st.tile_h + overlap + 2) / 3;
    case (st.mode)
      MODE_PW: begin
        slice_chans  = st.groups_g * st.filters;
        layer_groups = 1;
        pw_banks     = (st.filters + 3) / 4;
      end
      MODE_FC: begin
        slice_chans  = st.out_c;
        layer_groups = 1;
        fc_steps     = (st.out_c + GROUP_CHANS - 1) / GROUP_CHANS;
      end
      default: begin
        slice_chans  = SLICE_CHANS;
        layer_groups = (st.out_c + GROUP_CHANS - 1) / GROUP_CHANS;
        if (layer_groups > MAX_GROUPS) layer_groups = MAX_GROUPS;
      end
    endcase
    layer_slices = (st.out_c + slice_chans - 1) / slice_chans;
    geom.groups = 4'(layer_groups);
    geom.slices = 8'(layer_slices);
    geom.groups_last = spatial(st.mode) ?
        4'((st.out_c - (layer_slices - 1) * SLICE_CHANS + GROUP_CHANS - 1) / GROUP_CHANS) : 4'd1;
    geom.tile_w3 = 6'(tile_w3);
    geom.group_words = 5'(rows3 * tile_w3);
    if (spatial(st.mode) && layer_groups * rows3 * tile_w3 > ACC_DEPTH) begin
      $fatal(1, "%s: tile over the accumulator capacity", st.name);
    end
    if (st.mode == MODE_PW && ((st.pool == POOL_3X3) ? (st.tile_h + 1) * (st.tile_w + 1) : pw_words(
            st.tile_h, st
        ) * ((st.pool == POOL_2X2) ? 4 : 1)) > ACC_DEPTH) begin
      $fatal(1, "%s: PW tile over the accumulator capacity", st.name);
    end
    if (max_tile_words(st.out_c, st.tile_w) > (256 << st.ring_log2)) begin
      $fatal(1, "%s: storage tile larger than the ring", st.name);
    end
    if (st.chan_major && chan_major_words(st) > (256 << st.ring_log2)) begin
      $fatal(1, "%s: channel-major row larger than the ring", st.name);
    end
    case (st.mode)
      MODE_PW: setup_pw_params(st);
      MODE_FC: setup_fc_params(st);
      default: setup_conv_params(st);
    endcase
  endfunction

  // Accumulator words (or window blocks of four) that a PW tile of the given rows uses
  function automatic int pw_words(int rows, step_t st);
    int places;
    if (st.pool == POOL_2X2) places = (rows / 2) * (st.tile_w / 2);
    else places = rows * st.tile_w;
    return (places + st.groups_e - 1) / st.groups_e;
  endfunction

  function automatic int job_pw_words(cmb_fire_job_t j);
    step_t st;
    st = layer_step("", ACT_NONE, 0, 1, 0, 1, int'(desc.tile_w), 0, 0, 0, 0, PARAM_RANDOM, 1, 1,
                    SUMS_WIDE, 0);
    st.pool = desc.ctrl.pool;
    st.groups_e = int'(desc.groups_e);
    return pw_words(int'(j.rows), st);
  endfunction

  function automatic void setup_conv_params(step_t st);
    if (st.param_base + layer_slices * layer_groups > WGT_DEPTH) begin
      $fatal(1, "%s: parameters over the sub-bank", st.name);
    end
    for (int s = 0; s < layer_slices; s++) begin
      for (int g = 0; g < layer_groups; g++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          for (int k = 0; k < LANES; k++) begin
            int ch;
            int bias;
            int mult;
            int shift;
            ch = slice_chan(st.mode, s, g, p, k);
            make_param(st.style, ch, bias, mult, shift);
            if (ch >= st.out_c) begin
              bias  = 0;
              mult  = 0;
              shift = 0;
            end
            set_param(p, st.weight_sub, st.param_base + s * layer_groups + g, k, bias, mult, shift);
          end
        end
      end
    end
  endfunction

  // The copies of a PW image PE in the E groups are identical. Slots that hold no filter and the
  // PEs past E G get multipliers that are not positive, so any use of them shows.
  function automatic void setup_pw_params(step_t st);
    if (st.param_base + 9 * layer_slices > WGT_DEPTH) begin
      $fatal(1, "%s: parameters over the sub-bank", st.name);
    end
    for (int s = 0; s < layer_slices; s++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        for (int m = 0; m < MULTS; m++) begin
          for (int k = 0; k < LANES; k++) begin
            int ch;
            int bias;
            int mult;
            int shift;
            ch = slice_chans * s + st.filters * (p % st.groups_g) + 4 * m + k;
            make_param(st.style, ch, bias, mult, shift);
            if (p >= st.groups_e * st.groups_g) begin
              mult = -1;
            end else if (4 * m + k >= st.filters || ch >= st.out_c) begin
              mult = 0;
            end
            set_param(p, st.weight_sub, st.param_base + 9 * s + m, k, bias, mult, shift);
          end
        end
      end
    end
  endfunction

  function automatic void setup_fc_params(step_t st);
    for (int j = 0; j < fc_steps; j++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        for (int k = 0; k < LANES; k++) begin
          int n;
          int bias;
          int mult;
          int shift;
          n = GROUP_CHANS * j + LANES * p + k;
          make_param(st.style, n, bias, mult, shift);
          if (n >= st.out_c) mult = 0;
          set_param(p, st.weight_sub, (st.param_base + j) % WGT_DEPTH, k, bias, mult, shift);
        end
      end
    end
  endfunction

  // A channel-major row gives each channel of the slice ceil(w / 8) words per segment.
  function automatic int chan_major_words(step_t st);
    int cols;
    int chans;
    int chunks;
    cols  = (st.pool == POOL_NONE) ? st.tile_w : (st.tile_w + 1) / 2;
    chans = (st.out_c < slice_chans) ? st.out_c : slice_chans;
    if (cols >= 2 * st.band) begin
      chunks = 2 * ((st.band + 7) / 8) + (cols - 2 * st.band + 7) / 8;
    end else begin
      chunks = 2;
    end
    return chans * chunks;
  endfunction

  // Records are sent per storage tile, so the ring must hold the largest one whole.
  function automatic int max_tile_words(int out_c, int cols);
    int chans;
    chans = (out_c < SLICE_CHANS) ? out_c : SLICE_CHANS;
    return (cols * chans + EVT_PER_WORD - 1) / EVT_PER_WORD + 3;
  endfunction

  function automatic void make_param(param_style_e style, int ch, output int bias, output int mult,
                                     output int shift);
    int top;
    case (style)
      PARAM_UNIT: begin
        bias  = urange(-40, 40);
        mult  = 1;
        shift = 0;
      end
      PARAM_CORNER: begin
        bias = urange(-60, 60);
        case (ch % 8)
          0: begin
            mult  = 1;
            shift = 1;
          end
          1: begin
            mult  = 3;
            shift = 2;
          end
          2: begin
            mult  = 1;
            shift = 0;
          end
          3: begin
            mult  = 32'h7fff_ffff;
            shift = 63;
          end
          4: begin
            mult  = 32'h7fff_ffff;
            shift = 31;
          end
          5: begin
            mult  = 1;
            shift = 63;
          end
          6: begin
            mult  = 32'h7fff_ffff;
            shift = 0;
          end
          default: begin
            mult  = urange(1, 32'h7fff_ffff);
            shift = urange(0, 63);
          end
        endcase
      end
      PARAM_SCALES: begin
        // neighbouring channels ten times apart in scale
        bias  = urange(-3000, 3000);
        mult  = urange(1000, 200_000_000);
        top   = $clog2(mult + 1);
        shift = top + 12 - 7;
        if (ch % 2 == 1) mult = mult * 10;
      end
      default: begin
        bias  = urange(-3000, 3000);
        mult  = urange(1, 32'h7fff_ffff);
        top   = $clog2(mult + 1);
        shift = top + 12 - 7 + urange(-3, 3);
        if (shift < 0) shift = 0;
        if (shift > 63) shift = 63;
      end
    endcase
  endfunction

  // SUMS
  // Loops here run over a flat index, so that the simulator does not unroll them.
  function automatic void fill_sums(int half, sum_style_e style, int zero_pct);
    for (int i = 0; i < NUM_PE * ACC_BANKS * 32; i++) begin
      bit untouched;
      untouched = ($urandom_range(0, 99) < zero_pct);
      for (int k = 0; k < LANES; k++) begin
        int value;
        case (style)
          SUMS_SMALL:    value = urange(-300, 300);
          SUMS_ZERO:     value = 0;
          SUMS_FULL:     value = int'($urandom());
          SUMS_NEGATIVE: value = urange(-20000, 0);
          default:       value = urange(-16384, 16384);
        endcase
        acc_sum[half][i/(ACC_BANKS*32)][(i/32)%ACC_BANKS][i%32][k] = untouched ? 0 : value;
      end
    end
  endfunction

  // EXPECTED OUTPUT
  int cover_ties_up;
  int cover_ties_down;
  int cover_sat_high;
  int cover_sat_low;
  int cover_skipped;
  int cover_empty_rows;
  int expected_events;
  int requant_slots    [MAX_PE];  // lower bound of each lane's requantizer cycles

  function automatic int seg_of(int c, int cols, int band);
    int right_start;
    right_start = (cols >= 2 * band) ? cols - band : band;
    if (c < band) return 0;
    if (c >= right_start) return 2;
    return 1;
  endfunction

  function automatic void expect_job(cmb_fire_job_t j);
    int tile_w3;
    int group_words;
    tile_w3     = int'(geom.tile_w3);
    group_words = int'(geom.group_words);
    for (int r = 0; r < int'(j.rows); r++) begin
      exp_row row;
      int     total;
      row                   = new();
      row.rec               = '0;
      row.rec.row           = j.out_row + 16'(r);
      row.rec.strip         = j.strip;
      row.rec.slice         = j.slice;
      row.rec.col_base      = j.out_col[11:0];
      row.rec.first_of_unit = (r == 0);
      row.rec.last_of_unit  = (r == int'(j.rows) - 1);
      total                 = 0;
      for (int c = 0; c < int'(j.cols); c++) begin
        int s;
        s = seg_of(c, int'(j.cols), int'(desc.out_band));
        for (int g = 0; g < int'(j.groups); g++) begin
          for (int p = 0; p < NUM_PE; p++) begin
            int rq;
            rq = 0;
            for (int k = 0; k < LANES; k++) begin
              int          ch;
              int          bank;
              int          addr;
              int unsigned sum;
              int          bias;
              int          mult;
              int          shift;
              int          y;
              int          x;
              longint      prod;
              ch = slice_chan(desc.ctrl.mode, int'(j.slice), g, p, k);
              if (ch >= int'(desc.out_c)) continue;
              bank = 3 * (r % 3) + (c % 3);
              addr = (r / 3) * tile_w3 + (c / 3) + g * group_words;
              sum  = acc_sum[j.half][p][bank][addr][k];
              get_param(p, desc.weight_sub,
                        int'(desc.param_base) + int'(j.slice) * int'(geom.groups) + g, k, bias,
                        mult, shift);
              y = requant(sum, bias, mult, shift, desc.ctrl.act, int'(desc.ctrl.relu6_code));
              x = int'(sum + bias);
              if ((desc.ctrl.act != ACT_NONE) && (x <= 0)) begin
                cover_skipped++;
              end else begin
                rq++;
                prod = longint'(x) * longint'(mult);
                if (shift > 0 && ((prod & ((longint'(1) <<< shift) - 1)) == (longint'(1) <<< (shift - 1)))) begin
                  if (prod > 0) cover_ties_up++;
                  else cover_ties_down++;
                end
                if (y == 127 && (prod >>> shift) > 127) cover_sat_high++;
                if (y == -128 && (prod >>> shift) < -129) cover_sat_low++;
              end
              if (y != 0) begin
                cmb_event_t ev;
                ev.value = 8'(y);
                ev.chan  = 12'(ch);
                ev.row   = '0;
                ev.col   = 7'(c);
                row.events[s].push_back(ev);
                total++;
              end
            end
            requant_slots[p] += (rq == 0) ? 1 : rq;
          end
        end
      end
      if (total == 0) cover_empty_rows++;
      expected_events += total;
      finish_row(row, int'(j.cols), int'(j.slice));
      expected.push_back(row);
    end
  endfunction

  // POOLED, PW AND FC OUTPUTS
  // Written from sections Pooling, Arithmetic, Accumulator capacity and Fully connected layers of
  // the interface specification, with windows taken in layer coordinates.
  int cover_pool_round;
  int cover_pool_negative;
  int cover_pool_partial;
  int cover_bias_only;
  int avg_reciprocal[10] = '{0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282};

  function automatic int window_out(int half, int p, int k, int banks[$], int words[$], int bias,
                                    int mult, int shift);
    int n;
    n = banks.size();
    if (desc.ctrl.pool == POOL_NONE) begin
      return requant(
          acc_sum[half][p][banks[0]][words[0]][k],
          bias,
          mult,
          shift,
          desc.ctrl.act,
          int'(desc.ctrl.relu6_code)
      );
    end
    if (n < 4 || n == 6) cover_pool_partial++;
    if (!desc.ctrl.pool_avg) begin
      int largest;
      int y;
      for (int i = 0; i < n; i++) begin
        int x;
        x = int'(acc_sum[half][p][banks[i]][words[i]][k] + bias);
        if (i == 0 || x > largest) largest = x;
      end
      y = requant(largest, 0, mult, shift, desc.ctrl.act, int'(desc.ctrl.relu6_code));
      if (y < 0 && desc.ctrl.act == ACT_NONE) cover_pool_negative++;
      return y;
    end else begin
      longint total;
      longint scaled;
      total = 0;
      for (int i = 0; i < n; i++) begin
        total += requant(
            acc_sum[half][p][banks[i]][words[i]][k],
            bias,
            mult,
            shift,
            desc.ctrl.act,
            int'(desc.ctrl.relu6_code)
        );
      end
      scaled = total * avg_reciprocal[n] + 32768;
      if (n > 1 && (scaled % 65536) != 0 && total != 0) cover_pool_round++;
      return int'(scaled >>> 16);
    end
  endfunction

  function automatic void expect_general(cmb_fire_job_t j);
    int out_rows;
    int out_cols;
    int row0;
    int col0;
    case (desc.ctrl.pool)
      POOL_2X2: begin
        out_rows = int'(j.rows) / 2;
        out_cols = int'(j.cols) / 2;
        row0     = int'(j.out_row) / 2;
        col0     = int'(j.out_col) / 2;
      end
      POOL_3X3: begin
        out_rows = (int'(j.rows) - int'(j.out_row) % 2 + 1) / 2;
        out_cols = (int'(j.cols) - int'(j.out_col) % 2 + 1) / 2;
        row0     = (int'(j.out_row) + 1) / 2;
        col0     = (int'(j.out_col) + 1) / 2;
      end
      default: begin
        out_rows = int'(j.rows);
        out_cols = int'(j.cols);
        row0     = int'(j.out_row);
        col0     = int'(j.out_col);
      end
    endcase
    if (desc.ctrl.mode == MODE_FC) begin
      out_rows = 1;
      out_cols = 1;
      row0     = 0;
      col0     = 0;
    end
    // A conv strip of one column has no storage strip under 2x2 pooling.
    if (out_cols == 0) out_rows = 0;
    for (int i = 0; i < out_rows; i++) begin
      exp_row row;
      int     total;
      row                   = new();
      row.rec               = '0;
      row.rec.row           = 16'(row0 + i);
      row.rec.strip         = (desc.ctrl.mode == MODE_FC) ? '0 : j.strip;
      row.rec.slice         = (desc.ctrl.mode == MODE_FC) ? '0 : j.slice;
      row.rec.col_base      = 12'(col0);
      row.rec.first_of_unit = (i == 0);
      row.rec.last_of_unit  = (i == out_rows - 1);
      total                 = 0;
      for (int jj = 0; jj < out_cols; jj++) begin
        int ys[$];
        int xs[$];
        int segment;
        segment = seg_of(jj, out_cols, int'(desc.out_band));
        window_positions(j, row0 + i, col0 + jj, ys, xs);
        if (desc.ctrl.mode == MODE_FC) begin
          // Neuron n lives in PE (n div 4) mod N, lane n mod 4, bank (n div 4N) mod 9 and word
          // n div 36N, and its parameters in word 9 a + b for bank b and word a, which is step
          // n div 4N (section Fully connected layers).
          for (int n = 0; n < int'(desc.out_c); n++) begin
            int banks[$];
            int words[$];
            banks.push_back((n / GROUP_CHANS) % ACC_BANKS);
            words.push_back(n / SLICE_CHANS);
            total += emit_out(
                j,
                row,
                segment,
                jj,
                n,
                (n / LANES) % NUM_PE,
                n % LANES,
                banks,
                words,
                (int'(desc.param_base) + n / GROUP_CHANS) % WGT_DEPTH
            );
          end
        end else if (desc.ctrl.mode == MODE_PW) begin
          for (int member = 0; member < int'(desc.groups_g); member++) begin
            for (int f = 0; f < int'(desc.pe_filters); f++) begin
              int banks [$];
              int words [$];
              int ch;
              int group;
              ch = slice_chans * int'(j.slice) + int'(desc.pe_filters) * member + f;
              if (ch >= int'(desc.out_c)) continue;
              foreach (ys[w]) begin
                int word;
                pw_place(ys[w], xs[w], group, word);
                banks.push_back(f / 4);
                words.push_back(word);
              end
              total += emit_out(
                  j,
                  row,
                  segment,
                  jj,
                  ch,
                  group * int'(desc.groups_g) + member,
                  f % 4,
                  banks,
                  words,
                  int'(desc.param_base) + 9 * int'(j.slice) + f / 4
              );
            end
          end
        end else begin
          for (int g = 0; g < int'(j.groups); g++) begin
            for (int p = 0; p < NUM_PE; p++) begin
              for (int k = 0; k < LANES; k++) begin
                int banks[$];
                int words[$];
                int ch;
                ch = slice_chan(desc.ctrl.mode, int'(j.slice), g, p, k);
                if (ch >= int'(desc.out_c)) continue;
                foreach (ys[w]) begin
                  banks.push_back(3 * (ys[w] % 3) + (xs[w] % 3));
                  words.push_back(
                      (ys[w] / 3) * int'(geom.tile_w3) + xs[w] / 3 + g * int'(geom.group_words));
                end
                total += emit_out(
                    j,
                    row,
                    segment,
                    jj,
                    ch,
                    p,
                    k,
                    banks,
                    words,
                    int'(desc.param_base) + int'(j.slice) * int'(geom.groups) + g
                );
              end
            end
          end
        end
      end
      if (total == 0) cover_empty_rows++;
      expected_events += total;
      finish_row(row, out_cols, int'(j.slice));
      expected.push_back(row);
    end
  endfunction

  // Segment columns of the storage strip, and the events of each segment by column, then channel,
  // or for channel-major rows by channel at the slots of the row layout
  function automatic void finish_row(exp_row row, int out_cols, int slice);
    int band;
    int widths[3];
    int first;
    band = int'(desc.out_band);
    if (out_cols >= 2 * band) begin
      widths = '{band, out_cols - 2 * band, band};
    end else begin
      widths[0] = (band < out_cols) ? band : out_cols;
      widths[1] = 0;
      widths[2] = out_cols - widths[0];
    end
    row.rec.chan_major  = desc.ctrl.chan_major;
    row.rec.body_first  = 8'(widths[0]);
    row.rec.right_first = 8'(widths[0] + widths[1]);
    row.chans           = 0;
    if (!desc.ctrl.chan_major || desc.ctrl.mode == MODE_FC) begin
      for (int s = 0; s < 3; s++) row.events[s].sort(ev) with ({ev.col, ev.chan});
      return;
    end
    row.chan_first = slice_chans * slice;
    row.chans      = int'(desc.out_c) - row.chan_first;
    if (row.chans > slice_chans) row.chans = slice_chans;
    first = 0;
    for (int s = 0; s < 3; s++) begin
      row.seg_first[s]  = first;
      row.seg_chunks[s] = (widths[s] + 7) / 8;
      first += widths[s];
      row.events[s].sort(ev) with ({ev.chan, ev.col});
    end
  endfunction

  // Group and accumulator word of PW conv output (y, x) of the tile
  function automatic void pw_place(int y, int x, output int group, output int word);
    int place;
    if (desc.ctrl.pool == POOL_2X2) begin
      place = (y / 2) * (int'(desc.tile_w) / 2) + x / 2;
      word  = 4 * (place / int'(desc.groups_e)) + 2 * (y % 2) + x % 2;
    end else if (desc.ctrl.pool == POOL_3X3) begin
      place = y * (int'(desc.tile_w) + 1) + x;
      word  = place;
    end else begin
      place = y * int'(desc.tile_w) + x;
      word  = place / int'(desc.groups_e);
    end
    group = place % int'(desc.groups_e);
  endfunction

  // Conv outputs of the window of output (py, px), in tile coordinates
  function automatic void window_positions(cmb_fire_job_t j, int py, int px, ref int ys[$],
                                           ref int xs[$]);
    int y_lo;
    int y_hi;
    int x_lo;
    int x_hi;
    case (desc.ctrl.pool)
      POOL_2X2: begin
        y_lo = 2 * py;
        y_hi = 2 * py + 1;
        x_lo = 2 * px;
        x_hi = 2 * px + 1;
      end
      POOL_3X3: begin
        y_lo = (2 * py - 1 < 0) ? 0 : 2 * py - 1;
        y_hi = (2 * py + 1 > int'(desc.out_h) - 1) ? int'(desc.out_h) - 1 : 2 * py + 1;
        x_lo = (2 * px - 1 < 0) ? 0 : 2 * px - 1;
        x_hi = (2 * px + 1 > int'(desc.out_w) - 1) ? int'(desc.out_w) - 1 : 2 * px + 1;
      end
      default: begin
        y_lo = py;
        y_hi = py;
        x_lo = px;
        x_hi = px;
      end
    endcase
    ys.delete();
    xs.delete();
    if (desc.ctrl.mode == MODE_FC) begin
      ys.push_back(0);
      xs.push_back(0);
      return;
    end
    for (int y = y_lo; y <= y_hi; y++) begin
      for (int x = x_lo; x <= x_hi; x++) begin
        int r;
        int c;
        r = y - int'(j.out_row);
        c = x - int'(j.out_col);
        if (r < 0 || r >= int'(j.rows) || c < 0 || c >= int'(j.cols)) begin
          fail($sformatf("window of output %0d,%0d leaves the tile", py, px));
        end else begin
          ys.push_back(r);
          xs.push_back(c);
        end
      end
    end
  endfunction

  function automatic int emit_out(cmb_fire_job_t j, exp_row row, int segment, int col, int ch,
                                  int p, int k, int banks[$], int words[$], int param_addr);
    int bias;
    int mult;
    int shift;
    int y;
    bit zero_sums;
    get_param(p, desc.weight_sub, param_addr, k, bias, mult, shift);
    y = window_out(j.half, p, k, banks, words, bias, mult, shift);
    zero_sums = 1'b1;
    foreach (banks[i]) begin
      if (acc_sum[j.half][p][banks[i]][words[i]][k] != 0) zero_sums = 1'b0;
    end
    if (y != 0) begin
      cmb_event_t ev;
      if (zero_sums) cover_bias_only++;
      ev.value = 8'(y);
      ev.chan  = 12'(ch);
      ev.row   = '0;
      ev.col   = 7'(col);
      row.events[segment].push_back(ev);
      return 1;
    end
    return 0;
  endfunction

  // Reads of PE 0 by bank and word that a job must make
  function automatic void want_reads(cmb_fire_job_t j, ref int want[ACC_BANKS*32]);
    int words;
    for (int i = 0; i < ACC_BANKS * 32; i++) want[i] = 0;
    if (desc.ctrl.mode == MODE_FC) begin
      for (int n = 0; n < fc_steps; n++) want[32*(n%9)+n/9]++;
    end else if (desc.ctrl.mode == MODE_PW && desc.ctrl.pool != POOL_3X3 && !desc.ctrl.chan_major)
        begin
      words = job_pw_words(j);
      for (int w = 0; w < words; w++) begin
        for (int m = 0; m < pw_banks; m++) begin
          if (desc.ctrl.pool == POOL_2X2) begin
            for (int d = 0; d < 4; d++) want[32*m+4*w+d]++;
          end else begin
            want[32*m+w]++;
          end
        end
      end
    end else begin
      int out_rows;
      int out_cols;
      int row0;
      int col0;
      out_rows = int'(j.rows);
      out_cols = int'(j.cols);
      row0     = int'(j.out_row);
      col0     = int'(j.out_col);
      if (desc.ctrl.pool == POOL_2X2) begin
        out_rows = out_rows / 2;
        out_cols = out_cols / 2;
        row0     = row0 / 2;
        col0     = col0 / 2;
      end else if (desc.ctrl.pool == POOL_3X3) begin
        out_rows = (out_rows - int'(j.out_row) % 2 + 1) / 2;
        out_cols = (out_cols - int'(j.out_col) % 2 + 1) / 2;
        row0     = (row0 + 1) / 2;
        col0     = (col0 + 1) / 2;
      end
      for (int i = 0; i < out_rows; i++) begin
        for (int jj = 0; jj < out_cols; jj++) begin
          int ys[$];
          int xs[$];
          window_positions(j, row0 + i, col0 + jj, ys, xs);
          if (desc.ctrl.mode == MODE_PW) begin
            for (int m = 0; m < pw_banks; m++) begin
              foreach (ys[w]) begin
                int group;
                int word;
                pw_place(ys[w], xs[w], group, word);
                want[32*m+word]++;
              end
            end
          end else begin
            for (int g = 0; g < int'(j.groups); g++) begin
              foreach (ys[w]) begin
                want[32*(3*(ys[w]%3)+(xs[w]%3))+(ys[w]/3)*int'(geom.tile_w3)+xs[w]/3
                     +g*int'(geom.group_words)]++;
              end
            end
          end
        end
      end
    end
  endfunction

  // JOBS
  int job_cycles;

  task automatic submit(cmb_fire_job_t j);
    job.job       <= j;
    job.job_valid <= 1'b1;
    @(posedge clk);
    for (int cycles = 0; !job.job_ready; cycles++) begin
      if (cycles == JOB_TIMEOUT) $fatal(1, "fire never took the job");
      @(posedge clk);
    end
    job.job_valid <= 1'b0;
  endtask

  function automatic void check_reads(cmb_fire_job_t j);
    int want[ACC_BANKS*32];
    want_reads(j, want);
    for (int i = 0; i < ACC_BANKS * 32; i++) begin
      if (u_acc.read_count[i/32][i%32] != want[i]) begin
        fail($sformatf(
             "bank %0d word %0d read %0d times, expected %0d",
             i / 32,
             i % 32,
             u_acc.read_count[i/32][i%32],
             want[i]
             ));
      end
    end
  endfunction

  function automatic void report_hang(cmb_fire_job_t j);
    $display("state %0d fire_ready %b reads %0d of %0d, store idle %0d, expected tiles %0d",
             u_dut.state_q, fire_ready_q, u_acc.reads, expected_reads, u_store.idle(),
             expected.size());
    fail($sformatf("job at row %0d col %0d slice %0d timed out", j.out_row, j.out_col, j.slice));
  endfunction

  function automatic void start_job(cmb_fire_job_t j, bit expect_error);
    int want[ACC_BANKS*32];
    u_acc.clear_reads();
    want_reads(j, want);
    expected_reads = 0;
    foreach (want[i]) expected_reads += want[i];
    if (!expect_error) begin
      if (spatial(desc.ctrl.mode) && desc.ctrl.pool == POOL_NONE) begin
        expect_job(j);
      end else begin
        expect_general(j);
      end
    end
  endfunction

  task automatic run_job(cmb_fire_job_t j, bit expect_error);
    int cycles;
    start_job(j, expect_error);
    submit(j);
    cycles = 0;
    while (!job.done && !job.error && cycles < JOB_TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    job_cycles = cycles;
    if (cycles >= JOB_TIMEOUT) begin
      report_hang(j);
    end else if (job.error != expect_error) begin
      fail($sformatf(
           "job at row %0d col %0d slice %0d: error %0d, expected %0d",
           j.out_row,
           j.out_col,
           j.slice,
           job.error,
           expect_error
           ));
    end else if (!expect_error) begin
      check_reads(j);
    end
  endtask

  task automatic drain();
    int cycles;
    cycles = 0;
    while ((expected.size() != 0 || !u_store.idle()) && cycles < JOB_TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= JOB_TIMEOUT) begin
      fail($sformatf("%0d storage tiles never arrived", expected.size()));
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic cmb_fire_job_t make_job(int half, int out_row, int out_col, int rows, int cols,
                                             int slice, int strip);
    cmb_fire_job_t j;
    j         = '0;
    j.half    = 1'(half);
    j.out_row = 16'(out_row);
    j.out_col = 16'(out_col);
    j.rows    = 8'(rows);
    j.cols    = 8'(cols);
    j.slice   = 8'(slice);
    j.groups  = 4'((slice == layer_slices - 1) ? int'(geom.groups_last) : layer_groups);
    if (!spatial(desc.ctrl.mode)) j.groups = 4'd1;
    j.strip = 16'(strip);
    return j;
  endfunction

  // Runs the tiles of a layer strip by strip and tile by tile, each slice in its own half. Under
  // 3x3 pooling every tile but the first of a strip starts one conv row higher, and every strip
  // but the first one column further left.
  task automatic run_layer(step_t st);
    int unit_count;
    unit_count = 0;
    if (st.mode == MODE_FC) begin
      fill_sums(0, st.sums, st.zero_pct);
      run_job(make_job(0, 0, 0, 1, 1, 0, 0), 1'b0);
      drain();
      return;
    end
    for (int x0 = 0, strip = 0; x0 < st.layer_w; x0 += st.tile_w, strip++) begin
      for (int y0 = 0; y0 < st.layer_h; y0 += st.tile_h) begin
        for (int s = 0; s < layer_slices; s++) begin
          int rows;
          int cols;
          int up;
          int left;
          up   = (y0 > 0) ? overlap : 0;
          left = (x0 > 0) ? overlap : 0;
          rows = (st.layer_h - y0 < st.tile_h) ? st.layer_h - y0 : st.tile_h;
          cols = (st.layer_w - x0 < st.tile_w) ? st.layer_w - x0 : st.tile_w;
          fill_sums(unit_count % 2, st.sums, st.zero_pct);
          run_job(make_job(unit_count % 2, y0 - up, x0 - left, rows + up, cols + left, s, strip),
                  1'b0);
          unit_count++;
        end
      end
    end
    drain();
  endtask

  function automatic void reset_models();
    expected.delete();
    ring_occupancy = 0;
    for (int i = 0; i < EVT_BANKS * EVT_DEPTH; i++) ring_written[i/EVT_DEPTH][i%EVT_DEPTH] = 1'b0;
  endfunction

  // The models are cleared half a cycle after the flush, once the writes granted with it are done,
  // and the next job can be offered in the first cycle after it.
  task automatic pulse_flush();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(negedge clk);
    reset_models();
  endtask

  function automatic void set_knobs(int knobs[5]);
    wgt_grant_pct   = knobs[0];
    ring_grant_pct  = knobs[1];
    seg_ready_pct   = knobs[2];
    store_delay_max = knobs[3];
    free_delay_max  = knobs[4];
  endfunction

  // THROUGHPUT
  // The bound is the busiest lane's requantizer slots or the ring's two words per cycle, whichever
  // is larger, so a merger that falls behind shows up against it.
  int measure_events;

  function automatic void prepare_measure(step_t st);
    if (st.arg != 0) begin
      for (int g = 0; g < layer_groups; g++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          for (int k = 0; k < LANES; k++) begin
            int bias;
            int mult;
            int shift;
            get_param(p, st.weight_sub, st.param_base + g, k, bias, mult, shift);
            set_param(p, st.weight_sub, st.param_base + g, k, (st.arg < 0) ? -1 : urange(-200, 200),
                      mult, 4);
          end
        end
      end
    end
    foreach (requant_slots[p]) requant_slots[p] = 0;
    measure_events = expected_events;
    fill_sums(0, st.sums, 0);
  endfunction

  function automatic void check_measure(step_t st, cmb_fire_job_t j);
    int bound;
    int ring_bound;
    int steps;
    bound = 0;
    for (int p = 0; p < NUM_PE; p++) begin
      if (requant_slots[p] > bound) bound = requant_slots[p];
    end
    // Pooled jobs are bounded by one read of four sums per PE and cycle.
    if (desc.ctrl.pool != POOL_NONE) bound = expected_reads;
    ring_bound = (expected_events - measure_events + 2 * EVT_PER_WORD - 1) / (2 * EVT_PER_WORD);
    if (ring_bound > bound) bound = ring_bound;
    steps = int'(j.rows) * int'(j.cols) * int'(j.groups);
    $display("throughput %s: %0d cycles for %0d steps and %0d events, bound %0d", st.name,
             job_cycles, steps, expected_events - measure_events, bound);
    if (job_cycles * 100 > 115 * bound + 6000) begin
      fail($sformatf("throughput %s: %0d cycles against a bound of %0d", st.name, job_cycles, bound
           ));
    end
  endfunction

  // EXECUTOR
  int stalls_at_start;
  int wraps_at_start;

  task automatic execute(step_t st);
    cmb_fire_job_t j;
    case (st.kind)
      STEP_KNOBS: set_knobs(st.knobs);
      STEP_LAYER: begin
        setup_layer(st);
        run_layer(st);
      end
      STEP_ERROR: begin
        setup_layer(st);
        set_param(1, st.weight_sub, st.param_base + 1, 2, 0, st.arg, 4);
        j = make_job(0, 0, 0, st.tile_h, st.tile_w, 0, 0);
        fill_sums(0, st.sums, st.zero_pct);
        run_job(j, 1'b1);
        repeat (urange(0, 10)) @(posedge clk);
        if (!job.error) fail("job.error was not held");
        if (job.job_ready) fail("a job was taken while the error was held");
        pulse_flush();
        if (job.error) fail("job.error survived the flush");
      end
      STEP_ABORT: begin
        setup_layer(st);
        j = make_job(0, 0, 0, st.tile_h, st.tile_w, 0, 0);
        fill_sums(0, st.sums, st.zero_pct);
        start_job(j, 1'b0);
        submit(j);
        repeat (urange(1, 300)) @(posedge clk);
        if (st.arg == 0) begin
          pulse_flush();
        end else begin
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          reset_models();
          rst_n <= 1'b1;
        end
      end
      STEP_MEASURE: begin
        setup_layer(st);
        prepare_measure(st);
        j = make_job(0, 0, 0, st.tile_h, st.tile_w, 0, 0);
        run_job(j, 1'b0);
        drain();
        check_measure(st, j);
      end
      STEP_RING_START: begin
        stalls_at_start = stall_cycles;
        wraps_at_start  = ring_wraps;
        ring_peak       = 0;
      end
      STEP_RING_CHECK: begin
        if (ring_peak < (256 << st.ring_log2) - 2) begin
          fail($sformatf("the ring never filled: %0d words at most", ring_peak));
        end
        if (stall_cycles == stalls_at_start) fail("no output stall was reported");
        if (ring_wraps == wraps_at_start) fail("the ring never wrapped");
      end
      default: begin
      end
    endcase
  endtask

  // TESTS
  function automatic void plan_basic();
    add_layer("basic", ACT_NONE, 0, 3 * GROUP_CHANS, 1, 3, 6, 4, 1, 0, 0, PARAM_RANDOM, 6, 11,
              SUMS_WIDE, 20);
  endfunction

  function automatic void plan_relu();
    int codes[4] = '{6, 1, 127, 64};
    add_layer("relu", ACT_RELU, 0, 2 * GROUP_CHANS, 2, 6, 6, 8, 2, 1, 17, PARAM_RANDOM, 6, 9,
              SUMS_WIDE, 20);
    foreach (codes[i]) begin
      add_layer($sformatf("relu6 code %0d", codes[i]), ACT_RELU6, codes[i], 2 * GROUP_CHANS, 1, 3,
                6, 0, 0, i % 2, 3, PARAM_RANDOM, 3, 6, SUMS_WIDE, 10);
    end
  endfunction

  function automatic void plan_corners();
    add_layer("corners small", ACT_NONE, 0, 4 * GROUP_CHANS, 1, 3, 6, 2, 1, 0, 0, PARAM_CORNER, 3,
              6, SUMS_SMALL, 10);
    add_layer("corners full", ACT_NONE, 0, 4 * GROUP_CHANS, 1, 3, 6, 2, 1, 0, 0, PARAM_CORNER, 3, 6,
              SUMS_FULL, 10);
    add_layer("corners wide", ACT_NONE, 0, 4 * GROUP_CHANS, 1, 3, 6, 2, 1, 0, 0, PARAM_CORNER, 3, 6,
              SUMS_WIDE, 10);
    add_layer("corners relu", ACT_RELU, 0, 4 * GROUP_CHANS, 1, 3, 6, 2, 1, 1, 40, PARAM_CORNER, 3,
              6, SUMS_SMALL, 10);
    add_layer("unit multiplier", ACT_NONE, 0, 2 * GROUP_CHANS, 0, 3, 6, 2, 1, 0, 9, PARAM_UNIT, 3,
              6, SUMS_SMALL, 10);
  endfunction

  function automatic void plan_partial();
    add_layer("partial group", ACT_NONE, 0, GROUP_CHANS + 5, 1, 3, 6, 0, 1, 0, 0, PARAM_RANDOM, 4,
              7, SUMS_WIDE, 10);
    add_layer("two slices", ACT_RELU, 0, SLICE_CHANS + GROUP_CHANS / 2 + 3, 1, 3, 9, 0, 2, 1, 5,
              PARAM_RANDOM, 3, 9, SUMS_WIDE, 10);
    add_layer("three channels", ACT_NONE, 0, 3, 2, 3, 6, 0, 1, 0, 0, PARAM_RANDOM, 3, 6, SUMS_WIDE,
              10);
  endfunction

  function automatic void plan_bands();
    int widths[7] = '{1, 2, 3, 4, 5, 7, 8};
    for (int band = 0; band < 4; band++) begin
      foreach (widths[i]) begin
        add_layer($sformatf("band %0d width %0d", band, widths[i]), ACT_RELU, 0, GROUP_CHANS, band,
                  3, 8, 1, 1, band % 2, 0, PARAM_RANDOM, 2, widths[i], SUMS_WIDE, 10);
      end
    end
  endfunction

  function automatic void plan_zero_tile();
    add_layer("eventless", ACT_NONE, 0, 2 * GROUP_CHANS, 1, 3, 6, 0, 1, 0, 0, PARAM_UNIT, 3, 6,
              SUMS_ZERO, 0);
    add_layer("eventless relu", ACT_RELU, 0, 2 * GROUP_CHANS, 1, 3, 6, 0, 1, 0, 0, PARAM_UNIT, 3, 6,
              SUMS_ZERO, 0);
    add_layer("all negative", ACT_RELU, 0, 2 * GROUP_CHANS, 1, 3, 6, 0, 1, 0, 0, PARAM_RANDOM, 3, 6,
              SUMS_NEGATIVE, 0);
  endfunction

  // The store is made far slower than fire, so that fire must wait for ring space. Wide rows leave
  // one storage tile in the ring and narrow ones several.
  function automatic void plan_ring();
    int groups;
    groups = (256 - 3) * EVT_PER_WORD / (9 * GROUP_CHANS);
    if (groups > MAX_GROUPS) groups = MAX_GROUPS;
    for (int i = 0; i < 2; i++) begin
      step_t st;
      st = layer_step(
          (i == 0) ? "ring wide rows" : "ring narrow rows",
          ACT_NONE,
          0,
          ((i == 0) ? groups : (groups + 2) / 3) * GROUP_CHANS,
          1,
          3,
          9,
          20,
          0,
          0,
          0,
          PARAM_CORNER,
          (i == 0) ? 6 : 12,
          18,
          SUMS_FULL,
          0
      );
      add_step(STEP_RING_START, st, 0);
      add_knobs(70, 80, 30, 1500, 30);
      plan.push_back(st);
      add_step(STEP_RING_CHECK, st, 0);
    end
    add_knobs(70, 80, 70, 20, 8);
    add_layer("ring of eight banks", ACT_NONE, 0, 3 * GROUP_CHANS, 2, 3, 9, 12, 3, 1, 0,
              PARAM_CORNER, 3, 18, SUMS_FULL, 0);
  endfunction

  function automatic void plan_errors();
    step_t st;
    st = layer_step(
        "bad multiplier",
        ACT_NONE,
        0,
        GROUP_CHANS + 9,
        1,
        3,
        6,
        0,
        1,
        0,
        0,
        PARAM_RANDOM,
        3,
        6,
        SUMS_WIDE,
        10
    );
    add_step(STEP_ERROR, st, 0);
    add_step(STEP_ERROR, st, -5);
    add_step(STEP_ERROR, st, 32'h8000_0000);
    plan.push_back(st);
  endfunction

  function automatic void plan_flush_reset();
    step_t st;
    st = layer_step(
        "after abort",
        ACT_NONE,
        0,
        9 * GROUP_CHANS,
        1,
        3,
        9,
        4,
        2,
        0,
        0,
        PARAM_RANDOM,
        3,
        9,
        SUMS_WIDE,
        10
    );
    for (int i = 0; i < 4; i++) begin
      // The next job is offered in the first cycle after the flush or reset ends.
      add_step(STEP_ABORT, st, i % 2);
      plan.push_back(st);
    end
  endfunction

  function automatic void plan_random(int count);
    for (int i = 0; i < count; i++) begin
      cmb_act_e act;
      int out_c;
      int rows;
      int cols;
      int groups;
      int ring_log2;
      act    = cmb_act_e'(urange(0, 2));
      rows   = urange(1, 9);
      cols   = urange(1, 12);
      groups = ACC_DEPTH / (((rows + 2) / 3) * ((cols + 2) / 3));
      if (groups > MAX_GROUPS) groups = MAX_GROUPS;
      out_c = urange(1, groups * GROUP_CHANS);
      if (urange(0, 3) == 0 && groups == MAX_GROUPS) out_c = urange(1, 2 * SLICE_CHANS);
      ring_log2 = urange(0, 3);
      while (max_tile_words(out_c, cols) > (256 << ring_log2)) ring_log2++;
      add_knobs(urange(20, 100), urange(20, 100), urange(20, 100), urange(0, 60), urange(0, 20));
      add_layer($sformatf("random %0d", i), act, urange(1, 127), out_c, urange(0, 3), rows, cols,
                urange(0, 28 - (1 << ring_log2)), ring_log2, urange(0, 1), urange(0, 200),
                param_style_e'(urange(0, 2)), urange(1, 2 * rows), urange(1, 2 * cols),
                sum_style_e'(urange(0, 4)), urange(0, 50));
    end
    add_knobs(70, 80, 70, 20, 8);
  endfunction

  function automatic void plan_throughput();
    step_t st;
    add_knobs(100, 100, 100, 0, 0);
    st = layer_step(
        "all skipped",
        ACT_RELU,
        0,
        9 * GROUP_CHANS,
        0,
        3,
        9,
        0,
        3,
        0,
        0,
        PARAM_RANDOM,
        3,
        9,
        SUMS_NEGATIVE,
        0
    );
    add_step(STEP_MEASURE, st, -1);
    st.name = "no activation";
    st.act  = ACT_NONE;
    st.sums = SUMS_WIDE;
    add_step(STEP_MEASURE, st, 0);
    st.name = "relu half dense";
    st.act  = ACT_RELU;
    st.sums = SUMS_SMALL;
    add_step(STEP_MEASURE, st, 1);
    st.name     = "max 3x3 all skipped";
    st.act      = ACT_RELU;
    st.sums     = SUMS_NEGATIVE;
    st.tile_h   = 4;
    st.tile_w   = 6;
    st.out_c    = 3 * GROUP_CHANS;
    st.layer_h  = 4;
    st.layer_w  = 6;
    st.pool     = POOL_3X3;
    st.pool_avg = 1'b0;
    add_step(STEP_MEASURE, st, -1);
    st.name     = "avg 2x2 all skipped";
    st.pool     = POOL_2X2;
    st.pool_avg = 1'b1;
    add_step(STEP_MEASURE, st, -1);
    st.name     = "max 2x2 no activation";
    st.act      = ACT_NONE;
    st.sums     = SUMS_WIDE;
    st.pool_avg = 1'b0;
    add_step(STEP_MEASURE, st, 0);
    add_knobs(70, 80, 70, 20, 8);
  endfunction

  // Positions go to E groups of G PEs of F filters. The narrow last strips leave positions of the
  // accumulator rows unused, and F not a multiple of four leaves lanes without a filter.
  function automatic void plan_pw();
    add_pw("pw E1 G16 F36", ACT_NONE, 576, 1, 16, 36, 1, 4, 7, 5, 9, POOL_NONE, 1'b0, SUMS_WIDE);
    add_pw("pw E3 G5 F32", ACT_RELU, 160, 3, 5, 32, 2, 6, 14, 7, 20, POOL_NONE, 1'b0, SUMS_WIDE);
    add_pw("pw E2 G8 F6", ACT_NONE, 100, 2, 8, 6, 1, 5, 11, 5, 13, POOL_NONE, 1'b0, SUMS_SMALL);
    add_pw("pw E4 G4 F9", ACT_RELU6, 70, 4, 4, 9, 0, 8, 14, 9, 16, POOL_NONE, 1'b0, SUMS_WIDE);
    add_pw("pw E1 G1 F1", ACT_NONE, 3, 1, 1, 1, 1, 4, 7, 4, 7, POOL_NONE, 1'b0, SUMS_WIDE);
    add_pw("pw E4 G3 F36", ACT_RELU, 108, 4, 3, 36, 3, 7, 16, 7, 16, POOL_NONE, 1'b0, SUMS_WIDE);
    add_pw("pw E2 G2 F3 eventless", ACT_NONE, 6, 2, 2, 3, 1, 4, 8, 4, 8, POOL_NONE, 1'b0,
           SUMS_ZERO);
  endfunction

  function automatic void plan_pw_pool();
    add_pw("pw max 2x2 E3", ACT_NONE, 40, 3, 5, 8, 1, 6, 8, 7, 13, POOL_2X2, 1'b0, SUMS_WIDE);
    add_pw("pw avg 2x2 E2", ACT_RELU, 72, 2, 6, 12, 1, 4, 10, 9, 14, POOL_2X2, 1'b1, SUMS_SMALL);
    add_pw("pw avg 2x2 E1", ACT_NONE, 36, 1, 16, 36, 0, 2, 12, 4, 12, POOL_2X2, 1'b1, SUMS_WIDE);
    add_pw("pw max 2x2 E4 negative", ACT_NONE, 30, 4, 4, 5, 2, 8, 8, 8, 16, POOL_2X2, 1'b0,
           SUMS_NEGATIVE);
    add_pw("pw max 3x3", ACT_NONE, 50, 1, 16, 4, 1, 2, 8, 5, 19, POOL_3X3, 1'b0, SUMS_WIDE);
    add_pw("pw avg 3x3", ACT_RELU, 90, 1, 10, 9, 1, 4, 4, 9, 11, POOL_3X3, 1'b1, SUMS_SMALL);
    add_pw("pw avg 3x3 eventless", ACT_NONE, 20, 1, 5, 4, 0, 2, 6, 3, 7, POOL_3X3, 1'b1, SUMS_ZERO);
  endfunction

  // The largest FC layer has the 4096 channels of any mode, or 28 words of 36 N neurons when that
  // is fewer (2016 in the reduced array).
  localparam int FC_MAX = (ACC_DEPTH * SLICE_CHANS < 4096) ? ACC_DEPTH * SLICE_CHANS : 4096;

  function automatic void plan_fc();
    add_fc("fc scales", ACT_NONE, 1000, 0, PARAM_SCALES, SUMS_WIDE);
    add_fc($sformatf("fc relu %0d", FC_MAX), ACT_RELU, FC_MAX, 2, PARAM_RANDOM, SUMS_WIDE);
    add_fc("fc five", ACT_NONE, 5, 1, PARAM_SCALES, SUMS_SMALL);
    add_fc("fc eventless", ACT_RELU6, 130, 3, PARAM_UNIT, SUMS_ZERO);
  endfunction

  // Odd layer sizes give the clipped windows at the bottom and right edges under 3x3 pooling, and
  // drop the last conv row and column under 2x2.
  function automatic void plan_pool();
    cmb_pool_e pools[2] = '{POOL_2X2, POOL_3X3};
    foreach (pools[i]) begin
      string name;
      name = (pools[i] == POOL_2X2) ? "2x2" : "3x3";
      add_pool({"max ", name}, ACT_NONE, 2 * GROUP_CHANS + 5, 1, 4, 6, 9, 13, pools[i], 1'b0,
               PARAM_RANDOM, SUMS_WIDE);
      add_pool({"avg ", name}, ACT_NONE, 2 * GROUP_CHANS + 5, 1, 4, 6, 9, 13, pools[i], 1'b1,
               PARAM_RANDOM, SUMS_WIDE);
      add_pool({"max relu ", name}, ACT_RELU, 3 * GROUP_CHANS, 2, 6, 8, 10, 16, pools[i], 1'b0,
               PARAM_CORNER, SUMS_SMALL);
      add_pool({"avg relu6 ", name}, ACT_RELU6, GROUP_CHANS + 7, 0, 2, 4, 7, 9, pools[i], 1'b1,
               PARAM_RANDOM, SUMS_SMALL);
      add_pool({"max negative ", name}, ACT_NONE, GROUP_CHANS, 1, 4, 6, 8, 11, pools[i], 1'b0,
               PARAM_RANDOM, SUMS_NEGATIVE);
      add_pool({"avg eventless ", name}, ACT_NONE, GROUP_CHANS, 1, 4, 6, 6, 7, pools[i], 1'b1,
               PARAM_UNIT, SUMS_ZERO);
      add_pool({"max eventless ", name}, ACT_RELU, GROUP_CHANS, 1, 4, 6, 6, 7, pools[i], 1'b0,
               PARAM_UNIT, SUMS_ZERO);
      add_pool({"avg two slices ", name}, ACT_RELU, SLICE_CHANS + 9, 1, 2, 6, 4, 8, pools[i], 1'b1,
               PARAM_RANDOM, SUMS_WIDE);
    end
  endfunction

  // Channel-major rows of conv layers, with and without pooling, and FC lists marked channel-major
  function automatic void plan_chan_major();
    step_t st;
    int    widths[4] = '{9, 7, 3, 12};
    foreach (widths[i]) begin
      st = layer_step(
          $sformatf(
              "channel-major width %0d", widths[i]
          ),
          cmb_act_e'(i % 3),
          urange(
              1, 127
          ),
          (i == 1) ? SLICE_CHANS + 70 : 2 * GROUP_CHANS + 9,
          i % 4,
          3,
          widths[i],
          8,
          3,
          i % 2,
          0,
          PARAM_RANDOM,
          4,
          widths[i] + 2,
          SUMS_WIDE,
          30
      );
      st.chan_major = 1'b1;
      plan.push_back(st);
    end
    st = layer_step(
        "channel-major max 3x3",
        ACT_NONE,
        0,
        GROUP_CHANS + 3,
        1,
        4,
        6,
        8,
        3,
        0,
        0,
        PARAM_RANDOM,
        9,
        13,
        SUMS_WIDE,
        20
    );
    st.pool = POOL_3X3;
    st.chan_major = 1'b1;
    plan.push_back(st);
    st.name     = "channel-major avg 2x2";
    st.pool     = POOL_2X2;
    st.pool_avg = 1'b1;
    plan.push_back(st);
    if (NUM_PE == 16) begin
      add_pw("channel-major pw G16 F36", ACT_NONE, 600, 1, 16, 36, 1, 3, 9, 4, 13, POOL_NONE, 1'b0,
             SUMS_WIDE);
      plan[$].chan_major = 1'b1;
      plan[$].ring_log2  = 3;
      add_pw("channel-major pw G5 F6", ACT_RELU, 40, 1, 5, 6, 2, 4, 7, 6, 12, POOL_NONE, 1'b0,
             SUMS_WIDE);
      plan[$].chan_major = 1'b1;
      plan[$].ring_log2  = 3;
      add_pw("channel-major pw max 2x2", ACT_NONE, 70, 1, 8, 9, 1, 4, 6, 7, 13, POOL_2X2, 1'b0,
             SUMS_WIDE);
      plan[$].chan_major = 1'b1;
      plan[$].ring_log2  = 3;
      add_pw("channel-major pw avg 3x3", ACT_RELU6, 30, 1, 3, 10, 1, 2, 8, 5, 17, POOL_3X3, 1'b1,
             SUMS_SMALL);
      plan[$].chan_major = 1'b1;
      plan[$].ring_log2 = 3;
      st = layer_step(
          "channel-major fc",
          ACT_NONE,
          0,
          300,
          2,
          1,
          1,
          8,
          3,
          1,
          5,
          PARAM_RANDOM,
          1,
          1,
          SUMS_WIDE,
          15
      );
      st.mode = MODE_FC;
      st.chan_major = 1'b1;
      plan.push_back(st);
    end
  endfunction

  // DW layers are planned from a generator of their own, so that adding them leaves the random
  // values of the other tests as they were.
  int dw_seed = 7;

  function automatic int dw_range(int lo, int hi);
    int value;
    value = $random(dw_seed);
    return lo + int'((value & 32'h7fff_ffff) % (hi - lo + 1));
  endfunction

  // DW rings lie in banks 16 to 23, clear of the per-PE event banks, and take the fewest banks
  // that hold a storage tile.
  function automatic void add_dw(string name, cmb_act_e act, int out_c, int band, int tile_rows,
                                 int tile_cols, int layer_h, int layer_w, cmb_pool_e pool,
                                 bit pool_avg, bit chan_major, param_style_e style,
                                 sum_style_e sums);
    step_t st;
    st = layer_step(
        name,
        act,
        dw_range(
            1, 127
        ),
        out_c,
        band,
        tile_rows,
        tile_cols,
        16,
        0,
        dw_range(
            0, 1
        ),
        dw_range(
            0, 60
        ),
        style,
        layer_h,
        layer_w,
        sums,
        15
    );
    st.mode = MODE_DW;
    st.pool = pool;
    st.pool_avg = pool_avg;
    st.chan_major = chan_major;
    slice_chans = SLICE_CHANS;
    while (st.ring_log2 < 3 && (max_tile_words(
        out_c, tile_cols
    ) > (256 << st.ring_log2) || (chan_major && chan_major_words(
        st
    ) > (256 << st.ring_log2)))) begin
      st.ring_log2++;
    end
    plan.push_back(st);
  endfunction

  // Depthwise layers of 16, 32, 64, 960 and 1200 channels (two and three slices at 16 PEs), a
  // second slice of a single group and part of its lanes, pooled and channel-major rows, and a
  // throughput step.
  function automatic void plan_dw();
    int wide;
    step_t st;
    wide = SLICE_CHANS + 2 * SLICE_CHANS / 3;
    add_dw($sformatf("dw %0d", GROUP_CHANS / 4), ACT_RELU, GROUP_CHANS / 4, 1, 6, 9, 8, 20,
           POOL_NONE, 1'b0, 1'b0, PARAM_RANDOM, SUMS_WIDE);
    add_dw($sformatf("dw %0d", GROUP_CHANS / 2), ACT_NONE, GROUP_CHANS / 2, 2, 3, 12, 5, 15,
           POOL_NONE, 1'b0, 1'b0, PARAM_CORNER, SUMS_SMALL);
    add_dw($sformatf("dw %0d", GROUP_CHANS), ACT_RELU6, GROUP_CHANS, 0, 6, 6, 7, 10, POOL_NONE,
           1'b0, 1'b0, PARAM_RANDOM, SUMS_WIDE);
    add_dw($sformatf("dw %0d", wide), ACT_RELU, wide, 1, 3, 9, 5, 14, POOL_NONE, 1'b0, 1'b0,
           PARAM_RANDOM, SUMS_WIDE);
    add_dw($sformatf("dw %0d", wide), ACT_NONE, wide, 3, 3, 9, 3, 11, POOL_NONE, 1'b0, 1'b0,
           PARAM_CORNER, SUMS_FULL);
    add_dw($sformatf("dw %0d", 2 * SLICE_CHANS + 3 * GROUP_CHANS / 4), ACT_RELU,
           2 * SLICE_CHANS + 3 * GROUP_CHANS / 4, 1, 3, 6, 3, 8, POOL_NONE, 1'b0, 1'b0,
           PARAM_RANDOM, SUMS_WIDE);
    add_dw("dw partial second slice", ACT_NONE, SLICE_CHANS + GROUP_CHANS / 2 - 3, 1, 3, 6, 4, 8,
           POOL_NONE, 1'b0, 1'b0, PARAM_RANDOM, SUMS_WIDE);
    add_dw("dw eventless", ACT_NONE, GROUP_CHANS + 5, 1, 3, 6, 3, 7, POOL_NONE, 1'b0, 1'b0,
           PARAM_UNIT, SUMS_ZERO);
    add_dw("dw all negative", ACT_RELU, 2 * GROUP_CHANS, 1, 3, 6, 3, 7, POOL_NONE, 1'b0, 1'b0,
           PARAM_RANDOM, SUMS_NEGATIVE);

    add_dw("dw max 2x2", ACT_NONE, GROUP_CHANS, 1, 4, 6, 9, 13, POOL_2X2, 1'b0, 1'b0, PARAM_RANDOM,
           SUMS_WIDE);
    add_dw("dw avg 2x2", ACT_RELU, wide, 1, 2, 6, 4, 13, POOL_2X2, 1'b1, 1'b0, PARAM_RANDOM,
           SUMS_SMALL);
    add_dw("dw max 3x3", ACT_RELU, GROUP_CHANS / 2, 1, 4, 6, 9, 13, POOL_3X3, 1'b0, 1'b0,
           PARAM_CORNER, SUMS_SMALL);
    add_dw("dw avg 3x3", ACT_NONE, wide, 1, 2, 4, 5, 9, POOL_3X3, 1'b1, 1'b0, PARAM_RANDOM,
           SUMS_WIDE);
    add_dw("dw max 3x3 negative", ACT_NONE, GROUP_CHANS / 4, 0, 4, 6, 7, 11, POOL_3X3, 1'b0, 1'b0,
           PARAM_RANDOM, SUMS_NEGATIVE);

    add_dw("dw channel-major", ACT_RELU, GROUP_CHANS / 4, 1, 3, 9, 4, 11, POOL_NONE, 1'b0, 1'b1,
           PARAM_RANDOM, SUMS_WIDE);
    add_dw($sformatf("dw channel-major %0d", wide), ACT_NONE, wide, 1, 3, 9, 3, 12, POOL_NONE, 1'b0,
           1'b1, PARAM_RANDOM, SUMS_WIDE);
    add_dw("dw channel-major max 3x3", ACT_NONE, GROUP_CHANS, 1, 4, 6, 9, 13, POOL_3X3, 1'b0, 1'b1,
           PARAM_RANDOM, SUMS_WIDE);
    add_dw("dw channel-major avg 2x2", ACT_RELU6, wide, 1, 2, 6, 4, 8, POOL_2X2, 1'b1, 1'b1,
           PARAM_RANDOM, SUMS_SMALL);

    // carry tiling: reads clear their sums and fire pauses while the half drops its readiness
    add_dw("dw carry", ACT_RELU, GROUP_CHANS, 1, 6, 6, 11, 10, POOL_NONE, 1'b0, 1'b0, PARAM_RANDOM,
           SUMS_WIDE);
    plan[$].carry = 1'b1;
    add_dw("dw carry avg 2x2", ACT_NONE, 2 * GROUP_CHANS, 1, 6, 6, 10, 12, POOL_2X2, 1'b1, 1'b0,
           PARAM_RANDOM, SUMS_SMALL);
    plan[$].carry = 1'b1;
    add_dw("dw carry max 2x2 odd", ACT_NONE, GROUP_CHANS, 1, 6, 6, 9, 11, POOL_2X2, 1'b0, 1'b0,
           PARAM_RANDOM, SUMS_WIDE);
    plan[$].carry = 1'b1;

    add_knobs(100, 100, 100, 0, 0);
    st = layer_step(
        "dw relu half dense",
        ACT_RELU,
        0,
        9 * GROUP_CHANS,
        0,
        3,
        9,
        16,
        3,
        0,
        0,
        PARAM_RANDOM,
        3,
        9,
        SUMS_SMALL,
        0
    );
    st.mode = MODE_DW;
    add_step(STEP_MEASURE, st, 1);
    add_knobs(70, 80, 70, 20, 8);
  endfunction

  // Random DW layers: any tile that fits the accumulators, pooling on even tiles, either order
  function automatic void plan_dw_random(int count);
    for (int i = 0; i < count; i++) begin
      cmb_pool_e pool;
      int extra;
      int rows;
      int cols;
      int groups;
      int out_c;
      bit chan_major;
      step_t probe;
      pool  = cmb_pool_e'(dw_range(0, 2));
      extra = (pool == POOL_3X3) ? 1 : 0;
      if (pool == POOL_NONE) begin
        rows = dw_range(1, 9);
        cols = dw_range(1, 12);
      end else begin
        rows = 2 * dw_range(1, 4);
        cols = 2 * dw_range(1, 6);
      end
      groups = ACC_DEPTH / (((rows + extra + 2) / 3) * ((cols + extra + 2) / 3));
      if (groups > MAX_GROUPS) groups = MAX_GROUPS;
      out_c = dw_range(1, groups * GROUP_CHANS);
      if (dw_range(0, 2) == 0 && groups == MAX_GROUPS) out_c = dw_range(1, 2 * SLICE_CHANS);
      chan_major = (dw_range(0, 2) == 0);
      probe = layer_step("", ACT_NONE, 0, out_c, 0, rows, cols, 0, 0, 0, 0, PARAM_RANDOM, 1, 1,
                         SUMS_WIDE, 0);
      probe.pool = pool;
      slice_chans = SLICE_CHANS;
      for (int band = 0; band < 4; band++) begin
        probe.band = band;
        while (chan_major && chan_major_words(
            probe
        ) > 2048) begin
          probe.out_c = (probe.out_c + 1) / 2;
        end
      end
      add_knobs(dw_range(20, 100), dw_range(20, 100), dw_range(20, 100), dw_range(0, 60), dw_range(
                0, 20));
      add_dw($sformatf("dw random %0d", i), cmb_act_e'(dw_range(0, 2)), probe.out_c, dw_range(0, 3),
             rows, cols, dw_range(1, 2 * rows + 1), dw_range(1, 2 * cols + 1), pool, dw_range(0, 1),
             chan_major, param_style_e'(dw_range(0, 2)), sum_style_e'(dw_range(0, 4)));
    end
    add_knobs(70, 80, 70, 20, 8);
  endfunction

  // MAIN
  initial begin
    int    random_layers;
    string only;
    rst_n         = 1'b0;
    flush         = 1'b0;
    job.job_valid = 1'b0;
    job.job       = '0;
    desc          = '0;
    geom          = '0;
    errors        = 0;
    pauses        = 0;
    set_knobs('{70, 80, 70, 20, 8});
    reset_models();
    if (!$value$plusargs("random_layers=%d", random_layers)) random_layers = 6;
    if (!$value$plusargs("test=%s", only)) only = "";
    void'($value$plusargs("dw_seed=%d", dw_seed));

    if (only == "" || only == "basic") plan_basic();
    if (only == "" || only == "relu") plan_relu();
    if (only == "" || only == "corners") plan_corners();
    if (only == "" || only == "partial") plan_partial();
    if (only == "" || only == "bands") plan_bands();
    if (only == "" || only == "zero_tile") plan_zero_tile();
    if (only == "" || only == "ring") plan_ring();
    if (only == "" || only == "errors") plan_errors();
    if (only == "" || only == "flush_reset") plan_flush_reset();
    if (only == "" || only == "random") plan_random(random_layers);
    if (only == "" || only == "throughput") plan_throughput();
    if (only == "" || only == "pool") plan_pool();
    if (only == "" || only == "chan_major") plan_chan_major();
    if (only == "" || only == "dw") plan_dw();
    if (only == "" || only == "dw_random") plan_dw_random(random_layers);
    if (NUM_PE == 16) begin
      if (only == "" || only == "pw") plan_pw();
      if (only == "" || only == "pw_pool") plan_pw_pool();
    end
    if (only == "" || only == "fc") plan_fc();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    foreach (plan[i]) begin
      if (plan[i].kind != STEP_KNOBS) $display("step %0d: %s", i, plan[i].name);
      execute(plan[i]);
    end

    if (only == "" || only == "pool") begin
      if (cover_pool_round == 0) fail("no average that rounds");
      if (cover_pool_negative == 0) fail("no negative max-pooled output");
      if (cover_pool_partial == 0) fail("no clipped pooling window");
      if (cover_bias_only == 0) fail("no output from bias alone");
    end
    if (only == "") begin
      if (cover_ties_up == 0 || cover_ties_down == 0) fail("no rounding ties of both signs");
      if (cover_sat_high == 0 || cover_sat_low == 0) fail("no saturation of both signs");
      if (cover_skipped == 0) fail("no sum skipped the requantizer");
    end
    if (records_checked == 0 || events_checked == 0) fail("nothing was checked");
    if ((only == "" || only == "dw") && (pauses == 0)) fail("no read pause under carry tiling");

    $display(
        "fire NUM_PE=%0d: %0d storage tiles and %0d events checked, %0d jobs, %0d stall cycles, %0d ring wraps",
        NUM_PE, records_checked, events_checked, accepted_jobs, stall_cycles, ring_wraps);
    $display(
        "cover: ties up %0d, ties down %0d, saturation high %0d low %0d, skipped %0d, empty rows %0d",
        cover_ties_up, cover_ties_down, cover_sat_high, cover_sat_low, cover_skipped,
        cover_empty_rows);
    $display(
        "cover: pooled averages rounded %0d, negative maxima %0d, clipped windows %0d, bias only %0d",
        cover_pool_round, cover_pool_negative, cover_pool_partial, cover_bias_only);
    if (errors == 0) begin
      $display("PASS tb_fire NUM_PE=%0d", NUM_PE);
    end else begin
      $display("FAIL tb_fire NUM_PE=%0d: %0d errors", NUM_PE, errors);
    end
    $finish;
  end

endmodule
