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
- Per-layer cycle, event, MAC and stall counters in every mode.
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job.

Streamed weights (layers whose weights exceed one sub-bank per PE), INT4 depthwise kernels and depthwise layers on dense input are refused by the descriptor check with `ERR_DESC_MODE`, so they never run wrongly (see Known issues).

## Building and testing

The test command is

```
make lint elab test mutants
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. The tools and their versions, and which tool runs each step, are listed in `tools/README.rst`. On an 8-core machine `.ci/run` takes about 21 minutes from a clean clone, most of it in the 184 top-level cases of `make top` and the mutants.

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
| depthwise 3x3 56x56, 64 channels, stride 1: layer cycles against the sum of 1.2 x events / 16 + 300 per tile | at most 13,231 | 21,390, worst tile 1,088 against 703 (missed) | `make top-target_dw` |
| the same at stride 2 | at most 10,492 | 16,503, worst tile 1,676 against 1,108 (missed) | `make top-target_dw_s2` |
| the same with 16 channels | at most 7,568 | 13,052, worst tile 698 against 401 (missed) | `make top-target_dw_c16` |
| dispatcher with hazard logic plus fire compaction, share of logic area | at most 15 % | 5.75 % at 2 PEs | `make synth NUM_PE=2` |
| worst setup slack at 384 MHz, slow corner, after synthesis | no negative slack | +83 ps by synthesis's layout estimate at 2 PEs | `make synth NUM_PE=2` |

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the weight load are included. The depthwise figures count the whole layer, DMA included, with a tile's events counted with their halo as the specification's section Counters defines them.

`make synth` at the full 16-PE size did not finish on the 24 GiB build machine: two runs were stopped after 37 and 13 minutes with 13.5 GB and 13.8 GB in use, still in the bit-level step, because the machine ran out of memory. The figures above come from `make synth NUM_PE=2` (the same script, constraints and unit list), which finishes in about 6 minutes. At 2 PEs its logic area without macros is 131,103 um2 and its on-chip SRAM 276 KiB. At 16 PEs the RTL holds 92 macros (512 KiB) and 126 KiB of accumulator flops, 638 KiB in all, counted from the RTL sizes and not from a synthesis report. The per-unit slack with synthesis's area-based wire loads is negative in the DMA (-297 ps), merge (-151 ps) and fire (-69 ps) and positive by cells alone (+299, +379 and +415 ps); the layout estimate for the whole design is met.

## Known issues

- Multiplier utilization on the 1x1 target layer is 74.5 % against 75 % (`top-target_pw_64x160`, listed in `TOP_KNOWN`). After two attempts (tiling that fills the accumulator, then the first input tile loaded beside the weights) the remaining loss is start-up, the last tile's fire and store, and input tiles that load in about 875 cycles because the event loader takes one job at a time.
- The depthwise cycle targets are missed (`top-target_dw`, `top-target_dw_s2`, `top-target_dw_c16`, listed in `TOP_KNOWN`). At 64 channels the event loader sets the pace: it takes one tile load at a time, so each tile pays a pointer and a packet round trip and the loads deliver about 5 events per cycle where about 13 are needed. Taking the next tile's load during the current one's packet phase is not built. At 16 channels the loads are not the limit. Fire is the likely one, because it reads four lane slices per PE and cycle while only one lane of each PE holds a channel (not confirmed by a probe).
- Events of other output-channel slices and dead events each take a depthwise stream cycle before they are dropped, so a depthwise layer with several slices re-reads every event per slice.
- Streamed weights are not built and are refused with `ERR_DESC_MODE`. The next layer's descriptor, weights and first input tile are not prefetched while a layer runs.
- The DRAM activation read target is not measured.
- INT4 depthwise kernels are refused, because the specification's pairing of channels c and c + 1 in one word puts them in different PEs. Depthwise layers on dense input are refused, because the dense path does not scatter.
- Dense ingest writes 8 events per cycle, so it keeps up with one beat per cycle only while beats average 8 nonzero bytes or fewer. A merge handles one storage tile at a time with fixed bank placement, so it is bound by load latency, and each list of a storage tile holds at most 16,384 events.
- `make synth` does not finish at 16 PEs on this machine (see above), so the area share and slack are measured at 2 PEs only.
- A reduced array (2 PEs) does not run depthwise layers, because the dispatcher keeps the 16-PE channel mapping there.
- Line and branch coverage and the formal proofs are not run yet. The Verilator build of the top-level testbench is not part of CI.
