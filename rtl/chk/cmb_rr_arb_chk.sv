// Assertions of the round-robin arbiter.
module cmb_rr_arb_chk #(
    parameter int NUM_REQ = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_REQ-1:0] req,
    input logic               advance,
    input logic [NUM_REQ-1:0] grant
);

  localparam int WAIT_W = $clog2(NUM_REQ + 1);

  // GRANTS
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

  // NO REQUEST LEFT WAITING
  // Grants that pass over a waiting request are counted, and fewer than NUM_REQ may pass. A
  // request withdrawn before its grant starts the count again.
  logic [NUM_REQ-1:0][WAIT_W-1:0] passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < NUM_REQ; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          passed_q[i] <= '0;
        end else if (advance && (grant != '0)) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_req
    a_no_grant_lost :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] < WAIT_W'(NUM_REQ));
  end

endmodule

bind cmb_rr_arb cmb_rr_arb_chk #(.NUM_REQ(NUM_REQ)) u_cmb_rr_arb_chk (.*);
