// Assertions of dense ingest: beat handshakes, throughput and the packed events.
module cmb_ingest_chk
  import cmb_pkg::cmb_event_t, cmb_pkg::EVT_BANK_W, cmb_pkg::EVT_AW, cmb_pkg::EVT_WORD_W;
#(
    parameter int LANES   = 16,
    parameter int COUNT_W = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        beat_valid,
    input logic                        beat_ready,
    input logic                        pack_valid,
    input logic                        pack_ready,
    input cmb_event_t [     LANES-1:0] pack_event,
    input logic       [   COUNT_W-1:0] pack_count,
    input logic                        wr_valid,
    input logic                        wr_ready,
    input logic       [EVT_BANK_W-1:0] wr_bank,
    input logic       [    EVT_AW-1:0] wr_addr,
    input logic       [EVT_WORD_W-1:0] wr_wdata,
    input logic                        odd_valid,
    input logic                        odd_ready,
    input logic       [EVT_BANK_W-1:0] odd_bank,
    input logic       [    EVT_AW-1:0] odd_addr,
    input logic       [EVT_WORD_W-1:0] odd_wdata
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // A beat is taken in every cycle in which the buffer writer takes the packed events ahead of it.
  a_beat_rate :
  assert property (!pack_valid || pack_ready |-> beat_ready);

  a_pack_count :
  assert property (pack_valid |-> (int'(pack_count) <= LANES));

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_pack_event :
    assert property (pack_valid && (COUNT_W'(k) < pack_count) |-> (pack_event[k].value != '0));
  end

  // A word offered to its bank is held until taken, through an error stop too. Only a flush or
  // reset withdraws it.
  a_wr_held :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable({wr_bank, wr_addr, wr_wdata}));

  a_wr_first :
  assert property (wr_valid |-> (wr_wdata[31:0] != '0));

  a_odd_held :
  assert property (odd_valid && !odd_ready |=> odd_valid && $stable({odd_bank, odd_addr, odd_wdata}));

  a_odd_first :
  assert property (odd_valid |-> (odd_wdata[31:0] != '0));

  // Never the same word on both ports
  a_ports_apart :
  assert property (wr_valid && odd_valid |-> ({wr_bank, wr_addr} != {odd_bank, odd_addr}));

  // Not for the simulator's own use: a full beat of events is seen in the DMA unit test.
  c_full_beat :
  cover property (pack_valid && (int'(pack_count) == LANES));

  c_two_words :
  cover property (wr_valid && wr_ready && odd_valid && odd_ready);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_chk;
  assign unused_chk = beat_valid;
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind cmb_ingest cmb_ingest_chk #(
    .LANES  (BEAT_BYTES),
    .COUNT_W(COUNT_W)
) u_cmb_ingest_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .beat_valid(dense.valid),
    .beat_ready(dense.ready),
    .pack_valid(pack_valid_q),
    .pack_ready(pack_ready),
    .pack_event(pack_event_q),
    .pack_count(pack_count_q),
    .wr_valid  (even_wr.valid),
    .wr_ready  (even_wr.ready),
    .wr_bank   (even_wr.bank),
    .wr_addr   (even_wr.addr),
    .wr_wdata  (even_wr.wdata),
    .odd_valid (odd_wr.valid),
    .odd_ready (odd_wr.ready),
    .odd_bank  (odd_wr.bank),
    .odd_addr  (odd_wr.addr),
    .odd_wdata (odd_wr.wdata)
);
