// Weight block loads and block positions of a layer whose weights are streamed.
module cmb_cmdproc_blocks
  import cmb_pkg::AXI_AW;
(
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              layer_start,
    input logic              run,             // the layer's parameters are in
    input logic              weight_sub,
    input logic [       7:0] blocks,          // 0 for resident weights
    input logic [      11:0] block_channels,
    input logic [      15:0] weight_words,
    input logic [       4:0] image_pes,
    input logic [AXI_AW-1:0] weight_addr,

    // BLOCK LOADS
    output logic              want_load,
    input  logic              issue_load,
    output logic              load_sub,
    output logic [AXI_AW-1:0] load_addr,
    input  logic              load_done,

    // DISPATCH
    input  logic        units_given,    // every unit of the layer went to the dispatcher
    input  logic        last_unit,      // the unit at the dispatch position is the layer's last
    input  logic        dispatch_half,
    output logic        block_ready,    // the block at the dispatch position may be given
    output logic        block_sub,
    output logic [11:0] block_first,
    output logic        unit_open,      // the block is not its unit's first
    output logic        last_block,
    input  logic        issue_tile,
    input  logic        tile_done,
    input  logic [ 1:0] drained,
    output logic        unit_done,      // the tile job of a unit's last block is done
    output logic        block_loading   // a block was given, and the next one is not loaded yet
);

  typedef enum logic [1:0] {
    WS_FREE,
    WS_LOADING,
    WS_READY,    // loaded, tile job not yet given
    WS_ACTIVE    // tile job given
  } wsub_state_e;

  logic streamed;

  assign streamed = (blocks != '0);

  // SUB-BANKS
  // Each sub-bank holds one block. It is free once the tile job of its block is done and the
  // block's half has drained, because only then have the stagers read their last word of it.
  wsub_state_e [1:0] wsub_state_q;
  logic        [1:0] wsub_done_q;  // the block's tile job is done
  logic        [1:0] wsub_half_q;
  logic        [1:0] wsub_release;
  logic              loading;

  // verilator lint_off UNUSEDSIGNAL
  // Status for the bound checker only.
  logic        [1:0] sub_free;
  logic        [1:0] sub_ready;
  logic        [1:0] sub_active;
  // verilator lint_on UNUSEDSIGNAL

  assign loading = (wsub_state_q[0] == WS_LOADING) || (wsub_state_q[1] == WS_LOADING);

  for (genvar s = 0; s < 2; s++) begin : g_release
    assign wsub_release[s] = (wsub_state_q[s] == WS_ACTIVE) && wsub_done_q[s]
                             && drained[wsub_half_q[s]];
    assign sub_free[s]     = (wsub_state_q[s] == WS_FREE);
    assign sub_ready[s]    = (wsub_state_q[s] == WS_READY);
    assign sub_active[s]   = (wsub_state_q[s] == WS_ACTIVE);
  end

  // BLOCK SIZE
  logic [21:0] image_words36_q;  // bytes of one image PE
  logic [26:0] image_bytes_q;
  logic [AXI_AW-1:0] block_bytes_q;  // rounded up to 16 bytes
  logic [4:0] image_pe_count_q;

  logic [1:0] size_wait_q;  // cycles until the block size follows the descriptor

  // The size takes three stages from the descriptor, which may arrive with the layer start, and
  // the first block load waits for them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_wait_q      <= '0;
      image_pe_count_q <= '0;
      image_words36_q  <= '0;
      image_bytes_q    <= '0;
      block_bytes_q    <= '0;
    end else begin
      if (layer_start) size_wait_q <= 2'd2;
      else if (size_wait_q != '0) size_wait_q <= size_wait_q - 2'd1;
      image_pe_count_q <= (image_pes == '0) ? 5'd16 : image_pes;
      image_words36_q  <= 22'({weight_words, 5'd0}) + 22'({weight_words, 2'd0});
      image_bytes_q    <= 27'(image_words36_q * image_pe_count_q);
      block_bytes_q    <= AXI_AW'({(image_bytes_q + 27'd15) >> 4, 4'd0});
    end
  end

  // LOAD POSITION
  // Block 0 of a unit is loaded only once the unit is known to exist. The load position runs at
  // most one unit ahead of the dispatch, whose tile record tells whether another unit follows.
  logic [7:0] load_block_q;
  logic [AXI_AW-1:0] load_addr_q;
  logic [1:0] load_ahead_q;  // units between the dispatch and the load position
  logic load_last_block;
  logic unit_exists;

  assign load_sub        = weight_sub ^ load_block_q[0];
  assign load_addr       = load_addr_q;
  assign load_last_block = (load_block_q + 8'd1 == blocks);

  always_comb begin
    if (load_block_q != '0) unit_exists = 1'b1;
    else if (load_ahead_q == '0) unit_exists = !units_given;
    else unit_exists = !last_unit;
  end

  assign want_load = streamed && run && (size_wait_q == '0) && unit_exists && !loading
                     && (wsub_state_q[load_sub] == WS_FREE);

  // DISPATCH POSITION
  logic [ 7:0] block_q;
  logic [11:0] block_first_q;
  logic        block_wait_q;  // the unit's previous block has not drained
  logic        open_sub_q;  // sub-bank and last-block flag of the open tile job
  logic        open_last_q;
  logic        given_q;  // a block of this layer was given
  logic        unit_given;
  logic        next_exists;

  assign block_sub   = weight_sub ^ block_q[0];
  assign block_first = block_first_q;
  assign unit_open   = (block_q != '0);
  assign last_block  = !streamed || (block_q + 8'd1 == blocks);
  assign block_ready = (wsub_state_q[block_sub] == WS_READY) && !(unit_open && block_wait_q);
  assign unit_given  = streamed && issue_tile && last_block;
  assign unit_done   = tile_done && open_last_q;

  // A block that the dispatch position waits for is either loading or waiting for its sub-bank.
  assign next_exists   = unit_open || !units_given;
  assign block_loading = streamed && run && given_q && next_exists
                         && (wsub_state_q[block_sub] != WS_READY);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wsub_state_q  <= {WS_FREE, WS_FREE};
      wsub_done_q   <= '0;
      wsub_half_q   <= '0;
      load_block_q  <= '0;
      load_addr_q   <= '0;
      load_ahead_q  <= '0;
      block_q       <= '0;
      block_first_q <= '0;
      block_wait_q  <= 1'b0;
      open_sub_q    <= 1'b0;
      open_last_q   <= 1'b0;
      given_q       <= 1'b0;
    end else if (layer_start) begin
      wsub_state_q  <= {WS_FREE, WS_FREE};
      wsub_done_q   <= '0;
      load_block_q  <= '0;
      load_addr_q   <= weight_addr;
      load_ahead_q  <= '0;
      block_q       <= '0;
      block_first_q <= '0;
      block_wait_q  <= 1'b0;
      given_q       <= 1'b0;
    end else begin
      // sub-banks
      for (int s = 0; s < 2; s++) begin
        if (issue_load && (load_sub == s[0])) begin
          wsub_state_q[s] <= WS_LOADING;
        end else if (load_done && (wsub_state_q[s] == WS_LOADING)) begin
          wsub_state_q[s] <= WS_READY;
        end else if (streamed && issue_tile && (block_sub == s[0])) begin
          wsub_state_q[s] <= WS_ACTIVE;
          wsub_half_q[s]  <= dispatch_half;
        end else if (wsub_release[s]) begin
          wsub_state_q[s] <= WS_FREE;
        end

        if (issue_tile && (block_sub == s[0])) wsub_done_q[s] <= 1'b0;
        else if (tile_done && (open_sub_q == s[0])) wsub_done_q[s] <= 1'b1;
      end

      // loads in unit and block order
      if (issue_load) begin
        if (load_last_block) begin
          load_block_q <= '0;
          load_addr_q  <= weight_addr;
        end else begin
          load_block_q <= load_block_q + 8'd1;
          load_addr_q  <= load_addr_q + block_bytes_q;
        end
      end
      load_ahead_q <= load_ahead_q + 2'(issue_load && load_last_block) - 2'(unit_given);

      // blocks of the dispatched unit
      if (issue_tile) begin
        given_q     <= 1'b1;
        open_sub_q  <= block_sub;
        open_last_q <= last_block;
        if (last_block) begin
          block_q       <= '0;
          block_first_q <= '0;
        end else begin
          block_q       <= block_q + 8'd1;
          block_first_q <= block_first_q + block_channels;
          block_wait_q  <= 1'b1;
        end
      end else if (wsub_release[open_sub_q]) begin
        block_wait_q <= 1'b0;
      end
    end
  end

endmodule
