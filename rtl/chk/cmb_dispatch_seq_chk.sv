// Assertions of the dispatcher job sequence on the layer fields it reads.
module cmb_dispatch_seq_chk (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         flush,
    input logic                                                         busy,
    input cmb_pkg::cmb_desc_t                                           desc,
    input cmb_pkg::cmb_geom_t                                           geom,
    input logic                                                         setup,
    input logic               [$bits(cmb_dispatch_pkg::disp_job_t)-1:0] job_info
);

  // RESET OF THE LAST EDGE
  // After a reset of one cycle the disable clause is open again at the next edge, where the
  // values of the cycle before are still those from before the reset. Properties that look a
  // cycle back therefore take this term in their antecedents.
  logic rst_n_q;  // rst_n at the last edge

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // LAYER FIELDS
  // Set-up and the sweeps read the descriptor and geometry from the set-up phase until the job
  // leaves the sequence. The engines behind it work on their own copies.
  a_layer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_q && busy && $past(
      busy
  ) && !flush) |-> ($stable(
      desc
  ) && $stable(
      geom
  )));

  // The engines read the job record while their job runs, so it changes only from set-up.
  a_job_info_at_setup :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_q && !$past(
      setup
  )) |-> $stable(
      job_info
  ));

endmodule

bind cmb_dispatch_seq cmb_dispatch_seq_chk u_cmb_dispatch_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .busy((phase_q != PH_IDLE) && (phase_q != PH_DRAIN)),
    .desc(desc),
    .geom(geom),
    .setup(phase_q == PH_SETUP),
    .job_info(job_info)
);
