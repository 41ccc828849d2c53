// FC input indices of the dispatcher and the broadcast of each kept event to every PE.
module cmb_dispatch_fc
  import cmb_dispatch_pkg::*;
#(
  parameter int NUM_PE = cmb_pkg::NUM_PE
) (
  input logic      clk,
  input logic      rst_n,
  input logic      flush,
  // verilator lint_off UNUSEDSIGNAL
  // Each target pipeline reads its own fields of the job and of the event record.
  input disp_job_t job_info,
  input disp_fc_t  fc_info,

  // EVENTS
  input  logic        ev_valid,
  output logic        ev_ready,
  input  disp_event_t ev,
  // verilator lint_on UNUSEDSIGNAL

  // ISSUE
  input  logic                [       1:0] busy,
  output logic                             issue_valid,   // every PE at once
  input  logic                [NUM_PE-1:0] issue_ready,
  output cmb_pkg::cmb_issue_t              issue_item,
  output logic                             event_issued,
  output logic                             token_issued,
  output logic                             hazard_wait,
  output logic                             weight_wait,
  output logic                             empty          // nothing between the sweeps and the issue stage
);

  import cmb_pkg::*;

  localparam int POS_W = EV_ROW_W + EV_COL_W;  // y in_w + x below 32 x 128

  typedef struct packed {
    logic                 token;
    logic                 live;
    logic signed [7:0]    value;
    logic [EV_CHAN_W-1:0] chan;
  } carry_t;

  logic                        s1_valid_q;
  carry_t                      s1_q;
  logic       [  EV_ROW_W-1:0] s1_row_q;
  logic       [  EV_COL_W-1:0] s1_col_q;
  logic                        s2_valid_q;
  carry_t                      s2_q;
  logic       [     POS_W-1:0] s2_pos_q;
  logic                        s3_valid_q;
  carry_t                      s3_q;
  logic       [FC_INDEX_W-1:0] s3_product_q;
  logic                        s4_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  carry_t                      s4_q;  // the channel is in the index from here on
  // verilator lint_on UNUSEDSIGNAL
  logic       [FC_INDEX_W-1:0] s4_index_q;
  logic                        s5_valid_q;
  cmb_issue_t                  s5_q;

  logic                        s1_ready;
  logic                        s2_ready;
  logic                        s3_ready;
  logic                        s4_ready;
  logic                        s5_ready;
  logic                        s4_keep;
  logic                        fire;

  // FLOW
  // Valid bits and the issue stage are reset. A stage reads the data of the stage before only
  // while that one is valid. The issue stage drives the PE ports also while it is not valid.
  assign s5_ready = !s5_valid_q || fire;
  assign s4_ready = !s4_valid_q || s5_ready;
  assign s3_ready = !s3_valid_q || s4_ready;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign ev_ready = s1_ready;
  assign empty    = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      if (s1_ready) s1_valid_q <= ev_valid;
      if (s2_ready) s2_valid_q <= s1_valid_q;
      if (s3_ready) s3_valid_q <= s2_valid_q;
      if (s4_ready) s4_valid_q <= s3_valid_q;
      if (s5_ready) s5_valid_q <= s4_valid_q && s4_keep;
    end
  end

  // STAGE 1: EVENT
  always_ff @(posedge clk) begin
    if (ev_valid && s1_ready) begin
      s1_q.token <= ev.token;
      s1_q.live  <= !ev.token && (ev.evt.value != '0);
      s1_q.value <= ev.evt.value;
      s1_q.chan  <= ev.evt.chan;
      s1_row_q   <= ev.evt.row;
      s1_col_q   <= ev.evt.col;
    end
  end

  // STAGE 2: POSITION
  always_ff @(posedge clk) begin
    if (s1_valid_q && s2_ready) begin
      s2_q     <= s1_q;
      s2_pos_q <= POS_W'(s1_row_q * fc_info.in_w) + POS_W'(s1_col_q);
    end
  end

  // STAGE 3: POSITION TIMES CHANNELS
  always_ff @(posedge clk) begin
    if (s2_valid_q && s3_ready) begin
      s3_q         <= s2_q;
      s3_product_q <= FC_INDEX_W'(s2_pos_q * fc_info.in_c);
    end
  end

  // STAGE 4: INDEX
  always_ff @(posedge clk) begin
    if (s3_valid_q && s4_ready) begin
      s4_q       <= s3_q;
      s4_index_q <= s3_product_q + FC_INDEX_W'(s3_q.chan);
    end
  end

  // Indices at or above the input count have no pointer and are dropped.
  assign s4_keep = s4_q.token || (s4_q.live && ({8'd0, s4_index_q} < fc_info.inputs));

  // STAGE 5: ISSUE
  cmb_issue_t item;

  always_comb begin
    item            = '0;
    item.token      = s4_q.token;
    item.token_half = job_info.half;
    item.sub        = job_info.weight_sub;
    if (!s4_q.token) begin
      item.waddr          = fc_info.ptr_base + WGT_AW'(s4_index_q >> 3);
      item.fc_slot        = s4_index_q[2:0];
      item.op.value       = s4_q.value;
      item.op.tgt[0].half = job_info.half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_q <= '0;
    end else if (s4_valid_q && s4_keep && s5_ready) begin
      s5_q <= item;
    end
  end

  logic all_ready;
  logic blocked;

  assign all_ready    = &issue_ready;
  assign blocked      = busy[job_info.half];
  assign fire         = s5_valid_q && all_ready && !blocked;

  assign issue_valid  = fire;
  assign issue_item   = s5_q;
  assign event_issued = fire && !s5_q.token;
  assign token_issued = fire && s5_q.token;
  assign hazard_wait  = s5_valid_q && !s5_q.token && blocked;
  assign weight_wait  = s5_valid_q && !blocked && !all_ready;

endmodule
