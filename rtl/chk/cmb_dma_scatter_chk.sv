// Assertions of the depthwise scatter: one region per pick, nothing placed after an overflow.
module cmb_dma_scatter_chk
  import cmb_pkg::*;
#(
    parameter int LANES_IN = 16,
    parameter int BANKS    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PICK
    input logic [LANES_IN-1:0]                           lane_pick,
    input logic [LANES_IN-1:0][$clog2(BANKS)-1:0]        beat_bank,
    input logic [LANES_IN-1:0][DW_REGION_W-1:0]          beat_region,
    input logic [BANKS-1:0][DW_REGION_W-1:0]             picked_region,
    input logic                                          beat_valid,

    // STAGING
    input logic                                          overflow,
    input logic                                          take
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // PICK
  // Every lane a bank picks in a cycle belongs to the one region the pick is written to.
  for (genvar j = 0; j < LANES_IN; j++) begin : g_lane
    a_pick_one_region :
    assert property (beat_valid && lane_pick[j] |-> (beat_region[j] == picked_region[beat_bank[j]]));
  end

  a_no_take_after_overflow :
  assert property (overflow |-> !take);

endmodule

bind cmb_dma_scatter cmb_dma_scatter_chk #(
    .LANES_IN(LANES_IN),
    .BANKS   (BANKS)
) u_cmb_dma_scatter_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .lane_pick    (lane_pick),
    .beat_bank    (beat_bank_q),
    .beat_region  (beat_region_q),
    .picked_region(picked_region),
    .beat_valid   (beat_valid_q),
    .overflow     (overflow_q),
    .take         (take)
);
