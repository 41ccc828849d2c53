Results
=======

Measured results and how they are counted
-----------------------------------------

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the weight load are included. The depthwise figures count the whole layer, DMA included, with a tile's events counted with their halo as the specification's section Counters defines them. A depthwise layer passes when its cycles are at most the sum of the per-tile limits of 1.2 x events / 16 + 300. The depthwise tiles follow the specification's depthwise tiling rule, which sizes a tile for a fully nonzero input, except where a row of the table gives the tiles. Every measured case has an output ring of 8 banks (2,048 words), except the four depthwise cases ``target_dw_dense``, ``target_dw_p30``, ``target_dw_c16_s2`` and ``target_dw_84_c16_s2``, whose ring holds two output rows of a slice as the specification's section Output storage gives it (4 banks at 64 channels, one bank at 16 channels). Fire then writes a storage tile while the store drains the one before.

The activation read ratio is the DRAM activation reads over the input event bytes plus halo, as defined in the specification's section DRAM activation reads. The read bytes are counted by the testbench's memory, and the bound comes from the reference model.

The benchmark network is described in the Benchmark scene network notes. Its layer table was fixed before its first run and has not been changed since.

.. list-table::
   :header-rows: 1

   * - figure
     - detail
     - make target
   * - 3x3 layer after another layer
     - measured from the layer's own counters, with its weights read ahead
     - ``make top-pf_target_56x56_chain``
   * - depthwise 3x3 56x56, 64 channels, stride 1
     - worst tile 636 cycles against a limit of 703
     - ``make top-target_dw``
   * - the same at stride 2
     - tiles by the depthwise tiling rule, worst tile 853 against 715
     - ``make top-target_dw_s2``
   * - the same, 28x28 with 256 channels
     - worst tile 927 against 875, missed after four attempts (section Known issues in detail)
     - ``make top-target_dw_c256``
   * - depthwise 3x3 56x56, 64 channels, stride 1, no activation, 99.0 % of outputs nonzero
     - tiles 56x3, 18,889 cycles against 13,226, missed. Its output list alone takes 15,738 write beats (section Known issues in detail).
     - ``make top-target_dw_dense``
   * - the same under ReLU with each bias at the 30th percentile of its channel's sums, 69.6 % of outputs nonzero
     - 15,279 cycles against 13,235, missed. Its output list takes 12,529 write beats, which fire starts only after the first tile.
     - ``make top-target_dw_p30``
   * - depthwise 3x3 56x56, 16 channels, stride 2
     - tiles 28x6 in one strip, 5,140 cycles against 3,364, missed. Its input list alone takes 3,499 read beats.
     - ``make top-target_dw_c16_s2``
   * - depthwise 3x3 84x84, 16 channels, stride 2
     - tiles 42x3 in one strip, 10,004 cycles against 8,422, missed. Its input list takes 7,827 read beats, and the read latency of each tile's first burst adds to them.
     - ``make top-target_dw_84_c16_s2``
   * - depthwise 7x7 with 960 channels
     - a timing, not a target, against the sum of the bounds of its 28 tiles by the depthwise tiling rule
     - ``make top-time_dw_c960``
   * - benchmark network, sustained utilization
     - one 640x480 frame, from the first command fetch to the last write response
     - ``make top-target_network``
   * - dense ingest
     - cycles in which RREADY is held low while a dense tile's beats are offered, worst tile load, 0 in every tile load
     - ``make top-target_ingest``
   * - merge
     - 56x56x64 residual add of two 50 % dense lists, one figure per stream
     - ``make top-target_merge``
   * - global average pooling of the benchmark network
     - 192 channels, 20x15, 28,802 events in 12,717 cycles
     - ``make top-target_network``
   * - activation read ratio, three column strips
     - 3x3 layer of three column strips with halo bands
     - ``make top-target_reads_strips``
   * - dispatcher with hazard logic plus fire compaction
     - dispatcher 2.78 %, fire compaction 0.46 % of logic area at 16 PEs
     - ``make synth``
   * - on-chip SRAM
     - 92 macros (512 KiB) and 1,032,192 accumulator flops (126 KiB)
     - ``make synth``
   * - logic area without macros at 16 PEs
     - PE array 640,885 um2 of it, and the macros take 176,121 um2
     - ``make synth``
   * - worst setup slack, whole design
     - synthesis's layout estimate, missed after five attempts (section Clock attempts)
     - ``make synth``
   * - formal proofs
     - 14 of the 15 pass by induction or PDR. The event store port is proved with its in-flight limit set to 4 bursts, and the depthwise issue proof is only bounded to 20 cycles (section Known issues in detail).
     - ``make formal``
   * - mutants
     - the 4 rows proved equivalent change reset values that are never read (section Mutant table notes)
     - ``make mutants``
   * - gate-level cases on the 16-PE netlist
     - 5,838,123 cells, every case passed as in RTL
     - ``make gate``
   * - gate-level cases on the routed 2-PE netlist
     - every case passed as in RTL, the FC case with 150 neurons
     - ``make gate-routed``
   * - layout at 2 PEs
     - 1,452,521 nets, setup at WC +157.3 ps and at BC +951.3 ps, hold at WC +41.7 ps and at BC +20.4 ps, standard cells 185,085 um2, 36 macros of 90,780 um2 (section Layout)
     - ``make pnr``
   * - line and branch coverage
     - 6,824 of 6,843 lines, 2,848 of 2,871 branches, per unit at least 99.0 % lines and 98.3 % branches (section Coverage per unit)
     - ``make coverage``

Test command and run time
-------------------------

The test command runs under one pool of job slots, one per core. The Verilator builds of coverage start at once beside the simulator, the mutants and the coverage runs start when the tests end and share the slots, and ``.ci/run`` prints the begin, end and wall time of each phase.

The last run of ``.ci/run`` from a clean clone of the final RTL, with an empty HOME on an otherwise quiet 8-core machine, passed in 25.7 minutes (1,538 s from the start of make, 200 minutes of processor time). Its phases were:

- lint, elab, the unit tests, the model, the proofs and the 414 top-level runs (the 3x3 and 1x1 targets among them) in 13.0 minutes, with the coverage builds (12.2 minutes) running beside them,
- then the 103 mutants in 7.5 minutes (99 killed, 4 proved equivalent) and the 471 coverage runs and report in 12.7 minutes, side by side.

Its coverage report missed 19 lines and 23 branches. An earlier run on the RTL before the last fix of its unit test, beside equivalence jobs, failed one coverage run (``cmdproc-1``). Its scenario ``dw`` required that no depthwise tile job be given for a tile whose load overflows, but a depthwise tile is dispatched once its load is taken, and the error reached the sequencer 4 cycles after the DMA model showed it. That check was too strict for the design notes' rule, so the unit test now requires that no tile job follows the flush and none names a later tile.

Make targets in detail
----------------------

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the top at 16 and at 2 PEs, with waivers and their reasons in ``rtl/lint.vlt``
   * - ``make elab``
     - synthesis lint with chip rules: no latch, combinational loop, undriven or multiply driven net
   * - ``make unit``
     - unit testbenches of the scratchpad, command processor, DMA, store, dispatcher (also in depthwise mode, there at 16 and at 2 PEs), accumulator, stager, FC entry streams, fire, merge and ingest. The PE-array units also run at 2 PEs, and most units start from a random state.
   * - ``make model``
     - the reference model's own tests, including the cross-check of CONV, PW, FC and INT4 FC against onnxruntime ConvInteger and MatMulInteger and NumPy, and the check that the one-LSB cases see every weight
   * - ``make top``
     - ``top-regress`` runs every case of ``dv/tests/top.mk`` but the known failures of ``TOP_KNOWN`` and the long cases of ``TOP_LONG``, each from a random two-state start, and runs the ten cases of ``TOP_X_CASES`` again in four states from X as ``x_<case>``, so that the known-value assertions act. ``top-pe2`` runs the cases of the reduced array (depthwise layers, carry release, abort and error under the row release, pointer read-ahead, CONV, PW, FC layers of up to 2,016 neurons with INT8 and INT4 weights, refused descriptors and MERGE), written by the model for 2 PEs and run on the top built at that size. Every case is checked against the reference model.
   * - ``make top-all``
     - every top-level case, the known failures and long cases included
   * - ``make top-target_56x56`` and the other ``top-target_*``
     - the measured targets, each failing when its figure misses the target
   * - ``make top-long``
     - the long cases of ``TOP_LONG``, outside the test command: the benchmark network, the 3x3 and 1x1 targets after another layer, the read ratio of three strips, dense ingest and the merge, each against the model and failing when its figure misses its target
   * - ``make formal``
     - 15 proofs in SymbiYosys at small sizes (accumulator slice, half interlocks, the issue pipelines into free halves in CONV, PW and FC and, bounded, in depthwise mode, FIFO, arbiter, APB registers, the DMA's read port, burst former and both write ports). Each is also a simulator assertion in a bound checker. An undecided proof fails. Part of ``make test``.
   * - ``make mutants``
     - the 103 deliberate test bugs of ``dv/mutants/mutants.tsv``, each run on a copy against the test named in its row (``dv/mutants/draw.py`` draws the rows). The four rows of ``dv/mutants/equivalent.tsv`` run a SymbiYosys proof instead (``dv/mutants/prove.py``). It is a miter of the unchanged module and its faulty copy, which from one shared power-up state through reset must show every output equal in every later cycle.
   * - ``make coverage``
     - line and branch coverage of the design files in Verilator over every unit testbench and every top-level case but the long cases of ``TOP_LONG`` (the benchmark network's full frame and five measured targets), the 3x3 and 1x1 targets (``COVERAGE_LEAVE_OUT``) and the carry release and pointer read-ahead cases (``TOP_CARRY_CASES``, ``TOP_AHEAD``, left out for the test command's run time). It applies the thresholds per unit and in all, the exclusions of ``dv/coverage/exclusions.txt`` and the known misses of ``dv/coverage/known.txt`` (none), and writes a functional coverage report whose empty bins are listed with their reasons from ``dv/coverage/bins.txt``. Part of the test command.
   * - ``make synth``
     - hierarchical synthesis of the whole design at the slow corner with area and slack per unit, the PE and the accumulator slice built once (``make synth NUM_PE=2`` for the reduced array)
   * - ``make gate``
     - one small case each of CONV, PW, depthwise, FC and MERGE on the netlist of the last ``make synth``, with the kit's cell models and no timing, from X. The testbench sets no register, and only ``rst_n`` brings the netlist to a known state. Every control output must be known from the second clock edge of reset on, and each case must pass against the model as in RTL. Outside the test command.
   * - ``make gate-routed``
     - the same on the routed netlist of ``make pnr`` at 2 PEs, with cases that the model writes for that size (``pe2_conv``, ``pe2_pw``, ``pe2_dw_s1_carry``, ``pe2_fc_150`` and ``pe2_merge``). The target fails when the netlist is missing, older than the RTL or not of 2 PEs, or when a cell in it has no model (tap, fill and decap cells are modelled as empty). ``GATE_ROUTED_NETLIST`` names another 2-PE netlist. Outside the test command.
   * - ``make pnr``
     - layout with the stock flow on ASAP7 from ``syn/pnr/config.mk`` and ``syn/cmb_top.sdc``, at 2 PEs by default (``PNR_NUM_PE``), through detailed route. ``syn/pnr_report.py`` prints setup and hold slack at both corners, area, utilization, macros and the router's DRC count. Outside the test command.
   * - ``make equiv``
     - the synthesized netlist proved equal to the RTL module by module, and the DMA, fire, dispatcher, merge and stager submodule by submodule with their parents' stitching. Outside the test command.
   * - ``make top-verilator``
     - builds the top-level testbench in Verilator (``top-verilator-all`` runs every case there)

Coverage per unit
-----------------

Line and branch coverage is measured by ``make coverage`` on the design files only. The 12 exclusions of ``dv/coverage/exclusions.txt`` are each a state machine default that cannot be reached.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - command processor
     - 99.4 % (1,426 of 1,435)
     - 98.6 % (690 of 700)
   * - dispatcher
     - 99.0 % (755 of 763)
     - 98.3 % (355 of 361)
   * - DMA with the store
     - 99.9 % (2,250 of 2,252)
     - 99.3 % (882 of 888)
   * - fire
     - 100 % (1,172)
     - 100 % (457)
   * - ingest
     - 100 % (151)
     - 100 % (71)
   * - merge
     - 100 % (585)
     - 99.5 % (206 of 207)
   * - PE array and accumulators
     - 100 % (160)
     - 100 % (58)
   * - shared modules (FIFO, arbiter, RAM wrappers and the like)
     - 100 % (59)
     - 100 % (28)
   * - scratchpad
     - 100 % (92)
     - 100 % (34)
   * - stager
     - 100 % (174)
     - 100 % (67)

The random cases of each mode (``random_setting``, ``dw_random``, ``int4_dw_random``, ``random_fc``, ``int4_fc_random`` and ``merge_random``) each run a ring of layers or merges. Between them they draw every combination of the settings that the coverage crosses, each once. For layers these are kernel, stride, weight width, activation, pooling and order, and for merges op, activation and order. ``dw_random_again`` draws the combinations of ``dw_random_2`` and ``dw_random_4`` again with shapes of its own. ``dv/coverage/bins.txt`` therefore gives reasons only for streamed depthwise weights, which the specification refuses, and for stalls of write responses, which the block drives itself and never stalls. The coverage report of the clean-clone run shows every cross bin hit. The full benchmark frame is left out of coverage, because it takes about an hour in the coverage build.

The dispatcher unit run that failed in Verilator before (``dispatch-1``, case ``random_5``) was a testbench fault. A streamed layer of one weight block per work unit puts block 0 in the sub-bank of the job before it, so the design waits for that job to drain. The testbench now waits the same way (new directed scenario ``conv_one_block``).

Synthesis per unit
------------------

``make synth`` synthesizes the 16-PE design hierarchically. Every unit keeps its ports, and the PE (16 places) and the accumulator slice (576 places) are built once. The submodules of the DMA, fire, the dispatcher (the depthwise streams included), the merge unit and the stager's per-PE part keep their ports too, so that equivalence can prove them one by one. The reset is cut from the timing before placement, because layout buffers and times it. On the final RTL the run took 438 s, with 3.2 GB at the peak of synthesis.

The table gives the slack of each unit with synthesis's area-based wire loads and with cells only, and the path behind the first.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - cells only (ps)
     - worst path with wire loads, start and end
   * - command processor
     - -74
     - 607
     - ``u_cmdproc/desc_q[5]`` to ``u_cmdproc/u_seq.u_load.bottom_q[16]``
   * - DMA
     - -262
     - -704
     - ``u_dma/u_eload/u_ptr/hit_q`` to ``u_dma/u_eload/u_ptr/kept_at_q[1]``
   * - scratchpad
     - 241
     - -724
     - ``u_fire/u_setup/ring_banks_log2[1]`` to ``u_spad/g_return[6].g_read.bank_sel_q[0]``
   * - dispatcher
     - 167
     - -1,102
     - ``u_dispatch/u_fetch.u_words.read_ptr_q[0]`` to ``u_dispatch/u_seq/filters_left_q[12]``
   * - stager
     - 265
     - -764
     - ``u_wstage/g_pe[5].u_pe/u_queue.read_ptr_q[1]`` to ``u_wstage/g_pe[5].u_pe/u_queue.count_q[4]``
   * - PE array
     - 353
     - 668
     - ``u_slice/add_product_q[0]`` to ``u_slice/add_base_q[30]`` of an accumulator slice
   * - fire
     - -48
     - -419
     - ``u_fire/u_result/u_merge/s4_win_q[1]`` to ``u_fire/u_result/u_merge/window_q[279]``
   * - ingest
     - 268
     - 871
     - ``u_fire/u_setup/ring_banks_log2[1]`` to ``u_ingest/u_buf.u_even.count_q[0]``
   * - merge
     - -152
     - 370
     - ``u_merge/u_stream_b/head_select_q[2]`` to ``u_merge/u_stream_a/cur_q[108]``
   * - top level
     - 118
     - 680
     - ``u_dma/u_rd/u_skid.read_ptr_q`` to ``prdata[0]``
   * - whole design, layout estimate
     - -40
     -
     -

Clock attempts
--------------

The clock of 384 MHz is missed at 16 PEs after five attempts with changes of microarchitecture (``make synth``). The layout estimate was -99 ps before the first attempt, -67 ps after the first, -46 ps after the second and the third, -34 ps after the fourth and -35 ps after the fifth. On the final RTL, after the structural splits of fire, the command processor's sequencer, the pointer reader and the scatter, it is -40 ps. Four units are short with area-based wire loads: the DMA at -262 ps, the merge at -152 ps, the command processor at -74 ps and fire at -48 ps (worst paths in the table of section Synthesis per unit). The command processor's path runs from the descriptor register into the tile walker's bottom row, logic that the last changes did not touch, and it is met by 607 ps with cells alone. Synthesis gives area back on paths until the estimate is just met, so such a path can move between runs. No sixth attempt was made before the release.

The third and fourth attempts made these changes:

- the event unpacker's 32-bit rank count was split into two 16-bit stages, and its beat is registered before the packets are classified,
- the merge stream got one-hot copies of its slot, and the rescaler 17x5 partial products,
- the requantizer's products are built from 16x4 parts,
- the accumulator's sums are registered at each fire lane's input, the layer flags are copied into every lane, and the bias add and the max-pool compare are in separate stages,
- every PE and the hazard unit got a registered flush copy of their own,
- the scatter got a stage that reads its region's state ahead.

The fifth took fire's read issue off the sweep's position arithmetic. The sweep now counts the step's row modulo 3 in a register of its own, which removed the -411 ps path that the row release had added. It also built the depthwise dispatcher's counts over the PEs as sums of masked terms, and the dispatcher went from 85 to 139 ps.

None of the paths that remain is a logic-depth problem. Every "cells only" miss (dispatcher -1,102 ps, stager -764 ps, scratchpad -724 ps, DMA -704 ps, fire -419 ps) starts at the command processor's flush register ``flush_wstage_q``, whose net reaches thousands of flops across kept module borders, which synthesis does not buffer. The scratchpad's worst path with wire loads starts at fire's ring size register (``u_fire/u_setup/ring_banks_log2``), another net of high fanout. Fire's own runs inside the compaction's merge, from its stage-4 winner to its output window (-48 ps). The DMA's path runs inside the pointer reader, from its entry hit register into the position of the kept entries. The merge's path is the select of one stream's head into the other's, and is short with cells only (370 ps). The whole design's estimate is set by a path of a few gates across the border of kept modules (fire's store records into the DMA, -29 ps on the latest reported path). Layout buffers such nets, and the 2-PE layout of the final RTL meets setup at both corners (section Layout). That layout has 2 of the 16 PEs, so it does not show the full array's figure.

Layout
------

Layout at 2 PEs meets every figure on the final RTL (``make pnr``). It ran flat through detailed route, the 2-PE synthesis included, in 14.5 minutes with 17.3 GB at the peak (detailed route). Every one of its 1,452,521 nets was routed with no router DRC violation. Setup is met at WC by 157.3 ps (inside the merge unit's pooling sums, from the forwarding select to the write buffer) and at BC by 951.3 ps (from ``paddr`` to ``prdata``). Hold is met at WC by 41.7 ps (a scratchpad macro's read data into its return register) and at BC by 20.4 ps (between two registers of the merge counters). The core is 605,670 um2 at 45.6 % utilization, with standard cells of 185,085 um2 and 36 macros of 90,780 um2. Once the flow ends, the target deletes the stage databases before the final one, which took over 20 GB.

The constraints are those of the third attempt, the first to meet every figure. The ports are now timed from the clock's arrival at one of our own flops (the design notes, section Timing constraints), so their external edge follows the clock tree at each corner. The second attempt timed them against a virtual clock whose one source latency (600 ps) stood for the tree's insertion delay at WC. The tree reached the flops 369 to 402 ps after the root at BC, so outputs launched there were checked against an edge some 200 ps late, and hold at BC missed at the output ports by 72.1 ps (total -11,354.9 ps). The first attempt, on the RTL before the row release of accumulator halves and the pointer entry ring, timed the ports from the clock root. It missed setup at WC by 101.9 ps and hold by 34.2 ps at WC and 6.4 ps at BC. The hold margin of 40 ps in the last repair and the core utilization of 40 % in ``syn/pnr/config.mk`` date from then.

Equivalence summary
-------------------

Three runs prove the netlists of the final RTL. Each writes the reference of every kept module from the top elaborated at the run's size, and only the checker's pass counts.

- ``make equiv`` on the 16-PE netlist of ``make synth`` (``EQUIV_JOBS=3``, ``EQUIV_WALL=1500``): the top and all 50 kept modules are equivalent, ``cmb_cmdproc`` the longest at 251 s and 4.3 GB. The scatter took 71 s with its 16 banks as boxes, and the bank module 3 s.
- ``make equiv NUM_PE=2 EQUIV_NETLIST=build/pnr_pe2/synth/cmb_top.v``, on the netlist that the layout of section Layout started from: the top and all 50 kept modules are equivalent, ``cmb_cmdproc`` the longest at 340 s and 3.9 GB.
- ``make equiv-routed``, the routed netlist of that layout against that synthesis netlist, register by register: equivalent in 20 s at 2.9 GB.

While the region state of the scatter's 16 banks was part of one module, its proof at 16 PEs ended undecided in three settings, the longest with a budget of 3,701 s, although the same module at 2 PEs was proved in under a minute. The per-bank logic (region counts and pointers, carry RAM, join registers and output word) is now a module of its own (``cmb_dma_scatter_bank``), proved once for its 16 places, and the rest of the scatter is proved with those as boxes.

Every register that the reset probe of the equivalence flow listed as shown at a port without a reset is read only under a valid bit or state that has a reset. The design notes, section Reset and flush, give the qualifier of each. A known-value assertion in the unit's checker fails a four-state run in which such a read sees a power-up value, and the ten four-state top-level cases of ``make top`` run with these assertions on.


Mutant table notes
------------------

The mutant table holds 103 rows. Row m97 left it because its line is gone, since the FC stager's pointer read now waits for an entry read that has not been granted. Row m14 left it because its line is gone, since the pointer reader's consumer changed when its entry halves became a ring. Row m110 left it earlier for the same reason, because the event loader's drain test was rewritten when the input buffer writer began to hold an offered word through a stop.

Forty-five of the rows had been retired by earlier draws while their text was still in their files (a moved, re-indented or joined line, or text that stood on several lines), and are back on the lines that now do their jobs. The draw now follows a row's line through the history of its file.

Four rows change only a reset value that is never read (m31, m69, m90, m113). Tests cannot catch them, so each is proved equivalent by its miter instead of waived.

Rows m03 and m39 are the same fault on the same line. So are m17 and m92, since the unpacker's 32-bit prefix loop, m92's line, became two 16-bit stages and the draw moved the row onto m17's line.

Thirteen DMA rows name a top-level case in place of ``unit-dma``, because the case catches them in about 30 s of processor time against 178 s, as earlier rows' targets were changed.

Tested features in detail
-------------------------

The README lists the features in brief. In full, these work today:

- The command ring with LAYER, MERGE, BARRIER and INTERRUPT commands, the APB register file, the interrupt, abort, and error halt with CLEAR.
- Every descriptor check of the specification, in table order.
- CONV layers of 3x3, and of 5x5 and 7x7 as 3x3 passes, stride 1 and 2, with padding, carry and halo tiling, several column strips with halo bands and joined strips, filter groups and output-channel slices.
- PW (1x1) layers, stride 1 and 2, with E groups of G PEs issuing up to four events per cycle, and several output-channel slices.
- Depthwise 3x3 layers, stride 1 and 2, with one event stream per PE (16 events per cycle), the event loader's scatter into the per-PE event banks, carry and halo tiling and output-channel slices. A tile's streams start as soon as its load is taken and read only words already written. A layer of several slices gives each slice its own region of every per-PE bank, so that a slice's streams read only its own events.
- Fully connected layers with index-tagged weights and per-neuron requantization.
- INT4 weights in CONV, PW, depthwise (two filter groups of a slice share a word) and FC layers (27 ten-bit entries per word).
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Fused 2x2 and 3x3 stride-2 pooling, max and average, after CONV, PW and depthwise layers.
- Row-major and channel-major output lists, event list loads through the tile pointer table, and stores with pointer entries. The store engine reads two ring words per cycle and writes one AXI beat per cycle.
- Dense HWC input through the ingest unit (a first layer's camera frame), at one 16-byte beat per cycle whatever its zero bytes.
- MERGE commands for the residual add of two event lists and for global average pooling to events or to a dense vector, with two sets of input buffers, so that one storage tile merges while the next loads. Global average pooling adds the events of a run that fall in one word of sums in one cycle, so it reads more than two events per cycle on the benchmark network.
- Streamed weights in CONV and PW layers with halo tiling. The weight blocks of a range of input channels alternate between the two sub-banks for every work unit, only events whose block is resident are issued, and each block loads while the block before it is dispatched.
- Read-ahead of the next command while a layer runs, covering its slot, its descriptor and check, and, when the two layers use different weight sub-banks, its weights and parameters. Errors found while reading ahead are reported when that command starts, as if found then. A layer's input is never read before the commands ahead of it complete, as the specification requires, so the first input tile is loaded beside the weights within the layer only.
- The reduced array of 2 PEs, built for layout and the proofs, runs depthwise, CONV, PW, FC and MERGE layers, with slices, filter groups and the FC neuron mapping that follow the PE count (``make top-pe2``).
- Per-layer cycle, event, MAC and stall counters in every mode, including the cycles a streamed layer waits for a weight block (``CNT_STALL_BLOCK``).
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job. A stopped dense store finishes its issued bursts itself, with ``WSTRB`` low where its producer has stopped.
- The benchmark scene network, one 640x480 camera frame through 18 commands in one ring, with every list checked against the model.

Depthwise layers on dense input are refused by the descriptor check with ``ERR_DESC_MODE``, so they never run wrongly.

Known issues in detail
----------------------

The miss of the clock is described in section Clock attempts, and the empty coverage bins in section Coverage per unit.

Weight words of CONV and PW layers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor check compares a depthwise layer's ``weight_words`` and ``param_words`` with the words that its slices and groups read, as the specification's section Weights and parameters requires, but the specification asks for no such comparison in CONV and PW layers, and the block makes none. A CONV layer reads ``slices * G9 * P * in_c`` words (with ``ceil(in_c / 2)`` for INT4) and a PW layer ``slices * in_c`` words per block, so a descriptor whose ``weight_words`` is shorter than its own image reads the words after it, parameter words among them, as weights. Only such an inconsistent descriptor reaches it, and no case covers it.

Depthwise target at 256 channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The depthwise cycle target at 256 channels is missed after four attempts, by 2 % (``top-target_dw_c256``, 14,370 against 14,088 cycles, listed in ``TOP_KNOWN``). The target cases print a per-tile timeline (``TIMELINE`` lines in the case log).

The third attempt cut the depthwise weight image to the groups that exist and kept the pointer entries read ahead across storage strips. The fourth made two changes:

- An accumulator half is released row by row under carry tiling, so that a tile's spill events enter rows 0 and 1 of the next tile's half once fire has read and cleared them. Their wait fell from about 350 to about 80 cycles per tile at 64 channels.
- The pointer reader's two entry halves became a ring, so that the next tile's entries, or the next strip's first ones, are read while the current tile's events still arrive. No load after the first waits for a pointer read, and each entry is read once.

Those two changes met the targets at 64 channels (13,065) and at stride 2 (13,387). At 256 channels the tiles after the first take 611 cycles against a bound of 695 on average, bound by the read channel, but the first tile takes 2,739 cycles, because the command fetch, the weight and parameter images and the first tile's 1,048 beats share the read channel before the first fire. The first tile of the second strip waits about 250 cycles for its first event beat. Its load can start only when the tile two before it frees its input buffer, and the tile between them has no events to keep the read channel busy.

Depthwise target on other layers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The depthwise bound depends on the input events alone, but a layer also has to read its input list and write its output list over the 16-byte AXI port. Four more layers are measured against it, each with half of its input codes nonzero, carry tiling and a ring of two output rows of a slice, and all four miss it (``TOP_KNOWN``). Each case's log gives the layer's floors on the two channels from the model, and the table gives them in beats.

.. list-table::
   :header-rows: 1

   * - case
     - cycles
     - bound
     - read floor
     - write floor
     - what limits it
   * - ``target_dw_dense``
     - 18,889
     - 13,226
     - 10,067
     - 15,738
     - the write channel. The output list alone needs more beats than the bound has cycles, so no design on this port meets it.
   * - ``target_dw_p30``
     - 15,279
     - 13,235
     - 10,081
     - 12,529
     - the write channel after the first tile. Fire starts once the first tile's input rows are loaded, and a row is stored once it is whole in the ring, so the first write beat comes about 1,200 cycles after the start at one cycle of memory latency, and the write floor then leaves no room.
   * - ``target_dw_c16_s2``
     - 5,140
     - 3,364
     - 3,499
     - 916
     - the read channel. At 16 channels a packet carries 8 values on average for 8 bytes of header and mask, so the input list alone needs more beats than the bound has cycles.
   * - ``target_dw_84_c16_s2``
     - 10,004
     - 8,422
     - 7,827
     - 1,967
     - the read channel, with 8,754 cycles of ``CNT_STALL_INPUT``. The first input beat arrives at cycle 833 under the memory latencies of the target cases, and the loads of later tiles do not cover their latency.

The changes weighed for them were a second requantizer per fire lane in depthwise mode, an earlier start of the event loader on the next tile, and a scatter that takes the next tile while it writes the last words of the one before. Runs at one cycle of memory latency showed that the requantizer does not limit any of the four, because the two 64-channel layers are bound by the write channel and at 16 channels fire reads one accumulator word per PE and cycle. The earlier start gains about one cycle per tile. The scatter change would gain about 90 cycles in the 84x84 layer, which at one cycle of latency misses by about 20, but it changes the scatter's start, stop and overflow rules, and it was not made. With those runs, the 84x84 layer met its bound with a ring of two banks (8,382 against 8,431) and missed it with one (8,450), because fire's two ring writes and the store's reads then share one bank port. Under the target cases' memory it misses with either ring.

Row release of accumulator halves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice of the accumulator has one read port per half, so fire pauses its reads of banks 0 to 5 (rows 0 and 1 modulo 3) while spill updates are in flight into the half that it reads, and only rows 0 and 1 are taken early. Tiles of 3 rows, as in ``top-target_dw``, never pause, but fire of a taller tile waits for the spill updates at its rows 3, 4, 6, 7 and on. An event that reaches row 2 or below of a half under fire, which the sequencer's order of tile jobs never issues, waits for the whole release. A 2x2 pooled tile with an odd row or column count keeps the whole release, because fire never reads its last conv row or column. CONV layers under carry tiling keep it too, since only the depthwise streams enter a half under fire.

Pointer reader entry ring
~~~~~~~~~~~~~~~~~~~~~~~~~

The pointer reader's entry ring has three weaknesses found by reading it, none seen to fail a case:

- A read-ahead of entries not yet issued when a layer's last load completes can still go out after it, so an error on it would be reported late.
- When a load runs on into a strip's last chunk, no half is left free for the next strip, whose first load then waits for its own entry read (seen in ``top-time_dw_c960``).
- Entries kept across commands are dropped when a command fetch is taken with no load in flight, so keeping them safe relies on every command's slot being fetched through the DMA before its first load.

Depthwise layers of several slices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A depthwise layer of several slices reads only its own slice's region. ``top-time_dw_c960`` fell from 23,963 to 18,180 cycles once its tiles took their pointer entries from those read ahead, and its streams still wait for input words in most of its cycles. The regions are ``floor(128 / S)`` words of a bank half for S slices, so with three slices or more the depthwise tiling rule leaves a stride-1 layer only one-column strips, which the strip check refuses. The widest depthwise layer of stride 1 that can be tiled has 1,152 channels (1,360 with the single region before). The per-region partial words of the event loader are about 28,700 flops.

Throughput margins
~~~~~~~~~~~~~~~~~~

The benchmark network meets its sustained utilization target by a thin margin. The stem, a 3x3 stride-2 layer on one input channel, still takes 14 % of the frame for 1 % of the work at about one event per cycle. The resident 1x1 layers reach 62 % to 85 % of their peak, and the streamed projection 48 %, waiting 5,812 of its cycles for weight blocks. ``top-target_network`` ran for 142 s in the simulator in the last run of ``make top-long`` and takes about an hour in the coverage build, so it stands in ``TOP_LONG``, outside ``make top``, and is run by its own target for the README and by ``make top-long``.

The 1x1 target is met by a small margin. Its start-up (about 1,760 cycles) is bound by the read channel, and fire's ring takes at most 16 events per cycle. Dispatch of a CONV, PW or FC layer still waits for its whole first input tile and weight load.

A streamed layer reloads every block for every work unit, so it is paced by the weight loads (``top-st_conv_256`` waits 30,199 of its 101,620 cycles for blocks, by ``CNT_STALL_BLOCK``). Nothing is read ahead while a streamed layer runs.

Formal proofs
~~~~~~~~~~~~~

The event store port's proof closes by induction with its in-flight limit set to 4 bursts, which the bounded part reaches. At the real limit of 16 the induction did not finish within 400 s.

The proof that the issue pipelines write only into free halves is full for CONV, PW and FC. In depthwise mode (``formal-hazard_issue_dw``, 2 PEs, one slice, tiles of up to 6 x 6 outputs) it is bounded to 20 cycles, with the streams' event words and the end of each load left free. PDR had not finished after 40 minutes on the streams as they are, nor after 50 minutes with those cuts, and k-induction to depth 12 with the helper invariant that a busy half has the token bit of every PE set failed its induction step.

Under the row release the proof allows a target into a busy half only below fire's count of cleared rows, and there only in rows 0 and 1, with the row taken modulo 3 from the target's bank. The whole row, taken from the word, made the bound run past 200 s at 17 of its 20 cycles, so the dispatcher's bound checker checks the whole row in every simulation. The bound of 20 cycles takes 216 s, so the proof has a time limit of 900 s of its own.

A stream that holds an event back from a busy half and one whose event enters a half under fire are both reached at cycle 12 (the proof's covers, run in cover mode on a copy). A copy of the stream that lets events in once fire has cleared one row fails the bound at cycle 12. The same property is a concurrent assertion of the dispatcher's bound checker in every simulation.

DMA stop and flush
~~~~~~~~~~~~~~~~~~

The read port of the DMA still withdraws the beat that it offers to an engine when a stop rises. The weight loader, the dense loader and the event loader's unpacker take no beat while the stop is high, and the flush waits for every burst in flight to drain through the read port, so a held beat would block the flush. No beat is lost to a job that goes on, because every job that could take it fails. The command fetch offers its run to its burst former without regard to the stop and withdraws it if the stop rises in the cycle of the offer, in which the burst former takes nothing. The weight write, the burst formers' read requests and the row runs of the pointer reader, the dense loader and the weight loader hold an offered valid through a stop until it is taken or flushed.

The layer sequencer sees a DMA error a few cycles after the DMA shows it, so a depthwise tile whose load fails may still get its tile job (4 cycles after the error in ``unit-cmdproc``, scenario ``dw``, seed 1 of the coverage build). The flush that follows drops it, and the unit test checks that no tile job follows the flush.

If a stop is released without a flush while a stopped job's reads are outstanding, the DMA does not return to idle. The command processor always flushes before it releases the stop, so no top-level case can reach it.

Carry cases
~~~~~~~~~~~

The carry cases (``carry_*`` and ``pe2_carry_*``) place dense input rows so that updates reach a half while the tile before it is fired, and they check the output list, pointer table and counters only. Whether an update did meet a fire shows only in the ``TIMELINE`` lines of each unit that each depthwise case prints, and most of them show the next tile's updates meeting the half under fire, but nothing judges them. The two CONV carry cases print none. A release that is wrong only in a timing these shapes do not reach would pass them.

The proof of the depthwise issue pipelines takes the row modulo 3 from the target's bank, while the dispatcher's checker takes the whole row in every simulation.

Layers back to back never overlap there (``top-carry_layers_three`` shows the second layer's first load taken after the first layer's last fire), because a layer's input is read only once the command before it has completed. The rule that an update of another layer waits for the whole fire therefore cannot be reached from the ports.

Testbench limits
~~~~~~~~~~~~~~~~

- The top-level cases start from a random two-state value, so the known-value checks of unreset registers act there only in the ten cases that ``make top`` runs again in four states from X (``x_<case>``, listed in ``TOP_X_CASES``).
- The testbench cannot see a command's completion at the ports, so the prefetch order checks compare against the last write response, and the CNT_CYCLES window of a command read ahead is loose (up to about 2,300 cycles wide).
- In the read-ahead chains (``ahead_chain_`` cases) the stale pointer tables change the outputs only when a layer reads an entry before the layer that writes it has written it. A read between that write and the writer's last write response is caught by the order check alone.
- The read-ahead error cases under slow reads (``top-ahead_ptr_error_in_flight``, ``top-ahead_packet_error_strip_end``, ``top-ahead_error_then_chain``, ``top-ahead_error_table_rewrite``) keep bursts in flight by read latencies of 120 to 200 cycles, and the testbench does not check that a read was outstanding when the error response was given. The abort cases wait for two outstanding reads before they abort.
- The top-level cases other than the ``lsb_`` cases scale requantization to the spread of each layer's sums, so only the ``lsb_`` cases are shown to see a one-LSB change of every weight.
- ``top-target_ingest`` checks the cycles in which RREADY is held low while a dense beat is offered, not the span from the first to the last beat, because the testbench's memory does not always offer the beats back to back. Its first tile load took 684 cycles for 360 beats with RREADY never held low.
- The top-level testbench takes the array size from its parameter and does not check it against the size a case was written for, so a 2-PE case run on the 16-PE top (or the reverse) fails against the model rather than with a plain message.
- The command processor checker counts a done that arrives in the cycle of a take as closing its job (``a_two_stores``, ``a_two_event_loads``, ``a_one_dma_job_per_kind``), as the DMA frees an engine's room when the done leaves. The layer sequencer's event loads and stores and the merge sequencer's stores can be taken in that cycle (``unit-cmdproc``, scenario ``take_at_done``, requires it to be reached), but always with at most one other job of the kind open, so no test tells that rule from the stricter one before it.
- The top-level cases of the scratchpad request holds (``gap_dense_hold``, ``gap_events_hold``, ``int4_fc_param_load`` and ``int4_fc_param_load_dense``) failed on the design before the fix only with the model seeds they use, found by a search over seeds. After the fix they show that no request is withdrawn and that the outputs match, and a later change of timing could keep them from reaching the clash at all. The unit cases ``gap_bank_clash`` and ``fc_refused`` force the clash by their bank models.
- The block offers no AXI transfer in the first cycle after a reset, because it is disabled with an empty ring until software programs it. ``top-reset_one_cycle`` reads a register over APB in that cycle and checks that the first AXI request after the reset is the ring fetch, about 50 cycles later.
- The merge unit's write port gives output ring writes priority over pooling sum writes, so a sum write that waits for its grant would be replaced if a ring write came up. The command sequencing never runs the two in one job, and the scratchpad checker's ``a_hold`` on that port covers it at the top level, but no unit checker states it.
- Checker properties qualified by ``disable iff`` on the flush, which look a cycle back, were read and left as they are, because a flush returns the signals of their antecedents to reset values. No case runs a flush of one cycle against them apart from the flushes the block makes itself.

Long cases outside the test command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The six longest measured cases after the 3x3 and 1x1 targets (``target_network``, ``pf_target_56x56_chain``, ``pf_target_pw_64x160_chain``, ``target_reads_strips``, ``target_ingest`` and ``target_merge``) stand in ``TOP_LONG``, so they run in neither ``make top`` nor ``make coverage``, and ``make top-long`` runs them. With them these checks leave the test command:

- the 3x3 and 1x1 utilization targets after another layer,
- the read ratio of three strips,
- the ingest's RREADY limit and the merge's input rate,
- the comparison of those six cases' output lists, pointer tables, registers and counters with the model, in the simulator and in the coverage build.

The 3x3 and 1x1 targets alone (``target_56x56``, ``target_pw_64x160``) run in ``make top``, so the test command fails when either utilization or read ratio misses, but coverage leaves them out (``COVERAGE_LEAVE_OUT`` of ``dv/coverage/coverage.mk``) for its run time. The depthwise targets, ``time_dw_c960`` and the read ratios of the read-ahead cases stay in ``make top`` too. The longest cases start first in the simulator and in coverage (``TOP_FIRST`` of ``dv/tests/top.mk``), so that neither phase ends on one long case. The coverage runs still start only when the tests end, because they read the case folders that the tests write. The ring cases that draw the coverage crosses (``random_setting_1`` to ``8`` above all) are the longest cases of both the simulator and the coverage build, and they stay in both.

Limits of sizes and modes
~~~~~~~~~~~~~~~~~~~~~~~~~

- Depthwise layers on dense input are refused, because the dense path does not scatter.
- The FC neuron limits (``28 * 36N`` with INT8 weights, ``16 * 36N`` with INT4) act only in the reduced array. At 16 PEs they are 16,128 and 9,216, and ``out_c`` above 4,096 is refused first with the same ``ERR_DESC_SHAPE``.
- A residual add holds at most 8,192 events per list of a storage tile (16,384 in global average pooling), because the two input buffer sets share the merge banks. A larger storage tile stops the merge with ``ERR_IBUF_OVERFLOW``, as the specification says (``top-merge_ibuf_overflow``).
- Dense ingest takes one beat per cycle only with an input buffer of at least two banks.
