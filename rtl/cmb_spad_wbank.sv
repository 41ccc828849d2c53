// One weight bank of the scratchpad: two sub-banks, each with its own arbiter and macros.
module cmb_spad_wbank
  import cmb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // multicast write, selected for this bank
    input  logic                  dma_valid,
    input  logic                  dma_sub,
    input  logic [    WGT_AW-1:0] dma_addr,
    input  logic [WGT_WORD_W-1:0] dma_wdata,
    input  logic                  dma_urgent,    // refused in the last cycle, so it goes first
    output logic [           1:0] dma_grant,     // per sub-bank
    input  logic [           1:0] dma_write,     // granted here and in every selected bank
    // weight stager read
    input  logic                  stage_valid,
    output logic                  stage_ready,
    input  logic                  stage_sub,
    input  logic [    WGT_AW-1:0] stage_addr,
    output logic                  stage_rvalid,
    output logic [WGT_WORD_W-1:0] stage_rdata,
    // fire read
    input  logic                  fire_valid,
    output logic                  fire_ready,
    input  logic                  fire_sub,
    input  logic [    WGT_AW-1:0] fire_addr,
    output logic                  fire_rvalid,
    output logic [WGT_WORD_W-1:0] fire_rdata
);

  localparam int NUM_REQ = 3;
  localparam int REQ_DMA = 0;
  localparam int REQ_STAGE = 1;
  localparam int REQ_FIRE = 2;

  logic [1:0][NUM_REQ-1:0]    sub_grant;
  logic [1:0][WGT_WORD_W-1:0] sub_rdata;

  // SUB-BANKS
  for (genvar s = 0; s < 2; s++) begin : g_sub

    localparam logic SUB = 1'(s);

    logic [NUM_REQ-1:0] req;
    logic [NUM_REQ-1:0] arb_grant;
    logic [NUM_REQ-1:0] grant;
    logic               urgent;
    logic               arb_taken;
    logic               ram_ce;
    logic [ WGT_AW-1:0] ram_addr;

    assign req[REQ_DMA]   = dma_valid && (dma_sub == SUB);
    assign req[REQ_STAGE] = stage_valid && (stage_sub == SUB);
    assign req[REQ_FIRE]  = fire_valid && (fire_sub == SUB);

    cmb_rr_arb #(
        .NUM_REQ(NUM_REQ)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req),
        .advance(arb_taken),
        .grant  (arb_grant)
    );

    // A multicast grant that another selected bank refuses goes unused. In the next cycle the
    // write takes every selected sub-bank ahead of the arbiter, so it waits at most one cycle.
    // The pointer passes the write as soon as the arbiter picks it, and a reader that the write
    // pushes aside keeps the pointer, which bounds a reader's wait to four cycles.
    assign urgent = dma_urgent && req[REQ_DMA];

    always_comb begin
      grant = '0;
      if (rst_n) begin
        if (urgent) begin
          grant[REQ_DMA] = 1'b1;
        end else begin
          grant = arb_grant;
        end
      end
    end

    assign sub_grant[s] = grant;

    assign arb_taken = arb_grant[REQ_DMA] || !urgent;
    assign ram_ce = grant[REQ_STAGE] | grant[REQ_FIRE] | dma_write[s];

    always_comb begin
      ram_addr = '0;
      if (grant[REQ_STAGE]) begin
        ram_addr = stage_addr;
      end else if (grant[REQ_FIRE]) begin
        ram_addr = fire_addr;
      end else if (dma_write[s]) begin
        ram_addr = dma_addr;
      end
    end

    cmb_sram_sp #(
        .WIDTH(WGT_WORD_W),
        .DEPTH(WGT_DEPTH)
    ) u_sram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (dma_write[s]),
        .addr (ram_addr),
        .wdata(dma_wdata),
        .rdata(sub_rdata[s])
    );

  end

  assign dma_grant[0] = sub_grant[0][REQ_DMA];
  assign dma_grant[1] = sub_grant[1][REQ_DMA];
  assign stage_ready  = sub_grant[0][REQ_STAGE] | sub_grant[1][REQ_STAGE];
  assign fire_ready   = sub_grant[0][REQ_FIRE] | sub_grant[1][REQ_FIRE];

  // READ RETURN
  logic stage_pending_q;
  logic stage_sub_q;
  logic fire_pending_q;
  logic fire_sub_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pending_q <= 1'b0;
      stage_sub_q     <= 1'b0;
      stage_rvalid    <= 1'b0;
      fire_pending_q  <= 1'b0;
      fire_sub_q      <= 1'b0;
      fire_rvalid     <= 1'b0;
    end else begin
      stage_pending_q <= stage_ready;
      stage_rvalid    <= stage_pending_q;
      fire_pending_q  <= fire_ready;
      fire_rvalid     <= fire_pending_q;
      if (stage_ready) begin
        stage_sub_q <= stage_sub;
      end
      if (fire_ready) begin
        fire_sub_q <= fire_sub;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_pending_q) begin
      stage_rdata <= sub_rdata[stage_sub_q];
    end
    if (fire_pending_q) begin
      fire_rdata <= sub_rdata[fire_sub_q];
    end
  end

endmodule
