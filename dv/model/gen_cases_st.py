import numpy as np

import gen_cases_more as more
from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, CHAN_WEIGHT, POOL_2X2, POOL_3X3, ERR_DESC_CARRY, ERR_DESC_MODE, ERR_DESC_WEIGHTS, ERR_NONE,
    IRQ_CMD, MODE_CONV, MODE_DW, MODE_PW, OP_INTERRUPT, OP_LAYER, REG_STATUS, RESP_SLVERR,
    Layer, ceil_div, conv_sums,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None


# LAYERS
def stream(desc, block_channels):
    desc.block_channels = block_channels
    desc.blocks = ceil_div(desc.in_c, block_channels)
    return desc


def int4_weights(rng, shape):
    weights = rng.integers(-8, 8, size=shape).astype(np.int64)
    weights.reshape(-1)[::5] = -8
    return weights


def place(case, desc, *, inputs=None, source=None, weights=None, params=None, density=0.3, check=True):
    """Places a layer as place_layer does and allows for a weight reload per block and work unit."""
    if weights is None and desc.int4:
        weights = int4_weights(case.rng, (desc.out_c, desc.in_c, desc.ksize, desc.ksize))
    layer = more.place_layer(case, desc, inputs=inputs, source=source, weights=weights, params=params,
                             density=density, check=check)
    if check and layer.max_tile_events(layer.inputs) > desc.ibuf_events():
        raise ValueError(f"{case.name}: an input tile overflows its buffer")
    if desc.blocks:
        units = desc.strips * desc.tiles * desc.slices
        case.cycles += 6 * units * desc.weight_image_bytes() // 16 + 2 * desc.blocks * int(
            np.count_nonzero(layer.inputs))
    return layer


def note(case, desc):
    case.script.append(
        f"note mode {desc.mode} K {desc.ksize} S {desc.stride} pad {desc.pad} "
        f"in {desc.in_w}x{desc.in_h}x{desc.in_c} out_c {desc.out_c} tile {desc.tile_w}x{desc.tile_h} "
        f"strips {desc.strips} tiles {desc.tiles} slices {desc.slices} "
        f"groups {desc.groups_e} {desc.groups_g} {desc.pe_filters} int4 {desc.int4} "
        f"blocks {desc.blocks} of {desc.block_channels} weight_words {desc.weight_words}")


# PLAIN STREAMED LAYERS
def case_st_conv_256(case):
    # 4 filter groups of 256 channels take 1,024 words a PE, so 56-channel blocks of 224 words are streamed.
    desc = more.layer_desc(in_w=8, in_h=8, in_c=256, out_c=256, tile_w=8, tile_h=4, ibuf_banks_log2=2)
    layer = place(case, stream(desc, 56), density=0.5)
    note(case, desc)
    more.single(case, layer)


def case_st_pw_320_1280(case):
    desc = more.layer_desc(MODE_PW, in_w=6, in_h=4, in_c=320, out_c=1280, tile_w=6, tile_h=4, groups=(1, 16, 36))
    layer = place(case, stream(desc, 72), density=0.3)
    note(case, desc)
    more.single(case, layer)


def random_streamed(case, mode, int4, stride, ksize=1):
    """A random legal streamed layer of two tiles and two strips or more, with a short last block."""
    rng = case.rng
    while True:
        out_w = int(rng.integers(6, 20))
        out_h = int(rng.integers(4, 12))
        in_c = int(rng.integers(24, 160))
        if mode == MODE_CONV:
            pad = int(rng.integers(0, ksize // 2 + 1))
            out_c = int(rng.choice([20, 64, 100, 130]))
            groups = (0, 0, 0)
        else:
            pad = 0
            e = int(rng.integers(2, 5))
            g = int(rng.integers(1, 16 // e + 1))
            f = int(rng.integers(1, 37))
            out_c = int(rng.integers(g * f // 2 + 1, 3 * g * f + 1))
            groups = (e, g, f)
        in_w = (out_w - 1) * stride + ksize - 2 * pad
        in_h = (out_h - 1) * stride + ksize - 2 * pad
        tile_w = int(rng.integers(2, out_w // 2 + 1))
        tile_h = int(rng.integers(1, out_h // 2 + 1))
        act = int(rng.integers(0, 3))
        desc = more.layer_desc(mode, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                               ksize=ksize, stride=stride, pad=pad, act=act,
                               relu6_code=int(rng.integers(1, 128)) if act == ACT_RELU6 else 0, groups=groups,
                               out_band=int(rng.integers(0, 2)), ibuf_banks_log2=2)
        desc.int4 = int4
        if desc.strips < 2 or desc.tiles < 2:
            continue

        # widest block that leaves room for the parameters, then a narrower one at random
        per_channel = desc.slices * (desc.full_groups * desc.passes if mode == MODE_CONV else 1)
        params = desc.slices * (desc.full_groups if mode == MODE_CONV else 9)
        widest = (256 - params) // per_channel * (2 if int4 else 1)
        widest = min(widest, in_c - 1)
        if widest < 4:
            continue
        width = int(rng.integers(max(2, widest // 3), widest + 1))
        if int4:
            width -= width % 2
        if in_c % width == 0:
            continue
        stream(desc, width)
        desc.weight_words = per_channel * (ceil_div(width, 2) if int4 else width)
        desc.param_words = params
        desc.param_base = desc.weight_words
        if desc.check() != ERR_NONE:
            continue
        density = float(rng.uniform(0.1, 0.4))
        inputs = base.random_codes(rng, (in_h, in_w, in_c), density)
        if Layer(desc, None, None, None, None).max_tile_events(inputs) > desc.ibuf_events():
            continue
        break
    layer = place(case, desc, inputs=inputs)
    note(case, desc)
    return layer


def case_st_random_1(case):
    more.single(case, random_streamed(case, MODE_CONV, 0, 1, ksize=5))


def case_st_random_2(case):
    more.single(case, random_streamed(case, MODE_PW, 1, 1))


def case_st_random_3(case):
    more.single(case, random_streamed(case, MODE_CONV, 1, 2, ksize=3))


# POOLING AND DENSE INPUT
def case_st_pool_max3x3(case):
    # The conv region of a strip or tile after the first starts one row above and one column left.
    desc = more.layer_desc(in_w=14, in_h=12, in_c=40, out_c=24, tile_w=6, tile_h=4, act=ACT_NONE, pool=POOL_3X3,
                           out_band=1)
    layer = place(case, stream(desc, 16), density=0.35)
    note(case, desc)
    more.single(case, layer)


def case_st_pool_avg2x2_pw(case):
    desc = more.layer_desc(MODE_PW, in_w=12, in_h=8, in_c=50, out_c=40, tile_w=6, tile_h=4, pool=POOL_2X2,
                           pool_avg=1, groups=(2, 6, 4))
    desc.int4 = 1
    layer = place(case, stream(desc, 16), density=0.35)
    note(case, desc)
    more.single(case, layer)


def case_st_dense(case):
    in_w, in_h, channels = 16, 9, 12
    desc = more.dense_desc(in_w=in_w, in_h=in_h, in_c=channels, out_c=20, tile_w=8, tile_h=3, pixel_bytes=16,
                           row_stride=16 * in_w)
    layer = place(case, stream(desc, 5), inputs=more.camera_codes(case.rng, in_h, in_w, channels))
    note(case, desc)
    more.single(case, layer)


# ORDERING WITH RESIDENT LAYERS
def case_st_then_resident(case):
    """Streamed, resident, streamed and resident layers in one ring, each reading the list of the one before.

    The resident layers name a sub-bank that the streamed layer next to them also fills with odd blocks.
    """
    descs = [stream(more.layer_desc(in_w=10, in_h=9, in_c=96, out_c=48, tile_w=10, tile_h=3), 40),
             more.layer_desc(MODE_PW, in_w=10, in_h=9, in_c=48, out_c=40, tile_w=10, tile_h=3, groups=(2, 8, 5),
                             out_band=1),
             stream(more.layer_desc(in_w=10, in_h=9, in_c=40, out_c=24, tile_w=10, tile_h=6, act=ACT_NONE), 16),
             more.layer_desc(MODE_PW, in_w=10, in_h=9, in_c=24, out_c=32, tile_w=10, tile_h=2, groups=(1, 16, 2))]
    descs[2].int4 = 1
    layers = []
    for desc, sub_bank in zip(descs, (0, 1, 1, 0)):
        desc.weight_sub = sub_bank
        layers.append(place(case, desc, source=more.stream_of(layers[-1]) if layers else None))
    first, second, third, fourth = layers
    more.run_commands(case, [first, second, third, fourth], "chain")
    for label, layer in (("first", first), ("second", second), ("third", third), ("fourth", fourth)):
        case.compare_layer(layer, label)
    case.counters("fourth", base.outcome_of(case, fourth))


def case_st_one_block(case):
    """A streamed layer of one block, wider than in_c, between two resident layers.

    Its own block leaves the other sub-bank unused, but it must still wait for the layer before it.
    """
    descs = [more.layer_desc(MODE_PW, in_w=12, in_h=6, in_c=24, out_c=36, tile_w=6, tile_h=2, groups=(1, 12, 3),
                             out_band=1),
             stream(more.layer_desc(in_w=12, in_h=6, in_c=36, out_c=40, tile_w=6, tile_h=3, act=ACT_NONE,
                                    out_band=1), 42),
             more.layer_desc(in_w=12, in_h=6, in_c=40, out_c=16, tile_w=12, tile_h=3, in_join=2)]
    descs[1].int4 = 1
    layers = []
    for desc, sub_bank in zip(descs, (1, 0, 1)):
        desc.weight_sub = sub_bank
        layers.append(place(case, desc, source=more.stream_of(layers[-1]) if layers else None))
    if layers[1].desc.blocks != 1:
        raise ValueError(f"{case.name}: the middle layer must stream one block")
    more.run_commands(case, layers, "chain")
    for label, layer in zip(("first", "second", "third"), layers):
        case.compare_layer(layer, label)
    case.counters("third", base.outcome_of(case, layers[2]))


# ERRORS AND ABORT
def case_st_abort_mid_layer(case):
    """ABORT while a streamed layer loads the blocks of its second work unit, then streamed and resident layers.

    The blocks are large and the input sparse, so once the first unit has written outputs the reads in flight are
    almost all weight block reads.
    """
    aborted = place(case, stream(more.layer_desc(in_w=16, in_h=12, in_c=128, out_c=256, tile_w=8, tile_h=3), 60),
                    density=0.1)
    clean = more.layer_desc(MODE_PW, in_w=8, in_h=6, in_c=40, out_c=48, tile_w=8, tile_h=3, groups=(2, 6, 4),
                            out_band=1)
    clean.weight_sub = 1
    clean = place(case, stream(clean, 16))
    resident = place(case, more.layer_desc(in_w=8, in_h=6, in_c=48, out_c=24, tile_w=8, tile_h=3, in_slices=2),
                     source=more.stream_of(clean))
    case.program()
    case.push(OP_LAYER, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_traffic 0 1 {case.cycles}")
    case.script.append(f"wait_traffic 8 0 {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "before_abort.STATUS.BUSY")
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean, resident])
    case.compare_layer(clean, "clean")
    case.compare_layer(resident, "resident")
    case.counters("resident", base.outcome_of(case, resident))


def case_st_error_weights(case):
    """SLVERR on the third block's weights mid-layer, then CLEAR and the same layer run clean."""
    inputs = base.random_codes(case.rng, (12, 12, 64), 0.3)
    weights = case.rng.integers(-128, 128, size=(48, 64, 3, 3)).astype(np.int64)
    params = base.scaled_params(case.rng, conv_sums(inputs, weights, 1, 1))
    layers = [place(case, stream(more.layer_desc(in_w=12, in_h=12, in_c=64, out_c=48, tile_w=12, tile_h=3), 16),
                    inputs=inputs, weights=weights, params=params) for _ in range(2)]
    desc = layers[0].desc
    address = desc.weight_addr + 2 * desc.block_stride() + desc.block_stride() // 32 * 16
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_WEIGHT)
    base.layer_error_then_clean(case, layers[0], layers[1])
    if base.outcome_of(case, layers[0]).channel != CHAN_WEIGHT:
        raise ValueError(f"{case.name}: the error must be met on the weight reads")


def case_st_param_error(case):
    """A multiplier of zero in the second slice of a streamed PW layer, then CLEAR and a clean streamed layer."""
    settings = dict(in_w=8, in_h=6, in_c=60, out_c=80, tile_w=4, tile_h=6, groups=(1, 16, 4))
    inputs = base.random_codes(case.rng, (6, 8, 60), 0.3)
    weights = case.rng.integers(-128, 128, size=(80, 60, 1, 1)).astype(np.int64)
    bias, mult, shift = base.scaled_params(case.rng, conv_sums(inputs, weights, 1, 0))
    failing = place(case, stream(more.layer_desc(MODE_PW, **settings), 24), inputs=inputs, weights=weights,
                    params=(bias, np.where(np.arange(80) == 70, 0, mult), shift))
    clean = place(case, stream(more.layer_desc(MODE_PW, **settings), 24), inputs=inputs, weights=weights,
                  params=(bias, mult, shift))
    if failing.desc.slices != 2:
        raise ValueError(f"{case.name}: the layer must have two slices")
    base.layer_error_then_clean(case, failing, clean)


def refused(case, layer, cause, **fields):
    """Changes the descriptor of a placed layer, then expects the check to stop it with the given cause."""
    for name, value in fields.items():
        setattr(layer.desc, name, value)
    if layer.desc.check() != cause:
        raise ValueError(f"{case.name}: the descriptor fails check {layer.desc.check():#x}, not {cause:#x}")
    case.put(layer.address, layer.desc.pack())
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


def streamed_conv(case, int4=0):
    desc = more.layer_desc(in_w=10, in_h=6, in_c=40, out_c=32, tile_w=10, tile_h=3,
                           act=ACT_NONE if int4 else ACT_RELU)
    desc.int4 = int4
    return place(case, stream(desc, 16))


def case_desc_error_st_mode_dw(case):
    desc = more.layer_desc(MODE_DW, in_w=12, in_h=6, in_c=64, out_c=64, tile_w=12, tile_h=3)
    layer = place(case, desc, weights=case.rng.integers(-128, 128, size=(64, 3, 3)).astype(np.int64))
    refused(case, layer, ERR_DESC_MODE, blocks=2, block_channels=32)


def case_desc_error_st_mode_fc(case):
    weights = base.sparse_weights(case.rng, (40, 96), 0.3)
    layer = case.fc(in_w=4, in_h=2, in_c=12, out_c=40, weights=weights)
    refused(case, layer, ERR_DESC_MODE, blocks=2, block_channels=6)


def case_desc_error_st_carry(case):
    refused(case, streamed_conv(case), ERR_DESC_CARRY, carry=1)


def case_desc_error_st_no_channels(case):
    refused(case, streamed_conv(case), ERR_DESC_WEIGHTS, block_channels=0)


def case_desc_error_st_int4_odd(case):
    refused(case, streamed_conv(case, int4=1), ERR_DESC_WEIGHTS, block_channels=15)


def case_desc_error_st_short(case):
    refused(case, streamed_conv(case), ERR_DESC_WEIGHTS, blocks=2)


def case_desc_error_st_extra_block(case):
    refused(case, streamed_conv(case), ERR_DESC_WEIGHTS, blocks=4)


CASES = {
    "st_conv_256": (701, case_st_conv_256),
    "st_pw_320_1280": (702, case_st_pw_320_1280),
    "st_random_1": (711, case_st_random_1),
    "st_random_2": (712, case_st_random_2),
    "st_random_3": (713, case_st_random_3),
    "st_pool_max3x3": (714, case_st_pool_max3x3),
    "st_pool_avg2x2_pw": (715, case_st_pool_avg2x2_pw),
    "st_dense": (716, case_st_dense),
    "st_then_resident": (721, case_st_then_resident),
    "st_error_weights": (722, case_st_error_weights),
    "st_one_block": (723, case_st_one_block),
    "st_abort_mid_layer": (724, case_st_abort_mid_layer),
    "st_param_error": (725, case_st_param_error),
    "desc_error_st_mode_dw": (731, case_desc_error_st_mode_dw),
    "desc_error_st_mode_fc": (732, case_desc_error_st_mode_fc),
    "desc_error_st_carry": (733, case_desc_error_st_carry),
    "desc_error_st_no_channels": (734, case_desc_error_st_no_channels),
    "desc_error_st_int4_odd": (735, case_desc_error_st_int4_odd),
    "desc_error_st_short": (736, case_desc_error_st_short),
    "desc_error_st_extra_block": (737, case_desc_error_st_extra_block),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
