// Assertions of the output ring: queue words are read only while their queue holds them.
module cmb_fire_ring_chk #(
    parameter int PORT_W = 64,
    parameter int REC_W  = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic [1:0]                  port_valid,
    input logic [1:0][PORT_W-1:0]      port_out,
    input logic                        rec_valid,
    input logic                        rec_pop,
    input logic [       REC_W-1:0]     rec_out,
    input cmb_pkg::cmb_seg_t           seg_rec
);

  // PORT QUEUES
  for (genvar q = 0; q < 2; q++) begin : g_port
    a_port_known :
    assert property (@(posedge clk) (rst_n && !flush && port_valid[q])
      |-> !$isunknown(port_out[q]));
  end

  // RECORD QUEUE
  a_record_known :
  assert property (@(posedge clk) (rst_n && !flush && rec_valid) |-> !$isunknown(rec_out));

  a_record_pop_valid :
  assert property (@(posedge clk) (rst_n && !flush && rec_pop) |-> rec_valid);

  a_record_hidden :
  assert property (@(posedge clk) (rst_n && !flush && !rec_valid) |-> (seg_rec == '0));

endmodule

bind cmb_fire_ring cmb_fire_ring_chk #(
    .PORT_W(PORT_W),
    .REC_W (REC_W)
) u_cmb_fire_ring_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .port_valid(port_valid),
    .port_out  (port_out),
    .rec_valid (rec_valid),
    .rec_pop   (rec_pop),
    .rec_out   (rec_out),
    .seg_rec   (seg.rec)
);
