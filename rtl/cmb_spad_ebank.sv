// One event bank of the scratchpad: round-robin among its requesters in front of one macro.
module cmb_spad_ebank
  import cmb_pkg::*;
#(
    parameter int NUM_REQ = 9
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [   NUM_REQ-1:0]                 req,    // valid and aimed at this bank
    input  logic [   NUM_REQ-1:0]                 write,
    input  logic [   NUM_REQ-1:0][    EVT_AW-1:0] addr,
    input  logic [   NUM_REQ-1:0][EVT_WORD_W-1:0] wdata,
    output logic [   NUM_REQ-1:0]                 grant,
    output logic [EVT_WORD_W-1:0]                 rdata   // macro output, one cycle after the grant
);

  logic [   NUM_REQ-1:0] arb_grant;
  logic                  ram_ce;
  logic                  ram_we;
  logic [    EVT_AW-1:0] ram_addr;
  logic [EVT_WORD_W-1:0] ram_wdata;

  // ARBITRATION
  cmb_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(1'b1),
      .grant  (arb_grant)
  );

  // The grant is masked in reset so that no requester is accepted while the bank restarts.
  assign grant = rst_n ? arb_grant : '0;

  // MACRO INPUTS
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      ram_ce    = ram_ce | grant[r];
      ram_we    = ram_we | (grant[r] & write[r]);
      ram_addr  = ram_addr | (grant[r] ? addr[r] : '0);
      ram_wdata = ram_wdata | (grant[r] ? wdata[r] : '0);
    end
  end

  cmb_sram_sp #(
      .WIDTH(EVT_WORD_W),
      .DEPTH(EVT_DEPTH)
  ) u_sram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

endmodule
