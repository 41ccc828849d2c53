// Output ring of fire: space accounting, two write ports by word parity and storage tile records.
module cmb_fire_ring (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           start,
    input logic [cmb_pkg::EVT_BANK_W-1:0] ring_bank,
    input logic [                    2:0] ring_banks_log2,
    input logic [                   15:0] out_row,
    input logic [                   11:0] out_col,
    input logic [                   15:0] strip,
    input logic [                    7:0] slice,
    input logic                           chan_major,
    input logic [                    7:0] body_first,
    input logic [                    7:0] right_first,

    // WORD PAIRS
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [1:0]                          in_words,
    input  logic [1:0][cmb_pkg::EVT_WORD_W-1:0] in_data,
    input  logic [1:0]                          in_seg,
    input  logic                                in_seg_end,
    input  logic                                in_row_end,
    input  logic                                in_last,

    // CHANNEL-MAJOR WORDS
    // Each row's words go to fixed places, so the row's whole space is taken before its first word.
    input  logic                                                dir_mode,
    input  logic                                                dir_valid,
    output logic                                                dir_ready,
    input  logic [                1:0]                          dir_words,
    input  logic [                1:0][    cmb_pkg::EVT_AW+2:0] dir_offset,
    input  logic [                1:0][cmb_pkg::EVT_WORD_W-1:0] dir_data,
    input  logic                                                dir_row_end,
    input  logic                                                dir_last,
    input  logic [cmb_pkg::EVT_AW+2:0]                          dir_row_words,
    input  logic [                2:0][                   15:0] dir_seg_words,

           cmb_ebank_if.req ring_wr0,
           cmb_ebank_if.req ring_wr1,
           cmb_seg_if.fire  seg,
    output logic            stall,
    output logic            done
);

  import cmb_pkg::*;

  localparam int RING_W = EVT_AW + 3;  // word index, as in the record
  localparam int USED_W = RING_W + 1;
  localparam int PORT_DEPTH = 2;
  localparam int PORT_W = RING_W + EVT_WORD_W;
  localparam int REC_DEPTH = 4;
  localparam int SEQ_W = 12;  // written-word sequence, wider than the ring
  localparam int REC_W = $bits(cmb_seg_t) + 2 * SEQ_W;
  localparam logic [1:0] SEG_LEFT = 2'd0;
  localparam logic [1:0] SEG_BODY = 2'd1;
  localparam logic [1:0] SEG_RIGHT = 2'd2;

  // RING SIZE
  logic [USED_W-1:0] ring_size;
  logic [RING_W-1:0] ring_mask;
  logic [RING_W-1:0] bank_mask;

  assign ring_size = USED_W'(EVT_DEPTH) << ring_banks_log2;
  assign ring_mask = RING_W'(ring_size - 1'b1);
  assign bank_mask = RING_W'((USED_W'(1) << ring_banks_log2) - 1'b1);

  // SPACE
  logic [RING_W-1:0] cursor_q;  // next word to write
  logic [RING_W-1:0] cursor;
  logic [USED_W-1:0] used_q;  // written and not yet freed
  logic              space_ok;
  logic              port_space;
  logic              rec_space;
  logic              accept;
  logic [RING_W-1:0] cursor_next;

  logic              reserved_q;  // the open channel-major row has its space
  logic              reserve;
  logic              dir_accept;

  assign space_ok = (used_q + USED_W'(in_words)) <= ring_size;
  assign in_ready = !dir_mode && space_ok && port_space && rec_space;
  assign accept = in_valid && in_ready;
  assign reserve     = dir_mode && dir_valid && !reserved_q
                       && ((used_q + USED_W'(dir_row_words)) <= ring_size);
  assign dir_ready = dir_mode && reserved_q && port_space && rec_space;
  assign dir_accept = dir_valid && dir_ready;
  assign stall = (in_valid && !in_ready) || (dir_valid && !dir_ready);
  // The ring can be placed anew for each layer, so the index is reduced to the current size.
  assign cursor = cursor_q & ring_mask;
  assign cursor_next = (cursor + RING_W'(in_words)) & ring_mask;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cursor_q   <= '0;
      used_q     <= '0;
      reserved_q <= 1'b0;
    end else begin
      if (accept) begin
        cursor_q <= cursor_next;
      end else if (dir_accept && dir_row_end) begin
        cursor_q <= (cursor + dir_row_words) & ring_mask;
      end
      if (reserve) begin
        reserved_q <= 1'b1;
      end else if (dir_accept && dir_row_end) begin
        reserved_q <= 1'b0;
      end
      used_q <= used_q + (accept ? USED_W'(in_words) : '0) + (reserve ? USED_W'(dir_row_words) : '0)
                - (seg.free_valid ? USED_W'(seg.free_words) : '0);
    end
  end

  // PORT QUEUES
  // Even words go to the first port and odd words to the second. A pair always holds one of each.
  logic [       1:0]                           port_push;
  logic [       1:0][              PORT_W-1:0] port_in;
  logic [       1:0]                           port_in_ready;
  logic [       1:0]                           port_valid;
  logic [       1:0]                           port_ready;
  logic [       1:0][              PORT_W-1:0] port_out;
  // verilator lint_off UNUSEDSIGNAL
  logic [       1:0][$clog2(PORT_DEPTH+1)-1:0] port_count;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic [RING_W-1:0]                           second_word;

  assign second_word = (cursor + 1'b1) & ring_mask;
  assign port_space  = &port_in_ready;

  always_comb begin
    port_push = '0;
    port_in   = '0;
    if (dir_accept) begin
      for (int q = 0; q < 2; q++) begin
        if (q < int'(dir_words)) begin
          port_push[q] = 1'b1;
          port_in[q]   = {(cursor + dir_offset[q]) & ring_mask, dir_data[q]};
        end
      end
    end
    if (accept && (in_words != 2'd0)) begin
      port_push[cursor[0]] = 1'b1;
      port_in[cursor[0]]   = {cursor, in_data[0]};
    end
    if (accept && (in_words == 2'd2)) begin
      port_push[second_word[0]] = 1'b1;
      port_in[second_word[0]]   = {second_word, in_data[1]};
    end
  end

  for (genvar q = 0; q < 2; q++) begin : g_port
    cmb_fifo #(
        .WIDTH(PORT_W),
        .DEPTH(PORT_DEPTH)
    ) u_port (
        .clk      (clk),
        .rst_n    (rst_n && !flush),
        .in_valid (port_push[q]),
        .in_ready (port_in_ready[q]),
        .in_data  (port_in[q]),
        .out_valid(port_valid[q]),
        .out_ready(port_ready[q]),
        .out_data (port_out[q]),
        .count    (port_count[q])
    );
  end

  // RING WRITES
  logic [1:0][    RING_W-1:0] port_word;
  logic [1:0][EVT_WORD_W-1:0] port_data;

  // Queue words have no reset, so a port shows its head only while it holds one.
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      {port_word[q], port_data[q]} = port_valid[q] ? port_out[q] : '0;
    end
  end

  assign ring_wr0.valid = port_valid[0];
  assign ring_wr0.write = 1'b1;
  assign ring_wr0.bank  = ring_bank + EVT_BANK_W'(port_word[0] & bank_mask);
  assign ring_wr0.addr  = EVT_AW'(port_word[0] >> ring_banks_log2);
  assign ring_wr0.wdata = port_data[0];
  assign port_ready[0]  = ring_wr0.ready;

  assign ring_wr1.valid = port_valid[1];
  assign ring_wr1.write = 1'b1;
  assign ring_wr1.bank  = ring_bank + EVT_BANK_W'(port_word[1] & bank_mask);
  assign ring_wr1.addr  = EVT_AW'(port_word[1] >> ring_banks_log2);
  assign ring_wr1.wdata = port_data[1];
  assign port_ready[1]  = ring_wr1.ready;

  // WORD SEQUENCES
  logic [1:0][SEQ_W-1:0] pushed_q;
  logic [1:0][SEQ_W-1:0] written_q;
  logic [1:0][SEQ_W-1:0] pushed_next;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      pushed_next[q] = pushed_q[q] + SEQ_W'(port_push[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pushed_q  <= '0;
      written_q <= '0;
    end else begin
      pushed_q <= pushed_next;
      for (int q = 0; q < 2; q++) begin
        if (port_valid[q] && port_ready[q]) begin
          written_q[q] <= written_q[q] + 1'b1;
        end
      end
    end
  end

  // SEGMENT COUNTS
  logic     [      15:0] seg_words_q;
  logic     [      15:0] left_words_q;
  logic     [      15:0] body_words_q;
  logic     [RING_W-1:0] row_start_q;
  logic     [       7:0] row_index_q;
  logic     [      15:0] seg_total;
  cmb_seg_t              record;

  assign seg_total = seg_words_q + 16'(in_words);

  always_comb begin
    record.row           = out_row + 16'(row_index_q);
    record.strip         = strip;
    record.slice         = slice;
    record.col_base      = out_col;
    record.chan_major    = chan_major;
    record.body_first    = body_first;
    record.right_first   = right_first;
    record.start_word    = row_start_q & ring_mask;
    record.first_of_unit = (row_index_q == '0);
    record.last_of_unit  = in_last;
    record.left_words    = (in_seg_end && (in_seg == SEG_LEFT)) ? seg_total : left_words_q;
    record.body_words    = (in_seg_end && (in_seg == SEG_BODY)) ? seg_total : body_words_q;
    record.right_words   = (in_seg_end && (in_seg == SEG_RIGHT)) ? seg_total : '0;
    if (dir_mode) begin
      record.start_word   = cursor;
      record.last_of_unit = dir_last;
      record.left_words   = dir_seg_words[0];
      record.body_words   = dir_seg_words[1];
      record.right_words  = dir_seg_words[2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seg_words_q  <= '0;
      left_words_q <= '0;
      body_words_q <= '0;
      row_start_q  <= '0;
      row_index_q  <= '0;
    end else begin
      if (start) begin
        row_index_q <= '0;
      end
      if (dir_accept && dir_row_end) begin
        row_start_q <= (cursor + dir_row_words) & ring_mask;
        row_index_q <= row_index_q + 1'b1;
      end
      if (accept) begin
        seg_words_q <= in_seg_end ? '0 : seg_total;
        if (in_row_end) begin
          left_words_q <= '0;
          body_words_q <= '0;
          row_start_q  <= cursor_next;
          row_index_q  <= row_index_q + 1'b1;
        end else if (in_seg_end && (in_seg == SEG_LEFT)) begin
          left_words_q <= seg_total;
        end else if (in_seg_end && (in_seg == SEG_BODY)) begin
          body_words_q <= seg_total;
        end
      end
    end
  end

  // RECORDS
  // A record leaves only when both ports have written every word up to the end of its row.
  logic                                          rec_push;
  logic                                          rec_valid;
  logic                                          rec_pop;
  logic     [              REC_W-1:0]            rec_out;
  cmb_seg_t                                      rec_head;
  logic     [                    1:0][SEQ_W-1:0] rec_need;
  logic     [                    1:0]            rec_written;
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(REC_DEPTH+1)-1:0]            rec_count;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  assign rec_push = (accept && in_row_end) || (dir_accept && dir_row_end);
  assign {rec_head, rec_need} = rec_out;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      logic [SEQ_W-1:0] ahead;
      ahead = written_q[q] - rec_need[q];
      rec_written[q] = !ahead[SEQ_W-1];
    end
  end

  cmb_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (rec_push),
      .in_ready (rec_space),
      .in_data  ({record, pushed_next}),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec_out),
      .count    (rec_count)
  );

  // Likewise the record is shown only while the queue holds one.
  assign seg.valid = rec_valid && (&rec_written);
  assign seg.rec   = rec_valid ? rec_head : '0;
  assign rec_pop   = seg.valid && seg.ready;
  assign done      = rec_pop && rec_head.last_of_unit;

endmodule
