// Weight bank read model: round-robin grants with random gaps, data two cycles after the grant.
module fire_wbank_model #(
    parameter int NUM_PE = 16
) (
    input logic           clk,
    input logic           rst_n,
          cmb_wrd_if.spad prm
);

  import cmb_pkg::*;
  import fire_tb_pkg::*;

  logic [NUM_PE-1:0]                         allow_q;
  logic [       1:0][NUM_PE-1:0]             grant_q;
  logic [       1:0][NUM_PE-1:0]             sub_q;
  logic [       1:0][NUM_PE-1:0][WGT_AW-1:0] addr_q;

  assign prm.ready = rst_n ? (prm.valid & allow_q) : '0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) begin
      allow_q[p] <= ($urandom_range(0, 99) < wgt_grant_pct);
    end
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= {grant_q[0], prm.valid & prm.ready};
    end
    sub_q  <= {sub_q[0], prm.sub};
    addr_q <= {addr_q[0], prm.addr};
  end

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      prm.rvalid[p] = grant_q[1][p];
      prm.rdata[p]  = grant_q[1][p] ? param_mem[p][sub_q[1][p]][addr_q[1][p]] : 'x;
    end
  end

endmodule
