// Storage strips and blocks that one consumer strip loads, from its first strip and its bands.
module cmb_dma_ptr_span
  import cmb_dma_ptr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic [3:0] step,   // one enable per stage

    input logic [STRIP_W-1:0] strip_first,
    input logic [        3:0] strip_join,
    input logic [       15:0] strips,
    input logic [        7:0] slices,
    input logic               left_band,
    input logic               right_band,

    output logic                use_left,
    output logic                use_right,
    output logic [ STRIP_W-1:0] strip_lo,
    output logic [NSTRIP_W-1:0] nstrip,
    output logic [   BLK_W-1:0] nblock
);

  logic [ STRIP_W-1:0] first_q;
  logic                use_left_q;
  logic                use_right_q;
  logic [ STRIP_W-1:0] strip_lo_q;
  logic [ STRIP_W-1:0] strip_end_q;
  logic [NSTRIP_W-1:0] nstrip_q;
  logic [   BLK_W-1:0] nblock_q;

  // A stage takes new inputs only when its step is set. The job steps through the stages one
  // state at a time, and the next strip steps every cycle, so that its result settles while the
  // job's plan is made.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      first_q     <= '0;
      use_left_q  <= 1'b0;
      use_right_q <= 1'b0;
      strip_lo_q  <= '0;
      strip_end_q <= '0;
      nstrip_q    <= '0;
      nblock_q    <= '0;
    end else begin
      // BANDS
      if (step[0]) begin
        first_q     <= strip_first;
        use_left_q  <= left_band && (strip_first != '0) && (strip_first <= STRIP_W'(strips));
        use_right_q <= right_band && (strip_first + STRIP_W'(strip_join) < STRIP_W'(strips));
      end

      // FIRST AND END STRIP
      if (step[1]) begin
        strip_lo_q <= first_q - STRIP_W'(use_left_q);
        if (use_right_q) begin
          strip_end_q <= first_q + STRIP_W'(strip_join) + 1'b1;
        end else if (first_q + STRIP_W'(strip_join) < STRIP_W'(strips)) begin
          strip_end_q <= first_q + STRIP_W'(strip_join);
        end else begin
          strip_end_q <= STRIP_W'(strips);
        end
      end

      // STRIPS AND BLOCKS
      if (step[2]) begin
        nstrip_q <= (strip_end_q > strip_lo_q) ? NSTRIP_W'(strip_end_q - strip_lo_q) : '0;
      end
      if (step[3]) begin
        nblock_q <= BLK_W'(nstrip_q) * BLK_W'(slices);
      end
    end
  end

  assign use_left  = use_left_q;
  assign use_right = use_right_q;
  assign strip_lo  = strip_lo_q;
  assign nstrip    = nstrip_q;
  assign nblock    = nblock_q;

endmodule
