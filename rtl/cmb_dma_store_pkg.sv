// Types passed between the stages of the DMA store engine.
package cmb_dma_store_pkg;
  import cmb_pkg::*;

  // SIZES
  localparam int RING_W = EVT_AW + 3;  // ring word index, up to 8 banks
  localparam int LEN_W = 16;  // 4-byte words of one segment
  localparam int CHUNK_WORDS = 16;  // one packet of 32 values and one of 16
  localparam int CHUNK_LEN_W = 5;
  localparam int ITEM_EVENTS = 2 * EVT_PER_WORD;  // two ring words per reader item
  localparam int JOB_BEATS_W = 24;
  localparam int SLOTS = 2;  // jobs in flight

  typedef enum logic [1:0] {
    SEG_LEFT  = 2'd0,
    SEG_BODY  = 2'd1,
    SEG_RIGHT = 2'd2
  } store_seg_e;

  // One or two ring words of one segment from the reader
  typedef struct packed {
    store_seg_e seg;
    logic       seg_last;    // holds the last word of a segment
    logic       rec_last;    // holds the last word of a storage tile record
    logic       empty;       // stands for a record without words
    logic       chan_major;
    logic [7:0] first_col;   // first column of the segment, from col_base
  } store_tag_t;

  typedef struct packed {
    logic [1:0][EVT_WORD_W-1:0] data;  // second word zero when the item has one
    store_tag_t                 tag;
  } store_word_t;

  // Storage tile record as the packer and pointer stages need it
  typedef struct packed {
    logic        slot;
    logic        layer_first;  // first record of a first_of_layer job
    logic        job_last;
    logic        has_tile;     // clear for the stand-in of an empty job
    logic [15:0] row;
    logic [15:0] strip;
    logic [7:0]  slice;
    logic [11:0] col_base;
  } store_rec_t;

  // Finished storage tile towards the pointer table
  typedef struct packed {
    logic             slot;
    logic             layer_first;
    logic             job_last;
    logic             has_tile;
    logic [15:0]      row;
    logic [15:0]      strip;
    logic [7:0]       slice;
    logic [LEN_W-1:0] left_words;
    logic [LEN_W-1:0] body_words;
    logic [LEN_W-1:0] right_words;
  } store_tile_t;

  // Packed words of one packer step towards the beat assembler
  typedef struct packed {
    logic [CHUNK_WORDS-1:0][31:0] words;
    logic [CHUNK_LEN_W-1:0]       len;
    logic                         tile_end;
    logic                         job_end;
  } store_chunk_t;

  // Pointer table write, or a marker that closes a job without a write
  typedef struct packed {
    logic              write;
    logic              job_last;
    logic              slot;
    logic [AXI_AW-1:0] addr;
    logic [AXI_DW-1:0] data;
  } store_ptr_t;

endpackage
