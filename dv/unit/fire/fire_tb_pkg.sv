// Shared state, reference arithmetic and expected outputs of the fire unit testbench.
package fire_tb_pkg;
  import cmb_pkg::*;

  localparam int MAX_PE = 16;

  // MODEL MEMORIES
  int unsigned acc_sum[2][MAX_PE][ACC_BANKS][32][LANES];
  logic [287:0] param_mem[MAX_PE][2][256];
  logic [255:0] ring_mem[EVT_BANKS][256];
  bit ring_written[EVT_BANKS][256];

  // KNOBS
  int wgt_grant_pct = 70;
  int ring_grant_pct = 80;
  int seg_ready_pct = 70;
  int store_delay_max = 20;
  int free_delay_max = 8;

  // COUNTERS
  int errors;
  int records_checked;
  int events_checked;
  int stall_cycles;
  int ring_occupancy;  // words written and not yet freed
  int ring_peak;
  int ring_wraps;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // REFERENCE REQUANTIZATION
  // Written from section Requantization of the interface specification.
  function automatic int requant(int unsigned sum, int unsigned bias, int mult, int shift,
                                 cmb_act_e act, int relu6_code);
    int     x;
    longint p;
    longint y;
    longint lower;
    longint upper;
    x = int'(sum + bias);
    if ((act == ACT_RELU || act == ACT_RELU6) && x <= 0) begin
      return 0;
    end
    p = longint'(x) * longint'(mult);
    if (shift == 0) begin
      y = p;
    end else begin
      y = (p + (longint'(1) <<< (shift - 1))) >>> shift;
    end
    lower = (act == ACT_NONE) ? -128 : 0;
    upper = (act == ACT_RELU6) ? longint'(relu6_code) : 127;
    if (y < lower) y = lower;
    if (y > upper) y = upper;
    return int'(y);
  endfunction

  // EXPECTED STORAGE TILES
  class exp_row;
    cmb_seg_t rec;  // word counts and start word are checked by the store model
    cmb_event_t events[3][$];  // left, body, right
    // Channel-major rows give every channel ceil(w / 8) words in a segment of w columns.
    int chans;
    int chan_first;
    int seg_first[3];
    int seg_chunks[3];
  endclass

  exp_row expected[$];

  // PARAMETER WORDS
  function automatic void set_param(int pe, int sub, int addr, int lane, int bias, int mult,
                                    int shift);
    param_mem[pe][sub][addr][72*lane+:32]    = bias;
    param_mem[pe][sub][addr][72*lane+32+:32] = mult;
    param_mem[pe][sub][addr][72*lane+64+:8]  = 8'(shift);
  endfunction

  function automatic void get_param(int pe, int sub, int addr, int lane, output int bias,
                                    output int mult, output int shift);
    bias  = int'(param_mem[pe][sub][addr][72*lane+:32]);
    mult  = int'(param_mem[pe][sub][addr][72*lane+32+:32]);
    shift = int'(param_mem[pe][sub][addr][72*lane+64+:8]);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

endpackage
