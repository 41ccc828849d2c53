Benchmark scene network
=======================

The block is sized by one figure: 65 % sustained multiplier utilization on the glasses' workload, four 640x480 tracking streams at 60 fps with networks of up to 1.5 G dense multiply-accumulates per frame, of which about 35 % are effectual. A frame then has 1,600,000 cycles at 384 MHz. We measure that figure on a whole scene network, run as the driver would run it: every layer and merge of one frame in one command ring with read-ahead, each list read by the next command in the format and strip layout the specification allows.

The layer table below was fixed before the network's first simulation and is not changed to suit a result. The case generator builds its descriptors from the table (section Cases).

Network
-------

The input is one 640x480 frame of one channel from a tracking camera, read as a dense tensor through the ingest. The scene is lit by the glasses' illuminator, so about 40 % of the pixels are above the black level and the rest are zero.

The network is built for this array:

- Most of the work is in 3x3 layers of stride 1 with 64 or more output channels, where an event fills all 576 multipliers.
- The front end reduces the frame to 1/8 of its width and height before the first wide layer, with a stem of 16 channels and a depthwise layer of stride 2, because a CONV layer issues one event per cycle and filter group, whatever its size.
- Downsampling is done by fused pooling where possible, which costs no issue cycles.
- Every layer but the head uses ReLU, projections included, so that every list stays sparse.
- Residual adds sit at 40x30 with 64 channels, where the merge reads few events.

It holds every layer kind of the specification:

- a 3x3 stride-2 stem on the dense frame, with fused 2x2 max pooling,
- 3x3 CONV layers, among them a block of two INT4 layers closed by a residual add (``conv6``, ``conv7``, ``add1``),
- an inverted-residual block of stride 1 with INT4 weights (``pw8``, ``dw9``, ``pw10``) closed by a residual add (``add2``),
- an inverted-residual block of stride 2 (``pw11``, ``dw12``, ``pw13``), whose projection streams its weights in two blocks of 64 input channels,
- a 3x3 layer with fused 2x2 average pooling (``conv5``),
- global average pooling to events and an FC head with index-tagged weights, a quarter of which are kept.

Channel counts are those after structured pruning, which kept four of every five channels of each hidden tensor. A 3x3 or 1x1 layer therefore had 1.56 times its dense work before pruning, and a depthwise layer, the stem and the head 1.25 times, because their channels are pruned on one side only. The generator draws weights uniformly over the INT8 or INT4 range, and sets each channel's bias so that about half of the channel's outputs are nonzero after activation and pooling. The sum of a residual add is denser: 66 % of the outputs of ``add1`` and 86 % of those of ``add2`` are nonzero.

Layer table
-----------

Sizes are the input width and height. Tiling gives ``tile_w`` x ``tile_h``, then strips x tiles. Every list is stored in row-major order. The dense MACs count every output's kernel window and channels, padding included. The effectual MACs are the model's ``CNT_MACS`` for the generated frame (seed 903). The peak is the share of the 576 multipliers that the mode's issue rate and the filters of an issue allow: one event per filter group and cycle in CONV mode, 9 kernel positions at stride 1 and 2.25 on average at stride 2, up to E events per cycle of ``G * pe_filters`` filters in PW mode, and one event of 9 products per PE and cycle in DW mode. The specification gives no issue rate for FC mode. Merges use no multiplier, and their rescaling products are left out of the totals.

.. list-table::
   :header-rows: 1

   * - layer
     - mode
     - size
     - channels
     - weights
     - act
     - tiling
     - dense MACs
     - effectual MACs
     - peak
   * - ``stem``
     - CONV 3x3 s2, max 2x2
     - 640x480
     - 1-16
     - INT8
     - ReLU
     - dense input, carry 40x6, 8x40
     - 11.06 M
     - 4.38 M
     - 6.2 %
   * - ``dw1``
     - DW s2
     - 160x120
     - 16
     - INT8
     - ReLU
     - carry 40x6, 2x10
     - 0.69 M
     - 0.34 M
     - 6.2 %
   * - ``conv2``
     - CONV 3x3 s1
     - 80x60
     - 16-64
     - INT8
     - ReLU
     - carry 40x3, 2x20
     - 44.24 M
     - 20.32 M
     - 100 %
   * - ``conv3``
     - CONV 3x3 s1
     - 80x60
     - 64-64
     - INT8
     - ReLU
     - carry 40x3, 2x20
     - 176.95 M
     - 88.10 M
     - 100 %
   * - ``conv4``
     - CONV 3x3 s1
     - 80x60
     - 64-64
     - INT8
     - ReLU
     - carry 40x3, 2x20
     - 176.95 M
     - 87.37 M
     - 100 %
   * - ``conv5``
     - CONV 3x3 s1, avg 2x2
     - 80x60
     - 64-64
     - INT8
     - ReLU
     - carry 40x6, 2x10
     - 176.95 M
     - 85.87 M
     - 100 %
   * - ``conv6``
     - CONV 3x3 s1
     - 40x30
     - 64-192
     - INT4
     - ReLU
     - carry 20x3, 2x10
     - 132.71 M
     - 64.44 M
     - 100 %
   * - ``conv7``
     - CONV 3x3 s1
     - 40x30
     - 192-64
     - INT4
     - ReLU
     - carry 20x3, 2x10
     - 132.71 M
     - 61.82 M
     - 100 %
   * - ``add1``
     - MERGE add (``conv7``, ``conv5``)
     - 40x30
     - 64
     -
     - ReLU
     - strip 20, band 1
     -
     -
     -
   * - ``pw8``
     - PW s1
     - 40x30
     - 64-192
     - INT4
     - ReLU
     - halo 20x5, 2x6, 2 slices, E 4, G 4, F 24
     - 14.75 M
     - 9.73 M
     - 66.7 %
   * - ``dw9``
     - DW s1
     - 40x30
     - 192
     - INT4
     - ReLU
     - carry 20x3, 2x10
     - 2.07 M
     - 0.98 M
     - 25 %
   * - ``pw10``
     - PW s1
     - 40x30
     - 192-64
     - INT4
     - ReLU
     - halo 20x5, 2x6, E 4, G 4, F 16
     - 14.75 M
     - 7.42 M
     - 44.4 %
   * - ``add2``
     - MERGE add (``pw10``, ``add1``)
     - 40x30
     - 64
     -
     - ReLU
     - strip 20, band 1
     -
     -
     -
   * - ``pw11``
     - PW s1
     - 40x30
     - 64-128
     - INT8
     - ReLU
     - halo 20x5, 2x6, E 4, G 4, F 32
     - 9.83 M
     - 8.48 M
     - 88.9 %
   * - ``dw12``
     - DW s2
     - 40x30
     - 128
     - INT8
     - ReLU
     - carry 10x3, 2x5
     - 0.35 M
     - 0.17 M
     - 6.2 %
   * - ``pw13``
     - PW s1, streamed
     - 20x15
     - 128-192
     - INT8
     - ReLU
     - halo 20x5, 1x3, 2 slices, E 4, G 4, F 32, 2 blocks of 64
     - 7.37 M
     - 3.69 M
     - 66.7 %
   * - ``gap``
     - MERGE GAP to events
     - 20x15
     - 192
     -
     - ReLU
     - strip 20, 2 slices
     -
     -
     -
   * - ``fc``
     - FC
     - 1x1
     - 192-64
     - INT8, index-tagged
     - none
     - 192 inputs
     - 0.01 M
     - 0.003 M
     - not given

The pruned network has 901.4 M dense MACs, and 1,404 M before pruning. The layers' effectual MACs are 443.1 M, which is 49.2 % of the pruned work and 31.6 % of the work before pruning. At 65 % utilization they take 1,183,000 cycles.

Lists and tiling
~~~~~~~~~~~~~~~~

The tiles follow from the descriptor rules. The depthwise layers take the tiles of the specification's depthwise tiling rule, and every other layer's strip is chosen so that its list is read in whole storage strips. At 40x30 every list has strips of 20 columns, which ``dw9`` takes as its tile width and ``dw12`` reads at stride 2 as two strips of 10 outputs. The stem's pooled strips of 20 columns are joined four at a time by ``dw1``. A list has a band of one column where a 3x3 or depthwise layer reads it, and the lists of a residual add share that band. An input buffer holds the fullest input tile of the layer, with 2, 4 or 8 banks each for A and B, because tiles of a lit region of the frame hold far more events than the average. Consecutive layers alternate between the two weight sub-banks, so that a layer's weights can be read ahead while the layer before it runs.

Figures
-------

The network's sustained utilization is the layers' effectual MACs over 576 times its cycles, from the first command fetch to the last write response. The frame time is the same span. Each layer's own utilization is its ``CNT_MACS`` over 576 times its ``CNT_CYCLES``, which the testbench reads back as each command completes.

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - sustained utilization over the frame
     - at least 65 %
   * - frame time
     - at most 1,600,000 cycles

Cases
-----

The generator draws the frame, weights and parameters, places every list, descriptor and command in DRAM and runs the reference model over the whole ring. The testbench checks every output list, the residual sums and the FC vector against the model, reads back every command's counters as it completes and checks them as the other top-level cases do.

.. list-table::
   :header-rows: 1

   * - case
     - frame
     - use
   * - ``network_smoke``
     - 128x96
     - the same ring on a small frame, for the chaining of layers and merges, with its figures printed but not judged
   * - ``target_network``
     - 640x480
     - the frame of the table, judged against both targets

The full frame ran in 142 s of wall time in the simulator in the last run of ``make top-long``, compilation included, and would take about an hour in the coverage build. It therefore stands outside ``make top`` and ``make coverage`` as a long case, and ``make top-target_network`` runs it for the README. ``network_smoke`` runs the same ring in both.

Results
-------

``make top-target_network`` measured the frame at 65.1 % sustained utilization, against the 65 % target, in 1,181,093 cycles, within the 1,600,000-cycle limit. The layers' ``CNT_CYCLES`` add up to 1,106,991 cycles, and the merges take most of the rest. Every list, the residual sums and the FC vector match the model, and every command's counters pass their checks.

.. list-table::
   :header-rows: 1

   * - command
     - cycles
     - utilization
     - peak
     - stalls (hazard, input, output, weight, block)
   * - ``stem``
     - 162,589
     - 4.7 %
     - 6.2 %
     - 3,102, 820, 0, 0, 0
   * - ``dw1``
     - 25,576
     - 2.3 %
     - 6.2 %
     - 0, 24,887, 0, 0, 0
   * - ``conv2``
     - 40,547
     - 87.0 %
     - 100 %
     - 1,975, 160, 958, 0, 0
   * - ``conv3``
     - 162,372
     - 94.2 %
     - 100 %
     - 0, 160, 914, 0, 0
   * - ``conv4``
     - 160,858
     - 94.3 %
     - 100 %
     - 0, 160, 961, 0, 0
   * - ``conv5``
     - 158,883
     - 93.8 %
     - 100 %
     - 0, 80, 4, 0, 0
   * - ``conv6``
     - 125,531
     - 89.1 %
     - 100 %
     - 405, 80, 624, 0, 0
   * - ``conv7``
     - 119,453
     - 89.9 %
     - 100 %
     - 0, 80, 126, 0, 0
   * - ``add1``
     - 27,054
     - 
     - 
     - input 900, output 0
   * - ``pw8``
     - 29,903
     - 56.5 %
     - 66.7 %
     - 0, 96, 552, 125, 0
   * - ``dw9``
     - 17,538
     - 9.7 %
     - 25 %
     - 6,120, 3,397, 1,324, 0, 0
   * - ``pw10``
     - 47,022
     - 27.4 %
     - 44.4 %
     - 0, 48, 13, 0, 0
   * - ``add2``
     - 34,382
     - 
     - 
     - input 438, output 0
   * - ``pw11``
     - 19,451
     - 75.7 %
     - 88.9 %
     - 0, 48, 716, 77, 0
   * - ``dw12``
     - 9,393
     - 3.1 %
     - 6.2 %
     - 0, 8,923, 184, 0, 0
   * - ``pw13``
     - 20,041
     - 32.0 %
     - 66.7 %
     - 0, 48, 186, 0, 5,812
   * - ``gap``
     - 12,634
     - 
     - 
     - input 237, output 0
   * - ``fc``
     - 7,834
     - 0.1 %
     - not given
     - 0, 4, 0, 26, 0

The 3x3 layers run close to their peak. The frame loses most of its cycles in three places:

- The stem takes 14 % of the frame for 1 % of the work. It issues about one event per cycle, and at stride 2 an event of the single input channel reaches 2.25 outputs of 16 filters on average.
- The merges take 6 % of the frame. Global average pooling reads 2.28 events per cycle (28,802 events in 12,634 cycles), because it adds the events of one word of sums in one cycle. The residual adds read 2.8 and 2.6 input events per cycle over both lists.
- The resident 1x1 layers reach 62 % to 85 % of their peak, and the streamed ``pw13`` reaches 48 %, waiting 5,812 of its cycles for weight blocks.

The depthwise layers count the cycles in which their streams wait for the words of a tile that is still loading as input stalls.
