// Formal wrapper of the round-robin arbiter: one grant to a requester, and no request left waiting.
module cmb_rr_arb_fml #(
    parameter int NUM_REQ = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_REQ-1:0] req,
    input logic               advance
);

  localparam int WAIT_W = $clog2(NUM_REQ + 1);

  logic [NUM_REQ-1:0] grant;

  cmb_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REQUESTERS
  // A requester holds its request until it is granted in a cycle that advances.
  logic [NUM_REQ-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= req & ~(advance ? grant : '0);
    end
  end

  always_comb begin
    if (rst_n) assume ((req & held_q) == held_q);
  end

  // WAITING
  // Grants that pass over a held request are counted, and fewer than NUM_REQ may pass.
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

  // GRANTS
  always_comb begin
    if (rst_n && started_q) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req) == '0);
      assert ((req != '0) == (grant != '0));
      for (int i = 0; i < NUM_REQ; i++) begin
        assert (passed_q[i] < WAIT_W'(NUM_REQ));
      end
    end
  end

endmodule
