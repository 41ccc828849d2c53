from dataclasses import dataclass

import numpy as np

from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, CHAN_DENSE_RD, CHAN_DENSE_WR, CHAN_EVT_RD, CHAN_EVT_WR, ERR_IBUF_OVERFLOW, ERR_NONE,
    ID_VALUE, IRQ_CMD, MERGE_ADD, MERGE_GAP_DENSE, MERGE_GAP_EVENTS, MODE_CONV, MODE_FC, MODE_PW, MULTIPLIERS,
    OP_INTERRUPT, OP_LAYER, OP_MERGE, POOL_2X2, POOL_3X3, POOL_NONE, REG_CNT_LAYERS, REG_CTRL, REG_ERR_ADDR_HI,
    REG_ERR_ADDR_LO, REG_ERR_CAUSE, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_LAST_TAG, REG_RING_HEAD, REG_RING_SIZE,
    REG_RING_TAIL, REG_STATUS, RESP_DECERR, RESP_SLVERR, Layer, LayerDesc, ListLayout, Merge, MergeDesc, align16,
    conv_sums, dense_image, hex_lines, slice_bounds, store_list,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

INGEST_SLACK = 16    # cycles with a dense beat held, within one tile load
MERGE_RATE = 1.0     # input events per cycle and stream


@dataclass
class Stream:
    """An event list in DRAM as a consumer sees it."""
    codes: np.ndarray
    layout: ListLayout
    table: int


def stream_of(producer):
    return Stream(producer.codes, producer.layout, producer.table)


# LAYERS
def layer_desc(mode=MODE_CONV, *, in_w, in_h, in_c, out_c, tile_w, tile_h, ksize=3, stride=1, pad=1, carry=False,
               act=ACT_RELU, relu6_code=0, pool=POOL_NONE, pool_avg=0, chan_major=0, in_chan_major=0, in_dense=0,
               in_strip_w=None, in_band=None, in_join=1, in_slices=1, out_band=0, groups=(0, 0, 0),
               ibuf_banks_log2=1, pixel_bytes=0, row_stride=0):
    if mode == MODE_PW:
        ksize, pad = 1, 0
    desc = LayerDesc(mode=mode, ksize=ksize, stride2=int(stride == 2), pad=pad, carry=int(carry), act=act,
                     relu6_code=relu6_code, pool=pool, pool_avg=pool_avg, chan_major=chan_major,
                     in_chan_major=in_chan_major, in_dense=in_dense, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c,
                     out_w=(in_w + 2 * pad - ksize) // stride + 1, out_h=(in_h + 2 * pad - ksize) // stride + 1,
                     tile_w=tile_w, tile_h=tile_h, in_join=in_join, in_slices=in_slices, out_band=out_band,
                     groups_e=groups[0], groups_g=groups[1], pe_filters=groups[2], ibuf_bank=0,
                     ibuf_banks_log2=ibuf_banks_log2, ring_bank=16, ring_banks_log2=3,
                     dense_pixel_bytes=pixel_bytes, dense_row_stride=row_stride)
    # Dense input has no list, but its strip fields are kept legal to avoid depending on that exemption.
    desc.in_strip_w = in_strip_w if in_strip_w is not None else tile_w * stride // in_join
    halo = max(desc.halo())
    if pool == POOL_3X3:
        # The conv region reaches one conv column into the left neighbour, so the band must cover its inputs.
        halo = max(halo, pad + stride)
    desc.in_band = in_band if in_band is not None else halo
    return desc


def place_layer(case, desc, *, inputs=None, source=None, weights=None, params=None, density=0.3,
                region_slack=256, check=True):
    """Places a layer's input, weights, parameters, output region and descriptor, as case.conv does."""
    rng = case.rng

    # input
    if source is not None:
        inputs = source.codes
        order = "chan" if desc.in_chan_major else "row"
        if (source.layout.strip_w, source.layout.band, source.layout.slices, source.layout.order) != (
                desc.in_strip_w, desc.in_band, desc.in_slices, order):
            raise ValueError(f"{case.name}: the layer does not describe the list it reads")
        desc.in_ptab = source.table
    else:
        if inputs is None:
            inputs = base.random_codes(rng, (desc.in_h, desc.in_w, desc.in_c), density)
        if desc.in_dense:
            size = desc.in_h * desc.dense_row_stride
            # Unused channel bytes and row tails hold nonzero bytes, which must never become events.
            background = bytes(int(v) for v in rng.integers(1, 256, size=size))
            desc.dense_addr = case.take(size)
            case.put(desc.dense_addr, dense_image(inputs, desc.dense_row_stride, desc.dense_pixel_bytes,
                                                  background))
        else:
            desc.in_ptab = case.put_list(inputs, desc.input_layout()).table

    # weights and parameters
    if weights is None:
        weights = rng.integers(-128, 128, size=(desc.out_c, desc.in_c, desc.ksize, desc.ksize)).astype(np.int64)
    layer = Layer(desc, weights, np.zeros(desc.out_c, dtype=np.int64), np.ones(desc.out_c, dtype=np.int64),
                  np.zeros(desc.out_c, dtype=np.int64))
    if params is None:
        params = base.scaled_params(rng, layer.sums(inputs))
    layer.bias, layer.mult, layer.shift = (np.asarray(p, dtype=np.int64) for p in params)
    weight_image, desc.weight_words = layer.weight_image()
    param_image, desc.param_words = layer.param_image()
    desc.weight_base = 0
    desc.param_base = desc.weight_words
    desc.weight_addr = case.take(len(weight_image))
    case.put(desc.weight_addr, weight_image)
    desc.param_addr = case.take(len(param_image))
    case.put(desc.param_addr, param_image)

    # output region and table, with the canary
    codes = layer.evaluate(inputs)
    layout = desc.output_layout()
    used = len(store_list(codes, layout, 0, 0, desc.fire_order()).region_bytes)
    desc.out_region_bytes = align16(used) + region_slack
    desc.out_region = case.take(desc.out_region_bytes + region_slack)
    desc.out_ptab = case.take(16 * layout.table_entries())
    case.fill(desc.out_region, desc.out_region_bytes)
    case.fill(desc.out_ptab, 16 * layout.table_entries())

    if check and desc.check() != ERR_NONE:
        raise ValueError(f"{case.name}: descriptor fails check {desc.check():#x}")
    address = case.take(128)
    case.put(address, desc.pack())
    case.block.layers[address] = layer

    layer.address = address
    layer.inputs = inputs
    layer.codes = codes
    layer.layout = layout
    layer.table = desc.out_ptab
    layer.used = used
    case.script.append(f"window {desc.out_region:x} {desc.out_region + desc.out_region_bytes:x}")
    case.script.append(f"window {desc.out_ptab:x} {desc.out_ptab + 16 * layout.table_entries():x}")
    weight_beats = (len(weight_image) + len(param_image)) // 16
    dense_beats = desc.in_h * desc.dense_row_stride // 16 if desc.in_dense else 0
    case.cycles += (12 * layer.effectual_macs(inputs) // MULTIPLIERS + 4 * weight_beats + 2 * used
                    + 4 * dense_beats + 40000)
    return layer


def place_list(case, codes, strip_w, band, bounds, order="row"):
    """An event list placed as a producer would have written it."""
    height, width, channels = codes.shape
    layout = ListLayout(height, width, channels, strip_w, band, bounds, order)
    return Stream(codes, layout, case.put_list(codes, layout).table)


# MERGES
def place_merge(case, kind, a, b=None, *, act=ACT_NONE, relu6_code=0, mult_a=1 << 14, mult_b=1 << 14, shift=15,
                region_slack=256, region_bytes=None, check=True, **overrides):
    layout = a.layout
    if b is not None and b.layout != layout:
        raise ValueError(f"{case.name}: the two inputs of a residual add must share their storage")
    desc = MergeDesc(op=kind, act=act, chan_major=int(layout.order == "chan"), relu6_code=relu6_code,
                     width=layout.cols, height=layout.rows, channels=layout.channels, strip_w=layout.strip_w,
                     band=layout.band, slices=layout.slices, a_ptab=a.table, b_ptab=b.table if b else 0,
                     mult_a=mult_a, mult_b=mult_b if kind == MERGE_ADD else 0, shift=shift)
    merge = Merge(desc, layout)
    codes = merge.evaluate(a.codes, b.codes if b is not None else None)
    used = 0
    if kind == MERGE_GAP_DENSE:
        # The vector's last beat is partly strobed, so the canary past it must survive.
        size = align16(layout.channels)
        desc.out_ptab = case.take(size + 16)
        case.fill(desc.out_ptab, size + 16)
        case.script.append(f"window {desc.out_ptab:x} {desc.out_ptab + size:x}")
        desc.out_region = case.take(64)
        desc.out_region_bytes = 64
        merge.compare_bytes = size + 16
    else:
        out_layout = merge.layout
        used = len(store_list(codes, out_layout, 0, 0, merge.fire_order()).region_bytes)
        desc.out_region_bytes = align16(used) + region_slack if region_bytes is None else region_bytes(used)
        desc.out_region = case.take(desc.out_region_bytes + region_slack)
        desc.out_ptab = case.take(16 * out_layout.table_entries())
        case.fill(desc.out_region, desc.out_region_bytes)
        case.fill(desc.out_ptab, 16 * out_layout.table_entries())
        case.script.append(f"window {desc.out_region:x} {desc.out_region + desc.out_region_bytes:x}")
        case.script.append(f"window {desc.out_ptab:x} {desc.out_ptab + 16 * out_layout.table_entries():x}")

    for name, value in overrides.items():
        setattr(desc, name, value)
    if check and desc.check() != ERR_NONE:
        raise ValueError(f"{case.name}: merge descriptor fails check {desc.check():#x}")
    address = case.take(64)
    case.put(address, desc.pack())
    case.block.merges[address] = merge

    merge.address = address
    merge.codes = codes
    merge.table = desc.out_ptab
    streams = 2 if b is not None else 1
    events = sum(int(np.count_nonzero(s.codes)) for s in (a, b) if s is not None)
    case.cycles += 8 * events * streams + 4 * used + 16 * layout.table_entries() * streams + 40000
    return merge


def compare_dense(case, merge, label):
    case.compared.append((merge, label))
    base_address = merge.desc.out_ptab
    size = merge.compare_bytes
    name = f"{label}_vector"
    case.files[f"{name}.hex"] = hex_lines(base_address, case.memory.read(base_address, size))
    case.files[f"{name}.map"] = f"{base_address:x} {size:x} 0 0 0\n"
    case.script.append(f"compare {name} {base_address:x} {size:x} {name}.hex {name}.map")


def run_commands(case, commands, label="run"):
    """Pushes LAYER and MERGE commands and an INTERRUPT, then waits for it."""
    # Commands are placed in the initial DRAM image, so a case runs the ring once.
    if case.ring_base is not None:
        raise ValueError(f"{case.name}: the ring is already programmed")
    case.program(slots=max(16, len(commands) + 2))
    for item in commands:
        case.push(OP_MERGE if isinstance(item, Merge) else OP_LAYER, item)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq(f"{label}.irq")
    case.acknowledge(IRQ_CMD)
    case.wait_idle(f"{label}.idle")


def compare_all(case, items):
    for label, item in items:
        if isinstance(item, Merge) and item.desc.op == MERGE_GAP_DENSE:
            compare_dense(case, item, label)
        else:
            case.compare_layer(item, label)


def single(case, layer, label="layer"):
    run_commands(case, [layer], label)
    case.compare_layer(layer, label)
    case.counters(label, base.outcome_of(case, layer))


def negative_params(case, layer_sums, channels):
    """Parameters under which the named channels give negative outputs only."""
    bias, mult, shift = base.scaled_params(case.rng, layer_sums)
    reach = np.abs(layer_sums).max(axis=(0, 1)) + 1
    for channel in channels:
        bias[channel] = -int(reach[channel]) - 1000
    return bias, mult, shift


# POOLING CASES
def conv_pool_case(case, pool, pool_avg, act, *, in_w, in_h, in_c=8, out_c=24, tile_w, tile_h, stride=1, pad=1,
                   carry=False, negative=(), density=0.3, out_band=1, chan_major=0):
    desc = layer_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h, stride=stride,
                      pad=pad, carry=carry, act=act, pool=pool, pool_avg=pool_avg, out_band=out_band,
                      chan_major=chan_major)
    inputs = base.random_codes(case.rng, (in_h, in_w, in_c), density)
    weights = case.rng.integers(-128, 128, size=(out_c, in_c, 3, 3)).astype(np.int64)
    params = None
    if negative:
        params = negative_params(case, conv_sums(inputs, weights, stride, pad), negative)
    layer = place_layer(case, desc, inputs=inputs, weights=weights, params=params)
    single(case, layer)
    return layer


def case_pool_max2x2_conv(case):
    # Odd sizes drop the last conv row and column, and the last strip is 3 columns wide with one padded column.
    # Channels 0 to 5 are negative everywhere, so their maxima are negative codes.
    layer = conv_pool_case(case, POOL_2X2, 0, ACT_NONE, in_w=19, in_h=13, tile_w=8, tile_h=4,
                           negative=range(6))
    if not (layer.codes[:, :, :6] < 0).all():
        raise ValueError("channels 0 to 5 must pool to negative codes")


def case_pool_avg2x2_conv(case):
    conv_pool_case(case, POOL_2X2, 1, ACT_RELU, in_w=20, in_h=12, tile_w=10, tile_h=4, density=0.35)


def case_pool_avg2x2_signed(case):
    # Averages of all-negative windows under no activation, and sums that round both ways.
    layer = conv_pool_case(case, POOL_2X2, 1, ACT_NONE, in_w=17, in_h=11, tile_w=4, tile_h=6, negative=range(0, 24, 3))
    if not (layer.codes[:, :, 0] < 0).all():
        raise ValueError("channel 0 must pool to negative codes")


def case_pool_max2x2_carry(case):
    conv_pool_case(case, POOL_2X2, 0, ACT_RELU, in_w=16, in_h=14, tile_w=16, tile_h=6, carry=True, out_band=0)


def case_pool_max3x3_conv(case):
    # Halo tiling with the conv region extended up and left, windows of 4, 6 and 9 outputs.
    conv_pool_case(case, POOL_3X3, 0, ACT_RELU, in_w=15, in_h=11, tile_w=4, tile_h=4)


def case_pool_max3x3_negative(case):
    layer = conv_pool_case(case, POOL_3X3, 0, ACT_NONE, in_w=14, in_h=9, tile_w=8, tile_h=2,
                           negative=range(4, 12))
    if not (layer.codes[:, :, 4:12] < 0).all():
        raise ValueError("channels 4 to 11 must pool to negative codes")


def case_pool_avg3x3_conv(case):
    conv_pool_case(case, POOL_3X3, 1, ACT_NONE, in_w=13, in_h=13, tile_w=4, tile_h=6, density=0.35)


def case_pool_avg3x3_stride2(case):
    conv_pool_case(case, POOL_3X3, 1, ACT_RELU, in_w=30, in_h=18, tile_w=8, tile_h=4, stride=2, out_band=0)


def pw_pool_case(case, pool, pool_avg, act, *, groups, in_w, in_h, in_c, out_c, tile_w, tile_h, stride=1,
                 density=0.35, in_band=None):
    desc = layer_desc(MODE_PW, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                      stride=stride, act=act, pool=pool, pool_avg=pool_avg, groups=groups, out_band=0,
                      in_band=in_band)
    layer = place_layer(case, desc, density=density)
    single(case, layer)


def case_pool_max2x2_pw_e1(case):
    pw_pool_case(case, POOL_2X2, 0, ACT_RELU, groups=(1, 16, 8), in_w=14, in_h=9, in_c=24, out_c=96,
                 tile_w=4, tile_h=6)


def case_pool_avg3x3_pw_e1(case):
    pw_pool_case(case, POOL_3X3, 1, ACT_NONE, groups=(1, 16, 4), in_w=6, in_h=9, in_c=16, out_c=80,
                 tile_w=6, tile_h=2)


def case_pool_max3x3_pw_e1(case):
    pw_pool_case(case, POOL_3X3, 0, ACT_RELU, groups=(1, 8, 4), in_w=5, in_h=10, in_c=12, out_c=32,
                 tile_w=6, tile_h=2)


def case_pool_max3x3_pw_strips(case):
    # Several strips without padding: the extended conv column of strip j needs input column 4 j - 1, which
    # only the right band of strip j - 1 holds.
    pw_pool_case(case, POOL_3X3, 0, ACT_NONE, groups=(1, 8, 4), in_w=13, in_h=8, in_c=12, out_c=32,
                 tile_w=4, tile_h=4, in_band=1)


def case_pool_max2x2_pw_e3(case):
    pw_pool_case(case, POOL_2X2, 0, ACT_RELU, groups=(3, 5, 8), in_w=18, in_h=12, in_c=20, out_c=64,
                 tile_w=6, tile_h=6)


def case_pool_avg2x2_pw_e3(case):
    pw_pool_case(case, POOL_2X2, 1, ACT_NONE, groups=(3, 5, 4), in_w=21, in_h=13, in_c=16, out_c=30,
                 tile_w=6, tile_h=4, stride=1)


def case_pool_eventless_bias(case):
    # Input rows 3 to 9 are empty, so the halo frame of tile 1 (conv rows 4 to 7) loads no event and its
    # outputs come from the biases alone.
    in_w, in_h, in_c, out_c = 12, 12, 8, 16
    inputs = base.random_codes(case.rng, (in_h, in_w, in_c), 0.3)
    inputs[3:9, :, :] = 0
    weights = case.rng.integers(-128, 128, size=(out_c, in_c, 3, 3)).astype(np.int64)
    bias = case.rng.integers(2000, 60000, size=out_c)
    params = (bias, np.full(out_c, 1 << 12), np.full(out_c, 20))
    layers = []
    for pool_avg in (0, 1):
        desc = layer_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=12, tile_h=4, act=ACT_RELU,
                          pool=POOL_2X2, pool_avg=pool_avg)
        top, bottom = desc.input_rows(1)
        if inputs[top:bottom + 1].any():
            raise ValueError("tile 1 must load no event")
        layers.append(place_layer(case, desc, inputs=inputs, weights=weights, params=params))
        if not layers[-1].codes[2:4].any():
            raise ValueError("tile 1 must fire nonzero outputs")
    run_commands(case, layers)
    compare_all(case, [("max", layers[0]), ("average", layers[1])])
    case.counters("average", base.outcome_of(case, layers[1]))


def case_pool_random(case):
    """A random legal pooled CONV or PW layer."""
    rng = case.rng
    while True:
        mode = int(rng.choice([MODE_CONV, MODE_CONV, MODE_PW]))
        pool = int(rng.choice([POOL_2X2, POOL_3X3]))
        pool_avg = int(rng.integers(0, 2))
        stride = int(rng.choice([1, 1, 2]))
        act = int(rng.integers(0, 3))
        relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
        tile_h = 2 * int(rng.integers(1, 4))
        tile_w = 2 * int(rng.integers(1, 6))
        out_w = int(rng.integers(2, 24))
        out_h = int(rng.integers(2, 14))
        in_c = int(rng.integers(1, 24))
        if mode == MODE_CONV:
            pad = int(rng.integers(0, 2))
            out_c = int(rng.choice([4, 16, 40, 64, 100]))
            groups = (0, 0, 0)
            ksize = 3
        else:
            pad = 0
            e = 1 if pool == POOL_3X3 else int(rng.choice([1, 2, 3, 4]))
            g = int(rng.integers(1, 16 // e + 1))
            f = int(rng.integers(1, 37))
            out_c = int(rng.integers(1, 3 * g * f + 1))
            groups = (e, g, f)
            ksize = 1
        in_w = (out_w - 1) * stride + ksize - 2 * pad
        in_h = (out_h - 1) * stride + ksize - 2 * pad
        if min(in_w, in_h) < 1:
            continue
        chan_major = int(rng.random() < 0.3 and (mode == MODE_CONV or groups[0] == 1))
        out_band = int(rng.integers(0, 2))
        desc = layer_desc(mode, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                          stride=stride, pad=pad, act=act, relu6_code=relu6_code, pool=pool, pool_avg=pool_avg,
                          chan_major=chan_major, groups=groups, out_band=out_band, ibuf_banks_log2=2)
        if mode == MODE_CONV:
            desc.weight_words = desc.slices * desc.full_groups * in_c
            desc.param_words = desc.slices * desc.full_groups
        else:
            desc.weight_words = desc.slices * in_c
            desc.param_words = 9 * desc.slices
        desc.param_base = desc.weight_words
        if desc.check() == ERR_NONE:
            break
    density = float(rng.uniform(0.05, 0.5))
    case.script.append(f"note mode {mode} pool {pool} avg {pool_avg} S {stride} pad {pad} out {out_w}x{out_h} "
                       f"in_c {in_c} out_c {out_c} groups {groups} tile {tile_w}x{tile_h} act {act} "
                       f"chan_major {chan_major} out_band {out_band}")
    desc = layer_desc(mode, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                      stride=stride, pad=pad, act=act, relu6_code=relu6_code, pool=pool, pool_avg=pool_avg,
                      chan_major=chan_major, groups=groups, out_band=out_band, ibuf_banks_log2=2)
    single(case, place_layer(case, desc, density=density))


# SETTING CROSSES
# The functional coverage crosses kernel, stride, weight width, activation, pooling and output order in every
# mode. Each random case of a mode takes its own hand of those combinations, so that the cases of the mode draw
# every one of them together, and draws the remaining settings at random.
POOLS = [(POOL_NONE, 0), (POOL_2X2, 0), (POOL_3X3, 0), (POOL_2X2, 1), (POOL_3X3, 1)]
DRAWS = 20000


def dealt(combinations, hand, hands):
    """Hand `hand` (from 1) of `hands`, dealt from a fixed shuffle of the combinations."""
    order = np.random.default_rng(hands).permutation(len(combinations))
    return [combinations[index] for index in order[hand - 1::hands]]


def layer_settings():
    """(mode, kernel, stride, int4, act, pool, pool_avg, chan_major) of every CONV and PW combination."""
    shapes = [(MODE_CONV, ksize) for ksize in (3, 5, 7)] + [(MODE_PW, 1)]
    return [(mode, ksize, stride, int4, act, pool, pool_avg, chan_major)
            for mode, ksize in shapes for stride in (1, 2) for int4 in (0, 1)
            for act in (ACT_NONE, ACT_RELU, ACT_RELU6) for pool, pool_avg in POOLS for chan_major in (0, 1)]


def loads_every_column(desc):
    """Whether the loading rule brings every input column that a consumer strip needs into its tile. It does not
    when a list of one strip, narrower than two bands, is read by several consumer strips: the columns a later
    strip needs lie in the left band or in no loaded strip, and the model still counts their events."""
    if desc.in_dense or desc.mode == MODE_FC:
        return True
    layout = desc.input_layout()
    join = desc.in_join
    for strip in range(desc.strips):
        left, right = desc.input_cols(strip)
        needed = set(range(max(left, 0), min(right, desc.in_w - 1) + 1))
        loaded = set()
        for storage in range(strip * join, min(strip * join + join, layout.strips)):
            loaded.update(range(layout.segments(storage)[0][0], layout.segments(storage)[2][1]))
        if 0 < strip * join <= layout.strips:
            loaded.update(range(*layout.segments(strip * join - 1)[2]))
        if strip * join + join < layout.strips:
            loaded.update(range(*layout.segments(strip * join + join)[0]))
        if not needed <= loaded:
            return False
    return True


def setting_layer(case, mode, ksize, stride, int4, act, pool, pool_avg, chan_major):
    """A small random legal CONV or PW layer with the given settings."""
    rng = case.rng
    relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
    for _ in range(DRAWS):
        tile_h = 2 * int(rng.integers(1, 3))
        tile_w = 2 * int(rng.integers(1, 5))
        out_w = int(rng.integers(2, 17))
        out_h = int(rng.integers(2, 11))
        in_c = int(rng.integers(1, 17 if ksize < 7 else 9))
        if mode == MODE_CONV:
            pad = int(rng.integers(0, ksize // 2 + 1))
            out_c = int(rng.choice([4, 16, 40, 64]))
            groups = (0, 0, 0)
        else:
            pad = 0
            e = 1 if chan_major or pool == POOL_3X3 else int(rng.integers(1, 5))
            g = int(rng.integers(1, 16 // e + 1))
            f = int(rng.integers(1, 37))
            out_c = int(rng.integers(1, 2 * g * f + 1))
            groups = (e, g, f)
        in_w = (out_w - 1) * stride + ksize - 2 * pad
        in_h = (out_h - 1) * stride + ksize - 2 * pad
        if min(in_w, in_h) < 1:
            continue
        desc = layer_desc(mode, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                          ksize=ksize, stride=stride, pad=pad, act=act, relu6_code=relu6_code, pool=pool,
                          pool_avg=pool_avg, chan_major=chan_major, groups=groups, ibuf_banks_log2=2)
        # A 7x7 kernel of stride 2 under 3x3 pooling needs a halo past the widest band, so it is drawn as one strip.
        desc.in_band = min(desc.in_band, 3)
        desc.int4 = int4
        words = (in_c + 1) // 2 if int4 else in_c
        if mode == MODE_CONV:
            desc.weight_words = desc.slices * desc.full_groups * desc.passes * words
            desc.param_words = desc.slices * desc.full_groups
        else:
            desc.weight_words = desc.slices * words
            desc.param_words = 9 * desc.slices
        desc.param_base = desc.weight_words
        if desc.check() == ERR_NONE and loads_every_column(desc):
            break
    else:
        raise ValueError(f"{case.name}: no legal layer of mode {mode}, K {ksize}, S {stride}, int4 {int4}, "
                         f"act {act}, pool {pool}, avg {pool_avg}, chan_major {chan_major}")
    low, high = (-8, 8) if int4 else (-128, 128)
    weights = rng.integers(low, high, size=(out_c, in_c, ksize, ksize)).astype(np.int64)
    density = float(rng.uniform(0.05, 0.3))
    case.script.append(f"note mode {mode} K {ksize} S {stride} pad {pad} int4 {int4} act {act} pool {pool} "
                       f"avg {pool_avg} chan_major {chan_major} out {out_w}x{out_h} in_c {in_c} out_c {out_c} "
                       f"groups {groups} tile {tile_w}x{tile_h}")
    return place_layer(case, desc, weights=weights, density=density)


def run_ring(case, items, label):
    """Runs the layers or merges in one ring, compares each output and checks the last one's counters."""
    run_commands(case, items, label)
    compare_all(case, [(f"{label}{index}", item) for index, item in enumerate(items)])
    case.counters(f"{label}{len(items) - 1}", base.outcome_of(case, items[-1]))


def case_random_setting(case, hand):
    """A ring of small random legal CONV and PW layers, whose kernel, stride, weight width, activation, pooling and
    output order are this case's hand of their combinations."""
    layers = [setting_layer(case, *settings) for settings in dealt(layer_settings(), hand, SETTING_HANDS)]
    run_ring(case, layers, "layer")


def expect_chip_error(case, label):
    """An error found without an AXI transfer reports channel 0xF and address zero."""
    case.expect(REG_ERR_CAUSE, 0xF00, 0xF00, f"{label}.ERR_CAUSE.channel")
    case.expect(REG_ERR_ADDR_LO, 0, label=f"{label}.ERR_ADDR_LO")
    case.expect(REG_ERR_ADDR_HI, 0, 0xFF, f"{label}.ERR_ADDR_HI")


def descriptor_error(case, desc, **place):
    layer = place_layer(case, desc, check=False, **place)
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("error")
    expect_chip_error(case, "error")
    case.script.append("axi_idle")
    case.script.append("no_data_traffic")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    return layer


def case_desc_error_pool_odd(case):
    descriptor_error(case, layer_desc(in_w=15, in_h=12, in_c=8, out_c=16, tile_w=5, tile_h=4, pool=POOL_2X2))


def case_desc_error_pool3x3_pw_e3(case):
    descriptor_error(case, layer_desc(MODE_PW, in_w=12, in_h=8, in_c=8, out_c=40, tile_w=4, tile_h=4,
                                      pool=POOL_3X3, groups=(3, 5, 8)))


def case_desc_error_chan_major_e2(case):
    descriptor_error(case, layer_desc(MODE_PW, in_w=12, in_h=8, in_c=8, out_c=40, tile_w=6, tile_h=4,
                                      chan_major=1, groups=(2, 8, 5)))


def case_desc_error_carry_pool3x3(case):
    descriptor_error(case, layer_desc(in_w=12, in_h=12, in_c=8, out_c=16, tile_w=4, tile_h=6, carry=True,
                                      pool=POOL_3X3))


# CHANNEL-MAJOR CASES
def case_chan_major_slices(case):
    # 600 filters give slices of 576 and 24 channels, in three strips with bands of one column.
    desc = layer_desc(in_w=18, in_h=4, in_c=6, out_c=600, tile_w=6, tile_h=3, act=ACT_RELU, chan_major=1,
                      out_band=1)
    layer = place_layer(case, desc, density=0.3)
    if layer.layout.slices != 2 or layer.layout.strips != 3:
        raise ValueError("the list must have two slices and three strips")
    single(case, layer)


def case_chan_major_chain(case):
    # A channel-major list with bands read by a 3x3 consumer, which writes channel-major again.
    first = place_layer(case, layer_desc(in_w=40, in_h=9, in_c=16, out_c=40, tile_w=10, tile_h=3, carry=True,
                                         act=ACT_RELU, chan_major=1, out_band=1), density=0.3)
    second = place_layer(case, layer_desc(in_w=40, in_h=9, in_c=40, out_c=32, tile_w=10, tile_h=3, carry=True,
                                          act=ACT_NONE, in_chan_major=1, in_band=1, chan_major=1, out_band=2),
                         source=stream_of(first))
    third = place_layer(case, layer_desc(in_w=40, in_h=9, in_c=32, out_c=16, tile_w=20, tile_h=3, carry=True,
                                         act=ACT_RELU, in_chan_major=1, in_strip_w=10, in_join=2, in_band=2),
                        source=stream_of(second))
    run_commands(case, [first, second, third])
    compare_all(case, [("first", first), ("second", second), ("third", third)])
    case.counters("third", base.outcome_of(case, third))


def case_chan_major_pw(case):
    desc = layer_desc(MODE_PW, in_w=24, in_h=6, in_c=16, out_c=72, tile_w=8, tile_h=3, act=ACT_NONE,
                      chan_major=1, groups=(1, 16, 3), out_band=2)
    single(case, place_layer(case, desc, density=0.4))


# DENSE INPUT CASES
def dense_desc(*, in_w, in_h, in_c, out_c, tile_w, tile_h, pixel_bytes, row_stride, stride=1, pad=1,
               carry=False, act=ACT_RELU, out_band=1, ibuf_banks_log2=2):
    return layer_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h, stride=stride,
                      pad=pad, carry=carry, act=act, in_dense=1, pixel_bytes=pixel_bytes, row_stride=row_stride,
                      out_band=out_band, ibuf_banks_log2=ibuf_banks_log2)


def camera_codes(rng, height, width, channels):
    """Smooth nonzero image content with a few zero patches, as a camera frame after offset removal."""
    ys, xs = np.mgrid[0:height, 0:width]
    codes = np.zeros((height, width, channels), dtype=np.int64)
    for channel in range(channels):
        phase = rng.uniform(0, 6.3, size=2)
        wave = 90 * np.sin(ys / 3.1 + phase[0]) * np.cos(xs / 4.3 + phase[1])
        codes[:, :, channel] = np.clip(np.round(wave + rng.normal(0, 12, size=(height, width))), -128, 127)
    codes[rng.random((height, width)) < 0.2] = 0
    return codes


def case_dense_rgb(case):
    # Three channels in 4-byte pixels, rows padded past the last pixel, stride 2.
    in_w, in_h = 32, 24
    desc = dense_desc(in_w=in_w, in_h=in_h, in_c=3, out_c=16, tile_w=8, tile_h=4, pixel_bytes=4,
                      row_stride=4 * in_w + 48, stride=2)
    inputs = camera_codes(case.rng, in_h, in_w, 3)
    single(case, place_layer(case, desc, inputs=inputs))


def case_dense_gray(case):
    # One channel, one byte per pixel, a row stride that is not a multiple of 16, carry tiling.
    in_w, in_h = 40, 15
    desc = dense_desc(in_w=in_w, in_h=in_h, in_c=1, out_c=32, tile_w=20, tile_h=3, pixel_bytes=1, row_stride=45,
                      carry=True, act=ACT_NONE)
    inputs = camera_codes(case.rng, in_h, in_w, 1)
    single(case, place_layer(case, desc, inputs=inputs))


def case_dense_padded_channels(case):
    # Five channels in 8-byte pixels, whose three spare bytes are nonzero and ignored.
    in_w, in_h = 20, 12
    desc = dense_desc(in_w=in_w, in_h=in_h, in_c=5, out_c=24, tile_w=10, tile_h=6, pixel_bytes=8,
                      row_stride=8 * in_w, act=ACT_RELU6)
    desc.relu6_code = 60
    inputs = camera_codes(case.rng, in_h, in_w, 5)
    single(case, place_layer(case, desc, inputs=inputs))


def case_dense_zero_tile(case):
    """Ingest of all-zero tiles: an empty list from a blank frame feeds the next layer, and zero rows of a
    second frame give empty storage tiles."""
    in_w, in_h, out_c = 16, 12, 16
    blank = np.zeros((in_h, in_w, 3), dtype=np.int64)
    params = (np.full(out_c, -5000), np.full(out_c, 1 << 14), np.full(out_c, 16))
    first = place_layer(case, dense_desc(in_w=in_w, in_h=in_h, in_c=3, out_c=out_c, tile_w=8, tile_h=3,
                                         pixel_bytes=4, row_stride=4 * in_w, carry=True),
                        inputs=blank, params=params)
    if first.codes.any():
        raise ValueError("the blank frame must give an empty list")
    bias = case.rng.integers(-30000, 60000, size=16)
    second = place_layer(case, layer_desc(in_w=in_w, in_h=in_h, in_c=out_c, out_c=16, tile_w=8, tile_h=3,
                                          carry=True, act=ACT_RELU, in_band=1),
                         source=stream_of(first), params=(bias, np.full(16, 1 << 14), np.full(16, 20)))
    if not second.codes.any():
        raise ValueError("the consumer of the empty list must fire its biases")

    frame = camera_codes(case.rng, in_h, in_w, 3)
    frame[6:, :, :] = 0
    weights = case.rng.integers(-128, 128, size=(out_c, 3, 3, 3)).astype(np.int64)
    sums = conv_sums(frame, weights, 1, 1)
    bias, mult, shift = base.scaled_params(case.rng, sums)
    bias[:] = -1
    third = place_layer(case, dense_desc(in_w=in_w, in_h=in_h, in_c=3, out_c=out_c, tile_w=8, tile_h=3,
                                         pixel_bytes=4, row_stride=4 * in_w),
                        inputs=frame, weights=weights, params=(bias, mult, shift))
    if third.codes[7:].any() or not third.codes[:6].any():
        raise ValueError("rows 7 on must be empty and the rows above must not")
    run_commands(case, [first, second, third])
    compare_all(case, [("blank", first), ("consumer", second), ("half", third)])


def case_dense_ibuf_overflow(case):
    # Sixteen dense channels fill a halo frame of 5 x 34 pixels with 2,720 events against 2,048 in one bank.
    in_w, in_h = 32, 9
    inputs = base.random_codes(case.rng, (in_h, in_w, 16), 1.0)
    full = place_layer(case, dense_desc(in_w=in_w, in_h=in_h, in_c=16, out_c=16, tile_w=32, tile_h=3,
                                        pixel_bytes=16, row_stride=16 * in_w, ibuf_banks_log2=0), inputs=inputs)
    if full.max_tile_events(inputs) <= 2048:
        raise ValueError("the first tile must overflow its buffer")
    clean = place_layer(case, dense_desc(in_w=in_w, in_h=in_h, in_c=16, out_c=16, tile_w=32, tile_h=3,
                                         pixel_bytes=16, row_stride=16 * in_w), inputs=inputs)
    case.program()
    case.push(OP_LAYER, full)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("overflow")
    if not case.block.halted:
        raise ValueError(f"{case.name}: the input buffer must overflow")
    expect_chip_error(case, "overflow")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("clean", clean)])


def case_dense_overflow_bank_wait(case):
    """The second tile of a dense layer overflows its one-bank buffer B (bank 1) while words wait for that bank.
    Every byte of the 16-byte pixels of rows 7 on is nonzero, so each R beat gives two words for the one bank,
    and the memory offers the beats back to back. The output is channel-major, whose fire writes go to the
    per-PE event banks, bank 1 among them, and tile 0 holds few events, so that it fires while tile 1 loads.
    After CLEAR the same layer runs clean with two-bank buffers. With row-major output the design fails the same
    way."""
    in_w, in_h, channels = 32, 12, 16
    case.axi = (20, 40, 10, 30, 0, 0, 0, 0, 0)
    inputs = base.random_codes(case.rng, (in_h, in_w, channels), 0.03)
    inputs[7:] = base.random_codes(case.rng, (in_h - 7, in_w, channels), 1.0)
    settings = dict(in_w=in_w, in_h=in_h, in_c=channels, out_c=64, tile_w=32, tile_h=6, pixel_bytes=16,
                    row_stride=16 * in_w, out_band=0)
    desc = dense_desc(ibuf_banks_log2=0, **settings)
    desc.chan_major = 1
    full = place_layer(case, desc, inputs=inputs)
    first, second = (int(np.count_nonzero(inputs[max(top, 0):bottom + 1]))
                     for top, bottom in (desc.input_rows(tile) for tile in (0, 1)))
    if first > desc.ibuf_events() // 4 or second <= desc.ibuf_events() + 256:
        raise ValueError(f"{case.name}: tile 0 must fit well and tile 1 overflow well, not {first} and {second}")
    desc = dense_desc(ibuf_banks_log2=1, **settings)
    desc.chan_major = 1
    clean = place_layer(case, desc, inputs=inputs)
    case.program()
    case.push(OP_LAYER, full)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("overflow")
    if case.block.err_cause & 0xFF != ERR_IBUF_OVERFLOW:
        raise ValueError(f"{case.name}: the input buffer must overflow")
    expect_chip_error(case, "overflow")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("clean", clean)])
    case.counters("clean", base.outcome_of(case, clean))


def case_dense_one_bank(case):
    """Every byte of 16-byte pixels is nonzero, so each R beat gives two buffer words, and one bank takes a word
    a cycle. The memory offers the beats back to back, so the block has to hold back R."""
    in_w, in_h = 16, 6
    case.axi = (20, 40, 10, 30, 0, 0, 0, 0, 0)
    inputs = base.random_codes(case.rng, (in_h, in_w, 16), 1.0)
    desc = dense_desc(in_w=in_w, in_h=in_h, in_c=16, out_c=16, tile_w=16, tile_h=1, pixel_bytes=16,
                      row_stride=16 * in_w, ibuf_banks_log2=0)
    single(case, place_layer(case, desc, inputs=inputs))


def case_target_ingest(case):
    """A 120-column frame of 8 channels in 8-byte pixels, so a beat carries 16 events when no byte is zero. Even
    carry tiles have no zero byte and odd ones have random zeros. The memory offers read beats back to back."""
    in_w, in_h, channels = 120, 48, 8
    desc = dense_desc(in_w=in_w, in_h=in_h, in_c=channels, out_c=16, tile_w=60, tile_h=3, pixel_bytes=channels,
                      row_stride=channels * in_w, stride=2, carry=True)
    inputs = base.random_codes(case.rng, (in_h, in_w, channels), 1.0)
    for tile in range(1, desc.tiles, 2):
        top, bottom = desc.owned_rows(tile)
        inputs[top:bottom] = base.random_codes(case.rng, (bottom - top, in_w, channels), 0.5)
    layer = place_layer(case, desc, inputs=inputs)
    case.axi = (20, 40, 10, 30, 0, 0, 0, 0, 0)
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("irq")
    for tile in range(desc.tiles):
        top, bottom = desc.owned_rows(tile)
        low, high = (desc.dense_addr + row * desc.dense_row_stride for row in (top, bottom))
        case.script.append(f"ingest_tile {low:x} {high:x}")
    case.script.append(f"ingest_bound target_ingest {INGEST_SLACK}")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "target")
    case.counters("target", base.outcome_of(case, layer))


# MERGE CASES
def two_lists(case, shape, strip_w, band, bounds, order="row", density=0.3):
    """Two lists with overlapping coordinates, a block only A holds and a block only B holds."""
    a = base.random_codes(case.rng, shape, density)
    b = base.random_codes(case.rng, shape, density)
    a[:, :, :4] = 0
    b[:, :, 4:8] = 0
    a[0, :, :] = 0
    b[-1, :, :] = 0
    return place_list(case, a, strip_w, band, bounds, order), place_list(case, b, strip_w, band, bounds, order)


def case_merge_add_relu(case):
    a, b = two_lists(case, (6, 30, 48), 10, 1, slice_bounds(48, 24))
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=3 << 13, mult_b=5 << 12, shift=15)
    run_commands(case, [merge])
    compare_all(case, [("add", merge)])
    case.counters("add", base.outcome_of(case, merge))


def case_merge_add_saturate(case):
    # No activation, multipliers that push most sums past both ends of the INT8 range, channel-major.
    a, b = two_lists(case, (5, 24, 40), 8, 2, slice_bounds(40, 40), order="chan", density=0.4)
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=(1 << 31) - 1, mult_b=3 << 28, shift=29)
    if not ((merge.codes == 127).any() and (merge.codes == -128).any()):
        raise ValueError("the add must saturate at both ends")
    run_commands(case, [merge])
    compare_all(case, [("add", merge)])


def case_merge_add_relu6(case):
    a, b = two_lists(case, (4, 12, 70), 12, 0, [(0, 64), (64, 70)], density=0.5)
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU6, relu6_code=50, mult_a=7 << 10, mult_b=9 << 10,
                        shift=13)
    run_commands(case, [merge])
    compare_all(case, [("add", merge)])


def case_merge_add_empty(case):
    """An all-zero layer output is one input of an add, whose output feeds a 3x3 layer."""
    in_w, in_h, channels = 12, 9, 16
    bias = np.full(channels, -(1 << 28))
    zero = place_layer(case, layer_desc(in_w=in_w, in_h=in_h, in_c=16, out_c=channels, tile_w=12, tile_h=3,
                                        carry=True, act=ACT_RELU, out_band=1),
                       params=(bias, np.full(channels, 1 << 10), np.full(channels, 16)))
    if zero.codes.any():
        raise ValueError("the first layer must give no output")
    other = place_list(case, base.random_codes(case.rng, (in_h, in_w, channels), 0.3), 12, 1,
                       zero.layout.slice_bounds)
    merge = place_merge(case, MERGE_ADD, stream_of(zero), other, act=ACT_NONE, mult_a=1 << 20, mult_b=3 << 14,
                        shift=15)
    consumer = place_layer(case, layer_desc(in_w=in_w, in_h=in_h, in_c=channels, out_c=32, tile_w=12, tile_h=3,
                                            carry=True, act=ACT_RELU, in_band=1),
                           source=stream_of(merge))
    run_commands(case, [zero, merge, consumer])
    compare_all(case, [("zero", zero), ("add", merge), ("consumer", consumer)])


def case_merge_add_both_empty(case):
    shape = (3, 16, 8)
    empty = np.zeros(shape, dtype=np.int64)
    a = place_list(case, empty, 8, 1, slice_bounds(8, 8))
    b = place_list(case, empty.copy(), 8, 1, slice_bounds(8, 8))
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=1 << 15, mult_b=1 << 15, shift=15)
    run_commands(case, [merge])
    compare_all(case, [("add", merge)])


def gap_input(case, channels, density=0.3, order="row", shape=(4, 5)):
    codes = base.random_codes(case.rng, shape + (channels,), density)
    return place_list(case, codes, 5, 1, slice_bounds(channels, 576), order)


def case_merge_add_narrow_strip(case):
    """A residual add of 33 columns in strips of 32 with band 1, so the last strip is one column wide. It fails
    the command processor checker's two-stores assertion, which a 9-column add in strips of 8 does not."""
    a, b = (place_list(case, base.random_codes(case.rng, (7, 33, 128), 0.3), 32, 1, slice_bounds(128, 128))
            for _ in range(2))
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=19530, mult_b=30188, shift=12)
    run_commands(case, [merge])
    compare_all(case, [("add", merge)])


def case_merge_gap_events(case):
    # 1,280 channels in slices of 576, 576 and 128.
    source = gap_input(case, 1280)
    merge = place_merge(case, MERGE_GAP_EVENTS, source, act=ACT_NONE, mult_a=3277 * 2, shift=14)
    run_commands(case, [merge])
    compare_all(case, [("gap", merge)])
    case.counters("gap", base.outcome_of(case, merge))


def case_merge_gap_dense(case):
    source = gap_input(case, 1280)
    merge = place_merge(case, MERGE_GAP_DENSE, source, act=ACT_NONE, mult_a=3277 * 8, shift=14)
    # A second vector of 100 channels ends in a partly strobed beat.
    small = gap_input(case, 100, density=0.5, order="chan")
    relu = place_merge(case, MERGE_GAP_DENSE, small, act=ACT_RELU, mult_a=3277 * 8, shift=14)
    run_commands(case, [merge, relu])
    compare_all(case, [("gap", merge), ("gap_relu", relu)])
    case.counters("gap_relu", base.outcome_of(case, relu))


def case_merge_gap_chan_major(case):
    source = gap_input(case, 200, order="chan", density=0.4)
    merge = place_merge(case, MERGE_GAP_EVENTS, source, act=ACT_RELU, mult_a=3277 * 16, shift=14)
    run_commands(case, [merge])
    compare_all(case, [("gap", merge)])


# (op, act, order) of every merge combination
MERGE_SETTINGS = [(op, act, order) for op in (MERGE_ADD, MERGE_GAP_EVENTS, MERGE_GAP_DENSE)
                  for act in (ACT_NONE, ACT_RELU, ACT_RELU6) for order in ("row", "chan")]
MERGE_HANDS = 6


def random_merge(case, op, act, order):
    """A random legal merge of the given op, activation and order: shape, storage and rescaling."""
    rng = case.rng
    height, width = int(rng.integers(1, 9)), int(rng.integers(1, 41))
    channels = int(rng.integers(1, 200))
    strip_w = int(rng.integers(1, width + 1))
    band = int(rng.integers(0, 4))
    if strip_w < width:
        band = min(band, strip_w // 2)
    per_slice = int(rng.integers(1, channels + 1))
    relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
    shift = int(rng.integers(1, 31))
    mult_a, mult_b = (int(v) for v in rng.integers(1, 1 << min(31, shift + 3), size=2))
    if op != MERGE_ADD:
        # Scale the sum over all positions back towards one code.
        mult_a = int(rng.integers(1, max(2, min((1 << 31) - 1, (1 << (shift + 2)) // (height * width)))))
    density = float(rng.uniform(0.05, 0.6))
    case.script.append(f"note op {op} {height}x{width}x{channels} strip {strip_w} band {band} slice {per_slice} "
                       f"order {order} act {act} Ma {mult_a} Mb {mult_b} s {shift}")
    bounds = slice_bounds(channels, per_slice)
    if op == MERGE_ADD:
        a, b = (place_list(case, base.random_codes(rng, (height, width, channels), density), strip_w, band, bounds,
                           order) for _ in range(2))
    else:
        a, b = place_list(case, base.random_codes(rng, (height, width, channels), density), strip_w, band, bounds,
                          order), None
    return place_merge(case, op, a, b, act=act, relu6_code=relu6_code, mult_a=mult_a, mult_b=mult_b, shift=shift)


def case_merge_random(case, hand):
    """Random legal merges in one ring, whose op, activation and order are this case's hand of their
    combinations."""
    merges = [random_merge(case, *settings) for settings in dealt(MERGE_SETTINGS, hand, MERGE_HANDS)]
    run_ring(case, merges, "merge")


def case_target_merge(case):
    """A residual add of two 56x56x64 lists at 50 % density, stored as a 3x3 layer would write them."""
    shape = (56, 56, 64)
    a, b = (place_list(case, base.random_codes(case.rng, shape, 0.5), 56, 1, slice_bounds(64, 64))
            for _ in range(2))
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=3 << 13, mult_b=5 << 12, shift=15)
    case.axi = (150, 250, 50, 100, 5, 5, 5, 5, 5)
    case.program()
    case.push(OP_MERGE, merge)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("irq")
    events = [int(np.count_nonzero(stream.codes)) for stream in (a, b)]
    case.script.append(f"merge_rate target_merge {events[0]} {events[1]} {MERGE_RATE}")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("add", merge)])
    case.counters("add", base.outcome_of(case, merge))


def case_desc_error_merge(case):
    # The descriptor names bands of 3 on strips of 4 columns, which no list of several strips can have, so the
    # inputs cannot be read in step. A bad op follows. Each is refused before any data is read.
    a, b = two_lists(case, (4, 16, 16), 4, 1, slice_bounds(16, 16))
    bad_bands = place_merge(case, MERGE_ADD, a, b, band=3, check=False)
    bad_op = place_merge(case, MERGE_ADD, a, b, op=3, check=False)
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU)
    case.program()
    case.push(OP_MERGE, bad_bands)
    case.push(OP_MERGE, bad_op)
    case.push(OP_MERGE, clean)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("bands")
    expect_chip_error(case, "bands")
    case.script.append("axi_idle")
    case.script.append("no_data_traffic")
    case.clear()
    case.wait_irq("op")
    expect_chip_error(case, "op")
    case.script.append("axi_idle")
    case.script.append("no_data_traffic")
    case.clear()
    case.wait_irq("clean")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("clean", clean)])


def case_merge_ibuf_overflow(case):
    """Row 1 of input A is one storage tile of 8 columns and 1,040 channels with every event present, 8,320
    against the 8,192 of a residual add. After CLEAR a merge of sparser lists runs clean."""
    shape, bounds = (3, 8, 1040), slice_bounds(1040, 1040)
    dense = base.random_codes(case.rng, shape, 0.2)
    dense[1] = base.random_codes(case.rng, shape[1:], 1.0)
    sparse = base.random_codes(case.rng, shape, 0.2)
    full = place_merge(case, MERGE_ADD, place_list(case, dense, 8, 0, bounds),
                       place_list(case, sparse, 8, 0, bounds), act=ACT_RELU)
    a, b = two_lists(case, shape, 8, 0, bounds, density=0.2)
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU)
    case.program()
    case.push(OP_MERGE, full)
    case.push(OP_MERGE, clean)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("overflow")
    if case.block.err_cause & 0xFF != ERR_IBUF_OVERFLOW:
        raise ValueError(f"{case.name}: the input tile must overflow")
    expect_chip_error(case, "overflow")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("clean", clean)])


def case_merge_out_overflow(case):
    a, b = two_lists(case, (6, 16, 32), 16, 0, slice_bounds(32, 32), density=0.4)
    full = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, region_bytes=lambda used: align16(used // 2))
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU)
    case.program()
    case.push(OP_MERGE, full)
    case.push(OP_MERGE, clean)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("overflow")
    if not case.block.halted:
        raise ValueError(f"{case.name}: the region must overflow")
    expect_chip_error(case, "overflow")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("clean", clean)])


# DMA ERRORS AND RESET
def error_then_clean(case, failing, clean, label):
    case.program()
    for item in (failing, clean):
        case.push(OP_MERGE if isinstance(item, Merge) else OP_LAYER, item)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    compare_all(case, [(label, clean)])


def case_dma_error_dense_load(case):
    in_w, in_h = 32, 12
    inputs = camera_codes(case.rng, in_h, in_w, 3)
    weights = case.rng.integers(-128, 128, size=(16, 3, 3, 3)).astype(np.int64)
    params = base.scaled_params(case.rng, conv_sums(inputs, weights, 1, 1))
    layers = [place_layer(case, dense_desc(in_w=in_w, in_h=in_h, in_c=3, out_c=16, tile_w=16, tile_h=3,
                                           pixel_bytes=4, row_stride=4 * in_w, carry=True),
                          inputs=inputs, weights=weights, params=params) for _ in range(2)]
    desc = layers[0].desc
    address = desc.dense_addr + 7 * desc.dense_row_stride + 64
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_DENSE_RD)
    error_then_clean(case, layers[0], layers[1], "clean")


def case_dma_error_dense_store(case):
    sources = [gap_input(case, 1280), gap_input(case, 1280)]
    merges = [place_merge(case, MERGE_GAP_DENSE, source, act=ACT_RELU, mult_a=3277 * 8, shift=14)
              for source in sources]
    address = merges[0].desc.out_ptab + 640
    case.inject(address, address + 15, True, RESP_DECERR, CHAN_DENSE_WR)
    error_then_clean(case, merges[0], merges[1], "clean")


def case_dma_error_merge(case):
    a, b = two_lists(case, (8, 24, 32), 12, 1, slice_bounds(32, 32))
    failing = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=1 << 14, mult_b=1 << 14, shift=15)
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=1 << 14, mult_b=1 << 15, shift=15)
    entry = case.memory.read(b.table + 16 * b.layout.entry_index(1, 0, 5), 16)
    address = int.from_bytes(entry[0:8], "little") & ~15
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_EVT_RD)
    error_then_clean(case, failing, clean, "clean")


def case_dma_error_merge_write(case):
    a, b = two_lists(case, (8, 24, 32), 12, 1, slice_bounds(32, 32))
    failing = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=1 << 14, mult_b=1 << 14, shift=15)
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=1 << 15, mult_b=1 << 14, shift=15)
    tiles = [tile for tile in store_list(failing.codes, failing.layout, failing.desc.out_region, 0,
                                         failing.fire_order()).tiles if tile[4]]
    address = tiles[len(tiles) // 2][3]
    case.inject(address, address + 15, True, RESP_DECERR, CHAN_EVT_WR)
    error_then_clean(case, failing, clean, "clean")


def case_reset_merge_traffic(case):
    """Reset while a residual add has reads outstanding and again while it has writes outstanding."""
    a, b = two_lists(case, (12, 32, 64), 16, 1, slice_bounds(64, 64), density=0.4)
    merge = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=1 << 14, mult_b=1 << 14, shift=15)
    desc = merge.desc
    case.program()
    case.push(OP_MERGE, merge)
    case.push(OP_INTERRUPT)
    case.go()
    for reads, writes in ((2, 0), (0, 1)):
        case.script.append(f"wait_traffic {reads} {writes} {case.cycles}")
        case.script.append("reset 4")
        case.block.reset()
        case.expect(REG_ID, ID_VALUE, label="after_reset.ID")
        for offset, name in ((REG_CTRL, "CTRL"), (REG_STATUS, "STATUS"), (REG_RING_SIZE, "RING_SIZE"),
                             (REG_RING_HEAD, "RING_HEAD"), (REG_RING_TAIL, "RING_TAIL"),
                             (REG_IRQ_STATUS, "IRQ_STATUS"), (REG_IRQ_ENABLE, "IRQ_ENABLE"),
                             (REG_LAST_TAG, "LAST_TAG"), (REG_CNT_LAYERS, "CNT_LAYERS")):
            case.expect(offset, 0, label=f"after_reset.{name}")
        case.script.append("expect_irq 0")
        case.fill(desc.out_region, desc.out_region_bytes, now=True)
        case.fill(desc.out_ptab, 16 * merge.layout.table_entries(), now=True)
        case.program()
        case.next_slot = 2
        case.go()
    case.wait_irq("rerun")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    compare_all(case, [("rerun", merge)])


# ABORT DURING A MERGE
def abort_merge_then_clean(case, aborted, clean, traffic):
    """ABORT once the merge has the given reads and writes outstanding, then the clean merge after enabling
    again."""
    case.program()
    case.push(OP_MERGE, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_traffic {traffic[0]} {traffic[1]} {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "before_abort.STATUS.BUSY")
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean], writes_idle=True)
    compare_all(case, [("clean", clean)])
    case.counters("clean", base.outcome_of(case, clean))


def case_abort_merge(case):
    """ABORT while a residual add has reads outstanding."""
    a, b = two_lists(case, (12, 32, 64), 16, 1, slice_bounds(64, 64), density=0.4)
    aborted = place_merge(case, MERGE_ADD, a, b, act=ACT_RELU, mult_a=1 << 14, mult_b=1 << 14, shift=15)
    clean = place_merge(case, MERGE_ADD, a, b, act=ACT_NONE, mult_a=1 << 15, mult_b=1 << 14, shift=15)
    abort_merge_then_clean(case, aborted, clean, (2, 0))


def case_abort_gap_dense_backpressure(case):
    """ABORT while global average pooling writes its dense vector, with WREADY low in 90 % of cycles, so the
    merge unit stalls on its vector beats while the dense store has addresses issued. The AXI checker holds
    every burst to the W beats of its AW length."""
    source = gap_input(case, 1280)
    aborted = place_merge(case, MERGE_GAP_DENSE, source, act=ACT_NONE, mult_a=3277 * 8, shift=14)
    clean = place_merge(case, MERGE_GAP_DENSE, source, act=ACT_RELU, mult_a=3277 * 8, shift=14)
    case.axi = (4, 60, 2, 30, 20, 20, 90, 10, 10)
    abort_merge_then_clean(case, aborted, clean, (0, 3))


CASES = {
    "pool_max2x2_conv": (301, case_pool_max2x2_conv),
    "pool_avg2x2_conv": (302, case_pool_avg2x2_conv),
    "pool_avg2x2_signed": (303, case_pool_avg2x2_signed),
    "pool_max2x2_carry": (304, case_pool_max2x2_carry),
    "pool_max3x3_conv": (305, case_pool_max3x3_conv),
    "pool_max3x3_negative": (306, case_pool_max3x3_negative),
    "pool_avg3x3_conv": (307, case_pool_avg3x3_conv),
    "pool_avg3x3_stride2": (308, case_pool_avg3x3_stride2),
    "pool_max2x2_pw_e1": (309, case_pool_max2x2_pw_e1),
    "pool_avg3x3_pw_e1": (310, case_pool_avg3x3_pw_e1),
    "pool_max3x3_pw_e1": (311, case_pool_max3x3_pw_e1),
    "pool_max3x3_pw_strips": (319, case_pool_max3x3_pw_strips),
    "pool_max2x2_pw_e3": (312, case_pool_max2x2_pw_e3),
    "pool_avg2x2_pw_e3": (313, case_pool_avg2x2_pw_e3),
    "pool_eventless_bias": (314, case_pool_eventless_bias),
    "desc_error_pool_odd": (315, case_desc_error_pool_odd),
    "desc_error_pool3x3_pw_e3": (316, case_desc_error_pool3x3_pw_e3),
    "desc_error_chan_major_e2": (317, case_desc_error_chan_major_e2),
    "desc_error_carry_pool3x3": (318, case_desc_error_carry_pool3x3),
    "chan_major_slices": (321, case_chan_major_slices),
    "chan_major_chain": (322, case_chan_major_chain),
    "chan_major_pw": (323, case_chan_major_pw),
    "dense_rgb": (331, case_dense_rgb),
    "dense_gray": (332, case_dense_gray),
    "dense_padded_channels": (333, case_dense_padded_channels),
    "dense_zero_tile": (334, case_dense_zero_tile),
    "dense_ibuf_overflow": (335, case_dense_ibuf_overflow),
    "dense_overflow_bank_wait": (369, case_dense_overflow_bank_wait),
    "dense_one_bank": (336, case_dense_one_bank),
    "merge_add_relu": (341, case_merge_add_relu),
    "merge_add_saturate": (342, case_merge_add_saturate),
    "merge_add_relu6": (343, case_merge_add_relu6),
    "merge_add_empty": (344, case_merge_add_empty),
    "merge_add_both_empty": (345, case_merge_add_both_empty),
    "merge_gap_events": (346, case_merge_gap_events),
    "merge_gap_dense": (347, case_merge_gap_dense),
    "merge_gap_chan_major": (348, case_merge_gap_chan_major),
    "desc_error_merge": (349, case_desc_error_merge),
    "merge_out_overflow": (350, case_merge_out_overflow),
    "merge_ibuf_overflow": (360, case_merge_ibuf_overflow),
    "merge_add_narrow_strip": (370, case_merge_add_narrow_strip),
    "dma_error_dense_load": (351, case_dma_error_dense_load),
    "dma_error_dense_store": (352, case_dma_error_dense_store),
    "dma_error_merge": (353, case_dma_error_merge),
    "dma_error_merge_write": (354, case_dma_error_merge_write),
    "reset_merge_traffic": (355, case_reset_merge_traffic),
    "abort_merge": (358, case_abort_merge),
    "abort_gap_dense_backpressure": (359, case_abort_gap_dense_backpressure),
    "target_ingest": (356, case_target_ingest),
    "target_merge": (357, case_target_merge),
}
CASES.update({f"pool_random_{index}": (360 + index, case_pool_random) for index in range(1, 9)})
CASES.update({f"merge_random_{index}": (380 + index, lambda case, hand=index: case_merge_random(case, hand))
              for index in range(1, MERGE_HANDS + 1)})
SETTING_HANDS = 8
CASES.update({f"random_setting_{index}": (390 + index, lambda case, hand=index: case_random_setting(case, hand))
              for index in range(1, SETTING_HANDS + 1)})


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
