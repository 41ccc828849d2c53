Comber-NPU interface specification
==================================

Comber-NPU is a convolution coprocessor that reads and multiplies only the nonzero activations of a layer. Software places a command ring, layer descriptors, weights, parameters and event lists in DRAM, advances the ring head over APB and waits for the interrupt. The block fetches each command, loads the tiles of the layer, runs them through its 576 multipliers and writes the nonzero outputs back to DRAM as event lists for the next layer.

This page defines everything that can be seen at the ports: the signals, the registers, the DRAM formats, the arithmetic, the errors, and the outcome wherever two requests meet on one address or resource. The reference model and the tests are written from it.

Ports
-----

There is one clock and one synchronous active-low reset. The AXI4 port is a manager, the APB4 port a subordinate.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - notes
   * - ``clk``
     - in
     - 1
     - 384 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous, active low
   * - ``m_axi_awid``, ``m_axi_arid``, ``m_axi_bid``, ``m_axi_rid``
     - out, out, in, in
     - 4
     - one ID per internal channel (table below)
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40
     - byte address, 16-byte aligned
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - 0 to 15
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - always 4 (16 bytes)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     -
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - partial strobes only on the dense vector
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     -
   * - ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, in, out
     - 2, 1, 1
     -
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     -
   * - ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 128, 2, 1
     -
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     -
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     -
   * - ``paddr``
     - in
     - 12
     - bits 1:0 ignored
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - ``pprot`` is ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     -
   * - ``irq``
     - out
     - 1
     - level, driven by a flop, follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later

AXI bursts
~~~~~~~~~~

Every burst is INCR with 16-byte beats, at most 16 beats long, and never crosses a 4 KB boundary. At most 16 read bursts and 16 write bursts are outstanding. Each internal channel has its own ID and needs its responses in order per ID. Responses of different IDs may interleave. Write data follows the order of the write addresses, and a W beat is never sent before its AW has been issued.

.. list-table::
   :header-rows: 1

   * - ID
     - channel
     - direction
   * - 0
     - commands and descriptors
     - read
   * - 1
     - weights and parameters
     - read
   * - 2
     - input pointer entries
     - read
   * - 3
     - input event packets
     - read
   * - 4
     - dense input
     - read
   * - 8
     - output event packets
     - write
   * - 9
     - output pointer entries
     - write
   * - 10
     - dense output
     - write

Reset
~~~~~

``rst_n`` resets the whole block. From the first rising edge of ``clk`` at which ``rst_n`` is low until the first rising edge at which it is high, ``pready`` and every AXI valid and ready output are low, so no port takes or starts a transfer. The first APB access or AXI handshake can happen in the cycle that follows the edge at which ``rst_n`` is sampled high. Reset discards every transfer in flight. AXI requires both ends of a link to be reset together, so the system must reset the interconnect and the memory side with ``rst_n``. Software that must stop the block while memory stays up uses abort (section Abort) and waits for ``STATUS.BUSY`` to clear.

After reset every register holds its reset value, the ring is empty, the block is disabled and nothing in the scratchpad or accumulators is assumed.

Registers
---------

The register file is 32 bits wide. Accesses complete with no wait state. ``pstrb`` selects the bytes written in read-write registers. A write to a read-only register is ignored and answered without error. An access to an address not in the table is answered with ``pslverr`` high and ``prdata`` zero, and has no effect. ``prdata`` is zero except in the access phase of a read. The C header ``sw/include/cmb_regs.h`` carries the same map.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x434D4201
     - block identifier and version 1
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``, bit 1 ``ABORT`` (write 1), bit 2 ``CLEAR`` (write 1)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bit 1 ``HALTED``, bit 2 ``ABORTING``
   * - 0x010
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring address bits 31:4; bits 3:0 read as zero
   * - 0x014
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring address bits 39:32 in bits 7:0
   * - 0x018
     - ``RING_SIZE``
     - RW
     - 0
     - number of 16-byte slots, 1 to 65535 in bits 15:0
   * - 0x01C
     - ``RING_HEAD``
     - RW
     - 0
     - bits 15:0, slot after the last command written by software
   * - 0x020
     - ``RING_TAIL``
     - RO
     - 0
     - bits 15:0, slot of the oldest command not completed
   * - 0x024
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``CMD``, bit 1 ``ERROR``, bit 2 ``ABORTED``
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x02C
     - ``ERR_CAUSE``
     - RO
     - 0
     - bits 7:0 cause, bits 11:8 channel, bits 31:16 ring slot of the failing command
   * - 0x030
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - failing AXI burst address bits 31:0
   * - 0x034
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - bits 7:0
   * - 0x038
     - ``LAST_TAG``
     - RO
     - 0
     - tag of the last completed command, bits 15:0
   * - 0x040
     - ``CNT_CYCLES``
     - RO
     - 0
     - cycles of the last layer
   * - 0x044
     - ``CNT_EVENTS``
     - RO
     - 0
     - events issued to the array in the last layer
   * - 0x048
     - ``CNT_MACS_LO``
     - RO
     - 0
     - effectual multiply-accumulates of the last layer, bits 31:0
   * - 0x04C
     - ``CNT_MACS_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x050
     - ``CNT_STALL_HAZARD``
     - RO
     - 0
     - cycles an event waited for its accumulator half
   * - 0x054
     - ``CNT_STALL_INPUT``
     - RO
     - 0
     - cycles the dispatcher waited for an input tile
   * - 0x058
     - ``CNT_STALL_OUTPUT``
     - RO
     - 0
     - cycles fire waited for output ring space
   * - 0x05C
     - ``CNT_STALL_WEIGHT``
     - RO
     - 0
     - cycles an issue waited for a weight bank
   * - 0x060
     - ``CNT_LAYERS``
     - RO
     - 0
     - layers and merges completed since reset, wrapping
   * - 0x064
     - ``CNT_STALL_BLOCK``
     - RO
     - 0
     - cycles the dispatcher of a streamed layer waited for a weight block to load

``irq`` is driven straight from a flop and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later. It is high in each cycle that follows a cycle in which that value is nonzero.

Register access rules:

- ``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` can be written only while ``STATUS.BUSY`` is clear. A write while busy is ignored. A write to ``RING_BASE_LO`` while not busy also sets ``RING_HEAD`` and ``RING_TAIL`` to zero.
- A ``RING_HEAD`` write of a value at or above ``RING_SIZE`` is ignored.
- ``STATUS.BUSY`` is set from the fetch of a command until the ring is empty, disabled or halted and no AXI transfer is outstanding.
- Writing 1 to ``CTRL.ABORT`` or ``CTRL.CLEAR`` starts the action, and the bit reads back as zero. Both in one write act as ``ABORT``.
- The counters are latched when a layer or merge completes, all in the same cycle. Between completions they hold the previous values.
- When an APB write and an internal update meet on one register in one cycle, the outcome is as follows. A W1C write and a new status event on one ``IRQ_STATUS`` bit leave the bit set. A ``RING_HEAD`` write and a completion are independent, because the block never writes the head. A ``CTRL.ENABLE`` write of zero takes effect for the next command fetch, and the command in progress completes.

Command ring
------------

The ring is ``RING_SIZE`` slots of 16 bytes at ``RING_BASE``. Software writes commands into the slots from ``RING_HEAD`` onward, makes them visible in DRAM and then writes the new ``RING_HEAD``. The ring is empty when head equals tail, and software keeps one slot free, so it holds at most ``RING_SIZE - 1`` commands. Slot indices wrap from ``RING_SIZE - 1`` to 0.

While ``CTRL.ENABLE`` is set, the block is not halted and the ring is not empty, the block fetches the command at the tail and runs it. It may read the slots between tail and head at any time after the head has been written, so software must not change them. When a command completes, ``RING_TAIL`` advances by one, ``LAST_TAG`` takes its tag and the counters are latched (LAYER and MERGE only).

.. list-table:: Command slot
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - opcode
   * - 1
     - flags, zero
   * - 3:2
     - tag
   * - 8:4
     - descriptor address (LAYER, MERGE), 16-byte aligned
   * - 15:9
     - zero

.. list-table:: Opcodes
   :header-rows: 1

   * - opcode
     - name
     - action
   * - 0x01
     - LAYER
     - run the layer described at the address
   * - 0x02
     - MERGE
     - run the merge described at the address
   * - 0x03
     - BARRIER
     - complete when every earlier command has completed
   * - 0x04
     - INTERRUPT
     - as BARRIER, then set ``IRQ_STATUS.CMD``

Any other opcode halts the ring with ``ERR_BAD_OPCODE``.

Ordering
~~~~~~~~

- Commands complete in ring order.
- A LAYER or MERGE completes when every one of its AXI writes has its B response.
- A command reads DRAM as if every earlier command had completed before it started. In particular a layer that reads the event list written by the previous layer sees all of it. The block may prefetch a later command's descriptor and weights, because they are never written by a command.
- Two commands that write overlapping DRAM regions leave the later command's data.
- When ``IRQ_STATUS.CMD`` is set and ``irq`` rises, ``RING_TAIL`` and ``LAST_TAG`` already show the INTERRUPT command as completed and every earlier write has been acknowledged.

Prefetch
~~~~~~~~

While a LAYER command runs, the block reads ahead for the command in the next slot, so that the next layer's weights load while this one computes:

- Once the running layer has loaded its own weights and parameters, the block fetches the next slot, if the ring holds one.
- When that slot holds a LAYER, it fetches the descriptor and checks it.
- When the descriptor passes its check, neither layer streams its weights and the two layers name different weight sub-banks, it loads the next layer's weights and parameters into the next layer's sub-bank.

Nothing else is read ahead. The block never reads past the next slot, reads nothing ahead while a MERGE, BARRIER or INTERRUPT is in progress, and never reads a layer's input (pointer table, event list or dense tensor) before every earlier command has completed, because an earlier command may have written it. A layer that names the sub-bank of the layer before it, or that follows or has streamed weights, loads its weights once the layer before it has completed.

Reading ahead changes no register. An error found while reading ahead is held: an AXI error on the slot, descriptor, weight or parameter reads, a bad opcode or a failed descriptor check. The command in progress completes normally, and then the error is reported as an error of the next command, with the cause, channel and address it would have had without prefetch. An error or an abort of the command in progress, and clearing ``CTRL.ENABLE``, discard what was read ahead, and the next command is fetched again when it starts.

Software must not change the descriptor, weights or parameters of a command from the time it writes ``RING_HEAD`` past that command until the command completes.

Layer descriptor
----------------

A layer descriptor is 128 bytes, 32 little-endian words, 16-byte aligned. Reserved fields must be zero. Sizes count conv outputs before pooling unless the text says otherwise.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 1:0
     - ``mode``
     - 0 CONV (KxK, stride 1 or 2), 1 PW (1x1, stride 1 or 2), 2 DW (depthwise 3x3, stride 1 or 2), 3 FC
   * - 0
     - 4:2
     - ``ksize``
     - K: 3, 5 or 7 for CONV, 1 for PW, 3 for DW and 1 for FC
   * - 0
     - 5
     - ``stride2``
     - stride 2 instead of 1
   * - 0
     - 7:6
     - ``pad``
     - zero padding on every side, 0 to K-1
   * - 0
     - 8
     - ``carry``
     - carry tiling instead of halo tiling
   * - 0
     - 9
     - ``int4``
     - INT4 weights
   * - 0
     - 11:10
     - ``act``
     - 0 none (signed output), 1 ReLU, 2 ReLU6
   * - 0
     - 13:12
     - ``pool``
     - 0 none, 1 2x2 stride 2, 2 3x3 stride 2 padding 1
   * - 0
     - 14
     - ``pool_avg``
     - average instead of max
   * - 0
     - 15
     - ``chan_major``
     - channel-major output order
   * - 0
     - 16
     - ``in_dense``
     - the input is a dense HWC tensor
   * - 0
     - 17
     - ``in_chan_major``
     - the input event list is in channel-major order
   * - 0
     - 31:24
     - ``relu6_code``
     - the output code of 6.0 under ReLU6, 1 to 127
   * - 2
     - 15:0, 31:16
     - ``in_w``, ``in_h``
     - input width and height
   * - 3
     - 15:0, 31:16
     - ``in_c``, ``out_c``
     - input and output channels, 1 to 4096
   * - 4
     - 15:0, 31:16
     - ``out_w``, ``out_h``
     - conv output width and height
   * - 5
     - 7:0
     - ``tile_w``
     - conv output columns per strip
   * - 5
     - 15:8
     - ``tile_h``
     - conv output rows per tile
   * - 5
     - 18:16
     - ``groups_e``
     - PW: number of PE groups E, 1 to 4
   * - 5
     - 23:19
     - ``groups_g``
     - PW: PEs per group G, 1 to 16
   * - 5
     - 29:24
     - ``pe_filters``
     - PW: filters per PE in a slice, 1 to 36
   * - 6
     - 11:0
     - ``in_strip_w``
     - storage strip width of the input list, in columns
   * - 6
     - 13:12
     - ``in_band``
     - halo band width of the input list, 0 to 3
   * - 6
     - 19:16
     - ``in_join``
     - storage strips per consumer strip, 1 to 15
   * - 6
     - 31:24
     - ``in_slices``
     - output-channel slices of the input list
   * - 7
     - 1:0
     - ``out_band``
     - halo band width of the output list, 0 to 3
   * - 8
     - 11:0, 23:16
     - ``block_channels``, ``blocks``
     - streamed weights: input channels per weight block and number of blocks, zero for resident weights
   * - 10
     - 4:0, 7:5
     - ``ibuf_bank``, ``ibuf_banks_log2``
     - input buffers: A in banks ``ibuf_bank`` to ``ibuf_bank + 2^n - 1``, B in the next ``2^n`` (not read in DW mode)
   * - 10
     - 12:8, 15:13
     - ``ring_bank``, ``ring_banks_log2``
     - output ring in banks ``ring_bank`` to ``ring_bank + 2^m - 1``
   * - 11
     - 0
     - ``weight_sub``
     - weight sub-bank of the layer
   * - 11
     - 15:8
     - ``weight_base``
     - first sub-bank word of the weights
   * - 11
     - 23:16
     - ``param_base``
     - first sub-bank word of the parameters
   * - 12
     - 15:0, 31:16
     - ``weight_words``, ``param_words``
     - words per image PE
   * - 13, 14
     - 39:0
     - ``weight_addr``
     - DRAM address of the weight image (word 14 holds bits 39:32)
   * - 15, 16
     - 39:0
     - ``param_addr``
     - DRAM address of the parameter image
   * - 17, 18
     - 39:0
     - ``in_ptab``
     - input tile pointer table
   * - 19, 20
     - 39:0
     - ``out_ptab``
     - output tile pointer table
   * - 21, 22
     - 39:0
     - ``out_region``
     - output event region
   * - 23
     - 31:0
     - ``out_region_bytes``
     - size of the output event region
   * - 24, 25
     - 39:0
     - ``dense_addr``
     - dense input tensor
   * - 26
     - 31:0
     - ``dense_row_stride``
     - bytes between rows of the dense input
   * - 27
     - 31:0
     - ``dense_pixel_bytes``
     - bytes per pixel, a power of two of at least ``in_c``
   * - 28
     - 7:0, 15:8
     - ``fc_ptr_base``, ``fc_entry_base``
     - FC: sub-bank word of the pointer words and of the first entry word
   * - 29
     - 31:0
     - ``fc_inputs``
     - FC: number of input indices

All DRAM addresses are 16-byte aligned. Words 1, 9, 30 and 31 are reserved.

Tiling
------

A layer's conv output is cut into column strips of ``tile_w`` columns (the last one narrower), and each strip into tiles of ``tile_h`` rows (the last one shorter). Strips are processed left to right and the tiles of a strip top to bottom. The output channels are cut into slices. Each slice of a tile is accumulated and fired on its own, as one work unit. Work units run in the order strip, tile, slice.

In CONV and DW mode a slice and a filter group follow the number of PEs, N. The block has N = 16, so a slice holds 576 channels and a group 64. The reduced array (N = 2), which is built for layout and the formal proofs, runs the same rules with N = 2, so its slices hold 72 channels and its groups 8. Every other rule of this page that names 16 PEs, 64 or 576 channels in CONV or DW mode reads N, 4N and 36N there.

.. list-table:: Slices
   :header-rows: 1

   * - mode
     - channels per slice
     - PE p, lane l, multiplier m of a slice hold
   * - CONV
     - 36N, in filter groups of 4N
     - filter ``4N g + 4 p + l`` of group g, kernel position m
   * - PW
     - ``G * pe_filters``
     - filter ``pe_filters * i + 4 m + l`` of the group's PE i
   * - DW
     - 36N, in groups of 4N
     - channel ``4N g + N l + p``, kernel position m
   * - FC
     - all neurons
     - index-tagged entries, section Fully connected layers

Input tile
~~~~~~~~~~

The input columns of a strip whose first conv output column is ``ox0`` start at ``x_lo = ox0 * S - pad`` (S the stride) and end at ``(ox0 + tile_w - 1) * S - pad + K - 1``. The vertical extent depends on the tiling mode.

- Halo tiling. The input tile holds the rows that its outputs need, ``oy0 * S - pad`` to ``(oy0 + rows - 1) * S - pad + K - 1``. Outputs outside the tile are dropped, so a row can be read by two tiles.
- Carry tiling. Input row y belongs to the tile that holds its topmost output, ``ceil((y + pad - K + 1) / S)``, clamped at zero. Its outputs fall in that tile or, up to K-1 rows further down, in the next one, whose sums it updates before that tile is fired. Each input row is loaded once.

An input tile has at most 32 rows and 128 columns. The frame of the tile is its first row and its column ``x_lo``, and events are stored relative to it. Coordinates outside the layer (padding) hold zeros, so no event lies there.

Carry tiling is legal only when all of these hold: one output-channel slice, ``tile_h`` a multiple of 3, ``tile_h >= K - 1``, ``tile_h`` a multiple of the pooling stride, and no 3x3 pooling.

Accumulator capacity
~~~~~~~~~~~~~~~~~~~~

Each lane slice of a PE holds 28 sums per half. In CONV and DW modes the sum of output (r, c) of a tile, counted from the tile's first row and column, is in bank ``3 (r mod 3) + (c mod 3)`` at word ``(r div 3) * ceil(C / 3) + (c div 3) + g * W``. Here R and C are ``tile_h`` and ``tile_w``, each plus one under 3x3 pooling, and ``W = ceil(R / 3) * ceil(C / 3)``. A tile fits when ``groups * W <= 28``. In PW mode tile position ``q = r * tile_w + c`` goes to group ``q mod E`` at word ``q div E``, so a tile fits when ``tile_h * tile_w <= 28 E``. Under 2x2 pooling in PW mode whole pooling windows are dealt instead: window ``w = (r div 2) * (tile_w / 2) + (c div 2)`` goes to group ``w mod E``, and its position (r mod 2, c mod 2) takes word ``4 (w div E) + 2 (r mod 2) + (c mod 2)``, so a tile fits when ``(tile_h / 2) * (tile_w / 2) <= 7 E``. 3x3 pooling in PW mode requires E = 1, and position q is ``r * (tile_w + 1) + c``, so a tile fits when ``(tile_h + 1) * (tile_w + 1) <= 28``.

Pooling
~~~~~~~

With pooling, ``tile_h`` and ``tile_w`` must be even. 2x2 pooling gives ``floor(out_h / 2)`` by ``floor(out_w / 2)`` outputs from whole windows. 3x3 pooling with padding 1 gives ``ceil(out_h / 2)`` by ``ceil(out_w / 2)`` outputs, windows at the edges holding fewer conv outputs. It needs halo tiling, and each tile's conv region is extended by one row above and one column left (except at the layer's top and left edge), so that every window lies in one tile. The input tile of a strip after the first then starts S columns further left, so its left halo is ``pad + S``: the right band of the strip to the left is loaded even with ``pad`` of zero, and a layer of more than one strip needs ``in_band`` of at least ``pad + S``. The output storage strip is the conv strip divided by the pooling stride.

Depthwise tiling
~~~~~~~~~~~~~~~~

A driver chooses the tiles of a DW layer so that no input tile can overflow an event bank region (section Loading an input tile), whatever the density of its input. With one slice the fullest bank takes ``ceil(out_c / N)`` channels, so an input tile may cover at most ``floor(1024 / ceil(out_c / N))`` input positions. With S slices (S above 1) the fullest region takes 36 channels, so the limit is ``floor(8 floor(128 / S) / 36)`` positions. With three slices or more that is 9 positions or fewer, which leaves a stride-1 layer only strips of one column, narrower than two bands of the list it reads. The rule therefore finds a tiling for a DW layer of stride 1 whose strips must be at least two bands wide only up to two slices, which is 1,152 channels with 16 PEs and 144 in the reduced array. A small layer whose one input tile covers the whole layer can have more. The positions of an input tile are its rows and columns (section Input tile) that lie inside the layer. The driver follows these steps for every DW layer:

#. It uses carry tiling when the layer has one output-channel slice and no 3x3 pooling, and halo tiling otherwise. Under carry tiling ``tile_h`` is a multiple of 3, or of 6 with 2x2 pooling.
#. Of the tile sizes whose sums fit the accumulator (section Accumulator capacity), whose input tiles have at most 32 rows and 128 columns and whose largest input tile stays within the position limit, it takes the one with the fewest strips, and of those the one with the fewest tiles.
#. It evens out the strips and tiles. ``tile_w`` becomes ``ceil(out_w / strips)``, and ``tile_h`` the smallest legal height of at least ``ceil(out_h / tiles)``, both rounded up to an even number under pooling.

Strips come first because every strip boundary loads band columns and pointer entries again. A tile chosen this way holds at most 16,384 events.

.. list-table:: Examples
   :header-rows: 1

   * - layer
     - tiling
     - ``tile_w`` x ``tile_h``
     - strips x tiles
   * - 56x56, 64 channels, stride 1
     - carry
     - 56 x 3
     - 1 x 19
   * - 56x56, 64 channels, stride 2
     - carry
     - 14 x 3
     - 2 x 10
   * - 56x56, 16 channels, stride 1
     - carry
     - 56 x 3
     - 1 x 19
   * - 28x28, 256 channels, stride 1
     - carry
     - 14 x 3
     - 2 x 10
   * - 7x7, 960 channels, stride 1
     - halo
     - 2 x 1
     - 4 x 7

Events
------

Scratchpad event
~~~~~~~~~~~~~~~~

An event is 32 bits. The value is never zero, so an all-zero word is a null filler, which every reader skips.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:24
     - value, signed INT8, nonzero
   * - 23:12
     - channel
   * - 11:7
     - row in the input tile frame
   * - 6:0
     - column in the input tile frame

An event-bank word holds 8 events, event i in bits ``32 i + 31`` to ``32 i``.

Event lists in DRAM
~~~~~~~~~~~~~~~~~~~

An event list stores a layer's nonzero outputs as storage tiles. A storage tile is one output row of one storage strip and one output-channel slice. It is three segments written back to back: the left band (the first ``band`` columns of the strip), the body and the right band (the last ``band`` columns). A strip narrower than two bands has its columns in the left band first, then the right band, and an empty body. Each event lies in exactly one segment.

A segment is a sequence of event packets. A packet is two 32-bit words and the values, padded with zeros to a multiple of 4 bytes.

.. list-table:: Event packet
   :header-rows: 1

   * - word
     - bits
     - row-major order
     - channel-major order
   * - 0
     - 11:0
     - column
     - first column of the block
   * - 0
     - 23:12
     - first channel of the block, a multiple of 32
     - channel
   * - 0
     - 31:24
     - zero
     - zero
   * - 1
     - 31:0
     - bit i: channel ``first + i`` present
     - bit i: column ``first + i`` present
   * - 2 on
     - bytes
     - values in ascending bit order
     - values in ascending bit order

Columns are absolute layer columns. In row-major order the packets of a segment go by column, then by channel block. A packet holds channels of one slice only, so a block that straddles two slices gives one packet in each storage tile. In channel-major order they go by channel, then by column block, where column blocks start at the segment's first column. A packet with an empty mask is never written.

Tile pointer table
~~~~~~~~~~~~~~~~~~

A list has one 16-byte entry per storage tile, at index ``1 + (strip * slices + slice) * rows + row``, where ``rows`` is the list's output rows after pooling. Entries 0 and ``1 + strips * slices * rows`` are pad entries, all zero.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 7:0
     - address of the storage tile, 16-byte aligned (bits 63:40 zero)
   * - 9:8
     - left band length in 4-byte words
   * - 13:10
     - body length in 4-byte words
   * - 15:14
     - right band length in 4-byte words

The producer writes every entry of its table, pads and empty tiles included. An empty storage tile has zero lengths and the running address at which it would have started.

Output storage
~~~~~~~~~~~~~~

A layer appends its storage tiles to its output region in the order in which they are fired (strip, tile, slice, row), each at a 16-byte aligned running address that starts at ``out_region``. The last beat of a storage tile is written whole, padded with zeros. A beat that would pass ``out_region + out_region_bytes`` stops the layer with ``ERR_OUT_OVERFLOW``, and no byte past the region end is written.

Fire writes each storage tile into the output ring, and the store takes the tile once all of it is there and frees its words as it reads them. Fire can therefore write a storage tile while the store drains the one before only when the ring has room for both. A ring of twice the least size of the ``ERR_DESC_BUFFER`` rule, 2 (ceil(W C / 8) + 3) words in row-major order, always has that room. With a smaller ring, fire waits for the store at each storage tile that does not fit beside the one before, and these waits count in ``CNT_STALL_OUTPUT``.

Loading an input tile
~~~~~~~~~~~~~~~~~~~~~

A consumer strip j covers storage strips ``j J`` to ``j J + J - 1`` of the list it reads (J is ``in_join``). For every input row of the tile, and every slice of the list in order, the block loads:

#. the right band of storage strip ``j J - 1``, if it exists and the left halo (``pad``, or ``pad + S`` under 3x3 pooling) is nonzero,
#. the storage tiles of strips ``j J`` to ``j J + J - 1`` whole,
#. the left band of strip ``j J + J``, if it exists and the right halo ``K - 1 - pad - (S - 1)`` is above zero.

The block loads whole segments only. In a list narrower than two bands the halo columns of a later consumer strip can lie in a left band, which is never loaded as halo. Such a list can therefore be read only whole, by a layer of one strip, and only when the list itself has one strip. The descriptor check refuses any other use with ``ERR_DESC_STRIP``.

A band holds at most 3 columns. A CONV layer whose right halo is above 3 (5x5 with ``pad`` 0 and 7x7 with ``pad`` below 3 at stride 1, and 7x7 with ``pad`` below 2 at stride 2) can therefore run only from a list with no storage strip right of its strip, which means a layer of one strip that covers the whole list.

Rows go in ascending order. Each event is rewritten into the tile's frame. An event is dropped when it lies outside the 32 rows and 128 columns from the frame. Every other event of a loaded segment is stored and counts toward the buffer's limit, also at a column that no output of the tile needs. Events go into the tile's input buffer densely, 8 to a word, and the last word is filled with null events. Input tiles alternate between buffers A and B from the start of each layer. A tile with more events than its buffer holds (``2^n`` banks of 256 words of 8 events) stops the layer with ``ERR_IBUF_OVERFLOW``. In DW mode the buffers are the per-PE event banks: events of channel c go to bank ``c mod N``, A in words 0 to 127 and B in words 128 to 255. A DW layer of S output-channel slices divides each half into S regions of ``floor(128 / S)`` words, and events of channel c go to region ``c div 36N``, so that the streams of a slice read only that slice's events. The overflow limit is ``8 floor(128 / S)`` events per PE, slice and tile, which is 1,024 with one slice. Words of a half beyond the last region are not used.

Dense input
~~~~~~~~~~~

With ``in_dense`` set, the input is an HWC INT8 tensor: channel c of pixel (y, x) is the byte at ``dense_addr + y * dense_row_stride + x * dense_pixel_bytes + c``. The block reads the tile's rows and turns every nonzero byte with ``c < in_c`` into an event. Bytes of channels at or above ``in_c`` are ignored. With ``in_dense`` set, ``in_strip_w``, ``in_band`` and ``in_join`` are not read. Two words of the input buffer are written per cycle, so a dense layer takes its input at full rate only with a buffer of at least two banks (``ibuf_banks_log2`` of at least 1). With one bank a beat of more than 8 nonzero bytes takes two cycles.

The block takes the R beats of a dense tile load at one beat per cycle, whatever their zero bytes. When the memory offers the beats of one tile load back to back, at most the number of beats plus 16 cycles pass from its first to its last R beat, so the block holds ``m_axi_rready`` low for at most 16 cycles in that window.

Weights and parameters
----------------------

Every weight-bank word is 36 bytes, and byte b of a word lies in bits ``8 b + 7`` to ``8 b``. In DRAM an image holds ``weight_words`` words per image PE, each 36 bytes, PE 0's words first, with no gaps. The block copies word i of image PE p into sub-bank ``weight_sub`` at word ``weight_base + i`` of PE p. In PW mode the image has G PEs, and image PE i goes to PEs ``i + k G`` for every k below E. In other modes it has N, the number of PEs (16, or 2 in the reduced array). The parameter image is built and copied the same way, at ``param_base``.

.. list-table:: Weight words
   :header-rows: 1

   * - mode
     - word index within the PE's words
     - byte ``9 l + m`` holds
   * - CONV, INT8
     - ``((s * G9 + g) * P + pass) * in_c + c``
     - filter ``36N s + 4N g + 4 p + l``, channel c, kernel position ``(3 (pass div PX) + m div 3, 3 (pass mod PX) + m mod 3)``
   * - PW, INT8
     - ``s * in_c + c``
     - filter ``s G F + F i + 4 m + l`` for channel c (F is ``pe_filters``, i the image PE)
   * - DW, INT8
     - ``s * G9 + g``
     - channel ``36N s + 4N g + N l + p``, kernel position m

Here s is the slice, g the filter group, G9 the number of groups in a full slice (9, or fewer for a layer with fewer channels: ``ceil(out_c / 4N)`` capped at 9), P the number of 3x3 passes (1 for K = 3, 4 for K = 5, 9 for K = 7) and PX the passes per kernel row (1, 2 or 3). Kernel positions at or beyond K, and filters at or beyond ``out_c``, hold zero.

An INT8 DW image holds G9 words per slice, the empty groups of a last slice included, so its ``weight_words`` is ``slices * G9``. A layer of more than one slice has G9 of 9, so in every DW layer word ``s * G9 + g`` is the same as word ``9 s + g``. A layer of fewer than 9 groups therefore reads no words of groups that do not exist. The descriptor check refuses a DW layer whose ``weight_words`` is below ``slices * G9`` (``slices * ceil(G9 / 2)`` with INT4 weights) or whose ``param_words`` is below ``slices * G9`` with ``ERR_DESC_WEIGHTS``, because its streams would read parameter words, or words past its image, as kernels.

INT4 weights pack two channels in a word. In CONV and PW mode, ``c div 2`` takes the place of c in the index of the table and ``ceil(in_c / 2)`` the place of ``in_c``. The word holds channel c in nibbles ``36 (c mod 2) + 9 l + m``, nibble n in bits ``4 n + 3`` to ``4 n``, as two's complement -8 to 7.

In DW mode two filter groups share a word, so that both channels of a word are placed in the same PE. The word index is ``s * ceil(G9 / 2) + g div 2``, and the word holds group g in nibbles ``36 (g mod 2) + 9 l + m``, which is channel ``36N s + 4N g + N l + p`` at kernel position m. When G9 is odd, the high nibbles of the last word of each slice are zero. ``weight_words`` counts these words. Everything else about a DW layer is the same as with INT8 weights.

FC layers with INT4 weights use their own entry format (section Fully connected layers).

.. list-table:: Parameter word
   :header-rows: 1

   * - bits
     - field
   * - ``72 k + 31 : 72 k``
     - bias of channel k of the word, signed 32-bit
   * - ``72 k + 63 : 72 k + 32``
     - requantization multiplier, signed 32-bit, must be positive
   * - ``72 k + 69 : 72 k + 64``
     - shift, 0 to 63 (bits ``72 k + 71 : 72 k + 70`` are ignored)

A parameter word holds the channels of one PE that fire reads together. In CONV and DW mode word ``s * G9 + g`` holds lanes k = 0 to 3 of group g in slice s. In PW mode word ``9 s + m`` holds lanes k of multiplier m. A multiplier that is not positive, of a channel below ``out_c``, stops the layer with ``ERR_PARAM`` when fire loads it. The slots of channels at or above ``out_c`` are not checked.

Streamed weights
~~~~~~~~~~~~~~~~

A layer whose weights do not fit in one sub-bank streams them. With ``blocks`` above zero, the weight image is ``blocks`` images one after another, block b holding the words of input channels ``b * block_channels`` to ``(b + 1) * block_channels - 1`` in the order of the table above, with ``weight_words`` words per image PE each. For every work unit the blocks are loaded in turn, alternating between the two sub-banks (block b into sub-bank ``weight_sub`` xor ``b mod 2``), and the tile's events are read once per block. Only the events whose channel lies in the resident block are issued. The accumulator half stays open until the last block has been issued, and the parameters stay in sub-bank ``weight_sub``. A layer with streamed weights uses both sub-banks, so it waits for the previous layer's last fire.

Block b's image starts ``b * ceil(36 * weight_words * P / 16) * 16`` bytes after ``weight_addr``, where P is the number of image PEs, so every block starts 16-byte aligned. In a block the word index of the table above takes ``block_channels`` in place of ``in_c`` and ``c - b * block_channels`` in place of c (with INT4, half of each). The last block may hold fewer channels, and its missing words are never read. An event is issued once, in the block of its channel, so ``CNT_EVENTS`` and ``CNT_MACS`` are the same as with resident weights. With ``blocks`` of zero, ``block_channels`` is ignored. ``CNT_STALL_BLOCK`` counts the cycles in which the dispatcher of a streamed layer has finished every event of the resident block that it may issue and waits for the next block to finish loading. It stays zero in a layer with resident weights. Streamed weights apply to CONV and PW layers in halo tiling. The descriptor check refuses them in DW and FC mode (``ERR_DESC_MODE``), with carry tiling (``ERR_DESC_CARRY``), and with ``block_channels`` of zero, odd ``block_channels`` with INT4 weights, ``blocks * block_channels`` below ``in_c`` or ``(blocks - 1) * block_channels`` at or above ``in_c`` (``ERR_DESC_WEIGHTS``).

Fully connected layers
~~~~~~~~~~~~~~~~~~~~~~

An FC layer reads an input vector of ``fc_inputs`` indices. A spatial input event (y, x, c) has index ``(y * in_w + x) * in_c + c``. Output neuron n lives in PE ``(n div 4) mod N``, lane ``n mod 4``, bank ``(n div 4N) mod 9`` and word ``n div 36N``, where N is the number of PEs (16, or 2 in the reduced array). Up to ``28 * 36N`` neurons fit (16,128 with 16 PEs, 2,016 in the reduced array), and fire reads the 4N neurons of one bank and word in each step. Each PE's words hold pointer words from ``fc_ptr_base`` and entry words after ``fc_entry_base``. Pointer word k holds the pointers of inputs ``8 k`` to ``8 k + 7``, pointer i in bits ``36 i + 35`` to ``36 i``: the first entry word (bits 8:0, counted from ``fc_entry_base``) and the number of entry words (bits 17:9). With INT8 weights an entry word holds 18 entries of 16 bits in two rows of 9, entry k of row r in bits ``16 (9 r + k) + 15`` to ``16 (9 r + k)``, and entry k of a row feeds multiplier k. An entry is the INT8 weight (bits 7:0), the lane (9:8), the word (14:10) and a valid bit (15). Its bank is its position k in the row. Two entries of one word never name the same lane and bank. Each neuron has its own parameter word slot: word ``9 a + b`` of the parameter image holds lanes 0 to 3 of bank b and word a.

With INT4 weights an entry word holds 27 entries of 10 bits in three rows of 9. Entry k of row r lies in bits ``10 (9 r + k) + 9`` to ``10 (9 r + k)``, and bits 287 to 270 are zero. An entry is the INT4 weight (bits 3:0, two's complement), the lane (bits 5:4) and the word (bits 9:6). A zero weight marks an empty entry, as there is no valid bit. Entry k of a row feeds multiplier k of the entry's lane, and its bank is k, as with INT8. Entries of one word never name the same lane and bank. Pointer words are the same as with INT8. Because the word field has 4 bits, an INT4 FC layer holds at most ``16 * 36N`` neurons (9,216 with 16 PEs, 1,152 in the reduced array). ``CNT_MACS`` counts each nonzero entry once, as it counts each valid INT8 entry.

An FC layer is one work unit in half 0. Its input tile is the whole input list: every input row from 0 to ``in_h - 1`` and storage strips 0 to ``in_join - 1``, which must cover the whole width. Frame row 0 and frame column 0 are input row 0 and column 0, and no halo band is loaded. The dispatcher maps an event at frame (y, x) with channel c to index ``(y * in_w + x) * in_c + c`` and drops it when the index is ``fc_inputs`` or above. Fire then emits the layer's single storage tile (row 0, strip 0, slice 0), in which neuron n is an event of channel n at column 0, so the output list has one row, one strip and one slice.

The descriptor of an FC layer must have ``out_w`` and ``out_h`` of 1, and ``tile_w``, ``tile_h``, ``groups_e``, ``groups_g`` and ``pe_filters`` are not read. Its checks differ from the other modes as follows.

- ``ERR_DESC_MODE``: stride 2, pooling, carry tiling or dense input.
- ``ERR_DESC_SHAPE``: ``out_w`` or ``out_h`` other than 1, ``in_w``, ``in_h``, ``in_c``, ``out_c`` or ``fc_inputs`` of zero, or ``out_c`` above ``28 * 36N`` with INT8 weights or above ``16 * 36N`` with INT4 weights. With 16 PEs both limits lie above the 4,096 of every mode, so they refuse a layer only in the reduced array.
- ``ERR_DESC_TILE``: ``in_h`` above 32 or ``in_w`` above 128.
- ``ERR_DESC_STRIP``: ``in_strip_w`` of zero, ``ceil(in_w / in_strip_w)`` other than ``in_join``, or a list of more than one strip narrower than two bands.
- ``ERR_DESC_WEIGHTS``: pointer words past word 255 (``fc_ptr_base + ceil(fc_inputs / 8)`` above 256).
- ``ERR_DESC_BUFFER``: the ring check takes W = 1 and C = ``out_c``.

There are no accumulator, carry or order checks for an FC layer.

Arithmetic
----------

Accumulation
~~~~~~~~~~~~

Output (oy, ox) of filter f is ``sum over ky, kx, c of in[oy S - pad + ky][ox S - pad + kx][c] * w[f][c][ky][kx]``, where inputs outside the layer are zero. Every sum is kept in 32 bits, and wraps modulo 2^32. In DW mode c is the filter's own channel. In FC mode the sum of neuron n runs over the entries of every nonzero input that name n.

Requantization
~~~~~~~~~~~~~~

For a sum a, bias b, multiplier M and shift s:

#. ``x = (a + b) mod 2^32``, taken as signed 32-bit.
#. ``p = x * M``, exact, signed 64-bit.
#. ``y = floor((p + 2^(s - 1)) / 2^s)`` for s of 1 or more, and ``y = p`` for s = 0. This rounds to nearest with ties upward.
#. Clamp: with no activation to -128 to 127, under ReLU to 0 to 127, under ReLU6 to 0 to ``relu6_code``.

The output is an event when the clamped value is nonzero. Under ReLU and ReLU6 a sum with ``x <= 0`` gives zero, and the block skips the multiply for it.

Pooling
~~~~~~~

Max pooling takes the largest ``x`` of the window's conv outputs that lie inside the layer, then requantizes it once. Because M is positive, this equals pooling after requantization.

Average pooling requantizes and clamps each conv output of the window that lies inside the layer, adds the n values into t, and outputs ``floor((t * R[n] + 2^15) / 2^16)``, with R from the table.

.. list-table::
   :header-rows: 1

   * - n
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - R[n]
     - 65536
     - 32768
     - 21845
     - 16384
     - 13107
     - 10923
     - 9362
     - 8192
     - 7282

Residual add
~~~~~~~~~~~~

For input codes u (stream A) and v (stream B), a missing event counting as zero, ``y = floor((u * Ma + v * Mb + 2^(s - 1)) / 2^s)`` with the merge descriptor's multipliers and shift (s of at least 1), clamped by the activation as above.

Global average pooling
~~~~~~~~~~~~~~~~~~~~~~

For each channel, t is the 32-bit sum of the channel's values over every position of the input, and ``y = floor((t * Mg + 2^(s - 1)) / 2^s)``, clamped by the activation.

Output
------

Fire emits each nonzero output once.

- Row-major order. Within a storage tile, events go by column, then by channel, ascending. The store packs them into row-major packets.
- Channel-major order. Within a storage tile, events go by channel, then by column. It is refused for PW layers with E above 1.

Every tile is fired, including a tile with no input events, because its biases alone can give nonzero outputs. A storage tile with no outputs still gets its pointer entry. A layer whose whole output is zero writes a table of empty entries, and a consumer of that list runs with no events and fires its biases.

Merge command
-------------

A MERGE descriptor is 64 bytes, 16 little-endian words, 16-byte aligned.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 1:0
     - ``op``: 0 residual add, 1 global average pooling to events, 2 global average pooling to a dense vector
   * - 0
     - 3:2
     - ``act``, as in the layer descriptor
   * - 0
     - 4
     - ``chan_major``, storage order of inputs and output
   * - 0
     - 31:24
     - ``relu6_code``
   * - 1
     - 15:0, 31:16
     - ``width``, ``height`` of the inputs
   * - 2
     - 15:0
     - ``channels``
   * - 3
     - 11:0, 13:12, 31:24
     - ``strip_w``, ``band``, ``slices`` of the inputs
   * - 4, 5
     - 39:0
     - ``a_ptab``, table of input A
   * - 6, 7
     - 39:0
     - ``b_ptab``, table of input B (residual add)
   * - 8, 9
     - 39:0
     - ``out_ptab``, or the dense vector address
   * - 10, 11
     - 39:0
     - ``out_region``
   * - 12
     - 31:0
     - ``out_region_bytes``
   * - 13
     - 31:0
     - ``Ma`` (or ``Mg``), signed 32-bit
   * - 14
     - 31:0
     - ``Mb``, signed 32-bit
   * - 15
     - 5:0
     - shift s

A residual add reads both lists storage tile by storage tile and segment by segment in step, and writes a list with the same strips, bands, slices and order. Global average pooling writes one storage tile (one row, one strip, one slice, all in the body) whose events have column 0, or ``channels`` bytes of dense output, zeros included.

The block loads the next storage tile of both inputs while a tile is merged. It holds two sets of input buffers for this, and a list of one storage tile must hold at most 8,192 events in a residual add and 16,384 in global average pooling. A larger one stops the merge with ``ERR_IBUF_OVERFLOW``.

A merge writes its storage tiles to its output region in table order (strip, slice, row). Both inputs are described by one set of storage fields, so two lists stored differently cannot be merged. The merge descriptor check refuses with ``ERR_DESC_MERGE``:

- an op above 2, an activation value not listed, ``relu6_code`` of zero or above 127 under ReLU6, or a shift of zero,
- a width, height or channel count of zero, or more than 4,096 channels,
- ``strip_w`` above 128, or a list of more than one strip with ``strip_w`` below twice ``band``,
- a nonzero reserved field, or a DRAM address that is not 16-byte aligned.

Errors
------

An error stops the command that met it. The DMA stops issuing, still takes every outstanding read beat and write response and sends the write data of every write address already issued. A beat whose data the producing unit no longer supplies is sent with ``WSTRB`` all low, so it writes nothing. Then the block sets ``STATUS.HALTED``, ``ERR_CAUSE`` and ``ERR_ADDR`` and ``IRQ_STATUS.ERROR``. The failing command does not complete and the tail stays on it. What it had written to DRAM is undefined, and no later command runs.

Software recovers by writing ``CTRL.CLEAR``. The failing command is then counted as completed (the tail moves past it), ``HALTED`` and ``ERR_*`` are cleared, and the ring resumes with the next command. ``LAST_TAG`` and the counters keep their values. The scratchpad and accumulators hold nothing that affects the next command.

For an AXI error the channel is the AXI ID of the failing burst and the address is that burst's start address. When more than one response of a command carries SLVERR or DECERR, and all of them are read beats or all are write responses, the first of them taken at the ports is reported. Between a failing read beat and a failing write response the choice is free. CLEAR while the block is not halted has no effect. An error found without an AXI transfer (a descriptor check, a bad opcode, a parameter or an overflow found on chip) reports channel 0xF and address zero.

.. list-table:: Error causes
   :header-rows: 1

   * - code
     - name
     - when
   * - 0x01
     - ``ERR_AXI_SLVERR``
     - a read beat or write response with SLVERR; channel and burst address are reported
   * - 0x02
     - ``ERR_AXI_DECERR``
     - the same with DECERR
   * - 0x03
     - ``ERR_BAD_OPCODE``
     - an opcode not in the table
   * - 0x10
     - ``ERR_DESC_MODE``
     - a mode, kernel size, stride, padding, pooling or activation value not listed, stride 2, pooling, carry tiling or dense input with FC, dense input with DW, streamed weights with DW or FC, a nonzero reserved field, or ``relu6_code`` of zero or above 127 under ReLU6
   * - 0x11
     - ``ERR_DESC_SHAPE``
     - ``out_h`` or ``out_w`` not equal to ``floor((in + 2 pad - K) / S) + 1``, a size of zero, ``in_c`` or ``out_c`` above 4096, in CONV or DW mode ``out_c`` above 288N (8 slices, the most that the block sequences, which only the reduced array can exceed), in DW mode ``out_c`` other than ``in_c``, or in FC mode ``out_c`` above ``28 * 36N`` (INT8) or ``16 * 36N`` (INT4)
   * - 0x12
     - ``ERR_DESC_ACC``
     - a tile over the accumulator capacity of section Accumulator capacity
   * - 0x13
     - ``ERR_DESC_TILE``
     - an input tile over 32 rows or 128 columns
   * - 0x14
     - ``ERR_DESC_CARRY``
     - carry tiling that breaks a rule of section Input tile, or carry tiling with streamed weights
   * - 0x15
     - ``ERR_DESC_STRIP``
     - ``tile_w * S`` not equal to ``in_join * in_strip_w``, ``in_band`` below the left halo in a layer of more than one strip, or below the right halo where the list has a storage strip right of a consumer strip (section Loading an input tile), an input list narrower than two bands (``in_strip_w < 2 in_band``) that has more than one strip or is read by a layer of more than one strip, or an output list of more than one strip narrower than two bands (``tile_w`` divided by the pooling stride below ``2 out_band``)
   * - 0x16
     - ``ERR_DESC_WEIGHTS``
     - weights or parameters past word 255 of the sub-bank, overlapping each other, in DW mode fewer weight or parameter words than the layer reads (section Weights and parameters), or weight blocks that break a rule of section Streamed weights
   * - 0x17
     - ``ERR_DESC_BUFFER``
     - input buffers or output ring outside banks 0 to 27, overlapping each other, a DW ring that overlaps banks 0 to N - 1 (DW does not read the input buffer fields), a ring of more than 8 banks, or a ring of fewer than ``ceil(W C / 8) + 3`` words, where W is the output strip width and C the channels of the layer's largest slice (``out_c`` when that is fewer than a slice holds). With channel-major output the ring must also hold ``C * (ceil(wL / 8) + ceil(wB / 8) + ceil(wR / 8))`` words, where wL, wB and wR are the column counts of the output strip's left band, body and right band
   * - 0x18
     - ``ERR_DESC_ORDER``
     - channel-major with E above 1, pooling with an odd tile, or 3x3 pooling in PW mode with E above 1
   * - 0x19
     - ``ERR_DESC_GROUPS``
     - PW with E, G or ``pe_filters`` of zero, E above 4, ``E * G`` above N (16, or 2 in the reduced array) or ``pe_filters`` above 36, more than 255 output-channel slices, or ``in_slices`` of zero
   * - 0x1A
     - ``ERR_DESC_MERGE``
     - a MERGE descriptor that breaks a rule of section Merge command
   * - 0x1B
     - ``ERR_PARAM``
     - a requantization multiplier that is not positive
   * - 0x20
     - ``ERR_IBUF_OVERFLOW``
     - an input tile with more events than its buffer
   * - 0x21
     - ``ERR_OUT_OVERFLOW``
     - the output region is full

The descriptor checks run on the fetched descriptor before the layer reads anything else. The first failing check in the table order is reported.

Abort
~~~~~

Writing ``CTRL.ABORT`` stops the block without a reset. It sets ``STATUS.ABORTING``, fetches no further command and lets the DMA finish its outstanding AXI transfers as on an error. Then every unit is flushed, ``RING_TAIL`` is set to ``RING_HEAD``, ``CTRL.ENABLE`` is cleared, ``ABORTING`` and ``BUSY`` clear and ``IRQ_STATUS.ABORTED`` is set. Commands that had not completed are dropped, and what they wrote is undefined. An abort while halted also clears ``HALTED`` and keeps ``ERR_CAUSE`` and ``ERR_ADDR``.

Shared resources
----------------

- Scratchpad banks. Each event bank and weight sub-bank takes one access per cycle, granted round-robin among the units that request it. A conflict costs cycles only. The block places a tile's input buffer, the output ring and the next layer's weights so that no unit reads a word before it is written or after it is reused.
- Accumulator halves. A half takes updates only after it has been fired and cleared, and fire reads it only after every update of its work unit has been written. Between two work units of one layer under carry tiling, a half is released row by row. Fire reads a tile's rows in ascending order (pooled rows under 2x2 pooling) and clears each sum as it reads it. Once every sum of the first r conv rows of the tile has been read and cleared, an update of the layer's next work unit in that half may enter it if every row it reaches there lies below r. When the fire ends, the whole half is cleared and free, rows that fire did not read (a conv row outside every pooling window) included. An update of a work unit of another layer waits for the whole fire. An event waits, whole, while a half or a row of a half that it reaches is still in use. It waits before it enters any queue, so a waiting event never holds back the half it waits for. Products that fall outside the layer's conv outputs are dropped and never written.
- Weight sub-banks. A layer's weights and parameters load into its sub-bank while the previous layer may still run on the other. A layer that names the sub-bank of the previous layer waits for that layer's last fire.
- DRAM. Within one command the block writes each byte of its output region and table once and never reads them back. Between commands the ordering rules of section Command ring apply.
- Registers. See the register access rules above.

Counters
--------

``CNT_CYCLES`` counts the cycles from the one in which the LAYER command starts to the layer's last counted cycle. A command starts in the cycle in which its fetch is issued, or, when it was fetched ahead (section Prefetch), in the cycle after the command before it completed. The last counted cycle follows the layer's last B response and the end of its last fire, both included. The layer completes two cycles after its last counted cycle, and ``RING_TAIL``, ``LAST_TAG`` and the counters take their new values at the end of the cycle in which it completes. A layer completes at most 8 cycles after the later of its last B response and the end of its last fire. When the last work unit has no storage tile (its conv rows or columns lie outside every 2x2 pooling window), it writes nothing, and completion also waits for the store to retire it, for which no bound is given.

``CNT_EVENTS`` counts event issues to the array, once per event and per filter group and pass in CONV mode. A filter group that holds no filter below ``out_c`` is not issued and not counted. ``CNT_MACS`` counts effectual products: for each issue, the products whose output lies in the work unit's tile (or, under carry, in the next tile) times the filters of the issue that exist (below ``out_c``). An event read again as halo by a second tile counts again there. An issue that reaches no output of its work unit under its pass (nor, under carry, of the next tile) is dropped before the array and not counted. Kernel positions at or beyond K give no products, in ``CNT_MACS`` and in the test whether an issue reaches an output of its work unit. The dispatcher issues up to 4 events per cycle in PW mode, and each counts once. In DW mode every PE issues up to one event per cycle, and an event counts once, in the work unit of its channel's slice. The events of a DW input tile, as used for its cycle target, are the events loaded into its per-PE banks, halo included. In FC mode an event with an index below ``fc_inputs`` counts once, and its products are the valid entries of its lists over all PEs. Multiplier utilization is ``CNT_MACS / (576 * CNT_CYCLES)``.

A MERGE command is counted the same way from its start, and its last counted cycle is the one before it completes. ``CNT_EVENTS`` then counts the input events that the merge unit reads from both lists, and ``CNT_MACS`` its rescaling products, one per input event in a residual add and one per channel in global average pooling. ``CNT_STALL_INPUT`` counts the cycles in which the merge unit waited for an input load and ``CNT_STALL_OUTPUT`` those in which it waited for output ring space. ``CNT_STALL_HAZARD``, ``CNT_STALL_WEIGHT`` and ``CNT_STALL_BLOCK`` stay zero.

DRAM activation reads
~~~~~~~~~~~~~~~~~~~~~

The activation reads of a layer are the bytes of its AXI read bursts with the IDs of input pointer entries (2) and input event packets (3), 16 bytes per beat. Its input event bytes plus halo are, for every input tile of the layer, the bytes of the storage segments that section Loading an input tile lists for the tile (4 bytes per word of the segment lengths in the pointer entries), summed over the tiles, so a segment that two tiles load counts twice. The activation read ratio is the first over the second. It is defined for every layer that reads an event list.

The target is a ratio of at most 1.1, so that every nonzero activation is read once apart from the halo. It is required and measured on these layers, each with 64 input channels:

- the 56x56 3x3 layer to 64 channels, in carry tiles of 3 rows over one strip, half of its inputs nonzero,
- the 56x56 1x1 layer to 160 channels, in two strips of 28 columns, half of its inputs nonzero,
- a 48x24 3x3 layer to 64 channels, in three strips of 16 columns with bands of one column and halo tiles of 6 rows, half of its inputs nonzero,
- 48x24 depthwise layers of three strips with bands of one column, at stride 1 in carry tiles of 3 rows and at stride 2 in halo tiles of 2 rows, 60 % of their inputs nonzero.

Small or sparse lists lie outside the target. Their reads are dominated by the 16 bytes of each pointer entry, which every tile that loads from the storage tile reads again, and by the rounding of each segment to whole beats. Neither counts in the input event bytes.
