// Layer descriptor checks and the derived layer geometry.
module cmb_cmdproc_check
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_err_e, cmb_pkg::cmb_geom_t;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    input  logic      start,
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
  localparam int GROUP_CHANS = LANES * NUM_PE;
  localparam logic [16:0] SLICED_CH_LIMIT = 17'(8 * CH_PER_PE * NUM_PE);  // CONV and DW, one region per slice
  localparam logic [15:0] FC_NEURONS = 16'(ACC_DEPTH * CH_PER_PE * NUM_PE);
  localparam logic [15:0] FC4_NEURONS = 16'((1 << 4) * CH_PER_PE * NUM_PE);  // 4-bit entry word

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
    F_COUNT
  } fail_e;

  check_state_e               state_q;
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
  logic                       dense;
  logic                       streamed;
  logic         [        2:0] groups_e;  // E, with zero taken as one for the capacity check

  assign ksize    = desc.ctrl.ksize;
  assign pad      = desc.ctrl.pad;
  assign stride2  = desc.ctrl.stride2;
  assign stride   = stride2 ? 2'd2 : 2'd1;
  assign is_conv  = (desc.ctrl.mode == MODE_CONV);
  assign is_pw    = (desc.ctrl.mode == MODE_PW);
  assign is_dw    = (desc.ctrl.mode == MODE_DW);
  assign is_fc    = (desc.ctrl.mode == MODE_FC);
  assign pooled   = (desc.ctrl.pool != POOL_NONE);
  assign pool3    = (desc.ctrl.pool == POOL_3X3);
  assign dense    = desc.ctrl.in_dense;
  assign streamed = (desc.blocks != '0);
  assign groups_e = (desc.groups_e == '0) ? 3'd1 : desc.groups_e;

  // BASIC STAGE
  logic       kernel_ok;
  logic       mode_bad;
  logic       reserved_set;
  logic       relu6_bad;
  logic       size_bad;
  logic       fc_shape_bad;
  logic       fc_mode_bad;
  logic       dw_mode_bad;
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
                          desc.reserved6b, desc.reserved7, desc.reserved8, desc.reserved8b,
                          desc.reserved9, desc.reserved10, desc.reserved11b, desc.reserved11,
                          desc.weight_hi[31:8], desc.param_hi[31:8], desc.in_ptab_hi[31:8],
                          desc.out_ptab_hi[31:8], desc.out_region_hi[31:8],
                          desc.dense_addr_hi[31:8], desc.reserved28, desc.reserved30,
                          desc.reserved31};

  assign relu6_bad = (desc.ctrl.act == ACT_RELU6)
                     && ((desc.ctrl.relu6_code == 8'd0) || desc.ctrl.relu6_code[7]);

  // An FC input tile is the whole event list, so it takes no stride, pooling, carry or dense input.
  assign fc_mode_bad = is_fc && (stride2 || pooled || desc.ctrl.carry || dense);

  // The depthwise loader scatters event lists only.
  assign dw_mode_bad = is_dw && dense;

  assign mode_bad = !kernel_ok || ({1'b0, pad} >= ksize) || (desc.ctrl.pool == 2'd3)
                    || (desc.ctrl.act == 2'd3) || fc_mode_bad || dw_mode_bad || relu6_bad
                    || reserved_set || (streamed && (is_dw || is_fc));

  assign size_bad = (desc.in_w == '0) || (desc.in_h == '0) || (desc.in_c == '0)
                    || (desc.out_c == '0) || (desc.in_c > CH_LIMIT) || (desc.out_c > CH_LIMIT)
                    || (!is_fc && ((desc.out_w == '0) || (desc.out_h == '0)
                                   || (desc.tile_w == '0) || (desc.tile_h == '0)))
                    || (is_fc && ((desc.fc_inputs == '0) || (desc.out_c > FC_NEURONS)
                                  || (desc.ctrl.int4 && (desc.out_c > FC4_NEURONS))))
                    || (is_dw && (desc.out_c != desc.in_c))
                    || ((is_conv || is_dw) && (17'(desc.out_c) > SLICED_CH_LIMIT));

  assign fc_shape_bad = (desc.out_w != 16'd1) || (desc.out_h != 16'd1);

  // Slices of 576 channels counted against constant thresholds, so no divider is needed.
  always_comb begin
    slices_table = 4'd1;
    for (int i = 1; i < 8; i++) begin
      if (desc.out_c > 16'(i * CH_PER_PE * NUM_PE)) slices_table = 4'(i + 1);
    end
  end

  assign groups_raw  = 7'((17'(desc.out_c) + 17'(GROUP_CHANS - 1)) >> $clog2(GROUP_CHANS));
  assign groups_full = (groups_raw > 7'(MAX_GROUPS)) ? 4'(MAX_GROUPS) : groups_raw[3:0];

  logic               mode_bad_q;
  logic               size_bad_q;
  logic               fc_shape_bad_q;
  logic               fc_tile_bad_q;
  logic               fc_ptr_over_q;  // over 256 pointer words whatever the base
  logic        [ 8:0] fc_ptr_words_q;  // ceil(fc_inputs / 8)
  logic        [13:0] windows_q;  // 2x2 pooling windows of a PW tile
  logic        [ 3:0] slices_table_q;
  logic        [ 3:0] groups_q;
  logic        [10:0] pw_slice_ch_q;  // channels of a PW slice
  logic        [ 7:0] eg_q;  // E x G
  logic signed [17:0] num_h_q;  // in + 2 pad - K
  logic signed [17:0] num_w_q;
  logic        [ 8:0] tile_h_ext_q;  // conv rows including the 3x3 pooling overlap
  logic        [ 8:0] tile_w_ext_q;
  logic signed [ 3:0] right_halo_q;  // K - 1 - pad - (S - 1)
  logic        [19:0] block_span_q;  // blocks x block_channels
  logic               blocks_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_bad_q     <= 1'b0;
      size_bad_q     <= 1'b0;
      fc_shape_bad_q <= 1'b0;
      fc_tile_bad_q  <= 1'b0;
      fc_ptr_over_q  <= 1'b0;
      fc_ptr_words_q <= '0;
      windows_q      <= '0;
      slices_table_q <= 4'd1;
      groups_q       <= 4'd1;
      pw_slice_ch_q  <= '0;
      eg_q           <= '0;
      num_h_q        <= '0;
      num_w_q        <= '0;
      tile_h_ext_q   <= '0;
      tile_w_ext_q   <= '0;
      right_halo_q   <= '0;
      block_span_q   <= '0;
      blocks_bad_q   <= 1'b0;
    end else if (state_q == CK_BASIC) begin
      mode_bad_q     <= mode_bad;
      size_bad_q     <= size_bad;
      fc_shape_bad_q <= fc_shape_bad;
      fc_tile_bad_q  <= (desc.in_h > 16'(MAX_TILE_ROWS)) || (desc.in_w > 16'(MAX_TILE_COLS));
      fc_ptr_over_q  <= (desc.fc_inputs > 32'(WGT_DEPTH * FC_PTRS));
      fc_ptr_words_q <= 9'(desc.fc_inputs[11:3]) + 9'(desc.fc_inputs[2:0] != '0);
      windows_q      <= desc.tile_h[7:1] * desc.tile_w[7:1];
      slices_table_q <= slices_table;
      groups_q       <= groups_full;
      pw_slice_ch_q  <= 11'(desc.groups_g * desc.pe_filters);
      eg_q           <= 8'(desc.groups_e * desc.groups_g);
      num_h_q        <= 18'(desc.in_h) + 18'({pad, 1'b0}) - 18'(ksize);
      num_w_q        <= 18'(desc.in_w) + 18'({pad, 1'b0}) - 18'(ksize);
      tile_h_ext_q   <= 9'(desc.tile_h) + 9'(pool3);
      tile_w_ext_q   <= 9'(desc.tile_w) + 9'(pool3);
      right_halo_q   <= 4'(ksize) - 4'(pad) - 4'(stride);
      block_span_q   <= desc.blocks * desc.block_channels;
      blocks_bad_q   <= (desc.block_channels == '0) || (desc.ctrl.int4 && desc.block_channels[0]);
    end
  end

  // DIVISIONS
  // The six divisions run side by side, so the check takes one divider latency for all of them.
  typedef enum int {
    D_TILE_W3,
    D_ROWS3,
    D_STRIPS,
    D_TILES,
    D_IN_STRIPS,
    D_PW_SLICES
  } division_e;

  logic                       div_start_q;
  logic [DIVISIONS-1:0]       div_done;
  logic [DIVISIONS-1:0][15:0] dividend;
  logic [DIVISIONS-1:0][15:0] divisor;
  logic [DIVISIONS-1:0][15:0] quotient;
  logic [DIVISIONS-1:0][15:0] remainder;
  logic [DIVISIONS-1:0][15:0] quotient_up;  // ceiling

  assign dividend[D_TILE_W3]   = 16'(desc.tile_w) + 16'(pool3);
  assign divisor[D_TILE_W3]    = 16'd3;
  assign dividend[D_ROWS3]     = 16'(desc.tile_h) + 16'(pool3);
  assign divisor[D_ROWS3]      = 16'd3;
  assign dividend[D_STRIPS]    = desc.out_w;
  assign divisor[D_STRIPS]     = 16'(desc.tile_w);
  assign dividend[D_TILES]     = desc.out_h;
  assign divisor[D_TILES]      = 16'(desc.tile_h);
  assign dividend[D_IN_STRIPS] = desc.in_w;
  assign divisor[D_IN_STRIPS]  = 16'(desc.in_strip_w);
  assign dividend[D_PW_SLICES] = desc.out_c;
  assign divisor[D_PW_SLICES]  = 16'(pw_slice_ch_q);

  for (genvar d = 0; d < DIVISIONS; d++) begin : g_div
    cmb_cmdproc_div #(
        .WIDTH(16)
    ) u_div (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (div_start_q),
        .dividend (dividend[d]),
        .divisor  (divisor[d]),
        .done     (div_done[d]),
        .quotient (quotient[d]),
        .remainder(remainder[d])
    );

    assign quotient_up[d] = quotient[d] + 16'(remainder[d] != '0);
  end

  logic [ 6:0] tile_w3_q;  // ceil(C / 3), C the columns with the pooling overlap
  logic [ 6:0] rows3_q;  // ceil(R / 3)
  logic        rows_mod3_q;  // R mod 3 is nonzero
  logic [15:0] strips_q;
  logic        strip_rest_one_q;  // the last conv strip has one column
  logic [15:0] tiles_q;
  logic [15:0] in_strips_q;
  logic [15:0] pw_slices_q;
  logic        pw_slices_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_w3_q        <= '0;
      rows3_q          <= '0;
      rows_mod3_q      <= 1'b0;
      strips_q         <= '0;
      strip_rest_one_q <= 1'b0;
      tiles_q          <= '0;
      in_strips_q      <= '0;
      pw_slices_q      <= '0;
    end else if ((state_q == CK_DIVIDE) && (&div_done)) begin
      tile_w3_q        <= quotient_up[D_TILE_W3][6:0];
      rows3_q          <= quotient_up[D_ROWS3][6:0];
      rows_mod3_q      <= (remainder[D_ROWS3] != '0);
      strips_q         <= quotient_up[D_STRIPS];
      strip_rest_one_q <= (remainder[D_STRIPS] == 16'd1);
      tiles_q          <= quotient_up[D_TILES];
      in_strips_q      <= quotient_up[D_IN_STRIPS];
      pw_slices_q      <= quotient_up[D_PW_SLICES];
    end
  end

  // PRODUCTS
  logic        [13:0] group_words_q;  // ceil(R / 3) x ceil(tile_w / 3)
  logic        [15:0] join_cols_q;  // in_join x in_strip_w
  logic        [15:0] positions_q;  // tile_h x tile_w
  logic        [16:0] ext_positions_q;  // (tile_h + 1) x (tile_w + 1)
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
  logic        [ 9:0] fc_ptr_end_q;
  logic        [ 4:0] segment_words_q;  // channel-major ring words per channel of a row
  logic        [12:0] slice_ch_q;  // channels of one output slice
  logic        [20:0] row_events_q;  // events of a full output row of one slice
  logic        [ 6:0] dw_weight_need_q;  // slices x G9, or slices x ceil(G9 / 2) with INT4
  logic        [ 6:0] dw_param_need_q;  // slices x G9
  logic               strips_many_q;  // the layer has more than one strip
  logic               strip_right_q;  // the list has a storage strip right of a consumer strip

  // Output strip segments. A strip narrower than two bands has its columns in the left band
  // first, then in the right band.
  logic        [ 7:0] out_strip_w;
  logic        [ 7:0] left_w;
  logic        [ 7:0] body_w;
  logic        [ 7:0] right_w;

  assign out_strip_w = is_fc ? 8'd1 : (desc.tile_w >> pooled);

  always_comb begin
    if (out_strip_w >= {5'd0, desc.out_band, 1'b0}) begin
      left_w  = 8'(desc.out_band);
      body_w  = out_strip_w - {5'd0, desc.out_band, 1'b0};
      right_w = 8'(desc.out_band);
    end else begin
      left_w  = (out_strip_w < 8'(desc.out_band)) ? out_strip_w : 8'(desc.out_band);
      body_w  = '0;
      right_w = out_strip_w - left_w;
    end
  end

  logic [10:0] halo_rows;
  logic [10:0] carry_rows;
  logic [ 3:0] carry_extra;

  assign carry_extra = right_halo_q[3] ? 4'd0 : right_halo_q;
  assign halo_rows   = ((11'(tile_h_ext_q) - 11'd1) << stride2) + 11'(ksize);
  assign carry_rows  = (11'(desc.tile_h) << stride2) + 11'(carry_extra);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_words_q    <= '0;
      join_cols_q      <= '0;
      positions_q      <= '0;
      ext_positions_q  <= '0;
      slices_q         <= 8'd1;
      out_c_rest_q     <= '0;
      expect_h_q       <= '0;
      expect_w_q       <= '0;
      frame_rows_q     <= '0;
      frame_cols_q     <= '0;
      weight_end_q     <= '0;
      param_end_q      <= '0;
      ibuf_end_q       <= '0;
      ring_end_q       <= '0;
      pw_capacity_q    <= '0;
      fc_ptr_end_q     <= '0;
      segment_words_q  <= '0;
      slice_ch_q       <= '0;
      dw_weight_need_q <= '0;
      dw_param_need_q  <= '0;
      strips_many_q    <= 1'b0;
      strip_right_q    <= 1'b0;
    end else if (state_q == CK_PRODUCT) begin
      group_words_q <= rows3_q * tile_w3_q;
      join_cols_q <= 16'(desc.in_join * desc.in_strip_w);
      strips_many_q <= (strips_q > 16'd1);
      strip_right_q <= (in_strips_q > 16'(desc.in_join));
      positions_q <= desc.tile_h * desc.tile_w;
      ext_positions_q <= tile_h_ext_q * tile_w_ext_q;
      if (is_pw) begin
        slices_q <= (pw_slice_ch_q == '0) ? 8'd1 : pw_slices_q[7:0];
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
      pw_capacity_q <= 8'(groups_e * 5'(ACC_DEPTH));
      fc_ptr_end_q  <= 10'(desc.fc_ptr_base) + 10'(fc_ptr_words_q);
      segment_words_q <= 5'(left_w != '0) + 5'((body_w + 8'd7) >> 3) + 5'(right_w != '0);
      dw_param_need_q <= 7'(slices_table_q) * 7'(groups_q);
      if (desc.ctrl.int4) begin
        dw_weight_need_q <= 7'(slices_table_q) * ((7'(groups_q) + 7'd1) >> 1);
      end else begin
        dw_weight_need_q <= 7'(slices_table_q) * 7'(groups_q);
      end
      if (is_fc) begin
        slice_ch_q <= 13'(desc.out_c);
      end else if (is_pw && (desc.out_c > 16'(pw_slice_ch_q))) begin
        slice_ch_q <= 13'(pw_slice_ch_q);
      end else if (!is_pw && (17'(desc.out_c) > 17'(SLICE_CH))) begin
        slice_ch_q <= 13'(SLICE_CH);
      end else begin
        slice_ch_q <= 13'(desc.out_c);
      end
    end
  end

  // SUMS
  logic [17:0] acc_words_q;  // groups x group words
  logic [ 3:0] groups_last_q;
  logic [17:0] major_words_q;  // channel-major ring words of a row

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_words_q   <= '0;
      groups_last_q <= 4'd1;
      row_events_q  <= '0;
      major_words_q <= '0;
    end else if (state_q == CK_SUM) begin
      acc_words_q   <= groups_q * group_words_q;
      row_events_q  <= (is_fc ? 21'd1 : 21'(desc.tile_w >> pooled)) * 21'(slice_ch_q);
      major_words_q <= 18'(slice_ch_q) * 18'(segment_words_q);
      if (is_conv || is_dw) begin
        groups_last_q <= 4'((out_c_rest_q + 17'(GROUP_CHANS - 1)) >> $clog2(GROUP_CHANS));
      end else begin
        groups_last_q <= 4'd1;
      end
    end
  end

  // FLAGS
  logic acc_bad;
  logic carry_bad;
  logic strip_bad;
  logic fc_strip_bad;
  logic [3:0] left_halo;  // pad, plus S for the 3x3 pooling column
  logic band_short;  // in_band below a halo that a band supplies
  logic tile_bad;
  logic in_list_narrow;
  logic in_strip_narrow;
  logic in_split_narrow;  // narrow list read by a layer of several strips
  logic out_strip_narrow;
  logic weights_overlap;
  logic dw_words_short;
  logic blocks_bad;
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
    end else if (is_pw && (desc.ctrl.pool == POOL_2X2)) begin
      // whole windows of four are dealt to the groups
      acc_bad = (windows_q > 14'(pw_capacity_q >> 2));
    end else if (is_pw && pool3) begin
      acc_bad = (ext_positions_q > 17'(ACC_DEPTH));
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
                         || (pooled && desc.tile_h[0]) || pool3 || streamed);

  // A strip narrower than two bands can keep a neighbour's halo columns in its left band, which
  // only a whole load reads. Such a list is refused unless it has one strip and the layer reading
  // it has one strip too.
  assign in_list_narrow = (desc.in_strip_w < {9'd0, desc.in_band, 1'b0});
  assign in_strip_narrow = (in_strips_q > 16'd1) && in_list_narrow;
  assign in_split_narrow = (strips_q > 16'd1) && in_list_narrow;
  assign out_strip_narrow = (strips_q > 16'd1)
                            && ((desc.tile_w >> pooled) < {5'd0, desc.out_band, 1'b0});

  // A left halo comes from the band of the strip before, so only a layer of several strips
  // needs it. A right halo comes from the band of the storage strip after the consumer's last.
  assign left_halo = 4'(pad) + (pool3 ? 4'(stride) : 4'd0);
  assign band_short = (strips_many_q && ({2'b00, desc.in_band} < left_halo))
                      || (strip_right_q && (band_signed < right_halo_q));

  // The FC input tile takes every storage strip of the list.
  assign fc_strip_bad = (desc.in_strip_w == '0) || (in_strips_q != 16'(desc.in_join))
                        || in_strip_narrow;

  // A dense input has no strips or bands, only the output list is checked.
  always_comb begin
    if (is_fc) begin
      strip_bad = fc_strip_bad;
    end else if (dense) begin
      strip_bad = out_strip_narrow;
    end else begin
      strip_bad = ((16'(desc.tile_w) << stride2) != join_cols_q)
                  || band_short || in_strip_narrow || in_split_narrow || out_strip_narrow;
    end
  end

  assign tile_bad = is_fc ? fc_tile_bad_q
                          : ((frame_rows_q > ROW_LIMIT) || (frame_cols_q > COL_LIMIT));

  assign weights_overlap = (desc.weight_words != '0) && (desc.param_words != '0)
                           && (17'(desc.weight_base) < param_end_q)
                           && (17'(desc.param_base) < weight_end_q);
  // The blocks cover every input channel, and the last one holds at least one.
  assign blocks_bad = streamed
                      && (blocks_bad_q || (block_span_q < 20'(desc.in_c))
                          || (block_span_q - 20'(desc.block_channels) >= 20'(desc.in_c)));
  // A short depthwise image would have the streams read parameter words, or words past the
  // image, as kernels.
  assign dw_words_short = is_dw && ((desc.weight_words < 16'(dw_weight_need_q))
                                    || (desc.param_words < 16'(dw_param_need_q)));
  assign weights_bad = (weight_end_q > WGT_LIMIT) || (param_end_q > WGT_LIMIT) || weights_overlap
                       || (is_fc && (fc_ptr_over_q || (fc_ptr_end_q > 10'(WGT_DEPTH))))
                       || blocks_bad || dw_words_short;

  assign buffers_overlap = (9'(desc.ibuf_bank) < ring_end_q) && (9'(desc.ring_bank) < ibuf_end_q);
  // Fire hands a storage tile to the store only when its whole row is in the ring, so the ring
  // must hold one full row of a slice with a spare word for each segment. In channel-major order
  // every channel has its own words in each segment.
  assign ring_words = 14'd256 << desc.ring_banks_log2;
  assign ring_short = (desc.ring_banks_log2 > 3'd3)
                      || (22'(ring_words) < 22'((row_events_q + 21'd7) >> 3) + 22'd3)
                      || (desc.ctrl.chan_major && (18'(ring_words) < major_words_q));

  // Depthwise input buffers are the per-PE banks, so the ring must stay above them and the
  // descriptor's input buffer fields are not read.
  assign buffer_bad = (!is_dw && ((ibuf_end_q > BANK_LIMIT) || buffers_overlap))
                      || (ring_end_q > BANK_LIMIT) || ring_short
                      || (is_dw && (9'(desc.ring_bank) < DW_BANKS));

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
      fail_q[F_MODE] <= mode_bad_q;
      if (is_fc) begin
        fail_q[F_SHAPE] <= size_bad_q || fc_shape_bad_q;
      end else begin
        fail_q[F_SHAPE] <= size_bad_q || (expect_h_q != out_h_signed)
                           || (expect_w_q != out_w_signed);
      end
      fail_q[F_ACC] <= acc_bad;
      fail_q[F_TILE] <= tile_bad;
      fail_q[F_CARRY] <= carry_bad;
      fail_q[F_STRIP] <= strip_bad;
      fail_q[F_WEIGHTS] <= weights_bad;
      fail_q[F_BUFFER] <= buffer_bad;
      fail_q[F_ORDER] <= order_bad;
      fail_q[F_GROUPS] <= groups_bad;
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
    else first_fail = ERR_NONE;
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q     <= CK_IDLE;
      div_start_q <= 1'b0;
      done        <= 1'b0;
      err_q       <= ERR_NONE;
    end else begin
      div_start_q <= 1'b0;
      done        <= 1'b0;
      unique case (state_q)
        CK_IDLE: begin
          if (start) state_q <= CK_BASIC;
        end
        CK_BASIC: begin
          div_start_q <= 1'b1;
          state_q     <= CK_DIVIDE;
        end
        CK_DIVIDE:  if (&div_done) state_q <= CK_PRODUCT;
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
    geom.strips      = is_fc ? 16'd1 : strips_q;
    // A last conv strip of one column has no 2x2 pooling window, so no storage strip.
    if (is_fc) geom.out_strips = 16'd1;
    else if ((desc.ctrl.pool == POOL_2X2) && strip_rest_one_q) geom.out_strips = strips_q - 16'd1;
    else geom.out_strips = strips_q;
    geom.tiles = is_fc ? 16'd1 : tiles_q;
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
