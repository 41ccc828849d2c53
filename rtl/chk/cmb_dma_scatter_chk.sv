// Assertions of the depthwise scatter: one region per pick, pointers inside their regions, held writes.
module cmb_dma_scatter_chk
  import cmb_pkg::*;
#(
    parameter int LANES_IN = 16,
    parameter int BANKS    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // PICK
    input logic [LANES_IN-1:0]                           lane_pick,
    input logic [LANES_IN-1:0][$clog2(BANKS)-1:0]        beat_bank,
    input logic [LANES_IN-1:0][DW_REGION_W-1:0]          beat_region,
    input logic [BANKS-1:0][DW_REGION_W-1:0]             picked_region,
    input logic                                          beat_valid,

    // REGIONS
    input logic [EVT_AW-1:0]                             region_words,
    input logic [DW_REGIONS-1:0]                         region_used,
    input logic [BANKS-1:0][DW_REGIONS-1:0][EVT_AW-1:0]  word,
    input logic [BANKS-1:0][DW_REGIONS-1:0][2:0]         have,
    input logic                                          overflow,
    input logic                                          take,

    // JOIN
    input logic                                          join_valid,
    input logic [BANKS-1:0][DW_REGION_W-1:0]             join_region,
    input logic [BANKS-1:0][EVT_AW-1:0]                  join_word,
    input logic [BANKS-1:0][2:0]                         join_have,

    // WRITES
    input logic [BANKS-1:0]                  wr_valid,
    input logic [BANKS-1:0]                  wr_ready,
    input logic [BANKS-1:0][     EVT_AW-1:0] wr_addr,
    input logic [BANKS-1:0][EVT_WORD_W-1:0]  wr_data,
    input logic [BANKS-1:0][DW_REGION_W-1:0] wr_region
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

  // REGIONS
  // A region's pointer and carried events stay within its floor(128 / S) words, and a region at
  // or above the slice count stays empty.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar r = 0; r < DW_REGIONS; r++) begin : g_region
      a_pointer_inside :
      assert property (!start |-> ({word[b][r], have[b][r]} <= {region_words, 3'b000}));

      a_unused_empty :
      assert property (!start && !region_used[r] |-> (word[b][r] == '0) && (have[b][r] == '0));
    end

    // The join stage holds its region's pointer and count as they stand, bypass included.
    a_join_current :
    assert property (join_valid && !overflow |-> (join_word[b] == word[b][join_region[b]])
                     && (join_have[b] == have[b][join_region[b]]));

    // A queued word stays until its bank takes it, even after an overflow.
    a_write_held :
    assert property (wr_valid[b] && !wr_ready[b]
                     |=> wr_valid[b] && $stable({wr_addr[b], wr_data[b], wr_region[b]}));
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
    .start        (start),
    .lane_pick    (lane_pick),
    .beat_bank    (beat_bank_q),
    .beat_region  (beat_region_q),
    .picked_region(picked_region),
    .beat_valid   (beat_valid_q),
    .region_words (region_words_q),
    .region_used  (region_used_q),
    .word         (word_q),
    .have         (have_q),
    .overflow     (overflow_q),
    .take         (take),
    .join_valid   (join_valid_q),
    .join_region  (join_region_q),
    .join_word    (join_word_q),
    .join_have    (join_have_q),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .wr_region    (wr_region)
);
