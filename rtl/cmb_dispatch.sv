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
        cmb_pebank_if.disp  pe_rd,
        cmb_issue_if.disp   issue,
        cmb_hazard_if.disp  hazard
);

  import cmb_pkg::*;

  // SWEEPS
  disp_job_t                                   job_info;
  disp_pw_t                                    pw_info;
  disp_fc_t                                    fc_info;
  logic        [    GROUPS-1:0][   NUM_PE-1:0] pw_members;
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
  logic        [EVT_WORD_W-1:0]                ev_word;
  logic                                        stall_input;
  logic                                        job_finished;

  // BUFFER READS
  logic                                        rd_valid;
  logic                                        rd_ready;
  logic        [EVT_BANK_W-1:0]                rd_bank;
  logic        [    EVT_AW-1:0]                rd_addr;
  logic                                        rd_rvalid;

  // TARGETS AND ISSUE
  logic                                        mode_pw;
  logic                                        mode_fc;
  logic        [           1:0]                busy;
  logic        [    NUM_PE-1:0]                issue_ready;
  logic                                        conv_ev_valid;
  logic                                        conv_ev_ready;
  logic                                        conv_valid;
  cmb_issue_t                                  issue_item;
  logic                                        event_issued;
  logic                                        token_issued;
  logic        [           1:0]                issue_halves;
  logic        [    MACS_W-1:0]                issue_macs;
  logic                                        conv_hazard_wait;
  logic                                        conv_weight_wait;
  logic                                        fc_ev_valid;
  logic                                        fc_ev_ready;
  logic                                        fc_valid;
  cmb_issue_t                                  fc_item;
  logic                                        fc_event_issued;
  logic                                        fc_token_issued;
  logic                                        fc_hazard_wait;
  logic                                        fc_weight_wait;
  logic                                        pw_ev_valid;
  logic                                        pw_ev_ready;
  logic        [           1:0][   TAKE_W-1:0] pw_take;
  logic                                        pw_token_queued;
  logic                                        pw_token_half;
  logic        [    NUM_PE-1:0]                pw_valid;
  cmb_issue_t  [    NUM_PE-1:0]                pw_items;
  logic        [           2:0]                pw_events_issued;
  logic        [    MACS_W-1:0]                pw_macs;
  logic                                        pw_hazard_wait;
  logic                                        pw_weight_wait;
  logic                                        pw_idle;
  logic                                        hazard_wait;
  logic                                        weight_wait;
  logic                                        block_wait;

  // DEPTHWISE
  logic                                        mode_dw;
  logic                                        dw_buffer_b;
  logic        [           7:0]                dw_slice;
  logic                                        dw_run;
  logic                                        dw_job_take;
  logic                                        dw_job_ready;
  dw_job_t                                     dw_job;
  dw_layer_t                                   dw_layer;
  logic                                        dw_idle;
  logic        [    NUM_PE-1:0]                dw_valid;
  cmb_issue_t  [    NUM_PE-1:0]                dw_items;
  logic        [           1:0][   TAKE_W-1:0] dw_take;
  logic        [           4:0]                dw_events_issued;
  logic        [    MACS_W-1:0]                dw_macs;
  logic                                        dw_hazard_wait;
  logic                                        dw_weight_wait;
  logic                                        dw_input_wait;
  logic                                        dw_tokens;
  logic                                        dw_tokens_half;
  logic                                        hazard_token;

  // HAZARDS
  logic        [           1:0][   TAKE_W-1:0] take;
  logic                                        token_queued;
  logic                                        token_half;
  logic        [    NUM_PE-1:0]                token_pes;
  logic        [           1:0][   NUM_PE-1:0] retire;
  logic        [           1:0]                release_half;
  logic        [           1:0][          7:0] fired_rows;
  logic        [           1:0]                fire_ready;
  logic                                        job_accept;
  logic                                        reopen_job;  // a later weight block of a unit taken
  logic                                        reopen_job_half;

  // verilator lint_off UNUSEDSIGNAL
  // Status for the bound checker only.
  logic                                        fetch_idle;
  logic                                        fetch_overrun;
  logic                                        conv_empty;
  logic                                        fc_empty;
  logic        [           1:0][PENDING_W-1:0] pending;
  logic                                        layer_accept;  // a layer's first job taken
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
    .job_finished    (job_finished),
    .drained         (pw_idle && dw_idle),
    .job_info        (job_info),
    .pw_info         (pw_info),
    .fc_info         (fc_info),
    .pw_members      (pw_members),
    .dw_buffer_b     (dw_buffer_b),
    .dw_slice        (dw_slice),
    .dw_run          (dw_run),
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
    .ev_word         (ev_word),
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

  assign rd_ready      = buf_rd.ready;
  assign rd_rvalid     = buf_rd.rvalid;
  assign buf_rd.valid  = rd_valid;
  assign buf_rd.write  = 1'b0;
  assign buf_rd.bank   = rd_bank;
  assign buf_rd.addr   = rd_addr;
  assign buf_rd.wdata  = '0;

  // TARGETS AND ISSUE
  // The mode changes only at a layer start, after the PW groups have drained.
  assign mode_pw       = (job_info.mode == MODE_PW);
  assign mode_fc       = (job_info.mode == MODE_FC);
  assign mode_dw       = (job_info.mode == MODE_DW);
  assign conv_ev_valid = ev_valid && !mode_pw && !mode_fc && !mode_dw;
  assign fc_ev_valid   = ev_valid && mode_fc;
  assign pw_ev_valid   = ev_valid && mode_pw;
  assign ev_ready      = mode_pw ? pw_ev_ready : (mode_fc ? fc_ev_ready : conv_ev_ready);

  cmb_dispatch_conv #(
    .NUM_PE(NUM_PE)
  ) u_conv (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .job_info    (job_info),
    .ev_valid    (conv_ev_valid),
    .ev_ready    (conv_ev_ready),
    .ev          (ev),
    .busy        (busy),
    .issue_valid (conv_valid),
    .issue_ready (issue_ready),
    .issue_item  (issue_item),
    .event_issued(event_issued),
    .token_issued(token_issued),
    .issue_halves(issue_halves),
    .issue_macs  (issue_macs),
    .hazard_wait (conv_hazard_wait),
    .weight_wait (conv_weight_wait),
    .empty       (conv_empty)
  );

  cmb_dispatch_fc #(
    .NUM_PE(NUM_PE)
  ) u_fc (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .job_info    (job_info),
    .fc_info     (fc_info),
    .ev_valid    (fc_ev_valid),
    .ev_ready    (fc_ev_ready),
    .ev          (ev),
    .busy        (busy),
    .issue_valid (fc_valid),
    .issue_ready (issue_ready),
    .issue_item  (fc_item),
    .event_issued(fc_event_issued),
    .token_issued(fc_token_issued),
    .hazard_wait (fc_hazard_wait),
    .weight_wait (fc_weight_wait),
    .empty       (fc_empty)
  );

  cmb_dispatch_pw #(
    .NUM_PE(NUM_PE)
  ) u_pw (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .job_info     (job_info),
    .pw_info      (pw_info),
    .members      (pw_members),
    .ev_valid     (pw_ev_valid),
    .ev_ready     (pw_ev_ready),
    .ev           (ev),
    .ev_word      (ev_word),
    .busy         (busy),
    .take         (pw_take),
    .token_queued (pw_token_queued),
    .token_half   (pw_token_half),
    .issue_valid  (pw_valid),
    .issue_ready  (issue_ready),
    .issue_item   (pw_items),
    .events_issued(pw_events_issued),
    .issue_macs   (pw_macs),
    .hazard_wait  (pw_hazard_wait),
    .weight_wait  (pw_weight_wait),
    .idle         (pw_idle)
  );

  // DEPTHWISE STREAMS
  // INT4 words hold two filter groups, so a slice takes ceil(G9 / 2) words instead of 9.
  logic [7:0] dw_slice_step;

  assign dw_slice_step        = desc.ctrl.int4 ? (({4'd0, geom.groups} + 8'd1) >> 1) : 8'(MULTS);
  assign dw_job.half          = job_info.half;
  assign dw_job.buffer_b      = dw_buffer_b;
  assign dw_job.row_origin    = pw_info.row_origin;
  assign dw_job.col_origin    = pw_info.col_origin;
  assign dw_job.chan_first    = EV_CHAN_W'(dw_slice * CH_PER_PE * NUM_PE);
  assign dw_job.slice_words   = 6'(dw_slice * dw_slice_step);
  assign dw_job.rows          = job_info.rows;
  assign dw_job.row_limit     = job_info.row_limit;
  assign dw_job.col_limit     = job_info.col_limit;

  assign dw_layer.int4        = desc.ctrl.int4;
  assign dw_layer.stride2     = job_info.stride2;
  assign dw_layer.weight_sub  = job_info.weight_sub;
  assign dw_layer.weight_base = desc.weight_base;
  assign dw_layer.tile_h      = job_info.tile_h;
  assign dw_layer.tile_w3     = job_info.tile_w3;
  assign dw_layer.group_words = geom.group_words;
  assign dw_layer.slices      = cmb_pkg::DW_SLICES_W'(geom.slices);

  assign dw_job_take          = dw_run && dw_job_ready;

  cmb_dispatch_dw #(
    .NUM_PE(NUM_PE)
  ) u_dw (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .job_valid      (dw_run),
    .job_ready      (dw_job_ready),
    .job            (dw_job),
    .layer          (dw_layer),
    .idle           (dw_idle),
    .bank_words     (pe_rd.wr_words),
    .bank_loaded    (pe_rd.wr_done),
    .rd_valid       (pe_rd.rd_valid),
    .rd_ready       (pe_rd.rd_ready),
    .rd_addr        (pe_rd.rd_addr),
    .rd_rvalid      (pe_rd.rd_rvalid),
    .rd_rdata       (pe_rd.rd_rdata),
    .issue_valid    (dw_valid),
    .issue_ready    (issue_ready),
    .issue_item     (dw_items),
    .take           (dw_take),
    .events_issued  (dw_events_issued),
    .issue_macs     (dw_macs),
    .hazard_wait    (dw_hazard_wait),
    .weight_wait    (dw_weight_wait),
    .input_wait     (dw_input_wait),
    .release_half   (release_half),
    .fired_rows     (fired_rows),
    .all_tokens     (dw_tokens),
    .all_tokens_half(dw_tokens_half)
  );

  assign issue_ready = issue.ready;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    always_comb begin
      if (mode_pw) begin
        issue.valid[p] = pw_valid[p];
        issue.item[p]  = pw_items[p];
      end else if (mode_dw) begin
        issue.valid[p] = dw_valid[p];
        issue.item[p]  = dw_items[p];
      end else if (mode_fc) begin
        issue.valid[p] = fc_valid;
        issue.item[p]  = fc_item;
      end else begin
        issue.valid[p] = conv_valid;
        issue.item[p]  = issue_item;
      end
    end
  end

  assign hazard_wait = conv_hazard_wait || fc_hazard_wait || pw_hazard_wait || dw_hazard_wait;
  assign weight_wait = conv_weight_wait || fc_weight_wait || pw_weight_wait || dw_weight_wait;

  // Waiting for a weight block starts once the PW groups have issued their last item, because a
  // job ends when its token enters the group queues.
  assign block_wait  = tile.block_wait && tile.job_ready && !tile.job_valid && pw_idle;

  // HAZARDS
  // CONV and FC operations are counted as they enter the PE queues, PW events as they enter a
  // group queue, once for every PE of the group.
  localparam logic [TAKE_W-1:0] ALL_PES = TAKE_W'(NUM_PE);

  always_comb begin
    take = pw_take | dw_take;
    if (event_issued) begin
      take[0] = issue_halves[0] ? ALL_PES : '0;
      take[1] = issue_halves[1] ? ALL_PES : '0;
    end else if (fc_event_issued) begin
      take[job_info.half] = ALL_PES;
    end
  end

  // In DW mode the hazard logic sees one token per job, once every PE has queued its own.
  assign token_queued = token_issued || fc_token_issued || pw_token_queued;
  assign hazard_token = token_queued || dw_tokens;
  assign token_half   = dw_tokens ? dw_tokens_half : (mode_pw ? pw_token_half : job_info.half);
  always_comb begin
    token_pes = '0;
    for (int k = 0; k < GROUPS; k++) begin
      token_pes = token_pes | pw_members[k];
    end
    if (!mode_pw) token_pes = '1;
  end

  // A DW job leaves the sequence when the streams take it, and is done when its tokens are queued.
  assign job_finished      = mode_dw ? dw_job_take : token_queued;
  assign retire            = hazard.retire;
  assign release_half      = hazard.release_half;
  assign fired_rows        = hazard.fired_rows;
  assign hazard.fire_ready = fire_ready;
  assign reopen_job        = job_accept && tile.job.unit_open;
  assign layer_accept      = job_accept && tile.job.first_of_layer;
  assign reopen_job_half   = tile.job.half;
  assign tile.drained      = fire_ready;

  cmb_dispatch_hazard #(
    .NUM_PE(NUM_PE)
  ) u_hazard (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .take             (take),
    .token_issue      (hazard_token),
    .token_half       (token_half),
    .token_pes        (token_pes),
    .reopen           (reopen_job),
    .reopen_half      (reopen_job_half),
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
  logic [       4:0] stat_event_q;
  logic [MACS_W-1:0] stat_macs_q;
  logic              stat_stall_hazard_q;
  logic              stat_stall_weight_q;
  logic              stat_stall_input_q;
  logic              stat_stall_block_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q              <= 1'b0;
      stat_event_q        <= '0;
      stat_macs_q         <= '0;
      stat_stall_hazard_q <= 1'b0;
      stat_stall_weight_q <= 1'b0;
      stat_stall_input_q  <= 1'b0;
      stat_stall_block_q  <= 1'b0;
    end else begin
      done_q <= token_queued || dw_tokens;
      if (mode_dw) begin
        stat_event_q <= dw_events_issued;
        stat_macs_q  <= dw_macs;
      end else begin
        stat_event_q <= mode_pw ? 5'(pw_events_issued) : 5'(event_issued || fc_event_issued);
        stat_macs_q  <= mode_pw ? pw_macs : (event_issued ? issue_macs : '0);
      end
      stat_stall_hazard_q <= hazard_wait;
      stat_stall_weight_q <= weight_wait;
      stat_stall_input_q  <= stall_input || dw_input_wait;
      stat_stall_block_q  <= block_wait;
    end
  end

  assign tile.done              = done_q;
  assign tile.stat_events       = stat_event_q;
  assign tile.stat_macs         = stat_macs_q;
  assign tile.stat_stall_hazard = stat_stall_hazard_q;
  assign tile.stat_stall_weight = stat_stall_weight_q;
  assign tile.stat_stall_input  = stat_stall_input_q;
  assign tile.stat_stall_block  = stat_stall_block_q;

endmodule
