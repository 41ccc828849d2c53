// Input tiles of a layer in strip and tile order, with their frames and clipped input spans.
module cmb_cmdproc_load
  import cmb_pkg::cmb_desc_t, cmb_pkg::cmb_geom_t;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    // The walk reads only the shape and tiling fields of the layer.
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_desc_t          desc,
    input  cmb_geom_t          geom,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               layer_start,
    input  logic               issue_load,
    output logic               load_ready,   // the next tile's load job is ready to issue
    output logic               load_buffer,  // input tile index mod 2
    output logic               last_tile,
    output logic               last_strip,
    output logic        [15:0] strip,
    output logic        [15:0] strip_first,  // first storage strip of the input list
    output logic        [15:0] out_row,
    output logic        [15:0] out_col,
    output logic        [ 7:0] rows,
    output logic        [ 7:0] cols,
    output logic        [ 7:0] records,
    output logic signed [15:0] frame_row,
    output logic signed [15:0] frame_col,
    output logic        [15:0] row_first,
    output logic        [15:0] row_last,
    output logic        [15:0] col_first,
    output logic        [15:0] col_last
);

  import cmb_pkg::*;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_ROWS,
    LD_SPAN,
    LD_FRAME,
    LD_ISSUE
  } load_state_e;

  load_state_e       load_state_q;

  // LAYER CONSTANTS
  logic        [2:0] ksize;
  logic        [1:0] pad;
  logic              stride2;
  logic              carry;
  logic              pool3;
  logic              is_fc;
  logic        [3:0] right_halo;  // K - 1 - pad - (S - 1), signed

  assign ksize      = desc.ctrl.ksize;
  assign pad        = desc.ctrl.pad;
  assign stride2    = desc.ctrl.stride2;
  assign carry      = desc.ctrl.carry;
  assign pool3      = (desc.ctrl.pool == POOL_3X3);
  assign is_fc      = (desc.ctrl.mode == MODE_FC);
  assign right_halo = 4'(ksize) - 4'(pad) - (stride2 ? 4'd2 : 4'd1);

  // LOAD POSITION
  logic [15:0] strip_q;  // j
  logic [15:0] tile_q;  // t
  logic [15:0] strip_col_q;  // j x tile_w
  logic [15:0] tile_row_q;  // t x tile_h
  logic [15:0] strip_first_q;  // j x in_join
  logic        load_buffer_q;

  assign last_tile  = (tile_q + 16'd1 == geom.tiles);
  assign last_strip = (strip_q + 16'd1 == geom.strips);

  // TILE GEOMETRY
  // The 3x3 pooling overlap adds one conv row above and one column left of every tile but
  // the first, so that no pooling window crosses a tile edge.
  logic               extend_row;
  logic               extend_col;
  logic        [15:0] next_row_q;  // (t + 1) x tile_h
  logic        [15:0] next_col_q;  // (j + 1) x tile_w
  logic        [15:0] out_row_q;
  logic        [15:0] out_col_q;
  logic        [15:0] end_row_q;  // last conv row of the tile
  logic        [15:0] end_col_q;  // last conv column of the strip
  logic        [ 7:0] body_rows_q;  // rows without the overlap
  logic        [ 7:0] body_cols_q;
  logic        [ 7:0] rows_q;
  logic        [ 7:0] cols_q;
  logic signed [17:0] top_q;  // first input row before clipping
  logic signed [17:0] bottom_q;  // last input row before clipping
  logic signed [15:0] frame_row_q;  // job frames are 16-bit signed
  logic signed [15:0] frame_col_q;
  logic signed [17:0] right_q;  // last input column before clipping
  logic        [15:0] row_first_q;
  logic        [15:0] row_last_q;
  logic        [15:0] col_first_q;
  logic        [15:0] col_last_q;
  logic        [ 7:0] records_q;

  assign extend_row = pool3 && (tile_q != '0);
  assign extend_col = pool3 && (strip_q != '0);


  // Offsets that hold for the whole layer
  logic signed [17:0] carry_offset;  // K - S - pad
  logic signed [17:0] halo_offset;  // K - 1 - pad
  logic signed [17:0] last_row;
  logic signed [17:0] last_col;

  assign carry_offset = 18'($signed(right_halo));
  assign halo_offset  = 18'(ksize) - 18'(pad) - 18'sd1;
  assign last_row     = $signed({2'b00, desc.in_h}) - 18'sd1;
  assign last_col     = $signed({2'b00, desc.in_w}) - 18'sd1;

  // Rows and columns times the stride
  logic signed [17:0] row_scaled;
  logic signed [17:0] col_scaled;
  logic signed [17:0] next_scaled;
  logic signed [17:0] end_scaled;
  logic signed [17:0] end_col_scaled;

  assign row_scaled     = {2'b00, out_row_q} << stride2;
  assign col_scaled     = {2'b00, out_col_q} << stride2;
  assign next_scaled    = {2'b00, next_row_q} << stride2;
  assign end_scaled     = {2'b00, end_row_q} << stride2;
  assign end_col_scaled = {2'b00, end_col_q} << stride2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_row_q   <= '0;
      out_col_q   <= '0;
      end_row_q   <= '0;
      end_col_q   <= '0;
      body_rows_q <= '0;
      body_cols_q <= '0;
      rows_q      <= '0;
      cols_q      <= '0;
      top_q       <= '0;
      bottom_q    <= '0;
      frame_row_q <= '0;
      frame_col_q <= '0;
      right_q     <= '0;
      row_first_q <= '0;
      row_last_q  <= '0;
      col_first_q <= '0;
      col_last_q  <= '0;
      records_q   <= '0;
    end else begin
      unique case (load_state_q)
        // first conv row and column, and the tile size
        LD_ROWS: begin
          out_row_q   <= tile_row_q - 16'(extend_row);
          out_col_q   <= strip_col_q - 16'(extend_col);
          body_rows_q <= (next_row_q > desc.out_h) ? 8'(desc.out_h - tile_row_q) : desc.tile_h;
          body_cols_q <= (next_col_q > desc.out_w) ? 8'(desc.out_w - strip_col_q) : desc.tile_w;
          end_row_q   <= ((next_row_q > desc.out_h) ? desc.out_h : next_row_q) - 16'd1;
          end_col_q   <= ((next_col_q > desc.out_w) ? desc.out_w : next_col_q) - 16'd1;
          // An FC layer is one unit of one output position, whatever its tile fields hold.
          if (is_fc) begin
            body_rows_q <= 8'd1;
            body_cols_q <= 8'd1;
            end_row_q   <= '0;
            end_col_q   <= '0;
          end
        end
        // input rows the tile reads, before clipping
        LD_SPAN: begin
          rows_q      <= body_rows_q + 8'(extend_row);
          cols_q      <= body_cols_q + 8'(extend_col);
          frame_col_q <= 16'(col_scaled - 18'(pad));
          right_q     <= end_col_scaled + halo_offset;
          if (is_fc) begin
            top_q    <= 18'sd0;
            bottom_q <= last_row;
          end else if (carry) begin
            top_q    <= (tile_q == '0) ? 18'sd0 : row_scaled + carry_offset;
            bottom_q <= last_tile ? last_row : next_scaled + carry_offset - 18'sd1;
          end else begin
            top_q    <= row_scaled - 18'(pad);
            bottom_q <= end_scaled + halo_offset;
          end
          unique case (desc.ctrl.pool)
            // A strip of one column under 2x2 pooling has no output strip.
            POOL_2X2: records_q <= (body_cols_q < 8'd2) ? '0 : body_rows_q >> 1;
            POOL_3X3: records_q <= 8'((9'(body_rows_q) + 9'd1) >> 1);
            default:  records_q <= body_rows_q;
          endcase
        end
        // frame and clipping to the layer
        LD_FRAME: begin
          frame_row_q <= top_q[15:0];
          row_first_q <= top_q[17] ? '0 : (top_q[16] ? '1 : top_q[15:0]);
          row_last_q  <= (bottom_q > last_row) ? last_row[15:0] : bottom_q[15:0];
          col_first_q <= frame_col_q[15] ? '0 : frame_col_q;
          col_last_q  <= (right_q > last_col) ? last_col[15:0] : right_q[15:0];
        end
        default: ;
      endcase
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      load_state_q  <= LD_IDLE;
      strip_q       <= '0;
      tile_q        <= '0;
      strip_col_q   <= '0;
      tile_row_q    <= '0;
      next_row_q    <= '0;
      next_col_q    <= '0;
      strip_first_q <= '0;
      load_buffer_q <= 1'b0;
    end else begin
      if (layer_start) begin
        strip_q       <= '0;
        tile_q        <= '0;
        strip_col_q   <= '0;
        tile_row_q    <= '0;
        next_row_q    <= 16'(desc.tile_h);
        next_col_q    <= 16'(desc.tile_w);
        strip_first_q <= '0;
        load_buffer_q <= 1'b0;
        load_state_q  <= LD_ROWS;
      end

      // input tiles in strip and tile order, one ahead of the dispatch
      unique case (load_state_q)
        LD_ROWS:  load_state_q <= LD_SPAN;
        LD_SPAN:  load_state_q <= LD_FRAME;
        LD_FRAME: load_state_q <= LD_ISSUE;
        LD_ISSUE: begin
          if (issue_load) begin
            load_buffer_q <= !load_buffer_q;
            if (!last_tile) begin
              tile_q       <= tile_q + 16'd1;
              tile_row_q   <= next_row_q;
              next_row_q   <= next_row_q + 16'(desc.tile_h);
              load_state_q <= LD_ROWS;
            end else if (!last_strip) begin
              tile_q        <= '0;
              tile_row_q    <= '0;
              next_row_q    <= 16'(desc.tile_h);
              strip_q       <= strip_q + 16'd1;
              strip_col_q   <= next_col_q;
              next_col_q    <= next_col_q + 16'(desc.tile_w);
              strip_first_q <= strip_first_q + 16'(desc.in_join);
              load_state_q  <= LD_ROWS;
            end else begin
              load_state_q <= LD_IDLE;
            end
          end
        end
        default:  ;
      endcase
    end
  end

  // OUTPUTS
  assign load_ready  = (load_state_q == LD_ISSUE);
  assign load_buffer = load_buffer_q;
  assign strip       = strip_q;
  assign strip_first = strip_first_q;
  assign out_row     = out_row_q;
  assign out_col     = out_col_q;
  assign rows        = rows_q;
  assign cols        = cols_q;
  assign records     = records_q;
  assign frame_row   = frame_row_q;
  assign frame_col   = frame_col_q;
  assign row_first   = row_first_q;
  assign row_last    = row_last_q;
  assign col_first   = col_first_q;
  assign col_last    = col_last_q;

endmodule
