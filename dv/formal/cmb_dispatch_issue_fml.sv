// Formal wrapper of the dispatcher's CONV, FC and PW pipelines, or its depthwise streams, and the half interlocks they feed.
module cmb_dispatch_issue_fml
  import cmb_dispatch_pkg::*;
#(
    parameter int NUM_PE = 2,
    parameter bit DW     = 1'b0  // the depthwise streams alone
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic                [                   1:0] mode,          // CONV, FC or PW
    input disp_job_t                                    job_info,
    input disp_pw_t                                     pw_info,
    input disp_fc_t                                     fc_info,
    input logic                [GROUPS-1:0][NUM_PE-1:0] members,
    input logic                                         ev_valid,
    input disp_event_t                                  ev,
    input logic                [ cmb_pkg::EVT_WORD_W-1:0] ev_word,
    input logic                [              NUM_PE-1:0] issue_ready,
    input logic                                         reopen,
    input logic                                         reopen_half,
    input logic                [       1:0][NUM_PE-1:0] retire,
    input logic                [              NUM_PE-1:0] token_arrive,
    input logic                [              NUM_PE-1:0] token_arrive_half,
    input logic                [                   1:0] release_half,
    input logic                [              1:0][7:0] fired_rows,

    // DEPTHWISE
    input logic                                                                  dw_job_valid,
    input dw_job_t                                                               dw_job,
    input dw_layer_t                                                             dw_layer,
    input logic [1:0][NUM_PE-1:0][cmb_pkg::DW_REGIONS-1:0][cmb_pkg::EVT_AW-1:0] bank_words,
    input logic [1:0]                                                            bank_loaded,
    input logic [NUM_PE-1:0]                                                     rd_ready,
    input logic [NUM_PE-1:0]                                                     rd_rvalid,
    input logic [NUM_PE-1:0][cmb_pkg::EVT_WORD_W-1:0]                            rd_rdata
);

  localparam logic [TAKE_W-1:0] ALL_PES = TAKE_W'(NUM_PE);

  logic mode_fc;
  logic mode_pw;

  assign mode_fc = (mode == 2'd1);
  assign mode_pw = (mode == 2'd2);

  // TARGET PIPELINES
  logic       [          1:0]             busy;
  logic                                   conv_event;
  logic                                   conv_token;
  logic       [          1:0]             conv_halves;
  logic                                   fc_event;
  logic                                   fc_token;
  logic       [          1:0][TAKE_W-1:0] pw_take;
  logic                                   pw_token;
  logic                                   pw_token_half;

  // verilator lint_off PINCONNECTEMPTY
  cmb_dispatch_conv #(
      .NUM_PE(NUM_PE)
  ) u_conv (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .job_info    (job_info),
      .ev_valid    (ev_valid && !mode_fc && !mode_pw),
      .ev_ready    (),
      .ev          (ev),
      .busy        (busy),
      .issue_valid (),
      .issue_ready (issue_ready),
      .issue_item  (),
      .event_issued(conv_event),
      .token_issued(conv_token),
      .issue_halves(conv_halves),
      .issue_macs  (),
      .hazard_wait (),
      .weight_wait (),
      .empty       ()
  );

  cmb_dispatch_fc #(
      .NUM_PE(NUM_PE)
  ) u_fc (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .job_info    (job_info),
      .fc_info     (fc_info),
      .ev_valid    (ev_valid && mode_fc),
      .ev_ready    (),
      .ev          (ev),
      .busy        (busy),
      .issue_valid (),
      .issue_ready (issue_ready),
      .issue_item  (),
      .event_issued(fc_event),
      .token_issued(fc_token),
      .hazard_wait (),
      .weight_wait (),
      .empty       ()
  );

  cmb_dispatch_pw #(
      .NUM_PE(NUM_PE)
  ) u_pw (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .job_info     (job_info),
      .pw_info      (pw_info),
      .members      (members),
      .ev_valid     (ev_valid && mode_pw),
      .ev_ready     (),
      .ev           (ev),
      .ev_word      (ev_word),
      .busy         (busy),
      .take         (pw_take),
      .token_queued (pw_token),
      .token_half   (pw_token_half),
      .issue_valid  (),
      .issue_ready  (issue_ready),
      .issue_item   (),
      .events_issued(),
      .issue_macs   (),
      .hazard_wait  (),
      .weight_wait  (),
      .idle         ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // DEPTHWISE STREAMS
  // Left out of the CONV, FC and PW proof, whose pipelines they would only slow down. The DW
  // proof script cuts the streams' event words and the end of each load free, which only adds
  // behaviours, and is bounded, because PDR had not finished after 50 minutes.
  logic                                   dw_mode;
  logic                [NUM_PE-1:0]       dw_valid;
  cmb_pkg::cmb_issue_t [NUM_PE-1:0]       dw_items;
  logic                [       1:0][TAKE_W-1:0] dw_take;
  logic                                   dw_tokens;
  logic                                   dw_tokens_half;
  logic                                   dw_hazard_wait;

  assign dw_mode = DW;

  if (DW) begin : g_dw
    // verilator lint_off PINCONNECTEMPTY
    cmb_dispatch_dw #(
        .NUM_PE(NUM_PE)
    ) u_dw (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .job_valid      (dw_job_valid),
        .job_ready      (),
        .job            (dw_job),
        .layer          (dw_layer),
        .idle           (),
        .bank_words     (bank_words),
        .bank_loaded    (bank_loaded),
        .rd_valid       (),
        .rd_ready       (rd_ready),
        .rd_addr        (),
        .rd_rvalid      (rd_rvalid),
        .rd_rdata       (rd_rdata),
        .issue_valid    (dw_valid),
        .issue_ready    (issue_ready),
        .issue_item     (dw_items),
        .take           (dw_take),
        .events_issued  (),
        .issue_macs     (),
        .hazard_wait    (dw_hazard_wait),
        .weight_wait    (),
        .input_wait     (),
        .release_half   (release_half),
        .fired_rows     (fired_rows),
        .all_tokens     (dw_tokens),
        .all_tokens_half(dw_tokens_half)
    );
    // verilator lint_on PINCONNECTEMPTY
  end else begin : g_no_dw
    assign dw_valid       = '0;
    assign dw_items       = '0;
    assign dw_take        = '0;
    assign dw_tokens      = 1'b0;
    assign dw_tokens_half = 1'b0;
    assign dw_hazard_wait = 1'b0;
  end

  // COUNTS AS THE DISPATCHER GIVES THEM
  logic [1:0][TAKE_W-1:0] take;
  logic                   token_issue;
  logic                   token_half;
  logic [1:0]             fire_ready;

  always_comb begin
    take = pw_take | dw_take;
    if (conv_event) begin
      take[0] = conv_halves[0] ? ALL_PES : '0;
      take[1] = conv_halves[1] ? ALL_PES : '0;
    end else if (fc_event) begin
      take[job_info.half] = ALL_PES;
    end
  end

  assign token_issue = conv_token || fc_token || pw_token || dw_tokens;
  assign token_half  = dw_tokens ? dw_tokens_half : (mode_pw ? pw_token_half : job_info.half);

  cmb_dispatch_hazard #(
      .NUM_PE(NUM_PE)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .take             (take),
      .token_issue      (token_issue),
      .token_half       (token_half),
      .token_pes        ('1),
      .reopen           (reopen),
      .reopen_half      (reopen_half),
      .busy             (busy),
      .retire           (retire),
      .token_arrive     (token_arrive),
      .token_arrive_half(token_arrive_half),
      .release_half     (release_half),
      .fire_ready       (fire_ready),
      .pending          ()
  );

  // RESET AND MODE
  // The mode changes only between layers, once every pipeline has drained, so a run keeps one.
  logic       started_q = 1'b0;
  logic [1:0] mode_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    mode_q    <= mode;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (mode == mode_q);
  end

  // FIRE
  // Fire takes a half once it is ready and releases it once read, and updates of the next tile
  // may enter it meanwhile. Its count of cleared rows is zero until it takes the half, only
  // grows while it reads it, up to the tile's 6 rows, and is zero again the cycle after the
  // release.
  logic [1:0]      was_ready_q;
  logic [1:0]      released_q;
  logic [1:0][7:0] fired_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      was_ready_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        was_ready_q[h] <= !release_half[h] && busy[h] && (was_ready_q[h] || fire_ready[h]);
      end
    end
    released_q <= release_half;
    fired_q    <= fired_rows;
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      if (!dw_mode || !rst_n || flush || released_q[h] || !(was_ready_q[h] || fire_ready[h])) begin
        assume (fired_rows[h] == '0);
      end else begin
        assume ((fired_rows[h] >= fired_q[h]) && (fired_rows[h] <= 8'd6));
      end
    end
  end

  // A DW proof gives the CONV, FC and PW pipelines no event. DW layers stream no weights, so no
  // unit is reopened, and fire releases only a half that it has taken. The tile is kept small:
  // up to 6 rows and 6 columns of outputs, in one slice. Rows spill into the next tile only from
  // a whole tile of 3 rows, as carry tiling has it, so that a target's bank gives its row modulo 3.
  always_comb begin
    if (dw_mode) begin
      assume (!ev_valid);
      assume (!reopen);
      for (int h = 0; h < 2; h++) begin
        if (release_half[h]) assume (fire_ready[h] || was_ready_q[h]);
      end
      assume (dw_job.rows <= 8'd6);
      assume (dw_job.row_limit <= LIMIT_W'(6));
      assume (dw_job.col_limit <= LIMIT_W'(6));
      assume (dw_layer.tile_h <= LOCAL_W'(6));
      assume (dw_layer.slices == cmb_pkg::DW_SLICES_W'(1));
      assume (dw_job.chan_first == '0);
      if (dw_job.row_limit > LIMIT_W'(dw_job.rows)) begin
        assume ((dw_job.rows == 8'd3) && (dw_layer.tile_h == LOCAL_W'(3)));
      end
    end
  end

  // ACCUMULATE ONLY INTO A FREE HALF
  // A half is busy from its token to its release, which fire gives once the half is read and its
  // valid bits are cleared. Only a later weight block of the unit that holds the half may add
  // operations or a token to it, and FC layers never stream their weights. The pipelines take any
  // events and job values, and the accumulators and fire return anything, so the rule holds for
  // every busy state that the half interlocks reach. Under the row release a DW half under fire
  // takes the next tile's updates, whose rows the check below bounds.
  always_comb begin
    if (rst_n && !flush && started_q) begin
      for (int h = 0; h < 2; h++) begin
        if (take[h] != '0) begin
          assert (!busy[h] || job_info.unit_open || (dw_mode && (fired_rows[h] != '0)));
        end
      end
      if (token_issue) assert (!busy[token_half] || job_info.unit_open);
      if (fc_event || fc_token) assert (!busy[job_info.half]);
    end
  end

  // A DW stream's event writes a target in a busy half only in a row that fire has cleared, and
  // there only in rows 0 and 1, whose banks fire keeps free of reads meanwhile. Its token enters
  // only a free half. One assertion for every PE and target. The row is taken modulo 3, from the
  // bank. Taken whole from the word it made the bounded run take 219 s for 17 of its 20 cycles,
  // twice as long with every cycle. The dispatcher's bound checker takes the whole row in every
  // simulation.
  logic dw_into_unfired;
  logic dw_into_fired;

  function automatic logic [1:0] row_mod(logic [3:0] bank);
    return (bank >= 4'd6) ? 2'd2 : ((bank >= 4'd3) ? 2'd1 : 2'd0);
  endfunction

  always_comb begin
    dw_into_unfired = 1'b0;
    dw_into_fired   = 1'b0;
    for (int p = 0; p < NUM_PE; p++) begin
      if (dw_valid[p] && dw_items[p].token && busy[dw_items[p].token_half]) dw_into_unfired = 1'b1;
      for (int m = 0; m < cmb_pkg::MULTS; m++) begin
        if (dw_valid[p] && !dw_items[p].token && dw_items[p].op.tgt[m].valid
            && busy[dw_items[p].op.tgt[m].half]) begin
          if ((8'(row_mod(dw_items[p].op.tgt[m].bank)) >= fired_rows[dw_items[p].op.tgt[m].half])
              || (row_mod(dw_items[p].op.tgt[m].bank) == 2'd2)) begin
            dw_into_unfired = 1'b1;
          end else begin
            dw_into_fired = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !flush && started_q) assert (!dw_into_unfired);
  end

  // A stream holds an event back while a half is busy, and another enters a half under fire, so
  // the bound reaches both sides of the interlock.
  always_comb begin
    if (rst_n && !flush && started_q && dw_mode) cover (dw_hazard_wait && (busy != 2'b00));
    if (rst_n && !flush && started_q && dw_mode) cover (dw_into_fired);
  end

endmodule
