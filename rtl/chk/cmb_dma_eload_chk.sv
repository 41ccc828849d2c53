// Assertions of the event loader: jobs in flight, completion order and the entries read ahead.
module cmb_dma_eload_chk
  import cmb_pkg::cmb_dma_done_t, cmb_pkg::JOB_ELOAD;
#(
    parameter int PE_BANKS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // JOBS AND COMPLETIONS
    input logic                               start,
    input logic          [         3:0]       start_tag,
    input logic                               depthwise,
    input logic                               chan_major,
    input logic                               job_ready,
    input logic                               busy,
    input logic                               done_valid,
    input logic                               done_ready,
    input cmb_dma_done_t                      done,

    // PER-PE BANK WRITES AND LOAD PROGRESS
    input logic [PE_BANKS-1:0]                                   pe_wr_valid,
    input logic [PE_BANKS-1:0]                                   pe_wr_ready,
    input logic [PE_BANKS-1:0][cmb_pkg::EVT_AW-1:0]              pe_wr_addr,
    input logic [PE_BANKS-1:0][cmb_pkg::DW_REGION_W-1:0]         pe_wr_region,
    input logic [         1:0][PE_BANKS-1:0][cmb_pkg::DW_REGIONS-1:0][cmb_pkg::EVT_AW-1:0] pe_words,
    input logic [         1:0]                                   pe_loaded,
    input logic [cmb_pkg::DW_REGIONS-1:0][cmb_pkg::EVT_AW-2:0]   region_base,
    input logic [cmb_pkg::EVT_AW-1:0]                            region_words,

    // POINTER READER
    input logic command_fetch,
    input logic ptr_start,
    input logic ptr_busy,
    input logic ptr_ar_valid,
    input logic                       ptr_run_valid,  // row run to the pointer reader's burst former
    input logic                       ptr_run_ready,
    input logic [cmb_pkg::AXI_AW-5:0] ptr_run_beat,
    input logic [                5:0] ptr_run_beats,
    input logic ahead_hit,     // with the job's plan: it takes its entries from those read ahead
    input logic ahead_half,    // with ahead_hit: the half it starts in
    input logic ahead_spans,   // with ahead_hit: it runs on into the other half
    input logic ahead_valid,
    input logic ptr_queue,     // a chunk is queued for the half the job does not start in
    input logic ptr_queued,
    input logic run_half,
    input logic [1:0] half_claimed,
    input logic [1:0] half_filled
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // Tags of the jobs taken and not yet completed, oldest first.
  logic [1:0][3:0] tag_q;
  logic [1:0]      open_q;
  logic            done_take;

  assign done_take = done_valid && done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_q  <= '0;
      open_q <= '0;
    end else begin
      if (done_take) begin
        tag_q[0] <= tag_q[1];
      end
      if (start) begin
        tag_q[1'(open_q-2'(done_take))] <= start_tag;
      end
      open_q <= open_q + 2'(start) - 2'(done_take);
    end
  end

  // JOBS IN FLIGHT
  a_start_ready :
  assert property (start |-> job_ready);

  a_two_jobs :
  assert property (open_q <= 2'd2);

  a_busy_with_jobs :
  assert property ((open_q != '0) |-> busy);

  a_ptr_one_job :
  assert property (ptr_start |-> !ptr_busy);

  // The unpacker reads the input order while a job is in flight. The depthwise flag is kept with
  // each job.
  a_order_stable :
  assert property (rst_n_q && busy && $past(busy) |-> $stable(chan_major));

  // COMPLETIONS
  // Completions come in the order of the jobs.
  a_done_open :
  assert property (done_valid |-> (open_q != '0));

  a_done_kind :
  assert property (done_valid |-> (done.kind == JOB_ELOAD));

  a_done_order :
  assert property (done_valid |-> (done.tag == tag_q[0]));

  a_done_held :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done));

  // LOAD PROGRESS
  // The streams read the words below a region's count while the half loads, so each region's
  // words are written in address order, exactly at the count, inside the region, and never once
  // the half is loaded.
  for (genvar b = 0; b < PE_BANKS; b++) begin : g_progress
    logic                        half;
    logic [cmb_pkg::EVT_AW-1:0] count;

    assign half  = pe_wr_addr[b][cmb_pkg::EVT_AW-1];
    assign count = pe_words[half][b][pe_wr_region[b]];

    a_write_at_count :
    assert property (pe_wr_valid[b] && pe_wr_ready[b]
                     |-> (pe_wr_addr[b][cmb_pkg::EVT_AW-2:0]
                          == region_base[pe_wr_region[b]] + count[cmb_pkg::EVT_AW-2:0])
                         && (count < region_words) && !pe_loaded[half]);
  end

  // A loaded half holds the counts of its completed load until its next load is taken.
  for (genvar h = 0; h < 2; h++) begin : g_loaded
    a_loaded_stable :
    assert property (pe_loaded[h] && !clear && !(start && depthwise) |=> pe_loaded[h] && $stable(pe_words[h]));
  end

  // POINTER RUNS
  // A row run offered to the burst former is held through a stop too. Only a flush or reset
  // withdraws it.
  a_ptr_run_held :
  assert property (ptr_run_valid && !ptr_run_ready |=> ptr_run_valid && $stable(
      {ptr_run_beat, ptr_run_beats}
  ));

  // ENTRIES READ AHEAD
  // A job served from the entries read ahead reads none of its own. The only runs while it is in
  // flight fill the half it does not use with the chunk after it. A command fetched with no job
  // in flight may read a table that has been rewritten, so the next job finds nothing kept.
  logic hit_job_q;
  logic hit_half_q;
  logic hit_spans_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hit_job_q   <= 1'b0;
      hit_half_q  <= 1'b0;
      hit_spans_q <= 1'b0;
    end else if (ahead_hit) begin
      hit_job_q   <= 1'b1;
      hit_half_q  <= ahead_half;
      hit_spans_q <= ahead_spans;
    end else if (!ptr_busy) begin
      hit_job_q <= 1'b0;
    end
  end

  a_hit_reads_ahead_only :
  assert property (hit_job_q && ptr_run_valid |-> (run_half != hit_half_q) && !hit_spans_q);

  // The producer starts a waiting chunk without regard to a new one.
  a_queue_only_when_empty :
  assert property (ptr_queue |-> !ptr_queued);

  logic fetched_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) fetched_q <= 1'b0;
    else if (ptr_start) fetched_q <= 1'b0;
    else if (command_fetch && (open_q == '0)) fetched_q <= 1'b1;
  end

  a_nothing_kept_after_fetch :
  assert property (ptr_start && fetched_q |=> !ahead_valid);

  // A half with a chunk in flight keeps it until every entry has landed, whatever is dropped.
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_half_held_in_flight :
    assert property (half_claimed[h] && !half_filled[h] && !clear |=> half_claimed[h]);
  end

  // Not for the simulator's own use: these points are seen in the loader's unit tests.
  c_two_open :
  cover property (open_q == 2'd2);

  c_hit :
  cover property (ahead_hit);

  c_hit_spans :
  cover property (ahead_hit && ahead_spans);

  c_read_ahead_in_hit :
  cover property (hit_job_q && ptr_run_valid && ptr_run_ready);

endmodule

bind cmb_dma_eload cmb_dma_eload_chk #(
    .PE_BANKS(PE_BANKS)
) u_cmb_dma_eload_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .start       (start),
    .start_tag   (job.tag),
    .depthwise   (depthwise),
    .chan_major  (chan_major),
    .job_ready   (job_ready),
    .busy        (busy),
    .done_valid  (done_valid),
    .done_ready  (done_ready),
    .done        (done),
    .pe_wr_valid (pe_wr_valid),
    .pe_wr_ready (pe_wr_ready),
    .pe_wr_addr  (pe_wr_addr),
    .pe_wr_region(pe_wr_region),
    .pe_words    (pe_words),
    .pe_loaded   (pe_loaded),
    .region_base (u_scatter.region_base_q),
    .region_words(u_scatter.region_words_q),
    .command_fetch(command_fetch),
    .ptr_start   (ptr_start),
    .ptr_busy    (ptr_busy),
    .ptr_ar_valid(ptr_ar_valid),
    .ptr_run_valid(u_ptr.run_valid),
    .ptr_run_ready(u_ptr.run_ready),
    .ptr_run_beat (u_ptr.run_beat),
    .ptr_run_beats(u_ptr.prod_count),
    .ahead_hit   (u_ptr.decide && u_ptr.hit),
    .ahead_half  (u_ptr.front),
    .ahead_spans (!u_ptr.fits),
    .ahead_valid (|u_ptr.kept_q),
    .ptr_queue   (u_ptr.want_ok),
    .ptr_queued  (u_ptr.queued),
    .run_half    (u_ptr.prod_half),
    .half_claimed(u_ptr.claimed_q),
    .half_filled (u_ptr.filled_q)
);
