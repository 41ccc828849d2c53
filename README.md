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
- INT4 weights in CONV and PW layers.
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Fused 2x2 and 3x3 stride-2 pooling, max and average, after CONV, PW and depthwise layers.
- Row-major and channel-major output lists, event list loads through the tile pointer table, stores with pointer entries.
- Dense HWC input through the ingest unit (a first layer's camera frame).
- MERGE: residual add of two event lists and global average pooling to events or to a dense vector.
- Streamed weights in CONV and PW layers with halo tiling: weight blocks of a range of input channels alternate between the two sub-banks for every work unit, only events whose block is resident are issued, and each block loads while the block before it is dispatched.
- Read-ahead of the next command while a layer runs: its slot, its descriptor and check, and, when the two layers use different weight sub-banks, its weights and parameters. Errors found while reading ahead are reported when that command starts, as if found then. A layer's input is never read before the commands ahead of it complete, as the specification requires, so the first input tile is loaded beside the weights within the layer only.
- Per-layer cycle, event, MAC and stall counters in every mode.
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job.

INT4 depthwise kernels and depthwise layers on dense input are refused by the descriptor check with `ERR_DESC_MODE`, so they never run wrongly (see Known issues).

## Building and testing

The test command is

```
make lint elab test mutants
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. The tools and their versions, and which tool runs each step, are listed in `tools/README.rst`. On an 8-core machine `.ci/run` takes 23 to 27 minutes from a clean clone, most of it in the 217 top-level cases of `make top` and the mutants.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at 16 and at 2 PEs, waivers with reasons in `rtl/lint.vlt` |
| `make elab` | synthesis lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make unit` | unit testbenches of the scratchpad, command processor, DMA, store, dispatcher (also in depthwise mode), accumulator, stager, FC entry streams, fire, merge and ingest (the PE-array units also at 2 PEs, and most from a random start state) |
| `make model` | the reference model's own tests, including the cross-check of CONV, PW and FC against onnxruntime ConvInteger and MatMulInteger and NumPy |
| `make top` | top-level cases against the reference model (`top-regress`: every case of `dv/tests/top.mk` but the known failures) |
| `make top-all` | every top-level case, the known failures included |
| `make top-target_56x56` and the other `top-target_*` | the measured targets below, each failing when its figure misses the target |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy against the test named in its row |
| `make synth` | synthesis of the whole design at the slow corner with area and slack per unit (`make synth NUM_PE=2` for the reduced array, see below) |
| `make top-verilator` | builds the top-level testbench in Verilator, which will measure coverage (`top-verilator-all` runs every case there) |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| multiplier utilization, 56x56 64-to-64 3x3 stride 1, 50 % sparsity | at least 80 % | 92.5 % | `make top-target_56x56` |
| multiplier utilization, 56x56 64-to-160 1x1, E = 3, G = 5, 50 % sparsity | at least 75 % | 74.5 % (missed) | `make top-target_pw_64x160` |
| the 56x56 3x3 layer run after another layer, with its weights read ahead, from its own counters | at least 80 % | 93.3 % | `make top-pf_target_56x56_chain` |
| depthwise 3x3 56x56, 64 channels, stride 1: layer cycles against the sum of 1.2 x events / 16 + 300 per tile | at most 13,231 | 17,173, worst tile 821 against 701 (missed) | `make top-target_dw` |
| the same at stride 2 | at most 10,492 | 13,145, worst tile 1,220 against 1,101 (missed) | `make top-target_dw_s2` |
| the same with 16 channels | at most 7,568 | 7,380, worst tile 503 against 398 | `make top-target_dw_c16` |
| DRAM activation reads over input event bytes plus halo, 56x56 3x3 layer | at most 1.1 | 1.007 | `make top-target_56x56` |
| the same, 56x56 1x1 layer | at most 1.1 | 1.018 | `make top-target_pw_64x160` |
| the same, 3x3 layer of three column strips with halo bands | at most 1.1 | 1.063 | `make top-target_reads_strips` |
| dispatcher with hazard logic plus fire compaction, share of logic area | at most 15 % | 5.75 % at 2 PEs | `make synth NUM_PE=2` |
| worst setup slack at 384 MHz, slow corner, after synthesis | no negative slack | +83 ps by synthesis's layout estimate at 2 PEs | `make synth NUM_PE=2` |

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the weight load are included. The depthwise figures count the whole layer, DMA included, with a tile's events counted with their halo as the specification's section Counters defines them. The layer passes when its cycles are at most the sum of the per-tile limits, and the worst interval between two tiles' output completions is reported beside it. The activation read ratio is defined in the specification's section DRAM activation reads. The read bytes are counted by the testbench's memory, and the bound comes from the reference model.

`make synth` at the full 16-PE size did not finish on the 24 GiB build machine: two runs were stopped after 37 and 13 minutes with 13.5 GB and 13.8 GB in use, still in the bit-level step, because the machine ran out of memory. The figures above come from `make synth NUM_PE=2` (the same script, constraints and unit list), which finishes in about 6 minutes. At 2 PEs its logic area without macros is 131,103 um2 and its on-chip SRAM 276 KiB. At 16 PEs the RTL holds 92 macros (512 KiB) and 126 KiB of accumulator flops, 638 KiB in all, counted from the RTL sizes and not from a synthesis report. The per-unit slack with synthesis's area-based wire loads is negative in the DMA (-297 ps), merge (-151 ps) and fire (-69 ps) and positive by cells alone (+299, +379 and +415 ps); the layout estimate for the whole design is met.

## Known issues

- Multiplier utilization on the 1x1 target layer is 74.5 % against 75 % (`top-target_pw_64x160`, listed in `TOP_KNOWN`). After two attempts (tiling that fills the accumulator, then the first input tile loaded beside the weights) the remaining loss is start-up and the last tile's fire and store. Dispatch and fire set the pace at about 920 cycles a tile, and the event loader's second load in flight did not change the figure.
- The depthwise cycle targets at 64 channels are missed after two attempts (`top-target_dw` at 17,173 against 13,231 and `top-target_dw_s2` at 13,145 against 10,492, listed in `TOP_KNOWN`). The second attempt let the event loader take the next tile's load while the current tile's packets stream and keep pointer entries for the loads that follow. At stride 1 fire now sets the pace, at about 620 cycles a tile, of which about 225 wait for output ring space, and under carry tiling a tile's dispatch also waits for the previous tile's fire. At stride 2 the AXI read channel is the limit: the layer needs 10,406 read beats against a bound of 10,492 cycles, so the target cannot be met with event packets at 50 % density. At 16 channels the target is met on the layer total, but the worst tile takes 503 cycles against 398.
- Events of other output-channel slices and dead events each take a depthwise stream cycle before they are dropped, so a depthwise layer with several slices re-reads every event per slice.
- A streamed layer reloads every block for every work unit, so it is paced by the weight loads (`top-st_conv_256`, a 256-to-256 3x3 layer, takes about 100,000 cycles). Nothing is read ahead while a streamed layer runs, and no stall counter shows the cycles spent waiting for blocks.
- The top-level cases scale requantization to the spread of each layer's sums, so a fault that changes one weight by one LSB can go unseen (found by corrupting one weight of a streamed case in a copy). A sign change of one weight was caught.
- A read-ahead layer's descriptor replaces the running one in one cycle, two cycles after the previous layer completes. One fire checker fired on this and was corrected, and the other units have not been reviewed for logic that reads the descriptor after their last done.
- The testbench cannot see a command's completion at the ports, so the prefetch order checks compare against the last write response, and the CNT_CYCLES window of a command read ahead is loose (up to about 2,300 cycles wide).
- INT4 depthwise kernels are refused, because the specification's pairing of channels c and c + 1 in one word puts them in different PEs. Depthwise layers on dense input are refused, because the dense path does not scatter.
- Dense ingest writes 8 events per cycle, so it keeps up with one beat per cycle only while beats average 8 nonzero bytes or fewer. A merge handles one storage tile at a time with fixed bank placement, so it is bound by load latency, and each list of a storage tile holds at most 16,384 events.
- `make synth` does not finish at 16 PEs on this machine (see above), so the area share and slack are measured at 2 PEs only.
- A reduced array (2 PEs) does not run depthwise layers, because the dispatcher keeps the 16-PE channel mapping there.
- Line and branch coverage and the formal proofs are not run yet. The Verilator build of the top-level testbench is not part of CI.
