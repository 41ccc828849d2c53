// Assertions of an accumulator slice against a shadow copy of its sums.
module cmb_acc_chk
  import cmb_pkg::*;
#(
  parameter  int DEPTH     = cmb_pkg::ACC_DEPTH,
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
  input logic [   ADDR_W-1:0] fire_addr,
  input logic [    SUM_W-1:0] fire_word,
  input logic                 add_valid_q,
  input logic                 add_half_q,
  input logic                 write_valid_q,
  input logic                 write_half_q,
  input logic [   ADDR_W-1:0] write_addr_q,
  input logic [    SUM_W-1:0] write_sum_q
);

  localparam int WRITE_DELAY = 2;  // update input to write stage

  // SHADOW SUMS
  // Each update is applied here in the cycle it enters, so the write it makes two cycles later must
  // carry exactly this sum, whatever else is in flight.
  logic [SUM_W-1:0]            shadow_sum   [2][DEPTH];
  logic [      1:0][DEPTH-1:0] shadow_valid;
  logic [SUM_W-1:0]            shadow_next;
  logic                        in_range;

  assign in_range = (int'(upd_addr) < DEPTH);
  assign shadow_next = (in_range && shadow_valid[upd_half][upd_addr] ?
                        shadow_sum[upd_half][upd_addr] : '0) + SUM_W'($signed(
      upd_product
  ));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_valid <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        shadow_valid[h] <= shadow_valid[h] & ~clear_word[h];
      end
      if (upd_valid && in_range) begin
        shadow_valid[upd_half][upd_addr] <= 1'b1;
        shadow_sum[upd_half][upd_addr]   <= shadow_next;
      end
    end
  end

  // EXPECTED WRITES
  logic [WRITE_DELAY-1:0]             expect_valid_q;
  logic [WRITE_DELAY-1:0]             expect_half_q;
  logic [WRITE_DELAY-1:0][ADDR_W-1:0] expect_addr_q;
  logic [WRITE_DELAY-1:0][ SUM_W-1:0] expect_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[WRITE_DELAY-2:0], upd_valid};
    end
    expect_half_q <= {expect_half_q[WRITE_DELAY-2:0], upd_half};
    expect_addr_q <= {expect_addr_q[WRITE_DELAY-2:0], upd_addr};
    expect_sum_q  <= {expect_sum_q[WRITE_DELAY-2:0], shadow_next};
  end

  logic expect_write;

  assign expect_write = expect_valid_q[WRITE_DELAY-1];

  // Reset and flush terms sit inside the properties, because the simulators sample a disable clause
  // at different times.
  a_write_once :
  assert property (@(posedge clk) (rst_n && !flush) |-> write_valid_q == expect_write)
  else $error("accumulator write without its update, or an update never written");

  a_write_place :
  assert property (@(posedge clk) (rst_n && !flush && expect_write)
    |-> (write_half_q == expect_half_q[WRITE_DELAY-1])
     && (write_addr_q == expect_addr_q[WRITE_DELAY-1]))
  else $error("accumulator write to another half or address than its update");

  a_write_sum :
  assert property (@(posedge clk) (rst_n && !flush && expect_write)
    |-> (write_sum_q == expect_sum_q[WRITE_DELAY-1]))
  else
    $error(
        "accumulator sum lost an update in flight: wrote %0h, expected %0h",
        write_sum_q,
        expect_sum_q[WRITE_DELAY-1]
    );

  // ADDRESSES
  a_update_addr :
  assert property (@(posedge clk) (rst_n && !flush && upd_valid) |-> in_range)
  else $error("update address %0d beyond the slice depth", upd_addr);

  a_fire_addr :
  assert property (@(posedge clk) (rst_n && !flush && fire_read) |-> (int'(fire_addr) < DEPTH))
  else $error("fire address %0d beyond the slice depth", fire_addr);

  // HALF OWNERSHIP
  // A slice has one read port per half, so fire reads a half only while none of its updates is
  // in the slice, also under carry tiling, where the next tile's updates enter other banks of
  // the half or come between reads.
  logic [1:0] busy;

  always_comb begin
    busy = '0;
    if (upd_valid) begin
      busy[upd_half] = 1'b1;
    end
    if (add_valid_q) begin
      busy[add_half_q] = 1'b1;
    end
    if (write_valid_q) begin
      busy[write_half_q] = 1'b1;
    end
  end

  a_fire_idle_half :
  assert property (@(posedge clk) (rst_n && !flush && fire_read) |-> !busy[fire_half])
  else $error("fire read of half %0d with updates in flight", fire_half);

  a_clear_idle_half :
  assert property (@(posedge clk) (rst_n && !flush)
    |-> !((|clear_word[0]) && busy[0]) && !((|clear_word[1]) && busy[1]))
  else $error("valid bits of a half cleared with updates in flight");

  // FIRE DATA
  a_fire_word :
  assert property (@(posedge clk)
    (rst_n && !flush && fire_read && (int'(fire_addr) < DEPTH) && !busy[fire_half]) |->
      (fire_word == (shadow_valid[fire_half][fire_addr] ? shadow_sum[fire_half][fire_addr] : '0)))
  else $error("fire read returned %0h for half %0d word %0d", fire_word, fire_half, fire_addr);

endmodule

bind cmb_acc_slice cmb_acc_chk #(
  .DEPTH    (DEPTH),
  .PRODUCT_W(PRODUCT_W)
) u_cmb_acc_chk (.*);
