// Ring reader of the store engine: takes fire's storage tile records and reads their words in order.
module cmb_dma_store_rd
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [EVT_BANK_W-1:0] ring_base_bank,
    input logic [           2:0] ring_banks_log2,
    input logic                  halt,

    // CURRENT JOB
    input  logic       job_active,
    input  logic       job_slot,
    input  logic [7:0] job_records,
    input  logic       job_first_of_layer,
    output logic       job_taken,           // every record of the job is taken

    // RECORDS FROM FIRE
    input  logic            seg_valid,
    output logic            seg_ready,
    input  cmb_seg_t        seg,
    output logic            free_valid,
    output logic     [11:0] free_words,

    // RING READS
    // An item's first word is read on port 0 and its second on port 1.
    output logic [1:0]                 ring_valid,
    input  logic [1:0]                 ring_ready,
    output logic [1:0][EVT_BANK_W-1:0] ring_bank,
    output logic [1:0][    EVT_AW-1:0] ring_addr,
    input  logic [1:0]                 ring_rvalid,
    input  logic [1:0][EVT_WORD_W-1:0] ring_rdata,

    // TO THE PACKER
    output logic        word_valid,
    input  logic        word_ready,
    output store_word_t word,
    output logic        rec_valid,
    input  logic        rec_ready,
    output store_rec_t  rec,

    output logic quiet  // no ring read pending or in flight
);

  // Seven words of two ring words each keep the return queue under the 4,096-bit limit of a
  // flop array, and still cover the three cycles from request to return.
  localparam int RET_DEPTH = 7;
  localparam int REC_DEPTH = 8;
  localparam int RET_COUNT_W = $clog2(RET_DEPTH + 1);
  localparam int REC_COUNT_W = $clog2(REC_DEPTH + 1);

  // RECORD STATE
  logic                                          rec_active_q;
  logic        [            2:0][     LEN_W-1:0] remain_q;  // words left per segment
  logic                                          empty_q;  // empty item still to send
  logic        [     RING_W-1:0]                 ring_word_q;
  logic        [            7:0]                 taken_q;

  // REQUEST AND RETURN PIPELINE
  logic                                          req_valid_q;
  store_tag_t                                    req_tag_q;
  logic                                          req_two_q;  // the item has two words
  logic        [            1:0]                 req_pending_q;  // ports not yet granted
  logic        [            1:0][EVT_BANK_W-1:0] req_bank_q;
  logic        [            1:0][    EVT_AW-1:0] req_addr_q;
  logic        [            1:0]                 granted;
  logic                                          flight1_valid_q;
  store_tag_t                                    flight1_tag_q;
  logic                                          flight1_two_q;
  logic                                          flight2_valid_q;
  store_tag_t                                    flight2_tag_q;
  logic                                          flight2_two_q;
  logic        [            1:0]                 grant1_q;
  logic        [            1:0]                 grant2_q;
  logic        [            1:0][EVT_WORD_W-1:0] hold_q;
  logic        [           11:0]                 free_count_q;

  logic                                          req_done;
  logic                                          req_free;
  logic                                          credit_ok;
  logic                                          has_item;
  logic                                          item_two;
  logic        [      LEN_W-1:0]                 item_words;
  logic        [      LEN_W-1:0]                 item_remain;
  store_seg_e                                    item_seg;
  logic                                          item_seg_last;
  logic                                          item_rec_last;
  logic                                          load;
  logic                                          can_start;
  logic                                          take_record;
  logic                                          take_stand_in;
  logic                                          last_record;
  logic        [     RING_W-1:0]                 ring_mask;
  logic        [     RING_W-1:0]                 bank_mask;
  logic        [     RING_W-1:0]                 second_word;

  logic                                          ret_ready;
  logic        [RET_COUNT_W-1:0]                 ret_count;
  logic                                          rec_in_ready;
  logic        [REC_COUNT_W-1:0]                 rec_count;
  store_word_t                                   ret_in;
  store_rec_t                                    rec_in;

  // RING GEOMETRY
  assign ring_mask = RING_W'((EVT_DEPTH << ring_banks_log2) - 1);
  assign bank_mask = RING_W'((1 << ring_banks_log2) - 1);

  // NEXT ITEM
  // An item takes the next two words of the current segment, or its last one.
  always_comb begin
    has_item = rec_active_q && (empty_q || (remain_q != '0));
    if (empty_q || (remain_q[SEG_LEFT] != '0)) begin
      item_seg = SEG_LEFT;
    end else if (remain_q[SEG_BODY] != '0) begin
      item_seg = SEG_BODY;
    end else begin
      item_seg = SEG_RIGHT;
    end
    unique case (item_seg)
      SEG_LEFT: item_remain = remain_q[SEG_LEFT];
      SEG_BODY: item_remain = remain_q[SEG_BODY];
      default:  item_remain = remain_q[SEG_RIGHT];
    endcase
    item_two   = !empty_q && (item_remain > LEN_W'(1));
    item_words = item_two ? LEN_W'(2) : LEN_W'(1);
    unique case (item_seg)
      SEG_LEFT: begin
        item_seg_last = empty_q || (remain_q[SEG_LEFT] == item_words);
        item_rec_last = item_seg_last && (remain_q[SEG_BODY] == '0) && (remain_q[SEG_RIGHT] == '0);
      end
      SEG_BODY: begin
        item_seg_last = (remain_q[SEG_BODY] == item_words);
        item_rec_last = item_seg_last && (remain_q[SEG_RIGHT] == '0);
      end
      default: begin
        item_seg_last = (remain_q[SEG_RIGHT] == item_words);
        item_rec_last = item_seg_last;
      end
    endcase
  end

  // An empty item needs no grant, and it passes the request stage in one cycle. The two ports
  // are granted by different banks, so either may be granted first, and the item leaves once
  // both are.
  assign granted = ring_valid & ring_ready;
  assign req_done = req_valid_q && ((req_pending_q & ~granted) == '0);
  assign req_free = !req_valid_q || req_done;
  assign credit_ok = (int'(ret_count) + int'(req_valid_q) + int'(flight1_valid_q)
                      + int'(flight2_valid_q)) < RET_DEPTH;
  assign load = has_item && req_free && credit_ok && !halt;

  // RECORD INTAKE
  assign can_start = (!rec_active_q || (load && item_rec_last)) && rec_in_ready && !halt;
  assign seg_ready = job_active && (job_records != '0) && can_start;
  assign take_record = seg_valid && seg_ready;
  assign take_stand_in = job_active && (job_records == '0) && can_start;
  assign last_record = take_stand_in || (take_record && ((taken_q + 8'd1) == job_records));
  assign job_taken = last_record;

  always_comb begin
    rec_in.slot        = job_slot;
    rec_in.layer_first = job_first_of_layer && (take_stand_in || (taken_q == '0));
    rec_in.job_last    = last_record;
    rec_in.has_tile    = take_record;
    rec_in.row         = seg.row;
    rec_in.strip       = seg.strip;
    rec_in.slice       = seg.slice;
    rec_in.col_base    = seg.col_base;
    if (take_stand_in) begin
      rec_in.row      = '0;
      rec_in.strip    = '0;
      rec_in.slice    = '0;
      rec_in.col_base = '0;
    end
  end

  // Segment columns of the record being read, for channel-major packets
  logic       chan_major_q;
  logic [7:0] body_first_q;
  logic [7:0] right_first_q;
  logic [7:0] item_first_col;

  assign item_first_col = (item_seg == SEG_LEFT) ? '0
                          : ((item_seg == SEG_BODY) ? body_first_q : right_first_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_major_q  <= 1'b0;
      body_first_q  <= '0;
      right_first_q <= '0;
    end else if (take_record) begin
      chan_major_q  <= seg.chan_major;
      body_first_q  <= seg.body_first;
      right_first_q <= seg.right_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_active_q <= 1'b0;
      remain_q     <= '0;
      empty_q      <= 1'b0;
      ring_word_q  <= '0;
      taken_q      <= '0;
    end else begin
      if (load) begin
        if (empty_q) begin
          empty_q <= 1'b0;
        end else begin
          unique case (item_seg)
            SEG_LEFT: remain_q[SEG_LEFT] <= item_remain - item_words;
            SEG_BODY: remain_q[SEG_BODY] <= item_remain - item_words;
            default:  remain_q[SEG_RIGHT] <= item_remain - item_words;
          endcase
          ring_word_q <= (ring_word_q + RING_W'(item_words)) & ring_mask;
        end
        if (item_rec_last) begin
          rec_active_q <= 1'b0;
        end
      end

      if (take_record) begin
        rec_active_q <= 1'b1;
        remain_q     <= {seg.right_words, seg.body_words, seg.left_words};
        empty_q      <= (seg.left_words == '0) && (seg.body_words == '0) && (seg.right_words == '0);
        ring_word_q  <= RING_W'(seg.start_word) & ring_mask;
        taken_q      <= last_record ? '0 : taken_q + 8'd1;
      end else if (take_stand_in) begin
        rec_active_q <= 1'b1;
        remain_q     <= '0;
        empty_q      <= 1'b1;
        taken_q      <= '0;
      end
    end
  end

  // RING REQUEST
  assign second_word = (ring_word_q + RING_W'(1)) & ring_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      req_tag_q     <= '0;
      req_two_q     <= 1'b0;
      req_pending_q <= '0;
      req_bank_q    <= '0;
      req_addr_q    <= '0;
    end else if (req_free) begin
      req_valid_q   <= load;
      req_pending_q <= '0;
      if (load) begin
        req_tag_q.seg        <= item_seg;
        req_tag_q.seg_last   <= item_seg_last;
        req_tag_q.rec_last   <= item_rec_last;
        req_tag_q.empty      <= empty_q;
        req_tag_q.chan_major <= chan_major_q;
        req_tag_q.first_col  <= item_first_col;
        req_two_q            <= item_two;
        req_pending_q        <= {item_two, !empty_q};
        req_bank_q[0]        <= ring_base_bank + EVT_BANK_W'(ring_word_q & bank_mask);
        req_addr_q[0]        <= EVT_AW'(ring_word_q >> ring_banks_log2);
        req_bank_q[1]        <= ring_base_bank + EVT_BANK_W'(second_word & bank_mask);
        req_addr_q[1]        <= EVT_AW'(second_word >> ring_banks_log2);
      end
    end else begin
      req_pending_q <= req_pending_q & ~granted;
    end
  end

  for (genvar q = 0; q < 2; q++) begin : g_port
    assign ring_valid[q] = req_valid_q && req_pending_q[q];
    assign ring_bank[q]  = req_bank_q[q];
    assign ring_addr[q]  = req_addr_q[q];
  end

  // READ LATENCY
  // A port's word comes back two cycles after its grant. The earlier of the two is held until
  // the item's last grant returns.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight1_valid_q <= 1'b0;
      flight1_tag_q   <= '0;
      flight1_two_q   <= 1'b0;
      flight2_valid_q <= 1'b0;
      flight2_tag_q   <= '0;
      flight2_two_q   <= 1'b0;
      grant1_q        <= '0;
      grant2_q        <= '0;
    end else begin
      flight1_valid_q <= req_done;
      flight1_tag_q   <= req_tag_q;
      flight1_two_q   <= req_two_q;
      flight2_valid_q <= flight1_valid_q;
      flight2_tag_q   <= flight1_tag_q;
      flight2_two_q   <= flight1_two_q;
      grant1_q        <= granted;
      grant2_q        <= grant1_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      if (grant2_q[q]) begin
        hold_q[q] <= ring_rdata[q];
      end
    end
  end

  always_comb begin
    ret_in.tag  = flight2_tag_q;
    ret_in.data = '0;
    if (!flight2_tag_q.empty) begin
      ret_in.data[0] = grant2_q[0] ? ring_rdata[0] : hold_q[0];
    end
    if (flight2_two_q) begin
      ret_in.data[1] = grant2_q[1] ? ring_rdata[1] : hold_q[1];
    end
  end

  // RING SPACE BACK TO FIRE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= '0;
      free_valid   <= 1'b0;
      free_words   <= '0;
    end else begin
      free_valid <= 1'b0;
      if (flight2_valid_q && !flight2_tag_q.empty) begin
        if (flight2_tag_q.rec_last) begin
          free_valid   <= 1'b1;
          free_words   <= free_count_q + (flight2_two_q ? 12'd2 : 12'd1);
          free_count_q <= '0;
        end else begin
          free_count_q <= free_count_q + (flight2_two_q ? 12'd2 : 12'd1);
        end
      end
    end
  end

  // BUFFERS
  cmb_fifo #(
      .WIDTH($bits(store_word_t)),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flight2_valid_q),
      .in_ready (ret_ready),
      .in_data  (ret_in),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data (word),
      .count    (ret_count)
  );

  cmb_fifo #(
      .WIDTH($bits(store_rec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_record || take_stand_in),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec),
      .count    (rec_count)
  );

  assign quiet = !req_valid_q && !flight1_valid_q && !flight2_valid_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_rd;  // room is reserved by the credit count, and the read latency is fixed
  assign unused_rd = ret_ready ^ (^ring_rvalid) ^ (|rec_count) ^ seg.first_of_unit ^ seg.last_of_unit;
  // verilator lint_on UNUSEDSIGNAL

endmodule
