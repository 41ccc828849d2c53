// One per-PE bank of the depthwise scatter: its region counts and pointers, carry RAM and output word.
module cmb_dma_scatter_bank
  import cmb_pkg::*;
#(
    parameter  int PICK          = 4,                 // events a bank takes per cycle
    localparam int PICK_W        = $clog2(PICK + 1),
    localparam int WORD_W        = EVT_AW - 1,        // words within one half
    localparam int BANK_EVENTS_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic stop,

    // JOB
    input logic                              half,
    input logic [    EVT_AW-1:0]             region_words,
    input logic [DW_REGIONS-1:0][WORD_W-1:0] region_base,
    input logic [DW_REGIONS-1:0]             region_used,
    input logic                              flush,         // the last pick has been taken
    input logic                              overflow,
    input logic                              halt,

    // PICK
    input logic                         join_load,    // the join stage takes the pick
    input cmb_event_t [       PICK-1:0] pick_events,
    input logic       [     PICK_W-1:0] pick_count,
    input logic       [DW_REGION_W-1:0] pick_region,

    // STAGING
    input  logic leave,
    input  logic take,
    output logic fits,
    output logic over,
    output logic staged,  // a region holds carried events

    // BANK WRITES
    output logic                   wr_valid,
    input  logic                   wr_ready,
    output logic [     EVT_AW-1:0] wr_addr,
    output logic [ EVT_WORD_W-1:0] wr_data,
    output logic [DW_REGION_W-1:0] wr_region
);

  localparam int CARRY = EVT_PER_WORD - 1;  // events a region holds short of a word
  localparam int HAVE_W = $clog2(EVT_PER_WORD);
  localparam int JOIN_W = $clog2(CARRY + PICK + 1);
  localparam int SLOTS = CARRY + PICK;
  localparam int POINTER_W = EVT_AW;  // up to 128 words of a region

  typedef struct packed {
    logic [DW_REGION_W-1:0] region;
    logic [EVT_AW-1:0]      addr;
    logic [EVT_WORD_W-1:0]  data;
  } eword_t;

  typedef cmb_event_t [CARRY-1:0] carry_t;

  // JOIN STAGE
  cmb_event_t [       PICK-1:0]                join_events_q;
  logic       [     PICK_W-1:0]                join_count_q;
  logic       [DW_REGION_W-1:0]                join_region_q;
  logic       [     HAVE_W-1:0]                join_have_q;
  logic       [  POINTER_W-1:0]                join_word_q;
  logic       [     WORD_W-1:0]                join_addr_q;  // region base plus pointer
  logic       [BANK_EVENTS_W-1:0]              join_limit_q;
  carry_t                                      join_carry_q;
  logic                                        join_hit;  // the leaving join writes the region read
  logic       [     HAVE_W-1:0]                have_read;
  logic       [  POINTER_W-1:0]                word_read;
  carry_t                                      carry_read;
  logic       [     HAVE_W-1:0]                have_after;
  logic       [  POINTER_W-1:0]                word_after;

  // STAGING
  // Each region carries up to seven events short of a word, in a small RAM.
  logic       [ DW_REGIONS-1:0][   HAVE_W-1:0] have_q;
  logic       [ DW_REGIONS-1:0][POINTER_W-1:0] word_q;
  logic       [DW_REGION_W-1:0]                stage_region;
  logic       [DW_REGION_W-1:0]                flush_region;
  logic                                        flush_any;
  logic       [     HAVE_W-1:0]                flush_have;
  logic                                        carry_we;
  carry_t                                      carry_rdata;
  carry_t                                      carry_wdata;
  cmb_event_t [      SLOTS-1:0]                joined;
  logic       [     HAVE_W-1:0]                have_now;
  logic       [     JOIN_W-1:0]                have_sum;
  logic                                        full;

  // WORDS OUT
  logic                                        emit;
  logic                                        flush_emit;
  logic                                        fifo_in_ready;
  logic                                        fifo_out_valid;
  eword_t                                      fifo_in;
  eword_t                                      fifo_out;

  // JOIN
  // A pick reads its region's count, pointer and carried events here. When the join ahead of it
  // writes the same region in this cycle, the values it writes are taken instead. The bypass
  // follows leave rather than take, because a pick that overflows stops the job anyway.
  assign join_hit   = leave && (join_count_q != '0) && (join_region_q == pick_region);
  assign have_read  = join_hit ? have_after : have_q[pick_region];
  assign word_read  = join_hit ? word_after : word_q[pick_region];
  assign carry_read = join_hit ? carry_wdata : carry_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      join_events_q <= '0;
      join_count_q  <= '0;
      join_region_q <= '0;
      join_have_q   <= '0;
      join_word_q   <= '0;
      join_addr_q   <= '0;
      join_limit_q  <= '0;
      join_carry_q  <= '0;
    end else if (join_load) begin
      join_events_q <= pick_events;
      join_count_q  <= pick_count;
      join_region_q <= pick_region;
      join_have_q   <= have_read;
      join_word_q   <= word_read;
      join_carry_q  <= carry_read;
      join_addr_q   <= region_base[pick_region] + WORD_W'(word_read);
      join_limit_q  <= region_used[pick_region] ? BANK_EVENTS_W'({region_words, 3'b000}) : '0;
    end
  end

  // WORD OUT
  // A pick joins the events its region carries. Eight of them make a word at
  // the region's pointer, and the rest stay behind. After the last pick the
  // regions with events left write their last words, filled with null events.
  always_comb begin
    flush_any    = 1'b0;
    flush_region = '0;
    for (int r = DW_REGIONS - 1; r >= 0; r--) begin
      if (have_q[r] != '0) begin
        flush_any    = 1'b1;
        flush_region = DW_REGION_W'(r);
      end
    end
  end

  assign stage_region = flush ? flush_region : pick_region;
  assign have_now     = join_have_q;
  assign flush_have   = have_q[flush_region];
  assign have_sum     = JOIN_W'(have_now) + JOIN_W'(join_count_q);
  assign full         = (have_sum >= JOIN_W'(EVT_PER_WORD));
  assign fits         = !full || fifo_in_ready;
  assign over         = (join_count_q != '0)
      && (({join_word_q, have_now} + BANK_EVENTS_W'(join_count_q)) > join_limit_q);
  assign have_after   = HAVE_W'(full ? have_sum - JOIN_W'(EVT_PER_WORD) : have_sum);
  assign word_after   = join_word_q + POINTER_W'(full);

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      joined[i] = NULL_EVENT;
      if (i < CARRY && HAVE_W'(i) < have_now) begin
        joined[i] = join_carry_q[i];
      end
      for (int k = 0; k < PICK; k++) begin
        if ((k < int'(join_count_q)) && (JOIN_W'(have_now) + JOIN_W'(k) == JOIN_W'(i))) begin
          joined[i] = join_events_q[k];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CARRY; i++) begin
      carry_wdata[i] = full ? ((i + EVT_PER_WORD < SLOTS) ? joined[i+EVT_PER_WORD] : NULL_EVENT)
                            : joined[i];
    end
  end

  assign carry_we = take && (join_count_q != '0);

  cmb_ram_1r1w #(
      .WIDTH($bits(carry_t)),
      .DEPTH(DW_REGIONS)
  ) u_carry (
      .clk  (clk),
      .we   (carry_we),
      .waddr(join_region_q),
      .wdata(carry_wdata),
      .re   (1'b1),
      .raddr(stage_region),
      .rdata(carry_rdata)
  );

  assign flush_emit = flush && flush_any && fifo_in_ready && !overflow && !halt;
  assign emit       = (take && full) || flush_emit;

  always_comb begin
    if (flush) begin
      fifo_in.region = flush_region;
      fifo_in.addr   = {half, region_base[flush_region] + WORD_W'(word_q[flush_region])};
    end else begin
      fifo_in.region = join_region_q;
      fifo_in.addr   = {half, join_addr_q};
    end
    for (int e = 0; e < EVT_PER_WORD; e++) begin
      if (flush) begin
        fifo_in.data[32*e+:32] = (e < CARRY && HAVE_W'(e) < flush_have) ? carry_rdata[e] : NULL_EVENT;
      end else begin
        fifo_in.data[32*e+:32] = joined[e];
      end
    end
  end

  // One word a bank is enough, because a bank takes at most half a word a cycle.
  // verilator lint_off PINCONNECTEMPTY
  cmb_fifo #(
      .WIDTH($bits(eword_t)),
      .DEPTH(1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (emit),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(wr_ready),
      .out_data (fifo_out),
      .count    ()                  // ready alone tells when there is space
  );
  // verilator lint_on PINCONNECTEMPTY

  // A word already queued is written even after an error, because the banks
  // expect a request to stay until granted. The job ends once they drain.
  assign wr_valid  = fifo_out_valid;
  assign wr_addr   = fifo_out.addr;
  assign wr_data   = fifo_out.data;
  assign wr_region = fifo_out.region;

  // STAGING
  // A stop empties the regions but keeps their pointers.
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      have_q <= '0;
      word_q <= '0;
    end else if (stop) begin
      have_q <= '0;
    end else begin
      if (take && (join_count_q != '0)) begin
        have_q[join_region_q] <= have_after;
        word_q[join_region_q] <= word_after;
      end
      if (flush_emit) begin
        have_q[flush_region] <= '0;
        word_q[flush_region] <= word_q[flush_region] + 1'b1;
      end
    end
  end

  assign staged = flush_any;

endmodule
