// Merge rescaler: a times Ma plus b times Mb, rounded shift and activation clamp, in seven stages.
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

  localparam int STAGES = 7;
  localparam int P_W = 66;  // a Ma, b Mb and the rounding term never overflow
  localparam int LOW_W = 33;
  localparam int HIGH_W = P_W - LOW_W;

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

  // NIBBLE PRODUCTS
  // The multipliers are cut into nibbles and a into halves, so every product of Ma is at most
  // 17 by 5 bits, because a 17 by 9 product and its carry chain fill more than a cycle. Only the
  // top nibble and the top half are signed. The b products stay whole, being 8 by 9 bits.
  logic signed [ 4:0] nibble_a[8];
  logic signed [ 8:0] digit_b [4];
  logic signed [16:0] half_a  [2];

  always_comb begin
    for (int n = 0; n < 8; n++) begin
      nibble_a[n] = {(n == 7) && mult_a[4*n+3], mult_a[4*n+:4]};
    end
    for (int d = 0; d < 4; d++) begin
      digit_b[d] = {(d == 3) && mult_b[8*d+7], mult_b[8*d+:8]};
    end
    half_a[0] = {1'b0, a_q[15:0]};
    half_a[1] = {a_q[31], a_q[31:16]};
  end

  logic signed [21:0] pa_q[2][8];  // half h of a times nibble n of Ma
  logic signed [16:0] pb_q[4];  // b times byte d of Mb

  always_ff @(posedge clk) begin
    for (int n = 0; n < 8; n++) begin
      for (int h = 0; h < 2; h++) begin
        pa_q[h][n] <= half_a[h] * nibble_a[n];
      end
    end
    for (int d = 0; d < 4; d++) begin
      pb_q[d] <= b_q * digit_b[d];
    end
  end

  // PARTIAL PRODUCTS
  // Four nibble products join into each 17 by 17 product of the halves.
  logic signed [33:0] ll_q;
  logic signed [33:0] lh_q;
  logic signed [33:0] hl_q;
  logic signed [33:0] hh_q;
  logic signed [25:0] bl_q;
  logic signed [25:0] bh_q;

  function automatic logic signed [33:0] join_nibbles(logic signed [21:0] p0, logic signed [21:0] p1,
                                                      logic signed [21:0] p2, logic signed [21:0] p3);
    return 34'(p0) + (34'(p1) <<< 4) + (34'(p2) <<< 8) + (34'(p3) <<< 12);
  endfunction

  always_ff @(posedge clk) begin
    ll_q <= join_nibbles(pa_q[0][0], pa_q[0][1], pa_q[0][2], pa_q[0][3]);
    lh_q <= join_nibbles(pa_q[0][4], pa_q[0][5], pa_q[0][6], pa_q[0][7]);
    hl_q <= join_nibbles(pa_q[1][0], pa_q[1][1], pa_q[1][2], pa_q[1][3]);
    hh_q <= join_nibbles(pa_q[1][4], pa_q[1][5], pa_q[1][6], pa_q[1][7]);
    bl_q <= 26'(pb_q[0]) + (26'(pb_q[1]) <<< 8);
    bh_q <= 26'(pb_q[2]) + (26'(pb_q[3]) <<< 8);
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
    outer_q <= (P_W'(hh_q) <<< 32) + P_W'(ll_q);
    inner_q <= ((P_W'(lh_q) + P_W'(hl_q) + P_W'(bh_q)) <<< 16) + P_W'(bl_q);
  end

  // LOW HALF, THEN HIGH HALF
  // The three words are added in two steps so that no stage holds a 66-bit carry chain: the low
  // half with its carry, and the high half kept in carry-save form until the next stage.
  logic [ LOW_W+1:0] low_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;
  logic [HIGH_W-1:0] high_outer;
  logic [HIGH_W-1:0] high_inner;
  logic [HIGH_W-1:0] high_round;
  logic [HIGH_W-2:0] high_major;  // the carry out of the top bit wraps

  assign high_outer = outer_q[P_W-1:LOW_W];
  assign high_inner = inner_q[P_W-1:LOW_W];
  assign high_round = round_q[P_W-1:LOW_W];
  assign high_major = (high_outer[HIGH_W-2:0] & high_inner[HIGH_W-2:0])
                      | (high_outer[HIGH_W-2:0] & high_round[HIGH_W-2:0])
                      | (high_inner[HIGH_W-2:0] & high_round[HIGH_W-2:0]);

  always_ff @(posedge clk) begin
    low_q <= (LOW_W + 2)'(outer_q[LOW_W-1:0]) + (LOW_W + 2)'(inner_q[LOW_W-1:0])
             + (LOW_W + 2)'(round_q[LOW_W-1:0]);
    high_sum_q <= high_outer ^ high_inner ^ high_round;
    high_carry_q <= {high_major, 1'b0};
  end

  logic signed [P_W-1:0] total_q;

  always_ff @(posedge clk) begin
    total_q <= {high_sum_q + high_carry_q + HIGH_W'(low_q[LOW_W+1:LOW_W]), low_q[LOW_W-1:0]};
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
