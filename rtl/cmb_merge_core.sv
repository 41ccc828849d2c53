// Residual add ordering: joins two coordinate-ordered streams, up to two output positions a cycle.
module cmb_merge_core
  import cmb_pkg::*;
(
    input logic chan_major,
    input logic enable,      // room downstream for two items

    // STREAMS
    input  cmb_event_t [1:0]      a_head,
    input  logic       [1:0][1:0] a_seg,
    input  logic       [1:0]      a_valid,
    input  logic                  a_exhausted,
    input  logic       [1:0]      a_left,       // events left, saturated at 3
    output logic       [1:0]      a_pop,
    input  cmb_event_t [1:0]      b_head,
    input  logic       [1:0][1:0] b_seg,
    input  logic       [1:0]      b_valid,
    input  logic                  b_exhausted,
    input  logic       [1:0]      b_left,
    output logic       [1:0]      b_pop,

    // ITEMS
    output logic        [1:0]      item_valid,
    output logic signed [1:0][7:0] item_a,      // zero when absent
    output logic signed [1:0][7:0] item_b,
    output cmb_event_t  [1:0]      item_pos,    // channel and column, value unused
    output logic        [1:0][1:0] item_seg
);

  localparam int KEY_W = 2 + EV_CHAN_W + EV_COL_W;

  // KEYS
  // Left band, body and right band follow each other, so the segment leads the key.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [KEY_W-1:0] row_key(input logic [1:0] seg, input cmb_event_t e);
    return {seg, e.col, e.chan};
  endfunction

  function automatic logic [KEY_W-1:0] chan_key(input logic [1:0] seg, input cmb_event_t e);
    return {seg, e.chan, e.col};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ORDER OF THE HEADS
  // Every pair of window places is compared at once, so step 2 only picks among compares that
  // are already made rather than comparing behind step 1. Both orders are compared and the
  // storage order picks the result, so that it drives a few selects instead of every key bit.
  logic [1:0][1:0] a_first;  // a place i at or before b place j
  logic [1:0][1:0] b_first;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        if (chan_major) begin
          a_first[i][j] = (chan_key(a_seg[i], a_head[i]) <= chan_key(b_seg[j], b_head[j]));
          b_first[i][j] = (chan_key(b_seg[j], b_head[j]) <= chan_key(a_seg[i], a_head[i]));
        end else begin
          a_first[i][j] = (row_key(a_seg[i], a_head[i]) <= row_key(b_seg[j], b_head[j]));
          b_first[i][j] = (row_key(b_seg[j], b_head[j]) <= row_key(a_seg[i], a_head[i]));
        end
      end
    end
  end

  // TWO STEPS
  // Step 1 looks at both stream heads. Step 2 looks at the heads left after step 1.
  always_comb begin
    logic [1:0] a_take;
    logic [1:0] b_take;
    a_take     = '0;
    b_take     = '0;
    item_valid = '0;
    item_a     = '0;
    item_b     = '0;
    item_pos   = '0;
    item_seg   = '0;
    for (int step = 0; step < 2; step++) begin
      cmb_event_t       a_event;
      cmb_event_t       b_event;
      logic       [1:0] a_event_seg;
      logic       [1:0] b_event_seg;
      logic             a_here;
      logic             b_here;
      logic             a_done;
      logic             b_done;
      logic             use_a;
      logic             use_b;
      a_event     = a_head[a_take[0]];
      b_event     = b_head[b_take[0]];
      a_event_seg = a_seg[a_take[0]];
      b_event_seg = b_seg[b_take[0]];
      a_here      = a_valid[a_take[0]];
      b_here      = b_valid[b_take[0]];
      a_done      = a_exhausted || (a_left == 2'(a_take));
      b_done      = b_exhausted || (b_left == 2'(b_take));
      use_a       = 1'b0;
      use_b       = 1'b0;
      if (enable && (step == 0 || item_valid[0])) begin
        if (a_here && b_here) begin
          use_a = a_first[a_take[0]][b_take[0]];
          use_b = b_first[a_take[0]][b_take[0]];
        end else if (a_here && b_done) begin
          use_a = 1'b1;
        end else if (b_here && a_done) begin
          use_b = 1'b1;
        end
      end
      if (use_a || use_b) begin
        item_valid[step] = 1'b1;
        item_a[step]     = use_a ? a_event.value : 8'sd0;
        item_b[step]     = use_b ? b_event.value : 8'sd0;
        item_pos[step]   = use_a ? a_event : b_event;
        item_seg[step]   = use_a ? a_event_seg : b_event_seg;
      end
      a_take = a_take + 2'(use_a);
      b_take = b_take + 2'(use_b);
    end
    a_pop = a_take;
    b_pop = b_take;
  end

endmodule
