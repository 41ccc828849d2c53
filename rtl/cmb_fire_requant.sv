// Requantizer of one fire lane: one sum per cycle through an eight-stage pipeline.
module cmb_fire_requant
  import cmb_pkg::*;
#(
    parameter int TAG_W = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  cmb_act_e                act,
    input  logic        [      7:0] relu6_code,
    input  logic                    in_valid,
    input  logic        [TAG_W-1:0] in_tag,
    input  logic signed [SUM_W-1:0] in_x,
    input  logic        [SUM_W-2:0] in_mult,     // positive, checked at the parameter load
    input  logic        [      5:0] in_shift,
    output logic                    out_valid,
    output logic        [TAG_W-1:0] out_tag,
    output logic signed [      7:0] out_value
);

  localparam int STAGES = 8;
  localparam int HALF_W = SUM_W / 2;
  localparam int PROD_W = 2 * SUM_W;
  localparam int WINDOW_W = 16;  // product bits that the fine shift can reach

  logic [STAGES-1:0]            valid_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;
  logic [       5:0][      5:0] shift_q;  // to the shift stages

  // OPERANDS
  // The operands are registered first, because the lane's queue head and lane select come
  // straight from its FIFO. x is registered once for each multiplier byte, and the multiplier
  // twice, so that every operand bit reaches two of the 16x4 products at most.
  localparam int BYTES = 4;

  (* keep *)logic signed [BYTES-1:0][SUM_W-1:0] x_q;  // to the products of byte b
  (* keep *)logic        [SUM_W-2:0]            mult_low_q;  // to the x_low products
  (* keep *)logic        [SUM_W-2:0]            mult_high_q;  // to the x_high products
  logic        [      5:0]            shift_in_q;

  always_ff @(posedge clk) begin
    x_q         <= {BYTES{in_x}};
    mult_low_q  <= in_mult;
    mult_high_q <= in_mult;
    shift_in_q  <= in_shift;
  end

  // CONTROL PIPE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q   <= {tag_q[STAGES-2:0], in_tag};
    shift_q <= {shift_q[4:0], shift_in_q};
  end

  // PARTIAL PRODUCTS
  // x is split into a signed high half and an unsigned low half, and the multiplier into four
  // unsigned bytes, so that each product is a 16x8 multiply. Each is formed from two 16x4
  // products in two stages, because a 16x8 multiply and its carry chain fill more than a cycle.
  // The stage after them adds the products in pairs.
  localparam int LOW_NIBBLE_W = HALF_W + 4;
  localparam int HIGH_NIBBLE_W = HALF_W + 5;
  localparam int LOW_PART_W = HALF_W + 8;
  localparam int HIGH_PART_W = HALF_W + 9;

  logic signed [BYTES-1:0][HALF_W-1:0] x_high;
  logic [BYTES-1:0][HALF_W-1:0] x_low;
  logic [BYTES-1:0][7:0] mult_low_byte;
  logic [BYTES-1:0][7:0] mult_high_byte;
  logic [BYTES-1:0][1:0][LOW_NIBBLE_W-1:0] low_nibble_q;  // x_low times nibble n of byte b
  logic [BYTES-1:0][1:0][HIGH_NIBBLE_W-1:0] high_nibble_q;  // x_high times nibble n, signed
  logic [BYTES-1:0][LOW_PART_W-1:0] low_part_q;  // x_low times byte b
  logic [BYTES-1:0][HIGH_PART_W-1:0] high_part_q;  // x_high times byte b, signed

  assign mult_low_byte  = {1'b0, mult_low_q};
  assign mult_high_byte = {1'b0, mult_high_q};

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      x_low[b]  = x_q[b][HALF_W-1:0];
      x_high[b] = x_q[b][SUM_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BYTES; b++) begin
      for (int n = 0; n < 2; n++) begin
        low_nibble_q[b][n]  <= x_low[b] * mult_low_byte[b][4*n+:4];
        high_nibble_q[b][n] <= $signed(x_high[b]) * $signed({1'b0, mult_high_byte[b][4*n+:4]});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BYTES; b++) begin
      low_part_q[b] <= LOW_PART_W'(low_nibble_q[b][0]) + (LOW_PART_W'(low_nibble_q[b][1]) << 4);
      high_part_q[b] <= HIGH_PART_W'($signed(
          high_nibble_q[b][0]
      )) + (HIGH_PART_W'($signed(
          high_nibble_q[b][1]
      )) <<< 4);
    end
  end

  // PAIR SUMS
  // The middle sum holds the two cross products, x_high times the low multiplier half and x_low
  // times the high half, both at bit 16.
  logic signed [SUM_W+1:0] middle_q;
  logic        [SUM_W-1:0] outer_low_q;
  logic        [SUM_W-1:0] outer_high_q;

  always_ff @(posedge clk) begin
    middle_q <= (SUM_W + 2)'($signed(
        high_part_q[0]
    )) + ((SUM_W + 2)'($signed(
        high_part_q[1]
    )) <<< 8) + (SUM_W + 2)'(low_part_q[2]) + ((SUM_W + 2)'(low_part_q[3]) << 8);
    outer_low_q <= SUM_W'(low_part_q[0]) + (SUM_W'(low_part_q[1]) << 8);
    outer_high_q <= SUM_W'($signed(high_part_q[2])) + (SUM_W'($signed(high_part_q[3])) << 8);
  end

  // FULL PRODUCT
  // The low half is added first and its carry joins the high half a stage later, so that no stage
  // holds a 64-bit carry chain.
  localparam int MIDDLE_HIGH_W = SUM_W + 2 - HALF_W;

  logic        [          SUM_W:0] low_sum_q;  // with its carry
  logic        [        SUM_W-1:0] high_outer_q;
  logic signed [MIDDLE_HIGH_W-1:0] middle_high_q;
  logic signed [       PROD_W-1:0] product_q;

  always_ff @(posedge clk) begin
    low_sum_q     <= (SUM_W + 1)'(outer_low_q) + (SUM_W + 1)'({middle_q[HALF_W-1:0], HALF_W'(0)});
    high_outer_q  <= outer_high_q;
    middle_high_q <= middle_q[SUM_W+1:HALF_W];
  end

  always_ff @(posedge clk) begin
    product_q <= {
      high_outer_q + SUM_W'(middle_high_q) + SUM_W'(low_sum_q[SUM_W]), low_sum_q[SUM_W-1:0]
    };
  end

  // COARSE SHIFT
  // The product is shifted by whole bytes, and only the window of bits that the fine shift reads
  // is kept. The bits above the window must all equal the sign, or the quotient saturates.
  logic signed [  PROD_W-1:0] coarse;
  logic        [WINDOW_W-1:0] window_q;
  logic                       sign_q;
  logic                       above_q;  // bits above the window equal the sign
  logic                       coarse_round_q;  // the bit below the byte shift

  assign coarse = product_q >>> {shift_q[4][5:3], 3'b000};

  always_ff @(posedge clk) begin
    window_q       <= coarse[WINDOW_W-1:0];
    sign_q         <= product_q[PROD_W-1];
    above_q        <= (coarse[PROD_W-1:WINDOW_W] == {(PROD_W - WINDOW_W) {product_q[PROD_W-1]}});
    coarse_round_q <= (shift_q[4][5:3] != '0) && product_q[{shift_q[4][5:3], 3'b000}-6'd1];
  end

  // FINE SHIFT, ROUND AND CLAMP
  // The quotient is saturated to nine bits, which leaves the clamp exact.
  logic        [       2:0] fine;
  logic signed [WINDOW_W:0] quotient;
  logic                     round_bit;
  logic signed [       8:0] limited;
  logic signed [       9:0] rounded;
  logic signed [       9:0] lower;
  logic signed [       9:0] upper;
  logic signed [       7:0] value_q;

  assign fine      = shift_q[5][2:0];
  assign quotient  = $signed({sign_q, window_q}) >>> fine;
  assign round_bit = (fine != '0) ? window_q[4'(fine)-4'd1] : coarse_round_q;

  always_comb begin
    if (above_q && (quotient[WINDOW_W:8] == {(WINDOW_W - 7) {quotient[8]}})) begin
      limited = quotient[8:0];
    end else begin
      limited = sign_q ? -9'sd256 : 9'sd255;
    end
  end

  assign rounded = 10'(limited) + 10'(round_bit);
  assign lower = (act == ACT_NONE) ? -10'sd128 : 10'sd0;
  assign upper = (act == ACT_RELU6 && relu6_code < 8'd127) ? $signed(
      {2'b00, relu6_code}
  ) : 10'sd127;

  always_ff @(posedge clk) begin
    if (rounded < lower) begin
      value_q <= lower[7:0];
    end else if (rounded > upper) begin
      value_q <= upper[7:0];
    end else begin
      value_q <= rounded[7:0];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];
  assign out_value = value_q;

endmodule
