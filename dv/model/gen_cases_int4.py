import numpy as np

import gen_cases_dw as dw
import gen_cases_more as more
from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, ERR_NONE, FC_INT4_NEURONS, MODE_CONV, MODE_PW, POOL_2X2,
    depthwise_sums, dw_weight_words, fc_neuron_place, param_words,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None


# WEIGHTS
def int4_values(rng, shape, density=1.0):
    """INT4 weights in which both ends of the range occur."""
    values = rng.integers(-8, 8, size=shape)
    flat = values.reshape(-1)
    flat[::11] = -8
    flat[5::13] = 7
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def require_extremes(case, weights):
    if not ((weights == -8).any() and (weights == 7).any()):
        raise ValueError(f"{case.name}: the weights must hold -8 and 7")


# DEPTHWISE
def int4_dw_layer(case, desc, *, inputs=None, source=None, weights=None, params=None, density=0.4):
    desc.int4 = 1
    if weights is None:
        weights = int4_values(case.rng, (desc.out_c, 3, 3))
    require_extremes(case, weights)
    layer = dw.dw_layer(case, desc, inputs=inputs, source=source, weights=weights, params=params, density=density)
    if desc.weight_words != dw_weight_words(desc):
        raise ValueError(f"{case.name}: {desc.weight_words} weight words")
    return layer


def case_int4_dw_s1(case):
    # 320 channels are five groups, so the high nibbles of the last word of the slice are zero.
    desc = dw.dw_desc(in_w=12, in_h=9, channels=320, tile_w=6, tile_h=3, carry=True, act=ACT_NONE, in_band=1,
                      out_band=1)
    inputs = base.random_codes(case.rng, (9, 12, 320), 0.3)
    inputs.reshape(-1)[::17] = -128
    weights = int4_values(case.rng, (320, 3, 3))
    params = base.saturating_params(case.rng, depthwise_sums(inputs, weights, 1, 1))
    more.single(case, int4_dw_layer(case, desc, inputs=inputs, weights=weights, params=params))


def case_int4_dw_s2(case):
    # 960 channels: slices of nine and six groups, so G9 is odd and the second slice leaves whole words empty.
    desc = dw.dw_desc(in_w=9, in_h=8, channels=960, tile_w=5, tile_h=2, stride=2, act=ACT_RELU)
    more.single(case, int4_dw_layer(case, desc, density=0.2))


def case_int4_dw_s2_pool(case):
    desc = dw.dw_desc(in_w=21, in_h=17, channels=48, tile_w=6, tile_h=4, stride=2, pool=POOL_2X2, pool_avg=1,
                      act=ACT_RELU6, relu6_code=90, chan_major=1, out_band=1)
    more.single(case, int4_dw_layer(case, desc, density=0.4))


def case_int4_dw_desc_error_dense(case):
    desc = dw.dw_desc(in_w=12, in_h=6, channels=32, tile_w=12, tile_h=3)
    layer = int4_dw_layer(case, desc)
    desc.in_dense, desc.dense_row_stride, desc.dense_pixel_bytes = 1, 12 * 32, 32
    if desc.check() == ERR_NONE:
        raise ValueError(f"{case.name}: dense input passes the checks")
    case.put(layer.address, desc.pack())
    dw.run_refused(case, layer)


def case_int4_dw_random(case, hand):
    """Random legal INT4 DW layers in one ring, whose stride, activation, pooling and order are this case's hand
    of their combinations."""
    layers = []
    for combination in more.dealt(dw.DW_SETTINGS, hand, INT4_DW_HANDS):
        settings, density = dw.random_dw_settings(case, *combination, joins=False, int4=1,
                                                  widths=[16, 40, 64, 130, 192, 320, 450, 700])
        layers.append(int4_dw_layer(case, dw.dw_desc(**settings), density=density))
    more.run_ring(case, layers, "layer")


# FULLY CONNECTED
def int4_fc_layer(case, *, weights, inputs=None, params=None, act=ACT_NONE, relu6_code=0, fc_inputs=None,
                  density=0.4, **shape):
    desc = base.fc_desc(fc_inputs=fc_inputs, act=act, relu6_code=relu6_code, **shape)
    desc.int4 = 1
    require_extremes(case, weights)
    if inputs is None:
        inputs = base.random_codes(case.rng, (desc.in_h, desc.in_w, desc.in_c), density)
    if params is None:
        params = base.fc_params(case.rng, weights, inputs, desc.fc_inputs)
    return more.place_layer(case, desc, inputs=inputs, weights=weights, params=params)


def case_int4_fc_unequal(case):
    """Every neuron of PE 5 has a weight for every input and the other PEs have few, so the entry lists of PE 5
    are long and the others short."""
    in_w, in_h, in_c, out_c = 4, 3, 5, 1000
    inputs_count = in_w * in_h * in_c
    weights = int4_values(case.rng, (out_c, inputs_count), 0.03)
    busy = base.pe_neurons(out_c, 5)
    weights[busy, :] = int4_values(case.rng, (len(busy), inputs_count), 1.0)
    weights[busy, :] = np.where(weights[busy, :] == 0, 1, weights[busy, :])
    layer = int4_fc_layer(case, weights=weights, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, density=0.6)
    more.single(case, layer)


def case_int4_fc_wide(case):
    # 4,096 neurons use words 0 to 7 of the entry's word field.
    in_w, in_h, in_c, out_c = 3, 2, 4, 4096
    weights = int4_values(case.rng, (out_c, in_w * in_h * in_c), 0.08)
    layer = int4_fc_layer(case, weights=weights, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, density=0.7,
                          act=ACT_RELU)
    if max(fc_neuron_place(n)[3] for n in np.nonzero(weights.any(axis=1))[0]) != 7:
        raise ValueError(f"{case.name}: word 7 must hold entries")
    more.single(case, layer)


def case_int4_fc_desc_error_neurons(case):
    # The descriptor names 9,217 neurons. Every mode refuses out_c above 4,096 first, with the same cause.
    weights = int4_values(case.rng, (40, 24), 0.3)
    desc = base.fc_desc(in_w=4, in_h=2, in_c=3, out_c=40)
    desc.int4 = 1
    layer = more.place_layer(case, desc, weights=weights, params=base.fc_params(
        case.rng, weights, np.zeros((2, 4, 3), dtype=np.int64), 24))
    desc.out_c = FC_INT4_NEURONS + 1
    case.put(layer.address, desc.pack())
    dw.run_refused(case, layer)


def int4_fc_weights(rng, shape):
    weights = int4_values(rng, shape, float(rng.uniform(0.02, 0.3)))
    return weights if (weights == -8).any() and (weights == 7).any() else None


def case_int4_fc_random(case, hand):
    """Random legal INT4 FC layers in one ring, in which both ends of the weight range occur, whose activation
    and output order are this case's hand of their combinations."""
    rng = case.rng
    layers = []
    for act, chan_major in more.dealt(base.FC_SETTINGS, hand, INT4_FC_HANDS):
        settings, weights, params_first = base.random_fc_layer(rng, (6, 20, 11, 2400), int4_fc_weights, int4=1,
                                                               act=act, chan_major=chan_major)
        density = float(rng.uniform(0.05, 0.6))
        case.script.append(base.fc_note("INT4 FC", settings, chan_major, params_first, density))
        layers.append(case.fc(weights=weights, params_first=params_first, density=density, int4=1,
                              chan_major=chan_major, region_slack=base.fc_region_slack(settings["out_c"], chan_major),
                              **settings))
    more.run_ring(case, layers, "layer")


# MIXED RING
def case_int4_ring_mixed(case):
    """INT8 CONV, INT4 DW, INT8 PW, INT4 CONV, INT8 DW and INT4 FC layers in one ring, each reading the list of
    the one before and alternating weight sub-banks, with no barrier between them."""
    rng = case.rng
    conv_desc = more.layer_desc(MODE_CONV, in_w=14, in_h=10, in_c=12, out_c=96, tile_w=14, tile_h=3, carry=True,
                                act=ACT_RELU, out_band=1)
    conv = more.place_layer(case, conv_desc, density=0.4)

    desc = dw.dw_desc(in_w=14, in_h=10, channels=96, tile_w=14, tile_h=3, act=ACT_NONE, out_band=1)
    desc.weight_sub = 1
    dw4 = int4_dw_layer(case, desc, source=more.stream_of(conv))

    pw_desc = more.layer_desc(MODE_PW, in_w=14, in_h=10, in_c=96, out_c=40, tile_w=14, tile_h=2, act=ACT_RELU,
                              groups=(2, 5, 4), in_band=1, out_band=1)
    pw = more.place_layer(case, pw_desc, source=more.stream_of(dw4))

    conv4_desc = more.layer_desc(MODE_CONV, in_w=14, in_h=10, in_c=40, out_c=64, tile_w=14, tile_h=3,
                                 carry=True, act=ACT_RELU, in_slices=pw.layout.slices, out_band=1)
    conv4_desc.int4, conv4_desc.weight_sub = 1, 1
    conv4_weights = int4_values(rng, (64, 40, 3, 3))
    conv4 = more.place_layer(case, conv4_desc, source=more.stream_of(pw), weights=conv4_weights)

    dw8_desc = dw.dw_desc(in_w=14, in_h=10, channels=64, tile_w=7, tile_h=2, stride=2, act=ACT_RELU, in_band=1,
                          out_band=0)
    dw8 = dw.dw_layer(case, dw8_desc, source=more.stream_of(conv4))

    # The FC layer reads the 7 x 5 x 64 list of the stride-2 layer and drops the indices from 480 on.
    fc_inputs = 480
    fc_weights = int4_values(rng, (300, fc_inputs), 0.015)
    fc_desc = base.fc_desc(in_w=7, in_h=5, in_c=64, out_c=300, in_strip_w=7, fc_inputs=fc_inputs)
    fc_desc.int4, fc_desc.weight_sub = 1, 1
    require_extremes(case, fc_weights)
    fc = more.place_layer(case, fc_desc, source=more.stream_of(dw8), weights=fc_weights,
                          params=base.fc_params(rng, fc_weights, dw8.codes, fc_inputs))

    layers = [conv, dw4, pw, conv4, dw8, fc]
    more.run_commands(case, layers, "ring")
    more.compare_all(case, list(zip(("conv", "dw4", "pw", "conv4", "dw8", "fc"), layers)))
    case.counters("fc", base.outcome_of(case, fc))


CASES = {
    "int4_dw_s1": (1101, case_int4_dw_s1),
    "int4_dw_s2": (1102, case_int4_dw_s2),
    "int4_dw_s2_pool": (1103, case_int4_dw_s2_pool),
    "int4_dw_desc_error_dense": (1104, case_int4_dw_desc_error_dense),
    "int4_fc_unequal": (1111, case_int4_fc_unequal),
    "int4_fc_wide": (1112, case_int4_fc_wide),
    "int4_fc_desc_error_neurons": (1113, case_int4_fc_desc_error_neurons),
    "int4_ring_mixed": (1121, case_int4_ring_mixed),
}
INT4_DW_HANDS = 4
CASES.update({f"int4_dw_random_{index}": (1130 + index, lambda case, hand=index: case_int4_dw_random(case, hand))
              for index in range(1, INT4_DW_HANDS + 1)})
INT4_FC_HANDS = 4
CASES.update({f"int4_fc_random_{index}": (1140 + index, lambda case, hand=index: case_int4_fc_random(case, hand))
              for index in range(1, INT4_FC_HANDS + 1)})


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
