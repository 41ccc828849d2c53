// Weight stager: per-PE issue queues, weight word reads and the operation register toward the PEs.
module cmb_wstage #(
  parameter int NUM_PE      = cmb_pkg::NUM_PE,
  parameter int QUEUE_DEPTH = 4
) (
  input logic               clk,
  input logic               rst_n,
  input logic               flush,
  input cmb_pkg::cmb_desc_t desc,
        cmb_issue_if.stage  issue,
        cmb_wrd_if.req      wrd,
        cmb_pe_if.stage     pe
);

  import cmb_pkg::*;

  localparam int READ_STAGES = SPAD_RD_LATENCY;

  // Only INT8 weights are unpacked so far, and nothing else in the descriptor concerns this unit.
  // Read data follows a grant by a fixed latency, so the read slots know when it arrives and the
  // checker holds rvalid against them.
  logic unused_desc;
  logic unused_rvalid;

  assign unused_desc   = ^desc;
  assign unused_rvalid = ^wrd.rvalid;

  logic live;

  assign live = rst_n && !flush;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe

    // ISSUE QUEUE
    // Flush empties the queue through its reset.
    logic       queue_ready;
    logic       head_valid;
    logic       head_pop;
    cmb_issue_t head;

    cmb_fifo #(
      .WIDTH($bits(cmb_issue_t)),
      .DEPTH(QUEUE_DEPTH)
    ) u_queue (
      .clk      (clk),
      .rst_n    (live),
      .in_valid (issue.valid[p]),
      .in_ready (queue_ready),
      .in_data  (issue.item[p]),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()                 // ready alone tells when there is space
      // verilator lint_on PINCONNECTEMPTY
    );

    assign issue.ready[p] = queue_ready && live;

    // INT4 and FC fields are not read yet
    logic unused_head;

    assign unused_head = ^{head.nibble, head.fc_slot};

    // WEIGHT READ
    // Tokens leave the queue without a read and take the same slots as events, which keeps order.
    assign wrd.valid[p]   = live && head_valid && !head.token;
    assign wrd.sub[p]     = head.sub;
    assign wrd.addr[p]    = head.waddr;
    assign head_pop       = live && head_valid && (head.token || wrd.ready[p]);

    logic       [READ_STAGES-1:0] slot_valid_q;
    logic       [READ_STAGES-1:0] slot_token_q;
    logic       [READ_STAGES-1:0] slot_token_half_q;
    cmb_pe_op_t [READ_STAGES-1:0] slot_op_q;

    always_ff @(posedge clk) begin
      if (!live) begin
        slot_valid_q      <= '0;
        slot_token_q      <= '0;
        slot_token_half_q <= '0;
      end else begin
        slot_valid_q[0]      <= head_pop;
        slot_token_q[0]      <= head_pop && head.token;
        slot_token_half_q[0] <= head_pop && head.token && head.token_half;
        for (int s = 1; s < READ_STAGES; s++) begin
          slot_valid_q[s]      <= slot_valid_q[s-1];
          slot_token_q[s]      <= slot_token_q[s-1];
          slot_token_half_q[s] <= slot_token_half_q[s-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (head_pop) begin
        slot_op_q[0] <= head.op;
      end
      for (int s = 1; s < READ_STAGES; s++) begin
        if (slot_valid_q[s-1]) begin
          slot_op_q[s] <= slot_op_q[s-1];
        end
      end
    end

    // WEIGHT UNPACK
    // INT8 word: byte 9 l + m is the weight of lane l and multiplier m.
    logic                             arrive_event;
    logic [LANES-1:0][MULTS-1:0][7:0] weight;

    assign arrive_event = slot_valid_q[READ_STAGES-1] && !slot_token_q[READ_STAGES-1];

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        for (int m = 0; m < MULTS; m++) begin
          weight[l][m] = wrd.rdata[p][8*(MULTS*l+m)+:8];
        end
      end
    end

    // OPERATION REGISTER
    always_ff @(posedge clk) begin
      if (!live) begin
        pe.valid[p]      <= 1'b0;
        pe.token[p]      <= 1'b0;
        pe.token_half[p] <= 1'b0;
      end else begin
        pe.valid[p]      <= arrive_event;
        pe.token[p]      <= slot_token_q[READ_STAGES-1];
        pe.token_half[p] <= slot_token_half_q[READ_STAGES-1];
      end
    end

    always_ff @(posedge clk) begin
      if (arrive_event) begin
        pe.op[p]     <= slot_op_q[READ_STAGES-1];
        pe.weight[p] <= weight;
      end
    end

  end

endmodule
