// Assertions of a scatter bank: pointers inside their regions, a current join stage, held writes.
module cmb_dma_scatter_bank_chk
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic stop,

    // REGIONS
    input logic [     EVT_AW-1:0]             region_words,
    input logic [ DW_REGIONS-1:0]             region_used,
    input logic [ DW_REGIONS-1:0][EVT_AW-1:0] word,
    input logic [ DW_REGIONS-1:0][       2:0] have,
    input logic                               overflow,

    // JOIN
    input logic                   join_load,
    input logic                   leave,
    input logic [DW_REGION_W-1:0] join_region,
    input logic [     EVT_AW-1:0] join_word,
    input logic [          2:0]   join_have,

    // WRITES
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [     EVT_AW-1:0] wr_addr,
    input logic [ EVT_WORD_W-1:0] wr_data,
    input logic [DW_REGION_W-1:0] wr_region
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // JOIN STAGE VALID
  // The valid bit of the join stage lives in the scatter around the bank. It is rebuilt here from
  // the bank's load and leave, which set and clear it there.
  logic join_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      join_valid_q <= 1'b0;
    end else if (join_load) begin
      join_valid_q <= 1'b1;
    end else if (leave) begin
      join_valid_q <= 1'b0;
    end
  end

  // REGIONS
  // A region's pointer and carried events stay within its floor(128 / S) words, and a region at
  // or above the slice count stays empty.
  for (genvar r = 0; r < DW_REGIONS; r++) begin : g_region
    a_pointer_inside :
    assert property (!start |-> ({word[r], have[r]} <= {region_words, 3'b000}));

    a_unused_empty :
    assert property (!start && !region_used[r] |-> (word[r] == '0) && (have[r] == '0));
  end

  // The join stage holds its region's pointer and count as they stand, bypass included.
  a_join_current :
  assert property (join_valid_q && !overflow |-> (join_word == word[join_region])
                   && (join_have == have[join_region]));

  // A queued word stays until its bank takes it, even after an overflow.
  a_write_held :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable({wr_addr, wr_data, wr_region}));

endmodule

bind cmb_dma_scatter_bank cmb_dma_scatter_bank_chk u_cmb_dma_scatter_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .start       (start),
    .stop        (stop),
    .region_words(region_words),
    .region_used (region_used),
    .word        (word_q),
    .have        (have_q),
    .overflow    (overflow),
    .join_load   (join_load),
    .leave       (leave),
    .join_region (join_region_q),
    .join_word   (join_word_q),
    .join_have   (join_have_q),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_addr     (wr_addr),
    .wr_data     (wr_data),
    .wr_region   (wr_region)
);
