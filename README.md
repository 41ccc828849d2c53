# Comber-NPU

Comber-NPU is an event-driven sparse convolution accelerator for a smart-glasses vision SoC. It reads and multiplies only the nonzero activations of a layer. Each nonzero activation is an event that is applied at once to every weight that needs it, and the products accumulate in partial sums local to each of the 16 PEs (576 INT8 multipliers). When a tile is complete, fire applies bias, requantization, the activation and pooling and writes only the nonzero outputs, already as the next layer's event list. The block runs on one clock of 384 MHz.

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

The interface specification (`doc/interface.rst`) defines the ports, registers, command ring, layer and merge descriptors, DRAM formats, arithmetic and errors. The design notes (`doc/design.rst`) describe the units, pipelines, hazards, reset and timing constraints, and the design review table is `doc/design_review.rst`. The benchmark scene network is `doc/network.rst`. The results page (`doc/results.rst`) holds the detail behind the figures and known issues below.

## Features

- Command ring with LAYER, MERGE, BARRIER and INTERRUPT commands, the APB register file, the interrupt, abort, and error halt with CLEAR.
- Every descriptor check of the specification, in table order.
- CONV layers of 3x3, and of 5x5 and 7x7 as 3x3 passes, stride 1 and 2, with padding, carry and halo tiling, column strips, filter groups and output-channel slices.
- PW (1x1) layers, stride 1 and 2, with E groups of G PEs issuing up to four events per cycle.
- Depthwise 3x3 layers, stride 1 and 2, with one event stream per PE (16 events per cycle) fed by the event loader's scatter into per-PE banks.
- Fully connected layers with index-tagged weights and per-neuron requantization.
- INT4 weights in CONV, PW, depthwise and FC layers.
- Requantization with round to nearest, ties upward, and ReLU, ReLU6 or no activation.
- Fused 2x2 and 3x3 stride-2 pooling, max and average, after CONV, PW and depthwise layers.
- Row-major and channel-major output lists, event list loads through the tile pointer table, and stores with pointer entries.
- Dense HWC input through the ingest unit (a first layer's camera frame) at one 16-byte beat per cycle.
- MERGE commands for the residual add of two event lists and for global average pooling to events or to a dense vector.
- Streamed weights in CONV and PW layers with halo tiling.
- Read-ahead of the next command while a layer runs.
- Per-layer cycle, event, MAC and stall counters in every mode.
- Clean stop on SLVERR and DECERR, input-buffer and output-region overflow and bad parameters, followed by a clean next job.
- A reduced array of 2 PEs for layout and the proofs (`make top-pe2`), in every mode.
- A benchmark network of one 640x480 frame through 18 commands in one ring, every list checked against the model.

## Ports

| port | width | notes |
|---|---|---|
| `clk` | 1 | 384 MHz |
| `rst_n` | 1 | synchronous, active low |
| AXI4 manager (`m_axi_*`) | data 128, address 40, ID 4 | INCR bursts of 16-byte beats |
| APB4 subordinate (`p*`) | data 32, address 12 | register file |
| `irq` | 1 | level, from a flop, follows `IRQ_STATUS & IRQ_ENABLE` one cycle later |

The specification gives every signal, the AXI IDs and burst rules, and the registers, whose C definitions are in `sw/include/cmb_regs.h`.

## Building and testing

The test command is

```
make -j "$(nproc)" lint elab test mutants coverage
```

`.ci/run` installs what it needs (Debian packages and a Python virtual environment with NumPy, onnx and onnxruntime from `dv/requirements.txt`) and runs it. Its last run from a clean clone of the final RTL, with an empty HOME on a quiet 8-core machine, passed in 25.7 minutes. The tools, their versions and the step each one runs are listed in `tools/README.rst`.

| target | what it runs |
|---|---|
| `make lint` | Verilator and slang lint of the top at 16 and at 2 PEs |
| `make elab` | synthesis lint with chip rules (latches, loops, undriven and multiply driven nets) |
| `make unit` | unit testbenches, the PE-array units also at 2 PEs |
| `make model` | the reference model's own tests and its cross-check against onnxruntime and NumPy |
| `make top` | top-level cases against the model at 16 PEs (`top-regress`) and at 2 PEs (`top-pe2`) |
| `make top-all` | every top-level case, the known failures and long cases included |
| `make top-target_56x56` and the other `top-target_*` | one measured target each, failing when its figure misses |
| `make top-long` | the long cases of `TOP_LONG`, outside the test command |
| `make formal` | 15 unit proofs at small sizes, part of `make test` |
| `make mutants` | 103 deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make coverage` | line, branch and functional coverage against the thresholds below |
| `make synth` | hierarchical synthesis at the slow corner (`NUM_PE=2` for the reduced array) |
| `make gate` | five gate-level cases from X on the netlist of `make synth` |
| `make gate-routed` | the same on the routed 2-PE netlist of `make pnr` |
| `make pnr` | layout at 2 PEs on ASAP7 through detailed route |
| `make equiv` | equivalence of the synthesized netlist and the RTL, module by module (`NUM_PE=2` for the reduced array) |
| `make equiv-routed` | equivalence of the routed 2-PE netlist and the synthesis netlist it was built from |
| `make top-verilator` | the top-level testbench built in Verilator |

The last seven targets stand outside the test command, as do `top-long`, `top-all` and the single cases.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| multiplier utilization, 56x56 64-to-64 3x3 stride 1, 50 % sparsity | at least 80 % | 92.6 % | `make top-target_56x56` |
| the same after another layer, weights read ahead | at least 80 % | 93.3 % | `make top-pf_target_56x56_chain` |
| multiplier utilization, 56x56 64-to-160 1x1, E = 3, G = 5, 50 % sparsity | at least 75 % | 75.1 % | `make top-target_pw_64x160` |
| the same after another layer, weights read ahead | at least 75 % | 75.8 % | `make top-pf_target_pw_64x160_chain` |
| depthwise 3x3 56x56, 64 channels, stride 1, layer cycles | at most 13,231 | 13,065 | `make top-target_dw` |
| the same at stride 2 | at most 13,624 | 13,387 | `make top-target_dw_s2` |
| the same with 16 channels | at most 7,568 | 6,100 | `make top-target_dw_c16` |
| the same, 28x28 with 256 channels | at most 14,088 | 14,370, missed | `make top-target_dw_c256` |
| depthwise 3x3 56x56, 64 channels, stride 1, no activation, two-row ring | at most 13,226 | 18,889, missed | `make top-target_dw_dense` |
| the same under ReLU with 70 % of outputs nonzero | at most 13,235 | 15,279, missed | `make top-target_dw_p30` |
| depthwise 3x3 56x56, 16 channels, stride 2, two-row ring | at most 3,364 | 5,140, missed | `make top-target_dw_c16_s2` |
| depthwise 3x3 84x84, 16 channels, stride 2, two-row ring | at most 8,422 | 10,004, missed | `make top-target_dw_84_c16_s2` |
| depthwise 7x7, 960 channels, cycles (a timing, not a target) | sum of tile bounds 17,271 | 18,180 | `make top-time_dw_c960` |
| benchmark network, sustained multiplier utilization | at least 65 % | 65.1 % | `make top-target_network` |
| benchmark network, frame time | at most 1,600,000 cycles | 1,181,455 | `make top-target_network` |
| dense ingest, cycles with RREADY low per tile load | at most 16 | 0 | `make top-target_ingest` |
| merge, input events per cycle per stream | at least 1.0 | 1.255 and 1.254 | `make top-target_merge` |
| global average pooling, input events per cycle | at least 1.0, the merge's figure | 2.26 | `make top-target_network` |
| activation read ratio, 56x56 3x3 layer | at most 1.1 | 1.007 | `make top-target_56x56` |
| the same, 56x56 1x1 layer | at most 1.1 | 1.016 | `make top-target_pw_64x160` |
| the same, 3x3 layer of three column strips | at most 1.1 | 1.063 | `make top-target_reads_strips` |
| dispatcher and fire compaction, share of logic area at 16 PEs | at most 15 % | 3.24 % | `make synth` |
| on-chip SRAM, macros and accumulator flops | 640 KiB | 638.0 KiB | `make synth` |
| logic area without macros at 16 PEs | | 840,086 um2 | `make synth` |
| worst setup slack at 384 MHz, slow corner, synthesis's layout estimate | no negative slack | -40 ps, missed | `make synth` |
| formal proofs | every proof decided | 15 pass, one only bounded, one at a reduced limit | `make formal` |
| mutants killed | every row, at most two waived | 99 killed, 4 proved equivalent, none waived | `make mutants` |
| gate-level cases on the 16-PE netlist from X | every case passes | 5 of 5 | `make gate` |
| gate-level cases on the routed 2-PE netlist from X | every case passes | 5 of 5 | `make gate-routed` |
| layout at 2 PEs, through detailed route | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every net routed, no router DRC violation, setup +157.3 ps at WC and +951.3 ps at BC, hold +41.7 ps at WC and +20.4 ps at BC | `make pnr` |
| layout at 2 PEs, core area | | 605,670 um2 at 45.6 % utilization | `make pnr` |
| equivalence of the 16-PE synthesis netlist with the RTL, module by module | every proof passes | 51 of 51 | `make equiv` |
| equivalence of the 2-PE synthesis netlist that layout starts from with the RTL | every proof passes | 51 of 51 | `make equiv NUM_PE=2 EQUIV_NETLIST=build/pnr_pe2/synth/cmb_top.v` |
| equivalence of the routed 2-PE netlist with that synthesis netlist | equivalent | equivalent | `make equiv-routed` |
| line and branch coverage of the design, 471 runs | 95 % lines, 90 % branches, 90 % lines per unit | 99.7 % lines, 99.2 % branches, per unit at least 99.0 % lines | `make coverage` |

The results page gives the counting rules of utilization and of the read ratio, the detail of every figure, and coverage and synthesis per unit.

## Release status

This is release 1.0. Every feature of the requirements is built and tested at the top level against the model, and no data corruption or hang is known. Two misses were accepted for the release after their attempts:

- the clock of 384 MHz is missed at 16 PEs by synthesis's layout estimate (-40 ps), while the 2-PE layout meets setup and hold at both corners,
- the depthwise cycle target at 256 channels is missed by 2 % (`top-target_dw_c256`).

Four more depthwise layers have since been measured against the cycle target, and all four miss it (below).

## Known issues

Each is described in full in `doc/results.rst`, section Known issues in detail.

- The clock of 384 MHz is missed at 16 PEs by 40 ps after five attempts (`make synth`).
- The descriptor check compares `weight_words` with the words a layer reads in DW mode only, so an inconsistent CONV or PW descriptor reads past its image, and no case covers it.
- The depthwise target at 256 channels is missed by 2 % after four attempts (`top-target_dw_c256`, in `TOP_KNOWN`).
- The depthwise target is missed on four more layers, all in `TOP_KNOWN`. A 56x56 64-channel layer with dense outputs needs 15,738 write beats against its bound of 13,226 cycles, and a 56x56 16-channel stride-2 layer 3,499 read beats against 3,364, so neither can meet it on the 128-bit port (`top-target_dw_dense`, `top-target_dw_c16_s2`). The same 64-channel layer with 70 % of outputs nonzero misses by 15 %, bound by the write channel once fire starts (`top-target_dw_p30`), and an 84x84 16-channel stride-2 layer by 19 %, bound by the read channel and its latency (`top-target_dw_84_c16_s2`).
- Fire pauses its reads of banks 0 to 5 while spill updates are in flight into its half, so fire of a tile taller than 3 rows waits for them.
- The pointer reader's entry ring has three weaknesses found by reading it, none seen to fail a case (one shows in `top-time_dw_c960`).
- The streams of a depthwise layer of several slices wait for input words in most cycles (`top-time_dw_c960`), and the widest stride-1 depthwise layer that can be tiled has 1,152 channels.
- The benchmark network meets its utilization target by a thin margin, and its case runs only in `make top-long` (`top-target_network`).
- The 1x1 target is met by a small margin, and dispatch waits for the whole first input tile and weight load (`top-target_pw_64x160`).
- A streamed layer reloads every block for every work unit and is paced by the weight loads (`top-st_conv_256`).
- The event store port's proof runs at 4 bursts in flight, and the depthwise issue proof is only bounded (`formal-hazard_issue_dw`).
- The DMA's read port withdraws an offered beat when a stop rises.
- A depthwise tile whose load fails may still get its tile job before the error reaches the sequencer; the flush drops it (`unit-cmdproc`, `dw`).
- If a stop is released without a flush while reads are outstanding, the DMA does not return to idle, which no top-level case can reach.
- The carry cases (`carry_*`, `pe2_carry_*`) do not judge whether an update met a fire.
- The known-value checks of unreset registers act only in the four-state cases of `TOP_X_CASES`.
- The CNT_CYCLES window of a command read ahead is loose, up to about 2,300 cycles.
- In the `ahead_chain_` cases a pointer entry read after its write but before the writer's last write response is caught by the order check alone.
- The read-ahead error cases under slow reads do not check that a read was outstanding at the error (`top-ahead_ptr_error_in_flight` and three others).
- Only the `lsb_` cases are shown to see a one-LSB change of every weight.
- `top-target_ingest` counts the cycles with RREADY low, not the span of a tile load.
- The top-level cases of the scratchpad request holds reach the clash only with the model seeds they use, and no unit checker states the merge write port's rule that a ring write never meets a waiting sum write (results page, section Testbench limits).
- The testbench does not check a case's array size against the top's, so a 2-PE case on the 16-PE top fails against the model.
- No test tells the command processor checker's rule for a job taken in the cycle of a done (`unit-cmdproc`, `take_at_done`) from a stricter one.
- The six longest measured cases run only in `make top-long`, and coverage also leaves out the 3x3 and 1x1 targets.
- Functional coverage leaves bins empty only for streamed depthwise weights and write-response stalls, and the full benchmark frame is left out of coverage.
- The FC neuron limits act only at 2 PEs, because at 16 PEs `out_c` above 4,096 fails first.
- A residual add holds at most 8,192 events per list of a storage tile (`top-merge_ibuf_overflow`).
- Depthwise layers on dense input are refused with `ERR_DESC_MODE`, because the dense path does not scatter.
