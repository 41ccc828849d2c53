// Layer sequencer that runs the loads, tiles, fires and stores of one layer.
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
    input  logic      stop,        // issue nothing more and wait for the flush
    output logic      last_store,  // the layer's last store is acknowledged in this cycle
    output logic      layer_done,
    output logic      fire_error,

    // DMA JOBS
    output logic          job_valid,
    input  logic          job_ready,
    output cmb_dma_job_t  job,
    input  logic          done_valid,
    // A failing job raises the DMA error, which the ring control handles.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_dma_done_t done,
    // verilator lint_on UNUSEDSIGNAL

    cmb_tile_if.seq tile,
    cmb_fire_if.seq fire
);

  import cmb_pkg::*;

  typedef enum logic [4:0] {
    SQ_IDLE,
    SQ_WEIGHTS,
    SQ_WEIGHTS_WAIT,
    SQ_PARAMS,
    SQ_PARAMS_WAIT,
    SQ_ROWS,
    SQ_SPAN,
    SQ_FRAME,
    SQ_LOAD,
    SQ_LOAD_WAIT,
    SQ_TILE,
    SQ_TILE_WAIT,
    SQ_FIRE,
    SQ_STORE,
    SQ_UNIT_WAIT,
    SQ_NEXT,
    SQ_HOLD
  } seq_state_e;

  seq_state_e              state_q;

  // LAYER CONSTANTS
  logic       [       2:0] ksize;
  logic       [       1:0] pad;
  logic                    stride2;
  logic                    carry;
  logic                    pool3;
  logic       [       3:0] right_halo;  // K - 1 - pad - (S - 1), signed
  logic       [AXI_AW-1:0] weight_addr;
  logic       [AXI_AW-1:0] param_addr;
  logic       [AXI_AW-1:0] in_ptab_addr;
  logic       [AXI_AW-1:0] out_region_addr;
  logic       [       4:0] image_pes;
  logic       [       2:0] copies;

  assign ksize           = desc.ctrl.ksize;
  assign pad             = desc.ctrl.pad;
  assign stride2         = desc.ctrl.stride2;
  assign carry           = desc.ctrl.carry;
  assign pool3           = (desc.ctrl.pool == POOL_3X3);
  assign right_halo      = 4'(ksize) - 4'(pad) - (stride2 ? 4'd2 : 4'd1);
  assign weight_addr     = {desc.weight_hi[7:0], desc.weight_lo};
  assign param_addr      = {desc.param_hi[7:0], desc.param_lo};
  assign in_ptab_addr    = {desc.in_ptab_hi[7:0], desc.in_ptab_lo};
  assign out_region_addr = {desc.out_region_hi[7:0], desc.out_region_lo};
  assign image_pes       = (desc.ctrl.mode == MODE_PW) ? desc.groups_g : 5'(NUM_PE);
  assign copies          = (desc.ctrl.mode == MODE_PW) ? desc.groups_e : 3'd1;

  // LOOP POSITION
  logic [15:0] strip_q;  // j
  logic [15:0] tile_q;  // t
  logic [ 7:0] slice_q;
  logic [15:0] strip_col_q;  // j x tile_w
  logic [15:0] tile_row_q;  // t x tile_h
  logic [15:0] strip_first_q;  // j x in_join
  logic        half_q;  // work unit index mod 2
  logic        buffer_q;  // input tile index mod 2
  logic        first_unit_q;
  logic        last_slice;
  logic        last_tile;
  logic        last_strip;

  assign last_slice = (16'(slice_q) + 16'd1 == 16'(geom.slices));
  assign last_tile  = (tile_q + 16'd1 == geom.tiles);
  assign last_strip = (strip_q + 16'd1 == geom.strips);

  // TILE GEOMETRY
  // The 3x3 pooling overlap adds one conv row above and one column left of every tile but
  // the first, so that no pooling window crosses a tile edge.
  logic                         extend_row;
  logic                         extend_col;
  logic                         tile_spill;
  logic        [EVT_BANK_W-1:0] buffer_bank;
  logic        [          15:0] next_row_q;  // (t + 1) x tile_h
  logic        [          15:0] next_col_q;  // (j + 1) x tile_w
  logic        [          15:0] out_row_q;
  logic        [          15:0] out_col_q;
  logic        [          15:0] end_row_q;  // last conv row of the tile
  logic        [           7:0] body_rows_q;  // rows without the overlap
  logic        [           7:0] body_cols_q;
  logic        [           7:0] rows_q;
  logic        [           7:0] cols_q;
  logic signed [          17:0] top_q;  // first input row before clipping
  logic signed [          17:0] bottom_q;  // last input row before clipping
  logic signed [          15:0] frame_row_q;  // job frames are 16-bit signed
  logic signed [          15:0] frame_col_q;
  logic        [          15:0] row_first_q;
  logic        [          15:0] row_last_q;
  logic        [          15:0] events_q;
  logic        [           7:0] records_q;

  assign extend_row  = pool3 && (tile_q != '0);
  assign extend_col  = pool3 && (strip_q != '0);
  assign tile_spill  = carry && !last_tile;
  assign buffer_bank = desc.ibuf_bank + (buffer_q ? EVT_BANK_W'(1 << desc.ibuf_banks_log2) : '0);

  // Offsets that hold for the whole layer
  logic signed [17:0] carry_offset;  // K - S - pad
  logic signed [17:0] halo_offset;  // K - 1 - pad
  logic signed [17:0] last_row;

  assign carry_offset = 18'($signed(right_halo));
  assign halo_offset  = 18'(ksize) - 18'(pad) - 18'sd1;
  assign last_row     = $signed({2'b00, desc.in_h}) - 18'sd1;

  // Rows and columns times the stride
  logic signed [17:0] row_scaled;
  logic signed [17:0] col_scaled;
  logic signed [17:0] next_scaled;
  logic signed [17:0] end_scaled;

  assign row_scaled  = {2'b00, out_row_q} << stride2;
  assign col_scaled  = {2'b00, out_col_q} << stride2;
  assign next_scaled = {2'b00, next_row_q} << stride2;
  assign end_scaled  = {2'b00, end_row_q} << stride2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_row_q   <= '0;
      out_col_q   <= '0;
      end_row_q   <= '0;
      body_rows_q <= '0;
      body_cols_q <= '0;
      rows_q      <= '0;
      cols_q      <= '0;
      top_q       <= '0;
      bottom_q    <= '0;
      frame_row_q <= '0;
      frame_col_q <= '0;
      row_first_q <= '0;
      row_last_q  <= '0;
      records_q   <= '0;
    end else begin
      unique case (state_q)
        // first conv row and column, and the tile size
        SQ_ROWS: begin
          out_row_q   <= tile_row_q - 16'(extend_row);
          out_col_q   <= strip_col_q - 16'(extend_col);
          body_rows_q <= (next_row_q > desc.out_h) ? 8'(desc.out_h - tile_row_q) : desc.tile_h;
          body_cols_q <= (next_col_q > desc.out_w) ? 8'(desc.out_w - strip_col_q) : desc.tile_w;
          end_row_q   <= ((next_row_q > desc.out_h) ? desc.out_h : next_row_q) - 16'd1;
        end
        // input rows the tile reads, before clipping
        SQ_SPAN: begin
          rows_q      <= body_rows_q + 8'(extend_row);
          cols_q      <= body_cols_q + 8'(extend_col);
          frame_col_q <= 16'(col_scaled - 18'(pad));
          if (carry) begin
            top_q    <= (tile_q == '0) ? 18'sd0 : row_scaled + carry_offset;
            bottom_q <= last_tile ? last_row : next_scaled + carry_offset - 18'sd1;
          end else begin
            top_q    <= row_scaled - 18'(pad);
            bottom_q <= end_scaled + halo_offset;
          end
          unique case (desc.ctrl.pool)
            POOL_2X2: records_q <= body_rows_q >> 1;
            POOL_3X3: records_q <= 8'((9'(body_rows_q) + 9'd1) >> 1);
            default:  records_q <= body_rows_q;
          endcase
        end
        // frame and clipping to the layer
        SQ_FRAME: begin
          frame_row_q <= top_q[15:0];
          row_first_q <= top_q[17] ? '0 : (top_q[16] ? '1 : top_q[15:0]);
          row_last_q  <= (bottom_q > last_row) ? last_row[15:0] : bottom_q[15:0];
        end
        default: ;
      endcase
    end
  end

  // SCOREBOARD
  logic [1:0] buffer_busy_q;  // input buffers A and B hold a tile not yet dispatched
  logic [1:0] half_busy_q;  // accumulator halves hold a unit not yet fired
  logic [1:0] wsub_busy_q;  // weight sub-banks in use by a running layer
  logic       ring_busy_q;  // output ring holds a unit not yet stored
  logic       weights_free;
  logic       buffer_free;
  logic       halves_free;
  logic       ring_free;

  assign weights_free = !wsub_busy_q[desc.weight_sub];
  assign buffer_free  = !buffer_busy_q[buffer_q];
  assign halves_free  = !half_busy_q[half_q] && !(tile_spill && half_busy_q[!half_q]);
  assign ring_free    = !ring_busy_q;

  // JOBS
  logic                job_valid_q;
  cmb_dma_job_t        job_q;
  logic          [3:0] tag_q;
  logic                tile_valid_q;
  cmb_tile_job_t       tile_job_q;
  logic                fire_valid_q;
  cmb_fire_job_t       fire_job_q;
  logic                job_taken;
  logic                tile_taken;
  logic                fire_taken;
  logic                job_done;

  assign job_taken  = job_valid_q && job_ready;
  assign tile_taken = tile_valid_q && tile.job_ready;
  assign fire_taken = fire_valid_q && fire.job_ready;
  assign job_done   = done_valid && (done.kind == job_q.kind) && (done.tag == job_q.tag);

  cmb_dma_job_t next_job;

  always_comb begin
    next_job     = '0;
    next_job.tag = tag_q;
    unique case (state_q)
      SQ_WEIGHTS, SQ_PARAMS: begin
        next_job.kind      = JOB_WLOAD;
        next_job.addr      = (state_q == SQ_WEIGHTS) ? weight_addr : param_addr;
        next_job.words     = (state_q == SQ_WEIGHTS) ? desc.weight_words : desc.param_words;
        next_job.image_pes = image_pes;
        next_job.copies    = copies;
        next_job.sub       = desc.weight_sub;
        next_job.dst_addr  = (state_q == SQ_WEIGHTS) ? desc.weight_base : desc.param_base;
      end
      SQ_LOAD: begin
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
        next_job.left_band      = (pad != '0);
        next_job.right_band     = !right_halo[3] && (right_halo != '0);
        next_job.buf_bank       = buffer_bank;
        next_job.buf_banks_log2 = desc.ibuf_banks_log2;
      end
      default: begin
        next_job.kind           = JOB_ESTORE;
        next_job.addr           = out_region_addr;
        next_job.records        = records_q;
        next_job.first_of_layer = first_unit_q;
      end
    endcase
  end

  logic issue_job;
  logic issue_tile;
  logic issue_fire;

  always_comb begin
    issue_job  = 1'b0;
    issue_tile = 1'b0;
    issue_fire = 1'b0;
    if (!stop) begin
      unique case (state_q)
        SQ_WEIGHTS: issue_job = !job_valid_q && weights_free && (desc.weight_words != '0);
        SQ_PARAMS:  issue_job = !job_valid_q && (desc.param_words != '0);
        SQ_LOAD:    issue_job = !job_valid_q && buffer_free;
        SQ_STORE:   issue_job = !job_valid_q && (!fire_valid_q || fire_taken);
        SQ_TILE:    issue_tile = !tile_valid_q && halves_free;
        SQ_FIRE:    issue_fire = !fire_valid_q && ring_free;
        default: ;
      endcase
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
      if (issue_job) begin
        job_valid_q <= 1'b1;
        job_q       <= next_job;
        tag_q       <= tag_q + 4'd1;
      end else if (job_taken) begin
        job_valid_q <= 1'b0;
      end

      if (issue_tile) begin
        tile_valid_q              <= 1'b1;
        tile_job_q.half           <= half_q;
        tile_job_q.first_of_layer <= first_unit_q;
        tile_job_q.buf_bank       <= buffer_bank;
        tile_job_q.buf_banks_log2 <= desc.ibuf_banks_log2;
        tile_job_q.events         <= events_q;
        tile_job_q.frame_row      <= frame_row_q;
        tile_job_q.frame_col      <= frame_col_q;
        tile_job_q.out_row        <= out_row_q;
        tile_job_q.out_col        <= out_col_q;
        tile_job_q.rows           <= rows_q;
        tile_job_q.cols           <= cols_q;
        tile_job_q.slice          <= slice_q;
        tile_job_q.groups         <= last_slice ? geom.groups_last : geom.groups;
        tile_job_q.spill          <= tile_spill;
      end else if (tile_taken) begin
        tile_valid_q <= 1'b0;
      end

      if (issue_fire) begin
        fire_valid_q       <= 1'b1;
        fire_job_q.half    <= half_q;
        fire_job_q.out_row <= out_row_q;
        fire_job_q.out_col <= out_col_q;
        fire_job_q.rows    <= rows_q;
        fire_job_q.cols    <= cols_q;
        fire_job_q.slice   <= slice_q;
        fire_job_q.groups  <= last_slice ? geom.groups_last : geom.groups;
        fire_job_q.strip   <= strip_q;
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

  // SEQUENCE
  logic unit_stored;
  logic fire_done_q;
  logic store_done_q;

  assign unit_stored = (state_q == SQ_UNIT_WAIT) && job_done;
  assign last_store  = unit_stored && last_slice && last_tile && last_strip;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q       <= SQ_IDLE;
      strip_q       <= '0;
      tile_q        <= '0;
      slice_q       <= '0;
      strip_col_q   <= '0;
      tile_row_q    <= '0;
      next_row_q    <= '0;
      next_col_q    <= '0;
      strip_first_q <= '0;
      half_q        <= 1'b0;
      buffer_q      <= 1'b0;
      first_unit_q  <= 1'b0;
      events_q      <= '0;
      fire_done_q   <= 1'b0;
      store_done_q  <= 1'b0;
      layer_done    <= 1'b0;
      buffer_busy_q <= '0;
      half_busy_q   <= '0;
      wsub_busy_q   <= '0;
      ring_busy_q   <= 1'b0;
    end else begin
      layer_done <= 1'b0;

      // scoreboard
      if ((state_q == SQ_WEIGHTS) && !stop) wsub_busy_q[desc.weight_sub] <= 1'b1;
      if (issue_job && (state_q == SQ_LOAD)) buffer_busy_q[buffer_q] <= 1'b1;
      if (state_q == SQ_TILE_WAIT && tile.done && last_slice) begin
        buffer_busy_q[buffer_q] <= 1'b0;
      end
      if (issue_tile) half_busy_q[half_q] <= 1'b1;
      if (fire.done && ((state_q == SQ_STORE) || (state_q == SQ_UNIT_WAIT))) begin
        half_busy_q[half_q] <= 1'b0;
      end
      if (issue_fire) ring_busy_q <= 1'b1;
      if (unit_stored) ring_busy_q <= 1'b0;
      if (last_store) wsub_busy_q <= '0;

      if (stop) begin
        // Offers already made stay up until taken or flushed, to keep every handshake whole.
        if (!job_valid_q && !tile_valid_q && !fire_valid_q) state_q <= SQ_HOLD;
      end else begin
        unique case (state_q)
          SQ_IDLE: begin
            if (start) begin
              strip_q       <= '0;
              tile_q        <= '0;
              slice_q       <= '0;
              strip_col_q   <= '0;
              tile_row_q    <= '0;
              next_row_q    <= 16'(desc.tile_h);
              next_col_q    <= 16'(desc.tile_w);
              strip_first_q <= '0;
              half_q        <= 1'b0;
              buffer_q      <= 1'b0;
              first_unit_q  <= 1'b1;
              state_q       <= SQ_WEIGHTS;
            end
          end

          // weights and parameters
          SQ_WEIGHTS: begin
            if (desc.weight_words == '0) state_q <= SQ_PARAMS;
            else if (issue_job) state_q <= SQ_WEIGHTS_WAIT;
          end
          SQ_WEIGHTS_WAIT: if (job_done) state_q <= SQ_PARAMS;
          SQ_PARAMS: begin
            if (desc.param_words == '0) state_q <= SQ_ROWS;
            else if (issue_job) state_q <= SQ_PARAMS_WAIT;
          end
          SQ_PARAMS_WAIT:  if (job_done) state_q <= SQ_ROWS;

          // input tile
          SQ_ROWS:  state_q <= SQ_SPAN;
          SQ_SPAN:  state_q <= SQ_FRAME;
          SQ_FRAME: state_q <= SQ_LOAD;
          SQ_LOAD:  if (issue_job) state_q <= SQ_LOAD_WAIT;
          SQ_LOAD_WAIT: begin
            if (job_done) begin
              events_q <= done.events;
              state_q  <= SQ_TILE;
            end
          end

          // work unit
          SQ_TILE:      if (issue_tile) state_q <= SQ_TILE_WAIT;
          SQ_TILE_WAIT: if (tile.done && (tile_taken || !tile_valid_q)) state_q <= SQ_FIRE;
          // The store engine takes fire's records only while it holds a store job, so the
          // store is issued as soon as fire has taken its job.
          SQ_FIRE:      if (issue_fire) state_q <= SQ_STORE;
          SQ_STORE: begin
            if (fire.done) fire_done_q <= 1'b1;
            if (issue_job) state_q <= SQ_UNIT_WAIT;
          end
          SQ_UNIT_WAIT: begin
            if (fire.done) fire_done_q <= 1'b1;
            if (job_done) store_done_q <= 1'b1;
            if ((fire_done_q || fire.done) && (store_done_q || job_done)) begin
              fire_done_q  <= 1'b0;
              store_done_q <= 1'b0;
              first_unit_q <= 1'b0;
              half_q       <= !half_q;
              state_q      <= SQ_NEXT;
            end
          end

          // loop advance
          SQ_NEXT: begin
            if (!last_slice) begin
              slice_q <= slice_q + 8'd1;
              state_q <= SQ_TILE;
            end else begin
              slice_q  <= '0;
              buffer_q <= !buffer_q;
              if (!last_tile) begin
                tile_q     <= tile_q + 16'd1;
                tile_row_q <= next_row_q;
                next_row_q <= next_row_q + 16'(desc.tile_h);
                state_q    <= SQ_ROWS;
              end else if (!last_strip) begin
                tile_q        <= '0;
                tile_row_q    <= '0;
                next_row_q    <= 16'(desc.tile_h);
                strip_q       <= strip_q + 16'd1;
                strip_col_q   <= next_col_q;
                next_col_q    <= next_col_q + 16'(desc.tile_w);
                strip_first_q <= strip_first_q + 16'(desc.in_join);
                state_q       <= SQ_ROWS;
              end else begin
                layer_done <= 1'b1;
                state_q    <= SQ_IDLE;
              end
            end
          end

          SQ_HOLD: ;
          default: state_q <= SQ_IDLE;
        endcase
      end
    end
  end

endmodule
