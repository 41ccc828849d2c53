// Round-robin arbiter with a one-hot grant in the request cycle.
module cmb_rr_arb #(
    parameter int NUM_REQ = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic               advance,  // the grant was taken
    output logic [NUM_REQ-1:0] grant
);

  logic [NUM_REQ-1:0] mask_q;  // requesters after the last winner
  logic [NUM_REQ-1:0] masked_req;
  logic [NUM_REQ-1:0] masked_grant;
  logic [NUM_REQ-1:0] plain_grant;
  logic [NUM_REQ-1:0] grant_and_above;

  // LOWEST REQUEST FIRST
  assign masked_req = req & mask_q;

  always_comb begin
    logic masked_seen;
    logic plain_seen;
    masked_seen  = 1'b0;
    plain_seen   = 1'b0;
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = 0; i < NUM_REQ; i++) begin
      masked_grant[i] = masked_req[i] & ~masked_seen;
      plain_grant[i]  = req[i] & ~plain_seen;
      masked_seen     = masked_seen | masked_req[i];
      plain_seen      = plain_seen | req[i];
    end
  end

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // POINTER
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NUM_REQ; i++) begin
      seen               = seen | grant[i];
      grant_and_above[i] = seen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (|req)) begin
      mask_q <= grant_and_above & ~grant;
    end
  end

endmodule
