// KxK target pipeline of the dispatcher: output positions, accumulator words and the broadcast to every PE.
module cmb_dispatch_conv
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic      clk,
  input logic      rst_n,
  input logic      flush,
  // verilator lint_off UNUSEDSIGNAL
  // Each target pipeline reads its own fields of the job.
  input disp_job_t job_info,
  // verilator lint_on UNUSEDSIGNAL

  // EVENTS
  input  logic        ev_valid,
  output logic        ev_ready,
  input  disp_event_t ev,

  // ISSUE
  input  logic                [       1:0] busy,
  output logic                             issue_valid,   // every PE at once
  input  logic                [NUM_PE-1:0] issue_ready,
  output cmb_pkg::cmb_issue_t              issue_item,
  output logic                             event_issued,
  output logic                             token_issued,
  output logic                [       1:0] issue_halves,  // halves the held event reaches
  output logic                [MACS_W-1:0] issue_macs,
  output logic                             hazard_wait,
  output logic                             weight_wait,
  output logic                             empty          // nothing between the sweeps and the issue stage
);

  import cmb_pkg::*;

  localparam int SUB_W = NEAR_W + 1;

  typedef struct packed {
    logic                     token;
    logic                     live;          // a real event, not a token or null filler
    logic signed [7:0]        value;
    logic [WGT_AW-1:0]        waddr;
    logic                     nibble;
    logic                     row_near;
    logic signed [NEAR_W-1:0] row_dist;
    logic                     col_near;
    logic signed [NEAR_W-1:0] col_dist;
    logic [2:0]               row_kmask;
    logic [2:0]               col_kmask;
    logic [ACC_AW-1:0]        group_offset;
    logic [FILTER_W-1:0]      filters;
  } range_t;

  typedef struct packed {
    logic                    token;
    logic signed [7:0]       value;
    logic [WGT_AW-1:0]       waddr;
    logic                    nibble;
    logic [2:0]              row_ok;
    logic [2:0]              row_half;
    logic [2:0][LOCAL_W-1:0] row_local;
    logic [2:0]              col_ok;
    logic [2:0][LOCAL_W-1:0] col_local;
    logic [ACC_AW-1:0]       group_offset;
    logic [FILTER_W-1:0]     filters;
  } target_t;

  logic                     s1_valid_q;
  disp_event_t              s1_q;
  logic                     s2_valid_q;
  range_t                   s2_q;
  logic                     s3_valid_q;
  target_t                  s3_q;
  logic                     s4_valid_q;
  cmb_issue_t               s4_q;
  logic        [       1:0] s4_halves_q;
  logic        [MACS_W-1:0] s4_macs_q;

  logic                     s1_ready;
  logic                     s2_ready;
  logic                     s3_ready;
  logic                     s4_ready;
  logic                     s2_keep;
  logic                     fire;

  // FLOW
  // Valid bits and the issue stage are reset. A stage reads the data of the stage before only
  // while that one is valid. The issue stage drives the PE ports also while it is not valid.
  assign s4_ready = !s4_valid_q || fire;
  assign s3_ready = !s3_valid_q || s4_ready;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign ev_ready = s1_ready;
  assign empty    = !s1_valid_q && !s2_valid_q && !s3_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_ready) s1_valid_q <= ev_valid;
      if (s2_ready) s2_valid_q <= s1_valid_q;
      if (s3_ready) s3_valid_q <= s2_valid_q && s2_keep;
      if (s4_ready) s4_valid_q <= s3_valid_q;
    end
  end

  // STAGE 1: DISTANCE TO THE TILE ORIGIN
  logic [COORD_W-1:0] row_sum;
  logic [COORD_W-1:0] col_sum;
  logic               in_block;

  // True when the bits above the near range are a sign extension.
  function automatic logic fits_near(logic [COORD_W-NEAR_W:0] high);
    return (high == '0) || (high == '1);
  endfunction

  always_ff @(posedge clk) begin
    if (ev_valid && s1_ready) begin
      s1_q <= ev;
    end
  end

  assign row_sum = s1_q.row_base + COORD_W'(s1_q.evt.row);
  assign col_sum = s1_q.col_base + COORD_W'(s1_q.evt.col);

  // With streamed weights only the channels of the resident block are issued.
  assign in_block = !job_info.blocked || ((s1_q.evt.chan >= job_info.block_first)
                                          && ({1'b0, s1_q.evt.chan} < job_info.block_end));

  always_ff @(posedge clk) begin
    if (s1_valid_q && s2_ready) begin
      s2_q.token        <= s1_q.token;
      s2_q.live         <= !s1_q.token && (s1_q.evt.value != '0) && in_block;
      s2_q.value        <= s1_q.evt.value;
      s2_q.waddr        <= s1_q.waddr_base + (job_info.int4 ? s1_q.evt.chan[WGT_AW:1] : s1_q.evt.chan[WGT_AW-1:0]);
      s2_q.nibble       <= job_info.int4 && s1_q.evt.chan[0];
      s2_q.row_near     <= fits_near(row_sum[COORD_W-1:NEAR_W-1]);
      s2_q.row_dist     <= row_sum[NEAR_W-1:0];
      s2_q.col_near     <= fits_near(col_sum[COORD_W-1:NEAR_W-1]);
      s2_q.col_dist     <= col_sum[NEAR_W-1:0];
      s2_q.row_kmask    <= s1_q.row_kmask;
      s2_q.col_kmask    <= s1_q.col_kmask;
      s2_q.group_offset <= s1_q.group_offset;
      s2_q.filters      <= s1_q.filters;
    end
  end

  // STAGE 2: OUTPUT ROWS AND COLUMNS
  // Offset k is the kernel row my (or column mx) within the pass. Under stride 2 only even
  // distances reach an output.
  logic [2:0]              row_ok;
  logic [2:0]              row_spill;
  logic [2:0][LOCAL_W-1:0] row_local;
  logic [2:0]              col_ok;
  logic [2:0][LOCAL_W-1:0] col_local;

  for (genvar k = 0; k < 3; k++) begin : g_offset

    logic signed [SUB_W-1:0] row_diff;
    logic signed [SUB_W-1:0] row_pos;
    logic signed [SUB_W-1:0] col_diff;
    logic signed [SUB_W-1:0] col_pos;

    assign row_diff = SUB_W'($signed(s2_q.row_dist)) - SUB_W'(k);
    assign col_diff = SUB_W'($signed(s2_q.col_dist)) - SUB_W'(k);
    assign row_pos = job_info.stride2 ? (row_diff >>> 1) : row_diff;
    assign col_pos = job_info.stride2 ? (col_diff >>> 1) : col_diff;

    assign row_ok[k] = s2_q.live && s2_q.row_near && s2_q.row_kmask[k]
        && !(job_info.stride2 && row_diff[0]) && !row_pos[SUB_W-1]
        && (row_pos[NEAR_W-1:0] < NEAR_W'(job_info.row_limit));
    assign col_ok[k] = s2_q.live && s2_q.col_near && s2_q.col_kmask[k]
        && !(job_info.stride2 && col_diff[0]) && !col_pos[SUB_W-1]
        && (col_pos[NEAR_W-1:0] < NEAR_W'(job_info.col_limit));

    // Rows past the tile carry into the next tile, which starts tile_h rows further down.
    assign row_spill[k] = (row_pos[NEAR_W-1:0] >= NEAR_W'(job_info.rows));
    assign row_local[k] = row_spill[k] ? row_pos[LOCAL_W-1:0] - job_info.tile_h : row_pos[LOCAL_W-1:0];
    assign col_local[k] = col_pos[LOCAL_W-1:0];

  end

  assign s2_keep = s2_q.token || ((|row_ok) && (|col_ok));

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_keep && s3_ready) begin
      s3_q.token        <= s2_q.token;
      s3_q.value        <= s2_q.value;
      s3_q.waddr        <= s2_q.waddr;
      s3_q.nibble       <= s2_q.nibble;
      s3_q.row_ok       <= row_ok;
      s3_q.row_half     <= row_spill ^ {3{job_info.half}};
      s3_q.row_local    <= row_local;
      s3_q.col_ok       <= col_ok;
      s3_q.col_local    <= col_local;
      s3_q.group_offset <= s2_q.group_offset;
      s3_q.filters      <= s2_q.filters;
    end
  end

  // STAGE 3: ACCUMULATOR BANKS AND WORDS
  logic       [      2:0][       1:0] row_mod;
  logic       [      2:0][ACC_AW-1:0] row_word;
  logic       [      2:0][       1:0] col_mod;
  logic       [      2:0][ACC_AW-1:0] col_word;
  cmb_tgt_t   [MULTS-1:0]             targets;
  logic       [      1:0]             halves;
  logic       [      1:0]             row_count;
  logic       [      1:0]             col_count;
  logic       [      3:0]             products;
  cmb_issue_t                         item;

  for (genvar k = 0; k < 3; k++) begin : g_table
    // The row word is a product of two address-wide values, cut to the address width.
    assign row_mod[k]  = MOD3[s3_q.row_local[k]];
    assign row_word[k] = ACC_AW'(DIV3[s3_q.row_local[k]] * job_info.tile_w3);
    assign col_mod[k]  = MOD3[s3_q.col_local[k]];
    assign col_word[k] = DIV3[s3_q.col_local[k]] + s3_q.group_offset;
  end

  for (genvar m = 0; m < MULTS; m++) begin : g_target
    localparam int MY = m / 3;
    localparam int MX = m % 3;
    assign targets[m].valid = s3_q.row_ok[MY] && s3_q.col_ok[MX];
    assign targets[m].half  = s3_q.row_half[MY];
    assign targets[m].bank  = 4'({row_mod[MY], 1'b0}) + 4'(row_mod[MY]) + 4'(col_mod[MX]);
    assign targets[m].addr  = row_word[MY] + col_word[MX];
  end

  assign halves[0] = (|s3_q.col_ok) && (|(s3_q.row_ok & ~s3_q.row_half));
  assign halves[1] = (|s3_q.col_ok) && (|(s3_q.row_ok & s3_q.row_half));
  assign row_count = 2'(s3_q.row_ok[0]) + 2'(s3_q.row_ok[1]) + 2'(s3_q.row_ok[2]);
  assign col_count = 2'(s3_q.col_ok[0]) + 2'(s3_q.col_ok[1]) + 2'(s3_q.col_ok[2]);
  assign products  = 4'(row_count * col_count);

  always_comb begin
    item            = '0;
    item.token      = s3_q.token;
    item.token_half = job_info.half;
    item.sub        = job_info.weight_sub;
    if (!s3_q.token) begin
      item.waddr      = s3_q.waddr;
      item.nibble     = s3_q.nibble;
      item.op.lane_en = '1;
      item.op.value   = s3_q.value;
      item.op.tgt     = targets;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_q        <= '0;
      s4_halves_q <= '0;
      s4_macs_q   <= '0;
    end else if (s3_valid_q && s4_ready) begin
      s4_q        <= item;
      s4_halves_q <= halves;
      s4_macs_q   <= MACS_W'(products * s3_q.filters);
    end
  end

  // STAGE 4: ISSUE
  // An event waits here while a half it reaches is busy, and a token while its own half is.
  logic all_ready;
  logic blocked;

  assign all_ready    = &issue_ready;
  // A later block of a unit goes into the half that the unit already holds.
  assign blocked      = !job_info.unit_open
                        && (s4_q.token ? busy[job_info.half] : |(s4_halves_q & busy));
  assign fire         = s4_valid_q && all_ready && !blocked;

  assign issue_valid  = fire;
  assign issue_item   = s4_q;
  assign event_issued = fire && !s4_q.token;
  assign token_issued = fire && s4_q.token;
  assign issue_halves = s4_halves_q;
  assign issue_macs   = s4_macs_q;
  assign hazard_wait  = s4_valid_q && !s4_q.token && blocked;
  assign weight_wait  = s4_valid_q && !blocked && !all_ready;

endmodule
