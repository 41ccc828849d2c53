// Layer sequencer that overlaps the input loads, dispatch, fire and stores of a layer's work units.
module cmb_cmdproc_seq
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
  import cmb_pkg::cmb_dma_job_t, cmb_pkg::cmb_dma_done_t;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    // The sequencer reads only the tiling, placement and address fields of the layer.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_desc_t desc,
    input  cmb_geom_t geom,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      start,
    input  logic      preloaded,   // with start: weights and parameters are already in the sub-bank
    input  logic      stop,        // issue nothing more and wait for the flush
    output logic      finish,      // the layer's last store and last fire are done in this cycle
    output logic      layer_done,
    output logic      fire_error,
    output logic      weights_in,  // own weight and parameter loads done, until the next start

    // DMA JOBS
    output logic                    job_valid,
    input  logic                    job_ready,
    output cmb_dma_job_t            job,
    input  logic                    done_valid,
    // Dones are matched by kind, so the tag is not read.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_done_t           done,
    // verilator lint_on UNUSEDSIGNAL

    cmb_tile_if.seq tile,
    cmb_fire_if.seq fire
);

  import cmb_pkg::*;

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_WEIGHTS,
    SQ_WEIGHTS_WAIT,
    SQ_PARAMS,
    SQ_PARAMS_WAIT,
    SQ_RUN
  } seq_state_e;

  // Input tile held in buffer A or B
  typedef struct packed {
    logic signed [15:0]      frame_row;
    logic signed [15:0]      frame_col;
    logic [15:0]             out_row;
    logic [15:0]             out_col;
    logic [7:0]              rows;
    logic [7:0]              cols;
    logic [15:0]             strip;
    logic [7:0]              records;
    logic                    spill;
    logic                    last;       // last input tile of the layer
    logic [15:0]             events;
  } tile_info_t;

  // Work unit held in accumulator half 0 or 1
  typedef struct packed {
    cmb_fire_job_t fire;
    logic [7:0]    records;
    logic          first;
    logic          last;     // last work unit of the layer
  } unit_info_t;

  seq_state_e               state_q;

  // LAYER CONSTANTS
  logic        [       2:0] ksize;
  logic        [       1:0] pad;
  logic                     stride2;
  logic                     carry;
  logic                     pool3;
  logic                     is_dw;
  logic                     dense;
  logic                     streamed;
  logic        [       3:0] right_halo;  // K - 1 - pad - (S - 1), signed
  logic        [AXI_AW-1:0] weight_addr;
  logic        [AXI_AW-1:0] in_ptab_addr;
  logic        [AXI_AW-1:0] out_region_addr;
  logic        [AXI_AW-1:0] dense_addr;
  logic        [       4:0] image_pes;

  assign ksize           = desc.ctrl.ksize;
  assign pad             = desc.ctrl.pad;
  assign stride2         = desc.ctrl.stride2;
  assign carry           = desc.ctrl.carry;
  assign pool3           = (desc.ctrl.pool == POOL_3X3);
  assign is_dw           = (desc.ctrl.mode == MODE_DW);
  assign dense           = desc.ctrl.in_dense;
  assign streamed        = (desc.blocks != '0);
  assign right_halo      = 4'(ksize) - 4'(pad) - (stride2 ? 4'd2 : 4'd1);
  assign weight_addr     = {desc.weight_hi[7:0], desc.weight_lo};
  assign in_ptab_addr    = {desc.in_ptab_hi[7:0], desc.in_ptab_lo};
  assign out_region_addr = {desc.out_region_hi[7:0], desc.out_region_lo};
  assign dense_addr      = {desc.dense_addr_hi[7:0], desc.dense_addr_lo};
  assign image_pes       = (desc.ctrl.mode == MODE_PW) ? desc.groups_g : 5'(NUM_PE);

  // LOAD POSITION
  logic        [15:0] strip_q;
  logic        [15:0] strip_first_q;
  logic               load_buffer_q;
  logic               load_ready;
  logic               last_tile;
  logic               last_strip;
  logic        [15:0] out_row_q;
  logic        [15:0] out_col_q;
  logic        [ 7:0] rows_q;
  logic        [ 7:0] cols_q;
  logic        [ 7:0] records_q;
  logic signed [15:0] frame_row_q;
  logic signed [15:0] frame_col_q;
  logic        [15:0] row_first_q;
  logic        [15:0] row_last_q;
  logic        [15:0] col_first_q;
  logic        [15:0] col_last_q;

  // DISPATCH POSITION
  logic [7:0] slice_q;
  logic       dispatch_buffer_q;
  logic       dispatch_half_q;  // work unit index mod 2
  logic       first_unit_q;
  logic       units_given_q;  // every unit of the layer went to the dispatcher
  logic       last_slice;

  assign last_slice = (16'(slice_q) + 16'd1 == 16'(geom.slices));

  // FIRE AND STORE POSITION
  logic                         fire_half_q;
  logic                         store_half_q;
  logic                         final_store_q;  // the last unit's store is queued

  // INPUT BUFFERS
  logic                  tile_spill;
  logic [EVT_BANK_W-1:0] load_bank;
  logic [EVT_BANK_W-1:0] dispatch_bank;
  logic [           2:0] buf_banks_log2;

  assign tile_spill = carry && !last_tile;
  // Depthwise buffers are the halves of the per-PE banks, named 0 for A and 1 for B.
  always_comb begin
    if (is_dw) begin
      load_bank      = EVT_BANK_W'(load_buffer_q);
      dispatch_bank  = EVT_BANK_W'(dispatch_buffer_q);
      buf_banks_log2 = '0;
    end else begin
      load_bank = desc.ibuf_bank + (load_buffer_q ? EVT_BANK_W'(1 << desc.ibuf_banks_log2) : '0);
      dispatch_bank = desc.ibuf_bank
                      + (dispatch_buffer_q ? EVT_BANK_W'(1 << desc.ibuf_banks_log2) : '0);
      buf_banks_log2 = desc.ibuf_banks_log2;
    end
  end

  // SCOREBOARD
  // A buffer is busy from its event load until every slice of its tile has been dispatched.
  // A half is busy from its unit's tile job until that unit is fired and its store queued.
  logic       [1:0] wsub_busy_q;  // weight sub-banks in use by the running layer
  logic       [1:0] buffer_busy_q;
  logic       [1:0] buffer_loaded_q;  // event load done
  logic       [1:0] buffer_taken_q;  // event load taken by the DMA
  logic       [1:0] half_busy_q;
  logic       [1:0] half_dispatched_q;  // dispatch done has pulsed
  logic       [1:0] half_firing_q;  // fire has taken the unit's job
  logic       [1:0] half_fired_q;  // fire done has pulsed
  logic       [1:0] half_stored_q;  // store queued
  logic       [1:0] half_retire;
  logic       [1:0] eloads_q;  // input loads queued whose done has not been seen
  logic             eload_buffer_q;  // buffer of the oldest of them
  logic       [1:0] dispatch_open_q;  // tile jobs given whose done has not pulsed
  logic             dispatch_full;
  logic       [7:0] done_slice_q;  // slice, half and buffer of the oldest open tile job
  logic             done_half_q;
  logic             done_buffer_q;
  logic             done_last_slice;
  logic             fire_busy_q;  // fire job given, done not yet pulsed
  logic       [1:0] stores_q;  // stores queued and not done, at most two
  tile_info_t [1:0] tile_info_q;
  unit_info_t [1:0] unit_info_q;
  tile_info_t       dispatch_tile;
  logic             weights_free;
  logic             layer_start;

  assign dispatch_tile = tile_info_q[dispatch_buffer_q];
  assign weights_free = !wsub_busy_q[desc.weight_sub];
  assign layer_start = (state_q == SQ_IDLE) && start;

  // The depthwise dispatcher holds two open jobs, so that its streams run into the next unit
  // without draining. Dones come in job order.
  assign dispatch_full = is_dw ? (dispatch_open_q == 2'd2) : (dispatch_open_q != '0);
  assign done_last_slice = (16'(done_slice_q) + 16'd1 == 16'(geom.slices));
  assign half_retire = half_fired_q & half_stored_q;

  // STREAMED WEIGHT BLOCKS
  logic              block_load_sub;
  logic [AXI_AW-1:0] block_load_addr;
  logic              block_ready;
  logic              block_sub;
  logic [      11:0] block_first;
  logic              unit_open;
  logic              last_block;
  logic              unit_given;
  logic              unit_done;

  // DMA DONES
  logic              wload_done;
  logic              eload_done;
  logic              store_done;

  // Dones count only while a layer runs, because the merge sequencer's jobs complete on the
  // same port.
  logic              layer_done_valid;

  assign layer_done_valid = done_valid && (state_q != SQ_IDLE);
  assign wload_done = layer_done_valid && (done.kind == JOB_WLOAD);
  assign eload_done = layer_done_valid && ((done.kind == JOB_ELOAD) || (done.kind == JOB_DLOAD));
  assign store_done = layer_done_valid && (done.kind == JOB_ESTORE);
  // The layer also waits for its last fire done, which can come after the last store is written.
  logic last_store;
  logic stored_all_q;

  assign last_store = store_done && final_store_q && (stores_q == 2'd1);
  assign finish     = (state_q == SQ_RUN) && (last_store || stored_all_q)
                      && (!fire_busy_q || fire.done);

  // ISSUE
  // Weights go first, then stores ahead of loads, because fire's records wait for their store
  // while a load has the rest of a tile's dispatch to finish in.
  logic port_free;
  logic weights_loaded;
  logic want_store;
  logic want_load;
  logic issue_weights;
  logic issue_params;
  logic want_block;
  logic issue_block;
  logic issue_store;
  logic issue_load;
  logic issue_tile;
  logic issue_fire;
  logic job_valid_q;
  logic tile_valid_q;

  assign port_free = !job_valid_q && !stop;
  assign want_store = half_firing_q[store_half_q] && !half_stored_q[store_half_q]
                      && (stores_q != 2'd2);
  // An event load may be queued behind the one in flight, so that the DMA reads its pointer
  // entries and packets while the other's packets stream. The second one waits for the layer's
  // weights, which it would otherwise delay. The dense loader takes one load at a time.
  assign want_load = load_ready && !buffer_busy_q[load_buffer_q]
                     && ((eloads_q == '0) || (!dense && (eloads_q == 2'd1) && weights_loaded));
  assign issue_weights = port_free && (state_q == SQ_WEIGHTS) && weights_free
                         && (desc.weight_words != '0);
  assign issue_params = port_free && (state_q == SQ_PARAMS) && (desc.param_words != '0);
  assign issue_block = port_free && want_block;
  assign issue_store = port_free && want_store && !want_block;
  assign issue_load = port_free && want_load && !issue_weights && !issue_params && !want_block
                      && !want_store;

  // Only fire reads the parameters, so dispatch starts once the weights are in and the
  // parameter load overlaps the first work units.
  logic params_in;
  logic params_done;

  assign params_done = ((state_q == SQ_PARAMS) && (desc.param_words == '0))
                       || ((state_q == SQ_PARAMS_WAIT) && wload_done);

  assign weights_loaded = (state_q == SQ_PARAMS) || (state_q == SQ_PARAMS_WAIT)
                          || (state_q == SQ_RUN);
  assign params_in = (state_q == SQ_RUN);
  logic unit_ready;

  // Depthwise streams follow the loader's word counts, so a depthwise tile is dispatched as soon
  // as its load has been taken and has restarted the counts of its buffer.
  assign unit_ready = !units_given_q && !half_busy_q[dispatch_half_q]
                      && (is_dw ? buffer_taken_q[dispatch_buffer_q] : buffer_loaded_q[dispatch_buffer_q]);

  // A later block of a unit waits until the earlier one has drained, so that no half ever counts
  // operations of two blocks at once.
  always_comb begin
    if (stop || dispatch_full || tile_valid_q) begin
      issue_tile = 1'b0;
    end else if (streamed) begin
      issue_tile = block_ready && (unit_open || unit_ready);
    end else begin
      issue_tile = weights_loaded && unit_ready;
    end
  end
  assign unit_given = issue_tile && last_block;

  cmb_cmdproc_blocks u_blocks (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .layer_start   (layer_start),
      .run           (state_q == SQ_RUN),
      .weight_sub    (desc.weight_sub),
      .blocks        (desc.blocks),
      .block_channels(desc.block_channels),
      .weight_words  (desc.weight_words),
      .image_pes     (image_pes),
      .weight_addr   (weight_addr),
      .want_load     (want_block),
      .issue_load    (issue_block),
      .load_sub      (block_load_sub),
      .load_addr     (block_load_addr),
      .load_done     (wload_done && (state_q == SQ_RUN)),
      .units_given   (units_given_q),
      .last_unit     (dispatch_tile.last && last_slice),
      .dispatch_half (dispatch_half_q),
      .block_ready   (block_ready),
      .block_sub     (block_sub),
      .block_first   (block_first),
      .unit_open     (unit_open),
      .last_block    (last_block),
      .issue_tile    (issue_tile),
      .tile_done     (tile.done),
      .drained       (tile.drained),
      .unit_done     (unit_done),
      .block_loading (tile.block_wait)
  );
  assign issue_fire = !stop && params_in && !fire_busy_q && half_dispatched_q[fire_half_q]
                      && !half_firing_q[fire_half_q];

  // INPUT TILES
  cmb_cmdproc_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .desc       (desc),
      .geom       (geom),
      .layer_start(layer_start),
      .issue_load (issue_load),
      .load_ready (load_ready),
      .load_buffer(load_buffer_q),
      .last_tile  (last_tile),
      .last_strip (last_strip),
      .strip      (strip_q),
      .strip_first(strip_first_q),
      .out_row    (out_row_q),
      .out_col    (out_col_q),
      .rows       (rows_q),
      .cols       (cols_q),
      .records    (records_q),
      .frame_row  (frame_row_q),
      .frame_col  (frame_col_q),
      .row_first  (row_first_q),
      .row_last   (row_last_q),
      .col_first  (col_first_q),
      .col_last   (col_last_q)
  );

  // JOBS
  cmb_dma_job_t        job_q;
  logic          [3:0] tag_q;
  cmb_tile_job_t       tile_job_q;
  logic                fire_valid_q;
  cmb_fire_job_t       fire_job_q;
  logic                job_taken;
  logic                tile_taken;
  logic                fire_taken;
  cmb_dma_job_t        next_job;
  logic          [7:0] store_records;
  logic                store_first;
  logic                store_last;

  assign job_taken     = job_valid_q && job_ready;
  assign tile_taken    = tile_valid_q && tile.job_ready;
  assign fire_taken    = fire_valid_q && fire.job_ready;
  assign store_records = unit_info_q[store_half_q].records;
  assign store_first   = unit_info_q[store_half_q].first;
  assign store_last    = unit_info_q[store_half_q].last;

  always_comb begin
    next_job     = '0;
    next_job.tag = tag_q;
    if (issue_weights || issue_params) begin
      next_job     = weight_load_job(desc, !issue_weights, NUM_PE);
      next_job.tag = tag_q;
    end else if (issue_block) begin
      next_job      = weight_load_job(desc, 1'b0, NUM_PE);
      next_job.tag  = tag_q;
      next_job.addr = block_load_addr;
      next_job.sub  = block_load_sub;
    end else if (issue_store) begin
      next_job.kind           = JOB_ESTORE;
      next_job.addr           = out_region_addr;
      next_job.records        = store_records;
      next_job.first_of_layer = store_first;
    end else if (dense) begin
      next_job.kind           = JOB_DLOAD;
      next_job.addr           = dense_addr;
      next_job.row_first      = row_first_q;
      next_job.row_last       = row_last_q;
      next_job.col_first      = col_first_q;
      next_job.col_last       = col_last_q;
      next_job.frame_row      = frame_row_q;
      next_job.frame_col      = frame_col_q;
      next_job.buf_bank       = load_bank;
      next_job.buf_banks_log2 = buf_banks_log2;
    end else begin
      next_job.kind           = JOB_ELOAD;
      next_job.addr           = in_ptab_addr;
      next_job.row_first      = row_first_q;
      next_job.row_last       = row_last_q;
      next_job.strip_first    = strip_first_q;
      next_job.strip_join     = desc.in_join;
      next_job.strips         = geom.in_strips;
      next_job.slices         = desc.in_slices;
      next_job.rows           = desc.in_h;
      next_job.frame_row      = frame_row_q;
      next_job.frame_col      = frame_col_q;
      next_job.left_band      = (pad != '0) || pool3;
      next_job.right_band     = !right_halo[3] && (right_halo != '0);
      next_job.buf_bank       = load_bank;
      next_job.buf_banks_log2 = buf_banks_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid_q  <= 1'b0;
      job_q        <= '0;
      tag_q        <= '0;
      tile_valid_q <= 1'b0;
      tile_job_q   <= '0;
      fire_valid_q <= 1'b0;
      fire_job_q   <= '0;
    end else begin
      if (issue_weights || issue_params || issue_block || issue_store || issue_load) begin
        job_valid_q <= 1'b1;
        job_q       <= next_job;
        tag_q       <= tag_q + 4'd1;
      end else if (job_taken) begin
        job_valid_q <= 1'b0;
      end

      if (issue_tile) begin
        tile_valid_q              <= 1'b1;
        tile_job_q.half           <= dispatch_half_q;
        tile_job_q.first_of_layer <= first_unit_q;
        tile_job_q.buf_bank       <= dispatch_bank;
        tile_job_q.buf_banks_log2 <= buf_banks_log2;
        tile_job_q.events         <= is_dw ? '0 : dispatch_tile.events;
        tile_job_q.frame_row      <= dispatch_tile.frame_row;
        tile_job_q.frame_col      <= dispatch_tile.frame_col;
        tile_job_q.out_row        <= dispatch_tile.out_row;
        tile_job_q.out_col        <= dispatch_tile.out_col;
        tile_job_q.rows           <= dispatch_tile.rows;
        tile_job_q.cols           <= dispatch_tile.cols;
        tile_job_q.slice          <= slice_q;
        tile_job_q.groups         <= last_slice ? geom.groups_last : geom.groups;
        tile_job_q.spill          <= dispatch_tile.spill;
        tile_job_q.wsub           <= streamed ? block_sub : desc.weight_sub;
        tile_job_q.block_first    <= block_first;
        tile_job_q.block_channels <= streamed ? desc.block_channels : '0;
        tile_job_q.unit_open      <= unit_open;
      end else if (tile_taken) begin
        tile_valid_q <= 1'b0;
      end

      if (issue_fire) begin
        fire_valid_q <= 1'b1;
        fire_job_q   <= unit_info_q[fire_half_q].fire;
      end else if (fire_taken) begin
        fire_valid_q <= 1'b0;
      end
    end
  end

  assign job_valid      = job_valid_q;
  assign job            = job_q;
  assign tile.job_valid = tile_valid_q;
  assign tile.job       = tile_job_q;
  assign fire.job_valid = fire_valid_q;
  assign fire.job       = fire_job_q;
  assign fire_error     = fire.error;

  // TILE AND UNIT RECORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_info_q <= '0;
      unit_info_q <= '0;
    end else begin
      if (issue_load) begin
        tile_info_q[load_buffer_q] <= '{
            frame_row: frame_row_q,
            frame_col: frame_col_q,
            out_row: out_row_q,
            out_col: out_col_q,
            rows: rows_q,
            cols: cols_q,
            strip: strip_q,
            records: records_q,
            spill: tile_spill,
            last: last_tile && last_strip,
            events: '0
        };
      end
      if (eload_done) begin
        tile_info_q[eload_buffer_q].events <= done.events;
      end

      if (issue_tile && !unit_open) begin
        unit_info_q[dispatch_half_q] <= '{
            fire: '{
                half: dispatch_half_q,
                out_row: dispatch_tile.out_row,
                out_col: dispatch_tile.out_col,
                rows: dispatch_tile.rows,
                cols: dispatch_tile.cols,
                slice: slice_q,
                groups: last_slice ? geom.groups_last : geom.groups,
                strip: dispatch_tile.strip
            },
            records: dispatch_tile.records,
            first: first_unit_q,
            last: dispatch_tile.last && last_slice
        };
      end
    end
  end

  // SCOREBOARD UPDATES
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wsub_busy_q       <= '0;
      buffer_busy_q     <= '0;
      buffer_loaded_q   <= '0;
      buffer_taken_q    <= '0;
      half_busy_q       <= '0;
      half_dispatched_q <= '0;
      half_firing_q     <= '0;
      half_fired_q      <= '0;
      half_stored_q     <= '0;
      eloads_q          <= '0;
      eload_buffer_q    <= 1'b0;
      dispatch_open_q   <= '0;
      done_slice_q      <= '0;
      done_half_q       <= 1'b0;
      done_buffer_q     <= 1'b0;
      fire_busy_q       <= 1'b0;
      stores_q          <= '0;
    end else begin
      // weight sub-banks
      if ((state_q == SQ_WEIGHTS) && !stop) wsub_busy_q[desc.weight_sub] <= 1'b1;
      if (layer_start && preloaded) wsub_busy_q[desc.weight_sub] <= 1'b1;
      if (finish) wsub_busy_q <= '0;

      // input buffers
      // Loads alternate between the buffers and complete in order.
      eloads_q <= eloads_q + 2'(issue_load) - 2'(eload_done);
      if (eload_done) begin
        eload_buffer_q <= !eload_buffer_q;
        if (!done.error) buffer_loaded_q[eload_buffer_q] <= 1'b1;
      end
      if (issue_load) begin
        buffer_busy_q[load_buffer_q] <= 1'b1;
        if ((eloads_q == '0) || ((eloads_q == 2'd1) && eload_done)) eload_buffer_q <= load_buffer_q;
      end
      if (job_taken && is_dw && (job_q.kind == JOB_ELOAD)) buffer_taken_q[job_q.buf_bank[0]] <= 1'b1;
      if (unit_done && done_last_slice) begin
        buffer_busy_q[done_buffer_q]   <= 1'b0;
        buffer_loaded_q[done_buffer_q] <= 1'b0;
        buffer_taken_q[done_buffer_q]  <= 1'b0;
      end

      // dispatcher
      if (issue_tile) half_busy_q[dispatch_half_q] <= 1'b1;
      dispatch_open_q <= dispatch_open_q + 2'(issue_tile) - 2'(tile.done);
      if (layer_start) begin
        done_slice_q  <= '0;
        done_half_q   <= 1'b0;
        done_buffer_q <= 1'b0;
      end else if (unit_done) begin
        half_dispatched_q[done_half_q] <= 1'b1;
        done_half_q                    <= !done_half_q;
        done_slice_q                   <= done_last_slice ? '0 : done_slice_q + 8'd1;
        if (done_last_slice) done_buffer_q <= !done_buffer_q;
      end

      // fire
      if (issue_fire) fire_busy_q <= 1'b1;
      if (fire_taken) half_firing_q[fire_job_q.half] <= 1'b1;
      if (fire.done) begin
        fire_busy_q                   <= 1'b0;
        half_fired_q[fire_job_q.half] <= 1'b1;
      end

      // stores
      if (issue_store) half_stored_q[store_half_q] <= 1'b1;
      stores_q <= stores_q + 2'(issue_store) - 2'(store_done);

      // Retire a unit once it is fired and its store queued. Its half takes the unit two ahead.
      for (int h = 0; h < 2; h++) begin
        if (half_retire[h]) begin
          half_busy_q[h]       <= 1'b0;
          half_dispatched_q[h] <= 1'b0;
          half_firing_q[h]     <= 1'b0;
          half_fired_q[h]      <= 1'b0;
          half_stored_q[h]     <= 1'b0;
        end
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q           <= SQ_IDLE;
      slice_q           <= '0;
      dispatch_buffer_q <= 1'b0;
      dispatch_half_q   <= 1'b0;
      first_unit_q      <= 1'b0;
      units_given_q     <= 1'b0;
      fire_half_q       <= 1'b0;
      store_half_q      <= 1'b0;
      final_store_q     <= 1'b0;
      stored_all_q      <= 1'b0;
      layer_done        <= 1'b0;
      weights_in        <= 1'b0;
    end else begin
      layer_done <= 1'b0;

      if (layer_start) weights_in <= !streamed && preloaded;
      else if (params_done && !streamed) weights_in <= 1'b1;

      // layer start, weights and parameters, completion
      unique case (state_q)
        SQ_IDLE: begin
          if (start) begin
            slice_q           <= '0;
            dispatch_buffer_q <= 1'b0;
            dispatch_half_q   <= 1'b0;
            first_unit_q      <= 1'b1;
            units_given_q     <= 1'b0;
            fire_half_q       <= 1'b0;
            store_half_q      <= 1'b0;
            final_store_q     <= 1'b0;
            stored_all_q      <= 1'b0;
            if (streamed) state_q <= SQ_PARAMS;
            else if (preloaded) state_q <= SQ_RUN;
            else state_q <= SQ_WEIGHTS;
          end
        end
        SQ_WEIGHTS: begin
          if (desc.weight_words == '0) state_q <= SQ_PARAMS;
          else if (issue_weights) state_q <= SQ_WEIGHTS_WAIT;
        end
        SQ_WEIGHTS_WAIT: if (wload_done) state_q <= SQ_PARAMS;
        SQ_PARAMS: begin
          if (desc.param_words == '0) state_q <= SQ_RUN;
          else if (issue_params) state_q <= SQ_PARAMS_WAIT;
        end
        SQ_PARAMS_WAIT: if (params_done) state_q <= SQ_RUN;
        SQ_RUN: begin
          if (last_store) stored_all_q <= 1'b1;
          if (finish) begin
            layer_done <= 1'b1;
            state_q    <= SQ_IDLE;
          end
        end
        default: state_q <= SQ_IDLE;
      endcase

      // work units in strip, tile and slice order
      if (issue_tile) first_unit_q <= 1'b0;
      if (unit_given) begin
        dispatch_half_q <= !dispatch_half_q;
        if (!last_slice) begin
          slice_q <= slice_q + 8'd1;
        end else begin
          slice_q           <= '0;
          dispatch_buffer_q <= !dispatch_buffer_q;
          if (dispatch_tile.last) units_given_q <= 1'b1;
        end
      end

      if (issue_fire) fire_half_q <= !fire_half_q;
      if (issue_store) begin
        store_half_q <= !store_half_q;
        if (store_last) final_store_q <= 1'b1;
      end
    end
  end

endmodule
