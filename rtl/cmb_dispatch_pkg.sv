// Widths, stage records and constant tables of the event dispatcher.
package cmb_dispatch_pkg;

  import cmb_pkg::*;

  // WIDTHS
  localparam int COORD_W = 20;  // absolute rows and columns with offsets
  localparam int NEAR_W = 10;  // distance to the tile edge after the window check
  localparam int LOCAL_W = 7;  // tile-local row or column
  localparam int LOCAL_LIMIT = 1 << LOCAL_W;
  localparam int LIMIT_W = LOCAL_W + 1;  // 0 to LOCAL_LIMIT
  localparam int FILTER_W = 7;  // filters of one group, 0 to 64
  localparam int MACS_W = 16;
  localparam int WORDS_W = 14;  // buffer words of a job
  localparam int SWEEPS_W = 8;  // filter groups times passes
  localparam int PENDING_W = 12;  // operations in flight per half
  localparam int FETCH_DEPTH = 4;  // buffer words requested ahead
  localparam int GROUPS = 4;  // PE groups in PW mode
  localparam int GROUP_DEPTH = 8;  // buffer words per group queue
  localparam int PITCH_W = 7;  // positions per tile row in PW mode
  localparam int SLICE_MACS_W = 10;  // products of one PW group issue, 0 to 576
  localparam int TAKE_W = 9;  // operations queued in one cycle for one half
  localparam int FC_INDEX_W = 24;  // (y in_w + x) in_c + c below 4096 x 4096
  localparam int DW_JOBS = 2;  // tile jobs open at once in DW mode

  // STAGE RECORDS
  // An event with the sweep values that its target computation needs.
  typedef struct packed {
    logic                      token;
    cmb_event_t                evt;
    logic signed [COORD_W-1:0] row_base;      // local output row of event row 0, times the stride
    logic signed [COORD_W-1:0] col_base;
    logic [2:0]                row_kmask;     // kernel row 3 py + my below K
    logic [2:0]                col_kmask;
    logic [ACC_AW-1:0]         group_offset;
    logic [FILTER_W-1:0]       filters;       // existing filters of the group
    logic [WGT_AW-1:0]         waddr_base;
  } disp_event_t;

  // Values of the running job that the target pipeline reads. Layer fields are copied here at the
  // job start, so that no path runs from the descriptor into the pipeline.
  typedef struct packed {
    cmb_mode_e          mode;
    logic               int4;
    logic               half;
    logic               stride2;
    logic               weight_sub;
    logic [7:0]         rows;
    logic [LOCAL_W-1:0] tile_h;      // cut to the local width
    logic [ACC_AW-1:0]  tile_w3;     // cut to the address width
    logic [LIMIT_W-1:0] row_limit;   // local rows that exist, spill rows included
    logic [LIMIT_W-1:0] col_limit;
    logic               unit_open;   // the unit already holds its half
    logic               blocked;     // issue only the channels of the resident weight block
    logic [11:0]        block_first; // first channel of the block
    logic [12:0]        block_end;   // channel after the block
  } disp_job_t;

  // PW values of the job. Only the origins and the product count differ between jobs of a layer.
  typedef struct packed {
    logic signed [NEAR_W-1:0] row_origin;  // output row of frame row 0 times the stride, saturated
    logic signed [NEAR_W-1:0] col_origin;
    logic                     pool2;       // deal whole 2x2 windows
    logic [PITCH_W-1:0]       pitch;       // positions or windows per tile row
    logic [2:0]               groups;      // E
    logic [3:0]               mults;       // multipliers with a filter, ceil(F / 4)
    logic [4:0]               group_pes;   // G
    logic [SLICE_MACS_W-1:0]  macs;        // existing filters of the slice
  } disp_pw_t;

  // FC values of the layer.
  typedef struct packed {
    logic [7:0]        in_w;
    logic [12:0]       in_c;
    logic [31:0]       inputs;    // fc_inputs
    logic [WGT_AW-1:0] ptr_base;
  } disp_fc_t;

  // DW values of one tile job, shared by the streams of every PE. The event counts of the PE banks are kept
  // apart.
  typedef struct packed {
    logic                          half;
    logic                          buffer_b;     // words 128 to 255 of every PE bank
    logic signed [NEAR_W-1:0]      row_origin;   // as in disp_pw_t
    logic signed [NEAR_W-1:0]      col_origin;
    logic [cmb_pkg::EV_CHAN_W-1:0] chan_first;   // first channel of the slice
    logic [5:0]                    slice_words;  // the slice's first weight word, 9 s or INT4 s ceil(G9 / 2)
    logic [7:0]                    rows;
    logic [LIMIT_W-1:0]            row_limit;
    logic [LIMIT_W-1:0]            col_limit;
  } dw_job_t;

  // DW values of the layer.
  typedef struct packed {
    logic                       int4;
    logic                       stride2;
    logic                       weight_sub;
    logic [cmb_pkg::WGT_AW-1:0] weight_base;
    logic [LOCAL_W-1:0]         tile_h;
    logic [cmb_pkg::ACC_AW-1:0] tile_w3;
    logic [cmb_pkg::ACC_AW-1:0] group_words;
    logic [cmb_pkg::DW_SLICES_W-1:0] slices;  // one bank region each
  } dw_layer_t;

  // A DW event at the end of stage 3 of its stream: output rows and columns and weight word.
  typedef struct packed {
    logic                    token;
    logic signed [7:0]       value;
    logic [1:0]              lane;
    logic [WGT_AW-1:0]       waddr;
    logic                    nibble;
    logic [2:0]              row_ok;
    logic [2:0]              row_half;
    logic [2:0][LOCAL_W-1:0] row_local;
    logic [2:0]              col_ok;
    logic [2:0][LOCAL_W-1:0] col_local;
    logic [ACC_AW-1:0]       group_offset;
    logic                    half;
  } dw_place_t;

  // A buffer word in a PW group queue. Slot data is the same for every group and the mask picks
  // the group's own events.
  typedef struct packed {
    logic [WGT_AW-1:0] waddr;
    logic              nibble;
    logic signed [7:0] value;
    logic [ACC_AW-1:0] word;
  } pw_slot_t;

  typedef struct packed {
    logic                        token;
    logic                        half;
    logic                        sub;        // weight sub-bank of the entry's job
    logic [SLICE_MACS_W-1:0]     macs;
    logic [EVT_PER_WORD-1:0]     mask;
    pw_slot_t [EVT_PER_WORD-1:0] slots;
  } pw_entry_t;

  // CONSTANT TABLES
  typedef logic [LOCAL_LIMIT-1:0][1:0] mod3_table_t;
  typedef logic [LOCAL_LIMIT-1:0][ACC_AW-1:0] div3_table_t;

  function automatic mod3_table_t build_mod3();
    logic [1:0] residue;
    residue = '0;
    for (int i = 0; i < LOCAL_LIMIT; i++) begin
      build_mod3[i] = residue;
      residue = (residue == 2'd2) ? 2'd0 : residue + 2'd1;
    end
  endfunction

  // Quotients are cut to the accumulator address width, which is all the address needs.
  function automatic div3_table_t build_div3();
    logic [       1:0] residue;
    logic [ACC_AW-1:0] quotient;
    residue  = '0;
    quotient = '0;
    for (int i = 0; i < LOCAL_LIMIT; i++) begin
      build_div3[i] = quotient;
      if (residue == 2'd2) begin
        residue  = 2'd0;
        quotient = quotient + 1'b1;
      end else begin
        residue = residue + 2'd1;
      end
    end
  endfunction

  localparam mod3_table_t MOD3 = build_mod3();
  localparam div3_table_t DIV3 = build_div3();

endpackage
