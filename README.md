# Comber-NPU

Comber-NPU is an event-driven sparse convolution accelerator for a smart-glasses vision SoC. It reads and multiplies only the nonzero activations of a layer: each nonzero activation is an event that is applied at once to every weight that needs it, and the products accumulate in partial sums local to each of the 16 PEs (576 INT8 multipliers). When a tile is complete, fire applies bias, requantization and the activation and writes only the nonzero outputs, already as the next layer's event list. The block has an AXI4 manager (128-bit data, 40-bit addresses), an APB4 register file and one level interrupt, and runs on one clock of 384 MHz.

```
             APB4                                   AXI4 manager
              |                                          |
     +--------v---------+   jobs    +--------------------v-------------------+
     | command processor|---------->| DMA: command and descriptor reads,     |
     | registers, ring, |<----------| weight loads, event list loads, event  |
     | tile sequencer   |  status   | list stores with pointer entries       |
     +--------+---------+           +---+----------------------+--------^----+
              | work units              | events, weights      | ring   |
              |         +---------------v----------------------v--------+----+
              |         | scratchpad: 28 event banks, 16 weight banks         |
              |         +----+---------------------+-------------------^------+
              v              | events              | weight words      | events
        +-----------+   +----v-------+      +------v-------+      +----+----+
        | tile jobs |-->| dispatcher |----->| weight stager|      |  fire   |
        +-----------+   | + hazards  |      +------+-------+      +----^----+
                        +------------+             |                   | sums
                        +--------------------------v-------------------+----+
                        | PE array: 16 PEs x 4 lanes x 9 multipliers        |
                        | accumulator banks: per PE 2 halves x 9 banks      |
                        +---------------------------------------------------+
```

The interface specification (`doc/interface.rst`) defines the ports, registers, command ring, layer descriptor, DRAM formats, arithmetic and errors. The C register header is `sw/include/cmb_regs.h`. The design review table is `doc/design_review.rst`.

## What works today

- The command ring with LAYER, BARRIER and INTERRUPT commands, the APB register file, the interrupt, abort, and error halt with CLEAR.
- Every descriptor check of the specification, in table order.
- CONV layers on event-list input: 3x3, and 5x5 and 7x7 as 3x3 passes, stride 1 and 2, padding, carry and halo tiling, several column strips with halo bands and joined strips, filter groups and output-channel slices.
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Event list loads through the tile pointer table, event list stores with pointer entries, row-major order.
- Clean stop on SLVERR and DECERR, input-buffer overflow, output-region overflow and bad parameters, followed by a clean next job.

Every other mode of the specification is refused by the descriptor check with `ERR_DESC_MODE`, so that it never runs wrongly (see Known issues).

## Building and testing

The test command is

```
make lint elab test mutants
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. The tools and their versions are listed in `tools/README.rst`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at 16 and at 2 PEs, waivers with reasons in `rtl/lint.vlt` |
| `make elab` | synthesis lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make unit` | unit testbenches of the scratchpad, command processor, DMA, store, dispatcher, accumulator, stager and fire (the PE-array units also at 2 PEs, and most from a random start state) |
| `make model` | the reference model's own tests, including the cross-check against onnxruntime ConvInteger and NumPy |
| `make top` | top-level cases against the reference model (`top-regress`, every case but the known failures) |
| `make top-target_56x56` | the 56x56 64-to-64 3x3 layer at 50 % activation sparsity, with its utilization figure |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy against the test named in its row (one waiver, in `dv/mutants/waivers.tsv`) |
| `make top-verilator` | builds the top-level testbench in Verilator, which will measure coverage (`top-verilator-all` runs every case there) |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| multiplier utilization, 56x56 64-to-64 3x3 stride 1, 50 % sparsity | at least 80 % | 92.2 % | `make top-target_56x56` |

Utilization is the layer's effectual multiply-accumulates over 576 times its cycles, counted from the command fetch to the last write response, so the descriptor fetch and the 36 KiB weight load are included. The other targets of the requirements (1x1 utilization, depthwise cycles, DRAM activation reads and the area share of the dispatcher, hazard logic and fire compaction) are not measured yet.

## Known issues

- PW (1x1), depthwise, fully connected, pooling, channel-major output, INT4 weights, streamed weights, dense input and MERGE are specified but not built. Their descriptors are refused with `ERR_DESC_MODE`.
- Depthwise needs 16 events per cycle from the scratchpad, and the dispatcher has one 8-event read port. The event loader writes at most 8 events per cycle, about 7.7 at 50 % density.
- The next layer's descriptor and weights are not prefetched while a layer runs. Within a layer, the next input tile loads while the current one is dispatched, and fire and stores overlap the next tile's dispatch.
- Dense loads and stores, the ingest and merge units, and the depthwise scatter of the event loader are not built.
- Unit synthesis runs outside the Makefile showed the DMA's burst splitter, pointer-address adders and unpacker mask stage about 0.47 ns short of 384 MHz at the slow corner under the default area goal (met under the speed goal). There is no `make synth` yet to measure it.
- Synthesis lint warns that a read of an accumulator slice's valid bits can pass the end of its 28 words (the address is held below 28 by the dispatcher, and the checkers assert it).
- The issue record has no channel parity, which INT4 needs to pick the nibble half, and the dispatcher's event counter pulse is one bit wide, where 1x1 mode issues up to four events a cycle.
- Line and branch coverage, the formal proofs and `make synth` are not run yet. The Verilator build of the top-level testbench is not part of CI.
