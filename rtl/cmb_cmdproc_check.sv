// Layer and merge descriptor checks and the derived layer geometry.
module cmb_cmdproc_check
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_err_e, cmb_pkg::cmb_geom_t;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    input  logic      start,
    input  logic      merge,  // the descriptor is a merge descriptor
    // Fields that only other units read are left alone here.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_desc_t desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic      done,
    output cmb_err_e  err,
    output cmb_geom_t geom
);

  import cmb_pkg::*;

  localparam int DIVISIONS = 6;
  localparam logic [15:0] CH_LIMIT = 16'(MAX_CHANNELS);
  localparam logic [17:0] ACC_LIMIT = 18'(ACC_DEPTH);
  localparam logic [10:0] ROW_LIMIT = 11'(MAX_TILE_ROWS);
  localparam logic [10:0] COL_LIMIT = 11'(MAX_TILE_COLS);
  localparam logic [16:0] WGT_LIMIT = 17'(WGT_DEPTH);
  localparam logic [8:0] BANK_LIMIT = 9'(EVT_BANKS);
  localparam logic [8:0] DW_BANKS = 9'(NUM_PE);
  localparam logic [11:0] SLICE_CH = 12'(CH_PER_PE * NUM_PE);

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_BASIC,
    CK_DIVIDE,
    CK_PRODUCT,
    CK_SUM,
    CK_FLAGS,
    CK_RESULT
  } check_state_e;

  // Failure flags in the order of the error table
  typedef enum int {
    F_MODE,
    F_SHAPE,
    F_ACC,
    F_TILE,
    F_CARRY,
    F_STRIP,
    F_WEIGHTS,
    F_BUFFER,
    F_ORDER,
    F_GROUPS,
    F_MERGE,
    F_UNBUILT,
    F_COUNT
  } fail_e;

  check_state_e               state_q;
  logic                       merge_q;
  logic         [F_COUNT-1:0] fail_q;

  // DESCRIPTOR FIELDS
  logic         [        2:0] ksize;
  logic         [        1:0] pad;
  logic                       stride2;
  logic         [        1:0] stride;
  logic                       is_conv;
  logic                       is_pw;
  logic                       is_dw;
  logic                       is_fc;
  logic                       pooled;
  logic                       pool3;
  logic         [        1:0] merge_op;
  logic         [        1:0] merge_act;
  logic         [       15:0] merge_width;
  logic         [       15:0] merge_height;
  logic         [       15:0] merge_channels;
  logic         [       11:0] merge_strip_w;
  logic         [        7:0] merge_slices;

  assign ksize          = desc.ctrl.ksize;
  assign pad            = desc.ctrl.pad;
  assign stride2        = desc.ctrl.stride2;
  assign stride         = stride2 ? 2'd2 : 2'd1;
  assign is_conv        = (desc.ctrl.mode == MODE_CONV);
  assign is_pw          = (desc.ctrl.mode == MODE_PW);
  assign is_dw          = (desc.ctrl.mode == MODE_DW);
  assign is_fc          = (desc.ctrl.mode == MODE_FC);
  assign pooled         = (desc.ctrl.pool != POOL_NONE);
  assign pool3          = (desc.ctrl.pool == POOL_3X3);
  // merge descriptor words 0 to 3
  assign merge_op       = desc[1:0];
  assign merge_act      = desc[3:2];
  assign merge_width    = desc[47:32];
  assign merge_height   = desc[63:48];
  assign merge_channels = desc[79:64];
  assign merge_strip_w  = desc[107:96];
  assign merge_slices   = desc[127:120];

  // BASIC STAGE
  logic       kernel_ok;
  logic       mode_bad;
  logic       reserved_set;
  logic       relu6_bad;
  logic       size_zero;
  logic       merge_bad;
  logic [3:0] slices_table;
  logic [3:0] groups_full;
  logic [6:0] groups_raw;

  always_comb begin
    unique case (desc.ctrl.mode)
      MODE_CONV: kernel_ok = (ksize == 3'd3) || (ksize == 3'd5) || (ksize == 3'd7);
      MODE_DW:   kernel_ok = (ksize == 3'd3);
      default:   kernel_ok = (ksize == 3'd1);
    endcase
  end

  assign reserved_set = |{desc.ctrl.reserved, desc.reserved1, desc.reserved5, desc.reserved6,
                          desc.reserved6b, desc.reserved7, desc.reserved8, desc.requant_fc,
                          desc.reserved10, desc.reserved11b, desc.reserved11,
                          desc.weight_hi[31:8], desc.param_hi[31:8], desc.in_ptab_hi[31:8],
                          desc.out_ptab_hi[31:8], desc.out_region_hi[31:8],
                          desc.dense_addr_hi[31:8], desc.fc_word28[31:16], desc.fc_word30,
                          desc.fc_word31};

  assign relu6_bad = (desc.ctrl.act == ACT_RELU6)
                     && ((desc.ctrl.relu6_code == 8'd0) || desc.ctrl.relu6_code[7]);

  assign mode_bad = !kernel_ok || ({1'b0, pad} >= ksize) || (is_fc && stride2)
                    || (desc.ctrl.pool == 2'd3) || (desc.ctrl.act == 2'd3)
                    || (desc.ctrl.int4 && is_fc) || relu6_bad || reserved_set;

  assign size_zero = (desc.in_w == '0) || (desc.in_h == '0) || (desc.in_c == '0)
                     || (desc.out_c == '0) || (desc.out_w == '0) || (desc.out_h == '0)
                     || (desc.tile_w == '0) || (desc.tile_h == '0)
                     || (desc.in_c > CH_LIMIT) || (desc.out_c > CH_LIMIT);

  assign merge_bad = (merge_op == 2'd3) || (merge_act == 2'd3) || (merge_width == '0)
                     || (merge_height == '0) || (merge_channels == '0)
                     || (merge_channels > CH_LIMIT) || (merge_strip_w == '0)
                     || (merge_slices == '0);

  // Slices of 576 channels counted against constant thresholds, so no divider is needed.
  always_comb begin
    slices_table = 4'd1;
    for (int i = 1; i < 8; i++) begin
      if (desc.out_c > 16'(i * CH_PER_PE * NUM_PE)) slices_table = 4'(i + 1);
    end
  end

  assign groups_raw  = 7'((17'(desc.out_c) + 17'(GROUP_CH - 1)) >> $clog2(GROUP_CH));
  assign groups_full = (groups_raw > 7'(MAX_GROUPS)) ? 4'(MAX_GROUPS) : groups_raw[3:0];

  logic               mode_bad_q;
  logic               size_bad_q;
  logic               merge_bad_q;
  logic        [ 3:0] slices_table_q;
  logic        [ 3:0] groups_q;
  logic        [10:0] pw_slice_ch_q;  // channels of a PW slice
  logic        [ 7:0] eg_q;  // E x G
  logic signed [17:0] num_h_q;  // in + 2 pad - K
  logic signed [17:0] num_w_q;
  logic        [ 8:0] tile_h_ext_q;  // conv rows including the 3x3 pooling overlap
  logic        [ 8:0] tile_w_ext_q;
  logic signed [ 3:0] right_halo_q;  // K - 1 - pad - (S - 1)

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_bad_q     <= 1'b0;
      size_bad_q     <= 1'b0;
      merge_bad_q    <= 1'b0;
      slices_table_q <= 4'd1;
      groups_q       <= 4'd1;
      pw_slice_ch_q  <= '0;
      eg_q           <= '0;
      num_h_q        <= '0;
      num_w_q        <= '0;
      tile_h_ext_q   <= '0;
      tile_w_ext_q   <= '0;
      right_halo_q   <= '0;
    end else if (state_q == CK_BASIC) begin
      mode_bad_q     <= mode_bad;
      size_bad_q     <= size_zero;
      merge_bad_q    <= merge_bad;
      slices_table_q <= slices_table;
      groups_q       <= groups_full;
      pw_slice_ch_q  <= 11'(desc.groups_g * desc.pe_filters);
      eg_q           <= 8'(desc.groups_e * desc.groups_g);
      num_h_q        <= 18'(desc.in_h) + 18'({pad, 1'b0}) - 18'(ksize);
      num_w_q        <= 18'(desc.in_w) + 18'({pad, 1'b0}) - 18'(ksize);
      tile_h_ext_q   <= 9'(desc.tile_h) + 9'(pool3);
      tile_w_ext_q   <= 9'(desc.tile_w) + 9'(pool3);
      right_halo_q   <= 4'(ksize) - 4'(pad) - 4'(stride);
    end
  end

  // DIVISIONS
  logic [ 2:0] div_sel_q;
  logic        div_start_q;
  logic        div_done;
  logic [15:0] dividend;
  logic [15:0] divisor;
  logic [15:0] quotient;
  logic [15:0] remainder;
  logic [15:0] quotient_up;  // ceiling
  logic        div_last;

  always_comb begin
    unique case (div_sel_q)
      3'd0: begin
        dividend = 16'(desc.tile_w);
        divisor  = 16'd3;
      end
      3'd1: begin
        dividend = 16'(desc.tile_h) + 16'(pool3);
        divisor  = 16'd3;
      end
      3'd2: begin
        dividend = desc.out_w;
        divisor  = 16'(desc.tile_w);
      end
      3'd3: begin
        dividend = desc.out_h;
        divisor  = 16'(desc.tile_h);
      end
      3'd4: begin
        dividend = desc.in_w;
        divisor  = 16'(desc.in_strip_w);
      end
      default: begin
        dividend = desc.out_c;
        divisor  = 16'(pw_slice_ch_q);
      end
    endcase
  end

  cmb_cmdproc_div #(
      .WIDTH(16)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start_q),
      .dividend (dividend),
      .divisor  (divisor),
      .done     (div_done),
      .quotient (quotient),
      .remainder(remainder)
  );

  assign quotient_up = quotient + 16'(remainder != '0);
  // The PW slice division is the last one and runs only in PW mode.
  assign div_last    = (div_sel_q == 3'(DIVISIONS - 1))
                        || ((div_sel_q == 3'(DIVISIONS - 2)) && !is_pw);

  logic [ 6:0] tile_w3_q;  // ceil(tile_w / 3)
  logic [ 6:0] rows3_q;  // ceil(R / 3)
  logic        rows_mod3_q;  // R mod 3 is nonzero
  logic [15:0] strips_q;
  logic [15:0] tiles_q;
  logic [15:0] in_strips_q;
  logic [15:0] pw_slices_q;
  logic        pw_slices_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_w3_q   <= '0;
      rows3_q     <= '0;
      rows_mod3_q <= 1'b0;
      strips_q    <= '0;
      tiles_q     <= '0;
      in_strips_q <= '0;
      pw_slices_q <= '0;
    end else if ((state_q == CK_DIVIDE) && div_done) begin
      unique case (div_sel_q)
        3'd0:    tile_w3_q <= quotient_up[6:0];
        3'd1: begin
          rows3_q     <= quotient_up[6:0];
          rows_mod3_q <= (remainder != '0);
        end
        3'd2:    strips_q <= quotient_up;
        3'd3:    tiles_q <= quotient_up;
        3'd4:    in_strips_q <= quotient_up;
        default: pw_slices_q <= quotient_up;
      endcase
    end
  end

  // PRODUCTS
  logic        [13:0] group_words_q;  // ceil(R / 3) x ceil(tile_w / 3)
  logic        [15:0] join_cols_q;  // in_join x in_strip_w
  logic        [15:0] positions_q;  // tile_h x tile_w
  logic        [ 7:0] slices_q;
  logic        [16:0] out_c_rest_q;  // channels of the last slice
  logic signed [17:0] expect_h_q;
  logic signed [17:0] expect_w_q;
  logic        [10:0] frame_rows_q;
  logic        [10:0] frame_cols_q;
  logic        [16:0] weight_end_q;
  logic        [16:0] param_end_q;
  logic        [ 8:0] ibuf_end_q;
  logic        [ 8:0] ring_end_q;
  logic        [ 7:0] pw_capacity_q;  // 28 E
  logic        [12:0] slice_ch_q;  // channels of one output slice
  logic        [20:0] row_events_q;  // events of a full output row of one slice

  logic        [10:0] halo_rows;
  logic        [10:0] carry_rows;
  logic        [ 3:0] carry_extra;

  assign carry_extra = right_halo_q[3] ? 4'd0 : right_halo_q;
  assign halo_rows   = ((11'(tile_h_ext_q) - 11'd1) << stride2) + 11'(ksize);
  assign carry_rows  = (11'(desc.tile_h) << stride2) + 11'(carry_extra);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_words_q <= '0;
      join_cols_q   <= '0;
      positions_q   <= '0;
      slices_q      <= 8'd1;
      out_c_rest_q  <= '0;
      expect_h_q    <= '0;
      expect_w_q    <= '0;
      frame_rows_q  <= '0;
      frame_cols_q  <= '0;
      weight_end_q  <= '0;
      param_end_q   <= '0;
      ibuf_end_q    <= '0;
      ring_end_q    <= '0;
      pw_capacity_q <= '0;
      slice_ch_q    <= '0;
    end else if (state_q == CK_PRODUCT) begin
      group_words_q <= rows3_q * tile_w3_q;
      join_cols_q   <= 16'(desc.in_join * desc.in_strip_w);
      positions_q   <= desc.tile_h * desc.tile_w;
      if (is_pw) begin
        slices_q <= pw_slices_q[7:0];
      end else if (is_fc) begin
        slices_q <= 8'd1;
      end else begin
        slices_q <= 8'(slices_table_q);
      end
      out_c_rest_q  <= 17'(desc.out_c) - 17'(slices_table_q - 4'd1) * 17'(SLICE_CH);
      expect_h_q    <= (num_h_q >>> stride2) + 18'sd1;
      expect_w_q    <= (num_w_q >>> stride2) + 18'sd1;
      frame_rows_q  <= desc.ctrl.carry ? carry_rows : halo_rows;
      frame_cols_q  <= ((11'(tile_w_ext_q) - 11'd1) << stride2) + 11'(ksize);
      weight_end_q  <= 17'(desc.weight_base) + 17'(desc.weight_words);
      param_end_q   <= 17'(desc.param_base) + 17'(desc.param_words);
      ibuf_end_q    <= 9'(desc.ibuf_bank) + (9'd2 << desc.ibuf_banks_log2);
      ring_end_q    <= 9'(desc.ring_bank) + (9'd1 << desc.ring_banks_log2);
      pw_capacity_q <= 8'(desc.groups_e * 5'(ACC_DEPTH));
      if (is_pw) begin
        slice_ch_q <= 13'(pw_slice_ch_q);
      end else if (17'(desc.out_c) > 17'(SLICE_CH)) begin
        slice_ch_q <= 13'(SLICE_CH);
      end else begin
        slice_ch_q <= 13'(desc.out_c);
      end
    end
  end

  // SUMS
  logic [17:0] acc_words_q;  // groups x group words
  logic [ 3:0] groups_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_words_q   <= '0;
      groups_last_q <= 4'd1;
      row_events_q  <= '0;
    end else if (state_q == CK_SUM) begin
      acc_words_q <= groups_q * group_words_q;
      row_events_q <= 21'(desc.tile_w >> pooled) * 21'(slice_ch_q);
      if (is_conv || is_dw) begin
        groups_last_q <= 4'((out_c_rest_q + 17'(GROUP_CH - 1)) >> $clog2(GROUP_CH));
      end else begin
        groups_last_q <= 4'd1;
      end
    end
  end

  // FLAGS
  logic acc_bad;
  logic carry_bad;
  logic strip_bad;
  logic in_strip_narrow;
  logic out_strip_narrow;
  logic weights_overlap;
  logic weights_bad;
  logic buffers_overlap;
  logic buffer_bad;
  logic [13:0] ring_words;
  logic ring_short;
  logic order_bad;
  logic groups_bad;
  logic signed [3:0] band_signed;
  logic signed [17:0] out_h_signed;
  logic signed [17:0] out_w_signed;

  always_comb begin
    if (is_conv || is_dw) begin
      acc_bad = (acc_words_q > ACC_LIMIT);
    end else if (is_pw) begin
      acc_bad = (positions_q > 16'(pw_capacity_q));
    end else begin
      acc_bad = 1'b0;
    end
  end

  assign band_signed = {2'b00, desc.in_band};
  assign out_h_signed = {2'b00, desc.out_h};
  assign out_w_signed = {2'b00, desc.out_w};

  assign carry_bad = desc.ctrl.carry
                     && ((slices_q != 8'd1) || rows_mod3_q
                         || ({5'd0, desc.tile_h} < 13'(ksize) - 13'd1)
                         || (pooled && desc.tile_h[0]) || pool3);

  // A strip narrower than two bands keeps its right band empty, so its neighbours would miss
  // halo columns. Such strips are refused wherever a list has more than one.
  assign in_strip_narrow  = (in_strips_q > 16'd1)
                            && (desc.in_strip_w < {9'd0, desc.in_band, 1'b0});
  assign out_strip_narrow = (strips_q > 16'd1)
                            && ((desc.tile_w >> pooled) < {5'd0, desc.out_band, 1'b0});

  assign strip_bad = ((16'(desc.tile_w) << stride2) != join_cols_q)
                     || ({2'b00, desc.in_band} < 4'(pad)) || (band_signed < right_halo_q)
                     || in_strip_narrow || out_strip_narrow;

  assign weights_overlap = (desc.weight_words != '0) && (desc.param_words != '0)
                           && (17'(desc.weight_base) < param_end_q)
                           && (17'(desc.param_base) < weight_end_q);
  assign weights_bad = (weight_end_q > WGT_LIMIT) || (param_end_q > WGT_LIMIT) || weights_overlap;

  assign buffers_overlap = (9'(desc.ibuf_bank) < ring_end_q) && (9'(desc.ring_bank) < ibuf_end_q);
  // Fire hands a storage tile to the store only when its whole row is in the ring, so the ring
  // must hold one full row of a slice with a spare word for each segment.
  assign ring_words = 14'd256 << desc.ring_banks_log2;
  assign ring_short = (desc.ring_banks_log2 > 3'd3)
                      || (22'(ring_words) < 22'((row_events_q + 21'd7) >> 3) + 22'd3);

  assign buffer_bad = (ibuf_end_q > BANK_LIMIT) || (ring_end_q > BANK_LIMIT) || buffers_overlap
                      || ring_short
                      || (is_dw && ((9'(desc.ibuf_bank) < DW_BANKS)
                                    || (9'(desc.ring_bank) < DW_BANKS)));

  assign order_bad = (is_pw && desc.ctrl.chan_major && (desc.groups_e > 3'd1))
                     || (pooled && (desc.tile_h[0] || desc.tile_w[0]))
                     || (is_pw && pool3 && (desc.groups_e > 3'd1));

  // A PW slice count past 255 does not fit the geometry and is refused with the slice limits.
  assign pw_slices_over = (pw_slices_q[15:8] != '0);
  assign groups_bad = (is_pw && ((desc.groups_e == '0) || (desc.groups_e > 3'd4) || pw_slices_over
                                 || (desc.groups_g == '0) || (eg_q > 8'(NUM_PE))
                                 || (desc.pe_filters == '0)
                                 || (desc.pe_filters > 6'(CH_PER_PE))))
                      || (desc.in_slices == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else if (state_q == CK_BASIC) begin
      fail_q <= '0;
    end else if (state_q == CK_FLAGS) begin
      fail_q[F_MODE] <= !merge_q && mode_bad_q;
      fail_q[F_SHAPE] <= !merge_q && (size_bad_q || (expect_h_q != out_h_signed)
                                      || (expect_w_q != out_w_signed));
      fail_q[F_ACC] <= !merge_q && acc_bad;
      fail_q[F_TILE] <= !merge_q && ((frame_rows_q > ROW_LIMIT) || (frame_cols_q > COL_LIMIT));
      fail_q[F_CARRY] <= !merge_q && carry_bad;
      fail_q[F_STRIP] <= !merge_q && strip_bad;
      fail_q[F_WEIGHTS] <= !merge_q && weights_bad;
      fail_q[F_BUFFER] <= !merge_q && buffer_bad;
      fail_q[F_ORDER] <= !merge_q && order_bad;
      fail_q[F_GROUPS] <= !merge_q && groups_bad;
      fail_q[F_MERGE] <= merge_q && merge_bad_q;
      // Only CONV layers on event input with resident weights are built. The other modes, dense
      // input, streamed weights and merges pass the checks above and then halt as an unsupported
      // mode, so that none of them hangs.
      fail_q[F_UNBUILT] <= merge_q || !is_conv || desc.ctrl.in_dense || (desc.blocks != '0);
    end
  end

  // RESULT
  cmb_err_e err_q;
  cmb_err_e first_fail;

  always_comb begin
    if (fail_q[F_MODE]) first_fail = ERR_DESC_MODE;
    else if (fail_q[F_SHAPE]) first_fail = ERR_DESC_SHAPE;
    else if (fail_q[F_ACC]) first_fail = ERR_DESC_ACC;
    else if (fail_q[F_TILE]) first_fail = ERR_DESC_TILE;
    else if (fail_q[F_CARRY]) first_fail = ERR_DESC_CARRY;
    else if (fail_q[F_STRIP]) first_fail = ERR_DESC_STRIP;
    else if (fail_q[F_WEIGHTS]) first_fail = ERR_DESC_WEIGHTS;
    else if (fail_q[F_BUFFER]) first_fail = ERR_DESC_BUFFER;
    else if (fail_q[F_ORDER]) first_fail = ERR_DESC_ORDER;
    else if (fail_q[F_GROUPS]) first_fail = ERR_DESC_GROUPS;
    else if (fail_q[F_MERGE]) first_fail = ERR_DESC_MERGE;
    else if (fail_q[F_UNBUILT]) first_fail = ERR_DESC_MODE;
    else first_fail = ERR_NONE;
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q     <= CK_IDLE;
      merge_q     <= 1'b0;
      div_sel_q   <= '0;
      div_start_q <= 1'b0;
      done        <= 1'b0;
      err_q       <= ERR_NONE;
    end else begin
      div_start_q <= 1'b0;
      done        <= 1'b0;
      unique case (state_q)
        CK_IDLE: begin
          if (start) begin
            merge_q <= merge;
            state_q <= CK_BASIC;
          end
        end
        CK_BASIC: begin
          div_sel_q   <= '0;
          div_start_q <= !merge_q;
          state_q     <= merge_q ? CK_FLAGS : CK_DIVIDE;
        end
        CK_DIVIDE: begin
          if (div_done) begin
            if (div_last) begin
              state_q <= CK_PRODUCT;
            end else begin
              div_sel_q   <= div_sel_q + 3'd1;
              div_start_q <= 1'b1;
            end
          end
        end
        CK_PRODUCT: state_q <= CK_SUM;
        CK_SUM:     state_q <= CK_FLAGS;
        CK_FLAGS:   state_q <= CK_RESULT;
        CK_RESULT: begin
          err_q   <= first_fail;
          done    <= 1'b1;
          state_q <= CK_IDLE;
        end
        default:    state_q <= CK_IDLE;
      endcase
    end
  end

  assign err = err_q;

  // GEOMETRY
  always_comb begin
    geom = '0;
    unique case (ksize)
      3'd5: begin
        geom.passes   = 4'd4;
        geom.passes_x = 2'd2;
      end
      3'd7: begin
        geom.passes   = 4'd9;
        geom.passes_x = 2'd3;
      end
      default: begin
        geom.passes   = 4'd1;
        geom.passes_x = 2'd1;
      end
    endcase
    geom.slices      = slices_q;
    geom.groups      = (is_conv || is_dw) ? groups_q : 4'd1;
    geom.groups_last = groups_last_q;
    geom.tile_w3     = tile_w3_q[5:0];
    geom.group_words = group_words_q[ACC_AW-1:0];
    geom.strips      = strips_q;
    geom.tiles       = tiles_q;
    unique case (desc.ctrl.pool)
      POOL_2X2: begin
        geom.pooled_h = desc.out_h >> 1;
        geom.pooled_w = desc.out_w >> 1;
      end
      POOL_3X3: begin
        geom.pooled_h = 16'((17'(desc.out_h) + 17'd1) >> 1);
        geom.pooled_w = 16'((17'(desc.out_w) + 17'd1) >> 1);
      end
      default: begin
        geom.pooled_h = desc.out_h;
        geom.pooled_w = desc.out_w;
      end
    endcase
    geom.in_strips = in_strips_q;
  end

endmodule
