// Input buffer reader of the dispatcher, a few words ahead of the event sweeps.
module cmb_dispatch_fetch
  import cmb_pkg::*;
  import cmb_dispatch_pkg::*;
#(
  parameter int DEPTH = FETCH_DEPTH  // words requested ahead
) (
  input logic clk,
  input logic rst_n,
  input logic flush,

  // JOB
  input  logic                  start,
  input  logic [   WORDS_W-1:0] words,       // words of one sweep
  input  logic [  SWEEPS_W-1:0] sweeps,
  input  logic [EVT_BANK_W-1:0] first_bank,
  input  logic [           2:0] banks_log2,
  output logic                  idle,
  output logic                  overrun,     // a returned word found the buffer full

  // EVENT BANK PORT
  output logic                  rd_valid,
  input  logic                  rd_ready,
  output logic [EVT_BANK_W-1:0] rd_bank,
  output logic [    EVT_AW-1:0] rd_addr,
  input  logic                  rd_rvalid,
  input  logic [EVT_WORD_W-1:0] rd_rdata,

  // WORDS
  output logic                  word_valid,
  output logic [EVT_WORD_W-1:0] word_data,
  output logic                  word_last,   // last word of a sweep
  input  logic                  word_pop
);

  localparam int OWED_W = $clog2(DEPTH + 1);
  localparam logic [OWED_W-1:0] OWED_FULL = OWED_W'(DEPTH);

  logic                  active_q;  // words left to request
  logic [   WORDS_W-1:0] word_q;
  logic [   WORDS_W-1:0] last_word_q;
  logic [  SWEEPS_W-1:0] sweeps_left_q;
  logic [EVT_BANK_W-1:0] first_bank_q;
  logic [           2:0] banks_log2_q;
  logic                  req_valid_q;
  logic [EVT_BANK_W-1:0] req_bank_q;
  logic [    EVT_AW-1:0] req_addr_q;
  logic                  req_last_q;
  logic [    OWED_W-1:0] owed_q;  // requested and not yet popped
  logic                  grant;
  logic                  load;
  logic                  room;
  logic                  at_last_word;
  logic [   WORDS_W-1:0] bank_mask;

  // REQUEST
  // A word popped in this cycle frees its place at once, so DEPTH words in flight keep up
  // with one word per cycle when words hold a single event.
  assign grant        = req_valid_q && rd_ready;
  assign room         = (owed_q != OWED_FULL) || word_pop;
  assign load         = active_q && room && (!req_valid_q || grant);
  assign at_last_word = (word_q == last_word_q);
  assign bank_mask    = ~({WORDS_W{1'b1}} << banks_log2_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q      <= 1'b0;
      word_q        <= '0;
      last_word_q   <= '0;
      sweeps_left_q <= '0;
      first_bank_q  <= '0;
      banks_log2_q  <= '0;
      req_valid_q   <= 1'b0;
    end else if (start) begin
      active_q      <= (words != '0) && (sweeps != '0);
      word_q        <= '0;
      last_word_q   <= words - 1'b1;
      sweeps_left_q <= sweeps;
      first_bank_q  <= first_bank;
      banks_log2_q  <= banks_log2;
      req_valid_q   <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      if (at_last_word) begin
        word_q        <= '0;
        sweeps_left_q <= sweeps_left_q - 1'b1;
        active_q      <= (sweeps_left_q != SWEEPS_W'(1));
      end else begin
        word_q <= word_q + 1'b1;
      end
    end else if (grant) begin
      req_valid_q <= 1'b0;
    end
  end

  // The request drives the buffer port also while it is not valid, so it is reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_bank_q <= '0;
      req_addr_q <= '0;
      req_last_q <= 1'b0;
    end else if (load) begin
      req_bank_q <= first_bank_q + EVT_BANK_W'(word_q & bank_mask);
      req_addr_q <= EVT_AW'(word_q >> banks_log2_q);
      req_last_q <= at_last_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(load) - OWED_W'(word_pop);
    end
  end

  assign rd_valid = req_valid_q;
  assign rd_bank  = req_bank_q;
  assign rd_addr  = req_addr_q;

  // RETURN
  // The scratchpad answers a fixed number of cycles after the grant. Reads granted before a flush
  // still return, so each return is taken only if its slot in this shift register is set.
  logic [SPAD_RD_LATENCY-1:0] want_q;
  logic [SPAD_RD_LATENCY-1:0] last_q;
  logic                       push;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      want_q <= '0;
    end else begin
      want_q[0] <= grant;
      for (int i = 1; i < SPAD_RD_LATENCY; i++) begin
        want_q[i] <= want_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    last_q[0] <= req_last_q;
    for (int i = 1; i < SPAD_RD_LATENCY; i++) begin
      last_q[i] <= last_q[i-1];
    end
  end

  assign push = want_q[SPAD_RD_LATENCY-1] && rd_rvalid;

  // WORD BUFFER
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                buffer_in_ready;
  logic [ COUNT_W-1:0] buffer_count;
  logic [EVT_WORD_W:0] buffer_out;

  cmb_fifo #(
    .WIDTH(EVT_WORD_W + 1),
    .DEPTH(DEPTH)
  ) u_words (
    .clk      (clk),
    .rst_n    (rst_n && !flush),
    .in_valid (push),
    .in_ready (buffer_in_ready),
    .in_data  ({last_q[SPAD_RD_LATENCY-1], rd_rdata}),
    .out_valid(word_valid),
    .out_ready(word_pop),
    .out_data (buffer_out),
    .count    (buffer_count)
  );

  assign word_data = buffer_out[EVT_WORD_W-1:0];
  assign word_last = buffer_out[EVT_WORD_W];
  assign idle      = !active_q && !req_valid_q && (owed_q == '0);
  assign overrun   = push && !buffer_in_ready;

  // The credit count stands in for the buffer's own count.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_count;
  assign unused_count = ^buffer_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
