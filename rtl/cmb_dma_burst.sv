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
  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(MAX_BURST);

  logic              active_q;
  logic [BEAT_W-1:0] beat_q;
  logic [ RUN_W-1:0] left_q;
  logic [ LEN_W-1:0] left_cap;
  logic [ LEN_W-1:0] page_cap;
  logic [ LEN_W-1:0] beats;
  logic [       8:0] page_left;  // beats to the next 4 KB boundary
  logic              taken;

  // BURST LENGTH
  assign page_left = 9'd256 - {1'b0, beat_q[7:0]};
  assign left_cap  = (left_q > RUN_W'(MAX_BURST)) ? MAX_LEN : left_q[LEN_W-1:0];
  assign page_cap  = (page_left > 9'(MAX_BURST)) ? MAX_LEN : page_left[LEN_W-1:0];
  assign beats     = (left_cap < page_cap) ? left_cap : page_cap;

  assign ar_valid  = active_q && !stop;
  assign ar_addr   = {beat_q, 4'h0};
  assign ar_len    = 8'(beats - 1'b1);
  assign taken     = ar_valid && ar_ready;
  assign run_ready = !active_q && !stop;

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
      active_q <= (left_q != RUN_W'(beats));
      beat_q   <= beat_q + BEAT_W'(beats);
      left_q   <= left_q - RUN_W'(beats);
    end
  end

endmodule
