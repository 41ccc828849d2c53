// Flop-array RAM with one write port and one read port.
module cmb_ram_1r1w #(
    parameter  int WIDTH           = 32,
    parameter  int DEPTH           = 16,
    parameter  bit REGISTERED_READ = 1'b0,
    localparam int ADDR_W          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,     // loads rdata when the read is registered
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_word;

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // READ
  // An address past a depth that is not a power of two reads as zero, so that simulation and
  // the netlist agree.
  if (DEPTH == (1 << ADDR_W)) begin : g_full_range
    assign read_word = mem[raddr];
  end else begin : g_part_range
    assign read_word = (32'(raddr) < DEPTH) ? mem[raddr] : '0;
  end

  // Both forms return the word as it was before a write in the same cycle.
  if (REGISTERED_READ) begin : g_registered

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= read_word;
      end
    end

  end else begin : g_combinational

    assign rdata = read_word;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_re;  // the read enable matters only when registered
    assign unused_re = re;
    // verilator lint_on UNUSEDSIGNAL

  end

endmodule
