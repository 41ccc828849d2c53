#!/usr/bin/env python3
import os
import sys
import unittest

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402
import gen_cases_more  # noqa: E402
import gen_cases_dw  # noqa: E402


def random_int8(rng, shape, density=1.0):
    values = rng.integers(-128, 128, size=shape)
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def plain_requantize(x, mult, shift, act, relu6_code=127):
    """Python integers throughout; x is already the wrapped sum plus bias."""
    product = int(x) * int(mult)
    y = product if shift == 0 else (product + (1 << (int(shift) - 1))) >> int(shift)
    low, high = (-128, 127) if act == m.ACT_NONE else (0, 127 if act == m.ACT_RELU else relu6_code)
    return max(low, min(high, y))


def windows(values, pool, fill):
    """Pooling windows through sliding views. 3x3 windows are padded by one with the fill value."""
    if pool == m.POOL_2X2:
        height, width = values.shape[0] // 2 * 2, values.shape[1] // 2 * 2
        view = values[:height, :width].reshape(height // 2, 2, width // 2, 2, -1)
        return view.transpose(0, 2, 4, 1, 3).reshape(height // 2, width // 2, values.shape[2], 4)
    padded = np.pad(values, ((1, 2), (1, 2), (0, 0)), constant_values=fill)
    view = sliding_window_view(padded, (3, 3), axis=(0, 1))[::2, ::2]
    rows, cols = -(-values.shape[0] // 2), -(-values.shape[1] // 2)
    return view[:rows, :cols].reshape(rows, cols, values.shape[2], 9)


def numpy_pool(sums, bias, mult, shift, act, pool, average, relu6_code=127):
    x = (sums + bias + 2**31) % 2**32 - 2**31
    if not average:
        largest = windows(x, pool, -2**40).max(axis=3)
        return np.vectorize(lambda v, c: plain_requantize(v, mult[c], shift[c], act, relu6_code))(
            largest, np.arange(sums.shape[2])[None, None, :])
    codes = np.vectorize(lambda v, c: plain_requantize(v, mult[c], shift[c], act, relu6_code))(
        x, np.arange(sums.shape[2])[None, None, :])
    inside = windows(np.ones_like(codes), pool, 0).sum(axis=3)
    totals = windows(codes, pool, 0).sum(axis=3)
    result = np.zeros_like(totals)
    for index in np.ndindex(totals.shape):
        count = int(inside[index])
        reciprocal = round(65536 / count)
        result[index] = (int(totals[index]) * reciprocal + 32768) // 65536
    return result


class PoolingTest(unittest.TestCase):
    def test_against_numpy(self):
        rng = np.random.default_rng(11)
        for trial in range(24):
            height, width, channels = (int(v) for v in rng.integers(2, 12, size=3))
            sums = rng.integers(-2**31, 2**31, size=(height, width, channels)) >> int(rng.integers(8, 24))
            bias = rng.integers(-2**31, 2**31, size=channels) >> int(rng.integers(0, 24))
            mult = rng.integers(1, 2**31, size=channels)
            shift = rng.integers(0, 64, size=channels)
            act = trial % 3
            pool = m.POOL_2X2 if trial % 2 else m.POOL_3X3
            average = trial % 4 >= 2
            with self.subTest(trial=trial, pool=pool, average=average, act=act):
                expected = numpy_pool(sums, bias, mult, shift, act, pool, average, 90)
                got = m.fire(sums, bias, mult, shift, act, 90, pool, average)
                np.testing.assert_array_equal(got, expected)

    def test_reciprocal_table(self):
        self.assertEqual(m.AVG_RECIPROCAL[1:], [round(65536 / n) for n in range(1, 10)])

    def test_all_negative_windows(self):
        sums = -np.arange(1, 37, dtype=np.int64).reshape(6, 6, 1) * 1000
        pooled = m.fire(sums, [0], [1 << 14], [20], m.ACT_NONE, pool=m.POOL_2X2)
        # the least negative of each window, -1000 * (6 y + x + 1) at its top left corner
        expected = [[plain_requantize(-1000 * (12 * py + 2 * px + 1), 1 << 14, 20, m.ACT_NONE) for px in range(3)]
                    for py in range(3)]
        np.testing.assert_array_equal(pooled[:, :, 0], expected)
        self.assertTrue((pooled < 0).all())
        relu = m.fire(sums, [0], [1 << 14], [20], m.ACT_RELU, pool=m.POOL_3X3, pool_avg=True)
        self.assertFalse(relu.any())

    def test_band_covers_extended_column(self):
        base = dict(in_w=16, in_h=8, in_c=4, out_c=8, out_w=16, out_h=8, tile_w=4, tile_h=4, pool=m.POOL_3X3,
                    in_strip_w=4, weight_words=4, param_base=4, param_words=1)
        self.assertEqual(m.LayerDesc(**base, in_band=2).check(), m.ERR_NONE)
        self.assertEqual(m.LayerDesc(**base, in_band=1).check(), m.ERR_DESC_STRIP)
        single = dict(base, in_w=4, out_w=4)
        self.assertEqual(m.LayerDesc(**single, in_band=1).check(), m.ERR_NONE)

    def test_window_ownership(self):
        # Under 3x3 pooling a tile owns the pooled rows whose centre row lies in it, and its halo frame
        # starts one conv row higher, so every window it owns lies inside the frame.
        desc = m.LayerDesc(in_w=15, in_h=11, in_c=4, out_c=8, out_w=15, out_h=11, tile_w=4, tile_h=4,
                           pool=m.POOL_3X3)
        for strip, _, row in desc.fire_order():
            tile = 2 * row // desc.tile_h
            top, bottom = desc.input_rows(tile)
            left, right = desc.input_cols(strip)
            conv_top, conv_bottom = max(2 * row - 1, 0), min(2 * row + 1, desc.out_h - 1)
            self.assertLessEqual(top, conv_top - desc.pad)
            self.assertGreaterEqual(bottom, conv_bottom - desc.pad + desc.ksize - 1)
            for column in range(strip * desc.out_strip_w, min((strip + 1) * desc.out_strip_w, 8)):
                self.assertLessEqual(left, max(2 * column - 1, 0) - desc.pad)
                self.assertGreaterEqual(right, min(2 * column + 1, desc.out_w - 1) - desc.pad + desc.ksize - 1)


class MergeArithmeticTest(unittest.TestCase):
    def test_residual_against_integers(self):
        rng = np.random.default_rng(12)
        a = random_int8(rng, (5, 7, 9), 0.5)
        b = random_int8(rng, (5, 7, 9), 0.5)
        for act in (m.ACT_NONE, m.ACT_RELU, m.ACT_RELU6):
            for mult_a, mult_b, shift in ((1 << 14, 1 << 14, 15), (2**31 - 1, 3 << 28, 29), (7, 5, 1),
                                          (12345, 999, 63)):
                low, high = (-128, 127) if act == m.ACT_NONE else (0, 127 if act == m.ACT_RELU else 40)
                expected = np.zeros_like(a)
                for index in np.ndindex(a.shape):
                    total = int(a[index]) * mult_a + int(b[index]) * mult_b + (1 << (shift - 1))
                    expected[index] = max(low, min(high, total >> shift))
                got = m.residual_add(a, b, mult_a, mult_b, shift, act, 40)
                np.testing.assert_array_equal(got, expected)

    def test_missing_event_counts_as_zero(self):
        self.assertEqual(int(m.residual_add(0, 0, 2**31 - 1, 2**31 - 1, 1, m.ACT_NONE)), 0)
        self.assertEqual(int(m.residual_add(0, -3, 1, 1, 1, m.ACT_NONE)), -1)
        self.assertEqual(int(m.residual_add(5, 0, 1, 1, 1, m.ACT_NONE)), 3)

    def test_global_average(self):
        rng = np.random.default_rng(13)
        codes = random_int8(rng, (6, 5, 40), 0.6)
        for act in (m.ACT_NONE, m.ACT_RELU):
            got = m.global_average(codes, 3277, 14, act)
            for channel in range(40):
                total = sum(int(v) for v in codes[:, :, channel].reshape(-1))
                value = (total * 3277 + (1 << 13)) >> 14
                low = -128 if act == m.ACT_NONE else 0
                self.assertEqual(int(got[channel]), max(low, min(127, value)))

    def test_global_sum_wraps(self):
        codes = np.full((1024, 1024, 1), 127, dtype=np.int64)
        codes = np.concatenate([codes] * 20, axis=0)
        total = 127 * 1024 * 1024 * 20
        wrapped = (total + 2**31) % 2**32 - 2**31
        self.assertEqual(int(m.global_average(codes, 1, 1, m.ACT_NONE)[0]),
                         max(-128, min(127, (wrapped + 1) >> 1)))


class ChannelMajorTest(unittest.TestCase):
    def test_round_trip_strips_slices_bands(self):
        rng = np.random.default_rng(14)
        for width, strip_w, band, channels, per_slice in ((70, 24, 2, 100, 36), (9, 4, 2, 40, 40),
                                                          (33, 33, 3, 600, 576), (5, 2, 1, 8, 3)):
            codes = random_int8(rng, (3, width, channels), 0.4)
            layout = m.ListLayout(3, width, channels, strip_w, band, m.slice_bounds(channels, per_slice), "chan")
            order = [(s, c, r) for s in range(layout.strips) for c in range(layout.slices) for r in range(3)]
            stored = m.store_list(codes, layout, 0x10_0000_0000, 0x10_0100_0000, order)
            memory = m.Memory()
            memory.write_fast(stored.region, stored.region_bytes)
            memory.write_fast(stored.table, stored.table_bytes)
            with self.subTest(width=width, strip_w=strip_w, band=band):
                np.testing.assert_array_equal(m.read_list(memory, layout, stored.table), codes)
                self.check_packets(memory, layout, stored.table)

    def check_packets(self, memory, layout, table):
        """Packets go by channel then column block; blocks start 32 apart from the segment's first column."""
        for strip in range(layout.strips):
            for slice_index, (low, high) in enumerate(layout.slice_bounds):
                for row in range(layout.rows):
                    entry = memory.read(table + 16 * layout.entry_index(strip, slice_index, row), 16)
                    offset = int.from_bytes(entry[0:8], "little")
                    lengths = [int.from_bytes(entry[8:10], "little"), int.from_bytes(entry[10:14], "little"),
                               int.from_bytes(entry[14:16], "little")]
                    for (first, last), words in zip(layout.segments(strip), lengths):
                        data = memory.read(offset, 4 * words)
                        keys = []
                        position = 0
                        while position < len(data):
                            header = int.from_bytes(data[position:position + 4], "little")
                            mask = int.from_bytes(data[position + 4:position + 8], "little")
                            column, channel = header & 0xFFF, header >> 12 & 0xFFF
                            self.assertNotEqual(mask, 0)
                            self.assertEqual((column - first) % 32, 0)
                            self.assertTrue(low <= channel < high)
                            self.assertLess(column + mask.bit_length() - 1, last)
                            keys.append((channel, column))
                            count = bin(mask).count("1")
                            position += 8 + count + (-count % 4)
                        self.assertEqual(keys, sorted(keys))
                        self.assertEqual(len(set(keys)), len(keys))
                        offset += 4 * words

    def test_case_lists_read_back(self):
        for name, count in (("chan_major_slices", 1), ("chan_major_chain", 3)):
            case = gen_cases.build(name)
            self.assertEqual(len(case.compared), count)
            for layer, label in case.compared:
                with self.subTest(case=name, layer=label):
                    self.assertEqual(layer.layout.order, "chan" if layer.desc.chan_major else "row")
                    codes = m.read_list(case.memory, layer.layout, layer.desc.out_ptab)
                    np.testing.assert_array_equal(codes, layer.codes)
                    self.assertTrue(codes.any())


class DenseInputTest(unittest.TestCase):
    def test_read_dense_ignores_spare_bytes(self):
        rng = np.random.default_rng(15)
        codes = random_int8(rng, (5, 7, 3), 0.7)
        stride, pixel = 7 * 4 + 9, 4
        background = bytes(int(v) for v in rng.integers(1, 256, size=5 * stride))
        image = m.dense_image(codes, stride, pixel, background)
        raw = np.frombuffer(image, dtype=np.int8).astype(np.int64)
        for y in range(5):
            for x in range(7):
                start = y * stride + x * pixel
                np.testing.assert_array_equal(raw[start:start + 3], codes[y, x])
        memory = m.Memory()
        memory.write_fast(0x1000, image)
        desc = m.LayerDesc(in_dense=1, in_w=7, in_h=5, in_c=3, dense_addr=0x1000, dense_row_stride=stride,
                           dense_pixel_bytes=pixel)
        np.testing.assert_array_equal(m.read_dense(memory, desc), codes)

    def test_dense_cases_fire_from_image(self):
        for name in ("dense_rgb", "dense_gray", "dense_padded_channels"):
            case = gen_cases.build(name)
            layer = case.compared[0][0]
            with self.subTest(case=name):
                image = m.read_dense(case.initial, layer.desc)
                np.testing.assert_array_equal(image, layer.inputs)
                spare = case.initial.read(layer.desc.dense_addr + layer.desc.in_c, 1)
                if layer.desc.dense_pixel_bytes > layer.desc.in_c:
                    self.assertNotEqual(spare, b"\0")

    def test_output_band_checked_for_dense_input(self):
        desc = gen_cases_more.dense_desc(in_w=16, in_h=6, in_c=3, out_c=8, tile_w=2, tile_h=3, pixel_bytes=4,
                                         row_stride=64, out_band=2)
        desc.weight_words, desc.param_base, desc.param_words = 3, 3, 1
        self.assertEqual(desc.check(), m.ERR_DESC_STRIP)


class MergeDescriptorTest(unittest.TestCase):
    def test_packing(self):
        desc = m.MergeDesc(op=m.MERGE_GAP_DENSE, act=m.ACT_RELU6, chan_major=1, relu6_code=99, width=300, height=7,
                           channels=1280, strip_w=42, band=3, slices=3, a_ptab=0xAB_1234_5670,
                           b_ptab=0x12_0000_0010, out_ptab=0x1_0000_0020, out_region=0x30,
                           out_region_bytes=0x12345, mult_a=2**31 - 1, mult_b=5, shift=63)
        words = [int.from_bytes(desc.pack()[4 * i:4 * i + 4], "little") for i in range(16)]
        self.assertEqual(len(desc.pack()), 64)
        self.assertEqual(words[0], 2 | 2 << 2 | 1 << 4 | 99 << 24)
        self.assertEqual(words[1], 300 | 7 << 16)
        self.assertEqual(words[2], 1280)
        self.assertEqual(words[3], 42 | 3 << 12 | 3 << 24)
        self.assertEqual(words[4:12], [0x12345670, 0xAB, 0x10, 0x12, 0x20, 0x1, 0x30, 0])
        self.assertEqual(words[12:16], [0x12345, 2**31 - 1, 5, 63])

    def test_checks(self):
        good = dict(op=m.MERGE_ADD, width=30, height=4, channels=48, strip_w=10, band=1, slices=2, shift=15)
        self.assertEqual(m.MergeDesc(**good).check(), m.ERR_NONE)
        for change in ({"op": 3}, {"band": 3, "strip_w": 4}, {"channels": 0}, {"slices": 0}, {"shift": 0},
                       {"channels": 4097}, {"act": 3}, {"act": m.ACT_RELU6}, {"strip_w": 129, "width": 129},
                       {"a_ptab": 0x1008}, {"b_ptab": 0x1004}, {"reserved": {0: 1 << 5}}, {"reserved": {3: 1 << 14}},
                       {"reserved": {15: 1 << 6}}, {"reserved": {9: 1 << 8}}):
            with self.subTest(change=change):
                self.assertEqual(m.MergeDesc(**{**good, **change}).check(), m.ERR_DESC_MERGE)
        # One strip may be narrower than two bands, and pooling never reads b_ptab.
        self.assertEqual(m.MergeDesc(**{**good, "band": 3, "strip_w": 30}).check(), m.ERR_NONE)
        self.assertEqual(m.MergeDesc(**{**good, "op": m.MERGE_GAP_EVENTS, "b_ptab": 0x1004}).check(), m.ERR_NONE)

    def test_block_runs_merges(self):
        case = gen_cases.build("merge_add_empty")
        merge = [item for item, label in case.compared if label == "add"][0]
        zero = [item for item, label in case.compared if label == "zero"][0]
        self.assertFalse(zero.codes.any())
        codes = m.read_list(case.memory, merge.layout, merge.desc.out_ptab)
        source_b = m.read_list(case.memory, merge.inputs, merge.desc.b_ptab)
        np.testing.assert_array_equal(codes, m.residual_add(0, source_b, merge.desc.mult_a, merge.desc.mult_b,
                                                            merge.desc.shift, m.ACT_NONE))
        self.assertEqual(case.block.layers_done, 3)

    def test_gap_outputs(self):
        case = gen_cases.build("merge_gap_dense")
        self.assertEqual([label for _, label in case.compared], ["gap", "gap_relu"])
        for merge, label in case.compared:
            with self.subTest(label=label):
                source = m.read_list(case.memory, merge.inputs, merge.desc.a_ptab)
                vector = case.memory.read(merge.desc.out_ptab, merge.desc.channels)
                expected = m.global_average(source, merge.desc.mult_a, merge.desc.shift, merge.desc.act)
                np.testing.assert_array_equal(np.frombuffer(vector, dtype=np.int8), expected)
                tail = case.memory.read(merge.desc.out_ptab + merge.desc.channels,
                                        merge.compare_bytes - merge.desc.channels)
                self.assertEqual(set(tail), {gen_cases.CANARY})
        events = gen_cases.build("merge_gap_events")
        merge = events.compared[0][0]
        self.assertEqual(merge.layout.table_entries(), 3)
        entry = events.memory.read(merge.desc.out_ptab + 16, 16)
        self.assertEqual(entry[8:10] + entry[14:16], bytes(4))
        codes = m.read_list(events.memory, merge.layout, merge.desc.out_ptab)
        self.assertEqual(codes.shape, (1, 1, 1280))
        self.assertTrue(codes.any())


class DepthwiseTilingTest(unittest.TestCase):
    LAYERS = [dict(in_w=size, in_h=size, channels=channels, stride=stride)
              for size, channels in ((56, 16), (56, 64), (28, 256), (14, 576), (7, 960), (112, 32), (20, 100))
              for stride in (1, 2)]
    LAYERS += [dict(in_w=7, in_h=7, channels=1280, stride=2)]
    LAYERS += [dict(in_w=28, in_h=20, channels=64, pool=m.POOL_2X2), dict(in_w=28, in_h=20, channels=48,
                                                                         pool=m.POOL_3X3)]

    @staticmethod
    def described(tiling):
        desc = gen_cases_dw.dw_desc(**tiling)
        desc.weight_words = m.dw_weight_words(desc)
        desc.param_words = desc.slices * desc.full_groups
        desc.param_base = desc.weight_words
        return desc

    @staticmethod
    def fullest_bank(desc):
        channels = desc.out_c
        layer = m.Layer(desc, np.zeros((channels, 3, 3), dtype=np.int64), np.zeros(channels, dtype=np.int64),
                        np.ones(channels, dtype=np.int64), np.zeros(channels, dtype=np.int64))
        return layer.max_tile_events(np.ones((desc.in_h, desc.in_w, channels), dtype=np.int64))

    def test_dense_input_fits(self):
        for shape in self.LAYERS:
            with self.subTest(**shape):
                desc = self.described(gen_cases_dw.dw_tiling(**shape))
                self.assertEqual(desc.check(), m.ERR_NONE)
                self.assertEqual(bool(desc.carry), desc.slices == 1 and desc.pool != m.POOL_3X3)
                self.assertLessEqual(self.fullest_bank(desc), desc.ibuf_events())

    def test_one_strip_fewer_does_not_fit(self):
        # Even the lowest legal tile is refused or overflows a bank region with one strip fewer.
        for shape in self.LAYERS:
            tiling = gen_cases_dw.dw_tiling(**shape)
            desc = self.described(tiling)
            if desc.strips == 1:
                continue
            with self.subTest(**shape):
                fewer = dict(tiling, tile_w=m.ceil_div(desc.out_w, desc.strips - 1))
                fewer["tile_w"] += fewer["tile_w"] % 2 if desc.pool != m.POOL_NONE else 0
                fewer["tile_h"] = (6 if desc.pool != m.POOL_NONE else 3) if desc.carry else \
                    (2 if desc.pool != m.POOL_NONE else 1)
                wider = self.described(fewer)
                self.assertTrue(wider.check() != m.ERR_NONE or self.fullest_bank(wider) > wider.ibuf_events())

    # Three slices allow 9 positions, so the rule takes one-column strips at stride 1, and an input list of
    # one-column strips is narrower than its two bands of one column. The strip check then refuses the layer.
    @unittest.expectedFailure
    def test_three_slices_at_stride_1(self):
        desc = self.described(gen_cases_dw.dw_tiling(in_w=7, in_h=7, channels=1280))
        self.assertEqual(desc.check(), m.ERR_NONE)

    def test_specification_examples(self):
        examples = {(56, 64, 1): (56, 3, 1, 19), (56, 64, 2): (14, 3, 2, 10), (56, 16, 1): (56, 3, 1, 19),
                    (28, 256, 1): (14, 3, 2, 10), (7, 960, 1): (2, 1, 4, 7)}
        for (size, channels, stride), expected in examples.items():
            with self.subTest(size=size, channels=channels, stride=stride):
                tiling = gen_cases_dw.dw_tiling(in_w=size, in_h=size, channels=channels, stride=stride)
                desc = self.described(tiling)
                self.assertEqual((desc.tile_w, desc.tile_h, desc.strips, desc.tiles), expected)


class DepthwiseRegionTest(unittest.TestCase):
    @staticmethod
    def described(channels):
        return gen_cases_dw.dw_desc(in_w=4, in_h=3, channels=channels, tile_w=4, tile_h=1)

    def test_region_limit(self):
        for channels, limit in ((64, 1024), (576, 1024), (577, 512), (960, 512), (1200, 336), (2304, 256),
                                (4096, 128), (4032, 144), (4033, 128)):
            with self.subTest(channels=channels):
                self.assertEqual(self.described(channels).ibuf_events(), limit)

    def test_slices_fill_their_own_regions(self):
        # Channels 5, 581, 1157 and 1173 all go to PE 5, one in each of slices 0 and 1 and two in slice 2.
        desc = self.described(1200)
        channels = desc.out_c
        layer = m.Layer(desc, np.zeros((channels, 3, 3), dtype=np.int64), np.zeros(channels, dtype=np.int64),
                        np.ones(channels, dtype=np.int64), np.zeros(channels, dtype=np.int64))
        codes = np.zeros((desc.in_h, desc.in_w, channels), dtype=np.int64)
        codes[:, :, [5, 581, 1157, 1173]] = 3
        # The middle tile loads all 12 input positions, and slice 2 holds two of PE 5's channels.
        self.assertEqual(layer.max_tile_events(codes), 24)


class DepthwiseWordsTest(unittest.TestCase):
    def check(self, channels, int4=0, **changes):
        desc = gen_cases_dw.dw_desc(in_w=12, in_h=6, channels=channels, tile_w=6, tile_h=3)
        desc.int4 = int4
        groups = min(9, -(-channels // (4 * m.NUM_PE)))
        slices = -(-channels // (36 * m.NUM_PE))
        desc.weight_words = slices * (-(-groups // 2) if int4 else groups)
        desc.param_base = 128
        desc.param_words = slices * groups
        for name, value in changes.items():
            setattr(desc, name, value)
        return desc.check()

    def test_sixteen_pes(self):
        for channels, int4, weight_words, param_words in ((32, 0, 1, 1), (32, 1, 1, 1), (576, 0, 9, 9),
                                                          (576, 1, 5, 9), (960, 0, 18, 18), (960, 1, 10, 18)):
            with self.subTest(channels=channels, int4=int4):
                self.assertEqual(self.check(channels, int4), m.ERR_NONE)
                self.assertEqual(self.check(channels, int4, weight_words=weight_words + 3), m.ERR_NONE)
                self.assertEqual(self.check(channels, int4, weight_words=weight_words - 1), m.ERR_DESC_WEIGHTS)
                self.assertEqual(self.check(channels, int4, param_words=param_words - 1), m.ERR_DESC_WEIGHTS)
        # In the order of the error table: the strip check ahead, the buffer check after.
        self.assertEqual(self.check(576, weight_words=1, in_strip_w=5), m.ERR_DESC_STRIP)
        self.assertEqual(self.check(576, weight_words=1, ring_bank=0), m.ERR_DESC_WEIGHTS)
        self.assertEqual(self.check(576, ring_bank=0), m.ERR_DESC_BUFFER)

    def test_reduced_array(self):
        m.use_pes(2)
        try:
            # 100 channels are slices of 72 and 28, and each slice takes all nine words.
            self.assertEqual(self.check(100), m.ERR_NONE)
            self.assertEqual(self.check(100, weight_words=17), m.ERR_DESC_WEIGHTS)
            self.assertEqual(self.check(100, param_words=17), m.ERR_DESC_WEIGHTS)
            self.assertEqual(self.check(100, int4=1), m.ERR_NONE)
            self.assertEqual(self.check(100, int4=1, weight_words=9), m.ERR_DESC_WEIGHTS)
            self.assertEqual(self.check(12, int4=1, weight_words=1, param_words=2), m.ERR_NONE)
            self.assertEqual(self.check(12, param_words=1), m.ERR_DESC_WEIGHTS)
        finally:
            m.use_pes(16)


class MergeTileTest(unittest.TestCase):
    def test_storage_tile_events(self):
        # One row of one strip and one slice is a storage tile. Row 0 holds 250 events in three tiles, and row 1
        # holds 121 in strip 1, one of them in slice 1.
        layout = m.ListLayout(2, 10, 40, 5, 1, m.slice_bounds(40, 24))
        codes = np.zeros((2, 10, 40), dtype=np.int64)
        codes[0, 0:5, 0:24] = 1
        codes[0, 5:10, 0:10] = 1
        codes[0, 0:5, 24:40] = 1
        codes[1, 5:10, 0:24] = -4
        codes[1, 5, 24] = 5
        self.assertEqual(m.largest_storage_tile(codes, layout), 120)
        codes[0, 0, 0] = 0
        codes[1, 9, 23] = 0
        self.assertEqual(m.largest_storage_tile(codes, layout), 119)


class CaseTest(unittest.TestCase):
    def test_every_case_checks_something(self):
        for name in gen_cases_more.CASES:
            with self.subTest(case=name):
                case = gen_cases.build(name)
                self.assertTrue(any(line.startswith(("compare", "no_data_traffic")) for line in case.script))
                self.assertIn(name, gen_cases.CASES)

    def test_error_cases_halt(self):
        for name in ("dma_error_dense_load", "dma_error_dense_store", "dma_error_merge", "dma_error_merge_write"):
            case = gen_cases.build(name)
            failed = [o for o in case.block.outcomes if o.error]
            with self.subTest(case=name):
                self.assertEqual(len(failed), 1)
                self.assertIn(failed[0].error, (m.ERR_AXI_SLVERR, m.ERR_AXI_DECERR))

    def test_pointer_entry_errors(self):
        # Pointer entries are read on ID 2 and written on ID 9, and an error on either stops the layer.
        for name, expected in (("ptr_read_decerr", 0x202), ("ptr_write_slverr", 0x901)):
            with self.subTest(case=name):
                case = gen_cases.build(name)
                causes = [line.split()[2] for line in case.script if line.endswith(" error.ERR_CAUSE")]
                self.assertEqual(int(causes[0], 16) & 0xFFFF, expected)


if __name__ == "__main__":
    unittest.main()
