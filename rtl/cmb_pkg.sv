// Shared widths, formats and enumerations of the Comber-NPU.
package cmb_pkg;

  // ARRAY
  localparam int NUM_PE     = 16;
  localparam int LANES      = 4;
  localparam int MULTS      = 9;
  localparam int ACC_BANKS  = 9;
  localparam int ACC_DEPTH  = 28;                       // words per lane slice and half
  localparam int ACC_AW     = 5;
  localparam int SUM_W      = 32;
  localparam int CH_PER_PE  = LANES * ACC_BANKS;         // 36 output channels per PE and slice
  localparam int MAX_GROUPS = 9;

  // BUSES
  localparam int AXI_AW     = 40;
  localparam int AXI_DW     = 128;
  localparam int AXI_IDW    = 4;
  localparam int AXI_STRBW  = AXI_DW / 8;
  localparam int APB_AW     = 12;
  localparam int APB_DW     = 32;
  localparam int MAX_BURST  = 16;
  localparam int MAX_OUTSTANDING = 16;

  // SCRATCHPAD
  localparam int EVT_BANKS  = 28;
  localparam int EVT_BANK_W = 5;
  localparam int EVT_DEPTH  = 256;
  localparam int EVT_AW     = 8;
  localparam int EVT_WORD_W = 256;
  localparam int EVT_PER_WORD = EVT_WORD_W / 32;         // 8 events per event-bank word
  localparam int WGT_DEPTH  = 256;                       // words per weight sub-bank
  localparam int WGT_AW     = 8;
  localparam int WGT_WORD_W = 288;                       // 36 bytes
  localparam int WGT_BYTES  = WGT_WORD_W / 8;
  localparam int SPAD_RD_LATENCY = 2;                    // grant to read data

  // EVENT (scratchpad format)
  localparam int EV_VALUE_W = 8;
  localparam int EV_CHAN_W  = 12;
  localparam int EV_ROW_W   = 5;
  localparam int EV_COL_W   = 7;
  localparam int MAX_TILE_ROWS = 1 << EV_ROW_W;          // 32 input rows per tile
  localparam int MAX_TILE_COLS = 1 << EV_COL_W;          // 128 input columns per tile
  localparam int MAX_CHANNELS  = 1 << EV_CHAN_W;         // 4096

  // DEPTHWISE BANK REGIONS
  // In a DW layer of S slices, slice s owns floor(128 / S) words of each half of a per-PE bank,
  // from word s floor(128 / S) on. The reduced array has slices of 36 channels per PE too, but
  // its layers are refused past DW_REGIONS slices.
  localparam int DW_SLICE_CHANS = CH_PER_PE * NUM_PE;   // 576
  localparam int DW_REGIONS     = (MAX_CHANNELS + DW_SLICE_CHANS - 1) / DW_SLICE_CHANS;
  localparam int DW_REGION_W    = $clog2(DW_REGIONS);
  localparam int DW_SLICES_W    = $clog2(DW_REGIONS + 1);

  // Words of a region, floor(128 / S), indexed by S. The table is padded to a power of two so
  // that no slice count reads past its end.
  localparam logic [EVT_AW-1:0] DW_REGION_WORDS[1 << DW_SLICES_W] = '{
      8'd0, 8'd128, 8'd64, 8'd42, 8'd32, 8'd25, 8'd21, 8'd18, 8'd16, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0
  };

  function automatic logic [DW_REGION_W-1:0] dw_region(logic [EV_CHAN_W-1:0] chan, int pes);
    dw_region = '0;
    for (int s = 1; s < DW_REGIONS; s++) begin
      if (chan >= EV_CHAN_W'(s * CH_PER_PE * pes)) dw_region = DW_REGION_W'(s);
    end
  endfunction

  typedef struct packed {
    logic signed [EV_VALUE_W-1:0] value;                 // never zero in a real event
    logic [EV_CHAN_W-1:0]         chan;
    logic [EV_ROW_W-1:0]          row;
    logic [EV_COL_W-1:0]          col;
  } cmb_event_t;

  localparam cmb_event_t NULL_EVENT = '0;

  // DRAM EVENT PACKET
  localparam int PKT_BLOCK = 32;                         // channels (row-major) or columns (channel-major)

  typedef struct packed {
    logic [7:0]  reserved;
    logic [11:0] chan;                                   // block base channel, or the channel
    logic [11:0] col;                                    // the column, or block base column
  } cmb_pkt_header_t;

  // Tile pointer table entry, 16 bytes
  typedef struct packed {
    logic [15:0] right_words;
    logic [31:0] body_words;
    logic [15:0] left_words;
    logic [63:0] addr;                                   // 16-byte aligned, bits 63:40 zero
  } cmb_ptr_entry_t;

  // COMMANDS
  localparam int CMD_BYTES = 16;

  typedef enum logic [7:0] {
    OP_LAYER     = 8'h01,
    OP_MERGE     = 8'h02,
    OP_BARRIER   = 8'h03,
    OP_INTERRUPT = 8'h04
  } cmb_opcode_e;

  typedef struct packed {
    logic [31:0]      word3;                             // reserved
    logic [31:0]      addr_hi;                           // descriptor address 39:32 in bits 7:0
    logic [31:0]      addr_lo;
    logic [15:0]      tag;                               // copied to LAST_TAG when the command completes
    logic [7:0]       flags;
    cmb_opcode_e      opcode;
  } cmb_command_t;

  // LAYER DESCRIPTOR
  localparam int DESC_BYTES = 128;
  localparam int DESC_BEATS = DESC_BYTES / (AXI_DW / 8);

  typedef enum logic [1:0] {
    MODE_CONV  = 2'd0,                                   // KxK as 3x3 passes
    MODE_PW    = 2'd1,                                   // 1x1
    MODE_DW    = 2'd2,                                   // depthwise 3x3
    MODE_FC    = 2'd3
  } cmb_mode_e;

  typedef enum logic [1:0] {
    ACT_NONE  = 2'd0,
    ACT_RELU  = 2'd1,
    ACT_RELU6 = 2'd2
  } cmb_act_e;

  typedef enum logic [1:0] {
    POOL_NONE = 2'd0,
    POOL_2X2  = 2'd1,                                    // stride 2
    POOL_3X3  = 2'd2                                     // stride 2, padding 1
  } cmb_pool_e;

  typedef struct packed {
    logic [7:0]  relu6_code;
    logic [5:0]  reserved;
    logic        in_chan_major;
    logic        in_dense;
    logic        chan_major;
    logic        pool_avg;
    cmb_pool_e   pool;
    cmb_act_e    act;
    logic        int4;
    logic        carry;
    logic [1:0]  pad;
    logic        stride2;
    logic [2:0]  ksize;
    cmb_mode_e   mode;
  } cmb_desc_ctrl_t;

  // Decoded layer descriptor, word by word as in DRAM (word 0 in the low bits)
  typedef struct packed {
    // DENSE AND FULLY CONNECTED
    logic [31:0]      reserved31;
    logic [31:0]      reserved30;
    logic [31:0]      fc_inputs;                         // word 29: input indices
    logic [15:0]      reserved28;                        // word 28
    logic [7:0]       fc_entry_base;                     //   sub-bank word of the first entry word
    logic [7:0]       fc_ptr_base;                       //   sub-bank word of the first pointer word
    logic [31:0]      dense_pixel_bytes;                 // word 27
    logic [31:0]      dense_row_stride;                  // word 26
    logic [31:0]      dense_addr_hi;                     // word 25
    logic [31:0]      dense_addr_lo;                     // word 24
    // DRAM ADDRESSES
    logic [31:0]      out_region_bytes;                  // word 23
    logic [31:0]      out_region_hi;                     // word 22
    logic [31:0]      out_region_lo;                     // word 21
    logic [31:0]      out_ptab_hi;                       // word 20
    logic [31:0]      out_ptab_lo;                       // word 19
    logic [31:0]      in_ptab_hi;                        // word 18
    logic [31:0]      in_ptab_lo;                        // word 17
    logic [31:0]      param_hi;                          // word 16
    logic [31:0]      param_lo;                          // word 15
    logic [31:0]      weight_hi;                         // word 14
    logic [31:0]      weight_lo;                         // word 13
    logic [15:0]      param_words;                       // word 12: per image PE
    logic [15:0]      weight_words;                      //          per image PE
    logic [7:0]       reserved11;                        // word 11
    logic [7:0]       param_base;                        //   sub-bank address of the parameter words
    logic [7:0]       weight_base;                       //   sub-bank address of the weight words
    logic [6:0]       reserved11b;
    logic             weight_sub;                        //   weight sub-bank
    logic [15:0]      reserved10;                        // word 10: buffer placement
    logic [2:0]       ring_banks_log2;
    logic [4:0]       ring_bank;
    logic [2:0]       ibuf_banks_log2;
    logic [4:0]       ibuf_bank;
    logic [31:0]      reserved9;                         // word 9
    logic [7:0]       reserved8;                         // word 8: streamed weights
    logic [7:0]       blocks;
    logic [3:0]       reserved8b;
    logic [11:0]      block_channels;
    // GEOMETRY
    logic [29:0]      reserved7;                         // word 7: output list layout
    logic [1:0]       out_band;
    logic [7:0]       in_slices;                         // word 6: input list layout
    logic [3:0]       reserved6;
    logic [3:0]       in_join;
    logic [1:0]       reserved6b;
    logic [1:0]       in_band;
    logic [11:0]      in_strip_w;
    logic [1:0]       reserved5;                         // word 5: tiling
    logic [5:0]       pe_filters;                        //   1x1 filters per PE and slice
    logic [4:0]       groups_g;
    logic [2:0]       groups_e;
    logic [7:0]       tile_h;                            //   conv output rows per tile
    logic [7:0]       tile_w;                            //   conv output columns per strip
    logic [15:0]      out_h;                             // word 4: conv output, before pooling
    logic [15:0]      out_w;
    logic [15:0]      out_c;                             // word 3
    logic [15:0]      in_c;
    logic [15:0]      in_h;                              // word 2
    logic [15:0]      in_w;
    logic [31:0]      reserved1;                         // word 1
    cmb_desc_ctrl_t   ctrl;                              // word 0
  } cmb_desc_t;

  // ERRORS
  typedef enum logic [7:0] {
    ERR_NONE          = 8'h00,
    ERR_AXI_SLVERR    = 8'h01,
    ERR_AXI_DECERR    = 8'h02,
    ERR_BAD_OPCODE    = 8'h03,
    ERR_DESC_MODE     = 8'h10,                           // mode, kernel, stride or pad not supported
    ERR_DESC_SHAPE    = 8'h11,                           // output size does not follow from input, kernel, stride, pad
    ERR_DESC_ACC      = 8'h12,                           // tile over accumulator capacity
    ERR_DESC_TILE     = 8'h13,                           // tile over the input frame (32 x 128)
    ERR_DESC_CARRY    = 8'h14,                           // illegal carry geometry
    ERR_DESC_STRIP    = 8'h15,                           // strips or bands do not match the input list
    ERR_DESC_WEIGHTS  = 8'h16,                           // weights or parameters over the sub-bank
    ERR_DESC_BUFFER   = 8'h17,                           // buffer placement outside the event banks or overlapping
    ERR_DESC_ORDER    = 8'h18,                           // channel-major with E > 1, or pooling not allowed
    ERR_DESC_GROUPS   = 8'h19,                           // E x G over the array, or slices over 36 channels per PE
    ERR_DESC_MERGE    = 8'h1a,                           // merge inputs of different storage parameters
    ERR_PARAM         = 8'h1b,                           // requantization multiplier not positive
    ERR_IBUF_OVERFLOW = 8'h20,
    ERR_OUT_OVERFLOW  = 8'h21
  } cmb_err_e;

  typedef enum logic [3:0] {
    CHAN_CMD    = 4'd0,                                  // ring and descriptor reads
    CHAN_WEIGHT = 4'd1,                                  // weights and parameters
    CHAN_PTR_RD = 4'd2,                                  // input pointer entries
    CHAN_EVT_RD = 4'd3,                                  // input event packets
    CHAN_DENSE_RD = 4'd4,
    CHAN_EVT_WR = 4'd8,                                  // output event packets
    CHAN_PTR_WR = 4'd9,                                  // output pointer entries
    CHAN_DENSE_WR = 4'd10,
    CHAN_NONE   = 4'd15
  } cmb_chan_e;

  // DMA JOBS
  typedef enum logic [2:0] {
    JOB_FETCH  = 3'd0,                                   // beats to the command processor
    JOB_WLOAD  = 3'd1,                                   // weight or parameter words into weight banks
    JOB_ELOAD  = 3'd2,                                   // input tile event load through the pointer table
    JOB_ESTORE = 3'd3,                                   // one work unit's output, from the fire segment records
    JOB_DLOAD  = 3'd4,
    JOB_DSTORE = 3'd5
  } cmb_job_e;

  typedef struct packed {
    cmb_job_e         kind;
    logic [3:0]       tag;
    logic [AXI_AW-1:0] addr;                             // source or table base
    // fetch
    logic [7:0]       beats;
    // weight load
    logic [15:0]      words;                             // words per image PE
    logic [4:0]       image_pes;                         // PEs in the image (G), 0 means 16
    logic [2:0]       copies;                            // E copies, PE p + k G
    logic             sub;
    logic [WGT_AW-1:0] dst_addr;
    // event load
    logic [15:0]      row_first;                         // input rows, absolute
    logic [15:0]      row_last;
    logic [15:0]      strip_first;                       // first storage strip of the consumer strip
    logic [3:0]       strip_join;                             // storage strips in the consumer strip
    logic [15:0]      strips;                            // storage strips in the list
    logic [7:0]       slices;                            // output-channel slices of the producer
    logic [15:0]      rows;                              // rows of the list
    logic signed [15:0] frame_row;                       // absolute row of frame row 0
    logic signed [15:0] frame_col;                       // absolute column of frame column 0
    logic             left_band;                         // load the right band of strip strip_first - 1
    logic             right_band;                        // load the left band of strip strip_first + strip_join
    logic [EVT_BANK_W-1:0] buf_bank;
    logic [2:0]       buf_banks_log2;
    // dense load, with the rows above
    logic [15:0]      col_first;                         // input columns, absolute, clipped to the layer
    logic [15:0]      col_last;
    // event store
    logic [7:0]       records;                           // storage tiles in the work unit
    logic             first_of_layer;                    // restart the running output address
    // dense store
    logic [15:0]      bytes;
    // prefetch
    logic             deferred;                          // an AXI error ends the job in its done, the DMA runs on
  } cmb_dma_job_t;

  // Weight or parameter load of a layer into its own sub-bank
  // The job reads only the weight fields of the descriptor.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cmb_dma_job_t weight_load_job(cmb_desc_t desc, logic params, int num_pe);
    cmb_dma_job_t job;
    job           = '0;
    job.kind      = JOB_WLOAD;
    job.addr      = params ? {desc.param_hi[7:0], desc.param_lo} : {desc.weight_hi[7:0], desc.weight_lo};
    job.words     = params ? desc.param_words : desc.weight_words;
    job.image_pes = (desc.ctrl.mode == MODE_PW) ? desc.groups_g : 5'(num_pe);
    job.copies    = (desc.ctrl.mode == MODE_PW) ? desc.groups_e : 3'd1;
    job.sub       = desc.weight_sub;
    job.dst_addr  = params ? desc.param_base : desc.weight_base;
    return job;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef struct packed {
    cmb_job_e         kind;
    logic [3:0]       tag;
    logic [15:0]      events;                            // events written by an event load
    logic             error;
    // first AXI error of a deferred job
    cmb_err_e         err_cause;
    cmb_chan_e        err_chan;
    logic [AXI_AW-1:0] err_addr;
  } cmb_dma_done_t;

  // Output storage tile record from fire to the store engine
  typedef struct packed {
    logic [15:0]      row;                               // absolute output row
    logic [15:0]      strip;
    logic [7:0]       slice;
    logic [11:0]      col_base;                          // absolute column of the strip's first column
    logic             chan_major;                        // ring events go by channel, then column
    logic [7:0]       body_first;                        // first column of the body, from col_base
    logic [7:0]       right_first;                       // first column of the right band, from col_base
    logic [EVT_AW+2:0] start_word;                       // ring word of the left segment
    logic              first_of_unit;
    logic              last_of_unit;
    logic [15:0]      left_words;                        // ring words per segment
    logic [15:0]      body_words;
    logic [15:0]      right_words;
  } cmb_seg_t;

  // MERGE
  // Fixed scratchpad placement of a merge: two sets of input buffers A and B, output ring and the
  // pooling sums. A residual add gives A and B four banks each in the set's eight. Global average
  // pooling reads A only, which takes all eight.
  localparam int MERGE_BUF_LOG2   = 3;
  localparam int MERGE_ADD_LOG2   = 2;
  localparam int MERGE_A_BANK     = 0;
  localparam int MERGE_B_BANK     = 4;
  localparam int MERGE_SET_BANKS  = 8;                   // from one set of buffers to the other
  localparam int MERGE_RING_BANK  = 16;
  localparam int MERGE_RING_LOG2  = 3;
  localparam int MERGE_SUM_BANK   = 24;                  // and the next one, by bit 3 of the channel

  typedef enum logic [1:0] {
    MERGE_OP_ADD   = 2'd0,
    MERGE_OP_GAP   = 2'd1,                               // global average pooling to events
    MERGE_OP_DENSE = 2'd2                                // global average pooling to a dense vector
  } cmb_merge_op_e;

  typedef enum logic [1:0] {
    MJ_ADD   = 2'd0,                                     // one storage tile of A and B
    MJ_CLEAR = 2'd1,                                     // zero the pooling sums
    MJ_SUM   = 2'd2,                                     // add one storage tile of A into the sums
    MJ_OUT   = 2'd3                                      // rescale the sums, to events or dense bytes
  } cmb_merge_job_e;

  typedef struct packed {
    cmb_merge_job_e   kind;
    logic [15:0]      a_events;
    logic [15:0]      b_events;
    logic [11:0]      width;                             // columns of the storage strip
    logic [1:0]       band;
    logic [11:0]      col_base;                          // absolute column of the strip's first column
    logic [15:0]      row;
    logic [15:0]      strip;
    logic [7:0]       slice;
    logic             to_dense;
    logic             buffer;                            // set of input buffers
  } cmb_merge_job_t;

  // COMPUTE PIPELINE
  typedef struct packed {
    logic             valid;
    logic             half;
    logic [3:0]       bank;
    logic [ACC_AW-1:0] addr;
  } cmb_tgt_t;                                           // one multiplier's sum

  typedef struct packed {
    logic [LANES-1:0]        lane_en;
    logic signed [7:0]       value;
    cmb_tgt_t [MULTS-1:0]    tgt;                        // shared by the enabled lanes
  } cmb_pe_op_t;

  typedef struct packed {
    logic             token;                             // end-of-tile token instead of an event
    logic             token_half;
    logic             sub;
    logic [WGT_AW-1:0] waddr;                            // weight word, or FC pointer word
    logic             nibble;                            // INT4: channel parity, picks the nibble half
    logic [2:0]       fc_slot;                           // FC: pointer of the input within its pointer word
    cmb_pe_op_t       op;                                // FC: value and half only, targets come from the entries
  } cmb_issue_t;

  typedef struct packed {
    logic             half;
    logic [3:0]       bank;
    logic [LANES-1:0] lane_en;
    logic [LANES-1:0][ACC_AW-1:0] addr;                  // per lane, equal outside FC
  } cmb_mult_tgt_t;                                      // one multiplier's sums across the lanes

  typedef struct packed {
    logic [1:0]       retire;                            // halves whose item ends with this operation
    logic signed [7:0] value;
    cmb_mult_tgt_t [MULTS-1:0] tgt;
  } cmb_lane_op_t;                                       // PE operation from the stager

  // FC pointer and entry words
  localparam int FC_PTR_W     = 36;
  localparam int FC_PTRS      = 8;                       // pointers per word
  localparam int FC_FIELD_W   = 9;                       // first entry word and number of entry words
  localparam int FC_ENTRY_W   = 16;
  localparam int FC_ROWS      = 2;
  localparam int FC_COUNT_W   = 5;                       // valid entries of one entry word, up to 27
  localparam int FC4_ENTRY_W  = 10;                      // INT4 entries, no valid bit
  localparam int FC4_ROWS     = 3;

  typedef struct packed {
    logic             valid;
    logic [4:0]       word;
    logic [1:0]       lane;
    logic signed [7:0] weight;
  } cmb_fc_entry_t;

  typedef struct packed {
    logic [3:0]       word;
    logic [1:0]       lane;
    logic signed [3:0] weight;                           // zero marks an empty entry
  } cmb_fc4_entry_t;

  typedef struct packed {
    logic              valid;
    logic              half;
    logic [ACC_AW-1:0] addr;
    logic [SUM_W-1:0]  data;
  } cmb_acc_upd_t;

  // Layer values derived from the descriptor by the command processor
  typedef struct packed {
    logic [3:0]        passes;                           // 3x3 passes per filter group (1, 4 or 9)
    logic [1:0]        passes_x;                         // passes per kernel row (1, 2 or 3)
    logic [7:0]        slices;                           // output-channel slices
    logic [3:0]        groups;                           // filter groups in a full slice
    logic [3:0]        groups_last;                      // filter groups in the last slice
    logic [5:0]        tile_w3;                          // ceil(tile_w / 3)
    logic [ACC_AW-1:0] group_words;                      // accumulator words per filter group
    logic [15:0]       strips;                           // conv column strips
    logic [15:0]       out_strips;                       // storage strips of the output list
    logic [15:0]       tiles;                            // tiles per strip
    logic [15:0]       pooled_h;                         // output rows after pooling
    logic [15:0]       pooled_w;
    logic [15:0]       in_strips;                        // storage strips of the input list
  } cmb_geom_t;


  // Tile job from the sequencer to the dispatcher
  typedef struct packed {
    logic              half;                             // half of this work unit
    logic              first_of_layer;
    logic [EVT_BANK_W-1:0] buf_bank;
    logic [2:0]        buf_banks_log2;
    logic [15:0]       events;
    logic signed [15:0] frame_row;                       // absolute input row of frame row 0
    logic signed [15:0] frame_col;
    logic [15:0]       out_row;                          // first conv output row of the tile
    logic [15:0]       out_col;                          // first conv output column of the strip
    logic [7:0]        rows;                             // conv output rows of this tile
    logic [7:0]        cols;
    logic [7:0]        slice;
    logic [3:0]        groups;                           // filter groups in this slice
    logic              spill;                            // carry into the next half allowed
    // streamed weights
    logic              wsub;                             // sub-bank that holds this job's weights
    logic [11:0]       block_first;                      // first input channel of the resident block
    logic [11:0]       block_channels;                   // input channels of the block, 0 for resident weights
    logic              unit_open;                        // later block of a unit whose half is already held
  } cmb_tile_job_t;

  // Fire job from the sequencer to fire
  typedef struct packed {
    logic              half;
    logic [15:0]       out_row;                          // first conv output row
    logic [15:0]       out_col;
    logic [7:0]        rows;
    logic [7:0]        cols;
    logic [7:0]        slice;
    logic [3:0]        groups;
    logic [15:0]       strip;
  } cmb_fire_job_t;

endpackage
