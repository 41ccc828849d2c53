// Storage tile records and output ring space between fire and the DMA store engine.
// Ring events carry the absolute channel and the column relative to the strip's first column, with row zero.
interface cmb_seg_if;
  import cmb_pkg::*;

  logic           valid;
  logic           ready;
  cmb_seg_t       rec;
  logic           free_valid;                            // ring words released by the store, in order
  logic [11:0]    free_words;

  modport fire (
    output valid, rec,
    input  ready, free_valid, free_words
  );

  modport dma (
    input  valid, rec,
    output ready, free_valid, free_words
  );
endinterface
