// Formal wrapper of one accumulator slice against a shadow copy of one chosen word.
module cmb_acc_slice_fml
  import cmb_pkg::*;
#(
    parameter  int DEPTH     = 3,
    parameter  int PRODUCT_W = 16,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 upd_valid,
    input logic                 upd_half,
    input logic [   ADDR_W-1:0] upd_addr,
    input logic [PRODUCT_W-1:0] upd_product,
    input logic [1:0][DEPTH-1:0] clear_word,
    input logic                 fire_read,
    input logic                 fire_half,
    input logic [   ADDR_W-1:0] fire_addr
);

  logic [SUM_W-1:0] fire_word;

  cmb_acc_slice #(
      .DEPTH    (DEPTH),
      .PRODUCT_W(PRODUCT_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .upd_valid  (upd_valid),
      .upd_half   (upd_half),
      .upd_addr   (upd_addr),
      .upd_product(upd_product),
      .clear_word (clear_word),
      .fire_read  (fire_read),
      .fire_half  (fire_half),
      .fire_addr  (fire_addr),
      .fire_word  (fire_word)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CHOSEN WORD
  // Registers without a reset value that hold themselves start anywhere and never change.
  logic              chosen_half;
  logic [ADDR_W-1:0] chosen_addr;

  always_ff @(posedge clk) begin
    chosen_half <= chosen_half;
    chosen_addr <= chosen_addr;
  end

  always_comb begin
    assume (32'(chosen_addr) < DEPTH);
  end

  // HALF OWNERSHIP
  // An update counts as in flight for the cycle it enters and the two that follow, up to its write.
  logic [1:0][1:0] flight_q;
  logic [1:0]      busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        flight_q[h] <= {flight_q[h][0], upd_valid && (upd_half == 1'(h))};
      end
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      busy[h] = (flight_q[h] != '0) || (upd_valid && (upd_half == 1'(h)));
    end
  end

  // ENVIRONMENT
  // Addresses stay below the depth, and the dispatcher and fire keep to the half ownership rule:
  // a half is read, or any of its valid bits cleared, only when none of its updates is in flight.
  // The clears come a half at a time at release, or a word at a time as fire reads it.
  always_comb begin
    if (rst_n && !flush) begin
      if (upd_valid) assume (32'(upd_addr) < DEPTH);
      if (fire_read) assume (32'(fire_addr) < DEPTH);
      if (fire_read) assume (!busy[fire_half]);
      for (int h = 0; h < 2; h++) begin
        if (clear_word[h] != '0) assume (!busy[h]);
      end
    end
  end

  // SHADOW WORD
  logic             shadow_valid_q;
  logic [SUM_W-1:0] shadow_sum_q;
  logic [SUM_W-1:0] shadow_next;
  logic             chosen_update;

  assign chosen_update = upd_valid && (upd_half == chosen_half) && (upd_addr == chosen_addr);
  assign shadow_next   = shadow_sum_q + SUM_W'($signed(upd_product));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_valid_q <= 1'b0;
      shadow_sum_q   <= '0;
    end else if (chosen_update) begin
      shadow_valid_q <= 1'b1;
      shadow_sum_q   <= shadow_next;
    end else if (clear_word[chosen_half][chosen_addr]) begin
      shadow_valid_q <= 1'b0;
      shadow_sum_q   <= '0;
    end
  end

  // EXPECTED STAGES
  // Each chosen update carries the shadow sum it must produce down the pipeline, and the word
  // written last is kept as the committed value of the array.
  logic             add_chosen_q;
  logic [SUM_W-1:0] add_expect_q;
  logic             write_chosen_q;
  logic [SUM_W-1:0] write_expect_q;
  logic             committed_valid_q;
  logic [SUM_W-1:0] committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      add_chosen_q      <= 1'b0;
      write_chosen_q    <= 1'b0;
      committed_valid_q <= 1'b0;
    end else begin
      add_chosen_q   <= chosen_update;
      write_chosen_q <= add_chosen_q;
      if (write_chosen_q) begin
        committed_valid_q <= 1'b1;
      end else if (clear_word[chosen_half][chosen_addr]) begin
        committed_valid_q <= 1'b0;
      end
    end
    add_expect_q   <= shadow_next;
    write_expect_q <= add_expect_q;
    if (write_chosen_q) begin
      committed_q <= write_expect_q;
    end
  end

  // DESIGN STATE OF THE CHOSEN WORD
  logic             add_at_chosen;
  logic             write_at_chosen;
  logic             stored_valid;
  logic [SUM_W-1:0] stored_word;

  assign add_at_chosen   = u_dut.add_valid_q && (u_dut.add_half_q == chosen_half)
                           && (u_dut.add_addr_q == chosen_addr);
  assign write_at_chosen = u_dut.write_valid_q && (u_dut.write_half_q == chosen_half)
                           && (u_dut.write_addr_q == chosen_addr);
  assign stored_valid = u_dut.word_valid_q[chosen_half][chosen_addr];
  assign stored_word     = chosen_half ? u_dut.g_half[1].u_ram.mem[chosen_addr]
                                       : u_dut.g_half[0].u_ram.mem[chosen_addr];

  // NO UPDATE LOST
  // The stage checks are the induction invariants of the proof, and each also says on its own
  // that an update at that distance was forwarded.
  always_comb begin
    if (rst_n && !flush && started_q) begin
      assert (add_at_chosen == add_chosen_q);
      assert (write_at_chosen == write_chosen_q);
      assert (stored_valid == committed_valid_q);
      if (add_chosen_q) assert (u_dut.sum == add_expect_q);
      if (write_chosen_q) assert (u_dut.write_sum_q == write_expect_q);
      if (committed_valid_q) assert (stored_word == committed_q);
      if (add_chosen_q) begin
        assert (shadow_valid_q && (shadow_sum_q == add_expect_q));
      end else if (write_chosen_q) begin
        assert (shadow_valid_q && (shadow_sum_q == write_expect_q));
      end else begin
        assert (shadow_valid_q == committed_valid_q);
        assert (shadow_sum_q == (committed_valid_q ? committed_q : '0));
      end
    end
  end

  // FIRE READS THE LAST UPDATE
  always_comb begin
    if (rst_n && !flush && started_q && fire_read && (fire_half == chosen_half)
        && (fire_addr == chosen_addr)) begin
      assert (fire_word == shadow_sum_q);
    end
  end

endmodule
