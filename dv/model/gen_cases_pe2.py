#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# The generator modules copy the array constants when they are imported, so the size is set first.
import cmb_model  # noqa: E402

cmb_model.use_pes(2)

import gen_cases as base  # noqa: E402
import gen_cases_ahead as ahead  # noqa: E402
import gen_cases_carry as carry  # noqa: E402
import gen_cases_dw as dw  # noqa: E402
import gen_cases_int4 as int4  # noqa: E402
import gen_cases_more as more  # noqa: E402
import numpy as np  # noqa: E402
from cmb_model import (  # noqa: E402
    ACT_NONE, ACT_RELU, ACT_RELU6, ERR_DESC_GROUPS, ERR_DESC_SHAPE, ERR_DESC_WEIGHTS, ERR_NONE, NUM_PE, POOL_2X2,
    POOL_3X3, SLICE_CH, depthwise_sums, fc_neuron_place, param_words,
)

PES = 2


# DEPTHWISE
def case_pe2_dw_s1_carry(case):
    # 16 channels are two filter groups of 8, and each PE holds 8 channels.
    dw.dw_single(case, in_w=14, in_h=12, channels=16, tile_w=14, tile_h=3, carry=True, act=ACT_NONE)


def case_pe2_dw_s2_carry(case):
    dw.dw_single(case, in_w=15, in_h=13, channels=24, tile_w=8, tile_h=3, stride=2, carry=True,
                 act=ACT_RELU6, relu6_code=70)


def case_pe2_dw_halo_strips(case):
    dw.dw_single(case, in_w=24, in_h=9, channels=12, tile_w=8, tile_h=3, in_band=1, out_band=1)


def case_pe2_dw_slices(case):
    # Slices of 72 and 28 channels in two regions of 64 words. An input tile covers at most 12 positions, so a
    # region's 36 channels stay within its 512 events whatever the density.
    layer = dw.dw_single(case, density=0.5, in_w=4, in_h=4, channels=100, tile_w=4, tile_h=1, in_slices=2,
                         out_band=1)
    if layer.desc.slices != 2 or layer.layout.slices != 2:
        raise ValueError(f"{case.name}: the layer must have two slices")


def case_pe2_dw_pool_max2x2(case):
    dw.dw_single(case, in_w=12, in_h=10, channels=16, tile_w=12, tile_h=4, pool=POOL_2X2, act=ACT_NONE)


def case_pe2_dw_pool_avg3x3(case):
    dw.dw_single(case, in_w=15, in_h=11, channels=16, tile_w=4, tile_h=4, pool=POOL_3X3, pool_avg=1)


def case_pe2_int4_dw_s1(case):
    # 40 channels are five groups, so the high nibbles of each PE's last weight word are zero.
    channels = 40
    desc = dw.dw_desc(in_w=12, in_h=9, channels=channels, tile_w=12, tile_h=3, carry=True, act=ACT_NONE)
    inputs = base.random_codes(case.rng, (9, 12, channels), 0.3)
    weights = int4.int4_values(case.rng, (channels, 3, 3))
    params = base.saturating_params(case.rng, depthwise_sums(inputs, weights, 1, 1))
    more.single(case, int4.int4_dw_layer(case, desc, inputs=inputs, weights=weights, params=params))


# OTHER MODES
def case_pe2_conv(case):
    layer = case.conv(in_w=10, in_h=9, in_c=8, out_c=20, tile_w=10, tile_h=3, carry=True)
    base.single_layer(case, layer)


def case_pe2_pw(case):
    base.pw_case(case, in_w=7, in_h=8, in_c=16, out_c=20, tile_w=7, tile_h=4, groups_e=1, groups_g=2,
                 pe_filters=10)


def fc_case(case, out_c):
    in_w, in_h, in_c = 4, 2, 4
    weights = base.sparse_weights(case.rng, (out_c, in_w * in_h * in_c), 0.5)
    layer = case.fc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, weights=weights, density=0.5, act=ACT_NONE)
    base.single_layer(case, layer)


def case_pe2_fc(case):
    # Eight neurons fill the lanes of both PEs in one bank.
    fc_case(case, 8)


def case_pe2_fc_20(case):
    # Neurons 8 to 19 lie in banks 1 and 2 of word 0, so fire takes three steps.
    fc_case(case, 20)


def fc_words_and_banks(case, weights):
    """Words that hold neurons with weights, after checking that every full word has them in all nine banks."""
    places = {fc_neuron_place(int(n))[2:] for n in np.nonzero(weights.any(axis=1))[0]}
    words = max(word for _, word in places) + 1
    full = weights.shape[0] // SLICE_CH
    if any((bank, word) not in places for bank in range(9) for word in range(full)):
        raise ValueError(f"{case.name}: a bank of a full word holds no weights")
    return words


def case_pe2_fc_150(case):
    # Words 0 and 1 hold 72 neurons each and word 2 the last six, so fire takes 19 steps of 8 neurons.
    in_w, in_h, in_c, out_c = 5, 3, 4, 150
    weights = base.sparse_weights(case.rng, (out_c, in_w * in_h * in_c), 0.25)
    if fc_words_and_banks(case, weights) != 3:
        raise ValueError(f"{case.name}: the weights must reach word 2")
    layer = case.fc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, weights=weights, density=0.4, act=ACT_RELU)
    base.single_layer(case, layer)


def case_pe2_int4_fc(case):
    # Word 1 holds neurons 72 to 99 in banks 0 to 3.
    in_w, in_h, in_c, out_c = 5, 3, 4, 100
    weights = int4.int4_values(case.rng, (out_c, in_w * in_h * in_c), 0.3)
    if fc_words_and_banks(case, weights) != 2:
        raise ValueError(f"{case.name}: the weights must reach word 1")
    layer = int4.int4_fc_layer(case, weights=weights, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, density=0.4,
                               act=ACT_RELU6, relu6_code=100)
    more.single(case, layer)


def case_pe2_fc_2016(case):
    """The most neurons that fit, whose 252 parameter words and 4 weight words fill the sub-bank. Each of the
    three inputs has one entry word per PE, which names lanes 0 and 1 of every bank of one word: input 0 word 27,
    input 1 word 0 and input 2 word 13. The other neurons fire their bias alone."""
    out_c = 2016
    weights = np.zeros((out_c, 3), dtype=np.int64)
    for index, word in enumerate((27, 0, 13)):
        for bank in range(9):
            for pe in range(NUM_PE):
                for lane in (0, 1):
                    weights[SLICE_CH * word + 4 * NUM_PE * bank + 4 * pe + lane, index] = \
                        int(case.rng.integers(1, 128)) * (1 if (bank + lane) % 2 else -1)
    inputs = case.rng.integers(1, 128, size=(1, 3, 1)) * np.array([1, -1, 1]).reshape(1, 3, 1)
    bias, mult, shift = base.fc_params(case.rng, weights, inputs, 3)
    idle = ~weights.any(axis=1)
    bias[idle] = case.rng.integers(-3, 4, size=int(idle.sum()))
    layer = case.fc(in_w=3, in_h=1, in_c=1, out_c=out_c, weights=weights, inputs=inputs, params=(bias, mult, shift),
                    act=ACT_NONE)
    desc = layer.desc
    if (desc.weight_words, desc.param_words, desc.param_base + desc.param_words) != (4, 252, 256):
        raise ValueError(f"{case.name}: the layer must fill the sub-bank")
    base.single_layer(case, layer)


def refused_fc(case, out_c, int4_weights):
    """An FC layer placed with 40 neurons whose descriptor then names out_c, one neuron more than the checks
    allow. Lanes 2 and 3 hold no weights, so each input takes one entry word per PE and the parameters of out_c - 1
    neurons still fit."""
    shape = dict(in_w=3, in_h=1, in_c=1, out_c=40)
    if int4_weights:
        weights = int4.int4_values(case.rng, (40, 3), 0.6)
        weights[np.arange(40) % 4 >= 2] = 0
        weights[0, 0], weights[1, 1] = -8, 7
        layer = int4.int4_fc_layer(case, weights=weights, density=1.0, **shape)
    else:
        weights = base.sparse_weights(case.rng, (40, 3), 0.6)
        weights[np.arange(40) % 4 >= 2] = 0
        layer = case.fc(weights=weights, density=1.0, **shape)
    desc = layer.desc
    desc.out_c = out_c - 1
    desc.param_words = param_words(desc)
    if desc.check() != ERR_NONE:
        raise ValueError(f"{case.name}: {out_c - 1} neurons fail check {desc.check():#x}")
    desc.out_c = out_c
    case.put(layer.address, desc.pack())
    return layer


def case_pe2_desc_error_fc_shape(case):
    # 2,016 neurons fit with INT8 weights and 1,152 with INT4 weights.
    refused = [(refused_fc(case, 2017, False), ERR_DESC_SHAPE), (refused_fc(case, 1153, True), ERR_DESC_SHAPE)]
    weights = base.sparse_weights(case.rng, (90, 24), 0.3)
    clean = case.fc(in_w=4, in_h=2, in_c=3, out_c=90, weights=weights, density=0.5, act=ACT_RELU)
    dw.refusals_then_clean(case, refused, clean)


def case_pe2_desc_error_groups(case):
    # E x G of 3 and of 4 pass every check but the last, because 2 PEs hold at most two filter groups.
    shape = dict(in_w=7, in_h=8, in_c=16, out_c=24, tile_w=7, tile_h=4)
    refused = [(case.pw(groups_e=3, groups_g=1, pe_filters=8, check=False, **shape), ERR_DESC_GROUPS),
               (case.pw(groups_e=2, groups_g=2, pe_filters=6, check=False, **shape), ERR_DESC_GROUPS)]
    clean = case.pw(groups_e=2, groups_g=1, pe_filters=12, act=ACT_NONE, **shape)
    dw.refusals_then_clean(case, refused, clean)


def case_pe2_desc_error_dw_words(case):
    # Slices of 72 and 28 channels both take nine words at 2 PEs, so the layer reads 18 weight and 18 parameter
    # words (10 weight words with INT4), although the second slice has only four groups.
    shape = dict(in_w=4, in_h=4, tile_w=4, tile_h=1, in_slices=2, out_band=1)
    refused = [(dw.short_words_layer(case, 100, weight_cut=1, **shape), ERR_DESC_WEIGHTS),
               (dw.short_words_layer(case, 100, param_cut=1, **shape), ERR_DESC_WEIGHTS),
               (dw.short_words_layer(case, 100, 1, weight_cut=1, **shape), ERR_DESC_WEIGHTS)]
    clean = dw.dw_layer(case, dw.dw_desc(channels=100, **shape), density=0.5)
    dw.refusals_then_clean(case, refused, clean)


def case_pe2_merge(case):
    more.case_merge_add_relu(case)


CASES = {
    "pe2_dw_s1_carry": (2001, case_pe2_dw_s1_carry),
    "pe2_dw_s2_carry": (2002, case_pe2_dw_s2_carry),
    "pe2_dw_halo_strips": (2003, case_pe2_dw_halo_strips),
    "pe2_dw_slices": (2004, case_pe2_dw_slices),
    "pe2_dw_pool_max2x2": (2005, case_pe2_dw_pool_max2x2),
    "pe2_dw_pool_avg3x3": (2006, case_pe2_dw_pool_avg3x3),
    "pe2_int4_dw_s1": (2007, case_pe2_int4_dw_s1),
    "pe2_conv": (2011, case_pe2_conv),
    "pe2_pw": (2012, case_pe2_pw),
    "pe2_fc": (2013, case_pe2_fc),
    "pe2_fc_20": (2015, case_pe2_fc_20),
    "pe2_merge": (2014, case_pe2_merge),
    "pe2_fc_150": (2016, case_pe2_fc_150),
    "pe2_int4_fc": (2017, case_pe2_int4_fc),
    "pe2_fc_2016": (2018, case_pe2_fc_2016),
    "pe2_desc_error_fc_shape": (2019, case_pe2_desc_error_fc_shape),
    "pe2_desc_error_groups": (2020, case_pe2_desc_error_groups),
    "pe2_desc_error_dw_words": (2021, case_pe2_desc_error_dw_words),
}
CASES.update(ahead.PE2_CASES)
CASES.update(carry.reduced_cases())


def main():
    if (NUM_PE, SLICE_CH) != (PES, 36 * PES) or dw.NUM_PE != PES:
        print("the model was not set to 2 PEs before the generators were imported", file=sys.stderr)
        return 1
    return base.main(CASES, "Write top-level test cases for the reduced array of 2 PEs.")


if __name__ == "__main__":
    sys.exit(main())
