// Formal wrapper of the accumulator half interlocks against a count of every operation and token.
module cmb_dispatch_hazard_fml
  import cmb_dispatch_pkg::*;
#(
    parameter int NUM_PE = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [       1:0][TAKE_W-1:0] take,
    input logic                          token_issue,
    input logic                          token_half,
    input logic [NUM_PE-1:0]             token_pes,
    input logic                          reopen,
    input logic                          reopen_half,
    input logic [       1:0][NUM_PE-1:0] retire,
    input logic [NUM_PE-1:0]             token_arrive,
    input logic [NUM_PE-1:0]             token_arrive_half,
    input logic [       1:0]             release_half
);

  localparam int COUNT_W = PENDING_W + 1;
  localparam int MAX_TAKE = cmb_pkg::EVT_PER_WORD * NUM_PE;

  logic [1:0]                busy;
  logic [1:0]                fire_ready;
  logic [1:0][PENDING_W-1:0] pending;

  cmb_dispatch_hazard #(
      .NUM_PE(NUM_PE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .take             (take),
      .token_issue      (token_issue),
      .token_half       (token_half),
      .token_pes        (token_pes),
      .reopen           (reopen),
      .reopen_half      (reopen_half),
      .busy             (busy),
      .retire           (retire),
      .token_arrive     (token_arrive),
      .token_arrive_half(token_arrive_half),
      .release_half     (release_half),
      .fire_ready       (fire_ready),
      .pending          (pending)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The counts clear a cycle after the flush, so the cycle after it stays idle.
  logic after_flush_q = 1'b0;

  always_ff @(posedge clk) begin
    after_flush_q <= flush;
  end

  function automatic logic [COUNT_W-1:0] count_pes(logic [NUM_PE-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      total = total + COUNT_W'(bits[p]);
    end
    return total;
  endfunction

  // REFERENCE COUNTS
  // Operations taken and not retired, tokens sent and not back, and the token that a reopened
  // weight block still has to send, per half. In depthwise mode each PE queues its token on its
  // own and the half takes the token once all have, so a token can come back before the half
  // holds it. Streamed weight blocks do not run in that mode.
  logic [1:0][COUNT_W-1:0] in_flight_q;
  logic [1:0][COUNT_W-1:0] retired_q;  // retires of the last cycle, which the count still holds
  logic [1:0][ NUM_PE-1:0] owed_q;
  logic [1:0][ NUM_PE-1:0] early_q;
  logic [1:0]              issued_q;
  logic [1:0]              awaiting_q;
  logic [1:0]              was_ready_q;  // ready since the half's token, so fire may have taken it
  logic [1:0][ NUM_PE-1:0] arrive;
  logic [1:0]              issue;
  logic [1:0]              reopen_of;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      arrive[h]    = token_arrive & ~(token_arrive_half ^{NUM_PE{1'(h)}});
      issue[h]     = token_issue && (token_half == 1'(h));
      reopen_of[h] = reopen && (reopen_half == 1'(h));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight_q <= '0;
      retired_q   <= '0;
      owed_q      <= '0;
      early_q     <= '0;
      issued_q    <= '0;
      awaiting_q  <= '0;
      was_ready_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        in_flight_q[h] <= in_flight_q[h] + COUNT_W'(take[h]) - count_pes(retire[h]);
        retired_q[h]   <= count_pes(retire[h]);
        owed_q[h] <= issue[h] ? (token_pes & ~(early_q[h] | arrive[h])) : (owed_q[h] & ~arrive[h]);
        early_q[h]     <= (issue[h] || reopen_of[h]) ? '0
                          : (early_q[h] | (!issued_q[h] ? arrive[h] : '0));
        issued_q[h] <= issue[h] || (issued_q[h] && !release_half[h]);
        awaiting_q[h] <= !issue[h] && (reopen_of[h] || awaiting_q[h]);
        was_ready_q[h] <= !release_half[h] && !issue[h] && (was_ready_q[h] || fire_ready[h]);
      end
    end
  end

  // ENVIRONMENT
  // The dispatcher queues at most one word for every PE a cycle and never more than the count
  // holds, the accumulators retire only operations they were given and, once the half holds its
  // token, return only tokens they were sent, and fire and the next weight block take only a
  // ready half. Fire may release a half that was ready when it took it, even if updates of the
  // next tile have entered it since, as they do under carry tiling. A token goes to at least one
  // PE, only to a half whose tokens are back, and to a busy half only for a weight block that
  // reopened it, because every job sends one token.
  always_comb begin
    if (rst_n && !flush) begin
      for (int h = 0; h < 2; h++) begin
        assume (take[h] <= TAKE_W'(MAX_TAKE));
        assume ((in_flight_q[h] + COUNT_W'(take[h])) < COUNT_W'(1 << PENDING_W));
        assume (count_pes(retire[h]) <= in_flight_q[h]);
        if (issued_q[h]) assume ((arrive[h] & ~owed_q[h]) == '0);
        if (issue[h]) assume ((owed_q[h] == '0) && (!issued_q[h] || awaiting_q[h] || reopen_of[h]));
        if (release_half[h]) assume (fire_ready[h] || was_ready_q[h]);
        if (reopen_of[h]) assume (fire_ready[h]);
      end
      if (token_issue) assume (token_pes != '0);
      if (after_flush_q) begin
        for (int h = 0; h < 2; h++) begin
          assume ((take[h] == '0) && (retire[h] == '0));
        end
      end
    end
  end

  // FIRE ONLY AFTER EVERY OPERATION AND TOKEN
  always_comb begin
    if (rst_n && !flush && started_q) begin
      for (int h = 0; h < 2; h++) begin
        assert (busy[h] == issued_q[h]);
        if (!after_flush_q) assert (COUNT_W'(pending[h]) == in_flight_q[h] + retired_q[h]);
        if (fire_ready[h]) begin
          assert (issued_q[h]);
          assert (in_flight_q[h] == '0);
          assert (owed_q[h] == '0);
          assert (!awaiting_q[h]);
        end
      end
    end
  end

endmodule
