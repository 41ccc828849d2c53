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

  // LAYER FIELDS
  // Set-up and the sweeps read the descriptor and geometry from the set-up phase until the job
  // leaves the sequence. The engines behind it work on their own copies.
  a_layer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && $past(
      busy
  ) && !flush) |-> ($stable(
      desc
  ) && $stable(
      geom
  )));

  // The engines read the job record while their job runs, so it changes only from set-up.
  a_job_info_at_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(setup) |-> $stable(job_info));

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
