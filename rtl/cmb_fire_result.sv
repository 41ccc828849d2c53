// Result path of fire, from the lanes' results to the output ring.
module cmb_fire_result #(
    parameter  int NUM_PE = cmb_pkg::NUM_PE,
    localparam int CHAN_W = cmb_pkg::EV_CHAN_W + 1,
    localparam int RING_W = cmb_pkg::EVT_AW + 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic sweep_start,

    // LAYER
    input logic                                pw,
    input logic                                fc,
    input logic                                dw,
    input logic                                chan_major,
    input logic                                ring_chan_major,  // as in the descriptor, FC too
    input logic [                    2:0]      groups_e,
    input logic [                    4:0]      groups_g,
    input logic [                    5:0]      filters,
    input logic [                    3:0]      pw_banks,
    input logic [                    1:0]      band,
    input logic [cmb_pkg::EVT_BANK_W-1:0]      ring_bank,
    input logic [                    2:0]      ring_banks_log2,
    input logic [                    7:0]      body_first,
    input logic [                    7:0]      right_first,
    input logic [                    2:0][4:0] seg_chunks,

    // JOB
    // The result path reads only the strip and slice of the job.
    // verilator lint_off UNUSEDSIGNAL
    input cmb_pkg::cmb_fire_job_t                                      job_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   [            CHAN_W-1:0]             chan_limit_q,
    input logic                   [cmb_pkg::EV_CHAN_W-1:0]             chan_base_q,
    input logic                   [                   7:0]             pw_pitch_q,
    input logic                   [                   7:0]             pw_cols_q,
    input logic                   [                   7:0]             pw_rows_q,
    input logic                   [                  15:0]             rec_row_q,
    input logic                   [                  11:0]             rec_col_q,
    input logic                   [                   2:0][RING_W-1:0] seg_base_q,
    input logic                   [                   2:0][      15:0] seg_words_q,
    input logic                   [            RING_W-1:0]             row_words_q,

    // STEP INFORMATION OF THE SWEEP
    input  logic                          issue,
    input  logic                          info_push,
    input  logic                          step_last,
    input  logic [cmb_pkg::EV_CHAN_W-1:0] info_in_chan,
    input  logic [ cmb_pkg::EV_COL_W-1:0] info_in_col,
    input  logic [                   1:0] info_in_seg,
    input  logic                          info_in_seg_end,
    input  logic                          info_in_row_end,
    input  logic [                   2:0] info_in_slot,
    input  logic [                   3:0] info_in_chunk,
    input  logic                          info_in_chunk_end,
    output logic                          info_in_ready,

    // LANE RESULTS
    input  logic [NUM_PE-1:0]                          result_valid,
    input  logic [NUM_PE-1:0][cmb_pkg::LANES-1:0][7:0] result_values,
    output logic [NUM_PE-1:0]                          result_ready,
    output logic                                       gather_idle,

    // OUTPUT RING
    output logic            ring_stall,
    output logic            ring_done,
           cmb_ebank_if.req ring_wr0,
           cmb_ebank_if.req ring_wr1,
           cmb_seg_if.fire  seg
);

  import cmb_pkg::*;

  localparam int GROUP_CHANS = NUM_PE * LANES;
  localparam int NUM_BLOCKS = (NUM_PE > MULTS) ? NUM_PE : MULTS;
  localparam int INFO_DEPTH = 16;  // steps between read and merger
  localparam int INFO_W = EV_CHAN_W + EV_COL_W + 13;

  // A step leaves the lanes and the step information queue when the merger takes it, or the
  // channel-major collector.
  logic                            step_pop;
  logic                            chunk_pop;

  // STEP INFO
  logic                            info_valid;
  logic                            info_pop;
  logic [           EV_CHAN_W-1:0] info_chan;
  logic [            EV_COL_W-1:0] info_col;
  logic [                     1:0] info_seg;
  logic                            info_seg_end;
  logic                            info_row_end;
  logic                            info_last;
  logic [                     2:0] info_slot;
  logic [                     3:0] info_chunk;
  logic                            info_chunk_end;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(INFO_DEPTH+1)-1:0] info_count;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL

  cmb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .in_valid(issue && info_push),
      .in_ready(info_in_ready),
      .in_data({
        info_in_chan,
        info_in_col,
        info_in_seg,
        info_in_seg_end,
        info_in_row_end,
        step_last,
        info_in_slot,
        info_in_chunk,
        info_in_chunk_end
      }),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data({
        info_chan,
        info_col,
        info_seg,
        info_seg_end,
        info_row_end,
        info_last,
        info_slot,
        info_chunk,
        info_chunk_end
      }),
      .count(info_count)
  );

  // PW GATHER
  logic                                  gather_valid;
  logic [NUM_BLOCKS-1:0][LANES-1:0][7:0] gather_values;
  logic [ EV_CHAN_W-1:0]                 gather_chan;
  logic [  EV_COL_W-1:0]                 gather_col;
  logic [           1:0]                 gather_seg;
  logic                                  gather_seg_end;
  logic                                  gather_row_end;
  logic                                  gather_last;
  logic [    NUM_PE-1:0]                 gather_ready;

  cmb_fire_gather #(
      .NUM_PE    (NUM_PE),
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gather (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .enable      (pw && !chan_major),
      .start       (sweep_start),
      .groups_e    (groups_e),
      .groups_g    (groups_g),
      .filters     (filters),
      .banks       (pw_banks),
      .pitch       (pw_pitch_q),
      .cols        (pw_cols_q),
      .rows        (pw_rows_q),
      .band        (band),
      .chan_base   (chan_base_q),
      .lane_valid  (result_valid),
      .lane_values (result_values),
      .lane_ready  (gather_ready),
      .idle        (gather_idle),
      .step_valid  (gather_valid),
      .step_values (gather_values),
      .step_chan   (gather_chan),
      .step_col    (gather_col),
      .step_seg    (gather_seg),
      .step_seg_end(gather_seg_end),
      .step_row_end(gather_row_end),
      .step_last   (gather_last),
      .step_pop    (step_pop && pw)
  );

  // CHANNEL ORDER
  // A DW step holds channel p + NUM_PE k of the group in lane k of PE p, so its results are
  // taken by lane, then by PE, to give the merger and the collector rising channels.
  logic [NUM_PE-1:0][LANES-1:0][7:0] ordered_values;

  always_comb begin
    for (int c = 0; c < GROUP_CHANS; c++) begin
      if (dw) begin
        ordered_values[c/LANES][c%LANES] = result_values[c%NUM_PE][c/NUM_PE];
      end else begin
        ordered_values[c/LANES][c%LANES] = result_values[c/LANES][c%LANES];
      end
    end
  end

  // MERGER INPUT
  // Conv, DW and FC steps take one result of every lane, PW steps one gathered PE.
  logic [NUM_BLOCKS-1:0]                 merge_valid;
  logic [NUM_BLOCKS-1:0][LANES-1:0][7:0] merge_values;
  logic                                  merge_info_valid;
  logic [ EV_CHAN_W-1:0]                 merge_chan;
  logic [  EV_COL_W-1:0]                 merge_col;
  logic [           1:0]                 merge_seg;
  logic                                  merge_seg_end;
  logic                                  merge_row_end;
  logic                                  merge_last;

  always_comb begin
    merge_valid  = '1;
    merge_values = '0;
    if (pw) begin
      merge_values     = gather_values;
      merge_info_valid = gather_valid && !chan_major;
      merge_chan       = gather_chan;
      merge_col        = gather_col;
      merge_seg        = gather_seg;
      merge_seg_end    = gather_seg_end;
      merge_row_end    = gather_row_end;
      merge_last       = gather_last;
    end else begin
      merge_valid[NUM_PE-1:0]  = result_valid;
      merge_values[NUM_PE-1:0] = ordered_values;
      merge_info_valid         = info_valid && !chan_major;
      merge_chan               = info_chan;
      merge_col                = info_col;
      merge_seg                = info_seg;
      merge_seg_end            = info_seg_end;
      merge_row_end            = info_row_end;
      merge_last               = info_last;
    end
  end

  assign info_pop = chan_major ? chunk_pop : (step_pop && !pw);


  always_comb begin
    if (chan_major) begin
      result_ready = {NUM_PE{chunk_pop}};
    end else if (pw) begin
      result_ready = gather_ready;
    end else begin
      result_ready = {NUM_PE{step_pop}};
    end
  end

  // MERGER
  logic                       pair_valid;
  logic                       pair_ready;
  logic [1:0]                 pair_words;
  logic [1:0][EVT_WORD_W-1:0] pair_data;
  logic [1:0]                 pair_seg;
  logic                       pair_seg_end;
  logic                       pair_row_end;
  logic                       pair_last;

  cmb_fire_merge #(
      .NUM_PE(NUM_BLOCKS)
  ) u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .lane_valid  (merge_valid),
      .lane_values (merge_values),
      .info_valid  (merge_info_valid),
      .info_chan   (merge_chan),
      .info_col    (merge_col),
      .info_seg    (merge_seg),
      .info_seg_end(merge_seg_end),
      .info_row_end(merge_row_end),
      .info_last   (merge_last),
      .step_pop    (step_pop),
      .out_valid   (pair_valid),
      .out_ready   (pair_ready),
      .out_words   (pair_words),
      .out_data    (pair_data),
      .out_seg     (pair_seg),
      .out_seg_end (pair_seg_end),
      .out_row_end (pair_row_end),
      .out_last    (pair_last)
  );

  // CHANNEL-MAJOR ROWS
  logic                       dir_valid;
  logic                       dir_ready;
  logic [1:0]                 dir_words;
  logic [1:0][    RING_W-1:0] dir_offset;
  logic [1:0][EVT_WORD_W-1:0] dir_data;
  logic                       dir_row_end;
  logic                       dir_last;

  cmb_fire_chunk #(
      .NUM_PE(NUM_PE)
  ) u_chunk (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .pw            (pw),
      .groups_g      (groups_g),
      .filters       (filters),
      .chans         (chan_limit_q),
      .chan_base     (chan_base_q),
      .seg_chunks    (seg_chunks),
      .seg_base      (seg_base_q),
      .lane_valid    (result_valid),
      .lane_values   (ordered_values),
      .info_valid    (info_valid && chan_major),
      .info_chan     (info_chan),
      .info_col      (info_col),
      .info_seg      (info_seg),
      .info_slot     (info_slot),
      .info_chunk    (info_chunk),
      .info_chunk_end(info_chunk_end),
      .info_row_end  (info_row_end),
      .info_last     (info_last),
      .step_pop      (chunk_pop),
      .out_valid     (dir_valid),
      .out_ready     (dir_ready),
      .out_words     (dir_words),
      .out_offset    (dir_offset),
      .out_data      (dir_data),
      .out_row_end   (dir_row_end),
      .out_last      (dir_last)
  );

  // OUTPUT RING
  cmb_fire_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .start          (sweep_start),
      .ring_bank      (ring_bank),
      .ring_banks_log2(ring_banks_log2),
      .out_row        (rec_row_q),
      .out_col        (rec_col_q),
      .strip          (fc ? 16'd0 : job_q.strip),
      .slice          (fc ? 8'd0 : job_q.slice),
      .chan_major     (ring_chan_major),
      .body_first     (body_first),
      .right_first    (right_first),
      .in_valid       (pair_valid),
      .in_ready       (pair_ready),
      .in_words       (pair_words),
      .in_data        (pair_data),
      .in_seg         (pair_seg),
      .in_seg_end     (pair_seg_end),
      .in_row_end     (pair_row_end),
      .in_last        (pair_last),
      .dir_mode       (chan_major),
      .dir_valid      (dir_valid),
      .dir_ready      (dir_ready),
      .dir_words      (dir_words),
      .dir_offset     (dir_offset),
      .dir_data       (dir_data),
      .dir_row_end    (dir_row_end),
      .dir_last       (dir_last),
      .dir_row_words  (row_words_q),
      .dir_seg_words  (seg_words_q),
      .ring_wr0       (ring_wr0),
      .ring_wr1       (ring_wr1),
      .seg            (seg),
      .stall          (ring_stall),
      .done           (ring_done)
  );

endmodule
