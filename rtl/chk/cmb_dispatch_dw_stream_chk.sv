// Assertions of a depthwise event stream: reads within the loaded words, credits and job order.
module cmb_dispatch_dw_stream_chk (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       flush,
  input logic                       running,  // between the job's start and its token
  input logic                       rd_valid,
  input logic                       rd_ready,
  input logic [cmb_pkg::EVT_AW-1:0] rd_addr,
  input logic                       buffer_b,
  input logic [cmb_pkg::EVT_AW-1:0] loaded_words,
  input logic [cmb_pkg::EVT_AW-2:0] region_base,
  input logic                       loaded,
  input logic                       push,
  input logic                       push_ready,
  input logic                       item_valid,
  input cmb_pkg::cmb_issue_t        item,
  input logic [1:0]                 item_halves,
  input logic [3:0]                 item_macs,
  input logic                       item_load,  // stage 4 takes stage 3
  input logic                       row_token,
  input logic [2:0]                 row_ok,
  input logic [2:0]                 row_half,
  input logic [2:0][cmb_dispatch_pkg::LOCAL_W-1:0] row_local,
  input logic                       issue,
  input logic [1:0]                 sent,
  input logic [1:0][7:0]            fired_rows
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // BANK READS
  // A request names a word of the job's region that the loader has already written. The
  // region's count only grows while a job reads it, and stops once the half is loaded, so the
  // next load of the half never starts under a running stream.
  logic [cmb_pkg::EVT_AW-1:0] rd_offset;

  assign rd_offset = {1'b0, rd_addr[cmb_pkg::EVT_AW-2:0]} - {1'b0, region_base};

  a_read_written :
  assert property (rd_valid |-> (rd_addr[cmb_pkg::EVT_AW-1] == buffer_b)
                                && (rd_addr[cmb_pkg::EVT_AW-2:0] >= region_base)
                                && (rd_offset < loaded_words));

  a_read_held :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_addr));

  a_count_grows :
  assert property (rst_n_q && running && $past(running) |-> loaded_words >= $past(loaded_words));

  a_loaded_stable :
  assert property (rst_n_q && running && $past(running && loaded)
    |-> loaded && $stable(loaded_words));

  // The credit count leaves room in the word buffer for every return.
  a_return_room :
  assert property (push |-> push_ready);

  // ISSUE STAGE
  // The item register has no reset. The hazard test and the issue read it only while its stage
  // is valid.
  a_item_valid_known :
  assert property (!$isunknown(item_valid));

  a_item_known :
  assert property (item_valid |-> !$isunknown({item, item_halves, item_macs}));

  // ROW RELEASE
  // The highest row of each half that the staged event reaches, kept from stage 3. An event
  // enters a half whose token this PE has sent only below fire's count of cleared rows there,
  // and in rows 0 and 1 only, whose banks fire keeps free of reads meanwhile. It waits otherwise.
  logic [1:0][7:0] top;  // highest row plus one, zero for no row
  logic [1:0][7:0] top_q;
  logic [1:0]      unfired;

  always_comb begin
    top = '0;
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 3; k++) begin
        if (!row_token && row_ok[k] && (row_half[k] == 1'(h))
            && (8'(row_local[k]) + 8'd1 > top[h])) begin
          top[h] = 8'(row_local[k]) + 8'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_load) top_q <= top;
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign unfired[h] = item_halves[h] && sent[h]
        && ((top_q[h] > fired_rows[h]) || (top_q[h] > 8'd2));
  end

  a_issue_below_fired :
  assert property (issue && !item.token |-> (unfired == '0));

  a_hold_at_fired :
  assert property (item_valid && !item.token && (unfired != '0) |-> !issue);

endmodule

bind cmb_dispatch_dw_stream cmb_dispatch_dw_stream_chk u_cmb_dispatch_dw_stream_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .running     (state_q == ST_RUN),
  .rd_valid    (rd_valid),
  .rd_ready    (rd_ready),
  .rd_addr     (rd_addr),
  .buffer_b    (job_q.buffer_b),
  .loaded_words(loaded_words_q),
  .region_base (region_base_q),
  .loaded      (loaded_q),
  .push        (push),
  .push_ready  (u_words.in_ready),
  .item_valid  (s4_valid_q),
  .item        (s4_q),
  .item_halves (s4_halves_q),
  .item_macs   (s4_macs_q),
  .item_load   (s3_valid_q && s4_ready),
  .row_token   (s3_q.token),
  .row_ok      (s3_q.row_ok),
  .row_half    (s3_q.row_half),
  .row_local   (s3_q.row_local),
  .issue       (fire),
  .sent        (sent),
  .fired_rows  (fired_rows)
);
