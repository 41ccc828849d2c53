// Accumulator read port model: sums from the testbench memory two cycles after each request.
module fire_acc_model #(
    parameter int NUM_PE = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic             [1:0] fire_ready,
    input logic             [1:0] clear_half,
    input logic      [NUM_PE-1:0] read_clear,
          cmb_acc_rd_if.acc       acc_rd
);

  import cmb_pkg::*;
  import fire_tb_pkg::*;

  logic [1:0][NUM_PE-1:0]             valid_q;
  logic [1:0][NUM_PE-1:0]             half_q;
  logic [1:0][NUM_PE-1:0][       3:0] bank_q;
  logic [1:0][NUM_PE-1:0][ACC_AW-1:0] addr_q;
  logic [1:0][NUM_PE-1:0]             clear_q;
  logic [NUM_PE-1:0]                  zero_q;  // the word returned in the cycle before is zeroed
  logic [NUM_PE-1:0]                  zero_half_q;
  logic [NUM_PE-1:0][       3:0]      zero_bank_q;
  logic [NUM_PE-1:0][ACC_AW-1:0]      zero_addr_q;
  logic [1:0][1:0]                    ready_q;  // readiness one and two cycles before

  int                                 read_count[ACC_BANKS][32];  // PE 0 reads since the last clear
  int                                 reads;

  function automatic void clear_reads();
    for (int i = 0; i < ACC_BANKS * 32; i++) read_count[i/32][i%32] = 0;
    reads = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], acc_rd.valid};
      if (acc_rd.valid[0]) begin
        // A clearing read of banks 0 to 5 pauses with the readiness, which fire registers before
        // its read issue.
        if (read_clear[0] ? (!ready_q[1][acc_rd.half[0]] && (acc_rd.bank[0] < 4'd6))
                          : !fire_ready[acc_rd.half[0]]) begin
          fail($sformatf("accumulator read of half %0d without fire_ready", acc_rd.half[0]));
        end
        if (acc_rd.bank[0] >= 4'(ACC_BANKS) || acc_rd.addr[0] >= 5'(ACC_DEPTH)) begin
          fail(
              $sformatf(
              "accumulator read outside the half: bank %0d word %0d", acc_rd.bank[0], acc_rd.addr[0]
              ));
        end else begin
          read_count[acc_rd.bank[0]][acc_rd.addr[0]]++;
        end
        reads++;
      end
    end
    half_q <= {half_q[0], acc_rd.half};
    bank_q <= {bank_q[0], acc_rd.bank};
    addr_q <= {addr_q[0], acc_rd.addr};
    clear_q <= {clear_q[0], acc_rd.valid & read_clear};
    ready_q <= {ready_q[0], fire_ready};
    zero_q      <= rst_n ? clear_q[1] : '0;
    zero_half_q <= half_q[1];
    zero_bank_q <= bank_q[1];
    zero_addr_q <= addr_q[1];
  end

  // A cleared half has its valid bits cleared at once, and a read still in flight then returns
  // zeros. A clearing read zeroes its word a cycle after its data has gone back, so that the
  // zeroing never meets fire's sampling of the data at the same edge.
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PE; p++) begin
      if (rst_n && zero_q[p] && (zero_bank_q[p] < 4'(ACC_BANKS))) begin
        for (int k = 0; k < LANES; k++) begin
          acc_sum[zero_half_q[p]][p][zero_bank_q[p]][zero_addr_q[p]][k] = 0;
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      if (rst_n && clear_half[h]) begin
        for (int i = 0; i < MAX_PE * ACC_BANKS * 32; i++) begin
          for (int k = 0; k < LANES; k++) begin
            acc_sum[h][i/(ACC_BANKS*32)][(i/32)%ACC_BANKS][i%32][k] = 0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      acc_rd.rvalid[p] = valid_q[1][p];
      for (int k = 0; k < LANES; k++) begin
        if (valid_q[1][p] && bank_q[1][p] < 4'(ACC_BANKS)) begin
          acc_rd.rdata[p][k] = acc_sum[half_q[1][p]][p][bank_q[1][p]][addr_q[1][p]][k];
        end else begin
          acc_rd.rdata[p][k] = 'x;
        end
      end
    end
  end

endmodule
