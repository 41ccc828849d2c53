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
from cmb_model import ACT_NONE, ACT_RELU6, NUM_PE, POOL_2X2, POOL_3X3, SLICE_CH, depthwise_sums  # noqa: E402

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
