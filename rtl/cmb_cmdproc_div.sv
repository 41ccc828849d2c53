// Restoring unsigned divider that produces one quotient bit per cycle.
module cmb_cmdproc_div #(
    parameter int WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [WIDTH-1:0] dividend,
    input  logic [WIDTH-1:0] divisor,
    output logic             done,      // quotient and remainder hold until the next start
    output logic [WIDTH-1:0] quotient,
    output logic [WIDTH-1:0] remainder
);

  localparam int COUNT_W = $clog2(WIDTH + 1);
  localparam logic [COUNT_W-1:0] STEPS = COUNT_W'(WIDTH);

  logic [COUNT_W-1:0] count_q;
  logic               running_q;
  logic [  WIDTH-1:0] divisor_q;
  logic [  WIDTH-1:0] quotient_q;
  logic [  WIDTH-1:0] remainder_q;
  logic [    WIDTH:0] shifted;
  logic [    WIDTH:0] trial;

  // One step shifts the next dividend bit out of the quotient register into the remainder.
  assign shifted = {remainder_q, quotient_q[WIDTH-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  // STEP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      running_q   <= 1'b0;
      done        <= 1'b0;
      divisor_q   <= '0;
      quotient_q  <= '0;
      remainder_q <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        count_q     <= STEPS;
        running_q   <= 1'b1;
        divisor_q   <= divisor;
        quotient_q  <= dividend;
        remainder_q <= '0;
      end else if (running_q) begin
        if (!trial[WIDTH]) begin
          remainder_q <= trial[WIDTH-1:0];
          quotient_q  <= {quotient_q[WIDTH-2:0], 1'b1};
        end else begin
          remainder_q <= shifted[WIDTH-1:0];
          quotient_q  <= {quotient_q[WIDTH-2:0], 1'b0};
        end
        count_q <= count_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          running_q <= 1'b0;
          done      <= 1'b1;
        end
      end
    end
  end

  assign quotient  = quotient_q;
  assign remainder = remainder_q;

endmodule
