`timescale 1ns / 1ps

module tb_dma_pe2;

  tb_dma #(.NUM_PE(2)) tb ();

endmodule
