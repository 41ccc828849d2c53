# Comber-NPU

Comber-NPU is an event-driven sparse convolution accelerator for a smart-glasses vision SoC. It reads and multiplies only the nonzero activations of a layer: each nonzero activation is an event that is applied at once to every weight that needs it, and the products accumulate in partial sums local to each of the 16 PEs (576 INT8 multipliers). When a tile is complete, fire applies bias, requantization, the activation and pooling and writes only the nonzero outputs, already as the next layer's event list. The block has an AXI4 manager (128-bit data, 40-bit addresses), an APB4 register file and one level interrupt, and runs on one clock of 384 MHz.

```
             APB4                                   AXI4 manager
              |                                          |
     +--------v---------+   jobs    +--------------------v-------------------+
     | command processor|---------->| DMA: command and descriptor reads,     |
     | registers, ring, |<----------| weight loads, event list loads and     |
     | tile and merge   |  status   | scatter, dense loads and stores, event |
     | sequencers       |           | list stores with pointer entries       |
     +--------+---------+           +---+---------+------------+--------^----+
              |                         | events  | dense      | ring   |
              |                         |  +------v------+     |        |
              |                         |  | dense ingest|     |        |
              |                         |  +------+------+     |        |
              |         +---------------v---------v------------v--------+----+
              |         | scratchpad: 28 event banks, 16 weight banks         |
              |         +----+----------------+---------+----------^------^---+
              v              | events         | weights | events   |      | events
        +-----------+   +----v-------+  +-----v-------+ |     +----+----+ +-+-----+
        | tile jobs |-->| dispatcher |->| weight      | +---->| merge   | | fire  |
        +-----------+   | + hazards  |  | stager      |       +---------+ +---^---+
                        +------------+  +-----+-------+                       | sums
                        +---------------------v-------------------------------+---+
                        | PE array: 16 PEs x 4 lanes x 9 multipliers              |
                        | accumulator banks: per PE 2 halves x 9 banks            |
                        +---------------------------------------------------------+
```

The interface specification (`doc/interface.rst`) defines the ports, registers, command ring, layer and merge descriptors, DRAM formats, arithmetic and errors. The C register header is `sw/include/cmb_regs.h`. The design review table is `doc/design_review.rst`, and the microarchitecture notes (units, pipelines, hazards, reset and timing constraints) are `doc/design.rst`.

## What works today

- The command ring with LAYER, MERGE, BARRIER and INTERRUPT commands, the APB register file, the interrupt, abort, and error halt with CLEAR.
- Every descriptor check of the specification, in table order.
- CONV layers: 3x3, and 5x5 and 7x7 as 3x3 passes, stride 1 and 2, padding, carry and halo tiling, several column strips with halo bands and joined strips, filter groups and output-channel slices.
- PW (1x1) layers, stride 1 and 2, with E groups of G PEs issuing up to four events per cycle, and several output-channel slices.
- Depthwise 3x3 layers, stride 1 and 2, with one event stream per PE (16 events per cycle), the event loader's scatter into the per-PE event banks, carry and halo tiling and output-channel slices. A tile's streams start as soon as its load is taken and read only words already written. A layer of several slices gives each slice its own region of every per-PE bank, so that a slice's streams read only its own events.
- Fully connected layers with index-tagged weights and per-neuron requantization.
- INT4 weights in CONV, PW, depthwise (two filter groups of a slice share a word) and FC layers (27 ten-bit entries per word).
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Fused 2x2 and 3x3 stride-2 pooling, max and average, after CONV, PW and depthwise layers.
- Row-major and channel-major output lists, event list loads through the tile pointer table, stores with pointer entries. The store engine reads two ring words per cycle and writes one AXI beat per cycle.
- Dense HWC input through the ingest unit (a first layer's camera frame), at one 16-byte beat per cycle whatever its zero bytes.
- MERGE: residual add of two event lists and global average pooling to events or to a dense vector, with two sets of input buffers, so that one storage tile merges while the next loads. Global average pooling adds the events of a run that fall in one word of sums in one cycle, so it reads more than two events per cycle on the benchmark network.
- Streamed weights in CONV and PW layers with halo tiling: weight blocks of a range of input channels alternate between the two sub-banks for every work unit, only events whose block is resident are issued, and each block loads while the block before it is dispatched.
- Read-ahead of the next command while a layer runs: its slot, its descriptor and check, and, when the two layers use different weight sub-banks, its weights and parameters. Errors found while reading ahead are reported when that command starts, as if found then. A layer's input is never read before the commands ahead of it complete, as the specification requires, so the first input tile is loaded beside the weights within the layer only.
- The reduced array of 2 PEs, built for layout and the proofs, runs depthwise, CONV, PW and MERGE layers and FC layers of up to 8 neurons, with slices and filter groups that follow the PE count (`make top-pe2`).
- Per-layer cycle, event, MAC and stall counters in every mode, including the cycles a streamed layer waits for a weight block (`CNT_STALL_BLOCK`).
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job. A stopped dense store finishes its issued bursts itself, with `WSTRB` low where its producer has stopped.
- A benchmark scene network (`doc/network.rst`): one 640x480 camera frame through 18 commands in one ring, every list checked against the model.

Depthwise layers on dense input are refused by the descriptor check with `ERR_DESC_MODE`, so they never run wrongly (see Known issues).

## Building and testing

The test command is

```
make -j "$(nproc)" lint elab test mutants coverage
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. The tools and their versions, and which tool runs each step, are listed in `tools/README.rst`. The command runs under one pool of job slots, one per core: the Verilator builds of coverage start at once beside the simulator, the mutants and the coverage runs start when the tests end and share the slots, and `.ci/run` prints the begin, end and wall time of each phase. A run of `.ci/run` with an empty HOME on an otherwise quiet 8-core machine, from a clean clone of the final RTL, passed in 27.1 minutes (1,623 s, 209 minutes of processor time): lint, elab, the unit tests, the model, the proofs and the 387 top-level runs (27 of them at 2 PEs) 14.0 minutes (the coverage builds, 12.6 minutes, ran beside them), then the 104 mutants in 8.3 minutes and the 450 coverage runs and report in 13.1 minutes, side by side.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at 16 and at 2 PEs, waivers with reasons in `rtl/lint.vlt` |
| `make elab` | synthesis lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make unit` | unit testbenches of the scratchpad, command processor, DMA, store, dispatcher (also in depthwise mode, there at 16 and at 2 PEs), accumulator, stager, FC entry streams, fire, merge and ingest (the PE-array units also at 2 PEs, and most from a random start state) |
| `make model` | the reference model's own tests, including the cross-check of CONV, PW, FC and INT4 FC against onnxruntime ConvInteger and MatMulInteger and NumPy, and the check that the one-LSB cases see every weight |
| `make top` | top-level cases against the reference model (`top-regress`: every case of `dv/tests/top.mk` but the known failures of `TOP_KNOWN` and the long cases of `TOP_LONG`, each from a random two-state start, and the ten cases of `TOP_X_CASES` again in four states from X as `x_<case>`, so that the known-value assertions act), and the cases of the reduced array (`top-pe2`: depthwise layers, carry release and pointer read-ahead cases, and one CONV, PW, FC and MERGE case, written by the model for 2 PEs and run on the top built at that size, but the known failure `pe2_fc_20`) |
| `make top-all` | every top-level case, the known failures and long cases included |
| `make top-target_56x56` and the other `top-target_*` | the measured targets below, each failing when its figure misses the target |
| `make top-long` | the long cases of `TOP_LONG`, outside the test command: the benchmark network, the 3x3 and 1x1 targets alone and after another layer, the read ratio of three strips, dense ingest and the merge, each against the model and failing when its figure misses its target |
| `make formal` | 15 proofs in SymbiYosys at small sizes (accumulator slice, half interlocks, the issue pipelines into free halves in CONV, PW and FC and, bounded, in depthwise mode, FIFO, arbiter, APB registers, the DMA's read port, burst former and both write ports), each also a simulator assertion in a bound checker. An undecided proof fails. Part of `make test`. |
| `make mutants` | the 104 deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy against the test named in its row (`dv/mutants/draw.py` draws the rows). The four rows of `dv/mutants/equivalent.tsv` run a SymbiYosys proof instead (`dv/mutants/prove.py`): a miter of the unchanged module and its faulty copy, from one shared power-up state through reset, must show every output equal in every later cycle. |
| `make coverage` | line and branch coverage of the design files in Verilator over every top-level case but the long cases of `TOP_LONG` (the benchmark network's full frame and seven measured targets) and the carry release and pointer read-ahead cases (`TOP_CARRY_CASES`, `TOP_AHEAD`, left out for the test command's run time), and every unit testbench, with the thresholds of the results table per unit and in all, the exclusions of `dv/coverage/exclusions.txt`, known misses in `dv/coverage/known.txt` (none), and a functional coverage report whose empty bins are listed with their reasons from `dv/coverage/bins.txt`. Part of the test command. |
| `make synth` | hierarchical synthesis of the whole design at the slow corner with area and slack per unit, the PE and the accumulator slice built once (`make synth NUM_PE=2` for the reduced array) |
| `make gate` | one small case each of CONV, PW, depthwise, FC and MERGE on the netlist of the last `make synth`, with the kit's cell models and no timing, from X: the testbench sets no register, only `rst_n` brings the netlist to a known state, every control output must be known from the second clock edge of reset on, and each case must pass against the model as in RTL. Outside the test command. |
| `make gate-routed` | the same on the routed netlist of `make pnr` at 2 PEs, with cases that the model writes for that size (`pe2_conv`, `pe2_pw`, `pe2_dw_s1_carry`, `pe2_fc` of 8 neurons and `pe2_merge`). The target fails when the netlist is missing, older than the RTL or not of 2 PEs, or when a cell in it has no model (tap, fill and decap cells are modelled as empty). `GATE_ROUTED_NETLIST` names another 2-PE netlist. Outside the test command. |
| `make pnr` | layout with the stock flow on ASAP7 from `syn/pnr/config.mk` and `syn/cmb_top.sdc`, at 2 PEs by default (`PNR_NUM_PE`), through detailed route, with `syn/pnr_report.py` printing setup and hold slack at both corners, area, utilization, macros and router DRC count. Outside the test command. |
| `make equiv` | the synthesized netlist proved equal to the RTL module by module, the DMA, fire, dispatcher, merge and stager submodule by submodule with their parents' stitching, outside the test command |
| `make top-verilator` | builds the top-level testbench in Verilator (`top-verilator-all` runs every case there) |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| multiplier utilization, 56x56 64-to-64 3x3 stride 1, 50 % sparsity | at least 80 % | 92.6 % | `make top-target_56x56` |
| the same layer run after another layer, with its weights read ahead, from its own counters | at least 80 % | 93.3 % | `make top-pf_target_56x56_chain` |
| multiplier utilization, 56x56 64-to-160 1x1, E = 3, G = 5, 50 % sparsity | at least 75 % | 75.1 % | `make top-target_pw_64x160` |
| the same layer run after another layer, with its weights read ahead | at least 75 % | 75.8 % | `make top-pf_target_pw_64x160_chain` |
| depthwise 3x3 56x56, 64 channels, stride 1: layer cycles against the sum of 1.2 x events / 16 + 300 per tile | at most 13,231 | 13,065, worst tile 636 against 703 | `make top-target_dw` |
| the same at stride 2, tiles by the depthwise tiling rule | at most 13,624 | 13,387, worst tile 853 against 715 | `make top-target_dw_s2` |
| the same with 16 channels | at most 7,568 | 6,100 | `make top-target_dw_c16` |
| the same, 28x28 with 256 channels | at most 14,088 | 14,370, worst tile 927 against 875 (missed after four attempts) | `make top-target_dw_c256` |
| depthwise 7x7 with 960 channels, cycles (a timing, not a target) | sum of tile bounds 17,271 (28 tiles by the depthwise tiling rule) | 18,180 | `make top-time_dw_c960` |
| benchmark scene network, one 640x480 frame (`doc/network.rst`): sustained multiplier utilization from the first command fetch to the last write response | at least 65 % | 65.1 % | `make top-target_network` |
| the same network, frame time | at most 1,600,000 cycles | 1,181,455 | `make top-target_network` |
| dense ingest, cycles in which RREADY is held low while a dense tile's beats are offered, worst tile load | at most 16 | 0 in every tile load | `make top-target_ingest` |
| merge, input events per cycle per stream, 56x56x64 residual add of two 50 % dense lists | at least 1.0 | 1.255 and 1.254 | `make top-target_merge` |
| global average pooling of the benchmark network (192 channels, 20x15), input events per cycle | at least 1.0, the merge's figure | 2.26 (28,802 events in 12,717 cycles) | `make top-target_network` |
| DRAM activation reads over input event bytes plus halo, 56x56 3x3 layer | at most 1.1 | 1.007 | `make top-target_56x56` |
| the same, 56x56 1x1 layer | at most 1.1 | 1.016 | `make top-target_pw_64x160` |
| the same, 3x3 layer of three column strips with halo bands | at most 1.1 | 1.063 | `make top-target_reads_strips` |
| dispatcher with hazard logic plus fire compaction, share of logic area at 16 PEs | at most 15 % | 3.24 % (dispatcher 2.78 %, fire compaction 0.46 %) | `make synth` |
| on-chip SRAM: 92 macros (512 KiB) and 1,032,192 accumulator flops (126 KiB) | 640 KiB | 638.0 KiB | `make synth` |
| logic area without macros at 16 PEs | | 840,030 um2 (PE array 640,885 um2), macros 176,121 um2 | `make synth` |
| worst setup slack at 384 MHz, slow corner, synthesis's layout estimate for the whole design | no negative slack | -35 ps (missed after five attempts) | `make synth` |
| formal proofs | every proof decided | 15 pass, 14 by induction or PDR; the event store port with its in-flight limit set to 4 bursts; the depthwise issue proof only bounded to 20 cycles (see Known issues) | `make formal` |
| mutants killed | every row, at most two waived | 100 killed, 4 proved equivalent (reset values that are never read), none waived | `make mutants` |
| gate-level cases on the 16-PE netlist from X (5,830,627 cells) | every case passes | 5 of 5 passed, as in RTL, in 393 s and at most 7.0 GB | `make gate` |
| gate-level cases on the routed 2-PE netlist from X (3,568,409 instances, 2,109,253 of them fill cells) | every case passes | 5 of 5 passed, as in RTL, in 5 to 47 s each and 2.0 minutes in all | `make gate-routed` |
| layout at 2 PEs, through detailed route | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every one of 1,421,488 nets routed, no router DRC violation; setup at WC +137.4 ps and at BC +792.5 ps, hold at WC +82.5 ps; hold at BC -72.1 ps (total -11,354.9 ps), at output ports only (missed after two attempts, see Known issues); core 605,670 um2 at 45.1 % utilization, standard cells 182,308 um2, 36 macros of 90,780 um2 | `make pnr` |
| line and branch coverage of the design, 450 runs | 95 % lines, 90 % branches, 90 % lines per unit | 99.7 % lines (6,821 of 6,841), 99.1 % branches (2,830 of 2,856); per unit at least 99.0 % lines and 98.3 % branches (table below) | `make coverage` |

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the weight load are included. The depthwise figures count the whole layer, DMA included, with a tile's events counted with their halo as the specification's section Counters defines them. The layer passes when its cycles are at most the sum of the per-tile limits. The depthwise tiles follow the specification's depthwise tiling rule, which sizes a tile for a fully nonzero input. The activation read ratio is defined in the specification's section DRAM activation reads. The read bytes are counted by the testbench's memory, and the bound comes from the reference model. The network's layer table was fixed before its first run and has not been changed since.

The mutant table holds 104 rows. Row m14 left it because its line is gone: the pointer reader's consumer changed when its entry halves became a ring. Row m110 left it earlier for the same reason: the event loader's drain test was rewritten when the input buffer writer began to hold an offered word through a stop. Forty-five of them had been retired by earlier draws while their text was still in their files (a moved, re-indented or joined line, or text that stood on several lines), and are back on the lines that now do their jobs. The draw now follows a row's line through the history of its file. Four rows change only a reset value that is never read (m31, m69, m90, m113). Tests cannot catch them, so each is proved equivalent by its miter instead of waived. Rows m03 and m39 are the same fault on the same line, and so are m17 and m92 since the unpacker's 32-bit prefix loop, m92's line, became two 16-bit stages and the draw moved the row onto m17's line. Thirteen DMA rows name a top-level case in place of `unit-dma`, because the case catches them in about 30 s of processor time against 178 s, as earlier rows' targets were changed.

Line and branch coverage per unit from `make coverage` (design files only, 12 exclusions in `dv/coverage/exclusions.txt`, each a state machine default that cannot be reached):

| unit | lines | branches |
|---|---|---|
| command processor | 99.3 % (1,408 of 1,418) | 98.4 % (683 of 694) |
| dispatcher | 99.0 % (755 of 763) | 98.3 % (355 of 361) |
| DMA with the store | 99.9 % (2,270 of 2,272) | 99.1 % (873 of 881) |
| fire | 100 % (1,172) | 100 % (457) |
| ingest | 100 % (151) | 100 % (71) |
| merge | 100 % (585) | 99.5 % (206 of 207) |
| PE array and accumulators | 100 % (160) | 100 % (58) |
| shared modules (FIFO, arbiter, RAM wrappers and the like) | 100 % (59) | 100 % (28) |
| scratchpad | 100 % (92) | 100 % (34) |
| stager | 100 % (169) | 100 % (65) |

`make synth` synthesizes the 16-PE design hierarchically: every unit keeps its ports, the PE (16 places) and the accumulator slice (576 places) are built once, and the submodules of the DMA, fire, the dispatcher (the depthwise streams included), the merge unit and the stager's per-PE part keep their ports too, so that equivalence can prove them one by one. The reset is cut from the timing before placement, because layout buffers and times it. On the final RTL the run took 14 minutes beside other jobs, with 3.2 GB at the peak of synthesis. Slack per unit with synthesis's area-based wire loads and with cells only, and the path behind the first:

| unit | slack (ps) | cells only (ps) | worst path with wire loads, start and end |
|---|---|---|---|
| command processor | 56 | 668 | `u_cmdproc/desc_q[5]` to `u_cmdproc/u_seq.bottom_q[16]` |
| DMA | -267 | -659 | `u_dma/u_rd/u_skid.read_ptr_q` to `u_dma/u_store/u_wr/region_left_q[7]` |
| scratchpad | 322 | -696 | `u_wstage/g_pe[12].u_pe/u_queue.read_ptr_q[0]` to a weight macro's address pin |
| dispatcher | 139 | -1,059 | `u_dispatch/u_fetch.u_words.read_ptr_q[0]` to `u_dispatch/u_seq/filters_left_q[12]` |
| stager | 257 | -716 | `u_wstage/g_pe[10].u_pe/u_queue.read_ptr_q[0]` to `u_wstage/g_pe[10].u_pe/out_slot_q[0]` |
| PE array | 353 | 668 | `u_slice/add_product_q[0]` to `u_slice/add_base_q[30]` of an accumulator slice |
| fire | -410 | -385 | `u_cmdproc/flush_fire_q` to `u_fire/u_setup/lane_chan_first[111]` |
| ingest | 310 | 800 | `u_ingest/pixel_log2_q[2]` to `u_ingest/lane_keep_q[12]` |
| merge | -149 | 329 | `u_merge/u_stream_b/head_select_q[1]` to `u_merge/u_stream_a/cur_q[3]` |
| top level | 111 | 687 | `u_dma/u_rd/u_skid.read_ptr_q` to `prdata[0]` |
| whole design, layout estimate | -35 | | |

## Release status

This block is not release 1.0. A release has every feature of the requirements, no known data corruption or hang and no negative slack, and these known issues below stand in the way:

- the clock of 384 MHz is missed at 16 PEs by synthesis's layout estimate (-35 ps),
- the 2-PE layout misses hold at BC at its output ports (-72.1 ps),
- the reduced array's FC layers above 8 neurons differ from the model,
- the descriptor check lets a depthwise layer read parameter words as kernels when its `weight_words` is too small,
- the routed netlist is not proved equal to the RTL, and the scatter's proof in `make equiv` is undecided.

## Known issues

- The clock of 384 MHz is missed at 16 PEs after five attempts with changes of microarchitecture (`make synth`): the layout estimate is -35 ps (-99 before the first attempt, -67 after the first, -46 after the second and the third, -34 after the fourth, -35 after the fifth), and three units are short with area-based wire loads, fire at -410 ps, the DMA at -267 ps and the merge at -149 ps (worst paths in the synthesis table above). The third and fourth attempts split the event unpacker's 32-bit rank count into two 16-bit stages and registered its beat before the packets are classified, gave the merge stream one-hot copies of its slot and the rescaler 17x5 partial products, built the requantizer's products from 16x4 parts, registered the accumulator's sums at each fire lane's input, copied the layer flags into every lane and put the bias add and the max-pool compare in separate stages, gave every PE and the hazard unit a registered flush copy of their own, and gave the scatter a stage that reads its region's state ahead. The fifth took fire's read issue off the sweep's position arithmetic (the sweep now counts the step's row modulo 3 in a register of its own, which removed the -411 ps path that the row release had added) and built the depthwise dispatcher's counts over the PEs as sums of masked terms (the dispatcher went from 85 to 139 ps). None of the three paths that remain is a logic-depth problem. Fire's and every "cells only" miss (dispatcher -1,059 ps, stager -716, scratchpad -696, DMA -659, fire -385) start at a flush register of the command processor (`flush_fire_q`, `flush_wstage_q`), whose net reaches thousands of flops across kept module borders, which synthesis does not buffer. The DMA's runs from the read port's skid pointer, which drives a large load, through gates of high fanout into the store's region count, and the merge's is the select of one stream's head into the other's, short with cells only (329 ps). The whole design's estimate is set by paths of a few gates across the borders of kept modules (the read port's error into the store's stop in the DMA, -35 ps). Layout buffers such nets, and in the 2-PE layout of the final RTL setup is met at WC by 137 ps, with the worst path from the APB address into the ring head register, but that layout has 2 of the 16 PEs, so it does not show the full array's figure.
- `make equiv` on the netlist of this RTL (table in `tools/README.rst`) proved the top and 47 of the 48 kept modules equal to the RTL, `cmb_dispatch_dw` included, at a budget of 2,400 s a job. The depthwise streams are now proof modules of their own (`cmb_dispatch_dw_stream`, 6 s), so the depthwise dispatcher around them is proved in 4 s. The border costs no slack since the dispatcher's counts over the PEs became sums of masked terms (dispatcher 139 ps with wire loads, against 85 ps without the border before that change). `cmb_dma_scatter` stayed undecided: compared after the reset the budget ran out, and in mode replace on a trial netlist in which its module's text was the same the checker stopped after 2,269 s with no relation between the registers found (it had proved an earlier scatter in 5,410 s on a budget of 7,200 s). It is listed as a failed check of `make equiv`, which therefore fails. Every register that the reset probe of the equivalence flow listed as shown at a port without a reset is read only under a valid bit or state that has a reset. the design notes (`doc/design.rst`, section Reset and flush) give the qualifier of each, and a known-value assertion in the unit's checker fails a four-state run in which such a read sees a power-up value. The ten four-state top-level cases of `make top` run with these assertions on.
- The depthwise cycle target at 256 channels is missed after four attempts, by 2 % (`top-target_dw_c256`, 14,370 against 14,088 cycles, listed in `TOP_KNOWN`). The target cases print a per-tile timeline (`TIMELINE` lines in the case log). The third attempt cut the depthwise weight image to the groups that exist and kept the pointer entries read ahead across storage strips. The fourth released an accumulator half row by row under carry tiling, so that a tile's spill events enter rows 0 and 1 of the next tile's half once fire has read and cleared them (their wait fell from about 350 to about 80 cycles per tile at 64 channels), and made the pointer reader's two entry halves a ring, so that the next tile's entries, or the next strip's first ones, are read while the current tile's events still arrive (no load after the first waits for a pointer read, and each entry is read once). Those two changes met the targets at 64 channels (13,065) and at stride 2 (13,387). At 256 channels the tiles after the first take 611 cycles against a bound of 695 on average, bound by the read channel, but the first tile takes 2,739 cycles: the command fetch, the weight and parameter images and the first tile's 1,048 beats share the read channel before the first fire. The first tile of the second strip waits about 250 cycles for its first event beat: its load can start only when the tile two before it frees its input buffer, and the tile between them has no events to keep the read channel busy.
- A slice of the accumulator has one read port per half, so fire pauses its reads of banks 0 to 5 (rows 0 and 1 modulo 3) while spill updates are in flight into the half that it reads, and only rows 0 and 1 are taken early. Tiles of 3 rows, as in `top-target_dw`, never pause, but fire of a taller tile waits for the spill updates at its rows 3, 4, 6, 7 and on. An event that reaches row 2 or below of a half under fire, which the sequencer's order of tile jobs never issues, waits for the whole release. A 2x2 pooled tile with an odd row or column count keeps the whole release, because fire never reads its last conv row or column, and CONV layers under carry tiling keep it too, since only the depthwise streams enter a half under fire.
- The pointer reader's entry ring has three weaknesses found by reading it, none seen to fail a case. A read-ahead of entries not yet issued when a layer's last load completes can still go out after it, so an error on it would be reported late. When a load runs on into a strip's last chunk no half is left free for the next strip, whose first load then waits for its own entry read (seen in `top-time_dw_c960`). Entries kept across commands are dropped when a command fetch is taken with no load in flight, so keeping them safe relies on every command's slot being fetched through the DMA before its first load.
- The carry cases print each unit's timeline, and most show the next tile's updates meeting the half under fire, but no case judges it, so a release that is wrong only at a timing those shapes do not reach would pass. The proof of the depthwise issue pipelines takes the row modulo 3 from the target's bank; the dispatcher's checker takes the whole row in every simulation.
- A depthwise layer of several slices reads only its own slice's region. `top-time_dw_c960` fell from 23,963 to 18,180 cycles once its tiles took their pointer entries from those read ahead, and its streams still wait for input words in most of its cycles (figure in the results table). The regions are `floor(128 / S)` words of a bank half for S slices, so with three slices or more the depthwise tiling rule leaves a stride-1 layer only one-column strips, which the strip check refuses: the widest depthwise layer of stride 1 that can be tiled has 1,152 channels (1,360 with the single region before). The per-region partial words of the event loader are about 28,700 flops.
- The benchmark network meets its sustained utilization target by a thin margin (results table). The stem, a 3x3 stride-2 layer on one input channel, still takes 14 % of the frame for 1 % of the work at about one event per cycle, the resident 1x1 layers reach 62 % to 85 % of their peak, and the streamed projection 48 %, waiting 5,812 of its cycles for weight blocks. `top-target_network` runs for about 12 minutes, so it stands in `TOP_LONG`, outside `make top`, and is run by its own target for this README and by `make top-long`.
- The 1x1 target is met by a small margin. Its start-up (about 1,760 cycles) is bound by the read channel, and fire's ring takes at most 16 events per cycle. Dispatch of a CONV, PW or FC layer still waits for its whole first input tile and weight load.
- A streamed layer reloads every block for every work unit, so it is paced by the weight loads (`top-st_conv_256` waits 30,199 of its 101,620 cycles for blocks, by `CNT_STALL_BLOCK`). Nothing is read ahead while a streamed layer runs.
- The random cases of each mode (`random_setting`, `dw_random`, `int4_dw_random`, `random_fc`, `int4_fc_random` and `merge_random`) each run a ring of layers or merges, and between them they draw every combination of the settings that the coverage crosses (kernel, stride, weight width, activation, pooling and order, or op, activation and order), each once. `dw_random_again` draws the combinations of `dw_random_2` and `dw_random_4` again with shapes of its own. `dv/coverage/bins.txt` therefore gives reasons only for streamed depthwise weights (refused by the specification) and stalls of write responses, which the block drives itself and never stalls. The coverage report of the clean-clone run shows every cross bin hit. The full benchmark frame is left out of coverage (about an hour in the coverage build). The dispatcher unit run that failed in Verilator before (`dispatch-1`, case `random_5`) was a testbench fault: a streamed layer of one weight block per work unit puts block 0 in the sub-bank of the job before it, so the design waits for that job to drain, and the testbench now waits the same way (new directed scenario `conv_one_block`).
- The event store port's proof closes by induction with its in-flight limit set to 4 bursts, which the bounded part reaches. At the real limit of 16 the induction did not finish within 400 s. The proof that the issue pipelines write only into free halves is full for CONV, PW and FC. In depthwise mode (`formal-hazard_issue_dw`, 2 PEs, one slice, tiles of up to 6 x 6 outputs) it is bounded to 20 cycles, with the streams' event words and the end of each load left free: PDR had not finished after 40 minutes on the streams as they are, nor after 50 minutes with those cuts, and k-induction to depth 12 with the helper invariant that a busy half has the token bit of every PE set failed its induction step. Under the row release the proof allows a target into a busy half only below fire's count of cleared rows, and there only in rows 0 and 1, with the row taken modulo 3 from the target's bank. The whole row, taken from the word, made the bound run past 200 s at 17 of its 20 cycles, so the dispatcher's bound checker checks the whole row in every simulation. The bound of 20 cycles takes 216 s, so the proof has a time limit of 900 s of its own. A stream that holds an event back from a busy half and one whose event enters a half under fire are both reached at cycle 12 (the proof's covers, run in cover mode on a copy), and a copy of the stream that lets events in once fire has cleared one row fails the bound at cycle 12. The same property is a concurrent assertion of the dispatcher's bound checker in every simulation.
- The read port of the DMA still withdraws the beat that it offers to an engine when a stop rises. The weight loader, the dense loader and the event loader's unpacker take no beat while the stop is high, and the flush waits for every burst in flight to drain through the read port, so a held beat would block the flush. No beat is lost to a job that goes on, because every job that could take it fails. The command fetch offers its run to its burst former without regard to the stop and withdraws it if the stop rises in the cycle of the offer, in which the burst former takes nothing. The weight write, the burst formers' read requests and the row runs of the pointer reader, the dense loader and the weight loader hold an offered valid through a stop until it is taken or flushed.
- The top-level cases start from a random two-state value, so the known-value checks of unreset registers act there only in the ten cases that `make top` runs again in four states from X (`x_<case>`, listed in `TOP_X_CASES`).
- The testbench cannot see a command's completion at the ports, so the prefetch order checks compare against the last write response, and the CNT_CYCLES window of a command read ahead is loose (up to about 2,300 cycles wide).
- In the read-ahead chains (`ahead_chain_` cases) the stale pointer tables change the outputs only when a layer reads an entry before the layer that writes it has written it. A read between that write and the writer's last write response is caught by the order check alone.
- The read-ahead error cases under slow reads (`top-ahead_ptr_error_in_flight`, `top-ahead_packet_error_strip_end`, `top-ahead_error_then_chain`, `top-ahead_error_table_rewrite`) keep bursts in flight by read latencies of 120 to 200 cycles, and the testbench does not check that a read was outstanding when the error response was given. The abort cases wait for two outstanding reads before they abort.
- The top-level cases other than the `lsb_` cases scale requantization to the spread of each layer's sums, so only the `lsb_` cases are shown to see a one-LSB change of every weight.
- Depthwise layers on dense input are refused, because the dense path does not scatter.
- `top-target_ingest` checks the cycles in which RREADY is held low while a dense beat is offered, not the span from the first to the last beat, because the testbench's memory does not always offer the beats back to back (its first tile load took 684 cycles for 360 beats with RREADY never held low).
- The INT4 FC limit of 9,216 neurons is never the check that fails at 16 PEs, because `out_c` above 4,096 is refused first with the same `ERR_DESC_SHAPE`.
- A residual add holds at most 8,192 events per list of a storage tile (16,384 in global average pooling), because the two input buffer sets share the merge banks. A larger storage tile stops the merge with `ERR_IBUF_OVERFLOW`, as the specification says (`top-merge_ibuf_overflow`). Dense ingest takes one beat per cycle only with an input buffer of at least two banks.
- The descriptor check does not compare a depthwise layer's `weight_words` and `param_words` with the words that its filter groups read (for example `weight_base` 250 with one weight word for a layer of 9 groups), so such a layer reads parameter words, or words past the end of the sub-bank, as kernels. The review of the depthwise weight image found it, and no case covers it.
- The top-level testbench takes the array size from its parameter and does not check it against the size a case was written for, so a 2-PE case run on the 16-PE top (or the reverse) fails against the model rather than with a plain message.
- The command processor checker counts open DMA jobs from take to done in three assertions (`a_two_stores`, `a_two_event_loads`, `a_one_dma_job_per_kind`). The merge sequencer's third store showed that a job can be taken in the cycle that a done arrives. Only the store offer has been made to count that done, and whether another sequencer can trip the other two the same way has not been checked.
- If a stop is released without a flush while a stopped job's reads are outstanding, the DMA does not return to idle. The command processor always flushes before it releases the stop, so no top-level case can reach it.
- The seven longest measured cases (`target_56x56`, `pf_target_56x56_chain`, `target_pw_64x160`, `pf_target_pw_64x160_chain`, `target_reads_strips`, `target_ingest` and `target_merge`, 36,000 to 108,000 cycles each) have since joined the benchmark network in `TOP_LONG`, so they run in neither `make top` nor `make coverage`, and `make top-long` runs them. With them these checks leave the test command: the 3x3 and 1x1 utilization targets alone and after another layer, the read ratios of the 3x3 and 1x1 layers and of three strips, the ingest's RREADY limit, the merge's input rate, and the comparison of those seven cases' output lists, pointer tables, registers and counters with the model, in the simulator and in the coverage build. The depthwise targets, `time_dw_c960` and the read ratios of the read-ahead cases stay in `make top`. The longest cases now start first in the simulator and in coverage (`TOP_FIRST` of `dv/tests/top.mk`), so that neither phase ends on one long case. The coverage runs still start only when the tests end, because they read the case folders that the tests write, and since the machine is already busy while the tests run, an earlier start would gain little. The ring cases that draw the coverage crosses (`random_setting_1` to `8` above all) are the longest cases of both the simulator and the coverage build, and they stay in both. The test command's last clean-clone run, with these changes, took 27.1 minutes (Building and testing). Its coverage report missed 20 lines and 26 branches, as many as the run before the seven cases left it, so no point of the thresholds was lost, but the missed points of the two runs were compared in count only.
- The reduced array (2 PEs) runs FC layers of up to 8 neurons only. `top-pe2_fc_20`, an FC layer of 20 neurons at 2 PEs, differs from the model in 26 bytes of its output list and is listed in `TOP_KNOWN`. The specification's neuron mapping names 16 PEs and banks of 64 neurons, fire counts FC steps of 64 neurons, and the model keeps the 16-PE bank rule, so the mapping at 2 PEs is still to be decided. CONV and DW layers follow the PE count, and PW layers are refused past E x G of 2 there.
- The carry cases (`carry_*` and `pe2_carry_*`) place dense input rows so that updates reach a half while the tile before it is fired, and they check the output list, pointer table and counters only. Whether an update did meet a fire shows only in the TIMELINE lines that each depthwise case prints, which nothing judges, and the two CONV carry cases print none. A release that is wrong only in a timing these shapes do not reach would pass them. Layers back to back never overlap there (`top-carry_layers_three` shows the second layer's first load taken after the first layer's last fire), because a layer's input is read only once the command before it has completed, so the rule that an update of another layer waits for the whole fire cannot be reached from the ports.
- Layout at 2 PEs misses hold at BC after two attempts (`make pnr`). The second attempt, on the final RTL, ran flat through detailed route, the 2-PE synthesis included, in 13.4 minutes and 15.2 GB at the peak (detailed route), with nothing else on the machine. Every one of its 1,421,488 nets was routed with no router DRC violation, setup is met at both corners (WC +137.4 ps, from `paddr` into the ring head register, and BC +792.5 ps), and hold is met at WC (+82.5 ps) and at BC between registers and macros (+26.8 ps). Hold at BC misses at the output ports only (worst -72.1 ps on `m_axi_wdata`, total -11,354.9 ps). The ports are timed against the virtual clock `port_clk`, whose source latency of 600 ps stands for the clock tree's insertion delay, and one latency serves both corners. The tree reaches the flops 589 to 671 ps after the root at WC but 369 to 402 ps at BC (on the reported paths), so at BC an output launched at about 370 ps is checked against an edge at 600 ps and shows as too early. The miss is therefore one of the constraints' model of the external edge, not of the logic, but it stands as measured. A latency per corner, in an SDC per corner, is not yet tried. The first attempt, on the RTL before the row release of accumulator halves and the pointer entry ring, timed the ports from the clock root and missed setup at WC by 101.9 ps and hold by 34.2 ps at WC and 6.4 ps at BC, which the virtual clock's latency, a hold margin of 40 ps in the last repair and a core utilization of 40 % set in `syn/cmb_top.sdc` and `syn/pnr/config.mk` repaired.
- The routed 2-PE netlist has not been proved equal to the RTL. It runs the five gate-level cases of `make gate-routed` as in RTL, and the 16-PE netlist of synthesis is proved module by module (`make equiv`), but the routed netlist is flat (3,568,409 instances) and no proof of it, whole or by unit, has been run. The 2-PE synthesis netlist that layout starts from has not been proved either, because `make equiv` proves the units with the parameters of 16 PEs.
