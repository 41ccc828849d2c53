// Storage tile records of fire or of the merge unit to the store engine.
module cmb_seg_mux (
    input logic           merge_active,  // held while a merge command runs
          cmb_seg_if.dma  fire,
          cmb_seg_if.dma  merge,
          cmb_seg_if.fire store
);

  // Ring frees go only to the producer that filled the ring, so the other keeps its count.
  assign store.valid      = merge_active ? merge.valid : fire.valid;
  assign store.rec        = merge_active ? merge.rec : fire.rec;
  assign fire.ready       = !merge_active && store.ready;
  assign merge.ready      = merge_active && store.ready;
  assign fire.free_valid  = !merge_active && store.free_valid;
  assign fire.free_words  = store.free_words;
  assign merge.free_valid = merge_active && store.free_valid;
  assign merge.free_words = store.free_words;

endmodule
