// Merge sequencer: fetches and checks a MERGE descriptor, then runs its loads, merge jobs and stores.
module cmb_cmdproc_merge
  import cmb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  stop,
    input  logic                  start,
    input  logic     [AXI_AW-1:0] desc_addr,
    output logic                  done,
    output logic                  error,
    output cmb_err_e              error_code,

    // DMA JOBS
    output logic                       job_valid,
    input  logic                       job_ready,
    output cmb_dma_job_t               job,
    input  logic                       done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_done_t              dma_done,     // kind, events and error
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       fetch_valid,
    input  logic          [AXI_DW-1:0] fetch_data,
    input  logic                       fetch_last,

    cmb_merge_if.seq merge,

    // COUNTERS
    output logic [ 4:0] stat_events,
    output logic [15:0] stat_macs,
    output logic        stat_stall_input,
    output logic        stat_stall_output
);

  localparam int DESC_WORDS = 16;
  localparam logic [7:0] MERGE_BEATS = 8'(DESC_WORDS * 4 / (AXI_DW / 8));
  localparam int FRAME_COLS = 1 << EV_COL_W;

  typedef enum logic [3:0] {
    M_IDLE,
    M_FETCH,
    M_FETCH_WAIT,
    M_CHECK,
    M_COUNT,
    M_CLEAR,
    M_TILES,
    M_STORE,
    M_OUT,
    M_FINISH,
    M_HALT
  } state_e;

  state_e                               state_q;
  logic          [    AXI_AW-1:0]       desc_addr_q;

  // DESCRIPTOR
  logic          [DESC_WORDS-1:0][31:0] desc_q;
  logic          [           1:0]       beat_q;
  cmb_merge_op_e                        op;
  cmb_act_e                             act;
  logic                                 chan_major;
  logic          [           7:0]       relu6_code;
  logic          [          15:0]       width;
  logic          [          15:0]       height;
  logic          [          15:0]       channels;
  logic          [          11:0]       strip_w;
  logic          [           1:0]       band;
  logic          [           7:0]       slices;
  logic          [    AXI_AW-1:0]       a_ptab;
  logic          [    AXI_AW-1:0]       b_ptab;
  logic          [    AXI_AW-1:0]       out_ptab;
  logic          [    AXI_AW-1:0]       out_region;
  logic          [           5:0]       shift;

  assign op         = cmb_merge_op_e'(desc_q[0][1:0]);
  assign act        = cmb_act_e'(desc_q[0][3:2]);
  assign chan_major = desc_q[0][4];
  assign relu6_code = desc_q[0][31:24];
  assign width      = desc_q[1][15:0];
  assign height     = desc_q[1][31:16];
  assign channels   = desc_q[2][15:0];
  assign strip_w    = desc_q[3][11:0];
  assign band       = desc_q[3][13:12];
  assign slices     = desc_q[3][31:24];
  assign a_ptab     = {desc_q[5][AXI_AW-33:0], desc_q[4]};
  assign b_ptab     = {desc_q[7][AXI_AW-33:0], desc_q[6]};
  assign out_ptab   = {desc_q[9][AXI_AW-33:0], desc_q[8]};
  assign out_region = {desc_q[11][AXI_AW-33:0], desc_q[10]};
  assign shift      = desc_q[15][5:0];

  // CHECK
  // One set of storage parameters describes both inputs, so a residual add of lists that were
  // stored differently cannot be described. What is checked is that the set is usable.
  logic bad;
  logic reserved_bad;
  logic align_bad;
  logic wide_band;

  assign reserved_bad = (desc_q[0][23:5] != '0) || (desc_q[2][31:16] != '0)
                        || (desc_q[3][23:14] != '0) || (desc_q[5][31:AXI_AW-32] != '0)
                        || (desc_q[7][31:AXI_AW-32] != '0) || (desc_q[9][31:AXI_AW-32] != '0)
                        || (desc_q[11][31:AXI_AW-32] != '0) || (desc_q[15][31:6] != '0);
  assign align_bad = (a_ptab[3:0] != '0) || (out_ptab[3:0] != '0) || (out_region[3:0] != '0)
                     || ((op == MERGE_OP_ADD) && (b_ptab[3:0] != '0));
  assign wide_band = (16'(strip_w) < width) && (strip_w < 12'(2 * band));
  assign bad = (desc_q[0][1:0] == 2'd3) || (desc_q[0][3:2] == 2'd3)
               || ((act == ACT_RELU6) && ((relu6_code == '0) || (relu6_code > 8'd127)))
               || (width == '0) || (height == '0) || (channels == '0)
               || (channels > 16'(MAX_CHANNELS)) || (strip_w == '0)
               || (strip_w > 12'(FRAME_COLS)) || (slices == '0) || (shift == '0)
               || wide_band || reserved_bad || align_bad;

  // TILE WALK
  // Storage tiles go by strip, slice and row, as the pointer table. The walk belongs to the loads,
  // which run one tile ahead of the merge.
  logic [15:0] strips_q;
  logic [15:0] blocks_q;  // strips times slices
  logic [15:0] count_col_q;
  logic [15:0] strip_q;
  logic [ 7:0] slice_q;
  logic [15:0] row_q;
  logic [15:0] col_base_q;
  logic [15:0] block_q;  // strip * slices + slice
  logic        last_tile;
  logic        first_store_q;
  logic [15:0] stores_open_q;
  logic        store_room;
  logic        store_issue;
  logic        store_done;
  logic        load_done;
  logic        gap;

  assign gap = (op != MERGE_OP_ADD);
  assign last_tile  = (row_q == height - 1'b1) && (slice_q == slices - 1'b1)
                      && (strip_q == strips_q - 1'b1);
  assign load_done = done_valid && (dma_done.kind == JOB_ELOAD);
  assign store_done = done_valid && ((dma_done.kind == JOB_ESTORE) || (dma_done.kind == JOB_DSTORE));

  // BUFFER SETS
  // Tile k is loaded into set k mod 2. A set is full from the end of its loads until the merge
  // job that reads it is done.
  typedef struct packed {
    logic [15:0] events_a;
    logic [15:0] events_b;
    logic [15:0] row;
    logic [15:0] strip;
    logic [7:0]  slice;
    logic [15:0] col_base;
    logic        last;
  } loaded_t;

  loaded_t [1:0] loaded_q;
  logic    [1:0] full_q;

  // LOADER
  typedef enum logic [2:0] {
    L_IDLE,
    L_WAIT,
    L_LOAD_A,
    L_WAIT_A,
    L_LOAD_B,
    L_WAIT_B,
    L_END
  } load_state_e;

  load_state_e load_state_q;
  logic        load_set_q;
  logic        load_request;

  assign load_request = (load_state_q == L_LOAD_A) || (load_state_q == L_LOAD_B);

  // MERGER
  typedef enum logic [1:0] {
    G_IDLE,
    G_WAIT,
    G_STORE,
    G_RUN
  } merge_state_e;

  merge_state_e        merge_state_q;
  logic                merge_set_q;
  loaded_t             current;
  logic         [11:0] strip_cols;
  logic                store_request;

  assign current = loaded_q[merge_set_q];
  assign strip_cols = ((width - current.col_base) < 16'(strip_w)) ? 12'(width - current.col_base)
                                                                   : strip_w;
  assign store_request = (merge_state_q == G_STORE) || (state_q == M_STORE);

  // A store is offered only while fewer than two are open, a done of this cycle counted, as in
  // the layer sequencer. A due store keeps the port from the loads even while it waits, so that
  // the merge of its tile starts as soon as a slot frees.
  assign store_room = (stores_open_q < 16'd2) || store_done;

  // JOBS
  // The loads and the stores share the job port. The source of an offered job is held until it
  // is taken, so the job stays stable.
  typedef enum logic [1:0] {
    J_FETCH,
    J_LOAD,
    J_STORE
  } job_source_e;

  logic              job_valid_q;
  job_source_e       job_source_q;
  logic        [3:0] tag_q;
  logic              merge_valid_q;
  logic              job_taken;

  assign job_valid   = job_valid_q;
  assign job_taken   = job_valid_q && job_ready;
  assign store_issue = job_taken && ((job.kind == JOB_ESTORE) || (job.kind == JOB_DSTORE));

  always_comb begin
    job     = '0;
    job.tag = tag_q;
    case (job_source_q)
      J_LOAD: begin
        job.kind = JOB_ELOAD;
        job.addr = (load_state_q == L_LOAD_B) ? b_ptab : a_ptab;
        job.row_first = row_q;
        job.row_last = row_q;
        job.strip_first = block_q;
        job.strip_join = 4'd1;
        job.strips = blocks_q;
        job.slices = 8'd1;
        job.rows = height;
        job.frame_row = row_q;
        job.frame_col = col_base_q;
        job.buf_bank       = EVT_BANK_W'(load_set_q ? MERGE_SET_BANKS : 0)
                           + EVT_BANK_W'((load_state_q == L_LOAD_B) ? MERGE_B_BANK : MERGE_A_BANK);
        job.buf_banks_log2 = gap ? 3'(MERGE_BUF_LOG2) : 3'(MERGE_ADD_LOG2);
      end
      J_STORE: begin
        if (op == MERGE_OP_DENSE) begin
          job.kind  = JOB_DSTORE;
          job.addr  = out_ptab;
          job.bytes = channels;
        end else begin
          job.kind           = JOB_ESTORE;
          job.addr           = out_region;
          job.records        = 8'd1;
          job.first_of_layer = first_store_q;
        end
      end
      default: begin
        job.kind  = JOB_FETCH;
        job.addr  = desc_addr_q;
        job.beats = MERGE_BEATS;
      end
    endcase
  end

  always_comb begin
    merge.job          = '0;
    merge.job.a_events = current.events_a;
    merge.job.b_events = current.events_b;
    merge.job.width    = strip_cols;
    merge.job.band     = band;
    merge.job.col_base = current.col_base[11:0];
    merge.job.row      = current.row;
    merge.job.strip    = current.strip;
    merge.job.slice    = current.slice;
    merge.job.buffer   = merge_set_q;
    case (state_q)
      M_CLEAR: merge.job.kind = MJ_CLEAR;
      M_OUT: begin
        merge.job          = '0;
        merge.job.kind     = MJ_OUT;
        merge.job.width    = 12'd1;
        merge.job.to_dense = (op == MERGE_OP_DENSE);
      end
      default: merge.job.kind = gap ? MJ_SUM : MJ_ADD;
    endcase
  end

  assign merge.job_valid = merge_valid_q;

  // STATE
  logic error_q;
  logic failed_q;  // a job of this merge came back with an error
  logic tile_done;  // the merge job of the current set has read its inputs

  assign tile_done = (merge_state_q == G_RUN) && merge.done_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q       <= M_IDLE;
      desc_q        <= '0;
      beat_q        <= '0;
      desc_addr_q   <= '0;
      error_q       <= 1'b0;
      failed_q      <= 1'b0;
      job_valid_q   <= 1'b0;
      job_source_q  <= J_FETCH;
      merge_valid_q <= 1'b0;
      tag_q         <= '0;
      strips_q      <= '0;
      blocks_q      <= '0;
      count_col_q   <= '0;
      strip_q       <= '0;
      slice_q       <= '0;
      row_q         <= '0;
      col_base_q    <= '0;
      block_q       <= '0;
      first_store_q <= 1'b0;
      stores_open_q <= '0;
      loaded_q      <= '0;
      full_q        <= '0;
      load_state_q  <= L_IDLE;
      load_set_q    <= 1'b0;
      merge_state_q <= G_IDLE;
      merge_set_q   <= 1'b0;
    end else begin
      if (job_taken) begin
        job_valid_q <= 1'b0;
        tag_q       <= tag_q + 1'b1;
      end
      if (merge_valid_q && merge.job_ready) merge_valid_q <= 1'b0;
      if ((state_q != M_IDLE) && done_valid && dma_done.error) failed_q <= 1'b1;
      // Store completions of an earlier layer can still arrive while idle, so only a running merge counts.
      if (state_q != M_IDLE) stores_open_q <= stores_open_q + 16'(store_issue) - 16'(store_done);

      // JOB OFFERS
      if (!job_valid_q && (state_q == M_TILES || state_q == M_STORE)) begin
        if (store_request) begin
          job_valid_q  <= store_room;
          job_source_q <= J_STORE;
        end else if (load_request) begin
          job_valid_q  <= 1'b1;
          job_source_q <= J_LOAD;
        end
      end

      case (state_q)
        M_IDLE: begin
          if (start) begin
            state_q       <= M_FETCH;
            desc_addr_q   <= desc_addr;
            stores_open_q <= '0;
            beat_q        <= '0;
            job_valid_q   <= 1'b1;
            job_source_q  <= J_FETCH;
          end
        end
        M_FETCH: begin
          if (job_taken) state_q <= M_FETCH_WAIT;
        end
        M_FETCH_WAIT: begin
          if (fetch_valid) begin
            desc_q[4*beat_q+:4] <= fetch_data;
            beat_q              <= beat_q + 1'b1;
          end
          if (done_valid && (dma_done.kind == JOB_FETCH)) state_q <= M_CHECK;
        end
        M_CHECK: begin
          if (bad) begin
            error_q <= 1'b1;
            state_q <= M_HALT;
          end else begin
            state_q       <= M_COUNT;
            strips_q      <= '0;
            blocks_q      <= '0;
            count_col_q   <= '0;
            first_store_q <= 1'b1;
          end
        end

        // Strips are counted by stepping over the width, which takes one cycle a strip.
        M_COUNT: begin
          if (count_col_q >= width) begin
            strip_q     <= '0;
            slice_q     <= '0;
            row_q       <= '0;
            col_base_q  <= '0;
            block_q     <= '0;
            full_q      <= '0;
            load_set_q  <= 1'b0;
            merge_set_q <= 1'b0;
            if (gap) begin
              state_q       <= M_CLEAR;
              merge_valid_q <= 1'b1;
            end else begin
              state_q       <= M_TILES;
              load_state_q  <= L_WAIT;
              merge_state_q <= G_WAIT;
            end
          end else begin
            count_col_q <= count_col_q + 16'(strip_w);
            strips_q    <= strips_q + 1'b1;
            blocks_q    <= blocks_q + 16'(slices);
          end
        end
        M_CLEAR: begin
          if (merge.done_valid) begin
            state_q       <= M_TILES;
            load_state_q  <= L_WAIT;
            merge_state_q <= G_WAIT;
          end
        end
        M_TILES: begin
          if (tile_done && current.last) begin
            merge_state_q <= G_IDLE;
            if (gap) begin
              state_q <= M_STORE;
            end else begin
              state_q <= M_FINISH;
            end
          end
        end
        M_STORE: begin
          if (job_taken && (job_source_q == J_STORE)) begin
            first_store_q <= 1'b0;
            merge_valid_q <= 1'b1;
            state_q       <= M_OUT;
          end
        end
        M_OUT: begin
          if (merge.done_valid) state_q <= M_FINISH;
        end
        M_FINISH: begin
          if (done) state_q <= M_IDLE;
        end
        M_HALT:  ;
        default: state_q <= M_IDLE;
      endcase

      // LOADS
      case (load_state_q)
        L_WAIT: begin
          if (!full_q[load_set_q]) load_state_q <= L_LOAD_A;
        end
        L_LOAD_A: begin
          if (job_taken && (job_source_q == J_LOAD)) load_state_q <= L_WAIT_A;
        end
        L_WAIT_A: begin
          if (load_done) begin
            loaded_q[load_set_q].events_a <= dma_done.events;
            loaded_q[load_set_q].events_b <= '0;
            if (!gap) load_state_q <= L_LOAD_B;
          end
        end
        L_LOAD_B: begin
          if (job_taken && (job_source_q == J_LOAD)) load_state_q <= L_WAIT_B;
        end
        L_WAIT_B: begin
          if (load_done) loaded_q[load_set_q].events_b <= dma_done.events;
        end
        default: ;
      endcase

      // Set filled, walk on
      if (((load_state_q == L_WAIT_A) && gap && load_done)
          || ((load_state_q == L_WAIT_B) && load_done)) begin
        full_q[load_set_q]            <= 1'b1;
        loaded_q[load_set_q].row      <= row_q;
        loaded_q[load_set_q].strip    <= strip_q;
        loaded_q[load_set_q].slice    <= slice_q;
        loaded_q[load_set_q].col_base <= col_base_q;
        loaded_q[load_set_q].last     <= last_tile;
        load_set_q                    <= !load_set_q;
        load_state_q                  <= last_tile ? L_END : L_WAIT;
        if (row_q != height - 1'b1) begin
          row_q <= row_q + 1'b1;
        end else begin
          row_q   <= '0;
          block_q <= block_q + 1'b1;
          if (slice_q != slices - 1'b1) begin
            slice_q <= slice_q + 1'b1;
          end else begin
            slice_q    <= '0;
            strip_q    <= strip_q + 1'b1;
            col_base_q <= col_base_q + 16'(strip_w);
          end
        end
      end

      // MERGES
      case (merge_state_q)
        G_WAIT: begin
          if (full_q[merge_set_q]) begin
            if (gap) begin
              merge_state_q <= G_RUN;
              merge_valid_q <= 1'b1;
            end else begin
              merge_state_q <= G_STORE;
            end
          end
        end
        G_STORE: begin
          if (job_taken && (job_source_q == J_STORE)) begin
            first_store_q <= 1'b0;
            merge_valid_q <= 1'b1;
            merge_state_q <= G_RUN;
          end
        end
        G_RUN: begin
          if (merge.done_valid) begin
            full_q[merge_set_q] <= 1'b0;
            merge_set_q         <= !merge_set_q;
            merge_state_q       <= G_WAIT;
          end
        end
        default: ;
      endcase
      if (tile_done && current.last) merge_state_q <= G_IDLE;

      // A drain offers nothing new. Jobs already offered stay until the flush drops them.
      if (stop) begin
        job_valid_q   <= job_valid_q && !job_ready;
        merge_valid_q <= merge_valid_q && !merge.job_ready;
      end
    end
  end

  // A merge that met an error or an abort never completes. The flush ends it.
  assign done = (state_q == M_FINISH) && (stores_open_q == '0) && !store_issue && !stop && !failed_q;
  assign error = error_q;
  assign error_code = error_q ? ERR_DESC_MERGE : ERR_NONE;

  // MERGE PARAMETERS
  // The parameters go to the store engine and the record port, so the select is registered. It
  // rises with the fetch and falls a cycle after the completion, when nothing of the merge is left.
  logic active_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q <= 1'b0;
    end else begin
      active_q <= start || ((state_q != M_IDLE) && (state_q != M_HALT) && !done);
    end
  end

  assign merge.active = active_q;
  assign merge.act = act;
  assign merge.relu6_code = relu6_code;
  assign merge.chan_major = chan_major;
  assign merge.mult_a = desc_q[13];
  assign merge.mult_b = desc_q[14];
  assign merge.shift = shift;
  assign merge.channels = channels;
  assign merge.out_region = out_region;
  assign merge.out_region_bytes = desc_q[12];
  assign merge.out_ptab = out_ptab;
  assign merge.strips = gap ? 16'd1 : strips_q;
  assign merge.slices = gap ? 8'd1 : slices;
  assign merge.rows = gap ? 16'd1 : height;

  // COUNTERS
  assign stat_events = merge.stat_events;
  assign stat_macs = merge.stat_macs;
  assign stat_stall_input = (merge_state_q == G_WAIT) && !full_q[merge_set_q];
  assign stat_stall_output = merge.stall_output;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_seq;
  assign unused_seq = fetch_last;
  // verilator lint_on UNUSEDSIGNAL

endmodule
