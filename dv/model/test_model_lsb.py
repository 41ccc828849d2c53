#!/usr/bin/env python3
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402
import gen_cases_lsb as lsb  # noqa: E402
import gen_cases_more as more  # noqa: E402


def conv_layer(case, inputs, weights, params):
    desc = more.layer_desc(m.MODE_CONV, in_w=8, in_h=6, in_c=inputs.shape[2], out_c=weights.shape[0], tile_w=8,
                           tile_h=3, carry=True, act=m.ACT_NONE)
    return more.place_layer(case, desc, inputs=inputs, weights=weights, params=params)


class LowestBitCheckTest(unittest.TestCase):
    def setUp(self):
        self.case = gen_cases.Case("check", 1)
        self.rng = np.random.default_rng(3)

    def test_passes_when_every_weight_is_used(self):
        inputs = lsb.small_codes(self.rng, (6, 8, 2), 0.6)
        weights = lsb.small_weights(self.rng, (4, 2, 3, 3), 3)
        layer = conv_layer(self.case, inputs, weights, lsb.unit_params(4))
        lsb.require_unit_range(self.case, layer)
        lsb.require_lsb_seen(self.case, layer)
        self.assertIn("note lowest bit of 72 of 72 weights", self.case.script[-1])

    def test_fails_on_an_unread_channel(self):
        inputs = lsb.small_codes(self.rng, (6, 8, 2), 0.6)
        inputs[:, :, 1] = 0
        weights = lsb.small_weights(self.rng, (4, 2, 3, 3), 3)
        layer = conv_layer(self.case, inputs, weights, lsb.unit_params(4))
        with self.assertRaisesRegex(ValueError, "36 of 72"):
            lsb.require_lsb_seen(self.case, layer)

    def test_fails_on_a_coarse_scale(self):
        inputs = lsb.small_codes(self.rng, (6, 8, 2), 0.6)
        weights = lsb.small_weights(self.rng, (4, 2, 3, 3), 3)
        bias, mult, shift = lsb.unit_params(4)
        layer = conv_layer(self.case, inputs, weights, (bias, mult * 1024, shift + 14))
        with self.assertRaisesRegex(ValueError, "unit scale"):
            lsb.require_unit_range(self.case, layer)
        with self.assertRaisesRegex(ValueError, "leave every output unchanged"):
            lsb.require_lsb_seen(self.case, layer)

    def test_fails_on_saturated_sums(self):
        inputs = np.full((6, 8, 2), 100, dtype=np.int64)
        weights = lsb.small_weights(self.rng, (4, 2, 3, 3), 3, nonzero=True)
        layer = conv_layer(self.case, inputs, weights, lsb.unit_params(4))
        with self.assertRaisesRegex(ValueError, "leave the output range"):
            lsb.require_unit_range(self.case, layer)

    def test_every_case_is_checked(self):
        for name in lsb.CASES:
            with self.subTest(case=name):
                case = gen_cases.build(name)
                self.assertTrue(any(line.startswith("note lowest bit of") and "each one changes an output" in line
                                    for line in case.script))


if __name__ == "__main__":
    unittest.main()
