// PW step gatherer: collects each PE's banks of a position and hands them to the merger PE by PE.
module cmb_fire_gather #(
    parameter  int NUM_PE     = cmb_pkg::NUM_PE,
    parameter  int NUM_BLOCKS = cmb_pkg::MULTS,
    localparam int CHAN_W     = cmb_pkg::EV_CHAN_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              enable,    // PW job
    input logic              start,
    input logic [       2:0] groups_e,
    input logic [       4:0] groups_g,
    input logic [       5:0] filters,   // per PE
    input logic [       3:0] banks,     // ceil(filters / 4)
    input logic [       7:0] pitch,     // positions per accumulator row
    input logic [       7:0] cols,      // positions per row that exist
    input logic [       7:0] rows,
    input logic [       1:0] band,
    input logic [CHAN_W-1:0] chan_base,

    // LANE RESULTS
    input  logic [NUM_PE-1:0]                          lane_valid,
    input  logic [NUM_PE-1:0][cmb_pkg::LANES-1:0][7:0] lane_values,
    output logic [NUM_PE-1:0]                          lane_ready,
    output logic                                       idle,

    // MERGER STEP
    output logic                                                  step_valid,
    output logic [       NUM_BLOCKS-1:0][cmb_pkg::LANES-1:0][7:0] step_values,
    output logic [           CHAN_W-1:0]                          step_chan,
    output logic [cmb_pkg::EV_COL_W-1:0]                          step_col,
    output logic [                  1:0]                          step_seg,
    output logic                                                  step_seg_end,
    output logic                                                  step_row_end,
    output logic                                                  step_last,
    input  logic                                                  step_pop
);

  import cmb_pkg::*;

  localparam int PE_W = $clog2(NUM_PE);
  localparam logic [1:0] SEG_LEFT = 2'd0;
  localparam logic [1:0] SEG_BODY = 2'd1;
  localparam logic [1:0] SEG_RIGHT = 2'd2;

  // ACTIVE PES
  logic [NUM_PE-1:0] active;
  logic [       6:0] used;

  assign used = 7'(groups_e) * 7'(groups_g);

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      active[p] = enable && (7'(p) < used);
    end
  end

  // GATHER REGISTERS
  logic [NUM_PE-1:0][MULTS-1:0][LANES-1:0][7:0] held_q;
  logic [NUM_PE-1:0][      3:0]                 held_count_q;
  logic [NUM_PE-1:0]                            full;
  logic [NUM_PE-1:0]                            take;
  logic [NUM_PE-1:0]                            consume;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      full[p]       = (held_count_q[p] == banks);
      take[p]       = active[p] && lane_valid[p] && !full[p];
      lane_ready[p] = !active[p] || !full[p];
    end
  end

  assign idle = (held_count_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      held_count_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (consume[p]) begin
          held_count_q[p] <= '0;
        end else if (take[p]) begin
          held_count_q[p] <= held_count_q[p] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) begin
      if (take[p]) begin
        held_q[p][held_count_q[p]] <= lane_values[p];
      end
    end
  end

  // POSITION ORDER
  // PEs are visited in index order, which is group by group and, within a group, filter block by
  // filter block, so channels rise within each position.
  logic [  PE_W-1:0] pe_q;
  logic [       4:0] member_q;  // PE within its group
  logic [CHAN_W-1:0] chan_q;
  logic [       7:0] col_q;
  logic [       7:0] row_q;
  logic              running_q;
  logic              exists;
  logic              last_member;
  logic              move;

  assign exists      = (col_q < cols) && (row_q < rows);
  assign last_member = (member_q + 5'd1 == groups_g);
  assign step_valid  = running_q && full[pe_q] && exists;
  assign move        = running_q && full[pe_q] && (!exists || step_pop);

  always_comb begin
    consume = '0;
    if (move) begin
      consume[pe_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running_q <= 1'b0;
      pe_q      <= '0;
      member_q  <= '0;
      chan_q    <= '0;
      col_q     <= '0;
      row_q     <= '0;
    end else if (start) begin
      running_q <= enable;
      pe_q      <= '0;
      member_q  <= '0;
      chan_q    <= chan_base;
      col_q     <= '0;
      row_q     <= '0;
    end else if (!enable) begin
      // The sweep stays armed after a PW layer's last position. Drop it once the layer's
      // descriptor is gone, so a later layer's bank count cannot make a PE look full.
      running_q <= 1'b0;
    end else if (move) begin
      if (!last_member) begin
        member_q <= member_q + 5'd1;
        pe_q     <= pe_q + 1'b1;
        chan_q   <= chan_q + CHAN_W'(filters);
      end else begin
        member_q <= '0;
        chan_q   <= chan_base;
        pe_q     <= (7'(pe_q) + 7'd1 == used) ? '0 : pe_q + 1'b1;
        if (col_q + 8'd1 == pitch) begin
          col_q <= '0;
          row_q <= row_q + 8'd1;
        end else begin
          col_q <= col_q + 8'd1;
        end
      end
    end
  end

  // STEP
  logic [7:0] band_cols;
  logic [7:0] right_start;
  logic [7:0] next_col;

  assign band_cols   = 8'(band);
  assign right_start = (cols >= {band_cols[6:0], 1'b0}) ? (cols - band_cols) : band_cols;
  assign next_col    = col_q + 8'd1;

  always_comb begin
    step_values = '0;
    for (int m = 0; m < MULTS; m++) begin
      if (4'(m) < banks) begin
        step_values[m] = held_q[pe_q][m];
      end
    end
  end

  assign step_chan = chan_q;
  assign step_col = col_q[EV_COL_W-1:0];
  assign step_seg     = (col_q < band_cols) ? SEG_LEFT : ((col_q >= right_start) ? SEG_RIGHT : SEG_BODY);
  assign step_seg_end = last_member && ((next_col == cols) || (next_col == band_cols)
                                        || (next_col == right_start));
  assign step_row_end = last_member && (next_col == cols);
  assign step_last = step_row_end && (row_q + 8'd1 == rows);

endmodule
