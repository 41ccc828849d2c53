// APB4 register file of the command processor.
module cmb_cmdproc_regs
  import cmb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          cmb_apb_if.sub apb,

    // CONTROL TO THE RING
    output logic              enable,
    output logic [AXI_AW-1:0] ring_base,
    output logic [      15:0] ring_head,
    output logic [      15:0] ring_tail,
    output logic [      15:0] ring_next,  // slot after the tail, a cycle late
    output logic              abort_req,  // pulse
    output logic              clear_req,  // pulse
    output logic              irq,

    // STATUS FROM THE RING
    input logic              busy,
    input logic              halted,
    input logic              aborting,
    input logic              tail_advance,
    input logic              tail_to_head,
    input logic              enable_clear,
    input logic              tag_write,
    input logic [      15:0] tag,
    input logic              irq_cmd_set,
    input logic              irq_error_set,
    input logic              irq_aborted_set,
    input logic              err_write,
    input logic [      31:0] err_cause,
    input logic [AXI_AW-1:0] err_addr,
    input logic              err_clear,

    // COUNTERS
    input logic [31:0] cnt_cycles,
    input logic [31:0] cnt_events,
    input logic [63:0] cnt_macs,
    input logic [31:0] cnt_stall_hazard,
    input logic [31:0] cnt_stall_input,
    input logic [31:0] cnt_stall_output,
    input logic [31:0] cnt_stall_weight,
    input logic [31:0] cnt_stall_block,
    input logic [31:0] cnt_layers
);

  // OFFSETS
  localparam logic [APB_AW-1:2] A_ID = 10'h000;
  localparam logic [APB_AW-1:2] A_CTRL = 10'h001;
  localparam logic [APB_AW-1:2] A_STATUS = 10'h002;
  localparam logic [APB_AW-1:2] A_RING_BASE_LO = 10'h004;
  localparam logic [APB_AW-1:2] A_RING_BASE_HI = 10'h005;
  localparam logic [APB_AW-1:2] A_RING_SIZE = 10'h006;
  localparam logic [APB_AW-1:2] A_RING_HEAD = 10'h007;
  localparam logic [APB_AW-1:2] A_RING_TAIL = 10'h008;
  localparam logic [APB_AW-1:2] A_IRQ_STATUS = 10'h009;
  localparam logic [APB_AW-1:2] A_IRQ_ENABLE = 10'h00A;
  localparam logic [APB_AW-1:2] A_ERR_CAUSE = 10'h00B;
  localparam logic [APB_AW-1:2] A_ERR_ADDR_LO = 10'h00C;
  localparam logic [APB_AW-1:2] A_ERR_ADDR_HI = 10'h00D;
  localparam logic [APB_AW-1:2] A_LAST_TAG = 10'h00E;
  localparam logic [APB_AW-1:2] A_CNT_CYCLES = 10'h010;
  localparam logic [APB_AW-1:2] A_CNT_EVENTS = 10'h011;
  localparam logic [APB_AW-1:2] A_CNT_MACS_LO = 10'h012;
  localparam logic [APB_AW-1:2] A_CNT_MACS_HI = 10'h013;
  localparam logic [APB_AW-1:2] A_CNT_STALL_HAZARD = 10'h014;
  localparam logic [APB_AW-1:2] A_CNT_STALL_INPUT = 10'h015;
  localparam logic [APB_AW-1:2] A_CNT_STALL_OUTPUT = 10'h016;
  localparam logic [APB_AW-1:2] A_CNT_STALL_WEIGHT = 10'h017;
  localparam logic [APB_AW-1:2] A_CNT_LAYERS = 10'h018;
  localparam logic [APB_AW-1:2] A_CNT_STALL_BLOCK = 10'h019;

  localparam logic [31:0] ID_VALUE = 32'h434D_4201;

  // ACCESS
  logic              ready_q;
  logic [APB_AW-1:2] word;
  logic              mapped;
  logic              access;
  logic              write;
  logic [      31:0] read_value;

  assign word   = apb.paddr[APB_AW-1:2];
  assign access = apb.psel && apb.penable && ready_q;
  assign write  = access && apb.pwrite && mapped;

  // Ready stays low through reset and the cycle in which reset is released.
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  // REGISTERS
  logic              enable_q;
  logic [AXI_AW-1:4] ring_base_q;
  logic [      15:0] ring_size_q;
  logic [      15:0] ring_head_q;
  logic [      15:0] ring_tail_q;
  logic [       2:0] irq_status_q;
  logic [       2:0] irq_enable_q;
  logic              irq_q;
  logic [      31:0] err_cause_q;
  logic [AXI_AW-1:0] err_addr_q;
  logic [      15:0] last_tag_q;
  logic [      15:0] ring_next_q;
  logic [      31:0] write_value;
  logic [       2:0] irq_set;
  logic [       2:0] irq_clear;

  assign write_value = merge_bytes(read_value, apb.pwdata, apb.pstrb);
  assign irq_set     = {irq_aborted_set, irq_error_set, irq_cmd_set};
  assign irq_clear   = (write && (word == A_IRQ_STATUS) && apb.pstrb[0]) ? apb.pwdata[2:0] : 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      ring_base_q  <= '0;
      ring_size_q  <= '0;
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      err_cause_q  <= '0;
      err_addr_q   <= '0;
      last_tag_q   <= '0;
      ring_next_q  <= '0;
      abort_req    <= 1'b0;
      clear_req    <= 1'b0;
    end else begin
      abort_req <= 1'b0;
      clear_req <= 1'b0;

      // control
      if (enable_clear) enable_q <= 1'b0;
      if (write && (word == A_CTRL) && apb.pstrb[0]) begin
        enable_q  <= apb.pwdata[0];
        abort_req <= apb.pwdata[1];
        clear_req <= apb.pwdata[2] && !apb.pwdata[1];
      end

      // ring
      if (tail_to_head) begin
        ring_tail_q <= ring_head_q;
      end else if (tail_advance) begin
        ring_tail_q <= (ring_tail_q + 16'd1 >= ring_size_q) ? '0 : ring_tail_q + 16'd1;
      end
      if (write && !busy) begin
        unique case (word)
          A_RING_BASE_LO: begin
            ring_base_q[31:4] <= write_value[31:4];
            ring_head_q       <= '0;
            ring_tail_q       <= '0;
          end
          A_RING_BASE_HI: ring_base_q[AXI_AW-1:32] <= write_value[AXI_AW-33:0];
          A_RING_SIZE:    ring_size_q <= write_value[15:0];
          default: ;
        endcase
      end
      if (write && (word == A_RING_HEAD) && (write_value[15:0] < ring_size_q)) begin
        ring_head_q <= write_value[15:0];
      end
      // The slot after the tail lags the tail by a cycle. Only the read-ahead uses it, and that
      // starts well after a tail move.
      ring_next_q  <= (ring_tail_q + 16'd1 >= ring_size_q) ? '0 : ring_tail_q + 16'd1;

      // interrupts
      // A new status event wins over a clearing write to the same bit.
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write && (word == A_IRQ_ENABLE)) irq_enable_q <= write_value[2:0];
      // The port is taken through a synchronizer on another clock, so irq leaves from its own
      // flop, a cycle behind the two registers, and cannot glitch while they switch.
      irq_q <= |(irq_status_q & irq_enable_q);

      // error and completion
      if (err_write) begin
        err_cause_q <= err_cause;
        err_addr_q  <= err_addr;
      end else if (err_clear) begin
        err_cause_q <= '0;
        err_addr_q  <= '0;
      end
      if (tag_write) last_tag_q <= tag;
    end
  end

  // READ
  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    unique case (word)
      A_ID:               read_value = ID_VALUE;
      A_CTRL:             read_value = {31'd0, enable_q};
      A_STATUS:           read_value = {29'd0, aborting, halted, busy};
      A_RING_BASE_LO:     read_value = {ring_base_q[31:4], 4'd0};
      A_RING_BASE_HI:     read_value = 32'(ring_base_q[AXI_AW-1:32]);
      A_RING_SIZE:        read_value = {16'd0, ring_size_q};
      A_RING_HEAD:        read_value = {16'd0, ring_head_q};
      A_RING_TAIL:        read_value = {16'd0, ring_tail_q};
      A_IRQ_STATUS:       read_value = {29'd0, irq_status_q};
      A_IRQ_ENABLE:       read_value = {29'd0, irq_enable_q};
      A_ERR_CAUSE:        read_value = err_cause_q;
      A_ERR_ADDR_LO:      read_value = err_addr_q[31:0];
      A_ERR_ADDR_HI:      read_value = 32'(err_addr_q[AXI_AW-1:32]);
      A_LAST_TAG:         read_value = {16'd0, last_tag_q};
      A_CNT_CYCLES:       read_value = cnt_cycles;
      A_CNT_EVENTS:       read_value = cnt_events;
      A_CNT_MACS_LO:      read_value = cnt_macs[31:0];
      A_CNT_MACS_HI:      read_value = cnt_macs[63:32];
      A_CNT_STALL_HAZARD: read_value = cnt_stall_hazard;
      A_CNT_STALL_INPUT:  read_value = cnt_stall_input;
      A_CNT_STALL_OUTPUT: read_value = cnt_stall_output;
      A_CNT_STALL_WEIGHT: read_value = cnt_stall_weight;
      A_CNT_LAYERS:       read_value = cnt_layers;
      A_CNT_STALL_BLOCK:  read_value = cnt_stall_block;
      default:            mapped = 1'b0;
    endcase
  end

  assign apb.pready  = ready_q;
  assign apb.prdata  = (access && !apb.pwrite && mapped) ? read_value : '0;
  assign apb.pslverr = access && !mapped;

  // OUTPUTS
  assign enable      = enable_q;
  assign ring_base   = {ring_base_q, 4'd0};
  assign ring_head   = ring_head_q;
  assign ring_tail   = ring_tail_q;
  assign ring_next   = ring_next_q;
  assign irq         = irq_q;

endmodule
