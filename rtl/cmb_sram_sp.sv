// Single-port SRAM wrapper over the PDK macros, with a flop array for other sizes.
module cmb_sram_sp #(
    parameter  int WIDTH  = 256,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // from the last read, held
);

  localparam int MACRO_DEPTH = 256;
  localparam int WIDE_BITS = 256;
  localparam int NARROW_BITS = 32;

  if ((DEPTH == MACRO_DEPTH) && (WIDTH == WIDE_BITS)) begin : g_macro_256

    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else if ((DEPTH == MACRO_DEPTH) && (WIDTH == WIDE_BITS + NARROW_BITS)) begin : g_macro_288

    fakeram7_256x256 u_ram_low (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata[WIDE_BITS-1:0]),
        .rd_out (rdata[WIDE_BITS-1:0])
    );

    fakeram7_256x32 u_ram_high (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata[WIDTH-1:WIDE_BITS]),
        .rd_out (rdata[WIDTH-1:WIDE_BITS])
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= mem[addr];
      end
    end

  end

endmodule
