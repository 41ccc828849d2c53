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

The interface specification (`doc/interface.rst`) defines the ports, registers, command ring, layer and merge descriptors, DRAM formats, arithmetic and errors. The C register header is `sw/include/cmb_regs.h`. The design review table is `doc/design_review.rst`.

## What works today

- The command ring with LAYER, MERGE, BARRIER and INTERRUPT commands, the APB register file, the interrupt, abort, and error halt with CLEAR.
- Every descriptor check of the specification, in table order.
- CONV layers: 3x3, and 5x5 and 7x7 as 3x3 passes, stride 1 and 2, padding, carry and halo tiling, several column strips with halo bands and joined strips, filter groups and output-channel slices.
- PW (1x1) layers, stride 1 and 2, with E groups of G PEs issuing up to four events per cycle, and several output-channel slices.
- Depthwise 3x3 layers, stride 1 and 2, with one event stream per PE (16 events per cycle), the event loader's scatter into the per-PE event banks, carry and halo tiling and output-channel slices.
- Fully connected layers with index-tagged weights and per-neuron requantization.
- INT4 weights in CONV, PW, depthwise (two filter groups of a slice share a word) and FC layers (27 ten-bit entries per word).
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Fused 2x2 and 3x3 stride-2 pooling, max and average, after CONV, PW and depthwise layers.
- Row-major and channel-major output lists, event list loads through the tile pointer table, stores with pointer entries. The store engine reads two ring words per cycle and writes one AXI beat per cycle.
- Dense HWC input through the ingest unit (a first layer's camera frame), at one 16-byte beat per cycle whatever its zero bytes.
- MERGE: residual add of two event lists and global average pooling to events or to a dense vector, with two sets of input buffers, so that one storage tile merges while the next loads.
- Streamed weights in CONV and PW layers with halo tiling: weight blocks of a range of input channels alternate between the two sub-banks for every work unit, only events whose block is resident are issued, and each block loads while the block before it is dispatched.
- Read-ahead of the next command while a layer runs: its slot, its descriptor and check, and, when the two layers use different weight sub-banks, its weights and parameters. Errors found while reading ahead are reported when that command starts, as if found then. A layer's input is never read before the commands ahead of it complete, as the specification requires, so the first input tile is loaded beside the weights within the layer only.
- Per-layer cycle, event, MAC and stall counters in every mode.
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job.

Depthwise layers on dense input are refused by the descriptor check with `ERR_DESC_MODE`, so they never run wrongly (see Known issues).

## Building and testing

The test command is

```
make lint elab test mutants
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. The tools and their versions, and which tool runs each step, are listed in `tools/README.rst`. On an 8-core machine `.ci/run` takes about 20 minutes from a clean clone, most of it in the 257 top-level cases of `make top` and the mutants.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at 16 and at 2 PEs, waivers with reasons in `rtl/lint.vlt` |
| `make elab` | synthesis lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make unit` | unit testbenches of the scratchpad, command processor, DMA, store, dispatcher (also in depthwise mode), accumulator, stager, FC entry streams, fire, merge and ingest (the PE-array units also at 2 PEs, and most from a random start state) |
| `make model` | the reference model's own tests, including the cross-check of CONV, PW, FC and INT4 FC against onnxruntime ConvInteger and MatMulInteger and NumPy, and the check that the one-LSB cases see every weight |
| `make top` | top-level cases against the reference model (`top-regress`: every case of `dv/tests/top.mk` but the known failures) |
| `make top-all` | every top-level case, the known failures included |
| `make top-target_56x56` and the other `top-target_*` | the measured targets below, each failing when its figure misses the target |
| `make formal` | 13 proofs in SymbiYosys at small sizes (accumulator slice, half interlocks, FIFO, arbiter, APB registers, the DMA's read port, burst former and both write ports), each also a simulator assertion in a bound checker. An undecided proof fails. Part of `make test`. |
| `make mutants` | the 61 deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy against the test named in its row (`dv/mutants/draw.py` draws the rows) |
| `make coverage` | line and branch coverage in Verilator over every top-level case and the unit testbenches, with per-unit thresholds, the exclusions of `dv/coverage/exclusions.txt` and a functional coverage report. It is not part of the test command (see Known issues). |
| `make synth` | hierarchical synthesis of the whole design at the slow corner with area and slack per unit, the PE and the accumulator slice built once (`make synth NUM_PE=2` for the reduced array) |
| `make equiv` | the synthesized netlist proved equal to the RTL module by module, outside the test command |
| `make top-verilator` | builds the top-level testbench in Verilator (`top-verilator-all` runs every case there) |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| multiplier utilization, 56x56 64-to-64 3x3 stride 1, 50 % sparsity | at least 80 % | 92.6 % | `make top-target_56x56` |
| the same layer run after another layer, with its weights read ahead, from its own counters | at least 80 % | 93.4 % | `make top-pf_target_56x56_chain` |
| multiplier utilization, 56x56 64-to-160 1x1, E = 3, G = 5, 50 % sparsity | at least 75 % | 75.2 % | `make top-target_pw_64x160` |
| the same layer run after another layer, with its weights read ahead | at least 75 % | 75.9 % | `make top-pf_target_pw_64x160_chain` |
| depthwise 3x3 56x56, 64 channels, stride 1: layer cycles against the sum of 1.2 x events / 16 + 300 per tile | at most 13,231 | 15,294, worst tile 724 against 703 (missed) | `make top-target_dw` |
| the same at stride 2, tiles by the depthwise tiling rule | at most 13,624 | 15,637, worst tile 1,451 against 715 (missed) | `make top-target_dw_s2` |
| the same with 16 channels | at most 7,568 | 7,376, worst tile 542 against 398 | `make top-target_dw_c16` |
| the same, 28x28 with 256 channels | at most 14,088 | 18,281, worst tile 1,683 against 875 (missed) | `make top-target_dw_c256` |
| depthwise 7x7 with 960 channels, cycles (a timing, not a target) | sum of tile bounds 10,349 | 16,710 | `make top-time_dw_c960` |
| dense ingest, cycles in which RREADY is held low while a dense tile's beats are offered, worst tile load | at most 16 | 0 in every tile load | `make top-target_ingest` |
| merge, input events per cycle per stream, 56x56x64 residual add of two 50 % dense lists | at least 1.0 | 1.267 and 1.266 | `make top-target_merge` |
| DRAM activation reads over input event bytes plus halo, 56x56 3x3 layer | at most 1.1 | 1.007 | `make top-target_56x56` |
| the same, 56x56 1x1 layer | at most 1.1 | 1.018 | `make top-target_pw_64x160` |
| the same, 3x3 layer of three column strips with halo bands | at most 1.1 | 1.063 | `make top-target_reads_strips` |
| dispatcher with hazard logic plus fire compaction, share of logic area at 16 PEs | at most 15 % | 2.50 % (dispatcher 2.01 %, fire compaction 0.49 %) | `make synth` |
| on-chip SRAM: 92 macros (512 KiB) and 1,032,192 accumulator flops (126 KiB) | 640 KiB | 638.0 KiB | `make synth` |
| logic area without macros at 16 PEs | | 793,031 um2 (PE array 635,498 um2), macros 176,121 um2 | `make synth` |
| worst setup slack at 384 MHz, slow corner, synthesis's layout estimate for the whole design | no negative slack | -99 ps (missed) | `make synth` |
| formal proofs | every proof decided | 13 pass, 11 full and 2 bounded (event store port to depth 10, dense store address hold to depth 8) | `make formal` |
| mutants killed | every row, at most two waived | 59 killed, 2 waived as equivalent (reset values that are never read) | `make mutants` |
| line and branch coverage of the design | 95 % lines, 90 % branches, 90 % lines per unit | 99.5 % lines, 98.9 % branches, every unit at or above 98.8 % of lines, over the 338 of 342 runs that passed (see Known issues) | `make coverage` |

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the weight load are included. The depthwise figures count the whole layer, DMA included, with a tile's events counted with their halo as the specification's section Counters defines them. The layer passes when its cycles are at most the sum of the per-tile limits. The depthwise tiles follow the specification's depthwise tiling rule, which sizes a tile for a fully nonzero input, so the stride-2 target runs as 2 strips of 14 x 3 (20 tiles) where it ran as one strip before, and its bound rose from 10,492 to 13,624 cycles with the tile count. The activation read ratio is defined in the specification's section DRAM activation reads. The read bytes are counted by the testbench's memory, and the bound comes from the reference model.

`make synth` synthesizes the 16-PE design hierarchically: every unit keeps its ports, and the PE (16 places) and the accumulator slice (576 places) are built once. It took 9 minutes and 6.0 GB at its peak. The slack per unit with synthesis's area-based wire loads is negative in merge (-280 ps), fire (-279 ps), DMA (-224 ps), PE array (-209 ps), ingest (-200 ps) and dispatcher (-73 ps), and the whole design's layout estimate is -99 ps. The "cells only" column of the report is negative in every unit because the reset net reaches about 1.4 million flops unbuffered before layout, which the layout's buffering removes. `make equiv` proved the top level and eight modules equal to their RTL (PE, PE array, accumulator slice, scratchpad, stager, ingest, merge, fire merger) and the command processor when run alone. It left the DMA, fire and dispatcher undecided. It ran on the netlist of the synthesis branch before the final merge and was not rerun on the final RTL.

## Known issues

- Negative setup slack at 384 MHz at 16 PEs (`make synth`): the whole design's layout estimate is -99 ps, and merge, fire, DMA, PE array, ingest and dispatcher are short with area-based wire loads (down to -280 ps). Two attempts were made on the DMA path (the store pointer multiplies, then the burst former loop is left) and on the merge path (the rescaler's rounding, then the stream's count path is left), one on the fire bias read. The remaining worst paths are the merge stream's count from the command processor's merge descriptor, the store engine's burst former loop, the requantizer's 16x16 multiply and the fire step address broadcast to the 16 accumulators.
- `make equiv` leaves the DMA, fire and dispatcher undecided after 900 s (the DMA also after 1,800 s alone), and passes the command processor only when it runs alone. In a reset-mode probe it found output differences in fire and the dispatcher that trace to queue registers without reset, probably hidden by valid bits but not shown. It was not rerun on the final RTL.
- The depthwise cycle targets at 64 and 256 channels are missed (`top-target_dw`, `top-target_dw_s2`, `top-target_dw_c256`, listed in `TOP_KNOWN`). The store engine now writes one beat per cycle, so tiles after the first run at about their bound at stride 1 (670 against 689 cycles on average), but the first tile with the start-up takes 3,224 cycles, bound by the read channel, and under carry tiling a tile's dispatch still waits for the previous tile's fire. Dispatch does not start on the first words of a load.
- Events of other output-channel slices and dead events each take a depthwise stream cycle before they are dropped, so a depthwise layer with several slices re-reads every event per slice (`top-time_dw_c960`).
- The 1x1 target is met by a small margin. Its start-up (about 1,760 cycles) is bound by the read channel, and fire's ring takes at most 16 events per cycle, which sets about 420 cycles per PW work unit. A tile plan that ends on a third of a work unit (14 x 6 tiles) measured 72.9 %, below the 28 x 3 plan whose last tile of 2 rows already ends on a short work unit.
- A streamed layer reloads every block for every work unit, so it is paced by the weight loads (`top-st_conv_256`, a 256-to-256 3x3 layer, takes about 100,000 cycles). Nothing is read ahead while a streamed layer runs, and no stall counter shows the cycles spent waiting for blocks.
- `make coverage` is not in the test command. It takes about an hour, and 4 of its 342 Verilator runs fail: the command processor testbench's read-ahead check with seed 1, the 2-PE stream testbench from a random start state, which counts MACs during reset, and the two 16-PE stream runs, which have not run to the end. Functional coverage of the full layer-setting crosses is low (26 of 360 bins for CONV, 20 of 120 for PW, 13 of 60 for DW), no case finds a descriptor error while reading ahead for nine of the ten layer checks, and no case aborts while halted, idle or during a merge.
- The proofs cover units. The proof of the event store's write port is bounded to depth 10, so its 16-burst limit is not reached within the bound, and the dense store's address-hold proof is bounded to depth 8. The dispatcher's rule of taking no operations into a busy half is checked in simulation only.
- After a halt, the dense store still waits for the merge's vector beats of every address it has issued, so a merge that stops producing beats after an abort would hold the store. The abort and error cases pass.
- The testbench cannot see a command's completion at the ports, so the prefetch order checks compare against the last write response, and the CNT_CYCLES window of a command read ahead is loose (up to about 2,300 cycles wide).
- The top-level cases other than the `lsb_` cases scale requantization to the spread of each layer's sums, so only the `lsb_` cases are shown to see a one-LSB change of every weight.
- Depthwise layers on dense input are refused, because the dense path does not scatter.
- `top-target_ingest` checks the cycles in which RREADY is held low while a dense beat is offered, not the span from the first to the last beat, because the testbench's memory does not always offer the beats back to back (its first tile load took 684 cycles for 360 beats with RREADY never held low).
- The INT4 FC limit of 9,216 neurons is never the check that fails at 16 PEs, because `out_c` above 4,096 is refused first with the same `ERR_DESC_SHAPE`.
- A residual add holds at most 8,192 events per list of a storage tile (16,384 in global average pooling), because the two input buffer sets share the merge banks. The reference model does not model this limit. Dense ingest takes one beat per cycle only with an input buffer of at least two banks.
- A reduced array (2 PEs) does not run depthwise layers, because the dispatcher keeps the 16-PE channel mapping there.
