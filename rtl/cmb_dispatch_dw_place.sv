// Stages 1 to 3 of a depthwise event stream: the event's output rows and columns and its weight word.
module cmb_dispatch_dw_place
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic      clk,
  input dw_layer_t layer,
  input dw_job_t   job,

  // EVENTS
  input  logic                           s1_load,
  input  logic                           token,    // the job's token in place of an event
  input  logic [cmb_pkg::EVT_WORD_W-1:0] word,     // the held word
  input  logic [                    2:0] slot,     // its next event
  input  logic                           s2_load,
  input  logic                           s3_load,  // taken only with s2_keep
  output logic                           s2_keep,  // a token, or an event that reaches an output
  output dw_place_t                      s3
);

  import cmb_pkg::*;

  localparam int SUB_W = NEAR_W + 2;
  localparam int LANE_LSB = $clog2(NUM_PE);  // channel bits of the lane, then of the group
  localparam int GROUP_LSB = LANE_LSB + 2;

  if (NUM_PE != (1 << LANE_LSB)) begin : g_pe_check
    $error("cmb_dispatch_dw_place needs a power-of-two NUM_PE");
  end

  // Per-job values travel with each event, because the next job can start behind them.
  typedef struct packed {
    logic               half;
    logic [7:0]         rows;
    logic [LIMIT_W-1:0] row_limit;
    logic [LIMIT_W-1:0] col_limit;
  } job_fields_t;

  typedef struct packed {
    logic                   token;
    cmb_event_t             evt;
    logic signed [NEAR_W:0] row_dist;
    logic signed [NEAR_W:0] col_dist;
    logic [EV_CHAN_W-1:0]   chan_first;
    logic [5:0]             slice_words;
    job_fields_t            info;
  } s1_t;

  typedef struct packed {
    logic                   token;
    logic signed [7:0]      value;
    logic [1:0]             lane;
    logic [3:0]             group;
    logic [6:0]             word_index;  // 9 s + g, INT4 s ceil(G9 / 2) + g div 2
    logic                   nibble;      // INT4: g mod 2
    logic signed [NEAR_W:0] row_dist;
    logic signed [NEAR_W:0] col_dist;
    job_fields_t            info;
  } s2_t;

  s1_t       s1_q;
  s2_t       s2_q;
  dw_place_t s3_q;
  logic      unused;

  // The buffer and the layer's target fields are read by the stream itself.
  assign unused = ^{job.buffer_b, layer.weight_sub, layer.tile_w3, layer.slices};

  // STAGE 1: DISTANCE TO THE TILE ORIGIN
  cmb_event_t evt;

  assign evt = cmb_event_t'(word[32*slot+:32]);

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_q.token          <= token;
      s1_q.evt            <= token ? NULL_EVENT : evt;
      s1_q.row_dist       <= (NEAR_W + 1)'(job.row_origin) + (NEAR_W + 1)'(evt.row);
      s1_q.col_dist       <= (NEAR_W + 1)'(job.col_origin) + (NEAR_W + 1)'(evt.col);
      s1_q.chan_first     <= job.chan_first;
      s1_q.slice_words    <= job.slice_words;
      s1_q.info.half      <= job.half;
      s1_q.info.rows      <= job.rows;
      s1_q.info.row_limit <= job.row_limit;
      s1_q.info.col_limit <= job.col_limit;
    end
  end

  // STAGE 2: CHANNEL IN THE SLICE
  // Channel c of slice s is 36N s + 4N g + N l + p for N PEs, so its lane is the two bits above
  // the PE bits and its group the bits above those in the distance to the slice's first channel.
  // INT4 words hold two groups.
  logic [3:0] chan_group;

  assign chan_group = 4'((s1_q.evt.chan - s1_q.chan_first) >> GROUP_LSB);

  always_ff @(posedge clk) begin
    if (s2_load) begin
      s2_q.token      <= s1_q.token;
      s2_q.value      <= s1_q.evt.value;
      s2_q.lane       <= s1_q.evt.chan[LANE_LSB+:2];
      s2_q.group      <= chan_group;
      s2_q.word_index <= 7'(s1_q.slice_words) + (layer.int4 ? 7'(chan_group[3:1]) : 7'(chan_group));
      s2_q.nibble     <= layer.int4 && chan_group[0];
      s2_q.row_dist   <= s1_q.row_dist;
      s2_q.col_dist   <= s1_q.col_dist;
      s2_q.info       <= s1_q.info;
    end
  end

  // STAGE 3: OUTPUT ROWS AND COLUMNS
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

    assign row_diff = SUB_W'(s2_q.row_dist) - SUB_W'(k);
    assign col_diff = SUB_W'(s2_q.col_dist) - SUB_W'(k);
    assign row_pos = layer.stride2 ? (row_diff >>> 1) : row_diff;
    assign col_pos = layer.stride2 ? (col_diff >>> 1) : col_diff;

    assign row_ok[k] = !s2_q.token && !(layer.stride2 && row_diff[0]) && !row_pos[SUB_W-1]
        && (row_pos[SUB_W-2:0] < (SUB_W - 1)'(s2_q.info.row_limit));
    assign col_ok[k] = !s2_q.token && !(layer.stride2 && col_diff[0]) && !col_pos[SUB_W-1]
        && (col_pos[SUB_W-2:0] < (SUB_W - 1)'(s2_q.info.col_limit));

    // Rows past the tile carry into the next tile, which starts tile_h rows further down.
    assign row_spill[k] = (row_pos[SUB_W-2:0] >= (SUB_W - 1)'(s2_q.info.rows));
    assign row_local[k] = row_spill[k] ? row_pos[LOCAL_W-1:0] - layer.tile_h : row_pos[LOCAL_W-1:0];
    assign col_local[k] = col_pos[LOCAL_W-1:0];

  end

  assign s2_keep = s2_q.token || ((|row_ok) && (|col_ok));

  always_ff @(posedge clk) begin
    if (s3_load && s2_keep) begin
      s3_q.token        <= s2_q.token;
      s3_q.value        <= s2_q.value;
      s3_q.lane         <= s2_q.lane;
      s3_q.waddr        <= layer.weight_base + WGT_AW'(s2_q.word_index);
      s3_q.nibble       <= s2_q.nibble;
      s3_q.row_ok       <= row_ok;
      s3_q.row_half     <= row_spill ^ {3{s2_q.info.half}};
      s3_q.row_local    <= row_local;
      s3_q.col_ok       <= col_ok;
      s3_q.col_local    <= col_local;
      s3_q.group_offset <= ACC_AW'(s2_q.group * layer.group_words);
      s3_q.half         <= s2_q.info.half;
    end
  end

  assign s3 = s3_q;

endmodule
