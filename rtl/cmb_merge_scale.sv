// Merge rescaler: a times Ma plus b times Mb, rounded shift and activation clamp, in five stages.
module cmb_merge_scale
  import cmb_pkg::*;
#(
    parameter int TAG_W = 24
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  cmb_act_e                act,
    input  logic        [      7:0] relu6_code,
    input  logic signed [     31:0] mult_a,
    input  logic signed [     31:0] mult_b,
    input  logic        [      5:0] shift,
    input  logic                    in_valid,
    input  logic        [TAG_W-1:0] in_tag,
    input  logic signed [     31:0] in_a,
    input  logic signed [      7:0] in_b,
    output logic                    out_valid,
    output logic        [TAG_W-1:0] out_tag,
    output logic signed [      7:0] out_value
);

  localparam int STAGES = 5;
  localparam int P_W = 66;  // a Ma, b Mb and the rounding term never overflow

  logic [STAGES-1:0]            valid_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[STAGES-2:0], in_tag};
  end

  // INPUT REGISTER
  logic signed [31:0] a_q;
  logic signed [ 7:0] b_q;

  always_ff @(posedge clk) begin
    a_q <= in_a;
    b_q <= in_b;
  end

  // PARTIAL PRODUCTS
  // Every product is at most 17 by 17 bits, with the low halves taken unsigned.
  logic signed [33:0] ll_q;
  logic signed [33:0] lh_q;
  logic signed [33:0] hl_q;
  logic signed [33:0] hh_q;
  logic signed [25:0] bl_q;
  logic signed [25:0] bh_q;

  always_ff @(posedge clk) begin
    ll_q <= signed'({1'b0, a_q[15:0]}) * signed'({1'b0, mult_a[15:0]});
    lh_q <= signed'({1'b0, a_q[15:0]}) * signed'({mult_a[31], mult_a[31:16]});
    hl_q <= signed'({a_q[31], a_q[31:16]}) * signed'({1'b0, mult_a[15:0]});
    hh_q <= signed'({a_q[31], a_q[31:16]}) * signed'({mult_a[31], mult_a[31:16]});
    bl_q <= b_q * signed'({1'b0, mult_b[15:0]});
    bh_q <= b_q * signed'({mult_b[31], mult_b[31:16]});
  end

  // SUMS
  logic signed [P_W-1:0] outer_q;
  logic signed [P_W-1:0] inner_q;
  logic signed [P_W-1:0] round_q;

  // The rounding term is decoded from the shift, which holds for the whole merge, and joins the
  // last sum so that each stage adds three words.
  always_ff @(posedge clk) begin
    round_q <= (shift == '0) ? '0 : (P_W'(1) <<< (shift - 1'b1));
  end

  always_ff @(posedge clk) begin
    outer_q <= (P_W'(hh_q) <<< 32) + P_W'(ll_q) + (P_W'(bh_q) <<< 16);
    inner_q <= ((P_W'(lh_q) + P_W'(hl_q)) <<< 16) + P_W'(bl_q);
  end

  logic signed [P_W-1:0] total_q;

  always_ff @(posedge clk) begin
    total_q <= outer_q + inner_q + round_q;
  end

  // SHIFT AND CLAMP
  logic signed [P_W-1:0] shifted;
  logic signed [    7:0] clamped;
  logic signed [P_W-1:0] top;

  assign shifted = total_q >>> shift;
  assign top = (act == ACT_RELU6) ? P_W'(relu6_code) : P_W'(127);

  always_comb begin
    if (shifted > top) begin
      clamped = 8'(top);
    end else if ((act != ACT_NONE) && (shifted < 0)) begin
      clamped = 8'sd0;
    end else if (shifted < -P_W'(128)) begin
      clamped = -8'sd128;
    end else begin
      clamped = 8'(shifted);
    end
  end

  logic signed [7:0] value_q;

  always_ff @(posedge clk) begin
    value_q <= clamped;
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];
  assign out_value = value_q;

endmodule
