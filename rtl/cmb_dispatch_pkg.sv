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
    logic               half;
    logic               stride2;
    logic               weight_sub;
    logic [7:0]         rows;
    logic [LOCAL_W-1:0] tile_h;      // cut to the local width
    logic [ACC_AW-1:0]  tile_w3;     // cut to the address width
    logic [LIMIT_W-1:0] row_limit;   // local rows that exist, spill rows included
    logic [LIMIT_W-1:0] col_limit;
  } disp_job_t;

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
