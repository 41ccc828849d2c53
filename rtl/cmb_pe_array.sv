// PE array: every PE with its own accumulator.
module cmb_pe_array #(
  parameter int NUM_PE    = cmb_pkg::NUM_PE,
  parameter int ACC_DEPTH = cmb_pkg::ACC_DEPTH
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
        cmb_pe_if.pe      pe,
        cmb_acc_rd_if.acc acc_rd,
        cmb_hazard_if.acc hazard
);

  import cmb_pkg::*;

  localparam int PRODUCT_W = 16;  // signed 8 x 8

  logic [NUM_PE-1:0][ACC_BANKS-1:0][LANES-1:0]                upd_valid;
  logic [NUM_PE-1:0][ACC_BANKS-1:0]                           upd_half;
  logic [NUM_PE-1:0][ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] upd_addr;
  logic [NUM_PE-1:0][ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] upd_product;
  logic [NUM_PE-1:0][          1:0]                           upd_retire;
  logic [NUM_PE-1:0]                                          upd_token;
  logic [NUM_PE-1:0]                                          upd_token_half;

  logic [NUM_PE-1:0][          1:0]                           retire;
  logic [NUM_PE-1:0]                                          token;
  logic [NUM_PE-1:0]                                          token_half;
  logic [NUM_PE-1:0]                                          rd_rvalid;
  logic [NUM_PE-1:0][    LANES-1:0][SUM_W-1:0]                rd_data;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PE-1:0]                                          flush_pe;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe

    // FLUSH COPY
    // Each PE and its accumulator take the flush from a register of their own, because a single
    // net would reach every accumulator slice. The copy acts a cycle after the unit's flush, so the
    // array takes no operation, read or release in that cycle, and the outputs to the dispatcher
    // and fire are cleared by the unit's flush as well.
    (* keep *) logic flush_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_q <= 1'b0;
      end else begin
        flush_q <= flush;
      end
    end

    assign flush_pe[p] = flush_q;

    cmb_pe #(
      .PRODUCT_W(PRODUCT_W)
    ) u_pe (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush_q),
      .in_valid      (pe.valid[p]),
      .in_token      (pe.token[p]),
      .in_token_half (pe.token_half[p]),
      .in_op         (pe.op[p]),
      .in_weight     (pe.weight[p]),
      .in_value      (pe.value[p]),
      .upd_valid     (upd_valid[p]),
      .upd_half      (upd_half[p]),
      .upd_addr      (upd_addr[p]),
      .upd_product   (upd_product[p]),
      .upd_retire    (upd_retire[p]),
      .upd_token     (upd_token[p]),
      .upd_token_half(upd_token_half[p])
    );

    cmb_acc #(
      .DEPTH    (ACC_DEPTH),
      .PRODUCT_W(PRODUCT_W)
    ) u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush_q),
      .flush_out     (flush),
      .upd_valid     (upd_valid[p]),
      .upd_half      (upd_half[p]),
      .upd_addr      (upd_addr[p]),
      .upd_product   (upd_product[p]),
      .upd_retire    (upd_retire[p]),
      .upd_token     (upd_token[p]),
      .upd_token_half(upd_token_half[p]),
      .clear_half    (hazard.clear_half),
      .read_clear    (hazard.read_clear[p]),
      .retire        (retire[p]),
      .token         (token[p]),
      .token_half    (token_half[p]),
      .rd_valid      (acc_rd.valid[p]),
      .rd_half       (acc_rd.half[p]),
      .rd_bank       (acc_rd.bank[p]),
      .rd_addr       (acc_rd.addr[p]),
      .rd_rvalid     (rd_rvalid[p]),
      .rd_data       (rd_data[p])
    );

  end

  // HAZARD AND FIRE OUTPUTS
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        hazard.retire[h][p] = retire[p][h];
      end
    end
  end

  assign hazard.token      = token;
  assign hazard.token_half = token_half;
  assign acc_rd.rvalid     = rd_rvalid;
  assign acc_rd.rdata      = rd_data;

endmodule
