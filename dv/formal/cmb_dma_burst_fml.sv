// Formal wrapper of the read burst former: bursts that tile the run, none across a 4 KiB page.
module cmb_dma_burst_fml
  import cmb_pkg::*;
#(
    parameter  int RUN_W  = 6,
    localparam int BEAT_W = AXI_AW - 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              stop,
    input logic              run_valid,
    input logic [BEAT_W-1:0] run_beat,
    input logic [ RUN_W-1:0] run_beats,
    input logic              ar_ready
);

  logic              run_ready;
  logic              ar_valid;
  logic [AXI_AW-1:0] ar_addr;
  logic [       7:0] ar_len;

  cmb_dma_burst #(
      .RUN_W(RUN_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .stop     (stop),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_beat (run_beat),
      .run_beats(run_beats),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // A run holds at least one beat and ends inside the 40-bit address space.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (run_valid) begin
      assume (run_beats != '0);
      assume ((BEAT_W + 1)'(run_beat) + (BEAT_W + 1)'(run_beats) <= (BEAT_W + 1)'(1) << BEAT_W);
    end
  end

  // BEATS STILL TO REQUEST
  logic [BEAT_W-1:0] next_beat_q;
  logic [ RUN_W-1:0] left_q;
  logic [       8:0] beats;

  assign beats = 9'(ar_len) + 9'd1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      left_q <= '0;
    end else if (run_valid && run_ready) begin
      next_beat_q <= run_beat;
      left_q      <= run_beats;
    end else if (ar_valid && ar_ready) begin
      next_beat_q <= next_beat_q + BEAT_W'(beats);
      left_q      <= left_q - RUN_W'(beats);
    end
  end

  // HELD REQUEST
  logic offered_q;  // offered and not taken in the last cycle

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= ar_valid && !ar_ready;
    end
  end

  // BURSTS
  // A burst offered before a stop stays offered through it, and no other burst is offered then.
  always_comb begin
    if (rst_n && !clear && started_q) begin
      assert (run_ready == ((left_q == '0) && !stop));
      assert (ar_valid == ((left_q != '0) && (!stop || offered_q)));
      if (offered_q) assert (ar_valid);
      if (ar_valid) begin
        assert (ar_addr == {next_beat_q, 4'h0});
        assert (ar_len < 8'(MAX_BURST));
        assert (RUN_W'(beats) <= left_q);
        assert ((9'(ar_addr[11:4]) + beats) <= 9'd256);
      end
    end
  end

endmodule
