Design notes
============

Comber-NPU is a pipeline of units joined by valid/ready interfaces, around a shared scratchpad. The command processor reads the ring and sequences each layer as work units. A work unit is one input tile and one output-channel slice, held in one half of every PE's accumulator. The DMA loads the unit's input events into an input buffer, the dispatcher turns each event into accumulator targets, the weight stager reads the weights and hands operations to the PE array, and fire reads the finished half, requantizes it and writes the nonzero outputs to the output ring, from which the DMA store writes them back to DRAM as the next layer's event list. The merge unit takes the place of the compute pipeline for MERGE commands. The block runs on one clock, and every unit has a flush of its own.

The array size is a parameter of the top (``NUM_PE_P``, 16, or 2 for the reduced array), and so is the accumulator depth. The figures below are those of the 16-PE build.

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - command processor
     - ``cmb_cmdproc``
     - APB register file, ring, read-ahead, descriptor check, layer and merge sequencers, counters, interrupt, flush
   * - DMA
     - ``cmb_dma``
     - AXI manager: command fetch, weight load, event load with the depthwise scatter, dense load, event store with pointer entries, dense store
   * - scratchpad
     - ``cmb_spad``
     - event banks and weight banks behind per-bank round-robin arbiters
   * - dispatcher
     - ``cmb_dispatch``
     - reads the input buffer, computes the targets of each event and holds the accumulator half interlocks
   * - weight stager
     - ``cmb_wstage``
     - per-PE issue queues, weight and FC entry reads, operations toward the PEs
   * - PE array
     - ``cmb_pe_array``
     - 16 PEs of 4 lanes by 9 multipliers, each with its accumulator
   * - fire
     - ``cmb_fire``
     - accumulator read sweep, bias, pooling, requantization, compaction into the output ring
   * - dense ingest
     - ``cmb_ingest``
     - dense INT8 beats to events in the input buffer
   * - merge unit
     - ``cmb_merge``
     - residual add and global average pooling
   * - record select
     - ``cmb_seg_mux``
     - gives the store fire's records, or the merge unit's while a merge runs

Units are joined by the SystemVerilog interfaces of ``rtl/if``. The top keeps flat AXI, APB and ``irq`` ports and turns them into ``cmb_axi_if`` and ``cmb_apb_if`` at once.

.. list-table::
   :header-rows: 1

   * - interface
     - from (modport)
     - to (modport)
     - carries
   * - ``cmb_apb_if``
     - top ports (``mgr``)
     - command processor (``sub``)
     - APB4 accesses to the register file
   * - ``cmb_axi_if``
     - DMA (``mgr``)
     - top ports (``sub``)
     - the five AXI4 channels
   * - ``cmb_dma_ctl_if``
     - command processor (``cmd``)
     - DMA (``dma``)
     - jobs (``cmb_dma_job_t``) and their completions, fetched command and descriptor beats, stop, the held error with cause, channel and address, idle
   * - ``cmb_tile_if``
     - command processor (``seq``)
     - dispatcher (``disp``)
     - work-unit jobs (``cmb_tile_job_t``), done, drained per half, the weight block wait, counter pulses
   * - ``cmb_fire_if``
     - command processor (``seq``)
     - fire (``fire``)
     - fire jobs (``cmb_fire_job_t``), done, the parameter error, output stall
   * - ``cmb_merge_if``
     - command processor (``seq``)
     - merge unit (``unit``) and DMA (``dma``)
     - merge parameters and jobs, store placement of the merge output, the dense vector from the merge unit to the DMA, counter pulses
   * - ``cmb_dense_if``
     - DMA (``dma``)
     - dense ingest (``ingest``)
     - dense load job, beats with their row run position, completion, overflow and event count
   * - ``cmb_seg_if`` (three)
     - fire and merge unit (``fire``), then the record select (``fire``)
     - record select (``dma``), then the DMA store (``dma``)
     - storage tile records (``cmb_seg_t``), and ring words freed by the store, which go back only to the unit that filled the ring
   * - ``cmb_ebank_if`` (eleven)
     - each requester (``req``)
     - scratchpad (``spad``)
     - one read or write port on the event banks: DMA buffer write, the store's two ring reads, ingest even and odd writes, dispatcher read, fire's two ring writes, merge reads A and B and merge write
   * - ``cmb_pebank_if``
     - DMA scatter (``load``) and dispatcher (``disp``)
     - scratchpad (``spad``)
     - depthwise per-PE banks, with a read port per PE for the dispatcher and the loader's multi-bank write, and the words loaded per half, bank and region from the loader to the dispatcher
   * - ``cmb_wbank_if``
     - DMA weight loader (``req``)
     - scratchpad (``spad``)
     - multicast weight write with a PE mask
   * - ``cmb_wrd_if`` (two)
     - weight stager, fire (``req``)
     - scratchpad (``spad``)
     - one weight read port per PE for each requester
   * - ``cmb_issue_if``
     - dispatcher (``disp``)
     - weight stager (``stage``)
     - per-PE items (``cmb_issue_t``), an event or an end-of-tile token, with its targets
   * - ``cmb_pe_if``
     - weight stager (``stage``)
     - PE array (``pe``)
     - operations with 36 weights and copies of the value, never stalled
   * - ``cmb_acc_rd_if``
     - fire (``fire``)
     - PE array (``acc``)
     - accumulator reads, one bank and word per PE and cycle, four sums back two cycles later
   * - ``cmb_hazard_if``
     - PE array (``acc``), dispatcher (``disp``), fire (``fire``)
     - the other two
     - retires and returned tokens per half from the accumulators, fire ready from the dispatcher, and from fire the release, the fired rows, the half clear and the clearing reads

Two interfaces differ from a plain valid/ready pair. ``issue.ready`` is queue space and never depends on ``valid``, and the PE interface has no ready, because the PE array takes every operation that the stager sends.

Pipelines
---------

Command processor
~~~~~~~~~~~~~~~~~

The register file (``cmb_cmdproc_regs``) takes APB accesses. The ring control fetches a slot through the DMA, decodes it and, for a LAYER, fetches and checks the descriptor (``cmb_cmdproc_check``). Divisions of the check run in a restoring divider that gives one quotient bit per cycle (``cmb_cmdproc_div``). A passed layer starts the layer sequencer (``cmb_cmdproc_seq``), a MERGE the merge sequencer (``cmb_cmdproc_merge``). The read-ahead (``cmb_cmdproc_ahead``) works on the next slot while a layer runs. The counters (``cmb_cmdproc_count``) are latched together when a layer or merge completes.

The SoC takes ``irq`` through a synchronizer on another clock, so the register file drives it from a flop of its own, loaded with ``IRQ_STATUS & IRQ_ENABLE`` of the cycle before. It reaches the port one cycle after the registers and cannot pulse while they switch.

The descriptor check asks ``in_band`` to cover a halo only where the loader reads a band for it. The left halo counts in a layer of more than one strip, and the right halo when the list has more storage strips than ``in_join``, that is, a storage strip right of a consumer strip. Both flags are registered in the product state from the divider's strip counts, so the flag state adds only an AND for each and the check keeps its seven states.

The layer sequencer walks the layer's strips and tiles and keeps a scoreboard of two input buffers (A and B, alternating per input tile) and two accumulator halves (alternating per work unit). An input buffer is busy from its event load until every slice of its tile has been dispatched. A half is busy from its unit's tile job until the unit is fired and its store queued, and it then takes the unit two ahead. A depthwise tile is dispatched once its load has been taken, other tiles once their load is done. The input tiles are walked in strip and tile order by ``cmb_cmdproc_load``, which works out each tile's frame and clipped input span one tile ahead of the dispatch. Streamed weight blocks are sequenced by ``cmb_cmdproc_blocks``.

DMA
~~~

Five read channels (command fetch, weight load, pointer entries, event packets, dense load) each form their own bursts and share the AR channel through ``cmb_dma_rd``. Read channel c uses AXI ID c (section AXI bursts of the interface specification). Up to 16 read bursts are in flight, and each holds a slot with its start address, so that an error beat names its burst. Beats return through a skid buffer of two beats.

- Weight load: nine 16-byte beats carry four 36-byte words, each written to the weight banks of its PEs in one multicast (``pe_mask``), with E copies in PW layers.
- Event load (``cmb_dma_eload``): the pointer reader hands out segments in load order, the segment reads follow, the unpacker turns one beat per cycle into up to 16 events, and the buffer writer packs eight events to a word over the buffer's banks. Two load jobs can be open, one in the pointer reader and one in the writer. In a depthwise layer the scatter sorts events by channel into the per-PE banks and their slice regions instead, taking up to four events per bank and cycle. Each per-PE bank has its own part of the scatter (``cmb_dma_scatter_bank``), which holds the bank's region counts and pointers, its carry RAM and its output word.
- Dense load: strided row runs of the HWC tensor, handed to the ingest as beats.
- Event store (``cmb_dma_store``): the ring reader takes fire's records and reads two ring words per cycle, the packer turns them into row-major or channel-major packets, the beat assembler lines the words up into beats, and the writer forms bursts of at most 16 beats and writes one beat per cycle. The pointer writer turns each finished storage tile into a table entry. Two store jobs can be in flight, and 16 write bursts.
- Dense store: the merge unit's dense vector, as bursts of whole and partial beats.

The event store and the dense store never run together. Completions leave one per cycle, and every engine holds its own until it is taken.

Dispatcher
~~~~~~~~~~

CONV, PW and FC layers share the job sequence and sweeps (``cmb_dispatch_seq``) and the input buffer reader (``cmb_dispatch_fetch``), which keeps four words requested ahead. The sweep passes over the tile's words once per filter group and kernel pass, and each mode has its own target pipeline.

- CONV (``cmb_dispatch_conv``), four stages: distance to the tile origin, output rows and columns, accumulator banks and words, issue. One event per cycle goes to every PE at once.
- PW (``cmb_dispatch_pw``), four stages into one queue of 8 words for each PE group (up to four groups). Each group issues one event of its head word per cycle, so up to four events per cycle reach the array.
- FC (``cmb_dispatch_fc``), five stages: event, position, position times channels, input index, issue. Indices at or above the input count are dropped.
- Depthwise (``cmb_dispatch_dw``): one stream per PE reads that PE's own bank, its slice region only, through a queue of four words, and runs five stages of its own (the first three in ``cmb_dispatch_dw_place``). A job table holds two open tile jobs, which each stream walks at its own pace.

An event's targets follow from its output row r and column c in the tile: bank ``3 (r mod 3) + (c mod 3)``, word ``(r div 3) ceil(tile_w / 3) + c div 3`` plus the group's offset. The div and mod by 3 come from constant tables, never from a divider.

Weight stager and PE array
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each PE's stager (``cmb_wstage_pe``) holds a 16-item issue queue. A CONV, PW or DW item reads its weight word (288 bits) from the PE's weight bank. A token takes the same slots without a read, which keeps the order. In FC mode a pointer read goes ahead of the entry reads, but not ahead of an entry read that waits for its grant, and a 4-deep list queue holds the entry lists between them. Two read slots cover the scratchpad's read latency, then the word is unpacked (INT8, INT4 nibbles or FC entries) into the operation register, with the value copied once per three multipliers.

A PE registers its 36 products, rotates them onto the 9 accumulator banks (every enabled multiplier names its own bank) and registers the updates. Each accumulator lane slice then runs read, add and write stages. Retires and tokens follow the operation by two cycles, so they leave the accumulator when its last update is written.

Fire
~~~~

Fire (``cmb_fire``) holds the job's control, set-up (``cmb_fire_setup``), read sweep (``cmb_fire_sweep``), read credits, releases and lanes, and its result path (``cmb_fire_result``) holds the step information queue, the PW gather, the channel order, the merger, the chunk collector and the ring. A fire job goes through set-up (two cycles), a wait for its half to be ready, the parameter load into the lanes' RAMs, the read sweep and a drain. FC parameters stream in while the sweep runs. An FC step reads the 4N neurons of one bank and word (N the number of PEs), so a layer of ``out_c`` neurons takes ``ceil(out_c / 4N)`` steps, at most 64 with 16 PEs and 252 in the reduced array, and the step counters are sized for N. The sweep reads one bank and word of every PE per cycle, and a read is issued only when every lane queue can take it beside the reads in flight, because the accumulator port has no backpressure. Sums arrive three cycles after the read issue, and a 16-deep queue holds the channel, column and segment ends of each CONV, DW, FC or channel-major step until the merger or the chunk collector takes its results (the gather forms those of row-major PW steps). Each fire lane (``cmb_fire_lane``) registers the sums, adds the bias, applies max pooling and the activation test, and requantizes in an eight-stage pipeline (``cmb_fire_requant``). PW steps are gathered PE by PE (``cmb_fire_gather``). The merger (``cmb_fire_merge``, four stages) compacts the nonzero outputs in channel order into ring word pairs, and channel-major rows go through the chunk collector (``cmb_fire_chunk``) instead. The ring (``cmb_fire_ring``) writes even words on one port and odd words on the other, counts the words used, and sends a storage tile record once both ports have written its row.

Dense ingest and merge unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingest registers a beat, decodes each byte's pixel and channel, ranks the nonzero bytes and compacts them, and writes up to two words per cycle into consecutive buffer banks through two ports.

The merge unit has one stream per input buffer (four words read ahead and a two-event window), the ordering core that joins the two coordinate-ordered streams at up to two output positions per cycle, a seven-stage rescaler (``a Ma + b Mb``, rounded shift, clamp), and the packer that builds ring words by segment. Global average pooling adds runs of events into per-channel sums in banks 24 and 25, eight channels to a word, by read-modify-write.

Storage
-------

.. list-table::
   :header-rows: 1

   * - storage
     - size
     - holds
   * - event banks, ``cmb_spad_ebank``
     - 28 macros of 256 words x 256 bits, 224 KiB
     - input buffers, output ring, merge buffers and sums (eight 32-bit events to a word). In depthwise layers banks 0 to 15 are the per-PE banks, buffer A in words 0 to 127 and B in 128 to 255.
   * - weight banks, ``cmb_spad_wbank``
     - 16 banks of 2 sub-banks of 256 words x 288 bits, each sub-bank a 256x256 and a 256x32 macro (64 macros), 288 KiB
     - weights, parameters and FC pointer and entry words of one layer per sub-bank
   * - accumulators, ``cmb_acc_slice``
     - per PE 2 halves x 9 banks x 4 lanes x 28 words x 32 bits, 1,032,192 flops in all, plus a valid bit per word
     - partial sums of one work unit per half
   * - depthwise carry RAM, ``cmb_dma_scatter_bank``
     - per bank 8 regions x 7 events x 32 bits, 28,672 flops
     - events of a region short of a whole word
   * - pointer entry ring, ``cmb_dma_ptr_buffer``
     - 2 halves of 32 entries x 71 bits
     - segment start and length of input pointer entries
   * - fire parameter RAMs, ``cmb_fire_lane``
     - per lane 9 words x 132 bits (bias and channel enable) and 9 words x 148 bits (multiplier and shift)
     - requantization parameters of a slice's filter groups
   * - read burst slots, ``cmb_dma_rd``
     - 16 x 40 bits
     - start address of each read burst in flight

The scratchpad macros and the accumulator, carry and entry RAMs come through the wrappers ``cmb_sram_sp`` and ``cmb_ram_1r1w``. The event and weight banks add up to 92 macros and 512 KiB. Every event bank grants one of its requesters per cycle, and read data arrive two cycles after the grant. A weight sub-bank arbitrates between the DMA write, the stager and fire. A multicast write needs the grant of every selected sub-bank in the same cycle, so a refused write goes first in the next cycle, ahead of the arbiter, which keeps a reader's wait to four cycles.

Queues (``cmb_fifo``, flop words, reset count) with depths that matter:

.. list-table::
   :header-rows: 1

   * - unit
     - queue
     - depth
   * - weight stager
     - issue queue of events and tokens per PE (126 bits), FC list queue per PE
     - 16, 4
   * - dispatcher
     - fetch words (257 bits), PW group queues, DW stream words (256 bits)
     - 4, 8 each, 4 each
   * - fire
     - lane sum queue, lane result queue, step information between read and merger (32 bits), ring port queues, records
     - 7, 12, 16, 2 each, 4
   * - DMA reads
     - read skid (beats), pointer records, event load ranges, event load jobs, weight and buffer writer outputs, dense row runs
     - 2, 16, 16, 2, 2 each, 16
   * - DMA store
     - ring returns (two ring words each), records, beats (128 bits), write order, pointer entries between AW and W, responses per ID, tile records, pointer requests
     - 7, 8, 32, 16, 4, 16 each, 4, 8
   * - ingest
     - even and odd word queues
     - 3 each
   * - merge unit
     - stream words, packer queues, GAP handover, dense output (144 bits)
     - 4 each, 2 x 16, 4, 4

Hazards
-------

Accumulator halves
~~~~~~~~~~~~~~~~~~

Work units alternate between the two halves. The dispatcher's hazard unit (``cmb_dispatch_hazard``) keeps, per half, a busy bit from the token's issue to fire's release, the count of operations taken and not yet retired, and the PEs whose token has come back. CONV and FC operations are counted as they enter the PE queues, PW events as they enter a group queue (once for each PE of the group) and depthwise operations as each stream queues them. A depthwise job's token counts once every PE has queued its own. A half is ready for fire when it is busy, every expected token is back and no operation is pending. PEs outside the PW groups are not expected. Retires are counted a cycle late, so a half can read as ready one cycle late, never early.

An event waits in the last stage of its pipeline, before any queue, while a half it reaches is busy, and a token waits while its own half is. A waiting event therefore never holds back the half that it waits for. A depthwise stream tests a busy bit per PE instead, set when that PE's token is issued, and the other streams go on. Fire releases a half once its last read has returned (a job without outputs releases it unread), and the accumulator then clears the half's valid bits. A word whose valid bit is clear reads as zero, so the half needs no clearing writes.

The rules are given in section Shared resources of the interface specification. The proof and checker targets that hold them are listed in the README.

Carry tiling
~~~~~~~~~~~~

Under carry tiling an event may reach output rows past its tile. The target pipelines send those rows into the other half at row ``r - tile_h``, where the next tile's unit will be, unless the tile is the last of its strip (the tile job's ``spill`` bit). That half may still hold the unit before, under fire. A CONV event that reaches it waits for the whole release, as above.

Depthwise layers under carry tiling release the half row by row. Fire's reads then clear each word they read (``read_clear``), and fire counts the conv rows whose last read has returned (``fired_rows``, two per pooled row under 2x2 pooling). A depthwise stream lets an event into a half whose token it has sent only when fire has cleared at least rows 0 and 1 of that half and every row that the event reaches there is 0 or 1, the rows that a 3x3 window spills into. The release at the end of such a fire clears nothing, because the reads have cleared every sum and the half may already hold updates of the next tile. Fire keeps the whole release for 3x3 pooling and for a 2x2 pooled tile with an odd row or column count, because it never reads that tile's last conv row or column.

An accumulator slice has one read port per half, shared by updates and fire. Updates of the next tile reach only banks 0 to 5 (rows 0 and 1 modulo 3), so fire pauses its reads of these banks while any such update is in flight (the half reads as not ready) and goes on with banks 6 to 8. Two margins keep this safe. The readiness is registered, and an update takes at least five cycles from its issue to the slice's read stage, more than the three cycles that a read issued behind the last ready cycle needs to leave. A row counts as fired two cycles after the clears of its words are written, and the dispatcher registers the count before its streams compare with it.

Forwarding
~~~~~~~~~~

The accumulator slice reads the array in the read stage, adds in the next and writes in the third. An update one cycle behind another of the same word takes the sum leaving the adder, and one two cycles behind takes the write register. The select sits in the read stage so that its fan-out stays out of the carry chain. The merge unit's pooling sums forward the same way from their four-word write buffer. A read and a write of one word meet in one bank, which grants one of them in a cycle. A read granted first takes the newer sum from the buffer, and a read granted after the write finds it in the bank.

Input buffers and per-PE banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A depthwise stream may start while its tile still loads. It requests only words below the loader's count for its half and region, and each region is written in address order from its first word, so the words below the count are final. The counts are registered in the stream, which costs a cycle but never a wrong read, because they never fall while a job runs. A half's counts restart when its next load is taken, which the sequencer does only after every stream has left the half. In a layer of S slices, slice s owns ``floor(128 / S)`` words of each half from word ``s floor(128 / S)``.

Reads granted by the scratchpad before a flush still return. The dispatcher's fetch and streams mark each read in a shift register and take a return only when its slot is set.

Order of commands and read-ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read-ahead starts once the running layer has its own weights in. It fetches the next slot and, for a LAYER, the descriptor, and checks it with the same check logic, kept apart from the running layer's geometry. When neither layer streams its weights and the two name different sub-banks, it loads the next layer's weights, then its parameters. Nothing else is read ahead, and a layer's input is read only by its own sequencer, so no pointer table, event list or dense tensor is read before the commands ahead of it complete (section Prefetch of the interface specification).

Read-ahead jobs carry bit 3 of the DMA tag, so their completions never reach the sequencers. Their AXI errors are deferred to their completion, and the error is held and reported when the command starts, as if found then. A discard (ENABLE cleared, error, abort) drops the results only. A job once offered stays until taken and its completion is awaited, so the DMA is never left with a job that nobody follows.

The DMA job port is shared. The command fetch and the two sequencers never offer a job together. The read-ahead shares the port with the layer sequencer, and they take turns unless a job was refused, which keeps the port. The layer sequencer issues weights first, then stores ahead of loads, because fire's records wait for their store while a load has the rest of a tile's dispatch to finish in. A second event load may queue behind the one in flight, so that its pointer entries and packets are read while the first one's packets stream, but only once the layer's weights are in.

Pointer reader entry ring
~~~~~~~~~~~~~~~~~~~~~~~~~

The pointer reader (``cmb_dma_ptr``) keeps two halves of 32 entries. A chunk is the same rows of every storage block (strip and slice) the load needs, as many rows as fit every block into one half, a power of two up to 32. Past 32 blocks the entries of one row go in groups of 32, one entry per burst. A load whose rows fit one chunk takes its entries from the halves when they hold them, from one half or running on into the other. On a miss both halves are dropped, once no chunk is in flight into either, and the load reads its own rows into half 0. The other half then receives the chunk after the one the load starts in, or the next strip's first chunk when the table has no rows left, so the next tile and the first tile of the next strip find their entries. A dropped half is released only once the chunk in flight into it has landed, so no entry is written over a newer chunk.

The reader plans each load in a chain of states, one step of arithmetic per state, so that it meets the clock. The load's strips and blocks come from ``cmb_dma_ptr_span``, whose four stages turn the first strip, the bands and the table's size into the first strip read, the strip count and the block count. The same module gives the next strip's blocks. The load steps it one stage per planning state, and the next strip steps it every cycle from the first strip after the load's, so that the result settles before the plan is made. The producer (``cmb_dma_ptr_prod``) turns the load's chunks, and the chunk queued for the other half, into runs of entries for the burst former. The buffer (``cmb_dma_ptr_buffer``) keeps the receive records, turns each entry into a segment and writes it into one of the two halves, each a RAM of its own.

The table does not change while loads of a layer follow each other, but it may before a later command. Entries are therefore dropped on every miss and whenever a command fetch is taken with no load in flight. The README lists the weaknesses of the ring that were found by reading it.

Reset and flush
---------------

``rst_n`` is synchronous and active low. Every register of control state resets: valid bits, counts, pointers, state machines, the register file and the arbiters. Data registers, FIFO words and RAM words do not, and each of them is read only under a qualifier that resets (table below). The ports stay quiet through reset as section Reset of the interface specification requires. The scratchpad masks its grants while ``rst_n`` is low, the DMA read port issues nothing in the cycle after reset, and the store refuses jobs and responses in reset and in the cycle it ends.

A reset may last one cycle. A checker property that compares a value with its value one or two cycles before holds only when reset was high at those edges, because across a reset the two samples belong to different runs.

An error or an abort sends the command processor into its drain state. There the sequencers issue nothing more, the read-ahead starts nothing, and ``stop`` tells the DMA to issue no new burst. The DMA still takes every beat and response outstanding and sends the write data of every address already issued, with ``WSTRB`` low where the producer has stopped. The engines that read beats take none while the stop is high, so the read port drops the beats of the bursts in flight. The DMA shows its first error once everything in flight has finished and holds it until the flush.

When the DMA reports idle, the command processor raises the flush for exactly one cycle. The flush register is copied once for each unit and each large block of the command processor (twelve registers), and each PE and the hazard unit's counts take one more registered copy a cycle later, so that no single net reaches every reset. A flush returns the control state of every unit but the scratchpad to its reset value (FIFO counts included), clears the accumulators' valid bits and drops any job offered before the stop. Fire waits three cycles after a flush before it takes a job, so that reads still in flight drain. The scratchpad's arbiters and words keep their state.

After the flush an error leaves the block halted with ``ERR_CAUSE``, ``ERR_ADDR`` and ``IRQ_STATUS.ERROR`` written. CLEAR then advances the tail past the failing command, clears the error and returns to idle. An abort instead sets the tail to the head, clears ENABLE and sets ``IRQ_STATUS.ABORTED``.

Registers without reset
~~~~~~~~~~~~~~~~~~~~~~~

The registers below were found by the reset review of the synthesized netlist to reach a unit's port without a reset, plus the accumulator words from the RTL. Each is read only under its qualifier, and the unit's bound checker asserts that the value is known whenever the qualifier is set, and that the qualifier itself is known. These assertions act only in four-state runs (the unit tests that start from X and the ``x_`` top-level cases).

.. list-table::
   :header-rows: 1

   * - unit
     - registers
     - read only under
     - assertion
   * - every ``cmb_fifo``
     - the words (read skid, scatter, weight and buffer writer outputs, store queues, fetch words, fire step and result queues, merge records, ingest odd queue and others)
     - the FIFO count, so ``out_valid`` offers only written words
     - ``a_output_known``, ``a_count_known``
   * - scratchpad
     - weight words, ``fire_rdata`` and ``stage_rdata`` of each weight bank
     - ``fire_rvalid`` and ``stage_rvalid`` (the checker tests reads of words written since reset)
     - ``a_fire_rdata_known``, ``a_stage_rdata_known``, ``a_rvalid_known``
   * - PE array
     - accumulator words, ``rd_data``
     - the word's valid bit (a clear word reads zero), ``rd_rvalid``
     - ``a_read_data_known``, ``a_valid_known``
   * - PE
     - ``upd_product``, ``upd_addr``, ``upd_half``
     - ``upd_valid`` of each bank and lane
     - ``a_update_known``, ``a_valid_known``
   * - weight stager
     - ``out_slot_q`` and the operation register
     - ``out_valid_q`` of each slot, then ``out_valid``
     - ``a_flags_known``, ``a_op_known``
   * - dispatcher, DW stream
     - ``s4_q``, ``s4_halves_q``, ``s4_macs_q``
     - ``s4_valid_q``
     - ``a_item_valid_known``, ``a_item_known``, ``a_dw_item_known``
   * - dispatcher, PW
     - ``s4_q`` (``token_half``)
     - ``s4_valid_q``, and a token for ``token_half``
     - ``a_queue_known``, ``a_pw_token_half_known``, ``a_token_half_known``, ``a_pw_item_known``
   * - dispatcher sequence
     - ``fc_info``, ``out_c_q``, ``slice_first_q``
     - written in the set-up and start phases of every job, before the sweeps read them
     - none
   * - fire merger
     - stage registers 1 to 4
     - ``s1_valid_q`` to ``s4_valid_q``
     - ``a_merge_valid_known``, ``a_merge_stage_known``, ``a_pair_known``
   * - fire gather
     - ``held_q``
     - ``held_count_q`` equal to the bank count, later banks masked
     - ``a_step_known``
   * - dense store
     - address queue ``u_addrs``
     - a response follows only an accepted burst
     - ``a_dense_response_queued``

Timing constraints
------------------

Synthesis reads the block's SDC and then the pre-layout one, and layout reads the block's SDC alone. Times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
     - reason
   * - clock ``clk``
     - period 2,604 (384 MHz)
     - the requirements' clock
   * - clock uncertainty
     - 50 for setup, 20 for hold
     - margin on every setup and hold check
   * - input and output delay, maximum
     - 520.8 (a fifth of the period)
     - the SoC logic beyond the AXI and APB ports is given a fifth of the cycle
   * - input delay, minimum
     - 60
     - read by the hold checks of layout only, because synthesis times setup only
   * - output delay, minimum
     - -20
     - as above
   * - reference pin of every port delay
     - the clock pin of the APB ready register (``u_cmdproc/u_regs.ready_q``)
     - the SoC's flops beyond the ports are taken to sit behind a clock tree like ours, so each port's external edge is the clock's arrival at one of our own flops
   * - driving cell of the data inputs
     - ``BUFx2_ASAP7_75t_R``
     - every data input is driven as if by this buffer of the kit
   * - load of the outputs
     - 2, in the library's unit of capacitance
     - the same load on every output
   * - false path from ``rst_n``, pre-layout only
     - all paths
     - before placement the reset is one unbuffered net to every flop, so its paths say nothing about the logic. Layout buffers it and times it with the rest.

Every port delay counts from the clock's arrival at the reference pin, so the external edge follows the clock tree at each corner. In the 2-PE layout the tree reaches that pin about 660 to 690 ps after the root at WC and about 400 to 420 ps at BC. An earlier constraint set used a virtual clock whose one source latency (600 ps) stood for the tree's insertion delay. It could match only one corner, and the outputs missed hold at BC against an edge some 200 ps later than the one that launched them. Had the ports been timed from the root, hold repair would fill the input paths with delay cells that then miss setup at WC, as the first layout showed. Before the tree is built the clock is ideal, so synthesis times the ports from the root. The reference pin is found by the register's name, and layout stops at reading the SDC if that name changes.

There is no multicycle path, maximum delay or other exception, so every register-to-register path is timed in one cycle.
