// Assertions of the APB register file against a model of the register map.
module cmb_cmdproc_regs_chk
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [APB_AW-1:0] paddr,
    input logic [APB_DW-1:0] pwdata,
    input logic [       3:0] pstrb,
    input logic              pready,
    input logic [APB_DW-1:0] prdata,
    input logic              pslverr,

    // OUTPUTS
    input logic              enable,
    input logic [AXI_AW-1:0] ring_base,
    input logic [      15:0] ring_head,
    input logic [      15:0] ring_tail,
    input logic              abort_req,
    input logic              clear_req,
    input logic              irq,

    // RING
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

  // REGISTER MAP
  typedef enum logic [9:0] {
    R_ID               = 10'h000,
    R_CTRL             = 10'h001,
    R_STATUS           = 10'h002,
    R_RING_BASE_LO     = 10'h004,
    R_RING_BASE_HI     = 10'h005,
    R_RING_SIZE        = 10'h006,
    R_RING_HEAD        = 10'h007,
    R_RING_TAIL        = 10'h008,
    R_IRQ_STATUS       = 10'h009,
    R_IRQ_ENABLE       = 10'h00A,
    R_ERR_CAUSE        = 10'h00B,
    R_ERR_ADDR_LO      = 10'h00C,
    R_ERR_ADDR_HI      = 10'h00D,
    R_LAST_TAG         = 10'h00E,
    R_CNT_CYCLES       = 10'h010,
    R_CNT_EVENTS       = 10'h011,
    R_CNT_MACS_LO      = 10'h012,
    R_CNT_MACS_HI      = 10'h013,
    R_CNT_STALL_HAZARD = 10'h014,
    R_CNT_STALL_INPUT  = 10'h015,
    R_CNT_STALL_OUTPUT = 10'h016,
    R_CNT_STALL_WEIGHT = 10'h017,
    R_CNT_LAYERS       = 10'h018,
    R_CNT_STALL_BLOCK  = 10'h019
  } reg_e;

  logic [ 9:0] word;
  logic        access;
  logic        in_map;
  logic        write;
  logic [31:0] strobe_mask;

  assign word   = paddr[APB_AW-1:2];
  assign access = psel && penable && pready;
  assign write  = access && pwrite && in_map;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  always_comb begin
    in_map = 1'b1;
    case (word)
      R_ID, R_CTRL, R_STATUS, R_RING_BASE_LO, R_RING_BASE_HI, R_RING_SIZE, R_RING_HEAD,
      R_RING_TAIL, R_IRQ_STATUS, R_IRQ_ENABLE, R_ERR_CAUSE, R_ERR_ADDR_LO, R_ERR_ADDR_HI,
      R_LAST_TAG, R_CNT_CYCLES, R_CNT_EVENTS, R_CNT_MACS_LO, R_CNT_MACS_HI, R_CNT_STALL_HAZARD,
      R_CNT_STALL_INPUT, R_CNT_STALL_OUTPUT, R_CNT_STALL_WEIGHT, R_CNT_LAYERS,
      R_CNT_STALL_BLOCK:
      ;
      default: in_map = 1'b0;
    endcase
  end

  // MODEL REGISTERS
  logic        model_valid_q;  // a reset was seen
  logic        enable_q;
  logic [31:0] base_lo_q;  // bits 31:4 held, 3:0 zero
  logic [ 7:0] base_hi_q;
  logic [15:0] size_q;
  logic [15:0] head_q;
  logic [15:0] tail_q;
  logic [ 2:0] irq_status_q;
  logic [ 2:0] irq_enable_q;
  logic        irq_q;  // enabled status of the last cycle
  logic [31:0] err_cause_q;
  logic [39:0] err_addr_q;
  logic [15:0] last_tag_q;
  logic        abort_q;
  logic        clear_q;
  logic [31:0] written;
  logic [31:0] expected;
  logic [15:0] tail_step;

  // Bytes not strobed keep the register's read value.
  assign written   = (pwdata & strobe_mask) | (expected & ~strobe_mask);
  assign tail_step = (17'(tail_q) + 17'd1 >= 17'(size_q)) ? 16'd0 : tail_q + 16'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid_q <= 1'b1;
      enable_q      <= 1'b0;
      base_lo_q     <= '0;
      base_hi_q     <= '0;
      size_q        <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      irq_q         <= 1'b0;
      err_cause_q   <= '0;
      err_addr_q    <= '0;
      last_tag_q    <= '0;
      abort_q       <= 1'b0;
      clear_q       <= 1'b0;
    end else begin
      abort_q <= 1'b0;
      clear_q <= 1'b0;

      // abort completion clears ENABLE, and a write in the same cycle is the later one
      if (enable_clear) enable_q <= 1'b0;
      if (write && (word == R_CTRL) && pstrb[0]) begin
        enable_q <= pwdata[0];
        abort_q  <= pwdata[1];
        clear_q  <= pwdata[2] && !pwdata[1];
      end

      // ring registers, the base and size only while not busy
      if (tail_to_head) tail_q <= head_q;
      else if (tail_advance) tail_q <= tail_step;
      if (write && !busy && (word == R_RING_BASE_LO)) begin
        base_lo_q <= {written[31:4], 4'd0};
        head_q    <= '0;
        tail_q    <= '0;
      end
      if (write && !busy && (word == R_RING_BASE_HI)) base_hi_q <= written[7:0];
      if (write && !busy && (word == R_RING_SIZE)) size_q <= written[15:0];
      if (write && (word == R_RING_HEAD) && (written[15:0] < size_q)) head_q <= written[15:0];

      // interrupts, where a new event wins over a clearing write
      irq_status_q <= (irq_status_q & ~((write && (word == R_IRQ_STATUS)) ? (pwdata[2:0] & strobe_mask[2:0]) : 3'd0))
                      | {irq_aborted_set, irq_error_set, irq_cmd_set};
      if (write && (word == R_IRQ_ENABLE)) irq_enable_q <= written[2:0];
      irq_q <= (irq_status_q & irq_enable_q) != '0;

      // status from the ring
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

  // EXPECTED READ VALUE
  always_comb begin
    case (word)
      R_ID:               expected = 32'h434D_4201;
      R_CTRL:             expected = {31'd0, enable_q};
      R_STATUS:           expected = {29'd0, aborting, halted, busy};
      R_RING_BASE_LO:     expected = base_lo_q;
      R_RING_BASE_HI:     expected = {24'd0, base_hi_q};
      R_RING_SIZE:        expected = {16'd0, size_q};
      R_RING_HEAD:        expected = {16'd0, head_q};
      R_RING_TAIL:        expected = {16'd0, tail_q};
      R_IRQ_STATUS:       expected = {29'd0, irq_status_q};
      R_IRQ_ENABLE:       expected = {29'd0, irq_enable_q};
      R_ERR_CAUSE:        expected = err_cause_q;
      R_ERR_ADDR_LO:      expected = err_addr_q[31:0];
      R_ERR_ADDR_HI:      expected = {24'd0, err_addr_q[39:32]};
      R_LAST_TAG:         expected = {16'd0, last_tag_q};
      R_CNT_CYCLES:       expected = cnt_cycles;
      R_CNT_EVENTS:       expected = cnt_events;
      R_CNT_MACS_LO:      expected = cnt_macs[31:0];
      R_CNT_MACS_HI:      expected = cnt_macs[63:32];
      R_CNT_STALL_HAZARD: expected = cnt_stall_hazard;
      R_CNT_STALL_INPUT:  expected = cnt_stall_input;
      R_CNT_STALL_OUTPUT: expected = cnt_stall_output;
      R_CNT_STALL_WEIGHT: expected = cnt_stall_weight;
      R_CNT_LAYERS:       expected = cnt_layers;
      R_CNT_STALL_BLOCK:  expected = cnt_stall_block;
      default:            expected = '0;
    endcase
  end

  // READS, ERRORS AND OUTPUTS
  // The reset term sits inside the properties, because the simulators sample a disable clause at
  // different times. Reads of unaligned addresses are left to the bus.
  logic aligned;

  assign aligned = (paddr[1:0] == 2'b00);

  a_read_value :
  assert property (@(posedge clk) (rst_n && model_valid_q && access && !pwrite && in_map && aligned)
    |-> prdata == expected)
  else $error("register %0h read %0h, expected %0h", paddr, prdata, expected);

  a_read_only_in_access :
  assert property (@(posedge clk) (rst_n && !(access && !pwrite)) |-> prdata == '0);

  a_error_unmapped :
  assert property (@(posedge clk) (rst_n && aligned) |-> pslverr == (access && !in_map));

  a_outputs :
  assert property (@(posedge clk) (rst_n && model_valid_q)
    |-> (enable == enable_q) && (ring_base == {base_hi_q, base_lo_q}) && (ring_head == head_q)
        && (ring_tail == tail_q) && (abort_req == abort_q) && (clear_req == clear_q)
        && (irq == irq_q));

endmodule

bind cmb_cmdproc_regs cmb_cmdproc_regs_chk u_cmb_cmdproc_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (apb.psel),
    .penable         (apb.penable),
    .pwrite          (apb.pwrite),
    .paddr           (apb.paddr),
    .pwdata          (apb.pwdata),
    .pstrb           (apb.pstrb),
    .pready          (apb.pready),
    .prdata          (apb.prdata),
    .pslverr         (apb.pslverr),
    .enable          (enable),
    .ring_base       (ring_base),
    .ring_head       (ring_head),
    .ring_tail       (ring_tail),
    .abort_req       (abort_req),
    .clear_req       (clear_req),
    .irq             (irq),
    .busy            (busy),
    .halted          (halted),
    .aborting        (aborting),
    .tail_advance    (tail_advance),
    .tail_to_head    (tail_to_head),
    .enable_clear    (enable_clear),
    .tag_write       (tag_write),
    .tag             (tag),
    .irq_cmd_set     (irq_cmd_set),
    .irq_error_set   (irq_error_set),
    .irq_aborted_set (irq_aborted_set),
    .err_write       (err_write),
    .err_cause       (err_cause),
    .err_addr        (err_addr),
    .err_clear       (err_clear),
    .cnt_cycles      (cnt_cycles),
    .cnt_events      (cnt_events),
    .cnt_macs        (cnt_macs),
    .cnt_stall_hazard(cnt_stall_hazard),
    .cnt_stall_input (cnt_stall_input),
    .cnt_stall_output(cnt_stall_output),
    .cnt_stall_weight(cnt_stall_weight),
    .cnt_stall_block (cnt_stall_block),
    .cnt_layers      (cnt_layers)
);
