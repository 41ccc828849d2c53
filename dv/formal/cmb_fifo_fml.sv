// Formal wrapper of the synchronous FIFO against a shift-register copy of its contents.
module cmb_fifo_fml #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  cmb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE QUEUE
  // Entries enter at the top and the head is entry zero.
  logic [  DEPTH-1:0][WIDTH-1:0] queue_q;
  logic [COUNT_W-1:0]            level_q;
  logic                          push;
  logic                          pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + COUNT_W'(push) - COUNT_W'(pop);
      for (int i = 0; i < DEPTH; i++) begin
        if (pop) begin
          queue_q[i] <= (i + 1 < DEPTH) ? queue_q[i+1] : queue_q[i];
        end
        if (push && (COUNT_W'(i) == level_q - COUNT_W'(pop))) begin
          queue_q[i] <= in_data;
        end
      end
    end
  end

  // NO OVERFLOW OR UNDERFLOW
  always_comb begin
    if (rst_n && started_q) begin
      assert (level_q <= COUNT_W'(DEPTH));
      assert (count == level_q);
      assert (in_ready == (level_q != COUNT_W'(DEPTH)));
      assert (out_valid == (level_q != '0));
      if (out_valid) assert (out_data == queue_q[0]);
    end
  end

endmodule
