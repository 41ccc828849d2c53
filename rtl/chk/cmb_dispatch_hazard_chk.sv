// Assertions of the accumulator half interlocks against a count of every operation and token.
module cmb_dispatch_hazard_chk
  import cmb_dispatch_pkg::*;
#(
    parameter int NUM_PE = cmb_pkg::NUM_PE
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             flush_q,  // the counts' own copy, a cycle later
    input logic [       1:0][   TAKE_W-1:0] take,
    input logic                             token_issue,
    input logic                             token_half,
    input logic [NUM_PE-1:0]                token_pes,
    input logic                             reopen,
    input logic                             reopen_half,
    input logic [       1:0]                busy,
    input logic [       1:0][   NUM_PE-1:0] retire,
    input logic [NUM_PE-1:0]                token_arrive,
    input logic [NUM_PE-1:0]                token_arrive_half,
    input logic [       1:0]                release_half,
    input logic [       1:0]                fire_ready,
    input logic [       1:0][PENDING_W-1:0] pending
);

  localparam int COUNT_W = PENDING_W + 1;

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

  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  for (genvar h = 0; h < 2; h++) begin : g_half

    // NEIGHBOURS
    // The rules that the formal proof of this unit takes as given.
    a_retire_taken :
    assert property (@(posedge clk) (rst_n && !flush) |-> count_pes(retire[h]) <= in_flight_q[h]);

    a_token_owed :
    assert property (@(posedge clk) (rst_n && !flush && issued_q[h])
      |-> (arrive[h] & ~owed_q[h]) == '0);

    a_token_when_back :
    assert property (@(posedge clk) (rst_n && !flush && issue[h])
      |-> (owed_q[h] == '0) && (token_pes != '0) && (!issued_q[h] || awaiting_q[h] || reopen_of[h]));

    // Under carry tiling the next tile's updates can enter the half while fire reads it, so the
    // half need only have been ready when fire took it.
    a_release_when_ready :
    assert property (@(posedge clk) (rst_n && !flush && release_half[h]) |-> fire_ready[h] || was_ready_q[h]);

    a_reopen_when_ready :
    assert property (@(posedge clk) (rst_n && !flush && reopen_of[h]) |-> fire_ready[h]);

    // The counts clear from their own flush copy, so nothing may be taken or retired then.
    a_idle_after_flush :
    assert property (@(posedge clk) (rst_n && flush_q) |-> (take[h] == '0) && (retire[h] == '0));

    // HALF STATE
    a_busy_from_token_to_release :
    assert property (@(posedge clk) (rst_n && !flush) |-> busy[h] == issued_q[h]);

    a_pending_counts :
    assert property (@(posedge clk) (rst_n && !flush && !flush_q)
      |-> COUNT_W'(pending[h]) == in_flight_q[h] + retired_q[h]);

    a_fire_after_all :
    assert property (@(posedge clk) (rst_n && !flush && fire_ready[h])
      |-> issued_q[h] && (in_flight_q[h] == '0) && (owed_q[h] == '0) && !awaiting_q[h]);

  end

endmodule

bind cmb_dispatch_hazard cmb_dispatch_hazard_chk #(.NUM_PE(NUM_PE)) u_cmb_dispatch_hazard_chk (.*);
