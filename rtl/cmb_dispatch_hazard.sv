// Accumulator half interlocks: busy halves, operations in flight and end-of-tile tokens.
module cmb_dispatch_hazard
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic clk,
  input logic rst_n,
  input logic flush,

  // DISPATCH
  input  logic [       1:0][TAKE_W-1:0] take,         // PE operations that entered a queue for half h
  input  logic                          token_issue,
  input  logic                          token_half,
  input  logic [NUM_PE-1:0]             token_pes,    // PEs that will return the token
  input  logic                          reopen,       // a later weight block of a unit was taken
  input  logic                          reopen_half,
  output logic [       1:0]             busy,

  // ACCUMULATOR AND FIRE
  input  logic [       1:0][   NUM_PE-1:0] retire,
  input  logic [NUM_PE-1:0]                token_arrive,
  input  logic [NUM_PE-1:0]                token_arrive_half,
  input  logic [       1:0]                release_half,
  output logic [       1:0]                fire_ready,
  output logic [       1:0][PENDING_W-1:0] pending
);

  localparam int PE_COUNT_W = $clog2(NUM_PE + 1);

  function automatic logic [PE_COUNT_W-1:0] count_pes(logic [NUM_PE-1:0] bits);
    logic [PE_COUNT_W-1:0] total;
    total = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      total = total + PE_COUNT_W'(bits[p]);
    end
    return total;
  endfunction

  logic [1:0]                busy_q;
  logic [1:0][   NUM_PE-1:0] expected_q;
  logic [1:0][   NUM_PE-1:0] arrived_q;
  logic [1:0][PENDING_W-1:0] pending_q;
  logic [1:0][PE_COUNT_W-1:0] retired_q;
  (* keep *)logic            flush_q;  // local copy for the counts

  // The counts clear a cycle after the flush, from a register of their own, because the flush
  // net is too long to reach them in the same cycle. Nothing is taken or retired in the cycle
  // after a flush, and busy is already low, so no half reads as ready from the stale count.
  always_ff @(posedge clk) begin
    flush_q <= flush;
  end

  for (genvar h = 0; h < 2; h++) begin : g_half

    localparam logic HALF = h[0];

    // BUSY FROM TOKEN TO RELEASE
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        busy_q[h]     <= 1'b0;
        expected_q[h] <= '0;
      end else if (token_issue && (token_half == HALF)) begin
        busy_q[h]     <= 1'b1;
        expected_q[h] <= token_pes;
      end else if (release_half[h]) begin
        busy_q[h] <= 1'b0;
      end
    end

    // TOKENS BACK FROM THE ACCUMULATORS
    // A later weight block is given only once the tokens of the one before are back, so the count
    // starts again when the block is taken and the half stays unready until its own tokens return.
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        arrived_q[h] <= '0;
      end else if (reopen && (reopen_half == HALF)) begin
        arrived_q[h] <= '0;
      end else begin
        arrived_q[h] <= (release_half[h] ? '0 : arrived_q[h]) | (token_arrive & ~(token_arrive_half ^{NUM_PE{HALF}}));
      end
    end

    // OPERATIONS IN FLIGHT
    // Retires are counted one cycle before they leave the count, to keep the count of the late
    // retire strobes and the add apart. The count then holds them a cycle longer, so a half can
    // read as ready one cycle later, never earlier.
    always_ff @(posedge clk) begin
      if (!rst_n || flush_q) begin
        retired_q[h] <= '0;
        pending_q[h] <= '0;
      end else begin
        retired_q[h] <= count_pes(retire[h]);
        pending_q[h] <= pending_q[h] + PENDING_W'(take[h]) - PENDING_W'(retired_q[h]);
      end
    end

    // PEs outside the PW groups never see the token.
    assign fire_ready[h] = busy_q[h] && ((arrived_q[h] & expected_q[h]) == expected_q[h]) && (pending_q[h] == '0);

  end

  assign busy    = busy_q;
  assign pending = pending_q;

endmodule
