// Per-command performance counters, latched together when a layer or merge completes.
module cmb_cmdproc_count (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,               // command fetch accepted, or a read-ahead command taken over
    input  logic        stop,                // layer or merge finished
    input  logic        latch,               // layer or merge completed
    input  logic [ 4:0] stat_events,
    input  logic [15:0] stat_macs,
    input  logic        stat_stall_hazard,
    input  logic        stat_stall_input,
    input  logic        stat_stall_output,
    input  logic        stat_stall_weight,
    input  logic        stat_stall_block,
    input  logic [ 8:0] stage_macs,          // FC products, counted when the stager applies them
    input  logic [ 4:0] merge_events,
    input  logic [15:0] merge_macs,
    input  logic        merge_stall_input,
    input  logic        merge_stall_output,
    output logic [31:0] cnt_cycles,
    output logic [31:0] cnt_events,
    output logic [63:0] cnt_macs,
    output logic [31:0] cnt_stall_hazard,
    output logic [31:0] cnt_stall_input,
    output logic [31:0] cnt_stall_output,
    output logic [31:0] cnt_stall_weight,
    output logic [31:0] cnt_stall_block,
    output logic [31:0] cnt_layers
);

  // INPUT REGISTERS
  // The merge pulses come from logic in the merge unit, so they take one more register stage.
  // A layer and a merge never run together, so their pulses simply add.
  logic [ 4:0] merge_events_q;
  logic [15:0] merge_macs_q;
  logic        merge_input_q;
  logic        merge_output_q;
  logic [ 5:0] event_q;
  logic [16:0] macs_q;  // at most 576 + 288 + the merge's
  logic        hazard_q;
  logic        input_q;
  logic        output_q;
  logic        weight_q;
  logic        block_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_events_q <= '0;
      merge_macs_q   <= '0;
      merge_input_q  <= 1'b0;
      merge_output_q <= 1'b0;
      event_q        <= '0;
      macs_q         <= '0;
      hazard_q       <= 1'b0;
      input_q        <= 1'b0;
      output_q       <= 1'b0;
      weight_q       <= 1'b0;
      block_q        <= 1'b0;
    end else begin
      merge_events_q <= merge_events;
      merge_macs_q   <= merge_macs;
      merge_input_q  <= merge_stall_input;
      merge_output_q <= merge_stall_output;
      event_q        <= 6'(stat_events) + 6'(merge_events_q);
      macs_q         <= ((stat_events != '0) ? 17'(stat_macs) : '0) + 17'(stage_macs)
                        + 17'(merge_macs_q);
      hazard_q       <= stat_stall_hazard;
      input_q        <= stat_stall_input || merge_input_q;
      output_q       <= stat_stall_output || merge_output_q;
      weight_q       <= stat_stall_weight;
      block_q        <= stat_stall_block;
    end
  end

  // RUNNING COUNTS
  // The MAC count adds in two 32-bit halves, the upper half one cycle behind through a
  // registered carry, to keep a 64-bit carry chain out of one cycle.
  logic        counting_q;
  logic [31:0] run_cycles_q;
  logic [31:0] run_events_q;
  logic [31:0] run_macs_lo_q;
  logic [31:0] run_macs_hi_q;
  logic        macs_carry_q;
  logic [31:0] run_hazard_q;
  logic [31:0] run_input_q;
  logic [31:0] run_output_q;
  logic [31:0] run_weight_q;
  logic [31:0] run_block_q;
  logic [32:0] macs_lo_sum;

  assign macs_lo_sum = {1'b0, run_macs_lo_q} + 33'(macs_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting_q    <= 1'b0;
      run_cycles_q  <= '0;
      run_events_q  <= '0;
      run_macs_lo_q <= '0;
      run_macs_hi_q <= '0;
      macs_carry_q  <= 1'b0;
      run_hazard_q  <= '0;
      run_input_q   <= '0;
      run_output_q  <= '0;
      run_weight_q  <= '0;
      run_block_q   <= '0;
    end else if (start) begin
      counting_q    <= 1'b1;
      run_cycles_q  <= 32'd1;
      run_events_q  <= '0;
      run_macs_lo_q <= '0;
      run_macs_hi_q <= '0;
      macs_carry_q  <= 1'b0;
      run_hazard_q  <= '0;
      run_input_q   <= '0;
      run_output_q  <= '0;
      run_weight_q  <= '0;
      run_block_q   <= '0;
    end else begin
      if (counting_q) run_cycles_q <= run_cycles_q + 32'd1;
      if (stop) counting_q <= 1'b0;
      run_events_q  <= run_events_q + 32'(event_q);
      run_macs_lo_q <= macs_lo_sum[31:0];
      macs_carry_q  <= macs_lo_sum[32];
      run_macs_hi_q <= run_macs_hi_q + 32'(macs_carry_q);
      run_hazard_q  <= run_hazard_q + 32'(hazard_q);
      run_input_q   <= run_input_q + 32'(input_q);
      run_output_q  <= run_output_q + 32'(output_q);
      run_weight_q  <= run_weight_q + 32'(weight_q);
      run_block_q   <= run_block_q + 32'(block_q);
    end
  end

  // LATCHED COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_cycles       <= '0;
      cnt_events       <= '0;
      cnt_macs         <= '0;
      cnt_stall_hazard <= '0;
      cnt_stall_input  <= '0;
      cnt_stall_output <= '0;
      cnt_stall_weight <= '0;
      cnt_stall_block  <= '0;
      cnt_layers       <= '0;
    end else if (latch) begin
      cnt_cycles       <= run_cycles_q;
      cnt_events       <= run_events_q;
      cnt_macs         <= {run_macs_hi_q + 32'(macs_carry_q), run_macs_lo_q};
      cnt_stall_hazard <= run_hazard_q;
      cnt_stall_input  <= run_input_q;
      cnt_stall_output <= run_output_q;
      cnt_stall_weight <= run_weight_q;
      cnt_stall_block  <= run_block_q;
      cnt_layers       <= cnt_layers + 32'd1;
    end
  end

endmodule
