// Event bank write model for the two ring ports: random grants, one grant per bank and cycle.
module fire_ring_model (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic             [cmb_pkg::EVT_BANK_W-1:0] ring_bank,
    input logic             [                    2:0] ring_banks_log2,
          cmb_ebank_if.spad                           wr0,
          cmb_ebank_if.spad                           wr1
);

  import cmb_pkg::*;
  import fire_tb_pkg::*;

  logic allow0_q;
  logic allow1_q;
  logic turn_q;
  logic conflict;

  assign conflict   = wr0.valid && wr1.valid && (wr0.bank == wr1.bank);
  assign wr0.ready  = rst_n && wr0.valid && allow0_q && !(conflict && turn_q);
  assign wr1.ready  = rst_n && wr1.valid && allow1_q && !(conflict && !turn_q);
  assign wr0.rvalid = 1'b0;
  assign wr0.rdata  = '0;
  assign wr1.rvalid = 1'b0;
  assign wr1.rdata  = '0;

  function automatic void write_word(int port, logic write, logic [EVT_BANK_W-1:0] bank,
                                     logic [EVT_AW-1:0] addr, logic [EVT_WORD_W-1:0] data);
    if (!write) begin
      fail($sformatf("ring port %0d issued a read", port));
    end else if (bank < ring_bank || int'(bank) >= int'(ring_bank) + (1 << ring_banks_log2)) begin
      fail($sformatf("ring port %0d wrote bank %0d outside the ring", port, bank));
    end else if (ring_written[bank][addr]) begin
      fail($sformatf(
           "ring port %0d overwrote unfreed word at bank %0d address %0d", port, bank, addr));
    end else begin
      ring_mem[bank][addr]     = data;
      ring_written[bank][addr] = 1'b1;
      ring_occupancy++;
      if (ring_occupancy > ring_peak) ring_peak = ring_occupancy;
    end
  endfunction

  always @(posedge clk) begin
    allow0_q <= ($urandom_range(0, 99) < ring_grant_pct);
    allow1_q <= ($urandom_range(0, 99) < ring_grant_pct);
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else begin
      if (conflict) begin
        turn_q <= !turn_q;
      end
      if (wr0.valid && wr0.ready) begin
        write_word(0, wr0.write, wr0.bank, wr0.addr, wr0.wdata);
      end
      if (wr1.valid && wr1.ready) begin
        write_word(1, wr1.write, wr1.bank, wr1.addr, wr1.wdata);
      end
    end
  end

endmodule
