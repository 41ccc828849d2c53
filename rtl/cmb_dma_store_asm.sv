// Beat assembler of the store engine: lines packed words up into 16-byte beats.
module cmb_dma_store_asm
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         chunk_valid,
    output logic         chunk_ready,
    input  store_chunk_t chunk,

    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [AXI_DW-1:0] beat_data,

    // every beat of the job has been handed on
    output logic                   bound_valid,
    input  logic                   bound_ready,
    output logic [JOB_BEATS_W-1:0] bound_beats
);

  localparam int BUF_WORDS = 24;
  localparam int BEAT_WORDS = AXI_DW / 32;
  localparam int FILL_W = $clog2(BUF_WORDS + 1);

  logic [  BUF_WORDS-1:0][31:0] buf_q;
  logic [     FILL_W-1:0]       fill_q;
  logic                         hold_q;  // job ended, waiting for its last beat
  logic [JOB_BEATS_W-1:0]       job_beats_q;

  logic                         drain;
  logic [     FILL_W-1:0]       fill_drained;
  logic [  BUF_WORDS-1:0][31:0] buf_drained;
  logic [  BUF_WORDS-1:0][31:0] buf_next;
  logic [     FILL_W-1:0]       fill_placed;
  logic [     FILL_W-1:0]       fill_next;
  logic                         accept;

  // DRAIN
  assign beat_valid   = (fill_q >= FILL_W'(BEAT_WORDS));
  assign beat_data    = buf_q[BEAT_WORDS-1:0];
  assign drain        = beat_valid && beat_ready;

  assign fill_drained = drain ? fill_q - FILL_W'(BEAT_WORDS) : fill_q;
  assign buf_drained  = drain ? (buf_q >> (32 * BEAT_WORDS)) : buf_q;

  // PLACE
  // The room test uses the fill before this cycle's drain, which keeps the drain off the accept path.
  assign accept       = chunk_valid && !hold_q && (fill_q <= FILL_W'(BUF_WORDS - CHUNK_WORDS));
  assign chunk_ready  = accept;

  always_comb begin
    buf_next = buf_drained;
    if (accept) begin
      for (int i = 0; i < BUF_WORDS; i++) begin
        for (int k = 0; k < CHUNK_WORDS; k++) begin
          if (int'(fill_drained) + k == i) begin
            buf_next[i] = buf_drained[i] | chunk.words[k];
          end
        end
      end
    end
  end

  // Words past the fill are zero, so rounding up a finished tile pads its last beat.
  assign fill_placed = fill_drained + FILL_W'(chunk.len);
  always_comb begin
    fill_next = fill_drained;
    if (accept) begin
      fill_next = chunk.tile_end ? ((fill_placed + FILL_W'(BEAT_WORDS - 1)) & ~FILL_W'(BEAT_WORDS - 1))
                                 : fill_placed;
    end
  end

  // JOB BOUNDARY
  assign bound_valid = hold_q && (fill_q == '0);
  assign bound_beats = job_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_q       <= '0;
      fill_q      <= '0;
      hold_q      <= 1'b0;
      job_beats_q <= '0;
    end else begin
      buf_q  <= buf_next;
      fill_q <= fill_next;
      if (accept && chunk.job_end) begin
        hold_q <= 1'b1;
      end
      if (bound_valid && bound_ready) begin
        hold_q      <= 1'b0;
        job_beats_q <= '0;
      end else if (drain) begin
        job_beats_q <= job_beats_q + JOB_BEATS_W'(1);
      end
    end
  end

endmodule
