import numpy as np

import gen_cases_more as more
from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, BANK_WORDS, ERR_DESC_STRIP, ERR_DESC_WEIGHTS, ERR_IBUF_OVERFLOW, ERR_NONE,
    EVENTS_PER_WORD, ID_VALUE, IRQ_CMD, MAX_TILE_COLS, MAX_TILE_ROWS, MODE_CONV, MODE_DW, MODE_PW, NUM_PE,
    OP_INTERRUPT, OP_LAYER, POOL_2X2, POOL_3X3, POOL_NONE, REG_CNT_LAYERS, REG_ID, REG_RING_TAIL, REG_STATUS,
    SLICE_CH, ceil_div, depthwise_sums, dw_weight_words, storage_tile,
)

DW_HALF_WORDS = 128
REGION_CHANNELS = SLICE_CH // NUM_PE

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None


# LAYERS
def dw_desc(*, in_w, in_h, channels, tile_w, tile_h, stride=1, pad=1, carry=False, act=ACT_RELU, **settings):
    return more.layer_desc(MODE_DW, in_w=in_w, in_h=in_h, in_c=channels, out_c=channels, tile_w=tile_w,
                           tile_h=tile_h, ksize=3, stride=stride, pad=pad, carry=carry, act=act, **settings)


def dw_weights(rng, channels):
    return rng.integers(-128, 128, size=(channels, 3, 3)).astype(np.int64)


def dw_layer(case, desc, *, inputs=None, source=None, weights=None, params=None, density=0.4, check=True):
    if weights is None:
        weights = dw_weights(case.rng, desc.out_c)
    layer = more.place_layer(case, desc, inputs=inputs, source=source, weights=weights, params=params,
                             density=density, check=check)
    if check and layer.max_tile_events(layer.inputs) > desc.ibuf_events():
        raise ValueError(f"{case.name}: an event bank overflows")
    return layer


def dw_single(case, density=0.4, inputs=None, **settings):
    layer = dw_layer(case, dw_desc(**settings), inputs=inputs, density=density)
    more.single(case, layer)
    return layer


# TILING RULE
def region_channels(channels):
    """Channels of the fullest PE region of a slice."""
    return min(ceil_div(channels, NUM_PE), REGION_CHANNELS)


def dense_positions(desc):
    """Input positions inside the layer of the largest input tile."""
    largest = 0
    for strip in range(desc.strips):
        left, right = desc.input_cols(strip)
        columns = min(right, desc.in_w - 1) - max(left, 0) + 1
        for tile in range(desc.tiles):
            top, bottom = desc.owned_rows(tile)
            largest = max(largest, (bottom - top) * columns)
    return largest


def dw_tiling(*, in_w, in_h, channels, stride=1, pad=1, pool=POOL_NONE, **settings):
    """The tiling a driver picks for a depthwise layer: carry tiling when the layer allows it, then the fewest
    strips and of those the fewest tiles whose accumulator words fit and whose largest input tile stays within
    the limit of its bank region even when every input position holds an event in every channel. Strips and
    tiles are then evened out over the layer."""
    slices = ceil_div(channels, SLICE_CH)
    positions = EVENTS_PER_WORD * (DW_HALF_WORDS // slices) // region_channels(channels)
    carry = slices == 1 and pool != POOL_3X3
    step = 2 if pool != POOL_NONE else 1
    probe = dw_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=1, tile_h=1, stride=stride, pad=pad,
                    pool=pool)
    out_w, out_h = probe.out_w, probe.out_h
    unit = (6 if pool != POOL_NONE else 3) if carry else step
    best = None
    for tile_h in range(unit, MAX_TILE_ROWS + 1, unit):
        for tile_w in range(step, min(out_w, MAX_TILE_COLS) + 1, step):
            desc = dw_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=tile_w, tile_h=tile_h, stride=stride,
                           pad=pad, pool=pool, carry=carry)
            if not (desc.check_acc() and desc.check_tile() and desc.check_carry()):
                break
            if dense_positions(desc) > positions:
                break
            units = (desc.strips, desc.tiles)
            if best is None or units < best[0]:
                best = (units, tile_w, tile_h)
    if best is None:
        raise ValueError(f"no depthwise tiling for {channels} channels at stride {stride}")
    (strips, tiles), tile_w, tile_h = best
    tile_w = ceil_div(ceil_div(out_w, strips), step) * step
    tile_h = min(tile_h, ceil_div(ceil_div(out_h, tiles), unit) * unit)
    return dict(in_w=in_w, in_h=in_h, channels=channels, stride=stride, pad=pad, pool=pool, carry=carry,
                tile_w=tile_w, tile_h=tile_h, **settings)


def pe_channels(channels, pe):
    return list(range(pe, channels, NUM_PE))


def tile_events(desc, inputs):
    """Events loaded by every input tile, halo rows and band columns included, in work unit order."""
    counts = []
    for strip in range(desc.strips):
        left, right = desc.input_cols(strip)
        for tile in range(desc.tiles):
            top, bottom = desc.owned_rows(tile)
            block = inputs[top:bottom, max(left, 0):min(right, desc.in_w - 1) + 1, :]
            counts.append((strip, tile, int(np.count_nonzero(block))))
    return counts


# PLAIN LAYERS
def case_dw_c16_s1(case):
    dw_single(case, in_w=20, in_h=12, channels=16, tile_w=20, tile_h=3)


def case_dw_c32_s1_carry(case):
    dw_single(case, in_w=24, in_h=12, channels=32, tile_w=24, tile_h=3, carry=True, act=ACT_NONE)


def case_dw_c64_s2(case):
    dw_single(case, in_w=24, in_h=18, channels=64, tile_w=12, tile_h=3, stride=2, act=ACT_RELU6, relu6_code=60)


def case_dw_c64_s2_carry(case):
    dw_single(case, in_w=23, in_h=17, channels=64, tile_w=12, tile_h=3, stride=2, carry=True, act=ACT_NONE)


def case_dw_c960_s1(case):
    # Slices of 576 and 384 channels, read from a list of two slices.
    layer = dw_single(case, density=0.3, in_w=6, in_h=5, channels=960, tile_w=6, tile_h=3, in_slices=2,
                      out_band=1)
    if layer.layout.slices != 2:
        raise ValueError("the output must have two slices")


def case_dw_c960_s2(case):
    # Each input tile has up to 45 positions, so a density of 0.2 keeps the 36 channels of a region well below
    # their 512 events.
    dw_single(case, density=0.2, in_w=9, in_h=8, channels=960, tile_w=5, tile_h=2, stride=2, act=ACT_NONE)


def case_dw_multistrip_halo(case):
    dw_single(case, in_w=40, in_h=12, channels=32, tile_w=10, tile_h=3, in_band=1, out_band=1)


def case_dw_join2_carry(case):
    dw_single(case, in_w=32, in_h=9, channels=64, tile_w=16, tile_h=3, carry=True, in_strip_w=8, in_join=2,
              in_band=1, out_band=2)


def case_dw_wide_band_halo_s2(case):
    # Bands of 3 columns against a left halo of 1, so the loader drops two of the three columns it takes from the
    # right band of the strip to the left.
    dw_single(case, in_w=36, in_h=14, channels=48, tile_w=6, tile_h=2, stride=2, in_band=3, out_band=1,
              act=ACT_NONE)


def case_dw_padded_border(case):
    channels = 64
    border = base.random_codes(case.rng, (12, 12, channels), 0.8)
    inputs = np.zeros_like(border)
    inputs[[0, 11], :, :] = border[[0, 11], :, :]
    inputs[:, [0, 11], :] = border[:, [0, 11], :]
    dw_single(case, inputs=inputs, in_w=12, in_h=12, channels=channels, tile_w=6, tile_h=3, in_band=1,
              out_band=1, act=ACT_NONE)


def case_dw_pad2_edges(case):
    # Padding 2 reaches two columns past the layer on each side, and every row is read by two halo tiles.
    dw_single(case, in_w=14, in_h=10, channels=32, tile_w=8, tile_h=2, pad=2, in_band=2, out_band=1)


def case_dw_s2_p0_edges(case):
    # Without padding the last row and column reach no output under stride 2, so they are dropped unissued.
    channels = 32
    inputs = base.random_codes(case.rng, (16, 16, channels), 0.2)
    inputs[15, :, :] = base.random_codes(case.rng, (16, channels), 0.9)
    inputs[:, 15, :] = base.random_codes(case.rng, (16, channels), 0.9)
    dw_single(case, inputs=inputs, in_w=16, in_h=16, channels=channels, tile_w=4, tile_h=3, stride=2, pad=0)


def case_dw_s2_carry_drops(case):
    # Under stride 2 without padding, even rows reach two output rows, odd rows one and the last row (17) none.
    channels = 16
    inputs = base.random_codes(case.rng, (18, 17, channels), 0.3)
    inputs[16:, :, :] = base.random_codes(case.rng, (2, 17, channels), 0.9)
    dw_single(case, inputs=inputs, in_w=17, in_h=18, channels=channels, tile_w=8, tile_h=3, stride=2, pad=0,
              carry=True, in_band=1)


def case_dw_eventless_tile(case):
    # Carry tile 1 loads no event, and its biases alone give outputs.
    channels = 32
    inputs = base.random_codes(case.rng, (12, 12, channels), 0.3)
    inputs[4:7, :, :] = 0
    weights = dw_weights(case.rng, channels)
    params = (case.rng.integers(2000, 60000, size=channels), np.full(channels, 1 << 12), np.full(channels, 20))
    desc = dw_desc(in_w=12, in_h=12, channels=channels, tile_w=12, tile_h=3, carry=True)
    more.single(case, dw_layer(case, desc, inputs=inputs, weights=weights, params=params))


def case_dw_forwarding(case):
    # Channel 5 is dense, so PE 5 updates overlapping windows back to back.
    channels = 64
    inputs = base.random_codes(case.rng, (9, 24, channels), 0.05)
    inputs[:, :, 5] = base.random_codes(case.rng, (9, 24), 1.0)
    inputs[2:5, 4:20, 21] = base.random_codes(case.rng, (3, 16), 1.0)
    dw_single(case, inputs=inputs, in_w=24, in_h=9, channels=channels, tile_w=24, tile_h=3, carry=True,
              act=ACT_NONE)


def case_dw_chan_major(case):
    dw_single(case, in_w=18, in_h=8, channels=80, tile_w=6, tile_h=2, chan_major=1, in_band=1, out_band=1,
              act=ACT_NONE)


# RUN-AHEAD
def run_ahead_case(case, carry):
    """PE 5 has no event in the first two tiles and a dense third tile, while the other PEs are dense in the first
    two and sparse in the third, which therefore loads quickly. PE 5 reaches tile 2, whose half is tile 0's, while
    tile 0 is still being fired."""
    channels, in_w = 64, 24
    desc = dw_desc(in_w=in_w, in_h=15, channels=channels, tile_w=in_w, tile_h=3, carry=carry, act=ACT_NONE)
    first_two = set(range(*desc.owned_rows(0))) | set(range(*desc.owned_rows(1)))
    third = set(range(*desc.owned_rows(2)))
    late = pe_channels(channels, 5)
    others = [c for c in range(channels) if c % NUM_PE != 5]
    inputs = base.random_codes(case.rng, (15, in_w, channels), 0.3)
    for row in sorted(first_two | third):
        if row in first_two:
            inputs[row, :, late] = 0
        if row in first_two - third:
            inputs[row, :, others] = base.random_codes(case.rng, (len(others), in_w), 0.9)
        if row in third:
            inputs[row, :, others] = base.random_codes(case.rng, (len(others), in_w), 0.05)
        if row in third - first_two:
            inputs[row, :, late] = base.random_codes(case.rng, (len(late), in_w), 1.0)
    more.single(case, dw_layer(case, desc, inputs=inputs))


def case_dw_run_ahead_carry(case):
    run_ahead_case(case, True)


def case_dw_run_ahead_halo(case):
    run_ahead_case(case, False)


# POOLING
def case_dw_pool_max2x2(case):
    dw_single(case, in_w=20, in_h=13, channels=64, tile_w=10, tile_h=4, pool=POOL_2X2, act=ACT_NONE, out_band=1)


def case_dw_pool_avg2x2_carry(case):
    dw_single(case, in_w=16, in_h=14, channels=32, tile_w=16, tile_h=6, carry=True, pool=POOL_2X2, pool_avg=1)


def case_dw_pool_max3x3(case):
    dw_single(case, in_w=15, in_h=11, channels=48, tile_w=4, tile_h=4, pool=POOL_3X3)


def case_dw_pool_avg3x3(case):
    dw_single(case, in_w=15, in_h=11, channels=48, tile_w=4, tile_h=4, pool=POOL_3X3, pool_avg=1)


# EVENT BANK LIMIT
def bank_limit_case(case, overflow):
    """PE 3's eight channels fill tile 1's four input rows and 32 columns: 1,024 events, exactly a bank. The
    other banks stay far below it, while the tile holds several thousand events. One more event overflows."""
    channels, in_w, in_h = 128, 33, 8
    inputs = base.random_codes(case.rng, (in_h, in_w, channels), 0.4)
    full = pe_channels(channels, 3)
    inputs[:, :, full] = 0
    inputs[1:5, 0:32, full] = base.random_codes(case.rng, (4, 32, len(full)), 1.0)
    if overflow:
        inputs[3, 32, full[-1]] = 17
    desc = dw_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=in_w, tile_h=2, act=ACT_NONE)
    layer = dw_layer(case, desc, inputs=inputs, check=not overflow)
    largest = layer.max_tile_events(inputs)
    if largest != (1025 if overflow else 1024):
        raise ValueError(f"{case.name}: the fullest bank holds {largest} events")
    return layer


def case_dw_bank_full(case):
    more.single(case, bank_limit_case(case, False))


def case_dw_bank_overflow(case):
    error_and_clear(case, bank_limit_case(case, True))


# SLICE REGIONS
def case_dw_c1200_s1(case):
    # Slices of 576, 576 and 48 channels, read from a list of three slices. Each bank half holds three regions
    # of 42 words.
    layer = dw_single(case, density=0.25, in_w=6, in_h=5, channels=1200, tile_w=6, tile_h=3, in_slices=3,
                      out_band=1)
    if layer.layout.slices != 3:
        raise ValueError(f"{case.name}: the output must have three slices")


def case_dw_c1200_s2(case):
    dw_single(case, density=0.15, in_w=9, in_h=8, channels=1200, tile_w=5, tile_h=2, stride=2, act=ACT_NONE)


def fullest_pe(desc, inputs):
    """Most events that one PE bank takes from any input tile, all slices together."""
    largest = 0
    for strip in range(desc.strips):
        left, right = desc.input_cols(strip)
        for tile in range(desc.tiles):
            top, bottom = desc.input_rows(tile)
            block = inputs[max(top, 0):max(bottom + 1, 0), max(left, 0):max(right + 1, 0), :]
            largest = max(largest, *(int(np.count_nonzero(block[:, :, pe::NUM_PE])) for pe in range(NUM_PE)))
    return largest


def region_limit_layer(case, overflow):
    """Sixteen of PE 3's 24 channels in slice 1 fill tile 1's four input rows and eight columns: 512 events,
    exactly one region of a two-slice layer. Slice 0 stays sparse, so no PE bank comes near 1,024 events in
    total. One more event overflows the region."""
    channels, in_w, in_h = 960, 8, 8
    inputs = base.random_codes(case.rng, (in_h, in_w, channels), 0.1)
    region = [channel for channel in pe_channels(channels, 3) if channel >= SLICE_CH]
    inputs[:, :, region] = 0
    inputs[1:5, :, region[:16]] = base.random_codes(case.rng, (4, in_w, 16), 1.0)
    if overflow:
        inputs[2, 3, region[16]] = -9
    desc = dw_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=in_w, tile_h=2, act=ACT_NONE)
    layer = dw_layer(case, desc, inputs=inputs, check=not overflow)
    largest = layer.max_tile_events(inputs)
    if desc.ibuf_events() != 512 or largest != 512 + int(overflow):
        raise ValueError(f"{case.name}: the fullest region holds {largest} events")
    if fullest_pe(desc, inputs) >= 1024:
        raise ValueError(f"{case.name}: a PE bank holds 1,024 events or more")
    return layer


def case_dw_region_overflow(case):
    """The first layer overflows its slice-1 region and stops, and after CLEAR a layer that fills the region
    exactly runs to the end."""
    failing = region_limit_layer(case, True)
    clean = region_limit_layer(case, False)
    case.program()
    case.push(OP_LAYER, failing)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("error")
    if case.block.err_cause & 0xFF != ERR_IBUF_OVERFLOW:
        raise ValueError(f"{case.name}: the model reports cause {case.block.err_cause & 0xFF:x}")
    more.expect_chip_error(case, "error")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


# DESCRIPTOR CHECKS
def case_dw_desc_error_ring(case):
    # The ring in banks 8 to 15 overlaps the per-PE event banks.
    desc = dw_desc(in_w=12, in_h=6, channels=32, tile_w=12, tile_h=3)
    desc.ring_bank = 8
    more.descriptor_error(case, desc, weights=dw_weights(case.rng, 32))


def case_dw_desc_error_acc(case):
    # 9 groups of 2 x 4 words need 72 words against 28.
    desc = dw_desc(in_w=12, in_h=6, channels=576, tile_w=12, tile_h=6)
    more.descriptor_error(case, desc, weights=dw_weights(case.rng, 576), density=0.05)


def refused_case(case, **changes):
    """A legal DW layer whose descriptor is then changed into one the checks refuse."""
    desc = dw_desc(in_w=12, in_h=6, channels=32, tile_w=12, tile_h=3)
    layer = dw_layer(case, desc)
    for name, value in changes.items():
        setattr(desc, name, value)
    if desc.check() == ERR_NONE:
        raise ValueError(f"{case.name}: the changed descriptor passes its checks")
    case.put(layer.address, desc.pack())
    run_refused(case, layer)


def case_dw_desc_error_kernel(case):
    refused_case(case, ksize=5, pad=2)


def case_dw_desc_error_int4(case):
    # INT4 kernels are legal in DW mode, but streamed ones are not.
    refused_case(case, int4=1, blocks=2, block_channels=16)


def case_dw_desc_error_dense(case):
    refused_case(case, in_dense=1, dense_row_stride=12 * 32, dense_pixel_bytes=32)


def case_dw_desc_error_channels(case):
    refused_case(case, out_c=16)


def run_refused(case, layer):
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("error")
    more.expect_chip_error(case, "error")
    case.script.append("axi_idle")
    case.script.append("no_data_traffic")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def refusals_then_clean(case, refused, clean):
    """Each (layer, cause) of refused fails its descriptor check in turn, the ring halting and being cleared each
    time, and then the clean layer runs."""
    case.program()
    for layer, _ in refused:
        case.push(OP_LAYER, layer)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    for index, (layer, cause) in enumerate(refused):
        label = f"refused{index + 1}"
        case.wait_irq(label)
        if base.outcome_of(case, layer).error != cause:
            raise ValueError(f"{case.name}: {label} is refused with {base.outcome_of(case, layer).error:#x}")
        more.expect_chip_error(case, label)
        case.script.append("axi_idle")
        case.script.append("no_data_traffic")
        case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def short_words_layer(case, channels, int4=0, *, weight_cut=0, param_cut=0, **settings):
    """A legal DW layer whose descriptor then names weight_cut fewer weight words or param_cut fewer parameter
    words than the layer reads. Parameters go first and the weights at word 128, so that the shortened image
    lies well inside the sub-bank."""
    desc = dw_desc(channels=channels, **settings)
    desc.int4 = int4
    weights = case.rng.integers(-8, 8, size=(channels, 3, 3)) if int4 else None
    layer = dw_layer(case, desc, weights=weights)
    desc.param_base, desc.weight_base = 0, 128
    if desc.weight_words != dw_weight_words(desc) or desc.check() != ERR_NONE:
        raise ValueError(f"{case.name}: the moved descriptor fails check {desc.check():#x}")
    desc.weight_words -= weight_cut
    desc.param_words -= param_cut
    case.put(layer.address, desc.pack())
    return layer


def case_desc_error_dw_words(case):
    # 576 channels are one slice of nine groups: one weight word of nine, eight parameter words of nine, and
    # four INT4 weight words of five.
    shape = dict(in_w=6, in_h=6, tile_w=6, tile_h=3)
    refused = [(short_words_layer(case, 576, weight_cut=8, **shape), ERR_DESC_WEIGHTS),
               (short_words_layer(case, 576, param_cut=1, **shape), ERR_DESC_WEIGHTS),
               (short_words_layer(case, 576, 1, weight_cut=1, **shape), ERR_DESC_WEIGHTS)]
    clean = dw_layer(case, dw_desc(channels=576, act=ACT_RELU6, relu6_code=90, **shape))
    refusals_then_clean(case, refused, clean)


# ERRORS, RESET AND SEQUENCES
def error_and_clear(case, layer):
    base.error_then_interrupt(case, layer)
    more.expect_chip_error(case, "error")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_dw_param_error(case):
    # Channel 700 is in slice 1, group 1, lane 3 of PE 12, so its multiplier is read only by the second work unit.
    channels = 960
    inputs = base.random_codes(case.rng, (5, 6, channels), 0.2)
    weights = dw_weights(case.rng, channels)
    bias, mult, shift = base.scaled_params(case.rng, depthwise_sums(inputs, weights, 1, 1))
    mult[700] = 0
    desc = dw_desc(in_w=6, in_h=5, channels=channels, tile_w=6, tile_h=3)
    error_and_clear(case, dw_layer(case, desc, inputs=inputs, weights=weights, params=(bias, mult, shift)))


def case_dw_out_overflow(case):
    desc = dw_desc(in_w=16, in_h=9, channels=32, tile_w=16, tile_h=3, carry=True)
    layer = dw_layer(case, desc, density=0.4)
    # No byte past the shortened region may be written, so its write window shrinks too.
    window = f"window {desc.out_region:x} {desc.out_region + desc.out_region_bytes:x}"
    desc.out_region_bytes = base.align16(layer.used // 2)
    case.script[case.script.index(window)] = f"window {desc.out_region:x} {desc.out_region + desc.out_region_bytes:x}"
    case.put(layer.address, desc.pack())
    error_and_clear(case, layer)


def twin_layers(case, **settings):
    """Two DW layers on one input with one set of weights and parameters, each writing its own region."""
    desc = dw_desc(**settings)
    inputs = base.random_codes(case.rng, (desc.in_h, desc.in_w, desc.in_c), 0.4)
    weights = dw_weights(case.rng, desc.out_c)
    params = base.scaled_params(case.rng, depthwise_sums(inputs, weights, desc.stride, desc.pad))
    return [dw_layer(case, dw_desc(**settings), inputs=inputs, weights=weights, params=params) for _ in range(2)]


def case_dw_dma_read_error(case):
    failing, clean = twin_layers(case, in_w=16, in_h=24, channels=64, tile_w=16, tile_h=3, carry=True)
    base.inject_input_read_error(case, failing)
    base.layer_error_then_clean(case, failing, clean)


def case_dw_dma_write_error(case):
    failing, clean = twin_layers(case, in_w=20, in_h=18, channels=32, tile_w=10, tile_h=2, stride=2, out_band=1)
    base.inject_output_write_error(case, failing)
    base.layer_error_then_clean(case, failing, clean)


def case_dw_reset_mid_traffic(case):
    """Reset while a DW layer has reads outstanding and again while it writes, then run it to the end."""
    layer = dw_layer(case, dw_desc(in_w=32, in_h=18, channels=64, tile_w=32, tile_h=3, carry=True), density=0.5)
    desc = layer.desc
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    for reads, writes in ((4, 0), (0, 2)):
        case.script.append(f"wait_traffic {reads} {writes} {case.cycles}")
        case.script.append("reset 4")
        case.block.reset()
        case.expect(REG_ID, ID_VALUE, label="after_reset.ID")
        for offset, name in ((REG_STATUS, "STATUS"), (REG_RING_TAIL, "RING_TAIL"), (REG_CNT_LAYERS, "CNT_LAYERS")):
            case.expect(offset, 0, label=f"after_reset.{name}")
        case.script.append("expect_irq 0")
        case.fill(desc.out_region, desc.out_region_bytes, now=True)
        case.fill(desc.out_ptab, 16 * layer.layout.table_entries(), now=True)
        case.program()
        case.next_slot = 2
        case.go()
    case.wait_irq("rerun")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "rerun")
    case.counters("rerun", base.outcome_of(case, layer))


def case_dw_abort_mid_layer(case):
    """ABORT while a DW layer writes its output, then a clean DW layer after enabling again."""
    aborted = dw_layer(case, dw_desc(in_w=32, in_h=18, channels=64, tile_w=32, tile_h=3, carry=True), density=0.5)
    clean = dw_layer(case, dw_desc(in_w=16, in_h=9, channels=32, tile_w=16, tile_h=3, act=ACT_NONE))
    case.program()
    case.push(OP_LAYER, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_traffic 0 1 {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "before_abort.STATUS.BUSY")
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean])
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_dw_between_pw_conv(case):
    """PW, DW and CONV layers chained in one ring with no barrier, alternating weight sub-banks."""
    pw_desc = more.layer_desc(MODE_PW, in_w=16, in_h=12, in_c=24, out_c=64, tile_w=16, tile_h=3, act=ACT_RELU,
                              groups=(2, 8, 4), out_band=1)
    pw = more.place_layer(case, pw_desc, density=0.4)
    desc = dw_desc(in_w=16, in_h=12, channels=64, tile_w=16, tile_h=3, carry=True, in_slices=pw.layout.slices,
                   out_band=1)
    desc.weight_sub = 1
    dw = dw_layer(case, desc, source=more.stream_of(pw))
    conv_desc = more.layer_desc(MODE_CONV, in_w=16, in_h=12, in_c=64, out_c=32, tile_w=16, tile_h=3, carry=True,
                                act=ACT_NONE)
    conv = more.place_layer(case, conv_desc, source=more.stream_of(dw))
    more.run_commands(case, [pw, dw, conv], "chain")
    more.compare_all(case, [("pw", pw), ("dw", dw), ("conv", conv)])
    case.counters("conv", base.outcome_of(case, conv))


def case_dw_after_dw(case):
    # A stride-2 DW layer reads the list of a stride-1 DW layer of 960 channels in two slices.
    first = dw_layer(case, dw_desc(in_w=8, in_h=6, channels=960, tile_w=8, tile_h=3, out_band=1),
                     density=0.3)
    desc = dw_desc(in_w=8, in_h=6, channels=960, tile_w=4, tile_h=1, stride=2, in_slices=2, in_band=1,
                   act=ACT_NONE)
    second = dw_layer(case, desc, source=more.stream_of(first))
    more.run_commands(case, [first, second], "chain")
    more.compare_all(case, [("first", first), ("second", second)])
    case.counters("second", base.outcome_of(case, second))


# RANDOM LAYERS
# (stride, act, pool, pool_avg, chan_major) of every DW combination of one weight width
DW_SETTINGS = [(stride, act, pool, pool_avg, chan_major) for stride in (1, 2)
               for act in (ACT_NONE, ACT_RELU, ACT_RELU6) for pool, pool_avg in more.POOLS for chan_major in (0, 1)]
DW_HANDS = 8


def random_dw_settings(case, stride, act, pool, pool_avg, chan_major, *, widths, joins, int4=0):
    """Random legal DW settings around the given ones: padding, tiling, strips, bands and channels. widths are
    the channel counts to draw from, and joins whether storage strips may be joined."""
    rng = case.rng
    for _ in range(more.DRAWS):
        pad = int(rng.choice([0, 1, 1, 2]))
        channels = int(rng.choice(widths))
        out_w = int(rng.integers(2, 30 if joins else 24))
        out_h = int(rng.integers(2, 14 if joins else 12))
        in_w = (out_w - 1) * stride + 3 - 2 * pad + int(rng.integers(0, stride))
        in_h = (out_h - 1) * stride + 3 - 2 * pad + int(rng.integers(0, stride))
        if min(in_w, in_h) < 1:
            continue
        carry = bool(rng.random() < 0.4) and pool != POOL_3X3
        if carry:
            tile_h = 6 if pool else 3 * int(rng.integers(1, 3))
        else:
            tile_h = 2 * int(rng.integers(1, 4)) if pool else int(rng.integers(1, 7))
        extra = 1 if pool == POOL_3X3 else 0
        groups = min(9, ceil_div(channels, 64))
        widest = 3 * (28 // (groups * ceil_div(tile_h + extra, 3))) - extra
        if widest < 2:
            continue
        tile_w = int(rng.integers(1, min(widest, out_w) + 1))
        if pool:
            tile_w = max(2, tile_w // 2 * 2)
        settings = dict(in_w=in_w, in_h=in_h, channels=channels, tile_w=tile_w, tile_h=tile_h, stride=stride,
                        pad=pad, carry=carry, pool=pool, pool_avg=pool_avg, act=act,
                        in_slices=int(rng.choice([1, 2])) if channels % 2 == 0 else 1,
                        out_band=int(rng.integers(0, 3)), chan_major=chan_major)
        if joins:
            settings["in_join"] = int(rng.choice([1, 2])) if tile_w * stride % 2 == 0 else 1
        if act == ACT_RELU6:
            settings["relu6_code"] = int(rng.integers(1, 128))
        desc = dw_desc(**settings)
        if joins:
            settings["in_band"] = min(3, desc.in_band + int(rng.integers(0, 2)))
            desc = dw_desc(**settings)
        desc.int4 = int4
        desc.weight_words = dw_weight_words(desc)
        desc.param_words = desc.slices * desc.full_groups
        desc.param_base = desc.weight_words
        if desc.check() == ERR_NONE and more.loads_every_column(desc):
            break
    else:
        raise ValueError(f"{case.name}: no legal DW layer of stride {stride}, act {act}, pool {pool}, "
                         f"avg {pool_avg}, chan_major {chan_major}")
    # Keep the fullest bank region well inside its limit.
    positions = max((min(bottom, in_h) - max(top, 0)) * (min(right, in_w - 1) - max(left, 0) + 1)
                    for top, bottom in (desc.owned_rows(t) for t in range(desc.tiles))
                    for left, right in (desc.input_cols(j) for j in range(desc.strips)))
    budget = 700 * desc.ibuf_events() // 1024
    density = min(float(rng.uniform(0.05, 0.6)), budget / (positions * region_channels(channels)),
                  12000 / (in_w * in_h * channels))
    words = " ".join(f"{key} {value}" for key, value in settings.items())
    case.script.append(f"note {'INT4 ' if int4 else ''}DW {words} density {density:.2f}")
    return settings, density


def case_dw_random(case, hand):
    """Random legal DW layers in one ring, whose stride, activation, pooling and order are this case's hand of
    their combinations."""
    layers = []
    for combination in more.dealt(DW_SETTINGS, hand, DW_HANDS):
        settings, density = random_dw_settings(case, *combination, joins=True,
                                               widths=[4, 16, 24, 48, 64, 100, 128, 200, 600])
        layers.append(dw_layer(case, dw_desc(**settings), density=density))
    more.run_ring(case, layers, "layer")


def case_dw_random_again(case):
    """The hands of dw_random_2 and dw_random_4 drawn again with shapes of their own."""
    layers = []
    for combination in more.dealt(DW_SETTINGS, 2, DW_HANDS) + more.dealt(DW_SETTINGS, 4, DW_HANDS):
        settings, density = random_dw_settings(case, *combination, joins=True,
                                               widths=[4, 16, 24, 48, 64, 100, 128, 200, 600])
        layers.append(dw_layer(case, dw_desc(**settings), density=density))
    more.run_ring(case, layers, "layer")


# NARROW INPUT LISTS
# A list of one storage strip narrower than two bands keeps columns that a later consumer strip needs in its left
# band, which the loader never reads as halo, so the strip check refuses a layer of several strips reading it.
def narrow_list_refused(case, desc, density):
    layer = dw_layer(case, desc, density=density, check=False)
    if desc.check() != ERR_DESC_STRIP:
        raise ValueError(f"{case.name}: the strip check must refuse the layer")
    run_refused(case, layer)


def case_dw_narrow_list_join(case):
    # One input column, 3 x 3 outputs in strips of 2 columns, two storage strips joined per consumer strip: strip 1
    # needs column 0, which lies in storage strip 0.
    narrow_list_refused(case, dw_desc(in_w=1, in_h=1, channels=4, tile_w=2, tile_h=2, pad=2, act=ACT_NONE,
                                      in_slices=2, chan_major=1, in_join=2, in_band=2), density=1.0)


def case_dw_narrow_list_carry(case):
    # One input column at stride 2 under carry tiling: the list's one column lies in its left band, and strip 1
    # would load only the right band, which is empty.
    narrow_list_refused(case, dw_desc(in_w=1, in_h=8, channels=24, tile_w=1, tile_h=3, stride=2, pad=2,
                                      carry=True, act=ACT_NONE, chan_major=1, in_band=3), density=0.3)


# COUNTERS AFTER A POOLED LAYER
def case_dw_counter_after_pool(case):
    """A stride-2 DW layer with 2x2 average pooling and channel-major output, read ahead behind a stride-2 DW layer
    with 2x2 max pooling and channel-major output. The first layer's last conv strip is one column wide and gives no
    pooling window, so its loads follow its last write response. Both outputs match the model, and the second
    layer's CNT_CYCLES is checked against its window."""
    first = dw_desc(in_w=18, in_h=14, channels=64, tile_w=8, tile_h=2, stride=2, pool=POOL_2X2, act=ACT_RELU6,
                    relu6_code=99, out_band=1, chan_major=1, in_band=2)
    second = dw_desc(in_w=52, in_h=18, channels=24, tile_w=22, tile_h=4, stride=2, pool=POOL_2X2, pool_avg=1,
                     act=ACT_RELU6, relu6_code=57, in_slices=2, chan_major=1, in_band=2)
    layers = [dw_layer(case, first, density=0.38), dw_layer(case, second, density=0.53)]
    more.run_ring(case, layers, "layer")


# DEPTHWISE TARGET
def target_case(case, label, density=0.5, judged=True, **layer_shape):
    """Whole-layer cycles against the sum over tiles of 1.2 x events / 16 + 300, where a tile's events are those
    loaded into its per-PE banks (halo included). The tiles follow the depthwise tiling rule."""
    layer = dw_layer(case, dw_desc(**dw_tiling(**layer_shape)), density=density)
    measure_target(case, label, layer, judged)


def measure_target(case, label, layer, judged=True, floors=False):
    desc = layer.desc
    case.axi = (150, 250, 50, 100, 5, 5, 5, 5, 5)
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")

    # per-tile events and the output bytes each tile's storage tiles take
    outcome = base.outcome_of(case, layer)
    spans = {}
    for strip, _, row, address, size in outcome.stored.tiles:
        tile = row * desc.pool_stride // desc.tile_h
        low, high = spans.get((strip, tile), (address, address))
        spans[(strip, tile)] = (min(low, address), max(high, address + size))
    counts = tile_events(desc, layer.inputs)
    total = sum(events for _, _, events in counts)
    bound = (3 * total) // 40 + 300 * len(counts)
    for index, (strip, tile, events) in enumerate(counts):
        low, high = spans.get((strip, tile), (0, 0))
        case.script.append(f"dw_tile {index} {low:x} {high:x} {events}")
    case.script.append(f"{'dw_bound' if judged else 'dw_timing'} {label} {bound} {total}")
    if floors:
        read, write = bus_floors(desc, layer.inputs, outcome)
        nonzero = 100 * np.count_nonzero(layer.codes) / layer.codes.size
        case.script.append(f"note {label} bus floors: read {read[0]} beats ({read[1]} bytes of segments, "
                           f"{read[2]} pointer entries), write {write[0]} beats ({write[1]} bytes of storage tiles, "
                           f"{write[2]} pointer entries), bound {bound}, {nonzero:.1f}% of outputs nonzero")

    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "target")
    case.counters("target", outcome)


def bus_floors(desc, inputs, outcome):
    """Beats, bytes and pointer entries of the input list that the layer's tiles load and of the output list it
    writes. A right band loaded as halo starts inside its storage tile, so its beats are counted from the one
    that holds its first byte."""
    layout = desc.input_layout()
    left_halo, right_halo = desc.halo()
    if desc.pool == POOL_3X3:
        left_halo = desc.pad + desc.stride
    lengths = {}

    def segments(strip, slice_index, row):
        key = (strip, slice_index, row)
        if key not in lengths:
            lengths[key] = [len(segment) for segment in storage_tile(inputs, layout, *key)]
        return lengths[key]

    # input tiles
    beats = size = entries = 0
    for strip in range(desc.strips):
        first = strip * desc.in_join
        last = min(first + desc.in_join, layout.strips)
        for tile in range(desc.tiles):
            for row in range(*desc.owned_rows(tile)):
                for slice_index in range(layout.slices):
                    if first > 0 and left_halo > 0:
                        left, body, right = segments(first - 1, slice_index, row)
                        if right:
                            beats += ceil_div(left + body + right, 16) - (left + body) // 16
                        size += right
                        entries += 1
                    for storage in range(first, last):
                        whole = sum(segments(storage, slice_index, row))
                        beats += ceil_div(whole, 16)
                        size += whole
                        entries += 1
                    if last < layout.strips and right_halo > 0:
                        left = segments(last, slice_index, row)[0]
                        beats += ceil_div(left, 16)
                        size += left
                        entries += 1
    read = (beats + entries, size, entries)

    # output list, every storage tile ending in a whole beat
    stored = outcome.stored
    size = sum(tile_size for *_, tile_size in stored.tiles)
    entries = len(stored.table_bytes) // 16
    write = (size // 16 + entries, size, entries)
    return read, write


def ring_banks_log2(desc, rows):
    """Smallest output ring that holds the given number of output rows of a slice, each with its three words of
    segment ends as in the least ring of the specification."""
    words = rows * (ceil_div(desc.out_strip_w * min(desc.out_c, SLICE_CH), EVENTS_PER_WORD) + 3)
    banks_log2 = 0
    while BANK_WORDS << banks_log2 < words:
        banks_log2 += 1
    return banks_log2


def issue_layer(case, *, tile, bias_percentile=None, density=0.5, **shape):
    """A carry-tiled layer of the given tiles with an output ring of two output rows of a slice. With
    bias_percentile each channel's bias is the negated percentile of its sums, so that under ReLU about
    100 - bias_percentile % of the outputs are nonzero."""
    desc = dw_desc(tile_w=tile[0], tile_h=tile[1], carry=True, **shape)
    desc.ring_banks_log2 = ring_banks_log2(desc, 2)
    weights = dw_weights(case.rng, desc.out_c)
    inputs = base.random_codes(case.rng, (desc.in_h, desc.in_w, desc.in_c), density)
    sums = depthwise_sums(inputs, weights, desc.stride, desc.pad)
    bias, mult, shift = base.scaled_params(case.rng, sums)
    if bias_percentile is not None:
        bias = -np.round(np.percentile(sums.reshape(-1, desc.out_c), bias_percentile, axis=0)).astype(np.int64)
    return dw_layer(case, desc, inputs=inputs, weights=weights, params=(bias, mult, shift))


def case_target_dw(case):
    target_case(case, "target_dw", in_w=56, in_h=56, channels=64)


def case_target_dw_s2(case):
    target_case(case, "target_dw_s2", in_w=56, in_h=56, channels=64, stride=2)


def case_target_dw_c16(case):
    target_case(case, "target_dw_c16", in_w=56, in_h=56, channels=16)


def case_target_dw_c256(case):
    target_case(case, "target_dw_c256", in_w=28, in_h=28, channels=256)


def case_target_dw_dense(case):
    layer = issue_layer(case, in_w=56, in_h=56, channels=64, tile=(56, 3), act=ACT_NONE)
    measure_target(case, "target_dw_dense", layer, floors=True)


def case_target_dw_p30(case):
    layer = issue_layer(case, in_w=56, in_h=56, channels=64, tile=(56, 3), bias_percentile=30)
    measure_target(case, "target_dw_p30", layer, floors=True)


def case_target_dw_c16_s2(case):
    layer = issue_layer(case, in_w=56, in_h=56, channels=16, stride=2, tile=(28, 6))
    measure_target(case, "target_dw_c16_s2", layer, floors=True)


def case_target_dw_84_c16_s2(case):
    layer = issue_layer(case, in_w=84, in_h=84, channels=16, stride=2, tile=(42, 3))
    measure_target(case, "target_dw_84_c16_s2", layer, floors=True)


def case_time_dw_c960(case):
    # Two output-channel slices read from a list of two slices. The cycles are reported against the same sum,
    # which is not a target for this layer.
    target_case(case, "time_dw_c960", judged=False, in_w=7, in_h=7, channels=960, in_slices=2)


CASES = {
    "dw_c16_s1": (601, case_dw_c16_s1),
    "dw_c32_s1_carry": (602, case_dw_c32_s1_carry),
    "dw_c64_s2": (603, case_dw_c64_s2),
    "dw_c64_s2_carry": (604, case_dw_c64_s2_carry),
    "dw_c960_s1": (605, case_dw_c960_s1),
    "dw_c960_s2": (606, case_dw_c960_s2),
    "dw_multistrip_halo": (607, case_dw_multistrip_halo),
    "dw_join2_carry": (608, case_dw_join2_carry),
    "dw_wide_band_halo_s2": (609, case_dw_wide_band_halo_s2),
    "dw_padded_border": (610, case_dw_padded_border),
    "dw_pad2_edges": (611, case_dw_pad2_edges),
    "dw_s2_p0_edges": (612, case_dw_s2_p0_edges),
    "dw_s2_carry_drops": (613, case_dw_s2_carry_drops),
    "dw_eventless_tile": (614, case_dw_eventless_tile),
    "dw_forwarding": (615, case_dw_forwarding),
    "dw_chan_major": (616, case_dw_chan_major),
    "dw_run_ahead_carry": (617, case_dw_run_ahead_carry),
    "dw_run_ahead_halo": (618, case_dw_run_ahead_halo),
    "dw_pool_max2x2": (619, case_dw_pool_max2x2),
    "dw_pool_avg2x2_carry": (620, case_dw_pool_avg2x2_carry),
    "dw_pool_max3x3": (621, case_dw_pool_max3x3),
    "dw_pool_avg3x3": (641, case_dw_pool_avg3x3),
    "dw_bank_full": (622, case_dw_bank_full),
    "dw_bank_overflow": (623, case_dw_bank_overflow),
    "dw_desc_error_ring": (624, case_dw_desc_error_ring),
    "dw_desc_error_acc": (625, case_dw_desc_error_acc),
    "dw_desc_error_kernel": (626, case_dw_desc_error_kernel),
    "dw_desc_error_int4": (632, case_dw_desc_error_int4),
    "dw_desc_error_dense": (633, case_dw_desc_error_dense),
    "dw_desc_error_channels": (634, case_dw_desc_error_channels),
    "dw_param_error": (635, case_dw_param_error),
    "desc_error_dw_words": (646, case_desc_error_dw_words),
    "dw_out_overflow": (636, case_dw_out_overflow),
    "dw_dma_read_error": (627, case_dw_dma_read_error),
    "dw_dma_write_error": (628, case_dw_dma_write_error),
    "dw_reset_mid_traffic": (629, case_dw_reset_mid_traffic),
    "dw_abort_mid_layer": (637, case_dw_abort_mid_layer),
    "dw_c1200_s1": (638, case_dw_c1200_s1),
    "dw_c1200_s2": (639, case_dw_c1200_s2),
    "dw_region_overflow": (640, case_dw_region_overflow),
    "dw_narrow_list_join": (642, case_dw_narrow_list_join),
    "dw_narrow_list_carry": (643, case_dw_narrow_list_carry),
    "dw_counter_after_pool": (644, case_dw_counter_after_pool),
    "dw_random_again": (645, case_dw_random_again),
    "dw_between_pw_conv": (630, case_dw_between_pw_conv),
    "dw_after_dw": (631, case_dw_after_dw),
    "target_dw": (650, case_target_dw),
    "target_dw_s2": (651, case_target_dw_s2),
    "target_dw_c16": (652, case_target_dw_c16),
    "target_dw_c256": (653, case_target_dw_c256),
    "time_dw_c960": (654, case_time_dw_c960),
    "target_dw_dense": (655, case_target_dw_dense),
    "target_dw_p30": (656, case_target_dw_p30),
    "target_dw_c16_s2": (657, case_target_dw_c16_s2),
    "target_dw_84_c16_s2": (658, case_target_dw_84_c16_s2),
}
CASES.update({f"dw_random_{index}": (660 + index, lambda case, hand=index: case_dw_random(case, hand))
              for index in range(1, DW_HANDS + 1)})


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
