Design review
=============

The plan was read by reviewers who had no part in it, with only the requirements and the plan in hand. They worked concrete cases through it and reported the faults they could show. A second reading later added the cases of the second table, and building the block found those of the third. Each row gives the failing case, its severity, the fix and the tests or runs that check the fix. The last column names their make targets, with a unit test's scenario in parentheses. A row that no run can see is marked review only, with the reason, and a row that no test checks yet says so.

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
     - ``unit-acc`` (``distance``: distances 1 to 5, with and without bubbles, within and across halves) with the accumulator checker, ``top-forwarding_dense`` (one dense channel, so consecutive events update overlapping windows), and ``formal-acc_slice`` and ``formal-acc_slice_full``, which prove against a shadow copy of one word that no update is lost and that fire reads the last one.
   * - Four-byte events in DRAM. The 1x1 64-to-160 layer would write 320 bytes per position every 10.7 cycles on a 16-byte bus, capping utilization near 44 %, and depthwise would starve.
     - high
     - Event packets of a position and 32-channel block with a mask, about 1.5 bytes per event at half density. The loader expands them and the store packs them.
     - ``unit-dma`` (``density_row`` and ``density_chan`` at 0 %, 3 %, 50 % and 100 % density, ``dw_rate`` for the depthwise scatter) and ``unit-store`` (``density_0`` to ``density_100``). The utilization and cycle targets count the whole layer, DMA included: ``top-target_56x56``, ``top-target_pw_64x160``, ``top-target_dw`` and ``top-target_dw_s2`` meet theirs, and ``top-target_dw_c256`` misses (see the README's known issues).
   * - A 112-wide layer in two strips. The consumer of strip 1 read its neighbours' bands but not its own, so its edge columns were never loaded.
     - high
     - A consumer loads its own storage tiles whole and the facing band of each neighbour.
     - ``unit-dma`` (``halo``: three strips of 10 columns with bands of 2, each consumer loading its own storage tiles whole and the facing bands) and ``top-multistrip_bands`` (four strips of 10 columns with bands of 1).
   * - A fully connected layer where one PE still holds queued events when the dispatcher has sent the last one. A count that starts at issue reads zero and fire starts early.
     - high
     - The per-half count starts when an event enters any queue, an end-of-tile token passes through every queue, and fire waits for every token and a zero count.
     - ``unit-dispatch`` (``fc_slow_pe``: one PE still holds 20 queued operations when the token is sent, and in every scenario the array model lets writes lag behind later tokens), ``unit-acc-stream`` (FC entry lists that differ by far between PEs), ``top-fc_unequal`` (PE 7 drains long after the last event is dispatched), the dispatcher and hazard checkers, and ``formal-hazard``, which proves that a half is fired only after every operation taken has retired and every token is back.
   * - A 3x3 layer followed by a 1x1 layer. The second layer's parameters and weights, loaded early, overwrite those the first layer's last tiles still use.
     - high
     - Two weight sub-banks per PE with their own ports, alternated per layer. Parameters live in the sub-bank and are copied into fire's parameter RAM at each fire start.
     - ``top-pf_chain_modes`` (3x3, 1x1 and 3x3 layers on alternating sub-banks, each later layer's weights read before the last write response of the layer ahead), ``top-pf_chain_same_sub`` (one sub-bank, so the weights are read only after it), ``unit-cmdproc`` (``prefetch``) and the command processor checker (``a_ahead_sub``: a read-ahead weight load never targets the running layer's sub-bank). ``top-conv_then_pw`` and ``top-dw_between_pw_conv`` also run layers of different modes back to back.
   * - Reset in mid-traffic with reads outstanding and a write burst half sent. The memory side then returns stale beats and takes new W beats as the old burst's.
     - high
     - The block's reset also resets the AXI interconnect and memory side, and the specification says so. Software that must stop the block alone uses abort.
     - ``top-reset_mid_traffic`` (a reset with reads outstanding and one with writes outstanding, each followed by a register access in the first cycle after reset) and ``top-abort_mid_layer`` (the abort that software uses to stop the block alone, then a clean layer).
   * - Carry tiling with tile heights that break it (2x2 pooling with 3 rows, 5x5 with 3 rows, 3x3 with 4 rows).
     - medium
     - Carry needs one slice, a tile height that is a multiple of 3 and of the pooling stride and at least K-1, and no 3x3 pooling. The descriptor check refuses the rest.
     - ``unit-cmdproc`` (``desc_errors``: ``tile_h`` not a multiple of 3, below K-1, odd under 2x2 pooling, carry with 3x3 pooling and with two slices) and ``top-desc_error_carry`` (``tile_h`` of 4).
   * - Merge of two channel-major streams with different band widths emits one coordinate twice.
     - medium
     - Merge needs equal storage order, strips, bands and slices and merges segment by segment in step. One set of storage fields in the merge descriptor describes both inputs, so differently stored inputs cannot be named, and the check refuses fields no list can have.
     - ``top-desc_error_merge`` (bands of 3 on strips of 4 columns, refused before any data is read), ``unit-merge`` (``add_chan`` for channel-major inputs, ``add_narrow`` for strips narrower than two bands) and ``top-merge_random_1`` to ``6``, which draw both orders.
   * - Wide layers (960-channel depthwise, 1x1 to 1,280 channels, global pooling over 1,280 channels) overflow the 36-entry parameter RAM and a 1,024-entry pooling RAM.
     - medium
     - Output-channel slices of at most 36 channels per PE, global pooling sums in the event banks, and a descriptor check for every limit.
     - ``top-conv3x3_two_slices`` (640 channels), ``top-pw_wide_1280``, ``top-dw_c960_s1``, ``top-dw_c960_s2``, ``top-merge_gap_events`` and ``top-merge_gap_dense`` (1,280 channels).
   * - The pointer read for strip 0, row 0 reached 16 bytes before the table.
     - medium
     - Pad entries before the first strip and after the last.
     - ``unit-dma`` (``dr10``: a table at the start of a region whose 4 KB before it answer DECERR) and ``top-multistrip_bands`` (DECERR on the 16 bytes on either side of the table).
   * - 1x1 start-up cost was not counted (weights written three times, no prefetch).
     - medium
     - Multicast weight writes, weight sub-bank prefetch, descriptor and first-tile prefetch.
     - ``unit-dma`` (``multicast``). The next layer's slot, descriptor, weights and parameters are read ahead in ``top-pf_chain_modes`` and ``top-pf_target_56x56_chain``. A layer's first input tile is not read ahead across commands, because a layer's input may be the previous command's output. ``top-target_pw_64x160`` measures the 1x1 target as a single layer and ``top-pf_target_pw_64x160_chain`` after another layer (figures in the README).
   * - On-chip SRAM came to 642 KiB with a separate pooling RAM.
     - low
     - Global pooling uses the event banks.
     - ``top-merge_gap_events`` and ``top-merge_gap_dense`` keep the pooling sums of 1,280 channels in the event banks. ``make synth`` reports the on-chip SRAM (figure in the README).
   * - Per-row pointer reads each hold an AXI read slot for a full latency.
     - low
     - Pointer entries ordered by strip, slice and row, read a strip at a time.
     - ``unit-dma`` (``slices``: the entries of 3 strips and 12 slices, more blocks than half the entry buffer holds, and ``pw_tile``: the load of a 3-row tile at a read latency of 250 cycles must end within 900 cycles).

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
     - ``top-st_conv_256`` (blocks of 56 channels), ``top-st_pw_320_1280``, ``top-st_random_1`` to ``3``, ``top-st_one_block``, ``top-st_then_resident``, ``top-st_error_weights``, ``top-st_abort_mid_layer``, the ``top-desc_error_st_*`` refusals, ``unit-dispatch`` (``conv_blocks``, ``conv_blocks_int4``, ``pw_blocks``) and the block sequencing checker.
   * - A queued event of tile t+2 can keep tile t from firing: it is counted for the half that must fire first, and waits for that fire.
     - high
     - An event that reaches a half still in use waits before any queue and is not counted.
     - ``unit-dispatch`` (``carry_wait``), ``unit-dispatch-dw`` (``run_ahead``: PE 0 must wait in job 2 for its half while another PE still issues events of job 1), ``top-dw_run_ahead_carry`` and ``top-dw_run_ahead_halo`` (PE 5 reaches tile 2 while tile 0 is fired) and the dispatcher checker.
   * - 2x2 pooling after a 1x1 layer with E above 1 deals the four positions of a window to different PEs.
     - high
     - Whole pooling windows are dealt to the groups, and 3x3 pooling in 1x1 mode requires E = 1.
     - ``unit-dispatch`` (``pw_pool2``, ``pw_pool2_stride2``), ``top-pool_max2x2_pw_e3``, ``top-pool_avg2x2_pw_e3`` and ``top-desc_error_pool3x3_pw_e3``.
   * - Column strips can only narrow through stride-2 layers until a 5x5 layer's bands overlap.
     - medium
     - A consumer strip joins several storage strips of the list it reads (``in_join``).
     - ``unit-dma`` (``halo``, whose last load joins two storage strips) and ``top-join2``.
   * - Fully connected layers had one requantization scale for all neurons.
     - medium
     - Each neuron has its own parameter slot, in the same format as convolution.
     - ``top-fc_scales`` (odd neurons have ten times the multiplier of even ones, so a slot read for the wrong neuron shows) and ``unit-fire`` (``fc scales``).
   * - Depthwise layers of 16 or 32 channels used only a quarter or half of the PEs.
     - medium
     - Channel c goes to PE ``c mod 16`` and lane ``(c div 16) mod 4``.
     - ``top-dw_c16_s1`` and ``top-dw_c32_s1_carry``.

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
     - ``unit-cmdproc`` (``desc_errors``: input and output strips narrower than two bands) and ``top-desc_error_strip``.
   * - An input list of one storage strip narrower than two bands, read by a depthwise layer of two strips. The columns that the second strip needs lie in the list's left band, which is never loaded as halo, so its sums leave their events out.
     - high
     - A list narrower than two bands must have one strip and be read by a layer of one strip. The descriptor check refuses any other use.
     - ``top-dw_narrow_list_join`` and ``top-dw_narrow_list_carry``, each refused by the descriptor check.
   * - An output row of one slice larger than the output ring. Fire hands a storage tile to the store only when its row is complete, and the store frees ring words only after a record, so the block hangs.
     - high
     - The ring must hold one output row of a slice plus a word per segment, and at most 8 banks. The descriptor check refuses a smaller ring.
     - ``unit-cmdproc`` (``desc_errors``: ring shorter than an output row, ring of 16 banks).
   * - A fire parameter error while the store holds the work unit's ESTORE. The store waits for records that never come, the DMA never reaches idle and the flush never happens.
     - high
     - The command processor asserts stop on the DMA while an error drains, and a stopped store gives up a job that has taken no record.
     - ``unit-cmdproc`` (``fire_error``: the flush comes only once the DMA is idle) and ``top-param_error``.
   * - 3x3 pooling with a tile width that is a multiple of 3. The extra column of the extended conv region runs into the next accumulator row group, at the column pitch ``ceil(tile_w / 3)``.
     - high
     - The accumulator column pitch under 3x3 pooling is ``ceil((tile_w + 1) / 3)``, also in the capacity check.
     - ``unit-fire`` (``max 3x3`` and ``avg 3x3`` on tiles of 6 columns), ``top-st_pool_max3x3`` (tiles of 6 columns) and the CONV layers with 3x3 pooling and tiles of 6 columns in ``top-random_setting_1`` to ``8``. ``top-pool_max3x3_conv`` and ``top-pool_avg3x3_conv`` have tiles of 4 columns, for which both pitches are equal, so they cannot show this fault.
   * - 3x3 pooling in a strip after the first. The extended column needs one input column more on the left than the convolution's halo, so the window at the strip edge missed a conv output.
     - high
     - The left halo under 3x3 pooling is ``pad + S``, the left band is always loaded, and the input band must be at least that wide.
     - ``top-pool_max3x3_pw_strips`` (the extended column of strip j lies in the right band of strip j - 1), and ``top-pool_max3x3_conv`` and ``top-st_pool_max3x3`` (CONV layers of several strips under 3x3 pooling).
   * - A layer whose last work unit writes nothing completed before fire's last done, so the next command started with fire still busy.
     - high
     - A layer completes after both its last store and its last fire.
     - ``top-zero_chain`` (a first layer whose output is all zero), ``top-dw_counter_after_pool`` (the first layer's last conv strip is one column wide and gives no pooling window) and ``top-pool_avg2x2_signed`` (a last conv strip of one column under 2x2 pooling), with the command processor checker's ``a_layer_closed``, which fails a layer that completes while its fire job is open.
   * - A 2x2-pooled layer whose last conv strip has one column wrote a storage strip past the end of its pointer table.
     - high
     - Such a strip has no output, and the table is sized from the output strips after pooling.
     - ``top-pool_avg2x2_signed`` (17 conv columns in strips of 4) and ``top-pool_random_8`` (13 conv columns in strips of 6).
   * - After a PW layer, fire's PW gatherer stayed armed, and the next layer's bank count made its PEs look full.
     - medium
     - The gatherer disarms once the PW layer's descriptor is gone.
     - ``top-dw_between_pw_conv`` and the fire gatherer checker.
   * - An AXI error on the next layer's weights, read while the current layer runs, stopped the DMA and failed the running layer for a fault of the next one.
     - high
     - Read-ahead jobs are deferred: an error ends the job in its done, the other channels run on, and the error is reported when the next command starts.
     - ``top-pf_weight_error``, ``top-pf_slot_error``, ``top-pf_descriptor_read_error``, ``top-pf_desc_error``, ``unit-cmdproc`` (``prefetch_errors``) and the DMA checker.
   * - A later weight block's events entering a half whose previous block still has updates in flight. The half's count covers both blocks, so the first block's sub-bank cannot be known free and may be reloaded under a stager still reading it.
     - high
     - A later block's tile job is given only after the previous block has drained, and a sub-bank is reloaded only after its block's tile job is done and its half has drained.
     - ``unit-dispatch`` (``conv_blocks``, ``pw_blocks``), the dispatcher and block sequencing checkers (``a_give_after_drain``), and ``top-st_conv_256``.
   * - INT4 depthwise kernels of channels c and c + 1 share a word, but the two channels sit in different PEs.
     - medium
     - An INT4 depthwise word pairs filter groups g and g + 1 of a slice, so both channels of a word (c and c + 64) sit in the same PE.
     - ``unit-dispatch-dw`` (``int4_two_slices``), ``top-int4_dw_s1`` (five groups, so the high nibbles of the slice's last word are zero), ``top-int4_dw_s2``, ``top-int4_dw_random_1`` to ``4`` and ``top-lsb_int4_dw``.
   * - A read-ahead descriptor replaces the running one two cycles after the previous layer completes. A unit that reads descriptor or geometry fields after its last done would work on the next layer's fields.
     - high
     - Every unit that reads them after its job starts either keeps its own copy or is done before the layer completes, and each unit's checker asserts that the fields it reads are stable while it is busy.
     - ``top-ho_conv``, ``top-ho_pw``, ``top-ho_dw``, ``top-ho_fc``, ``top-ho_dw_int4``, ``top-ho_fc_int4`` (a layer of another mode, kernel, pooling and order read ahead in the other sub-bank) and the checkers in every unit test.
   * - A dense store stopped by an abort or another engine's AXI error while its write address waits for AWREADY withdrew AWVALID, against the AXI rule.
     - high
     - An offered address stays until AWREADY, its W beats are still sent after a halt, and the engine is not idle while an address is offered.
     - ``formal-dma_dense_wr_aw_held``, ``unit-dma`` (``dense_store_stop``) and the DMA checker.
   * - A halted dense store still waited for the merge's vector beats of every address it had issued, so an abort in the middle of a global average pooling to a dense vector could hold the store for good.
     - high
     - After a halt the dense store finishes every issued burst itself, with ``WSTRB`` low for the beats that have no data, and takes every response. The event store issues a packet burst only once all its beats are held, so its W never waits on the packer.
     - ``top-abort_gap_dense_backpressure``, ``formal-dma_dense_wr``, ``unit-dma`` (``dense_store_starved``), ``unit-store`` (``stop_starved``), the DMA checker (``a_dense_drain``) and the store checker (``a_w_not_starved``).
   * - A fault that changes one weight by one LSB went unseen, because the top cases scale requantization to each layer's spread.
     - medium
     - Cases of unit scale whose generator shows, with the model, that a one-LSB change of every weight changes an output.
     - ``top-lsb_conv`` and the other ``lsb_`` cases in every mode, and the hand-chosen mutant m107 (``make mutants-spad``), which flips the lowest bit of every weight word the stager reads and is caught by ``top-lsb_conv``.
   * - A depthwise layer of two slices (960 channels) kept each slice's events in one shared bank region, so the streams of each slice read every word of the tile and dropped the other slice's events, and the layer read its input once per slice.
     - medium
     - Each slice has its own region of every per-PE bank half, ``floor(128 / S)`` words for S slices, with its own write pointer and overflow limit, and a slice's streams read only its region. The depthwise tiling rule takes the smaller region, which leaves a stride-1 layer of more than 1,152 channels without a tiling (see the README's known issues).
     - ``unit-dma`` (``dw_regions``, ``dw_region_full``, ``dw_region_overflow``), ``unit-dispatch-dw`` (``three_slices``, ``eight_slices``), ``top-dw_c1200_s1``, ``top-dw_c1200_s2``, ``top-dw_region_overflow`` and the scatter checker.
   * - A word of dense input offered to its input buffer bank was withdrawn when a stop rose while the bank was busy, so the scratchpad saw a request vanish without a transfer.
     - medium
     - The ingest, the DMA's input buffer writer and the dense load's beat output keep an offered word until it is taken or the flush comes. Only what queues behind it is dropped. The checkers allow a fall only on flush or reset.
     - ``top-dense_overflow_bank_wait`` (an input-buffer overflow raised while words wait for their bank), ``unit-ingest`` (a stop while words wait on the banks: both words offered at the stop are written and nothing after them), ``unit-dma`` (``stop_held``, ``dense_stop_held``), and the ingest, scratchpad and DMA checkers.
   * - A stopped depthwise tile's staged words were written into the per-PE banks after the loader's failed completion when the stop fell before the flush.
     - low
     - A stop drops the scatter's beat, pick and staged events at once, and the scatter takes nothing until its next start.
     - ``unit-dma`` (``dw_stop_release``).
   * - A 1x1 layer whose groups leave PEs unused let those PEs' fire lanes load parameters from weight words that no load wrote.
     - low
     - A lane with no channel loads nothing and takes zero sums and biases.
     - ``top-x_pw_e3_g5`` and ``top-x_pw_reset_mid_traffic`` (four-state runs from X with the known-value assertions on).
   * - A residual add whose stores back up offered a third store while two were open, and the store engine took it in the cycle that the first one's done reached the command processor.
     - medium
     - The merge sequencer offers a store only while fewer than two are open, counting a done in the same cycle, as the layer sequencer does.
     - ``top-merge_add_narrow_strip`` (a last strip of one column, which fails ``a_two_stores`` without the fix) and the command processor checker (``a_two_stores``, ``a_store_offer``).

Review of the reduced array's mapping and the depthwise weight image
---------------------------------------------------------------------

Mapping CONV and DW slices, filter groups and depthwise channels by the PE count N, and the shorter depthwise weight image, were read by a reader who had no part in them, with the specification and the two change requests only.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - "N, the number of PEs (16)" read at N = 2 gives an image of 16 PEs for a CONV layer, and "E * G above N (16)" accepts E = 2, G = 4, which copies image PE 1 to a PE that does not exist.
     - medium
     - Both places name N as 16, or 2 in the reduced array.
     - ``top-pe2_conv`` and ``top-pe2_pw`` (E = 1, G = 2) run images that the model writes for 2 PEs, and ``top-pe2_desc_error_groups`` offers E x G of 3 and 4, each refused with ``ERR_DESC_GROUPS`` before a clean layer.
   * - INT4 depthwise: one sentence gave ``weight_words`` as ``slices * G9``, the INT4 paragraph as ``slices * ceil(G9 / 2)`` (9 against 5 at 576 channels).
     - medium
     - The ``slices * G9`` sentence is limited to INT8 images.
     - ``top-int4_dw_s1``, ``top-int4_dw_random_1`` to ``4`` and ``top-pe2_int4_dw_s1``.
   * - "Only the groups that exist" against "G9 words per slice" for a last slice of one group (640 channels: 10 or 18 words).
     - low
     - An INT8 image holds G9 words per slice, the empty groups of a last slice included.
     - ``top-dw_c1200_s1`` (a last slice of 48 channels, one group) and ``top-dw_c960_s1`` (a last slice of six groups).
   * - No check compares a depthwise layer's ``weight_words`` or ``param_words`` with the words its groups read (``weight_base`` 250 with one word: groups 1 to 8 read parameter words and words past 255).
     - medium
     - The descriptor check refuses a depthwise layer whose ``weight_words`` or ``param_words`` is below the words its slices and groups read, with ``ERR_DESC_WEIGHTS``.
     - ``top-desc_error_dw_words`` and ``top-pe2_desc_error_dw_words`` (a short weight image and a short parameter image, each one word below the rule, refused, then a clean layer), and ``unit-cmdproc`` (its depthwise descriptor scenarios, with the order against ``ERR_DESC_SHAPE`` and ``ERR_DESC_BUFFER``).
   * - FC neurons keep the 16-PE mapping, so at N = 2 neuron 8 maps to PE 2, which does not exist.
     - medium
     - Neuron n lives in PE ``(n div 4) mod N``, bank ``(n div 4N) mod 9`` and word ``n div 36N``, fire steps through 4N neurons at a time, and ``out_c`` is limited to ``28 * 36N`` (INT8) and ``16 * 36N`` (INT4) neurons.
     - ``top-pe2_fc``, ``top-pe2_fc_20``, ``top-pe2_fc_150``, ``top-pe2_fc_2016`` (every word of the accumulator), ``top-pe2_int4_fc``, ``top-pe2_desc_error_fc_shape`` (2,017 and 1,153 neurons refused), ``unit-fire-pe2`` and ``make gate-routed`` (``pe2_fc_150``).
   * - The depthwise tiling rule claimed stride-1 layers of more than two slices cannot be tiled, while a 3x3 input of 1,728 channels fits one tile.
     - low
     - The claim holds for strips that must be two bands wide, and the text says so.
     - Review only, because the fix corrects a claim of the text, which no run can show.
   * - The 8-slice limit of CONV and DW layers has no stated reason.
     - low
     - The text names it as the most slices the block sequences, reachable only in the reduced array.
     - Review only, because the fix gives the text a reason, which no run can show. ``unit-dispatch-dw`` (``eight_slices``) runs a layer of 8 slices, and no test offers a CONV or DW layer of more.

Review of the row-by-row release of accumulator halves
-------------------------------------------------------

Releasing an accumulator half row by row under carry tiling, so that a tile's carry updates enter the next tile's half while fire still reads it, was read by a reader who had no part in it, with the specification and the change request only.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A sum that fire never reads is never cleared: under 2x2 pooling with an odd ``out_h`` the last conv row lies in no window, so the next tile of that half adds onto its stale sum.
     - high
     - The text clears the whole half when a fire ends, unread rows included. A 2x2 pooled tile with an odd row or column count keeps the whole release, and under the row release every word that updates can reach is read and cleared by fire.
     - ``top-carry_pool_max2x2_odd_strips``, ``top-pe2_carry_pool_avg2x2_odd_strips`` (conv height 23, the unread row 22 dense), ``top-carry_pool_max2x2_h6`` (a last tile of one conv row and no pooled row), and ``top-model-carry`` (part of ``make model``), which shows with the model that leftover sums would change the odd case's output.
   * - The count of fired rows can stop short of the rows a waiting event reaches (a last tile shorter than ``tile_h``, a tile of one row), so a literal reading waits for ever.
     - high
     - The text frees the whole half when its fire ends. The release clears the streams' sent bits whatever the count.
     - ``top-carry_s1_h12_short`` and ``top-carry_s1_h15_short`` (last tiles of 4 and 3 rows), ``top-pe2_carry_h15_short`` and ``top-carry_s2_late_h6`` (a last tile of 1 row).
   * - "The next tile of that half" was undefined across layers. A later layer's first tile, with another ``tile_w`` or group layout, could enter rows of the previous layer's last tile that fire has not read.
     - medium
     - Row release applies only between work units of one layer, and an update of another layer waits for the whole fire. A layer's input is never read before the layer before it completes (section Prefetch), so the case cannot arise at the ports. The dispatcher's checker asserts that a layer starts with a fired-row count of zero.
     - ``top-carry_layers_three`` (three carry layers of different shapes, whose timeline shows the second layer's first load after the first layer's last fire) and the dispatcher checker's ``a_layer_after_row_release`` in every simulation.
   * - An abort or error in the middle of a fire leaves unread rows of one tile and early sums of the next in a half.
     - medium
     - The flush clears every valid bit and the fired-row counts, as it cleared the halves before.
     - ``top-carry_abort_in_release``, ``top-carry_error_in_release`` (read error), ``top-carry_write_error_in_release`` and their ``pe2_`` forms abort or inject the error while fire of one work unit runs and the next already updates the released rows, then run a clean layer against the model.
   * - Section Input tile said carry updates reach the next tile "before that tile is loaded", which would keep the next load behind them.
     - medium
     - The text says "before that tile is fired".
     - Review only, because the fix brings one word of the text in line with the design.
   * - The unit that waits (an event or each of its issues), the counting of hazard stalls with many streams waiting, and how soon a released event must enter were not given.
     - low
     - The text says that an event waits whole. The stall count and the delay to entry are left to the implementation.
     - No test. The stall count and the delay to entry are left to the implementation, and ``CNT_STALL_HAZARD`` is not compared with the model.

Found by tests at the ports
---------------------------

These faults were found by running the block at its ports against the specification, after the release's own cases passed. Each row's cases fail on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Global average pooling (MERGE op 1 or 2) of a 3 x 5 x 25 list of one strip, two slices and bands of 2, at one cycle of memory latency. A sum read refused by its bank, which granted the write port, was withdrawn in the next cycle because the write buffer's head then held the same word. No data was lost, but the scratchpad's request rule broke.
     - medium
     - The read waits only for room for its result and stays up until granted. A bank grants one of a word's read and write in a cycle, and the write buffer's forwarding covers a read granted first.
     - ``unit-merge`` (``gap_bank_clash``, with banks that grant one port a cycle and the sum checker's ``a_read_held``), ``top-gap_dense_hold`` and ``top-gap_events_hold`` (the scratchpad checker's ``a_hold``)
   * - An INT4 FC layer of 120 inputs and 19 neurons whose parameters still load into its sub-bank while its entry reads begin. A refused entry read was replaced by a pointer read in the next cycle. The outputs were right, but the stager's read changed before its grant.
     - medium
     - A refused entry read keeps the port until its grant. The pointer read waits while one is pending, and the queue head moves on the pointer read's own grant.
     - ``unit-acc-stream`` and ``unit-acc-stream-pe2`` (``fc_refused``, with the stager checker's ``a_read_held``), ``top-int4_fc_param_load`` and ``top-int4_fc_param_load_dense`` (the scratchpad checker's ``a_stage_hold``)
   * - A reset of one cycle while a PW, DW or FC layer runs. The dispatcher's checker compared the job record from before the reset with its reset value and failed, although every register was right.
     - low
     - Every checker property that looks one or two cycles back also requires that reset was high at those edges, from a flop of the checker's own.
     - ``unit-dispatch`` (``reset_one_cycle``), ``top-reset_one_cycle`` (twelve resets of one cycle, each followed by an APB read in the first cycle after it)
   * - A one-strip 5x5 or 7x7 layer with pad 0, or a one-strip 3x3 layer on a list with no band, was refused with ``ERR_DESC_STRIP`` although it loads no band. No 5x5 layer with pad 0 could run from an event list.
     - high
     - ``in_band`` is compared with the left halo only in a layer of more than one strip, and with the right halo only where the list has a storage strip right of a consumer strip.
     - ``unit-cmdproc`` (``missing_bands``, ``desc_errors``), ``top-conv5x5_p0_band3``, ``top-conv7x7_p0_band3``, ``top-conv3x3_p1_band0``, and ``top-desc_error_strip_left`` and ``top-desc_error_strip_right`` for the layers that stay refused
   * - ``irq`` was the AND-OR of two registers. Clearing ``IRQ_ENABLE.CMD`` in the cycle in which an INTERRUPT sets ``IRQ_STATUS.CMD`` can pulse it into the SoC's synchronizer, which a zero-delay run cannot show.
     - high
     - ``irq`` comes from a flop of its own, reset low, and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.
     - ``unit-cmdproc`` (``irq_register``), ``formal-apb`` (``irq`` equals its flop), ``top-irq_registered`` (enable set and clear and two W1C clears, with the old level at the first edge after the access and the new one at the next), and the gate-level netlists, in which ``irq`` is the output of a flop
