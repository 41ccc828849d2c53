// Depthwise event stream of one PE: reads its slice's region of the PE's own bank, computes one lane's targets and issues to that PE.
module cmb_dispatch_dw_stream
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic      clk,
  input logic      rst_n,
  input logic      flush,
  input dw_layer_t layer,

  // JOBS
  input  logic    job_present,  // a job at this stream's place in the table
  input  dw_job_t job,
  output logic    job_next,     // the job's token has entered the pipeline
  output logic    idle,

  // PE BANK
  input  logic [1:0][cmb_pkg::DW_REGIONS-1:0][cmb_pkg::EVT_AW-1:0] bank_words,  // words loaded, per half and region
  input  logic [1:0]                      bank_loaded,  // the half's load is over
  output logic                           rd_valid,
  input  logic                           rd_ready,
  output logic [    cmb_pkg::EVT_AW-1:0] rd_addr,
  input  logic                           rd_rvalid,
  input  logic [cmb_pkg::EVT_WORD_W-1:0] rd_rdata,

  // ISSUE
  input  logic                [1:0] sent,          // halves whose token this PE sent, not yet released
  input  logic           [1:0][7:0] fired_rows,    // rows of those halves that fire has cleared
  output logic                      issue_valid,
  input  logic                      issue_ready,
  output cmb_pkg::cmb_issue_t       issue_item,
  output logic                      event_issued,
  output logic                      token_issued,
  output logic                [1:0] issue_halves,
  output logic                [3:0] issue_macs,
  output logic                      hazard_wait,
  output logic                      weight_wait,
  output logic                      input_wait
);

  import cmb_pkg::*;

  localparam int CHAN_LSB = EV_ROW_W + EV_COL_W;  // field positions in cmb_event_t
  localparam int VALUE_LSB = CHAN_LSB + EV_CHAN_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_TOKEN
  } state_e;

  // JOB CONTROL
  state_e                   state_q;
  dw_job_t                  job_q;
  logic    [DW_REGION_W-1:0] region_q;  // the job's slice
  logic    [   EVT_AW-2:0] region_base_q;  // first word of its region in the half
  logic                     word_held_q;
  logic                     run_end;  // every word of the job's load has been popped
  logic                     s0_valid;
  logic                     s0_token;
  logic                     s1_ready;
  logic                     take;
  logic                     word_valid;
  logic    [EVT_WORD_W-1:0] word_data;
  logic                     word_pop;
  logic                     job_start;
  logic                     reads_idle;
  logic                     pipe_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE:  if (job_present) state_q <= ST_START;
        ST_START: state_q <= ST_RUN;
        ST_RUN:   if (run_end && !word_held_q) state_q <= ST_TOKEN;
        ST_TOKEN: if (take) state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == ST_IDLE) && job_present) begin
      job_q         <= job;
      region_q      <= dw_region(job.chan_first, NUM_PE);
      region_base_q <= (EVT_AW - 1)'(dw_region(job.chan_first, NUM_PE) * DW_REGION_WORDS[layer.slices]);
    end
  end

  assign job_start   = (state_q == ST_START);
  assign job_next    = (state_q == ST_TOKEN) && take;

  // BANK READS
  // A stream may start while its tile is still loading. It requests only the words below the
  // loader's count for its half and region, so that no word is read before it is written. The
  // counts come from the DMA and are registered here first, which only delays a read by a cycle
  // because they never fall while a job runs. Four words ahead keep up with words dropped at one
  // a cycle.
  localparam int AHEAD = 4;
  localparam int OWED_W = $clog2(AHEAD + 1);
  localparam int HALF_AW = EVT_AW - 1;

  logic [         EVT_AW-1:0] loaded_words_q;
  logic                       loaded_q;
  logic [         EVT_AW-1:0] next_word_q;  // next word to request
  logic [         EVT_AW-1:0] popped_q;
  logic                       req_valid_q;
  logic [        HALF_AW-1:0] req_word_q;
  logic [         OWED_W-1:0] owed_q;  // requested and not yet popped
  logic                       grant;
  logic                       room;
  logic                       load;
  logic [SPAD_RD_LATENCY-1:0] want_q;
  logic                       push;

  always_ff @(posedge clk) begin
    loaded_words_q <= bank_words[job_q.buffer_b][region_q];
    loaded_q       <= bank_loaded[job_q.buffer_b];
  end

  assign grant        = req_valid_q && rd_ready;
  assign room         = (owed_q != OWED_W'(AHEAD)) || word_pop;
  assign load         = (state_q == ST_RUN) && (next_word_q < loaded_words_q) && room
      && (!req_valid_q || grant);
  assign run_end      = loaded_q && (popped_q == loaded_words_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) begin
      next_word_q <= '0;
      popped_q    <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
        next_word_q <= next_word_q + 1'b1;
      end else if (grant) begin
        req_valid_q <= 1'b0;
      end
      if (word_pop) popped_q <= popped_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) req_word_q <= region_base_q + next_word_q[HALF_AW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(load) - OWED_W'(word_pop);
    end
  end

  // Buffer B is the upper half of the bank.
  assign rd_valid   = req_valid_q;
  assign rd_addr    = {job_q.buffer_b, req_word_q};
  assign reads_idle = !req_valid_q && (owed_q == '0);

  // Reads granted before a flush still return, so a return is taken only with its slot set.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      want_q <= '0;
    end else begin
      want_q <= {want_q[SPAD_RD_LATENCY-2:0], grant};
    end
  end

  assign push = want_q[SPAD_RD_LATENCY-1] && rd_rvalid;

  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
    .WIDTH(EVT_WORD_W),
    .DEPTH(AHEAD)
  ) u_words (
    .clk      (clk),
    .rst_n    (rst_n && !flush),
    .in_valid (push),
    .in_ready (),                  // the credit count keeps room for every return
    .in_data  (rd_rdata),
    .out_valid(word_valid),
    .out_ready(word_pop),
    .out_data (word_data),
    .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // EVENTS OF THE WORD
  // The region holds the job's slice only. The null events that fill its last word are skipped,
  // and a word of them alone is dropped while the held word is still issuing.
  logic [EVT_PER_WORD-1:0] word_keep;
  logic [  EVT_WORD_W-1:0] held_data_q;
  logic [EVT_PER_WORD-1:0] held_keep_q;
  logic [EVT_PER_WORD-1:0] held_rest;  // without the slot taken now
  logic [             2:0] held_slot;
  logic                    held_free;
  logic                    held_load;

  for (genvar i = 0; i < EVT_PER_WORD; i++) begin : g_keep
    assign word_keep[i] = (word_data[32*i+VALUE_LSB+:8] != '0);
  end

  always_comb begin
    held_slot = '0;
    for (int i = EVT_PER_WORD - 1; i >= 0; i--) begin
      if (held_keep_q[i]) held_slot = 3'(i);
    end
  end

  assign held_rest = held_keep_q & (held_keep_q - 1'b1);
  assign held_free = !word_held_q || (take && !s0_token && (held_rest == '0));
  assign word_pop  = word_valid && ((word_keep == '0) || held_free);
  assign held_load = word_pop && (word_keep != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      word_held_q <= 1'b0;
    end else if (held_load) begin
      word_held_q <= 1'b1;
    end else if (held_free) begin
      word_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_data_q <= word_data;
      held_keep_q <= word_keep;
    end else if (take && !s0_token) begin
      held_keep_q <= held_rest;
    end
  end

  // EVENTS OUT
  assign s0_token   = (state_q == ST_TOKEN);
  assign s0_valid   = ((state_q == ST_RUN) && word_held_q) || s0_token;
  assign take       = s0_valid && s1_ready;
  assign input_wait = (state_q == ST_RUN) && !run_end && !word_held_q && !word_valid;

  // PIPELINE FLOW
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s2_ready;
  logic s3_ready;
  logic s4_ready;
  logic s2_keep;
  logic fire;

  assign s4_ready   = !s4_valid_q || fire;
  assign s3_ready   = !s3_valid_q || s4_ready;
  assign s2_ready   = !s2_valid_q || s3_ready;
  assign s1_ready   = !s1_valid_q || s2_ready;
  assign pipe_empty = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign idle       = (state_q == ST_IDLE) && reads_idle && pipe_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_ready) s1_valid_q <= s0_valid;
      if (s2_ready) s2_valid_q <= s1_valid_q;
      if (s3_ready) s3_valid_q <= s2_valid_q && s2_keep;
      if (s4_ready) s4_valid_q <= s3_valid_q;
    end
  end

  // STAGES 1 TO 3: OUTPUT ROWS, COLUMNS AND WEIGHT WORD
  dw_place_t s3_q;

  cmb_dispatch_dw_place #(
    .NUM_PE(NUM_PE)
  ) u_place (
    .clk    (clk),
    .layer  (layer),
    .job    (job_q),
    .s1_load(take),
    .token  (s0_token),
    .word   (held_data_q),
    .slot   (held_slot),
    .s2_load(s1_valid_q && s2_ready),
    .s3_load(s2_valid_q && s3_ready),
    .s2_keep(s2_keep),
    .s3     (s3_q)
  );

  // STAGE 4: ACCUMULATOR BANKS AND WORDS
  logic       [      2:0][       1:0] row_mod;
  logic       [      2:0][ACC_AW-1:0] row_word;
  logic       [      2:0][       1:0] col_mod;
  logic       [      2:0][ACC_AW-1:0] col_word;
  cmb_tgt_t   [MULTS-1:0]             targets;
  logic       [      1:0]             halves;
  logic       [      1:0]             row_count;
  logic       [      1:0]             col_count;
  cmb_issue_t                         item;
  cmb_issue_t                         s4_q;
  logic       [      1:0]             s4_halves_q;
  logic       [      3:0]             s4_macs_q;
  logic       [      1:0][LOCAL_W-1:0] top_row;
  logic       [      1:0][LOCAL_W-1:0] s4_top_q;  // highest row reached in each half

  for (genvar k = 0; k < 3; k++) begin : g_table
    assign row_mod[k]  = MOD3[s3_q.row_local[k]];
    assign row_word[k] = ACC_AW'(DIV3[s3_q.row_local[k]] * layer.tile_w3);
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

  // Offset 0 reaches the highest row, so the first offset in a half gives its highest row.
  for (genvar h = 0; h < 2; h++) begin : g_top
    localparam logic HALF = 1'(h);
    always_comb begin
      if (s3_q.row_ok[0] && (s3_q.row_half[0] == HALF)) begin
        top_row[h] = s3_q.row_local[0];
      end else if (s3_q.row_ok[1] && (s3_q.row_half[1] == HALF)) begin
        top_row[h] = s3_q.row_local[1];
      end else begin
        top_row[h] = s3_q.row_local[2];
      end
    end
  end
  assign col_count = 2'(s3_q.col_ok[0]) + 2'(s3_q.col_ok[1]) + 2'(s3_q.col_ok[2]);

  always_comb begin
    item            = '0;
    item.token      = s3_q.token;
    item.token_half = s3_q.half;
    item.sub        = layer.weight_sub;
    if (!s3_q.token) begin
      item.waddr                 = s3_q.waddr;
      item.nibble                = s3_q.nibble;
      item.op.lane_en            = '0;
      item.op.lane_en[s3_q.lane] = 1'b1;
      item.op.value              = s3_q.value;
      item.op.tgt                = targets;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && s4_ready) begin
      s4_q        <= item;
      s4_halves_q <= s3_q.token ? 2'b00 : halves;
      s4_macs_q   <= 4'(row_count * col_count);
      s4_top_q    <= top_row;
    end
  end

  // STAGE 5: ISSUE
  // An event waits here, outside the PE queue and uncounted, while a half it reaches is one whose
  // token this PE has sent and fire has not released, unless every row it reaches there has been
  // fired already. Other streams go on. Only rows 0 and 1 are taken early, the rows that a 3x3
  // window spills into the next tile, and only once fire has cleared both. Fire pauses its reads
  // of their banks while such updates are in flight, and goes on with the half's other banks.
  logic [1:0] below;
  logic       blocked;

  for (genvar h = 0; h < 2; h++) begin : g_below
    assign below[h] = (fired_rows[h][7:1] != '0) && (s4_top_q[h][LOCAL_W-1:1] == '0);
  end

  assign blocked      = s4_q.token ? sent[s4_q.token_half] : |(s4_halves_q & sent & ~below);
  assign fire         = s4_valid_q && issue_ready && !blocked;

  assign issue_valid  = fire;
  assign issue_item   = s4_q;
  assign event_issued = fire && !s4_q.token;
  assign token_issued = fire && s4_q.token;
  assign issue_halves = s4_halves_q;
  assign issue_macs   = s4_macs_q;
  assign hazard_wait  = s4_valid_q && !s4_q.token && blocked;
  assign weight_wait  = s4_valid_q && !blocked && !issue_ready;

endmodule
