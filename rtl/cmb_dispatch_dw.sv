// Depthwise issue of the dispatcher: open tile jobs, one event stream per PE, per-PE tokens and half interlocks.
module cmb_dispatch_dw
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic clk,
  input logic rst_n,
  input logic flush,

  // JOBS
  input  logic                                    job_valid,
  output logic                                    job_ready,
  input  dw_job_t                                 job,
  input  dw_layer_t                               layer,
  output logic                                    idle,

  // PE BANKS
  input  logic [1:0][NUM_PE-1:0][cmb_pkg::DW_REGIONS-1:0][cmb_pkg::EVT_AW-1:0] bank_words,  // words loaded, per half and region
  input  logic [1:0]                                  bank_loaded,  // the half's load is over
  output logic [NUM_PE-1:0]                          rd_valid,
  input  logic [NUM_PE-1:0]                          rd_ready,
  output logic [NUM_PE-1:0][    cmb_pkg::EVT_AW-1:0] rd_addr,
  input  logic [NUM_PE-1:0]                          rd_rvalid,
  input  logic [NUM_PE-1:0][cmb_pkg::EVT_WORD_W-1:0] rd_rdata,

  // ISSUE
  output logic                [NUM_PE-1:0]             issue_valid,
  input  logic                [NUM_PE-1:0]             issue_ready,
  output cmb_pkg::cmb_issue_t [NUM_PE-1:0]             issue_item,
  output logic                [       1:0][TAKE_W-1:0] take,           // PE operations queued for half h
  output logic                [       4:0]             events_issued,
  output logic                [MACS_W-1:0]             issue_macs,
  output logic                                         hazard_wait,
  output logic                                         weight_wait,
  output logic                                         input_wait,

  // TOKENS
  input  logic [1:0]      release_half,
  input  logic [1:0][7:0] fired_rows,  // carry: conv rows of the half in fire read and cleared
  output logic       all_tokens,      // every PE has queued the token of the oldest job
  output logic       all_tokens_half
);

  import cmb_pkg::*;

  localparam int PTR_W = $clog2(DW_JOBS);
  localparam int COUNT_W = PTR_W + 1;  // with the wrap bit

  // JOB TABLE
  // Each stream walks the table at its own pace. A slot is freed when every PE has queued the
  // token of its job, which happens in job order.
  dw_job_t                                  slot_job_q                                           [DW_JOBS];
  logic      [ NUM_PE-1:0]                  slot_tokens_q                                        [DW_JOBS];
  logic      [COUNT_W-1:0]                  head_q;
  logic      [COUNT_W-1:0]                  tail_q;
  logic      [ NUM_PE-1:0][    COUNT_W-1:0] place_q;  // job of the stream's next event
  logic      [ NUM_PE-1:0][      PTR_W-1:0] token_slot_q;  // job of the PE's next token at issue
  logic      [ NUM_PE-1:0]                  job_next;
  logic      [ NUM_PE-1:0]                  token_issued;
  logic      [ NUM_PE-1:0]                  stream_idle;
  logic                                     job_take;
  logic                                     head_done;
  logic      [  PTR_W-1:0]                  head_slot;
  logic      [  PTR_W-1:0]                  tail_slot;

  assign head_slot = head_q[PTR_W-1:0];
  assign tail_slot = tail_q[PTR_W-1:0];
  assign job_ready = rst_n && !flush && (COUNT_W'(tail_q - head_q) != COUNT_W'(DW_JOBS));
  assign job_take  = job_valid && job_ready;
  assign head_done = (head_q != tail_q) && (&slot_tokens_q[head_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (job_take) tail_q <= tail_q + 1'b1;
      if (head_done) head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      slot_job_q[tail_slot] <= job;
    end
  end

  for (genvar j = 0; j < DW_JOBS; j++) begin : g_slot
    logic [NUM_PE-1:0] arrive;

    for (genvar p = 0; p < NUM_PE; p++) begin : g_arrive
      assign arrive[p] = token_issued[p] && (token_slot_q[p] == PTR_W'(j));
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        slot_tokens_q[j] <= '0;
      end else if (head_done && (head_slot == PTR_W'(j))) begin
        slot_tokens_q[j] <= '0;
      end else begin
        slot_tokens_q[j] <= slot_tokens_q[j] | arrive;
      end
    end
  end

  assign all_tokens      = head_done;
  assign all_tokens_half = slot_job_q[head_slot].half;
  assign idle            = (head_q == tail_q) && (&stream_idle);

  // HALVES IN USE PER PE
  // A PE's token marks its half as in use until fire releases it. The release comes only after
  // every PE has sent its token, so it never meets a second token of the same half.
  logic [1:0][NUM_PE-1:0] sent_q;

  for (genvar h = 0; h < 2; h++) begin : g_sent
    logic [NUM_PE-1:0] set;

    for (genvar p = 0; p < NUM_PE; p++) begin : g_set
      assign set[p] = token_issued[p] && (issue_item[p].token_half == 1'(h));
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        sent_q[h] <= '0;
      end else begin
        sent_q[h] <= (release_half[h] ? '0 : sent_q[h]) | set;
      end
    end
  end

  // FIRED ROWS
  // Registered here, ahead of the streams' issue stages. The count leaves with the release, in
  // the same cycle as the sent bits, so a new token never meets the count of the tile before.
  logic [1:0][7:0] fired_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fired_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        fired_q[h] <= release_half[h] ? 8'd0 : fired_rows[h];
      end
    end
  end

  // STREAMS
  logic [NUM_PE-1:0]      event_issued;
  logic [NUM_PE-1:0][1:0] halves;
  logic [NUM_PE-1:0][3:0] macs;
  logic [NUM_PE-1:0]      stream_hazard;
  logic [NUM_PE-1:0]      stream_weight;
  logic [NUM_PE-1:0]      stream_input;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe

    logic             present;
    logic [PTR_W-1:0] slot;

    // LAYER VALUES
    // Taken with each job. A new layer's first job is offered only after the streams have drained.
    // Every stream keeps its own copy, so that no layer register drives all 16 streams.
    (* keep *) dw_layer_t layer_q;

    always_ff @(posedge clk) begin
      if (job_take) begin
        layer_q <= layer;
      end
    end

    assign slot    = place_q[p][PTR_W-1:0];
    assign present = (place_q[p] != tail_q);

    // The stream moves to the next job when its token enters the pipeline, a few cycles before
    // the token is issued.
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        place_q[p]      <= '0;
        token_slot_q[p] <= '0;
      end else begin
        if (job_next[p]) place_q[p] <= place_q[p] + 1'b1;
        if (token_issued[p]) token_slot_q[p] <= token_slot_q[p] + 1'b1;
      end
    end

    cmb_dispatch_dw_stream #(
      .NUM_PE(NUM_PE)
    ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .layer       (layer_q),
      .job_present (present),
      .job         (slot_job_q[slot]),
      .job_next    (job_next[p]),
      .idle        (stream_idle[p]),
      .bank_words  ({bank_words[1][p], bank_words[0][p]}),
      .bank_loaded (bank_loaded),
      .rd_valid    (rd_valid[p]),
      .rd_ready    (rd_ready[p]),
      .rd_addr     (rd_addr[p]),
      .rd_rvalid   (rd_rvalid[p]),
      .rd_rdata    (rd_rdata[p]),
      .sent        ({sent_q[1][p], sent_q[0][p]}),
      .fired_rows  (fired_q),
      .issue_valid (issue_valid[p]),
      .issue_ready (issue_ready[p]),
      .issue_item  (issue_item[p]),
      .event_issued(event_issued[p]),
      .token_issued(token_issued[p]),
      .issue_halves(halves[p]),
      .issue_macs  (macs[p]),
      .hazard_wait (stream_hazard[p]),
      .weight_wait (stream_weight[p]),
      .input_wait  (stream_input[p])
    );

  end

  // COUNTS
  // Every term is added, masked by its issue, so that synthesis builds each count as one sum of
  // 16 rows. Adds under a condition became a chain of 16 adders behind the streams' issue.
  always_comb begin
    take          = '0;
    events_issued = '0;
    issue_macs    = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      take[0]       = take[0] + TAKE_W'(event_issued[p] && halves[p][0]);
      take[1]       = take[1] + TAKE_W'(event_issued[p] && halves[p][1]);
      events_issued = events_issued + 5'(event_issued[p]);
      issue_macs    = issue_macs + (event_issued[p] ? MACS_W'(macs[p]) : '0);
    end
  end

  assign hazard_wait = |stream_hazard;
  assign weight_wait = |stream_weight;
  assign input_wait  = |stream_input;

endmodule
