// AXI write side of the store engine: packet bursts, pointer entries, responses and errors.
module cmb_dma_store_wr
  import cmb_pkg::*;
  import cmb_dma_store_pkg::*;
#(
    parameter int OUTSTANDING = MAX_OUTSTANDING  // write bursts in flight
) (
    input logic              clk,
    input logic              rst_n,
    input logic [AXI_AW-1:0] out_region,
    input logic [      31:0] out_region_bytes,
    input logic              stop,

    // PACKET BEATS
    input  logic                   beat_valid,
    output logic                   beat_ready,
    input  logic [     AXI_DW-1:0] beat_data,
    input  logic                   bound_valid,
    output logic                   bound_ready,
    input  logic [JOB_BEATS_W-1:0] bound_beats,

    // POINTER ENTRIES
    input  logic       ptr_valid,
    output logic       ptr_ready,
    input  store_ptr_t ptr,

    // JOB SLOTS
    input  logic [SLOTS-1:0] slot_first,       // first_of_layer of the job in each slot
    output logic             data_done_valid,  // every burst of the slot's job is issued
    output logic             data_done_slot,
    output logic             ptr_done_valid,   // every table entry of the slot's job is issued
    output logic             ptr_done_slot,
    output logic [SLOTS-1:0] slot_quiet,       // no write of the slot outstanding

    // AXI WRITE CHANNELS
    output logic [  AXI_IDW-1:0] awid,
    output logic [   AXI_AW-1:0] awaddr,
    output logic [          7:0] awlen,
    output logic                 awvalid,
    input  logic                 awready,
    output logic [   AXI_DW-1:0] wdata,
    output logic [AXI_STRBW-1:0] wstrb,
    output logic                 wlast,
    output logic                 wvalid,
    input  logic                 wready,
    input  logic [  AXI_IDW-1:0] bid,
    input  logic [          1:0] bresp,
    input  logic                 bvalid,
    input  logic                 bready,

    // STATUS
    output logic                   halt,
    output logic                   error,
    output cmb_err_e               error_cause,
    output cmb_chan_e              error_chan,
    output logic      [AXI_AW-1:0] error_addr,
    output logic                   writes_idle
);

  localparam int BEAT_DEPTH = 2 * MAX_BURST;
  localparam int PTRW_DEPTH = 4;  // entries between their AW and W
  localparam int AVAIL_W = $clog2(BEAT_DEPTH + 1);
  localparam int BURST_W = $clog2(MAX_BURST + 1);
  localparam int OUT_W = $clog2(OUTSTANDING + 1);
  localparam int REGION_W = 28;  // region size in beats
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int ORDER_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int BOUND_COUNT_W = $clog2(SLOTS + 1);
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic       is_ptr;
    logic [3:0] len;
  } order_t;

  typedef struct packed {
    logic              slot;
    logic [AXI_AW-1:0] addr;
  } issued_t;

  logic      [            REGION_W-1:0]            region_beats;

  // BURST FORMER STATE
  logic      [              AXI_AW-1:0]            next_addr_q;
  logic      [               BURST_W-1:0]            page_len_q;  // longest burst from next_addr_q
  logic      [            REGION_W-1:0]            region_left_q;
  logic                                            cur_slot_q;
  logic                                            started_q;
  logic      [         JOB_BEATS_W-1:0]            job_issued_q;
  logic      [             AVAIL_W-1:0]            avail_q;
  logic                                            known_q;  // the job's beat count is in rem_q
  logic      [         JOB_BEATS_W-1:0]            rem_q;

  logic                                            layer_restart;
  logic      [              AXI_AW-1:0]            base_addr;
  logic      [            REGION_W-1:0]            base_left;
  logic      [               BURST_W-1:0]            region_len;  // room at out_region
  logic      [               BURST_W-1:0]            max_len;
  logic      [               BURST_W-1:0]            data_len;
  logic                                            overflow;
  logic                                            form_cand;
  logic                                            form;
  logic                                            bound_seen;
  logic                                            job_close;

  logic      [                     8:0]            addr_low_sum;
  logic      [           AXI_AW-13:0]            addr_high;
  logic      [           AXI_AW-13:0]            addr_high_step;
  logic      [               BURST_W:0]            left_low_diff;
  logic      [      REGION_W-BURST_W-1:0]            left_high;
  logic      [      REGION_W-BURST_W-1:0]            left_high_step;
  logic      [               BURST_W:0]            rem_low_diff;
  logic      [   JOB_BEATS_W-BURST_W-1:0]            rem_high;
  logic      [   JOB_BEATS_W-BURST_W-1:0]            rem_high_step;
  logic      [               BURST_W:0]            issued_low_sum;
  logic      [   JOB_BEATS_W-BURST_W-1:0]            issued_high;
  logic      [   JOB_BEATS_W-BURST_W-1:0]            issued_high_step;

  // BURST CANDIDATE
  logic                                            cand_valid_q;
  logic      [              AXI_AW-1:0]            cand_addr_q;
  logic      [               BURST_W-1:0]            cand_len_q;
  logic                                            cand_slot_q;
  logic                                            cand_over_q;  // the burst passes the region end
  logic      [                     3:0]            cand_left_q;  // beats left in the region
  logic                                            data_cand;

  logic                                            bound_head_valid;
  logic      [         JOB_BEATS_W-1:0]            bound_head;
  logic      [       BOUND_COUNT_W-1:0]            bound_count;

  // AW STATE
  logic                                            awvalid_q;
  logic      [             AXI_IDW-1:0]            awid_q;
  logic      [              AXI_AW-1:0]            awaddr_q;
  logic      [                     3:0]            awlen_q;
  logic                                            aw_ptr_q;
  logic                                            aw_slot_q;
  logic                                            prefer_ptr_q;
  logic      [               SLOTS-1:0][OUT_W-1:0] out_count_q;

  logic                                            ptr_cand;
  logic                                            marker;
  logic                                            can_load;
  logic                                            load_ptr;
  logic                                            load_data;
  logic                                            aw_fire;
  logic                                            load_slot;
  logic      [                 OUT_W:0]            out_total;

  // ERROR STATE
  logic                                            stop_q;
  logic                                            error_q;
  cmb_err_e                                        error_cause_q;
  cmb_chan_e                                       error_chan_q;
  logic      [              AXI_AW-1:0]            error_addr_q;
  logic                                            b_fire;
  logic                                            b_is_ptr;
  logic                                            b_error;
  logic                                            halt_now;
  issued_t                                         b_head;

  // W STATE
  logic                                            order_valid;
  order_t                                          order_head;
  logic      [       ORDER_COUNT_W-1:0]            order_count;
  logic                                            order_in_ready;
  logic      [                     3:0]            w_beat_q;
  logic                                            w_fire;
  logic                                            data_head_valid;
  logic      [              AXI_DW-1:0]            data_head;
  logic      [        BEAT_COUNT_W-1:0]            beat_count;
  logic                                            ptrw_valid;
  logic      [              AXI_DW-1:0]            ptrw_head;
  logic      [$clog2(PTRW_DEPTH+1)-1:0]            ptrw_count;
  logic                                            ptrw_in_ready;

  logic                                            evt_b_valid;
  issued_t                                         evt_b_head;
  logic                                            evt_b_in_ready;
  logic      [       ORDER_COUNT_W-1:0]            evt_b_count;
  logic                                            ptr_b_valid;
  issued_t                                         ptr_b_head;
  logic                                            ptr_b_in_ready;
  logic      [       ORDER_COUNT_W-1:0]            ptr_b_count;

  assign region_beats = out_region_bytes[31:4];

  // Beats up to the end of the 4 KB page, at most one full burst
  function automatic logic [BURST_W-1:0] page_room(input logic [7:0] page_beat);
    return (page_beat[7:4] == 4'hf) ? BURST_W'(MAX_BURST) - BURST_W'(page_beat[3:0])
                                    : BURST_W'(MAX_BURST);
  endfunction

  // PACKET BEATS
  cmb_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_data),
      .out_valid(data_head_valid),
      .out_ready(w_fire && !order_head.is_ptr),
      .out_data (data_head),
      .count    (beat_count)
  );

  cmb_fifo #(
      .WIDTH(JOB_BEATS_W),
      .DEPTH(SLOTS)
  ) u_bound_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bound_valid),
      .in_ready (bound_ready),
      .in_data  (bound_beats),
      .out_valid(bound_head_valid),
      .out_ready(job_close),
      .out_data (bound_head),
      .count    (bound_count)
  );

  // BURST FORMER
  // The former works one cycle ahead of the address register and leaves each burst in the
  // candidate register. Its loop holds one short add and one compare: the room to the page end
  // is registered with the address, the region end and the job's remaining beats are found from
  // the low bits, and the high bits take a step that is formed beside them.
  // A job that starts a layer restarts the running address, and the restart also applies to a
  // job that ends without a beat, so that the next job continues from the right place.
  assign layer_restart = !started_q && slot_first[cur_slot_q];
  assign base_addr     = layer_restart ? out_region : next_addr_q;
  assign base_left     = layer_restart ? region_beats : region_left_q;
  assign region_len    = page_room(out_region[11:4]);
  assign max_len       = layer_restart ? region_len : page_len_q;

  // Without the job's end in sight only full bursts go out, so no burst is cut short. The cycle
  // in which the end shows up forms nothing and turns it into the remaining beats.
  assign bound_seen    = bound_head_valid && !known_q;

  always_comb begin
    if (known_q) begin
      data_len = ((rem_q[JOB_BEATS_W-1:BURST_W] == '0) && (rem_q[BURST_W-1:0] < max_len))
                 ? rem_q[BURST_W-1:0] : max_len;
    end else if (bound_head_valid) begin
      data_len = '0;
    end else begin
      data_len = (avail_q >= AVAIL_W'(max_len)) ? max_len : '0;
    end
  end

  assign overflow  = (base_left[REGION_W-1:BURST_W] == '0) && (data_len > base_left[BURST_W-1:0]);
  assign form_cand = (data_len != '0);
  assign form      = form_cand && (!cand_valid_q || load_data);
  assign job_close = known_q && (rem_q == '0);

  assign addr_low_sum   = {1'b0, base_addr[11:4]} + 9'(data_len);
  assign addr_high      = base_addr[AXI_AW-1:12];
  assign addr_high_step = addr_high + 1'b1;
  assign left_low_diff  = {1'b0, base_left[BURST_W-1:0]} - {1'b0, data_len};
  assign left_high      = base_left[REGION_W-1:BURST_W];
  assign left_high_step = left_high - 1'b1;
  assign rem_low_diff   = {1'b0, rem_q[BURST_W-1:0]} - {1'b0, data_len};
  assign rem_high       = rem_q[JOB_BEATS_W-1:BURST_W];
  assign rem_high_step  = rem_high - 1'b1;
  assign issued_low_sum = {1'b0, job_issued_q[BURST_W-1:0]} + {1'b0, data_len};
  assign issued_high    = job_issued_q[JOB_BEATS_W-1:BURST_W];
  assign issued_high_step = issued_high + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_addr_q   <= '0;
      page_len_q    <= BURST_W'(MAX_BURST);
      region_left_q <= '0;
      cur_slot_q    <= 1'b0;
      started_q     <= 1'b0;
      job_issued_q  <= '0;
      avail_q       <= '0;
      known_q       <= 1'b0;
      rem_q         <= '0;
    end else begin
      avail_q <= avail_q + AVAIL_W'(beat_valid && beat_ready) - (form ? AVAIL_W'(data_len) : '0);
      if (form) begin
        next_addr_q   <= {addr_low_sum[8] ? addr_high_step : addr_high, addr_low_sum[7:0],
                          base_addr[3:0]};
        page_len_q    <= page_room(addr_low_sum[7:0]);
        region_left_q <= {left_low_diff[BURST_W] ? left_high_step : left_high,
                          left_low_diff[BURST_W-1:0]};
        job_issued_q  <= {issued_low_sum[BURST_W] ? issued_high_step : issued_high,
                          issued_low_sum[BURST_W-1:0]};
        rem_q         <= {rem_low_diff[BURST_W] ? rem_high_step : rem_high, rem_low_diff[BURST_W-1:0]};
        started_q     <= 1'b1;
      end else if (job_close) begin
        next_addr_q   <= base_addr;
        page_len_q    <= max_len;
        region_left_q <= base_left;
        job_issued_q  <= '0;
        known_q       <= 1'b0;
        started_q     <= 1'b0;
        cur_slot_q    <= !cur_slot_q;
      end else if (bound_seen) begin
        known_q <= 1'b1;
        rem_q   <= bound_head - job_issued_q;
      end
    end
  end

  assign data_done_valid = job_close;
  assign data_done_slot  = cur_slot_q;

  // An overflowing burst stays in the candidate register and halts the engine from there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_addr_q  <= '0;
      cand_len_q   <= '0;
      cand_slot_q  <= 1'b0;
      cand_over_q  <= 1'b0;
      cand_left_q  <= '0;
    end else begin
      if (load_data) begin
        cand_valid_q <= 1'b0;
      end
      if (form) begin
        cand_valid_q <= 1'b1;
        cand_addr_q  <= base_addr;
        cand_len_q   <= data_len;
        cand_slot_q  <= cur_slot_q;
        cand_over_q  <= overflow;
        cand_left_q  <= base_left[3:0];
      end
    end
  end

  // AW ARBITRATION
  assign marker = ptr_valid && !ptr.write;
  assign ptr_cand = ptr_valid && ptr.write;
  assign data_cand = cand_valid_q && !cand_over_q;
  assign out_total = (OUT_W + 1)'(out_count_q[0]) + (OUT_W + 1)'(out_count_q[1]);
  assign can_load  = (!awvalid_q || awready) && (out_total < (OUT_W + 1)'(OUTSTANDING))
                     && !halt_now;
  assign load_ptr = can_load && ptr_cand && ptrw_in_ready && (!data_cand || prefer_ptr_q);
  assign load_data = can_load && data_cand && !load_ptr;
  assign aw_fire = awvalid_q && awready;
  assign load_slot = load_ptr ? ptr.slot : cand_slot_q;
  assign ptr_ready = marker || load_ptr;

  assign ptr_done_valid = ptr_valid && ptr_ready && ptr.job_last;
  assign ptr_done_slot = ptr.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q    <= 1'b0;
      awid_q       <= '0;
      awaddr_q     <= '0;
      awlen_q      <= '0;
      aw_ptr_q     <= 1'b0;
      aw_slot_q    <= 1'b0;
      prefer_ptr_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        awvalid_q <= 1'b0;
      end
      if (load_ptr) begin
        awvalid_q    <= 1'b1;
        awid_q       <= AXI_IDW'(CHAN_PTR_WR);
        awaddr_q     <= ptr.addr;
        awlen_q      <= '0;
        aw_ptr_q     <= 1'b1;
        aw_slot_q    <= ptr.slot;
        prefer_ptr_q <= 1'b0;
      end else if (load_data) begin
        awvalid_q    <= 1'b1;
        awid_q       <= AXI_IDW'(CHAN_EVT_WR);
        awaddr_q     <= cand_addr_q;
        awlen_q      <= 4'(cand_len_q - 1'b1);
        aw_ptr_q     <= 1'b0;
        aw_slot_q    <= cand_slot_q;
        prefer_ptr_q <= 1'b1;
      end
    end
  end

  assign awvalid = awvalid_q;
  assign awid    = awid_q;
  assign awaddr  = awaddr_q;
  assign awlen   = 8'(awlen_q);

  // OUTSTANDING WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        out_count_q[s] <= out_count_q[s]
                          + OUT_W'((load_ptr || load_data) && (load_slot == 1'(s)))
                          - OUT_W'(b_fire && (b_head.slot == 1'(s)));
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_quiet
    assign slot_quiet[s] = (out_count_q[s] == '0) && !(cand_valid_q && (cand_slot_q == 1'(s)));
  end

  assign writes_idle = !awvalid_q && (out_total == '0) && !order_valid;

  // W ORDER
  cmb_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(OUTSTANDING)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (order_in_ready),
      .in_data  ({aw_ptr_q, awlen_q}),
      .out_valid(order_valid),
      .out_ready(w_fire && wlast),
      .out_data (order_head),
      .count    (order_count)
  );

  cmb_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(PTRW_DEPTH)
  ) u_ptrw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_ptr),
      .in_ready (ptrw_in_ready),
      .in_data  (ptr.data),
      .out_valid(ptrw_valid),
      .out_ready(w_fire && order_head.is_ptr),
      .out_data (ptrw_head),
      .count    (ptrw_count)
  );

  // W BEATS
  assign wvalid = order_valid && (order_head.is_ptr ? ptrw_valid : data_head_valid);
  assign wdata  = order_head.is_ptr ? ptrw_head : data_head;
  assign wstrb  = '1;
  assign wlast  = (w_beat_q == order_head.len);
  assign w_fire = wvalid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= wlast ? '0 : w_beat_q + 4'd1;
    end
  end

  // RESPONSES
  cmb_fifo #(
      .WIDTH($bits(issued_t)),
      .DEPTH(OUTSTANDING)
  ) u_evt_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire && !aw_ptr_q),
      .in_ready (evt_b_in_ready),
      .in_data  ({aw_slot_q, awaddr_q}),
      .out_valid(evt_b_valid),
      .out_ready(b_fire && !b_is_ptr),
      .out_data (evt_b_head),
      .count    (evt_b_count)
  );

  cmb_fifo #(
      .WIDTH($bits(issued_t)),
      .DEPTH(OUTSTANDING)
  ) u_ptr_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire && aw_ptr_q),
      .in_ready (ptr_b_in_ready),
      .in_data  ({aw_slot_q, awaddr_q}),
      .out_valid(ptr_b_valid),
      .out_ready(b_fire && b_is_ptr),
      .out_data (ptr_b_head),
      .count    (ptr_b_count)
  );

  assign b_fire   = bvalid && bready;
  assign b_is_ptr = (bid == AXI_IDW'(CHAN_PTR_WR));
  assign b_head   = b_is_ptr ? ptr_b_head : evt_b_head;
  assign b_error  = b_fire && bresp[1];

  // ERRORS
  // The first error is kept. A response error and a new AW in the same cycle cannot meet,
  // because the response itself already blocks the load.
  assign halt_now = stop || stop_q || error_q || b_error || (cand_valid_q && cand_over_q);
  assign halt     = stop_q || error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q        <= 1'b0;
      error_q       <= 1'b0;
      error_cause_q <= ERR_NONE;
      error_chan_q  <= CHAN_NONE;
      error_addr_q  <= '0;
    end else begin
      if (stop) begin
        stop_q <= 1'b1;
      end
      if (!error_q && b_error) begin
        error_q       <= 1'b1;
        error_cause_q <= (bresp == RESP_SLVERR) ? ERR_AXI_SLVERR : ERR_AXI_DECERR;
        error_chan_q  <= b_is_ptr ? CHAN_PTR_WR : CHAN_EVT_WR;
        error_addr_q  <= b_head.addr;
      end else if (!error_q && !stop_q && cand_valid_q && cand_over_q) begin
        error_q       <= 1'b1;
        error_cause_q <= ERR_OUT_OVERFLOW;
        error_chan_q  <= CHAN_EVT_WR;
        error_addr_q  <= cand_addr_q + AXI_AW'({cand_left_q, 4'd0});
      end
    end
  end

  assign error       = error_q;
  assign error_cause = error_cause_q;
  assign error_chan  = error_chan_q;
  assign error_addr  = error_addr_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_wr;  // FIFO room is guaranteed by the outstanding limit
  assign unused_wr = order_in_ready ^ evt_b_in_ready ^ ptr_b_in_ready ^ evt_b_valid
                     ^ ptr_b_valid ^ (|beat_count) ^ (|order_count) ^ (|ptrw_count) ^ (|evt_b_count)
                     ^ (|ptr_b_count) ^ (|bound_count) ^ (|out_region_bytes[3:0]);
  // verilator lint_on UNUSEDSIGNAL

endmodule
