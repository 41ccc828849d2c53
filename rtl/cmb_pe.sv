// Processing element: four lanes of nine multipliers and the rotation onto the accumulator banks.
module cmb_pe
  import cmb_pkg::*;
#(
  parameter  int PRODUCT_W    = 16,
  localparam int GROUP_MULTS  = 3,                        // multipliers behind one value copy
  localparam int VALUE_COPIES = LANES * MULTS / GROUP_MULTS
) (
  input logic clk,
  input logic rst_n,
  input logic flush,

  // OPERATION
  input logic                                     in_valid,
  input logic                                     in_token,
  input logic                                     in_token_half,
  input cmb_lane_op_t                             in_op,
  input logic         [LANES-1:0][MULTS-1:0][7:0] in_weight,
  input logic         [VALUE_COPIES-1:1][    7:0] in_value,   // copies of in_op.value

  // UPDATES PER BANK AND LANE
  output logic [ACC_BANKS-1:0][LANES-1:0]                upd_valid,
  output logic [ACC_BANKS-1:0]                           upd_half,
  output logic [ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] upd_addr,
  output logic [ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] upd_product,
  output logic [          1:0]                           upd_retire,
  output logic                                           upd_token,
  output logic                                           upd_token_half
);

  // PRODUCT REGISTER
  logic                                                prod_valid_q;
  logic                                                prod_token_q;
  logic                                                prod_token_half_q;
  logic          [      1:0]                           prod_retire_q;
  cmb_mult_tgt_t [MULTS-1:0]                           prod_tgt_q;
  logic          [LANES-1:0][MULTS-1:0][PRODUCT_W-1:0] prod_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      prod_valid_q      <= 1'b0;
      prod_token_q      <= 1'b0;
      prod_token_half_q <= 1'b0;
      prod_retire_q     <= '0;
    end else begin
      prod_valid_q      <= in_valid;
      prod_token_q      <= in_token;
      prod_token_half_q <= in_token_half;
      prod_retire_q     <= in_valid ? in_op.retire : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prod_tgt_q <= in_op.tgt;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar m = 0; m < MULTS; m++) begin : g_mult

      localparam int COPY = l * (MULTS / GROUP_MULTS) + m / GROUP_MULTS;

      logic              load;
      logic signed [7:0] value;

      if (COPY == 0) begin : g_first
        assign value = in_op.value;
      end else begin : g_copy
        assign value = in_value[COPY];
      end

      assign load = in_valid && in_op.tgt[m].lane_en[l];

      always_ff @(posedge clk) begin
        if (load) begin
          prod_q[l][m] <= PRODUCT_W'($signed(in_weight[l][m]) * value);
        end
      end

    end
  end

  // ROTATION
  // Every multiplier with an enabled lane names its own bank, so each bank selects at most one
  // multiplier and the selection is a one-hot AND-OR.
  logic [ACC_BANKS-1:0][MULTS-1:0]                select;
  logic [ACC_BANKS-1:0][LANES-1:0]                rot_valid;
  logic [ACC_BANKS-1:0]                           rot_half;
  logic [ACC_BANKS-1:0][LANES-1:0][   ACC_AW-1:0] rot_addr;
  logic [ACC_BANKS-1:0][LANES-1:0][PRODUCT_W-1:0] rot_product;

  always_comb begin
    select      = '0;
    rot_valid   = '0;
    rot_half    = '0;
    rot_addr    = '0;
    rot_product = '0;
    for (int b = 0; b < ACC_BANKS; b++) begin
      for (int m = 0; m < MULTS; m++) begin
        select[b][m] = prod_valid_q && (prod_tgt_q[m].lane_en != '0)
                       && (prod_tgt_q[m].bank == 4'(b));
        if (select[b][m]) begin
          rot_valid[b] = rot_valid[b] | prod_tgt_q[m].lane_en;
          rot_half[b]  = rot_half[b] | prod_tgt_q[m].half;
          for (int l = 0; l < LANES; l++) begin
            rot_addr[b][l]    = rot_addr[b][l] | prod_tgt_q[m].addr[l];
            rot_product[b][l] = rot_product[b][l] | prod_q[l][m];
          end
        end
      end
    end
  end

  // UPDATE REGISTER
  // Registered after the rotation because each product fans out to nine banks.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      upd_valid      <= '0;
      upd_retire     <= '0;
      upd_token      <= 1'b0;
      upd_token_half <= 1'b0;
    end else begin
      upd_valid      <= rot_valid;
      upd_retire     <= prod_retire_q;
      upd_token      <= prod_token_q;
      upd_token_half <= prod_token_half_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      if (rot_valid[b] != '0) begin
        upd_half[b] <= rot_half[b];
      end
      for (int l = 0; l < LANES; l++) begin
        if (rot_valid[b][l]) begin
          upd_addr[b][l]    <= rot_addr[b][l];
          upd_product[b][l] <= rot_product[b][l];
        end
      end
    end
  end

endmodule
