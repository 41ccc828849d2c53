// Behavioural model of the 256 x 256 single-port SRAM macro.
module fakeram7_256x256 #(
    localparam int BITS   = 256,
    localparam int WORDS  = 256,
    localparam int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];  // no initial value, so unwritten words read X

  // ACCESS
  // An access with an unknown control or address is made unknown. A read then gives X, and a write
  // spoils its word, or every word when the address itself is unknown.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ((ce_in === 1'b1) && (we_in === 1'b0)) begin
        rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
      end else begin
        if ((ce_in !== 1'b1) || (we_in !== 1'b1)) begin
          rd_out <= 'x;
        end
        if ($isunknown(addr_in)) begin
          for (int i = 0; i < WORDS; i++) begin
            mem[i] <= 'x;
          end
        end else begin
          mem[addr_in] <= ((ce_in === 1'b1) && (we_in === 1'b1)) ? wd_in : 'x;
        end
      end
    end
  end

endmodule
