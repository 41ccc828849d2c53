// Event dispatcher: reads a tile's events, computes their accumulator targets and issues them to the PEs.
module cmb_dispatch
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic               clk,
  input logic               rst_n,
  input logic               flush,
  input cmb_pkg::cmb_desc_t desc,
  input cmb_pkg::cmb_geom_t geom,
        cmb_tile_if.disp    tile,
        cmb_ebank_if.req    buf_rd,
        cmb_issue_if.disp   issue,
        cmb_hazard_if.disp  hazard
);

  import cmb_pkg::*;

  // SWEEPS
  disp_job_t                                   job_info;
  logic                                        fetch_start;
  logic        [   WORDS_W-1:0]                fetch_words;
  logic        [  SWEEPS_W-1:0]                fetch_sweeps;
  logic        [EVT_BANK_W-1:0]                fetch_bank;
  logic        [           2:0]                fetch_banks_log2;
  logic                                        word_valid;
  logic        [EVT_WORD_W-1:0]                word_data;
  logic                                        word_last;
  logic                                        word_pop;
  logic                                        ev_valid;
  logic                                        ev_ready;
  disp_event_t                                 ev;
  logic                                        stall_input;

  // BUFFER READS
  logic                                        rd_valid;
  logic                                        rd_ready;
  logic        [EVT_BANK_W-1:0]                rd_bank;
  logic        [    EVT_AW-1:0]                rd_addr;
  logic                                        rd_rvalid;

  // TARGETS AND ISSUE
  logic        [           1:0]                busy;
  logic                                        conv_valid;
  logic        [    NUM_PE-1:0]                issue_ready;
  cmb_issue_t                                  issue_item;
  logic                                        event_issued;
  logic                                        token_issued;
  logic        [           1:0]                issue_halves;
  logic        [    MACS_W-1:0]                issue_macs;
  logic                                        hazard_wait;
  logic                                        weight_wait;

  // HAZARDS
  logic        [           1:0][   NUM_PE-1:0] take;
  logic        [           1:0][   NUM_PE-1:0] retire;
  logic        [           1:0]                release_half;
  logic        [           1:0]                fire_ready;

  // verilator lint_off UNUSEDSIGNAL
  // Status for the bound checker only.
  logic                                        job_accept;
  logic                                        fetch_idle;
  logic                                        fetch_overrun;
  logic                                        conv_empty;
  logic        [           1:0][PENDING_W-1:0] pending;
  // verilator lint_on UNUSEDSIGNAL

  // JOBS AND SWEEPS
  cmb_dispatch_seq #(
    .NUM_PE(NUM_PE)
  ) u_seq (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .desc            (desc),
    .geom            (geom),
    .job_valid       (tile.job_valid),
    .job_ready       (tile.job_ready),
    .job             (tile.job),
    .job_finished    (token_issued),
    .job_info        (job_info),
    .fetch_start     (fetch_start),
    .fetch_words     (fetch_words),
    .fetch_sweeps    (fetch_sweeps),
    .fetch_bank      (fetch_bank),
    .fetch_banks_log2(fetch_banks_log2),
    .word_valid      (word_valid),
    .word_data       (word_data),
    .word_last       (word_last),
    .word_pop        (word_pop),
    .ev_valid        (ev_valid),
    .ev_ready        (ev_ready),
    .ev              (ev),
    .stall_input     (stall_input)
  );

  assign job_accept = tile.job_valid && tile.job_ready;

  // BUFFER READS
  cmb_dispatch_fetch u_fetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .start     (fetch_start),
    .words     (fetch_words),
    .sweeps    (fetch_sweeps),
    .first_bank(fetch_bank),
    .banks_log2(fetch_banks_log2),
    .idle      (fetch_idle),
    .overrun   (fetch_overrun),
    .rd_valid  (rd_valid),
    .rd_ready  (rd_ready),
    .rd_bank   (rd_bank),
    .rd_addr   (rd_addr),
    .rd_rvalid (rd_rvalid),
    .rd_rdata  (buf_rd.rdata),
    .word_valid(word_valid),
    .word_data (word_data),
    .word_last (word_last),
    .word_pop  (word_pop)
  );

  assign rd_ready     = buf_rd.ready;
  assign rd_rvalid    = buf_rd.rvalid;
  assign buf_rd.valid = rd_valid;
  assign buf_rd.write = 1'b0;
  assign buf_rd.bank  = rd_bank;
  assign buf_rd.addr  = rd_addr;
  assign buf_rd.wdata = '0;

  // TARGETS AND ISSUE
  cmb_dispatch_conv #(
    .NUM_PE(NUM_PE)
  ) u_conv (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .job_info    (job_info),
    .ev_valid    (ev_valid),
    .ev_ready    (ev_ready),
    .ev          (ev),
    .busy        (busy),
    .issue_valid (conv_valid),
    .issue_ready (issue_ready),
    .issue_item  (issue_item),
    .event_issued(event_issued),
    .token_issued(token_issued),
    .issue_halves(issue_halves),
    .issue_macs  (issue_macs),
    .hazard_wait (hazard_wait),
    .weight_wait (weight_wait),
    .empty       (conv_empty)
  );

  assign issue_ready = issue.ready;
  assign issue.valid = {NUM_PE{conv_valid}};

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    assign issue.item[p] = issue_item;
  end

  // HAZARDS
  assign take[0]           = {NUM_PE{event_issued && issue_halves[0]}};
  assign take[1]           = {NUM_PE{event_issued && issue_halves[1]}};
  assign retire            = hazard.retire;
  assign release_half      = hazard.release_half;
  assign hazard.fire_ready = fire_ready;

  cmb_dispatch_hazard #(
    .NUM_PE(NUM_PE)
  ) u_hazard (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .take             (take),
    .token_issue      (token_issued),
    .token_half       (job_info.half),
    .busy             (busy),
    .retire           (retire),
    .token_arrive     (hazard.token),
    .token_arrive_half(hazard.token_half),
    .release_half     (release_half),
    .fire_ready       (fire_ready),
    .pending          (pending)
  );

  // DONE AND COUNTERS
  // Registered, so they follow the issue by one cycle.
  logic              done_q;
  logic              stat_event_q;
  logic [MACS_W-1:0] stat_macs_q;
  logic              stat_stall_hazard_q;
  logic              stat_stall_weight_q;
  logic              stat_stall_input_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q              <= 1'b0;
      stat_event_q        <= 1'b0;
      stat_macs_q         <= '0;
      stat_stall_hazard_q <= 1'b0;
      stat_stall_weight_q <= 1'b0;
      stat_stall_input_q  <= 1'b0;
    end else begin
      done_q              <= token_issued;
      stat_event_q        <= event_issued;
      stat_macs_q         <= event_issued ? issue_macs : '0;
      stat_stall_hazard_q <= hazard_wait;
      stat_stall_weight_q <= weight_wait;
      stat_stall_input_q  <= stall_input;
    end
  end

  assign tile.done              = done_q;
  assign tile.stat_events       = 5'(stat_event_q);
  assign tile.stat_macs         = stat_macs_q;
  assign tile.stat_stall_hazard = stat_stall_hazard_q;
  assign tile.stat_stall_weight = stat_stall_weight_q;
  assign tile.stat_stall_input  = stat_stall_input_q;

endmodule
