// One lane slice of an accumulator bank, both halves, with its read-modify-write pipeline.
module cmb_acc_slice
  import cmb_pkg::*;
#(
  parameter  int DEPTH     = cmb_pkg::ACC_DEPTH,
  parameter  int PRODUCT_W = 16,
  localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,
  input logic rst_n,
  input logic flush,

  // UPDATE
  input logic                 upd_valid,
  input logic                 upd_half,
  input logic [   ADDR_W-1:0] upd_addr,
  input logic [PRODUCT_W-1:0] upd_product, // signed

  // VALID BIT CLEARS
  input logic [1:0][DEPTH-1:0] clear_word,  // a whole half at release, or the word fire reads

  // FIRE READ
  input  logic              fire_read,
  input  logic              fire_half,
  input  logic [ADDR_W-1:0] fire_addr,
  output logic [ SUM_W-1:0] fire_word   // zero where the valid bit is clear
);

  logic [          1:0][DEPTH-1:0] word_valid_q;
  logic [          1:0][SUM_W-1:0] ram_rdata;

  logic                            add_valid_q;
  logic                            add_half_q;
  logic [   ADDR_W-1:0]            add_addr_q;
  logic [PRODUCT_W-1:0]            add_product_q;
  logic [    SUM_W-1:0]            add_base_q;

  logic                            write_valid_q;
  logic                            write_half_q;
  logic [   ADDR_W-1:0]            write_addr_q;
  logic [    SUM_W-1:0]            write_sum_q;

  // ARRAYS
  for (genvar h = 0; h < 2; h++) begin : g_half

    localparam logic HALF = 1'(h);

    logic              write_enable;
    logic [ADDR_W-1:0] read_addr;

    assign write_enable = write_valid_q && (write_half_q == HALF);
    assign read_addr    = (fire_read && (fire_half == HALF)) ? fire_addr : upd_addr;

    cmb_ram_1r1w #(
      .WIDTH          (SUM_W),
      .DEPTH          (DEPTH),
      .REGISTERED_READ(1'b0)
    ) u_ram (
      .clk  (clk),
      .we   (write_enable),
      .waddr(write_addr_q),
      .wdata(write_sum_q),
      .re   (1'b1),
      .raddr(read_addr),
      .rdata(ram_rdata[h])
    );

  end

  // VALID BITS
  // The bits are selected by comparing with every word, because an address field reaches past
  // a depth that is not a power of two. An address beyond the depth selects no bit and reads zero.
  logic [1:0][DEPTH-1:0] write_select;
  logic [1:0]            upd_word_valid;
  logic [1:0]            fire_word_valid;

  always_comb begin
    write_select    = '0;
    upd_word_valid  = '0;
    fire_word_valid = '0;
    for (int h = 0; h < 2; h++) begin
      for (int a = 0; a < DEPTH; a++) begin
        write_select[h][a] = write_valid_q && (write_half_q == 1'(h))
                             && (write_addr_q == ADDR_W'(a));
        if (upd_addr == ADDR_W'(a)) begin
          upd_word_valid[h] = word_valid_q[h][a];
        end
        if (fire_addr == ADDR_W'(a)) begin
          fire_word_valid[h] = word_valid_q[h][a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      word_valid_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        word_valid_q[h] <= (word_valid_q[h] & ~clear_word[h]) | write_select[h];
      end
    end
  end

  // READ STAGE
  // The word written in this cycle is not yet in the array, so an update of the same sum takes it
  // from the write register. An update one cycle behind takes the sum leaving the adder, which keeps
  // the forwarding select out of the add stage, where its fan-out to every bit would sit in front of
  // the carry chain.
  logic             write_hit;
  logic             add_hit;
  logic [SUM_W-1:0] stored;
  logic [SUM_W-1:0] base;
  logic [SUM_W-1:0] sum;

  assign write_hit = write_valid_q && (write_half_q == upd_half) && (write_addr_q == upd_addr);
  assign add_hit   = add_valid_q && (add_half_q == upd_half) && (add_addr_q == upd_addr);
  assign stored    = upd_word_valid[upd_half] ? ram_rdata[upd_half] : '0;
  assign base      = add_hit ? sum : (write_hit ? write_sum_q : stored);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= upd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid) begin
      add_half_q    <= upd_half;
      add_addr_q    <= upd_addr;
      add_product_q <= upd_product;
      add_base_q    <= base;
    end
  end

  // ADD STAGE
  assign sum = add_base_q + SUM_W'($signed(add_product_q));

  // WRITE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= add_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid_q) begin
      write_half_q <= add_half_q;
      write_addr_q <= add_addr_q;
      write_sum_q  <= sum;
    end
  end

  // FIRE READ
  assign fire_word = fire_word_valid[fire_half] ? ram_rdata[fire_half] : '0;

endmodule
