// Cuts a run of consecutive beats into AXI read bursts.
module cmb_dma_burst
  import cmb_pkg::*;
#(
    parameter  int RUN_W  = 32,         // beats per run
    localparam int BEAT_W = AXI_AW - 4  // beat address, byte address 39:4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // flush
    input logic stop,   // an error: issue nothing more

    // RUNS
    input  logic              run_valid,
    output logic              run_ready,
    input  logic [BEAT_W-1:0] run_beat,
    input  logic [ RUN_W-1:0] run_beats,  // at least 1

    // BURSTS
    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [AXI_AW-1:0] ar_addr,
    output logic [       7:0] ar_len
);

  localparam int LEN_W = $clog2(MAX_BURST + 1);
  localparam int BURST_LOG2 = $clog2(MAX_BURST);
  localparam int PAGE_LOG2 = 8;  // beats per 4 KB page
  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(MAX_BURST);

  logic                        active_q;
  logic [          BEAT_W-1:0] beat_q;
  logic [           RUN_W-1:0] left_q;
  logic [           LEN_W-1:0] left_cap;
  logic [           LEN_W-1:0] page_cap;
  logic [           LEN_W-1:0] beats;
  logic                        page_end;  // the last 16 beats of a page
  logic                        left_many;  // more beats left than one burst takes
  logic                        taken;
  logic                        ar_held_q;  // offered and refused in the last cycle

  // Sums split at the low bits: the high part only steps by one, so its step is made
  // from the register and chosen by the carry, off the burst length path.
  logic [         PAGE_LOG2:0] beat_low_sum;
  logic [BEAT_W-PAGE_LOG2-1:0] beat_high;
  logic [BEAT_W-PAGE_LOG2-1:0] beat_high_step;
  logic [             LEN_W:0] left_low_diff;
  logic [     RUN_W-LEN_W-1:0] left_high;
  logic [     RUN_W-LEN_W-1:0] left_high_step;

  // The run count must reach past one burst, as the split below takes its low bits apart.
  if (RUN_W <= LEN_W) begin : g_run_w_check
    $error("cmb_dma_burst: RUN_W must exceed %0d", LEN_W);
  end

  // BURST LENGTH
  // A page holds 256 beats, so only its last 16 beats can cut a burst short.
  assign page_end       = (beat_q[PAGE_LOG2-1:BURST_LOG2] == '1);
  assign page_cap       = page_end ? (MAX_LEN - LEN_W'(beat_q[BURST_LOG2-1:0])) : MAX_LEN;
  assign left_many      = (left_q[RUN_W-1:LEN_W] != '0) || (left_q[LEN_W-1:0] > MAX_LEN);
  assign left_cap       = left_many ? MAX_LEN : left_q[LEN_W-1:0];
  assign beats          = (left_cap < page_cap) ? left_cap : page_cap;

  assign ar_valid       = active_q && (!stop || ar_held_q);
  assign ar_addr        = {beat_q, 4'h0};
  assign ar_len         = 8'(beats - 1'b1);
  assign taken          = ar_valid && ar_ready;
  assign run_ready      = !active_q && !stop;

  // NEXT BURST
  assign beat_low_sum   = {1'b0, beat_q[PAGE_LOG2-1:0]} + (PAGE_LOG2 + 1)'(beats);
  assign beat_high      = beat_q[BEAT_W-1:PAGE_LOG2];
  assign beat_high_step = beat_high + 1'b1;
  assign left_low_diff  = {1'b0, left_q[LEN_W-1:0]} - {1'b0, beats};
  assign left_high      = left_q[RUN_W-1:LEN_W];
  assign left_high_step = left_high - 1'b1;

  // HELD REQUEST
  // A burst offered before a stop stays offered until the flush. The read port takes nothing
  // while stop is high, and a burst not yet offered is not offered then.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ar_held_q <= 1'b0;
    end else begin
      ar_held_q <= ar_valid && !ar_ready;
    end
  end

  // RUN STATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active_q <= 1'b0;
      beat_q   <= '0;
      left_q   <= '0;
    end else if (run_valid && run_ready) begin
      active_q <= (run_beats != '0);
      beat_q   <= run_beat;
      left_q   <= run_beats;
    end else if (taken) begin
      active_q <= left_many || (left_q[LEN_W-1:0] != beats);
      beat_q <= {beat_low_sum[PAGE_LOG2] ? beat_high_step : beat_high, beat_low_sum[PAGE_LOG2-1:0]};
      left_q <= {left_low_diff[LEN_W] ? left_high_step : left_high, left_low_diff[LEN_W-1:0]};
    end
  end

endmodule
