// Entry buffer of the tile pointer reader: turns table entries into segments in two RAM halves.
module cmb_dma_ptr_buffer
  import cmb_pkg::*;
  import cmb_dma_ptr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // RUNS
    input  logic    record_valid,
    output logic    record_ready,
    input  record_t record,

    // READS
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [AXI_DW-1:0] beat_data,

    // HALVES
    output logic     [1:0] landed,     // the last entry of a chunk was written into the half
    input  logic     [        5:0] read_addr,
    output segment_t       read_seg
);

  logic                   rec_valid;
  record_t                rec;
  logic     [        5:0] rec_offset_q;
  logic                   rec_pop;
  logic                   take;
  logic                   take_q;
  logic     [        5:0] take_addr_q;
  logic                   take_fill_q;
  logic                   take_half_q;
  role_e                  take_role_q;
  logic     [       15:0] take_left_q;
  logic     [       31:0] take_body_q;
  logic     [       15:0] take_right_q;
  // verilator lint_off UNUSEDSIGNAL
  logic     [START_W-1:0] take_start_q;  // address bits 63:40 are zero in the format
  logic     [WORDS_W-1:0] write_offset_q;
  logic     [WORDS_W-1:0] write_words_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                   write_q;
  logic     [        5:0] write_addr_q;
  logic                   write_fill_q;
  logic                   write_half_q;
  logic     [START_W-1:0] write_start_q;
  segment_t               write_seg;
  logic     [WORDS_W-1:0] entry_offset;
  logic     [WORDS_W-1:0] entry_words;

  // RECEIVER
  // Every run has buffer space before it is issued, so entries are always taken.
  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (record_valid),
      .in_ready (record_ready),
      .in_data  (record),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec),
      .count    ()                  // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  assign beat_ready = 1'b1;
  assign rec_pop    = rec_valid && ((beat_valid && (rec_offset_q == rec.count - 1'b1)) || stop);
  assign take       = beat_valid && rec_valid && !stop;

  // The beat's fields are taken into registers as they arrive, and the segment is formed from
  // them in the next cycle, to keep the read port's skid buffer off the length adders.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rec_offset_q <= '0;
      take_q       <= 1'b0;
      take_addr_q  <= '0;
      take_fill_q  <= 1'b0;
      take_half_q  <= 1'b0;
      take_role_q  <= ROLE_WHOLE;
      take_start_q <= '0;
      take_left_q  <= '0;
      take_body_q  <= '0;
      take_right_q <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        rec_offset_q <= rec_pop ? '0 : rec_offset_q + 1'b1;
        take_addr_q  <= half_base(rec.half) + 6'(rec.base + rec_offset_q[4:0]);
        take_fill_q  <= rec_pop && rec.chunk_last;
        take_half_q  <= rec.half;
        take_role_q  <= rec.role;
        take_start_q <= beat_data[AXI_AW-1:2];
        take_left_q  <= beat_data[79:64];
        take_body_q  <= beat_data[111:80];
        take_right_q <= beat_data[127:112];
      end
    end
  end

  // ENTRY TO SEGMENT
  always_comb begin
    case (take_role_q)
      ROLE_RIGHT_BAND: begin
        entry_offset = WORDS_W'(take_left_q) + WORDS_W'(take_body_q);
        entry_words  = WORDS_W'(take_right_q);
      end
      ROLE_LEFT_BAND: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(take_left_q);
      end
      default: begin
        entry_offset = '0;
        entry_words  = WORDS_W'(take_left_q) + WORDS_W'(take_body_q) + WORDS_W'(take_right_q);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_q        <= 1'b0;
      write_addr_q   <= '0;
      write_start_q  <= '0;
      write_offset_q <= '0;
      write_words_q  <= '0;
      write_fill_q   <= 1'b0;
      write_half_q   <= 1'b0;
    end else begin
      write_q <= take_q && !stop;
      if (take_q) begin
        write_addr_q   <= take_addr_q;
        write_start_q  <= take_start_q;
        write_offset_q <= entry_offset;
        write_words_q  <= entry_words;
        write_fill_q   <= take_fill_q;
        write_half_q   <= take_half_q;
      end
    end
  end

  assign write_seg.start = write_start_q + START_W'(write_offset_q);
  assign write_seg.words = write_words_q;

  // ENTRY RAMS
  // One RAM per buffer half, so that each stays below the size that goes to a macro
  segment_t half_seg[2];

  for (genvar h = 0; h < 2; h++) begin : g_half
    cmb_ram_1r1w #(
        .WIDTH          ($bits(segment_t)),
        .DEPTH          (HALF),
        .REGISTERED_READ(1'b0)
    ) u_entries (
        .clk  (clk),
        .we   (write_q && (write_addr_q[5] == 1'(h))),
        .waddr(write_addr_q[4:0]),
        .wdata(write_seg),
        .re   (1'b1),
        .raddr(read_addr[4:0]),
        .rdata(half_seg[h])
    );
  end

  assign read_seg = half_seg[read_addr[5]];

  for (genvar h = 0; h < 2; h++) begin : g_landed
    assign landed[h] = write_q && write_fill_q && (write_half_q == 1'(h));
  end

endmodule
