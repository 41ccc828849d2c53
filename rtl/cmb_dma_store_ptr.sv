// Pointer table writer of the store engine: turns finished storage tiles into table entries.
module cmb_dma_store_ptr
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [AXI_AW-1:0] out_region,
    input logic [AXI_AW-1:0] out_ptab,
    input logic [      15:0] strips,
    input logic [       7:0] slices,
    input logic [      15:0] rows,

    input  logic        tile_valid,
    output logic        tile_ready,
    input  store_tile_t tile,

    output logic       req_valid,
    input  logic       req_ready,
    output store_ptr_t req
);

  localparam int TILE_DEPTH = 4;
  localparam int REQ_DEPTH = 8;
  localparam int STAGES = 9;
  localparam int INDEX_W = AXI_AW - 4;
  localparam int HALF_W = INDEX_W / 2;  // index bits added in the first carry stage
  localparam int ADDR_LOW_W = 24;  // address bits added in the first carry stage
  localparam int REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int TILE_COUNT_W = $clog2(TILE_DEPTH + 1);

  typedef enum logic [1:0] {
    ENTRY_PAD_FIRST = 2'd0,
    ENTRY_PAD_LAST  = 2'd1,
    ENTRY_TILE      = 2'd2,
    ENTRY_MARKER    = 2'd3
  } entry_e;

  // Entry contents that ride along while the address is computed
  typedef struct packed {
    logic              write;
    logic              job_last;
    logic              slot;
    logic              index_zero;
    logic [LEN_W-1:0]  right_words;
    logic [LEN_W-1:0]  body_words;
    logic [LEN_W-1:0]  left_words;
    logic [AXI_AW-1:0] tile_addr;
  } entry_t;

  logic                           head_valid;
  logic                           head_ready;
  store_tile_t                    head;
  logic        [TILE_COUNT_W-1:0] tile_count;

  logic                           pad_first_done_q;
  logic                           pad_last_done_q;
  logic        [      AXI_AW-1:0] run_addr_q;
  entry_e                         kind;
  logic                           issue;
  logic        [            17:0] tile_words;
  logic        [            15:0] tile_beats;
  logic        [            15:0] head_beats;
  logic        [      AXI_AW-1:0] tile_bytes;

  logic        [      STAGES-1:0] stage_valid_q;
  entry_t      [      STAGES-1:0] stage_entry_q;
  logic        [                     15:0] s0_strip_q;
  logic        [                      7:0] s0_slice_q;
  logic        [                     15:0] s0_row_q;
  logic        [                      7:0] s0_slices_q;
  logic        [                     15:0] s0_rows_q;
  logic        [                1:0][19:0] s1_part_q;  // strip by each nibble of the slice count
  logic        [                      7:0] s1_slice_q;
  logic        [                     15:0] s1_row_q;
  logic        [                     15:0] s1_rows_q;
  logic        [                     23:0] s2_group_q;  // strip * slices + slice
  logic        [                     15:0] s2_row_q;
  logic        [                     15:0] s2_rows_q;
  logic        [           3:0][1:0][15:0] s3_product_q;  // group halves by row count nibbles
  logic        [                     15:0] s3_row_q;
  logic        [              INDEX_W-1:0] s4_sum_q;  // the index in carry-save form
  logic        [              INDEX_W-1:0] s4_carry_q;
  logic        [               HALF_W-1:0] s5_low_q;
  logic                                    s5_low_carry_q;
  logic        [       INDEX_W-HALF_W-1:0] s5_sum_high_q;
  logic        [       INDEX_W-HALF_W-1:0] s5_carry_high_q;
  logic        [              INDEX_W-1:0] s6_index_q;
  logic        [               AXI_AW-1:0] s6_ptab_q;
  logic        [           ADDR_LOW_W-1:0] s7_addr_low_q;
  logic                                    s7_addr_carry_q;
  logic        [ INDEX_W-ADDR_LOW_W+3:0] s7_index_high_q;
  logic        [    AXI_AW-ADDR_LOW_W-1:0] s7_ptab_high_q;
  logic        [               AXI_AW-1:0] s8_addr_q;

  logic        [        9:0][INDEX_W-1:0] terms;
  logic        [              INDEX_W-1:0] index_sum;
  logic        [              INDEX_W-1:0] index_carry;
  logic        [                 HALF_W:0] low_sum;
  logic        [             ADDR_LOW_W:0] addr_low_sum;

  logic        [ REQ_COUNT_W-1:0] req_count;
  logic                           req_in_ready;
  store_ptr_t                     req_in;

  // INPUT
  // A tile's size in beats is found on the way in, which keeps the sum of its segments off the
  // running address.
  assign tile_words = 18'(tile.left_words) + 18'(tile.body_words) + 18'(tile.right_words);
  assign tile_beats = 16'((tile_words + 18'd3) >> 2);

  cmb_fifo #(
      .WIDTH($bits(store_tile_t) + 16),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tile_valid),
      .in_ready (tile_ready),
      .in_data  ({tile_beats, tile}),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data ({head_beats, head}),
      .count    (tile_count)
  );

  // SEQUENCER
  // A first_of_layer job writes the two pad entries ahead of its first tile.
  always_comb begin
    if (head.layer_first && !pad_first_done_q) begin
      kind = ENTRY_PAD_FIRST;
    end else if (head.layer_first && !pad_last_done_q) begin
      kind = ENTRY_PAD_LAST;
    end else if (head.has_tile) begin
      kind = ENTRY_TILE;
    end else begin
      kind = ENTRY_MARKER;
    end
  end

  assign issue = head_valid && ((int'(req_count) + $countones(stage_valid_q)) < REQ_DEPTH);
  assign head_ready = issue && ((kind == ENTRY_TILE) || (kind == ENTRY_MARKER));

  assign tile_bytes = AXI_AW'({head_beats, 4'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pad_first_done_q <= 1'b0;
      pad_last_done_q  <= 1'b0;
      run_addr_q       <= '0;
    end else if (issue) begin
      unique case (kind)
        ENTRY_PAD_FIRST: begin
          pad_first_done_q <= 1'b1;
          run_addr_q       <= out_region;
        end
        ENTRY_PAD_LAST: begin
          pad_last_done_q <= 1'b1;
        end
        ENTRY_TILE: begin
          pad_first_done_q <= 1'b0;
          pad_last_done_q  <= 1'b0;
          run_addr_q       <= run_addr_q + tile_bytes;
        end
        default: begin
          pad_first_done_q <= 1'b0;
          pad_last_done_q  <= 1'b0;
        end
      endcase
    end
  end

  // ADDRESS PIPELINE
  // index = 1 + (strip * slices + slice) * rows + row. The multiplies are cut into products of
  // a nibble, their sum is kept in carry-save form, and the index and the table address are each
  // added in two halves with the carry registered between them, so that no carry chain in a
  // stage is longer than about 20 bits. The geometry rides along from the issue, and the table
  // base is taken a stage early, so that the adds start from registers and not from the merge
  // select in front of the ports.
  function automatic logic [1:0][INDEX_W-1:0] compress(logic [INDEX_W-1:0] a, logic [INDEX_W-1:0] b,
                                                      logic [INDEX_W-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  always_comb begin
    logic [1:0][INDEX_W-1:0] l1_0, l1_1, l1_2, l2_0, l2_1, l3_0, l4_0, l5_0;
    for (int k = 0; k < 4; k++) begin
      for (int h = 0; h < 2; h++) begin
        terms[2*k+h] = INDEX_W'(s3_product_q[k][h]) << (4 * k + 12 * h);
      end
    end
    terms[8] = INDEX_W'(s3_row_q);
    terms[9] = INDEX_W'(1);
    l1_0 = compress(terms[0], terms[1], terms[2]);
    l1_1 = compress(terms[3], terms[4], terms[5]);
    l1_2 = compress(terms[6], terms[7], terms[8]);
    l2_0 = compress(l1_0[0], l1_0[1], l1_1[0]);
    l2_1 = compress(l1_1[1], l1_2[0], l1_2[1]);
    l3_0 = compress(l2_0[0], l2_0[1], l2_1[0]);
    l4_0 = compress(l3_0[0], l3_0[1], l2_1[1]);
    l5_0 = compress(l4_0[0], l4_0[1], terms[9]);
    index_sum   = l5_0[0];
    index_carry = l5_0[1];
  end

  assign low_sum      = (HALF_W + 1)'(s4_sum_q[HALF_W-1:0]) + (HALF_W + 1)'(s4_carry_q[HALF_W-1:0]);
  assign addr_low_sum = (ADDR_LOW_W + 1)'(s6_ptab_q[ADDR_LOW_W-1:0])
                        + (ADDR_LOW_W + 1)'({s6_index_q[ADDR_LOW_W-5:0], 4'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q   <= '0;
      stage_entry_q   <= '0;
      s0_strip_q      <= '0;
      s0_slice_q      <= '0;
      s0_row_q        <= '0;
      s0_slices_q     <= '0;
      s0_rows_q       <= '0;
      s1_part_q       <= '0;
      s1_slice_q      <= '0;
      s1_row_q        <= '0;
      s1_rows_q       <= '0;
      s2_group_q      <= '0;
      s2_row_q        <= '0;
      s2_rows_q       <= '0;
      s3_product_q    <= '0;
      s3_row_q        <= '0;
      s4_sum_q        <= '0;
      s4_carry_q      <= '0;
      s5_low_q        <= '0;
      s5_low_carry_q  <= 1'b0;
      s5_sum_high_q   <= '0;
      s5_carry_high_q <= '0;
      s6_index_q      <= '0;
      s6_ptab_q       <= '0;
      s7_addr_low_q   <= '0;
      s7_addr_carry_q <= 1'b0;
      s7_index_high_q <= '0;
      s7_ptab_high_q  <= '0;
      s8_addr_q       <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], issue};
      for (int s = 1; s < STAGES; s++) begin
        stage_entry_q[s] <= stage_entry_q[s-1];
      end

      if (issue) begin
        stage_entry_q[0].write <= (kind != ENTRY_MARKER);
        stage_entry_q[0].job_last    <= head.job_last && ((kind == ENTRY_TILE) || (kind == ENTRY_MARKER));
        stage_entry_q[0].slot <= head.slot;
        stage_entry_q[0].index_zero <= (kind == ENTRY_PAD_FIRST);
        stage_entry_q[0].right_words <= (kind == ENTRY_TILE) ? head.right_words : '0;
        stage_entry_q[0].body_words <= (kind == ENTRY_TILE) ? head.body_words : '0;
        stage_entry_q[0].left_words <= (kind == ENTRY_TILE) ? head.left_words : '0;
        stage_entry_q[0].tile_addr <= (kind == ENTRY_TILE) ? run_addr_q : '0;
        s0_strip_q <= (kind == ENTRY_PAD_LAST) ? strips : head.strip;
        s0_slice_q <= (kind == ENTRY_TILE) ? head.slice : '0;
        s0_row_q <= (kind == ENTRY_TILE) ? head.row : '0;
        s0_slices_q <= slices;
        s0_rows_q <= rows;
      end

      // Products
      for (int k = 0; k < 2; k++) begin
        s1_part_q[k] <= 20'(s0_strip_q) * 20'(s0_slices_q[4*k+:4]);
      end
      s1_slice_q <= s0_slice_q;
      s1_row_q   <= s0_row_q;
      s1_rows_q  <= s0_rows_q;
      s2_group_q <= 24'(s1_part_q[0]) + (24'(s1_part_q[1]) << 4) + 24'(s1_slice_q);
      s2_row_q   <= s1_row_q;
      s2_rows_q  <= s1_rows_q;
      for (int k = 0; k < 4; k++) begin
        for (int h = 0; h < 2; h++) begin
          s3_product_q[k][h] <= 16'(s2_group_q[12*h+:12]) * 16'(s2_rows_q[4*k+:4]);
        end
      end
      s3_row_q <= s2_row_q;

      // Index
      s4_sum_q        <= stage_entry_q[3].index_zero ? '0 : index_sum;
      s4_carry_q      <= stage_entry_q[3].index_zero ? '0 : index_carry;
      s5_low_q        <= low_sum[HALF_W-1:0];
      s5_low_carry_q  <= low_sum[HALF_W];
      s5_sum_high_q   <= s4_sum_q[INDEX_W-1:HALF_W];
      s5_carry_high_q <= s4_carry_q[INDEX_W-1:HALF_W];
      s6_index_q      <= {s5_sum_high_q + s5_carry_high_q + (INDEX_W - HALF_W)'(s5_low_carry_q),
                          s5_low_q};
      s6_ptab_q       <= out_ptab;

      // Address
      s7_addr_low_q   <= addr_low_sum[ADDR_LOW_W-1:0];
      s7_addr_carry_q <= addr_low_sum[ADDR_LOW_W];
      s7_index_high_q <= s6_index_q[INDEX_W-1:ADDR_LOW_W-4];
      s7_ptab_high_q  <= s6_ptab_q[AXI_AW-1:ADDR_LOW_W];
      s8_addr_q       <= {s7_ptab_high_q + (AXI_AW - ADDR_LOW_W)'(s7_index_high_q)
                          + (AXI_AW - ADDR_LOW_W)'(s7_addr_carry_q), s7_addr_low_q};
    end
  end

  // REQUESTS
  always_comb begin
    req_in.write = stage_entry_q[STAGES-1].write;
    req_in.job_last = stage_entry_q[STAGES-1].job_last;
    req_in.slot = stage_entry_q[STAGES-1].slot;
    req_in.addr = s8_addr_q;
    req_in.data = {
      stage_entry_q[STAGES-1].right_words,
      16'd0,
      stage_entry_q[STAGES-1].body_words,
      stage_entry_q[STAGES-1].left_words,
      24'd0,
      stage_entry_q[STAGES-1].tile_addr
    };
  end

  cmb_fifo #(
      .WIDTH($bits(store_ptr_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q[STAGES-1]),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    (req_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ptr;  // room is reserved before issue
  assign unused_ptr = req_in_ready ^ (|tile_count);
  // verilator lint_on UNUSEDSIGNAL

endmodule
