Design review
=============

The plan was read by reviewers who had no part in it, with only the requirements and the plan in hand. They worked concrete cases through it and reported the faults they could show. A second reading later added the cases of the second table, and building the block found the two of the third. Each row gives the failing case, its severity, the fix and the test or run that covers it. Make targets are named in the last column, and a row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Forwarding from later stages only. Updates of one sum at distance 2 with a bubble between them (depthwise channels of one PE, or a 3x3 row boundary) read the array in the cycle the first is written and lose it.
     - high
     - The add stage takes the newest value from every update in flight, the word written in the previous cycle included.
     - ``unit-acc`` (distances 1 to 5, with and without bubbles, within and across halves) and the accumulator checker. ``top-forwarding_dense``.
   * - Four-byte events in DRAM. The 1x1 64-to-160 layer would write 320 bytes per position every 10.7 cycles on a 16-byte bus, capping utilization near 44 %, and depthwise would starve.
     - high
     - Event packets of a position and 32-channel block with a mask, about 1.5 bytes per event at half density. The loader expands them and the store packs them.
     - ``unit-dma`` and ``unit-store`` at 0 %, 3 %, 50 % and 100 % density. The 3x3 utilization test ``top-target_56x56`` counts the whole layer, DMA included. The 1x1 and depthwise tests are not built yet.
   * - A 112-wide layer in two strips. The consumer of strip 1 read its neighbours' bands but not its own, so its edge columns were never loaded.
     - high
     - A consumer loads its own storage tiles whole and the facing band of each neighbour.
     - ``unit-dma`` (halo case), ``top-multistrip_bands``.
   * - A fully connected layer where one PE still holds queued events when the dispatcher has sent the last one. A count that starts at issue reads zero and fire starts early.
     - high
     - The per-half count starts when an event enters any queue, an end-of-tile token passes through every queue, and fire waits for every token and a zero count.
     - ``unit-dispatch`` (retires delayed past later tokens) and the dispatcher checker. The FC and 1x1 tests with unequal queues are not built yet.
   * - A 3x3 layer followed by a 1x1 layer. The second layer's parameters and weights, loaded early, overwrite those the first layer's last tiles still use.
     - high
     - Two weight sub-banks per PE with their own ports, alternated per layer. Parameters live in the sub-bank and are copied into fire's parameter RAM at each fire start.
     - ``top-zero_chain`` runs two layers back to back. Layers of different modes, and prefetch of the next layer, are not built yet.
   * - Reset in mid-traffic with reads outstanding and a write burst half sent. The memory side then returns stale beats and takes new W beats as the old burst's.
     - high
     - The block's reset also resets the AXI interconnect and memory side, and the specification says so. Software that must stop the block alone uses abort.
     - ``top-reset_mid_traffic`` (reads and then writes outstanding, access in the first cycle after reset), ``top-abort_mid_layer``.
   * - Carry tiling with tile heights that break it (2x2 pooling with 3 rows, 5x5 with 3 rows, 3x3 with 4 rows).
     - medium
     - Carry needs one slice, a tile height that is a multiple of 3 and of the pooling stride and at least K-1, and no 3x3 pooling. The descriptor check refuses the rest.
     - ``unit-cmdproc`` (each illegal carry geometry), ``top-desc_error_carry``.
   * - Merge of two channel-major streams with different band widths emits one coordinate twice.
     - medium
     - Merge needs equal storage order, strips, bands and slices and merges segment by segment in step.
     - Merge is not built yet.
   * - Wide layers (960-channel depthwise, 1x1 to 1,280 channels, global pooling over 1,280 channels) overflow the 36-entry parameter RAM and a 1,024-entry pooling RAM.
     - medium
     - Output-channel slices of at most 36 channels per PE, global pooling sums in the event banks, and a descriptor check for every limit.
     - ``top-conv3x3_two_slices`` (640 channels). Depthwise, 1x1 and global pooling are not built yet.
   * - The pointer read for strip 0, row 0 reached 16 bytes before the table.
     - medium
     - Pad entries before the first strip and after the last.
     - ``unit-dma`` (table after a DECERR region), ``top-multistrip_bands`` (DECERR on both sides of the table).
   * - 1x1 start-up cost was not counted (weights written three times, no prefetch).
     - medium
     - Multicast weight writes, weight sub-bank prefetch, descriptor and first-tile prefetch.
     - ``unit-dma`` (multicast). The first input tile now loads beside the weights. Next-layer prefetch and the 1x1 utilization test are not built yet.
   * - On-chip SRAM came to 642 KiB with a separate pooling RAM.
     - low
     - Global pooling uses the event banks.
     - Synthesis memory report, not run yet.
   * - Per-row pointer reads each hold an AXI read slot for a full latency.
     - low
     - Pointer entries ordered by strip, slice and row, read a strip at a time.
     - ``unit-dma`` (pointer reads over several blocks).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A 256-to-256 3x3 layer needs 1,024 weight words per PE against 512, and nothing reloads weights within a layer.
     - high
     - Weight blocks of a range of input channels stream through the two sub-banks for every work unit, and only events whose weights are resident are issued.
     - Specified. Streaming is not built yet, and until it is the descriptor check refuses a layer with blocks (``unit-cmdproc``, streamed weights case).
   * - A queued event of tile t+2 can keep tile t from firing: it is counted for the half that must fire first, and waits for that fire.
     - high
     - An event that reaches a half still in use waits before any queue and is not counted.
     - ``unit-dispatch`` (``carry_wait``: a spill event held until the half is released) and the dispatcher checker. The depthwise case itself needs depthwise mode, not built yet.
   * - 2x2 pooling after a 1x1 layer with E above 1 deals the four positions of a window to different PEs.
     - high
     - Whole pooling windows are dealt to the groups, and 3x3 pooling in 1x1 mode requires E = 1.
     - ``unit-cmdproc`` (1x1 with 3x3 pooling and two groups refused). The 1x1 mode is not built yet.
   * - Column strips can only narrow through stride-2 layers until a 5x5 layer's bands overlap.
     - medium
     - A consumer strip joins several storage strips of the list it reads (``in_join``).
     - ``unit-dma``, ``top-join2``.
   * - Fully connected layers had one requantization scale for all neurons.
     - medium
     - Each neuron has its own parameter slot, in the same format as convolution.
     - Specified and in the reference model. FC is not built yet.
   * - Depthwise layers of 16 or 32 channels used only a quarter or half of the PEs.
     - medium
     - Channel c goes to PE ``c mod 16`` and lane ``(c div 16) mod 4``.
     - Specified and in the reference model. Depthwise is not built yet.

Found while building
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Input strips of 2 columns with bands of 2. The right band of such a strip is empty, so the consumer of the next strip never loads its left halo column.
     - high
     - A list of more than one strip must have strips at least two bands wide, and the descriptor check refuses narrower ones.
     - ``unit-cmdproc`` (narrow input and output strips), ``top-desc_error_strip``.
   * - An output row of one slice larger than the output ring. Fire hands a storage tile to the store only when its row is complete, and the store frees ring words only after a record, so the block hangs.
     - high
     - The ring must hold one output row of a slice plus a word per segment, and at most 8 banks. The descriptor check refuses a smaller ring.
     - ``unit-cmdproc`` (ring shorter than an output row, ring of 16 banks).
   * - A fire parameter error while the store holds the work unit's ESTORE. The store waits for records that never come, the DMA never reaches idle and the flush never happens.
     - high
     - The command processor asserts stop on the DMA while an error drains, and a stopped store gives up a job that has taken no record.
     - ``unit-cmdproc`` (fire error), ``top-param_error``.
