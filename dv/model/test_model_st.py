#!/usr/bin/env python3
import functools
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402
import gen_cases_more  # noqa: E402
import gen_cases_st  # noqa: E402


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def decode_streamed(desc, image):
    """Weights [F, C, K, K] back from a streamed CONV or PW image, read block by block."""
    weights = np.zeros((desc.out_c, desc.in_c, desc.ksize, desc.ksize), dtype=np.int64)
    pes = desc.groups_g if desc.mode == m.MODE_PW else m.NUM_PE
    per_row = desc.block_channels // 2 if desc.int4 else desc.block_channels
    stride = -(-m.WORD_BYTES * desc.weight_words * pes // 16) * 16
    if len(image) != desc.blocks * stride:
        raise ValueError("image size")
    for block in range(desc.blocks):
        for pe in range(pes):
            for index in range(desc.weight_words):
                start = block * stride + (pe * desc.weight_words + index) * m.WORD_BYTES
                word = int.from_bytes(image[start:start + m.WORD_BYTES], "little")
                row, column = divmod(index, per_row)
                for half in range(2 if desc.int4 else 1):
                    c = block * desc.block_channels + (2 * column + half if desc.int4 else column)
                    for lane in range(m.LANES):
                        for mult in range(m.MULTS):
                            if desc.int4:
                                value = signed((word >> (4 * (36 * half + 9 * lane + mult))) & 0xF, 4)
                            else:
                                value = signed((word >> (8 * (9 * lane + mult))) & 0xFF, 8)
                            if desc.mode == m.MODE_PW:
                                local = 4 * mult + lane
                                f = row * desc.groups_g * desc.pe_filters + desc.pe_filters * pe + local
                                inside = local < desc.pe_filters and f < desc.out_c and c < desc.in_c
                                ky = kx = 0
                            else:
                                slice_group, step = divmod(row, desc.passes)
                                s, g = divmod(slice_group, desc.full_groups)
                                f = 576 * s + 64 * g + 4 * pe + lane
                                ky = 3 * (step // desc.passes_x) + mult // 3
                                kx = 3 * (step % desc.passes_x) + mult % 3
                                inside = f < desc.out_c and c < desc.in_c and max(ky, kx) < desc.ksize
                            if inside:
                                weights[f, c, ky, kx] = value
                            elif value:
                                raise ValueError(f"nonzero weight in an unused slot, block {block} word {index}")
    return weights


@functools.cache
def build(name):
    return gen_cases.build(name)


def streamed_desc(**fields):
    desc = m.LayerDesc(**fields)
    desc.blocks = -(-desc.in_c // desc.block_channels)
    return desc


class ImageTest(unittest.TestCase):
    def test_pw_blocks_by_hand(self):
        # One image PE with filter f in lane f of multiplier 0, blocks of two channels and a last block of one.
        desc = streamed_desc(mode=m.MODE_PW, ksize=1, pad=0, in_c=5, out_c=4, groups_e=1, groups_g=1,
                             pe_filters=4, block_channels=2)
        self.assertEqual(desc.blocks, 3)
        weights = np.array([[(-1) ** f * (10 * f + c + 1) for c in range(5)] for f in range(4)])
        image, words = m.pw_weight_image(desc, weights.reshape(4, 5, 1, 1))
        self.assertEqual(words, 2)
        expected = bytearray(3 * 80)
        for c in range(5):
            block, word = divmod(c, 2)
            for f in range(4):
                expected[80 * block + 36 * word + 9 * f] = int(weights[f, c]) & 0xFF
        self.assertEqual(image, bytes(expected))

    def test_int4_conv_blocks_by_hand(self):
        desc = streamed_desc(ksize=3, pad=1, in_c=6, out_c=8, int4=1, block_channels=4)
        rng = np.random.default_rng(11)
        weights = rng.integers(-8, 8, size=(8, 6, 3, 3))
        weights[5, 4, 2, 2] = -8
        image, words = m.conv_weight_image(desc, weights)
        self.assertEqual(words, 2)
        expected = bytearray(2 * 16 * 2 * 36)
        for f in range(8):
            for c in range(6):
                block, offset = divmod(c, 4)
                for position in range(9):
                    nibble = 36 * (offset % 2) + 9 * (f % 4) + position
                    start = block * 1152 + ((f // 4) * 2 + offset // 2) * 36
                    value = int(weights[f, c, position // 3, position % 3]) & 0xF
                    expected[start + nibble // 2] |= value << (4 * (nibble % 2))
        self.assertEqual(image, bytes(expected))

    def test_round_trip(self):
        rng = np.random.default_rng(12)
        shapes = [dict(ksize=5, pad=2, in_c=11, out_c=130, block_channels=4),
                  dict(ksize=5, pad=2, in_c=11, out_c=130, block_channels=4, int4=1),
                  dict(ksize=7, pad=3, in_c=5, out_c=20, block_channels=2),
                  dict(ksize=3, pad=1, in_c=9, out_c=600, block_channels=8, int4=1),
                  dict(mode=m.MODE_PW, ksize=1, pad=0, in_c=13, out_c=70, groups_e=2, groups_g=3, pe_filters=12,
                       block_channels=6, int4=1),
                  dict(mode=m.MODE_PW, ksize=1, pad=0, in_c=40, out_c=33, groups_e=1, groups_g=16, pe_filters=1,
                       block_channels=7)]
        for fields in shapes:
            with self.subTest(**fields):
                desc = streamed_desc(**fields)
                low, high = (-8, 8) if desc.int4 else (-128, 128)
                weights = rng.integers(low, high, size=(desc.out_c, desc.in_c, desc.ksize, desc.ksize))
                image, desc.weight_words = m.Layer(desc, weights, None, None, None).weight_image()
                self.assertEqual(len(image), desc.weight_image_bytes())
                np.testing.assert_array_equal(decode_streamed(desc, image), weights)

    def test_one_block_is_the_resident_image(self):
        rng = np.random.default_rng(13)
        desc = m.LayerDesc(ksize=3, pad=1, in_c=7, out_c=70, int4=1)
        weights = rng.integers(-8, 8, size=(70, 7, 3, 3))
        resident, words = m.conv_weight_image(desc, weights)
        desc.blocks, desc.block_channels = 1, 8
        streamed, block_words = m.conv_weight_image(desc, weights)
        self.assertEqual(block_words, words)
        self.assertEqual(streamed, resident + bytes(-len(resident) % 16))


class CheckTest(unittest.TestCase):
    BASE = dict(in_w=12, in_h=6, in_c=40, out_c=32, out_w=12, out_h=6, tile_w=12, tile_h=3, in_strip_w=12,
                in_band=1, block_channels=16, blocks=3, weight_words=16, param_base=16, param_words=1)

    def check(self, **changes):
        return m.LayerDesc(**{**self.BASE, **changes}).check()

    def test_legal(self):
        self.assertEqual(self.check(), m.ERR_NONE)
        self.assertEqual(self.check(int4=1), m.ERR_NONE)
        self.assertEqual(self.check(block_channels=13, blocks=4), m.ERR_NONE)
        self.assertEqual(self.check(block_channels=40, blocks=1), m.ERR_NONE)

    def test_refusals(self):
        dw = dict(mode=m.MODE_DW, out_c=40, ring_bank=16)
        self.assertEqual(self.check(**dw), m.ERR_DESC_MODE)
        self.assertEqual(self.check(**dw, blocks=0, block_channels=0), m.ERR_NONE)
        fc = dict(mode=m.MODE_FC, ksize=1, pad=0, out_w=1, out_h=1, in_w=4, in_h=2, in_strip_w=4, in_band=0,
                  fc_inputs=320, fc_entry_base=40, weight_base=0, weight_words=60, param_base=100)
        self.assertEqual(self.check(**fc), m.ERR_DESC_MODE)
        self.assertEqual(self.check(**fc, blocks=0, block_channels=0), m.ERR_NONE)
        self.assertEqual(self.check(carry=1), m.ERR_DESC_CARRY)
        self.assertEqual(self.check(carry=1, blocks=0, block_channels=0), m.ERR_NONE)
        self.assertEqual(self.check(block_channels=0), m.ERR_DESC_WEIGHTS)
        self.assertEqual(self.check(block_channels=15, int4=1), m.ERR_DESC_WEIGHTS)
        self.assertEqual(self.check(block_channels=15), m.ERR_NONE)
        self.assertEqual(self.check(blocks=2), m.ERR_DESC_WEIGHTS)
        self.assertEqual(self.check(blocks=4), m.ERR_DESC_WEIGHTS)

    def test_table_order(self):
        # Every refusal below also breaks a later rule, so the earlier cause must win.
        self.assertEqual(self.check(mode=m.MODE_DW, carry=1, block_channels=0), m.ERR_DESC_MODE)
        self.assertEqual(self.check(carry=1, block_channels=0), m.ERR_DESC_CARRY)
        self.assertEqual(self.check(block_channels=0, ring_bank=2), m.ERR_DESC_WEIGHTS)
        self.assertEqual(self.check(out_c=576, blocks=2), m.ERR_DESC_ACC)

    def test_fields_pack(self):
        desc = m.LayerDesc(**{**self.BASE, "block_channels": 4095, "blocks": 255})
        word = int.from_bytes(desc.pack()[32:36], "little")
        self.assertEqual(word, 4095 | 255 << 16)
        self.assertTrue(desc.reserved_clear())


class BlockTest(unittest.TestCase):
    def pair(self, case, mode, **fields):
        rng = case.rng
        desc = gen_cases_more.layer_desc(mode, **fields)
        inputs = gen_cases.random_codes(rng, (desc.in_h, desc.in_w, desc.in_c), 0.4)
        weights = rng.integers(-128, 128, size=(desc.out_c, desc.in_c, desc.ksize, desc.ksize))
        params = gen_cases.scaled_params(rng, m.conv_sums(inputs, weights, desc.stride, desc.pad))
        resident = gen_cases_more.place_layer(case, desc, inputs=inputs, weights=weights, params=params)
        desc = gen_cases_st.stream(gen_cases_more.layer_desc(mode, **fields), 7)
        streamed = gen_cases_more.place_layer(case, desc, inputs=inputs, weights=weights, params=params)
        return resident, streamed

    def test_streamed_equals_resident(self):
        for mode, fields in ((m.MODE_CONV, dict(in_w=9, in_h=7, in_c=20, out_c=40, tile_w=5, tile_h=3,
                                                out_band=1)),
                             (m.MODE_PW, dict(in_w=8, in_h=6, in_c=20, out_c=50, tile_w=4, tile_h=3,
                                              groups=(2, 4, 5)))):
            with self.subTest(mode=mode):
                case = gen_cases.Case("pair", 5)
                resident, streamed = self.pair(case, mode, **fields)
                self.assertEqual(streamed.desc.blocks, 3)
                gen_cases_more.run_commands(case, [resident, streamed])
                first = gen_cases.outcome_of(case, resident)
                second = gen_cases.outcome_of(case, streamed)
                self.assertEqual(second.error, m.ERR_NONE)
                self.assertEqual(second.stored.region_bytes, first.stored.region_bytes)
                self.assertEqual((second.events, second.macs), (first.events, first.macs))
                self.assertGreater(first.macs, 0)

    def test_weight_reads_cover_every_block(self):
        case = gen_cases.Case("pair", 6)
        _, streamed = self.pair(case, m.MODE_CONV, in_w=6, in_h=6, in_c=20, out_c=16, tile_w=6, tile_h=3)
        desc = streamed.desc
        reads = [(low, high) for channel, low, high in case.block.read_footprint(desc) if channel == m.CHAN_WEIGHT]
        self.assertIn((desc.weight_addr, desc.weight_addr + 3 * desc.block_stride()), reads)
        self.assertEqual(desc.block_stride() % 16, 0)
        self.assertEqual(desc.block_stride(), m.align16(36 * 16 * desc.weight_words))


class CaseTest(unittest.TestCase):
    def test_cases_are_registered(self):
        for name in gen_cases_st.CASES:
            self.assertIn(name, gen_cases.CASES)

    def test_streamed_cases(self):
        features = set()
        for name in ("st_conv_256", "st_pw_320_1280", "st_random_1", "st_random_2", "st_random_3",
                     "st_pool_max3x3", "st_pool_avg2x2_pw", "st_dense", "st_then_resident"):
            with self.subTest(case=name):
                case = build(name)
                self.assertTrue(any(line.startswith("compare") for line in case.script))
                streamed = [layer for layer, _ in case.compared if layer.desc.blocks]
                self.assertTrue(streamed)
                for layer in streamed:
                    desc = layer.desc
                    self.assertEqual(desc.check(), m.ERR_NONE)
                    self.assertGreater(desc.blocks, 1)
                    self.assertEqual(len(layer.weight_image()[0]), desc.weight_image_bytes())
                    if desc.in_c % desc.block_channels:
                        features.add("short last block")
                    if desc.int4 and (layer.weights == -8).any():
                        features.add("INT4 with -8")
                    if desc.mode == m.MODE_PW and desc.groups_e > 1:
                        features.add("E above 1")
                    if desc.tiles > 1:
                        features.add("two tiles")
                    if desc.strips > 1:
                        features.add("several strips")
                    if desc.slices > 1:
                        features.add("several slices")
                    if desc.pool:
                        features.add("pooling")
                    if desc.in_dense:
                        features.add("dense input")
                    outcome = gen_cases.outcome_of(case, layer)
                    self.assertEqual(outcome.error, m.ERR_NONE)
                    self.assertGreater(outcome.events, 0)
        self.assertEqual(features, {"short last block", "INT4 with -8", "E above 1", "two tiles", "several strips",
                                    "several slices", "pooling", "dense input"})

    def test_wide_layers_need_streaming(self):
        for name in ("st_conv_256", "st_pw_320_1280"):
            layer = build(name).compared[0][0]
            desc = layer.desc
            per_channel = desc.weight_words // desc.block_channels
            self.assertGreater(per_channel * desc.in_c + desc.param_words, m.SUB_BANK_WORDS)

    def test_then_resident_order(self):
        case = build("st_then_resident")
        layers = [layer for layer, _ in case.compared]
        self.assertEqual([bool(layer.desc.blocks) for layer in layers], [True, False, True, False])
        self.assertEqual([layer.desc.weight_sub for layer in layers], [0, 1, 1, 0])

    def test_one_block(self):
        case = build("st_one_block")
        layers = [layer for layer, _ in case.compared]
        self.assertEqual([layer.desc.blocks for layer in layers], [0, 1, 0])
        self.assertGreater(layers[1].desc.block_channels, layers[1].desc.in_c)
        self.assertTrue(all(o.error == m.ERR_NONE for o in case.block.outcomes))

    def test_abort(self):
        case = build("st_abort_mid_layer")
        compared = [layer for layer, _ in case.compared]
        self.assertEqual([o.layer for o in case.block.outcomes], compared)
        self.assertTrue(compared[0].desc.blocks and not compared[1].desc.blocks)
        self.assertEqual(case.script.count("write 004 3"), 1)

    def test_weight_error(self):
        case = build("st_error_weights")
        failed = [o for o in case.block.outcomes if o.error]
        self.assertEqual(len(failed), 1)
        self.assertEqual((failed[0].error, failed[0].channel), (m.ERR_AXI_SLVERR, m.CHAN_WEIGHT))
        desc = failed[0].layer.desc
        self.assertGreaterEqual(failed[0].err_high, desc.weight_addr + 2 * desc.block_stride())
        self.assertEqual(len([o for o in case.block.outcomes if o.stored is not None]), 1)

    def test_param_error(self):
        case = build("st_param_error")
        self.assertEqual([o.error for o in case.block.outcomes], [m.ERR_PARAM, m.ERR_NONE])
        self.assertTrue(all(o.layer.desc.blocks == 3 for o in case.block.outcomes))

    def test_refusal_cases(self):
        expected = {"desc_error_st_mode_dw": m.ERR_DESC_MODE, "desc_error_st_mode_fc": m.ERR_DESC_MODE,
                    "desc_error_st_carry": m.ERR_DESC_CARRY, "desc_error_st_no_channels": m.ERR_DESC_WEIGHTS,
                    "desc_error_st_int4_odd": m.ERR_DESC_WEIGHTS, "desc_error_st_short": m.ERR_DESC_WEIGHTS,
                    "desc_error_st_extra_block": m.ERR_DESC_WEIGHTS}
        self.assertEqual(set(expected), {name for name in gen_cases_st.CASES if name.startswith("desc_error")})
        for name, cause in expected.items():
            with self.subTest(case=name):
                case = build(name)
                self.assertEqual([o.error for o in case.block.outcomes], [cause])
                self.assertIn("no_data_traffic", case.script)
                self.assertIn(f"expect 02c {cause | 0xF00:x} ffffffff error.ERR_CAUSE", " ".join(case.script))


if __name__ == "__main__":
    unittest.main()
