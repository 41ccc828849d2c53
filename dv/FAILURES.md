# Top-level test failures

Each case below fails against the reference model in the simulator at seeds 1 and 2, and in the Verilator build at seed 1. The case files come from `dv/model/gen_cases.py` and run with `make top-<case>`.

## param_error: a non-positive multiplier hangs the layer

Ring: LAYER at slot 0, INTERRUPT at slot 1.

| field | value |
|---|---|
| mode | CONV, 3x3, stride 1, padding 1, carry tiling, ReLU |
| input | 12 x 9 x 8, 30 % random events, one storage strip of 12 columns, band 1 |
| output | 16 channels, tile 12 x 3, out_band 0 |
| parameters | multiplier of channel 5 is 0, of channel 11 is -3 (0xFFFFFFFD), all others positive |

Expected, from the interface specification (sections Parameter word and Errors): the layer stops with `ERR_PARAM`.

| register | expected | seen 30,000 cycles after RING_HEAD |
|---|---|---|
| `STATUS` | HALTED set, BUSY clear | 0x1 (BUSY only) |
| `ERR_CAUSE` bits 7:0 and 31:16 | 0x1B, slot 0 | 0x00000000 |
| `IRQ_STATUS` | ERROR (0x2), `irq` high | 0x0, `irq` low |
| `RING_TAIL` | 0 | 0 |

The layer never completes and the watchdog ends the run. CONV layers whose multipliers are all positive pass.

## random_conv_10: halo columns held in a narrow neighbour strip are not loaded

| field | value |
|---|---|
| mode | CONV, 3x3, stride 2, padding 1, halo tiling, ReLU |
| input | 48 x 20 x 1, 33 % random events |
| input list | `in_strip_w` 2, `in_band` 2, `in_join` 1, one slice |
| output | 100 channels, 24 x 10, tile 1 x 1, `out_band` 2 |

Every storage strip of the input list is 2 columns wide, narrower than two bands. The specification places such a strip's columns in its left band first, so its right band is empty. Consumer strip j (j of 1 or more) needs input column 2j - 1 as its left halo, and the loading rule takes only the right band of storage strip j - 1, which is empty.

| result | expected (model) | seen |
|---|---|---|
| output region | 18,607 bytes differ, strip 0 matches | |
| `CNT_MACS` | 67,500 (full convolution) | 45,000 |

45,000 is exactly the MAC count of the convolution with column 2j - 1 left out of every strip j of 1 or more, so the block follows the loading rule as written. The model follows the section Arithmetic, which asks for the full convolution. The specification has to settle this corner, either by refusing `in_strip_w < 2 in_band` in the descriptor check or by loading the neighbour's last halo columns from whichever segment holds them. The test stays as it is until then.
