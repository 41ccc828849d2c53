import numpy as np

import gen_cases_dw as dw
import gen_cases_more as more
import gen_cases_st as st
from cmb_model import (
    ACT_NONE, MERGE_ADD, MODE_CONV, MODE_DW, MODE_FC, MODE_PW, POOL_2X2, POOL_3X3, POOL_NONE, Layer,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

# Every weight is flipped when a layer has at most this many, and a random sample of this many otherwise.
FLIP_LIMIT = 20000


# PARAMETERS AND DATA
def unit_params(channels):
    """Requantization of unit scale: no bias, multiplier 1 and shift 0, so an output is its sum."""
    zeros = np.zeros(channels, dtype=np.int64)
    return zeros, zeros + 1, zeros


def small_codes(rng, shape, density, largest=2):
    values = rng.integers(1, largest + 1, size=shape) * rng.choice([-1, 1], size=shape)
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def small_weights(rng, shape, largest, nonzero=False):
    values = rng.integers(-largest, largest + 1, size=shape)
    if nonzero:
        values = np.where(values == 0, largest, values)
    return values.astype(np.int64)


# CHECKS
def channel_codes(layer, weights, channel):
    """Output codes of one output channel of a layer with the given weights, from the model."""
    d = layer.desc
    params = [np.asarray(p)[channel:channel + 1] for p in (layer.bias, layer.mult, layer.shift)]
    if d.mode == MODE_DW:
        single = Layer(d, weights[channel:channel + 1], *params)
        return single.evaluate(layer.inputs[:, :, channel:channel + 1])[:, :, 0]
    return Layer(d, weights[channel:channel + 1], *params).evaluate(layer.inputs)[:, :, 0]


def require_unit_range(case, layer):
    """Every sum plus bias lies in -127 to 126, so one LSB more or less of any sum is an output of its own."""
    d = layer.desc
    if d.act != ACT_NONE or np.any(layer.mult != 1) or np.any(layer.shift != 0):
        raise ValueError(f"{case.name}: the requantization is not of unit scale")
    x = layer.sums(layer.inputs) + layer.bias
    if x.min() < -127 or x.max() > 126:
        raise ValueError(f"{case.name}: sums from {x.min()} to {x.max()} leave the output range")


def flipped_weights(case, layer):
    """Indices of the weights whose lowest bit the check flips. FC weights of zero are absent entries."""
    weights = layer.weights
    indices = np.argwhere(weights != 0) if layer.desc.mode == MODE_FC else np.argwhere(np.ones_like(weights))
    if len(indices) > FLIP_LIMIT:
        chosen = case.rng.choice(len(indices), size=FLIP_LIMIT, replace=False)
        indices = indices[np.sort(chosen)]
    return [tuple(int(v) for v in index) for index in indices]


def require_lsb_seen(case, layer, downstream=None):
    """Flips the lowest bit of each weight in turn, recomputes the output with the model and requires that some
    output changes. downstream(channel, codes) gives the case's final outputs for one changed channel, when the
    layer feeds another command."""
    indices = flipped_weights(case, layer)
    unseen = []
    for index in indices:
        weights = layer.weights.copy()
        weights[index] ^= 1
        channel = index[0]
        codes = channel_codes(layer, weights, channel)
        if downstream is None:
            seen = not np.array_equal(codes, layer.codes[:, :, channel])
        else:
            seen = downstream(channel, codes)
        if not seen:
            unseen.append(index)
    if unseen:
        raise ValueError(f"{case.name}: {len(unseen)} of {len(indices)} one-LSB weight changes leave every output "
                         f"unchanged, the first at {unseen[0]}")
    total = int(np.count_nonzero(layer.weights)) if layer.desc.mode == MODE_FC else layer.weights.size
    case.script.append(f"note lowest bit of {len(indices)} of {total} weights flipped in the model, each one "
                       f"changes an output")


# CASES
def lsb_single(case, layer):
    require_unit_range(case, layer)
    require_lsb_seen(case, layer)
    more.single(case, layer)


def conv_layer(case, *, int4=0, in_c=8, largest=4, code_largest=2, density=0.3, pool=POOL_NONE, **settings):
    # 64 filters put a filter in lane 0 of every PE, so the lowest bit of every weight word holds a weight.
    shape = dict(in_w=12, in_h=9, in_c=in_c, out_c=64, tile_w=6, tile_h=3, carry=pool == POOL_NONE, act=ACT_NONE,
                 pool=pool, in_band=1, out_band=1)
    shape.update(settings)
    desc = more.layer_desc(MODE_CONV, **shape)
    desc.int4 = int4
    inputs = small_codes(case.rng, (desc.in_h, desc.in_w, in_c), density, code_largest)
    if int4:
        weights = small_weights(case.rng, (64, in_c, 3, 3), 8)
        weights = np.clip(weights, -8, 7)
    else:
        weights = small_weights(case.rng, (64, in_c, 3, 3), largest)
    return more.place_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(64))


def case_lsb_conv(case):
    lsb_single(case, conv_layer(case))


def case_lsb_int4_conv(case):
    # An odd in_c leaves the upper half of the last channel word empty. Inputs of 1 keep the sums in range.
    layer = conv_layer(case, int4=1, in_c=7, code_largest=1, density=0.25, stride=2, in_w=23, in_h=17, tile_w=6,
                       carry=False)
    lsb_single(case, layer)


def case_lsb_pw(case):
    # Two slices of G * F = 32 filters. Lane 0 of multiplier 0 holds filter F i of every image PE.
    desc = more.layer_desc(MODE_PW, in_w=12, in_h=8, in_c=16, out_c=64, tile_w=6, tile_h=4, act=ACT_NONE,
                           groups=(2, 8, 4), out_band=1)
    inputs = small_codes(case.rng, (8, 12, 16), 0.4)
    weights = small_weights(case.rng, (64, 16, 1, 1), 7)
    lsb_single(case, more.place_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(64)))


def case_lsb_int4_pw(case):
    # An odd in_c leaves the upper half of the last channel word empty.
    desc = more.layer_desc(MODE_PW, in_w=10, in_h=8, in_c=15, out_c=64, tile_w=10, tile_h=4, act=ACT_NONE,
                           groups=(2, 8, 4), out_band=1)
    desc.int4 = 1
    inputs = small_codes(case.rng, (8, 10, 15), 0.5)
    weights = np.clip(small_weights(case.rng, (64, 15, 1, 1), 8), -8, 7)
    lsb_single(case, more.place_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(64)))


def case_lsb_st_conv(case):
    # Three streamed blocks of 8 input channels, each loaded for every work unit.
    desc = more.layer_desc(MODE_CONV, in_w=10, in_h=6, in_c=24, out_c=64, tile_w=10, tile_h=3, act=ACT_NONE)
    inputs = small_codes(case.rng, (6, 10, 24), 0.15)
    weights = small_weights(case.rng, (64, 24, 3, 3), 4)
    layer = st.place(case, st.stream(desc, 8), inputs=inputs, weights=weights, params=unit_params(64))
    st.note(case, desc)
    lsb_single(case, layer)


def dw_layer(case, *, int4=0, stride=1, largest=10, density=0.35):
    # 576 channels fill all nine groups, so no weight word of the slice is padding.
    channels = 576
    in_w, in_h = (8, 6) if stride == 1 else (13, 9)
    desc = dw.dw_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=8 if stride == 1 else 4, tile_h=3,
                      stride=stride, act=ACT_NONE, carry=stride == 1)
    desc.int4 = int4
    inputs = small_codes(case.rng, (in_h, in_w, channels), density, largest=3)
    if int4:
        weights = np.clip(small_weights(case.rng, (channels, 3, 3), 8), -8, 7)
    else:
        weights = small_weights(case.rng, (channels, 3, 3), largest)
    return dw.dw_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(channels))


def case_lsb_dw(case):
    lsb_single(case, dw_layer(case))


def case_lsb_int4_dw(case):
    lsb_single(case, dw_layer(case, int4=1, stride=2))


def fc_layer(case, *, int4=0):
    """576 neurons with a nonzero weight for every input, so every entry word is full from row 0, and an input
    vector with no zero, so every pointer word is read."""
    in_w, in_h, in_c, out_c = 2, 2, 3, 576
    inputs = small_codes(case.rng, (in_h, in_w, in_c), 1.0, largest=1)
    weights = small_weights(case.rng, (out_c, in_w * in_h * in_c), 8 if int4 else 9, nonzero=True)
    if int4:
        weights = np.clip(weights, -8, 7)
    desc = base.fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, act=ACT_NONE)
    desc.int4 = int4
    return more.place_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(out_c))


def case_lsb_fc(case):
    lsb_single(case, fc_layer(case))


def case_lsb_int4_fc(case):
    layer = fc_layer(case, int4=1)
    if not ((layer.weights == -8).any() and (layer.weights == 7).any()):
        raise ValueError(f"{case.name}: the weights must hold -8 and 7")
    lsb_single(case, layer)


def case_lsb_pool_max2x2(case):
    """2x2 max pooling keeps only the largest sum of a window, so the check asks for every weight that some
    window's output changes."""
    layer = conv_layer(case, pool=POOL_2X2, in_w=16, in_h=12, tile_w=8, tile_h=4, density=0.35)
    lsb_single(case, layer)


def case_lsb_pool_avg2x2_pw(case):
    desc = more.layer_desc(MODE_PW, in_w=12, in_h=8, in_c=12, out_c=36, tile_w=4, tile_h=4, act=ACT_NONE,
                           groups=(1, 9, 4), pool=POOL_2X2, pool_avg=1, chan_major=1)
    inputs = small_codes(case.rng, (8, 12, 12), 0.5)
    weights = small_weights(case.rng, (36, 12, 1, 1), 7)
    lsb_single(case, more.place_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(36)))


def case_lsb_pool_max3x3_dw(case):
    # 3x3 max pooling over halo tiles of 2 x 4 conv outputs, extended by a row and a column.
    channels = 576
    desc = dw.dw_desc(in_w=12, in_h=12, channels=channels, tile_w=4, tile_h=2, act=ACT_NONE, pool=POOL_3X3,
                      in_band=2, out_band=0)
    inputs = small_codes(case.rng, (12, 12, channels), 0.35, largest=3)
    weights = small_weights(case.rng, (channels, 3, 3), 10)
    lsb_single(case, dw.dw_layer(case, desc, inputs=inputs, weights=weights, params=unit_params(channels)))


def case_lsb_merge(case):
    """A CONV layer of unit scale feeds a residual add of unit scale (both multipliers 2, shift 1), whose other
    input is a list of small codes. A one-LSB change of any CONV weight or of any input code of the add changes an
    output of the add."""
    conv = conv_layer(case)
    require_unit_range(case, conv)
    layout = conv.layout
    other = small_codes(case.rng, conv.codes.shape, 0.4)
    stream = more.place_list(case, other, layout.strip_w, layout.band, layout.slice_bounds, layout.order)
    merge = more.place_merge(case, MERGE_ADD, more.stream_of(conv), stream, act=ACT_NONE, mult_a=2, mult_b=2,
                             shift=1)
    if not np.array_equal(merge.codes, conv.codes + other):
        raise ValueError(f"{case.name}: the add is not of unit scale, or it saturates")

    def downstream(channel, codes):
        changed = conv.codes.copy()
        changed[:, :, channel] = codes
        return not np.array_equal(merge.evaluate(changed, other), merge.codes)

    require_lsb_seen(case, conv, downstream)
    for position in np.argwhere(other != 0):
        index = tuple(int(v) for v in position)
        changed = other.copy()
        changed[index] ^= 1
        if np.array_equal(merge.evaluate(conv.codes, changed), merge.codes):
            raise ValueError(f"{case.name}: a one-LSB change of input code {index} is not seen")
    more.run_commands(case, [conv, merge])
    more.compare_all(case, [("conv", conv), ("add", merge)])
    case.counters("add", base.outcome_of(case, merge))


CASES = {
    "lsb_conv": (1201, case_lsb_conv),
    "lsb_int4_conv": (1202, case_lsb_int4_conv),
    "lsb_pw": (1203, case_lsb_pw),
    "lsb_dw": (1204, case_lsb_dw),
    "lsb_int4_dw": (1205, case_lsb_int4_dw),
    "lsb_fc": (1206, case_lsb_fc),
    "lsb_int4_fc": (1207, case_lsb_int4_fc),
    "lsb_pool_max2x2": (1208, case_lsb_pool_max2x2),
    "lsb_pool_avg2x2_pw": (1209, case_lsb_pool_avg2x2_pw),
    "lsb_merge": (1210, case_lsb_merge),
    "lsb_int4_pw": (1211, case_lsb_int4_pw),
    "lsb_st_conv": (1212, case_lsb_st_conv),
    "lsb_pool_max3x3_dw": (1213, case_lsb_pool_max3x3_dw),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
