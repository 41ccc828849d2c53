Design review
=============

The plan was read by reviewers who had no part in it, with only the requirements and the plan in hand. They worked concrete cases through it and reported the faults they could show. A second reading later added the cases in the second table. Each row gives the failing case, its severity, the fix and the test or run that covers it. A row whose test does not exist yet says so.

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
     - Accumulator unit test (distances 1 to 4, with and without bubbles, within and across halves) and the accumulator checker.
   * - Four-byte events in DRAM. The 1x1 64-to-160 layer would write 320 bytes per position every 10.7 cycles on a 16-byte bus, capping utilization near 44 %, and depthwise would starve.
     - high
     - Event packets of a position and 32-channel block with a mask, about 1.5 bytes per event at half density. The loader expands them and the store packs them.
     - DMA load and store unit tests at 0 %, 3 %, 50 % and 100 % density. The utilization tests are not built yet.
   * - A 112-wide layer in two strips. The consumer of strip 1 read its neighbours' bands but not its own, so its edge columns were never loaded.
     - high
     - A consumer loads its own storage tiles whole and the facing band of each neighbour.
     - DMA unit test of multi-strip loads with halo bands. The top-level multi-strip test is not built yet.
   * - A fully connected layer where one PE still holds queued events when the dispatcher has sent the last one. A count that starts at issue reads zero and fire starts early.
     - high
     - The per-half count starts when an event enters any queue, an end-of-tile token passes through every queue, and fire waits for every token and a zero count.
     - Dispatcher unit test with delayed retires and the dispatcher checker. The FC and 1x1 tests with unequal queues are not built yet.
   * - A 3x3 layer followed by a 1x1 layer. The second layer's parameters and weights, loaded early, overwrite those the first layer's last tiles still use.
     - high
     - Two weight sub-banks per PE with their own ports, alternated per layer. Parameters live in the sub-bank and are copied into fire's parameter RAM at each fire start.
     - Back-to-back layers of different modes are not built yet.
   * - Reset in mid-traffic with reads outstanding and a write burst half sent. The memory side then returns stale beats and takes new W beats as the old burst's.
     - high
     - The block's reset also resets the AXI interconnect and memory side, and the specification says so. Software that must stop the block alone uses abort.
     - Top-level reset test, not built yet.
   * - Carry tiling with tile heights that break it (2x2 pooling with 3 rows, 5x5 with 3 rows, 3x3 with 4 rows).
     - medium
     - Carry needs one slice, a tile height that is a multiple of 3 and of the pooling stride and at least K-1, and no 3x3 pooling. The descriptor check refuses the rest.
     - Command processor unit test of each descriptor error.
   * - Merge of two channel-major streams with different band widths emits one coordinate twice.
     - medium
     - Merge needs equal storage order, strips, bands and slices and merges segment by segment in step.
     - Merge is not built yet.
   * - Wide layers (960-channel depthwise, 1x1 to 1,280 channels, global pooling over 1,280 channels) overflow the 36-entry parameter RAM and a 1,024-entry pooling RAM.
     - medium
     - Output-channel slices of at most 36 channels per PE, global pooling sums in the event banks, and a descriptor check for every limit.
     - Two-slice tests are not built yet.
   * - The pointer read for strip 0, row 0 reached 16 bytes before the table.
     - medium
     - Pad entries before the first strip and after the last.
     - DMA unit test with the table at the start of a region whose preceding address returns DECERR.
   * - 1x1 start-up cost was not counted (weights written three times, no prefetch).
     - medium
     - Multicast weight writes, weight sub-bank prefetch, descriptor and first-tile prefetch.
     - DMA unit test of multicast writes. Prefetch and the 1x1 utilization test are not built yet.
   * - On-chip SRAM came to 642 KiB with a separate pooling RAM.
     - low
     - Global pooling uses the event banks.
     - Synthesis memory report, not run yet.
   * - Per-row pointer reads each hold an AXI read slot for a full latency.
     - low
     - Pointer entries ordered by strip, slice and row, read a strip at a time.
     - DMA unit test of pointer reads.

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
     - Specified. Streaming is not built yet, and until it is the descriptor check refuses a layer with blocks.
   * - A queued event of tile t+2 can keep tile t from firing: it is counted for the half that must fire first, and waits for that fire.
     - high
     - An event that reaches a half still in use waits before any queue and is not counted.
     - Dispatcher unit test of a spill event that waits for a release, and the dispatcher checker.
   * - 2x2 pooling after a 1x1 layer with E above 1 deals the four positions of a window to different PEs.
     - high
     - Whole pooling windows are dealt to the groups, and 3x3 pooling in 1x1 mode requires E = 1.
     - Specified. The 1x1 mode is not built yet.
   * - Column strips can only narrow through stride-2 layers until a 5x5 layer's bands overlap.
     - medium
     - A consumer strip joins several storage strips of the list it reads (``in_join``).
     - DMA unit test of joined strips. Top-level test not built yet.
   * - Fully connected layers had one requantization scale for all neurons.
     - medium
     - Each neuron has its own parameter slot, in the same format as convolution.
     - Specified. FC is not built yet.
   * - Depthwise layers of 16 or 32 channels used only a quarter or half of the PEs.
     - medium
     - Channel c goes to PE ``c mod 16`` and lane ``(c div 16) mod 4``.
     - Specified. Depthwise is not built yet.
