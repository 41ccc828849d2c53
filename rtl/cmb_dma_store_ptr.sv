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
  localparam int STAGES = 5;
  localparam int INDEX_W = AXI_AW - 4;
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
  logic        [            15:0] s0_strip_q;
  logic        [             7:0] s0_slice_q;
  logic        [            15:0] s0_row_q;
  logic        [             7:0] s0_slices_q;
  logic        [            15:0] s0_rows_q;
  logic        [            23:0] s1_group_q;  // strip * slices + slice
  logic        [            15:0] s1_row_q;
  logic        [            15:0] s1_rows_q;
  logic        [            31:0] s2_low_q;
  logic        [            31:0] s2_high_q;
  logic        [            15:0] s2_row_q;
  logic        [     INDEX_W-1:0] s3_index_q;
  logic        [      AXI_AW-1:0] s3_ptab_q;
  logic        [      AXI_AW-1:0] s4_addr_q;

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
  // index = 1 + (strip * slices + slice) * rows + row, over four stages for the multiplies.
  // The geometry rides along from the issue, and the table base is taken a stage early, so that
  // the multiplies and the last add start from registers and not from the merge select in front
  // of the ports.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_entry_q <= '0;
      s0_strip_q    <= '0;
      s0_slice_q    <= '0;
      s0_row_q      <= '0;
      s0_slices_q   <= '0;
      s0_rows_q     <= '0;
      s1_group_q    <= '0;
      s1_row_q      <= '0;
      s1_rows_q     <= '0;
      s2_low_q      <= '0;
      s2_high_q     <= '0;
      s2_row_q      <= '0;
      s3_index_q    <= '0;
      s3_ptab_q     <= '0;
      s4_addr_q     <= '0;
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

      s1_group_q <= 24'(s0_strip_q) * 24'(s0_slices_q) + 24'(s0_slice_q);
      s1_row_q <= s0_row_q;
      s1_rows_q <= s0_rows_q;
      s2_low_q <= 32'(s1_group_q) * 32'(s1_rows_q[7:0]);
      s2_high_q <= 32'(s1_group_q) * 32'(s1_rows_q[15:8]);
      s2_row_q <= s1_row_q;
      s3_index_q <= stage_entry_q[2].index_zero ? '0
                    : INDEX_W'(s2_low_q) + (INDEX_W'(s2_high_q) << 8) + INDEX_W'(s2_row_q)
                      + INDEX_W'(1);
      s3_ptab_q <= out_ptab;
      s4_addr_q <= s3_ptab_q + {s3_index_q, 4'd0};
    end
  end

  // REQUESTS
  always_comb begin
    req_in.write = stage_entry_q[STAGES-1].write;
    req_in.job_last = stage_entry_q[STAGES-1].job_last;
    req_in.slot = stage_entry_q[STAGES-1].slot;
    req_in.addr = s4_addr_q;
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
