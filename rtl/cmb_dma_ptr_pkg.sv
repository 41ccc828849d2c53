// Sizes and types passed between the stages of the tile pointer reader.
package cmb_dma_ptr_pkg;
  import cmb_pkg::*;

  // SIZES
  localparam int HALF = 32;  // entries per buffer half
  localparam int MAX_CHUNK_LOG2 = 5;  // rows per chunk, up to the rows of a tile
  localparam int ENTRY_W = AXI_AW - 4;  // entry index, one beat each
  localparam int STRIP_W = 17;
  localparam int NSTRIP_W = 5;  // at most 17 storage strips
  localparam int BLK_W = 13;
  localparam int WORDS_W = 33;
  localparam int START_W = AXI_AW - 2;

  typedef enum logic [1:0] {
    ROLE_WHOLE,
    ROLE_RIGHT_BAND,  // strip left of the consumer
    ROLE_LEFT_BAND    // strip right of the consumer
  } role_e;

  // Receive record: where the entries of one run go in the buffer.
  typedef struct packed {
    logic       half;
    logic [4:0] base;
    logic [5:0] count;
    role_e      role;
    logic       chunk_last;
  } record_t;

  typedef struct packed {
    logic [START_W-1:0] start;
    logic [WORDS_W-1:0] words;
  } segment_t;

  // One chunk to read into a half: the same rows of every block, from the entry of block 0.
  typedef struct packed {
    logic                half;
    logic [ENTRY_W-1:0]  entry;
    logic [5:0]          count;
    logic [NSTRIP_W-1:0] nstrip;
    logic [BLK_W-1:0]    nblock;
    logic [2:0]          log2;
    logic                use_left;
    logic                use_right;
  } fill_t;

  function automatic logic [5:0] half_base(logic half);
    return half ? 6'(HALF) : 6'd0;
  endfunction

  // Rows per chunk: the largest power of two that fits every block of the
  // chunk into half the buffer. Past HALF blocks the entries of one row go in
  // groups of HALF, one entry per burst.
  function automatic logic [2:0] rows_log2(logic [BLK_W-1:0] blocks);
    logic [2:0] fit;
    fit = '0;
    for (int k = 1; k <= MAX_CHUNK_LOG2; k++) begin
      if (((BLK_W + MAX_CHUNK_LOG2)'(blocks) << k) <= (BLK_W + MAX_CHUNK_LOG2)'(HALF)) begin
        fit = 3'(k);
      end
    end
    return fit;
  endfunction

endpackage
