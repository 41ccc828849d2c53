// Row-major sweep of a fire job over positions and filter groups, with bank and word counters.
module cmb_fire_sweep #(
    localparam int GROUP_W = $clog2(cmb_pkg::MAX_GROUPS + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         start,
    input  logic [                  7:0] rows,
    input  logic [                  7:0] cols,
    input  logic [          GROUP_W-1:0] groups,
    input  logic [                  1:0] band,
    input  logic [  cmb_pkg::ACC_AW-1:0] tile_w3,
    input  logic [  cmb_pkg::ACC_AW-1:0] group_words,
    input  logic                         advance,       // the current step is issued
    output logic                         step_valid,
    output logic [                  3:0] step_bank,
    output logic [  cmb_pkg::ACC_AW-1:0] step_addr,
    output logic [          GROUP_W-1:0] step_group,
    output logic [cmb_pkg::EV_COL_W-1:0] step_col,
    output logic [                  1:0] step_seg,
    output logic                         step_seg_end,
    output logic                         step_row_end,
    output logic                         step_last
);

  import cmb_pkg::*;

  localparam logic [1:0] SEG_LEFT = 2'd0;
  localparam logic [1:0] SEG_BODY = 2'd1;
  localparam logic [1:0] SEG_RIGHT = 2'd2;

  logic               running_q;
  logic [        7:0] row_q;
  logic [        7:0] col_q;
  logic [GROUP_W-1:0] group_q;
  logic [        1:0] row_mod3_q;
  logic [        1:0] col_mod3_q;
  logic [        3:0] row_bank_q;  // 3 (r mod 3)
  logic [ ACC_AW-1:0] row_word_q;  // (r div 3) tile_w3
  logic [ ACC_AW-1:0] col_word_q;  // c div 3
  logic [ ACC_AW-1:0] group_word_q;  // g group_words
  logic [        7:0] right_start_q;

  logic               last_group;
  logic               last_col;
  logic               last_row;
  logic [        7:0] next_col;

  // BAND LIMITS
  logic [        7:0] band_cols;
  logic [        7:0] right_start;

  assign band_cols = 8'(band);
  assign right_start = (cols >= {band_cols[6:0], 1'b0}) ? (cols - band_cols) : band_cols;

  // STEP
  assign next_col = col_q + 8'd1;
  assign last_group = (group_q + 1'b1) == groups;
  assign last_col = next_col == cols;
  assign last_row = (row_q + 8'd1) == rows;

  assign step_valid = running_q;
  assign step_bank = row_bank_q + 4'(col_mod3_q);
  assign step_addr = row_word_q + col_word_q + group_word_q;
  assign step_group = group_q;
  assign step_col = col_q[EV_COL_W-1:0];
  assign step_seg     = (col_q < band_cols) ? SEG_LEFT : ((col_q >= right_start_q) ? SEG_RIGHT : SEG_BODY);
  assign step_seg_end = last_group && (last_col || (next_col == band_cols) || (next_col == right_start_q));
  assign step_row_end = last_group && last_col;
  assign step_last = step_row_end && last_row;

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running_q     <= 1'b0;
      row_q         <= '0;
      col_q         <= '0;
      group_q       <= '0;
      row_mod3_q    <= '0;
      col_mod3_q    <= '0;
      row_bank_q    <= '0;
      row_word_q    <= '0;
      col_word_q    <= '0;
      group_word_q  <= '0;
      right_start_q <= '0;
    end else if (start) begin
      running_q     <= 1'b1;
      row_q         <= '0;
      col_q         <= '0;
      group_q       <= '0;
      row_mod3_q    <= '0;
      col_mod3_q    <= '0;
      row_bank_q    <= '0;
      row_word_q    <= '0;
      col_word_q    <= '0;
      group_word_q  <= '0;
      right_start_q <= right_start;
    end else if (running_q && advance) begin
      if (!last_group) begin
        group_q      <= group_q + 1'b1;
        group_word_q <= group_word_q + group_words;
      end else begin
        group_q      <= '0;
        group_word_q <= '0;
        if (!last_col) begin
          col_q <= next_col;
          if (col_mod3_q == 2'd2) begin
            col_mod3_q <= '0;
            col_word_q <= col_word_q + 1'b1;
          end else begin
            col_mod3_q <= col_mod3_q + 1'b1;
          end
        end else begin
          col_q      <= '0;
          col_mod3_q <= '0;
          col_word_q <= '0;
          if (!last_row) begin
            row_q <= row_q + 8'd1;
            if (row_mod3_q == 2'd2) begin
              row_mod3_q <= '0;
              row_bank_q <= '0;
              row_word_q <= row_word_q + tile_w3;
            end else begin
              row_mod3_q <= row_mod3_q + 1'b1;
              row_bank_q <= row_bank_q + 4'd3;
            end
          end else begin
            running_q <= 1'b0;
          end
        end
      end
    end
  end

endmodule
