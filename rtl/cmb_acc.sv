// Accumulator of one PE: two halves of nine banks by four lane slices, with the fire read port.
module cmb_acc
  import cmb_pkg::*;
#(
  parameter  int DEPTH     = cmb_pkg::ACC_DEPTH,
  parameter  int PRODUCT_W = 16,
  localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic flush_out,  // a cycle ahead of flush, for the registers read outside the array

  // UPDATES
  input logic [ACC_BANKS-1:0][LANES-1:0]                upd_valid,
  input logic [ACC_BANKS-1:0]                           upd_half,
  input logic [ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] upd_addr,
  input logic [ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] upd_product,
  input logic [          1:0]                           upd_retire,
  input logic                                           upd_token,
  input logic                                           upd_token_half,

  // HAZARD
  input  logic [1:0] clear_half,
  input  logic       read_clear,  // fire's reads clear the words they read
  output logic [1:0] retire,
  output logic       token,
  output logic       token_half,

  // FIRE READ
  input  logic                         rd_valid,
  input  logic                         rd_half,
  input  logic [       3:0]            rd_bank,
  input  logic [ACC_AW-1:0]            rd_addr,
  output logic                         rd_rvalid,
  output logic [ LANES-1:0][SUM_W-1:0] rd_data
);

  if ((DEPTH < 1) || (DEPTH > (1 << ACC_AW))) begin : g_depth_check
    $error("DEPTH must lie between 1 and 2^ACC_AW");
  end

  // Addresses reach the depth of the slices only, and the checkers hold them below it.
  if (ADDR_W < ACC_AW) begin : g_narrow
    logic unused_addr_bits;
    assign unused_addr_bits = ^{rd_addr[ACC_AW-1:ADDR_W], upd_addr};
  end

  // OPERATION PIPELINE
  // Every slice writes in the same stage, so retire and tokens follow the operation two cycles on.
  logic [1:0] add_retire_q;
  logic       add_token_q;
  logic       add_token_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      add_retire_q     <= '0;
      add_token_q      <= 1'b0;
      add_token_half_q <= 1'b0;
    end else begin
      add_retire_q     <= upd_retire;
      add_token_q      <= upd_token;
      add_token_half_q <= upd_token_half;
    end
  end

  // The outputs clear at both flushes, so that nothing in flight at the unit's flush reaches
  // the dispatcher or fire while the slices still drain it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush_out || flush) begin
      retire     <= '0;
      token      <= 1'b0;
      token_half <= 1'b0;
    end else begin
      retire     <= add_retire_q;
      token      <= add_token_q;
      token_half <= add_token_half_q;
    end
  end

  // CLEAR AND FIRE REQUEST
  // Both are registered per bank, so that each copy reaches the four slices of its bank only.
  // Synthesis keeps the copies apart, where it would otherwise join them. The half clear is
  // registered before it fans out to the valid bits. The dispatcher needs far more than this
  // cycle to bring a new update of the half to the read stage. The word decode of a clearing
  // read is made once per bank and shared by its slices.
  logic fire_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fire_valid_q <= 1'b0;
    end else begin
      fire_valid_q <= rd_valid;
    end
  end

  // SLICES
  logic [ACC_BANKS-1:0]                       fire_read;
  logic [ACC_BANKS-1:0][LANES-1:0][SUM_W-1:0] fire_word;

  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_bank

    (* keep *) logic [       1:0] clear_half_q;
    (* keep *) logic              fire_read_q;
    (* keep *) logic              fire_clear_q;
    (* keep *) logic              fire_half_q;
    (* keep *) logic [ADDR_W-1:0] fire_addr_q;
    logic [1:0][DEPTH-1:0]        clear_word;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        clear_half_q <= '0;
        fire_read_q  <= 1'b0;
        fire_clear_q <= 1'b0;
      end else begin
        clear_half_q <= clear_half;
        fire_read_q  <= rd_valid && (rd_bank == 4'(b));
        fire_clear_q <= rd_valid && (rd_bank == 4'(b)) && read_clear;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid) begin
        fire_half_q <= rd_half;
        fire_addr_q <= rd_addr[ADDR_W-1:0];
      end
    end

    assign fire_read[b] = fire_read_q;

    // The slices read the word in this cycle and the clear takes effect at its end.
    always_comb begin
      for (int h = 0; h < 2; h++) begin
        for (int a = 0; a < DEPTH; a++) begin
          clear_word[h][a] = clear_half_q[h]
              || (fire_clear_q && (fire_half_q == 1'(h)) && (fire_addr_q == ADDR_W'(a)));
        end
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane

      cmb_acc_slice #(
        .DEPTH    (DEPTH),
        .PRODUCT_W(PRODUCT_W)
      ) u_slice (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .upd_valid  (upd_valid[b][l]),
        .upd_half   (upd_half[b]),
        .upd_addr   (upd_addr[b][l][ADDR_W-1:0]),
        .upd_product(upd_product[b][l]),
        .clear_word (clear_word),
        .fire_read  (fire_read_q),
        .fire_half  (fire_half_q),
        .fire_addr  (fire_addr_q),
        .fire_word  (fire_word[b][l])
      );

    end
  end

  // FIRE DATA
  logic [LANES-1:0][SUM_W-1:0] fire_data;

  always_comb begin
    fire_data = '0;
    for (int b = 0; b < ACC_BANKS; b++) begin
      if (fire_read[b]) begin
        fire_data = fire_data | fire_word[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_out || flush) begin
      rd_rvalid <= 1'b0;
    end else begin
      rd_rvalid <= fire_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_valid_q) begin
      rd_data <= fire_data;
    end
  end

endmodule
