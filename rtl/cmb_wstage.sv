// Weight stager: per-PE issue queues, weight and FC entry reads, and the operations toward the PEs.
module cmb_wstage #(
    parameter int NUM_PE      = cmb_pkg::NUM_PE,
    parameter int QUEUE_DEPTH = 16,
    parameter int LIST_DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input cmb_pkg::cmb_desc_t desc,
    cmb_issue_if.stage issue,
    cmb_wrd_if.req wrd,
    cmb_pe_if.stage pe,
    output logic [8:0] stat_macs  // valid FC entries applied to the PEs, zero outside FC
);

  import cmb_pkg::*;

  // Read data follows a grant by a fixed latency, so the read slots know when it arrives and the
  // checker holds rvalid against them.
  logic unused_rvalid;
  logic unused_desc;

  assign unused_rvalid = ^wrd.rvalid;
  assign unused_desc   = ^desc;

  logic live;

  assign live = rst_n && !flush;

  // PER PE
  logic [NUM_PE-1:0][FC_COUNT_W-1:0] entries;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe

    logic queue_ready;

    assign issue.ready[p] = queue_ready && live;

    // LAYER SETTINGS
    // Each PE takes its own copy, so that no settings register drives all 16 PEs. The descriptor
    // holds still while a layer's items are in the stager, because the layer completes only after
    // fire has taken the halves of its last tokens.
    (* keep *)logic              fc_mode_q;
    (* keep *)logic              int4_q;
    (* keep *)logic [WGT_AW-1:0] entry_base_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fc_mode_q    <= 1'b0;
        int4_q       <= 1'b0;
        entry_base_q <= '0;
      end else begin
        fc_mode_q    <= (desc.ctrl.mode == MODE_FC);
        int4_q       <= desc.ctrl.int4;
        entry_base_q <= desc.fc_entry_base;
      end
    end

    cmb_wstage_pe #(
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .LIST_DEPTH (LIST_DEPTH)
    ) u_pe (
        .clk           (clk),
        .rst_n         (live),
        .fc_mode       (fc_mode_q),
        .int4          (int4_q),
        .entry_base    (entry_base_q),
        .issue_valid   (issue.valid[p]),
        .issue_ready   (queue_ready),
        .issue_item    (issue.item[p]),
        .rd_valid      (wrd.valid[p]),
        .rd_ready      (wrd.ready[p]),
        .rd_sub        (wrd.sub[p]),
        .rd_addr       (wrd.addr[p]),
        .rd_data       (wrd.rdata[p]),
        .out_valid     (pe.valid[p]),
        .out_token     (pe.token[p]),
        .out_token_half(pe.token_half[p]),
        .out_op        (pe.op[p]),
        .out_weight    (pe.weight[p]),
        .out_value     (pe.value[p]),
        .out_entries   (entries[p])
    );

  end

  // EFFECTUAL PRODUCTS
  logic [8:0] entry_sum;

  always_comb begin
    entry_sum = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      entry_sum = entry_sum + 9'(entries[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_macs <= '0;
    end else begin
      stat_macs <= entry_sum;
    end
  end

endmodule
