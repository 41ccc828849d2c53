#!/usr/bin/env python3
import contextlib
import os
import sys
import unittest

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402


@contextlib.contextmanager
def reduced_array(pes=2):
    """The model's functions at another array size. Generator modules keep the constants they copied."""
    m.use_pes(pes)
    try:
        yield
    finally:
        m.use_pes(16)


def fc_neuron(pes, pe, lane, bank, word):
    return 36 * pes * word + 4 * pes * bank + 4 * pe + lane


def random_int8(rng, shape, density=1.0):
    values = rng.integers(-128, 128, size=shape)
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def numpy_conv(inputs, weights, stride, pad):
    """Direct convolution through sliding windows, kept apart from the model's loop over taps."""
    kernel = weights.shape[2]
    padded = np.pad(inputs, ((pad, pad), (pad, pad), (0, 0)))
    windows = sliding_window_view(padded, (kernel, kernel), axis=(0, 1))[::stride, ::stride]
    sums = np.einsum("yxcij,fcij->yxf", windows.astype(np.int64), weights.astype(np.int64))
    return (sums + 2**31) % 2**32 - 2**31


def onnx_conv(inputs, weights, stride, pad):
    import onnx
    import onnxruntime
    from onnx import TensorProto, helper

    x = np.ascontiguousarray(inputs.transpose(2, 0, 1)[None].astype(np.int8))
    w = weights.astype(np.int8)
    kernel = weights.shape[2]
    out_shape = [1, weights.shape[0], (inputs.shape[0] + 2 * pad - kernel) // stride + 1,
                 (inputs.shape[1] + 2 * pad - kernel) // stride + 1]
    node = helper.make_node("ConvInteger", ["x", "w", "x_zero", "w_zero"], ["y"],
                            strides=[stride, stride], pads=[pad] * 4)
    graph = helper.make_graph(
        [node], "conv",
        [helper.make_tensor_value_info("x", TensorProto.INT8, list(x.shape)),
         helper.make_tensor_value_info("w", TensorProto.INT8, list(w.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT32, out_shape)],
        initializer=[helper.make_tensor("x_zero", TensorProto.INT8, [], [0]),
                     helper.make_tensor("w_zero", TensorProto.INT8, [], [0])])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    onnx.checker.check_model(model)
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    result = session.run(None, {"x": x, "w": w})[0]
    return result[0].transpose(1, 2, 0).astype(np.int64)


def conv_shapes(rng, count):
    shapes = []
    for index in range(count):
        kernel = [1, 3, 3, 5, 7][index % 5]
        stride = 1 + index // 5 % 2
        pad = 0 if kernel == 1 else [0, 1, kernel // 2][index % 3]
        height = int(rng.integers(kernel, kernel + 12))
        width = int(rng.integers(kernel, kernel + 12))
        shapes.append((height, width, int(rng.integers(1, 20)), int(rng.integers(1, 24)), kernel, stride, pad))
    return shapes


class ConvolutionTest(unittest.TestCase):
    def test_against_onnxruntime(self):
        rng = np.random.default_rng(1)
        for height, width, in_c, out_c, kernel, stride, pad in conv_shapes(rng, 30):
            inputs = random_int8(rng, (height, width, in_c), rng.choice([0.03, 0.5, 1.0]))
            weights = random_int8(rng, (out_c, in_c, kernel, kernel))
            with self.subTest(shape=(height, width, in_c, out_c, kernel, stride, pad)):
                expected = onnx_conv(inputs, weights, stride, pad)
                np.testing.assert_array_equal(m.conv_sums(inputs, weights, stride, pad), expected)

    def test_against_numpy(self):
        rng = np.random.default_rng(2)
        for height, width, in_c, out_c, kernel, stride, pad in conv_shapes(rng, 40):
            inputs = random_int8(rng, (height, width, in_c), 0.5)
            weights = random_int8(rng, (out_c, in_c, kernel, kernel))
            with self.subTest(shape=(height, width, in_c, out_c, kernel, stride, pad)):
                np.testing.assert_array_equal(m.conv_sums(inputs, weights, stride, pad),
                                              numpy_conv(inputs, weights, stride, pad))

    def test_extreme_values(self):
        inputs = np.full((9, 9, 64), -128, dtype=np.int64)
        weights = np.full((4, 64, 7, 7), -128, dtype=np.int64)
        expected = onnx_conv(inputs, weights, 1, 3)
        np.testing.assert_array_equal(m.conv_sums(inputs, weights, 1, 3), expected)
        self.assertEqual(int(expected.max()), 49 * 64 * 128 * 128)

    def test_sums_wrap(self):
        inputs = np.full((7, 7, 4096), 127, dtype=np.int64)
        weights = np.full((1, 4096, 7, 7), 127, dtype=np.int64)
        exact = 49 * 4096 * 127 * 127
        self.assertGreater(exact, 2**31)
        self.assertEqual(int(m.conv_sums(inputs, weights)[0, 0, 0]), (exact + 2**31) % 2**32 - 2**31)

    def test_depthwise(self):
        rng = np.random.default_rng(3)
        for stride in (1, 2):
            inputs = random_int8(rng, (11, 10, 7), 0.5)
            weights = random_int8(rng, (7, 3, 3))
            full = np.zeros((7, 7, 3, 3), dtype=np.int64)
            for channel in range(7):
                full[channel, channel] = weights[channel]
            np.testing.assert_array_equal(m.depthwise_sums(inputs, weights, stride, 1),
                                          numpy_conv(inputs, full, stride, 1))

    def test_fully_connected(self):
        rng = np.random.default_rng(4)
        vector = random_int8(rng, 300, 0.3)
        weights = random_int8(rng, (70, 300))
        expected = [sum(int(weights[n, i]) * int(vector[i]) for i in range(300)) for n in range(70)]
        np.testing.assert_array_equal(m.fc_sums(vector, weights), expected)


class RequantizationTest(unittest.TestCase):
    def test_ties_round_up(self):
        self.assertEqual(m.requantize_scalar(3, 0, 1, 1, m.ACT_NONE), 2)
        self.assertEqual(m.requantize_scalar(-3, 0, 1, 1, m.ACT_NONE), -1)
        self.assertEqual(m.requantize_scalar(-1, 0, 1, 1, m.ACT_NONE), 0)
        self.assertEqual(m.requantize_scalar(5, 0, 3, 2, m.ACT_NONE), 4)
        self.assertEqual(m.requantize_scalar(-5, 0, 3, 2, m.ACT_NONE), -4)
        self.assertEqual(m.requantize_scalar(-6, 0, 1, 2, m.ACT_NONE), -1)
        self.assertEqual(int(m.requantize(3, 0, 1, 1, m.ACT_NONE)), 2)
        self.assertEqual(int(m.requantize(-3, 0, 1, 1, m.ACT_NONE)), -1)

    def test_saturation(self):
        self.assertEqual(m.requantize_scalar(1000, 0, 1, 0, m.ACT_NONE), 127)
        self.assertEqual(m.requantize_scalar(-1000, 0, 1, 0, m.ACT_NONE), -128)
        self.assertEqual(m.requantize_scalar(2**31 - 1, 0, 2**31 - 1, 0, m.ACT_NONE), 127)
        self.assertEqual(m.requantize_scalar(-2**31, 0, 2**31 - 1, 0, m.ACT_NONE), -128)
        self.assertEqual(m.requantize_scalar(1000, 0, 1, 0, m.ACT_RELU), 127)
        self.assertEqual(m.requantize_scalar(1000, 0, 1, 0, m.ACT_RELU6, 48), 48)
        self.assertEqual(m.requantize_scalar(-1000, 0, 1, 0, m.ACT_RELU6, 48), 0)
        self.assertEqual(m.requantize_scalar(-1, 0, 1, 0, m.ACT_RELU), 0)

    def test_shift_limits(self):
        self.assertEqual(m.requantize_scalar(77, 0, 1, 0, m.ACT_NONE), 77)
        self.assertEqual(m.requantize_scalar(-77, 0, 1, 0, m.ACT_NONE), -77)
        # shift 63: only products of at least 2^62 round to 1
        self.assertEqual(m.requantize_scalar(2**31 - 1, 0, 2**31 - 1, 63, m.ACT_NONE), 0)
        self.assertEqual(m.requantize_scalar(-2**31, 0, 2**31 - 1, 63, m.ACT_NONE), 0)
        self.assertEqual(m.requantize_scalar(2**31 - 1, 0, 2**31 - 1, 62, m.ACT_NONE), 1)
        self.assertEqual(int(m.requantize(2**31 - 1, 0, 2**31 - 1, 63, m.ACT_NONE)), 0)
        self.assertEqual(int(m.requantize(-2**31, 0, 2**31 - 1, 62, m.ACT_NONE)), -1)
        self.assertEqual(m.requantize_scalar(-2**31, 0, 2**31 - 1, 62, m.ACT_NONE), -1)

    def test_bias_wraps(self):
        self.assertEqual(m.requantize_scalar(10, 2**31 - 5, 1, 0, m.ACT_NONE), -128)
        self.assertEqual(m.requantize_scalar(-10, -2**31 + 5, 1, 0, m.ACT_NONE), 127)
        self.assertEqual(int(m.requantize(10, 2**31 - 5, 1, 0, m.ACT_NONE)), -128)

    def test_vector_matches_scalar(self):
        rng = np.random.default_rng(5)
        sums = np.concatenate([rng.integers(-2**31, 2**31, 4000), [-2**31, 2**31 - 1, 0, 1, -1]])
        bias = np.concatenate([rng.integers(-2**31, 2**31, 4000), [0, 0, 0, 0, 0]])
        mult = np.concatenate([rng.integers(1, 2**31, 4000), [2**31 - 1, 2**31 - 1, 1, 1, 1]])
        shift = np.concatenate([rng.integers(0, 64, 4000), [63, 0, 0, 1, 1]])
        for act in (m.ACT_NONE, m.ACT_RELU, m.ACT_RELU6):
            vector = m.requantize(sums, bias, mult, shift, act, 100)
            scalar = [m.requantize_scalar(int(a), int(b), int(c), int(d), act, 100)
                      for a, b, c, d in zip(sums, bias, mult, shift)]
            np.testing.assert_array_equal(vector, scalar)


class PoolingTest(unittest.TestCase):
    def test_max_pool_after_requantization(self):
        rng = np.random.default_rng(6)
        sums = rng.integers(-5000, 5000, size=(9, 11, 5))
        bias = rng.integers(-100, 100, 5)
        mult = rng.integers(1, 2**20, 5)
        shift = np.full(5, 16)
        for pool in (m.POOL_2X2, m.POOL_3X3):
            pooled = m.fire(sums, bias, mult, shift, m.ACT_NONE, pool=pool)
            codes = m.requantize(sums, bias, mult, shift, m.ACT_NONE)
            for py, px, rows, cols in m.pool_windows(9, 11, pool):
                np.testing.assert_array_equal(pooled[py, px], codes[rows.start:rows.stop, cols.start:cols.stop].max(
                    axis=(0, 1)))
            self.assertEqual(pooled.shape[:2], m.pooled_size(9, 11, pool))

    def test_average_pool(self):
        codes = np.array([[[127], [127]], [[127], [-128]]])
        # 3x3 pooling at a corner holds 4 outputs: (127 * 3 - 128) / 4 = 63.25
        pooled = m.fire(codes, [0], [1], [0], m.ACT_NONE, pool=m.POOL_3X3, pool_avg=True)
        self.assertEqual(int(pooled[0, 0, 0]), 63)
        three = np.array([[[-128], [-128], [-128]]])
        self.assertEqual(int(m.fire(three, [0], [1], [0], m.ACT_NONE, pool=m.POOL_3X3, pool_avg=True)[0, 1, 0]), -128)
        for count in range(1, 10):
            for total in (-128 * count, 127 * count, count):
                value = (total * m.AVG_RECIPROCAL[count] + 2**15) >> 16
                self.assertLessEqual(abs(value - total / count), 0.5 + 1e-9)

    def test_residual_and_global(self):
        self.assertEqual(int(m.residual_add(100, 100, 1, 1, 1, m.ACT_NONE)), 100)
        self.assertEqual(int(m.residual_add(127, 127, 3, 3, 1, m.ACT_NONE)), 127)
        self.assertEqual(int(m.residual_add(-3, 0, 1, 1, 1, m.ACT_NONE)), -1)
        codes = np.ones((4, 4, 2), dtype=np.int64)
        codes[:, :, 1] = -1
        np.testing.assert_array_equal(m.global_average(codes, [4096, 4096], 16, m.ACT_NONE), [1, -1])


class PacketTest(unittest.TestCase):
    def round_trip(self, density, order, seed):
        rng = np.random.default_rng(seed)
        height, width, channels = 5, 70, 100
        codes = random_int8(rng, (height, width, channels), density)
        layout = m.ListLayout(height, width, channels, 24, 2, m.slice_bounds(channels, 36), order)
        fire_order = [(s, c, r) for s in range(layout.strips) for c in range(layout.slices) for r in range(height)]
        stored = m.store_list(codes, layout, 0x40_0000_0000, 0x40_0010_0000, fire_order)
        memory = m.Memory()
        memory.write_fast(stored.region, stored.region_bytes)
        memory.write_fast(stored.table, stored.table_bytes)
        np.testing.assert_array_equal(m.read_list(memory, layout, stored.table), codes)
        self.assertEqual(stored.table_bytes[:16], bytes(16))
        self.assertEqual(stored.table_bytes[-16:], bytes(16))
        self.assertEqual(len(stored.region_bytes) % 16, 0)
        return codes, stored

    def test_densities(self):
        for density in (0.0, 0.03, 0.5, 1.0):
            for order in ("row", "chan"):
                with self.subTest(density=density, order=order):
                    codes, stored = self.round_trip(density, order, int(density * 100) + len(order))
                    if density == 0.0:
                        self.assertEqual(stored.region_bytes, b"")

    def test_packet_bytes(self):
        data = m.encode_packets([(5, 33, 7), (5, 34, -1), (5, 3, 9), (6, 0, 1)], "row")
        self.assertEqual(data[:4], (5 | 0 << 12).to_bytes(4, "little"))
        self.assertEqual(data[4:8], (1 << 3).to_bytes(4, "little"))
        self.assertEqual(data[8:12], bytes([9, 0, 0, 0]))
        self.assertEqual(data[12:16], (5 | 32 << 12).to_bytes(4, "little"))
        self.assertEqual(data[16:20], (0b110).to_bytes(4, "little"))
        self.assertEqual(data[20:24], bytes([7, 0xFF, 0, 0]))
        self.assertEqual(len(data), 36)
        chan = m.encode_packets([(40, 2, 5), (10, 2, 6), (41, 2, 7)], "chan", first_column=8)
        self.assertEqual(chan[:4], (8 | 2 << 12).to_bytes(4, "little"))
        self.assertEqual(chan[4:8], (1 << 2).to_bytes(4, "little"))
        self.assertEqual(chan[12:16], (40 | 2 << 12).to_bytes(4, "little"))
        self.assertEqual(chan[16:20], 0b11.to_bytes(4, "little"))
        self.assertEqual(sorted(m.decode_packets(chan, "chan")), [(10, 2, 6), (40, 2, 5), (41, 2, 7)])

    def test_segments(self):
        layout = m.ListLayout(1, 14, 8, 6, 2, [(0, 8)])
        self.assertEqual(layout.segments(0), [(0, 2), (2, 4), (4, 6)])
        self.assertEqual(layout.segments(2), [(12, 14), (14, 14), (14, 14)])
        narrow = m.ListLayout(1, 15, 8, 6, 2, [(0, 8)])
        self.assertEqual(narrow.segments(2), [(12, 14), (14, 14), (14, 15)])

    def test_empty_tiles_keep_running_address(self):
        codes = np.zeros((3, 8, 4), dtype=np.int64)
        codes[1, 2, 0] = 5
        layout = m.ListLayout(3, 8, 4, 8, 0, [(0, 4)])
        stored = m.store_list(codes, layout, 0x1000, 0x2000, [(0, 0, 0), (0, 0, 1), (0, 0, 2)])
        entries = [stored.table_bytes[16 * i:16 * i + 16] for i in range(5)]
        self.assertEqual(int.from_bytes(entries[1][:8], "little"), 0x1000)
        self.assertEqual(int.from_bytes(entries[2][:8], "little"), 0x1000)
        self.assertEqual(int.from_bytes(entries[2][10:14], "little"), 3)
        self.assertEqual(int.from_bytes(entries[3][:8], "little"), 0x1010)
        self.assertEqual(entries[3][8:], bytes(8))
        self.assertEqual(stored.region_bytes, m.encode_packets([(2, 0, 5)], "row") + bytes(4))


class ImageTest(unittest.TestCase):
    def test_conv_weight_round_trip(self):
        rng = np.random.default_rng(7)
        for kernel, out_c, in_c, int4 in ((3, 64, 5, 0), (3, 130, 3, 0), (5, 40, 4, 0), (7, 16, 2, 0),
                                          (3, 600, 2, 0), (3, 70, 5, 1)):
            desc = m.LayerDesc(ksize=kernel, pad=kernel // 2, in_c=in_c, out_c=out_c, int4=int4)
            low, high = (-8, 8) if int4 else (-128, 128)
            weights = rng.integers(low, high, size=(out_c, in_c, kernel, kernel))
            image, words = m.conv_weight_image(desc, weights)
            self.assertEqual(len(image), m.NUM_PE * words * m.WORD_BYTES)
            np.testing.assert_array_equal(m.decode_conv_weights(desc, image), weights)

    def test_conv_weight_placement(self):
        desc = m.LayerDesc(ksize=5, pad=2, in_c=3, out_c=130)
        weights = np.zeros((130, 3, 5, 5), dtype=np.int64)
        weights[64 + 4 * 7 + 2, 1, 4, 3] = -5
        image, words = m.conv_weight_image(desc, weights)
        # group 1, pass 3 (kernel rows 3 to 5, columns 3 to 5), channel 1, PE 7, lane 2, position (1, 0)
        index = ((0 * 3 + 1) * 4 + 3) * 3 + 1
        offset = (7 * words + index) * m.WORD_BYTES + 9 * 2 + 3
        self.assertEqual(image[offset], 0xFB)
        self.assertEqual(sum(1 for byte in image if byte), 1)

    def test_param_word(self):
        desc = m.LayerDesc(in_c=4, out_c=70)
        bias = np.arange(70) - 35
        mult = np.arange(70) + 1000
        shift = np.arange(70) % 64
        image, words = m.param_image(desc, bias, mult, shift)
        self.assertEqual(words, 2)
        word = int.from_bytes(image[(1 * words + 1) * 36:(1 * words + 2) * 36], "little")
        channel = 64 + 4 + 1
        self.assertEqual((word >> 72) & 0xFFFFFFFF, (int(bias[channel]) & 0xFFFFFFFF))
        self.assertEqual((word >> 104) & 0xFFFFFFFF, int(mult[channel]))
        self.assertEqual((word >> 136) & 0xFF, int(shift[channel]))

    def test_pw_weight_placement(self):
        desc = m.LayerDesc(mode=m.MODE_PW, ksize=1, pad=0, in_c=3, out_c=70, groups_e=2, groups_g=3, pe_filters=12)
        weights = np.zeros((70, 3, 1, 1), dtype=np.int64)
        # slice 1 starts at filter 36; image PE 2, multiplier 2, lane 1 holds filter 36 + 24 + 9
        weights[69, 2, 0, 0] = 7
        image, words = m.pw_weight_image(desc, weights)
        self.assertEqual(words, 2 * 3)
        self.assertEqual(image[(2 * words + 1 * 3 + 2) * m.WORD_BYTES + 9 * 1 + 2], 7)
        self.assertEqual(sum(1 for byte in image if byte), 1)

    def test_fc_entries_decode(self):
        rng = np.random.default_rng(8)
        weights = random_int8(rng, (200, 19), 0.3)
        desc = m.LayerDesc(mode=m.MODE_FC, ksize=1, pad=0, out_c=200, fc_inputs=19, fc_ptr_base=0, fc_entry_base=3)
        image, words = m.fc_weight_image(desc, weights)
        decoded = np.zeros_like(weights)
        for pe in range(m.NUM_PE):
            block = [int.from_bytes(image[(pe * words + k) * 36:(pe * words + k + 1) * 36], "little")
                     for k in range(words)]
            for i in range(19):
                pointer = (block[i // 8] >> (36 * (i % 8))) & (2**36 - 1)
                first, count = pointer & 0x1FF, (pointer >> 9) & 0x1FF
                for word in block[3 + first:3 + first + count]:
                    seen = set()
                    for slot in range(18):
                        entry = (word >> (16 * slot)) & 0xFFFF
                        if not entry >> 15:
                            continue
                        lane, address, bank = (entry >> 8) & 3, (entry >> 10) & 0x1F, slot % 9
                        self.assertNotIn((lane, bank), seen)
                        seen.add((lane, bank))
                        n = 576 * address + 64 * bank + 4 * pe + lane
                        value = entry & 0xFF
                        decoded[n, i] = value - 256 if value >= 128 else value
        np.testing.assert_array_equal(decoded, weights)

    def test_pooled_fire_order(self):
        desc = m.LayerDesc(in_w=10, in_h=10, in_c=4, out_c=8, out_w=10, out_h=10, tile_w=4, tile_h=4,
                           pool=m.POOL_2X2)
        layout = desc.output_layout()
        self.assertEqual((layout.rows, layout.cols, layout.strip_w, layout.strips), (5, 5, 2, 3))
        order = desc.fire_order()
        self.assertEqual(order[:5], [(0, 0, 0), (0, 0, 1), (0, 0, 2), (0, 0, 3), (0, 0, 4)])
        self.assertEqual(len(order), 15)
        three = m.LayerDesc(in_w=9, in_h=9, in_c=4, out_c=8, out_w=9, out_h=9, tile_w=4, tile_h=4,
                            pool=m.POOL_3X3)
        self.assertEqual([row for strip, _, row in three.fire_order() if strip == 0], [0, 1, 2, 3, 4])

    def test_descriptor_checks(self):
        base = dict(in_w=21, in_h=12, in_c=8, out_c=16, out_w=21, out_h=12, tile_w=21, tile_h=3, carry=1,
                    in_strip_w=21, in_band=1, weight_words=8, param_base=8, param_words=1)
        self.assertEqual(m.LayerDesc(**base).check(), m.ERR_NONE)
        self.assertEqual(m.LayerDesc(**{**base, "tile_h": 4}).check(), m.ERR_DESC_CARRY)
        self.assertEqual(m.LayerDesc(**{**base, "out_w": 20}).check(), m.ERR_DESC_SHAPE)
        self.assertEqual(m.LayerDesc(**{**base, "out_c": 128, "tile_w": 84, "in_w": 84, "out_w": 84,
                                        "in_strip_w": 84}).check(), m.ERR_DESC_ACC)
        self.assertEqual(m.LayerDesc(**{**base, "in_band": 0}).check(), m.ERR_NONE)
        strips = dict(base, tile_w=7, in_strip_w=7)
        self.assertEqual(m.LayerDesc(**{**strips, "in_band": 0}).check(), m.ERR_DESC_STRIP)
        right = {**base, "pad": 0, "in_w": 23, "in_h": 14}
        del right["in_band"]
        self.assertEqual(m.LayerDesc(**right, in_band=2).check(), m.ERR_NONE)
        self.assertEqual(m.LayerDesc(**right, in_band=1).check(), m.ERR_DESC_STRIP)
        wide_kernel = dict(base, ksize=5, pad=0, in_w=10, in_h=8, out_w=6, out_h=4, tile_w=10, tile_h=3, carry=0,
                           in_strip_w=10, in_band=3, weight_words=32, param_base=32)
        self.assertEqual(m.LayerDesc(**wide_kernel).check(), m.ERR_NONE)
        self.assertEqual(m.LayerDesc(**{**wide_kernel, "in_w": 11, "out_w": 7}).check(), m.ERR_DESC_STRIP)
        self.assertEqual(m.LayerDesc(**{**base, "param_base": 4}).check(), m.ERR_DESC_WEIGHTS)
        self.assertEqual(m.LayerDesc(**{**base, "ring_bank": 2}).check(), m.ERR_DESC_BUFFER)
        self.assertEqual(m.LayerDesc(**{**base, "reserved": {9: 1}}).check(), m.ERR_DESC_MODE)
        self.assertEqual(m.LayerDesc(**{**base, "act": m.ACT_RELU6}).check(), m.ERR_DESC_MODE)
        self.assertEqual(m.LayerDesc(**{**base, "in_slices": 0}).check(), m.ERR_DESC_GROUPS)
        wide = dict(base, in_w=128, out_w=64, out_h=6, stride2=1, tile_w=64, tile_h=1, carry=0, in_strip_w=128)
        self.assertEqual(m.LayerDesc(**wide).check(), m.ERR_DESC_TILE)

    def test_descriptor_packing(self):
        desc = m.LayerDesc(ksize=5, pad=2, carry=1, act=m.ACT_RELU6, relu6_code=48, in_w=300, in_h=7, in_c=9,
                           out_c=1000, tile_w=84, tile_h=6, in_strip_w=42, in_band=3, in_join=2, in_slices=3,
                           out_band=2, weight_addr=0xAB_1234_5670, out_region_bytes=0x12345)
        words = [int.from_bytes(desc.pack()[4 * i:4 * i + 4], "little") for i in range(32)]
        self.assertEqual(words[0], 1 << 2 | 0 | 5 << 2 | 2 << 6 | 1 << 8 | 2 << 10 | 48 << 24)
        self.assertEqual(words[2], 300 | 7 << 16)
        self.assertEqual(words[5], 84 | 6 << 8)
        self.assertEqual(words[6], 42 | 3 << 12 | 2 << 16 | 3 << 24)
        self.assertEqual(words[13:15], [0x12345670, 0xAB])
        self.assertEqual(words[23], 0x12345)


def onnx_matmul(vector, weights):
    import onnx
    import onnxruntime
    from onnx import TensorProto, helper

    a = np.asarray(vector, dtype=np.int8).reshape(1, -1)
    b = np.ascontiguousarray(weights.T.astype(np.int8))
    node = helper.make_node("MatMulInteger", ["a", "b", "a_zero", "b_zero"], ["y"])
    graph = helper.make_graph(
        [node], "fc",
        [helper.make_tensor_value_info("a", TensorProto.INT8, list(a.shape)),
         helper.make_tensor_value_info("b", TensorProto.INT8, list(b.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT32, [1, b.shape[1]])],
        initializer=[helper.make_tensor("a_zero", TensorProto.INT8, [], [0]),
                     helper.make_tensor("b_zero", TensorProto.INT8, [], [0])])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    onnx.checker.check_model(model)
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    return session.run(None, {"a": a, "b": b})[0][0].astype(np.int64)


def signed_byte(value):
    return value - 256 if value >= 128 else value


def signed_nibble(value):
    return value - 16 if value >= 8 else value


def decode_pw_weights(desc, image):
    """Weights [F, C, 1, 1] back from a PW image, read from the word table of the specification."""
    words = len(image) // (desc.groups_g * m.WORD_BYTES)
    weights = np.zeros((desc.out_c, desc.in_c, 1, 1), dtype=np.int64)
    per_slice = desc.groups_g * desc.pe_filters
    for pe in range(desc.groups_g):
        for index in range(words):
            word = image[(pe * words + index) * m.WORD_BYTES:(pe * words + index + 1) * m.WORD_BYTES]
            if desc.int4:
                row, pair = divmod(index, -(-desc.in_c // 2))
                channels = [(2 * pair + half, half) for half in (0, 1)]
            else:
                row, channel = divmod(index, desc.in_c)
                channels = [(channel, None)]
            for c, half in channels:
                for lane in range(m.LANES):
                    for mult in range(m.MULTS):
                        if half is None:
                            value = signed_byte(word[9 * lane + mult])
                        else:
                            nibble = 36 * half + 9 * lane + mult
                            value = signed_nibble(word[nibble // 2] >> (4 * (nibble % 2)) & 0xF)
                        f = row * per_slice + desc.pe_filters * pe + 4 * mult + lane
                        if c < desc.in_c and 4 * mult + lane < desc.pe_filters and f < desc.out_c:
                            weights[f, c, 0, 0] = value
                        elif value:
                            raise ValueError(f"nonzero weight in an unused slot of word {index}")
    return weights


def decode_fc_weights(desc, image, inputs):
    """Weights [N, I] back from an FC image through the pointer and entry words."""
    words = len(image) // (m.NUM_PE * m.WORD_BYTES)
    weights = np.zeros((desc.out_c, inputs), dtype=np.int64)
    for pe in range(m.NUM_PE):
        block = [int.from_bytes(image[(pe * words + k) * 36:(pe * words + k + 1) * 36], "little")
                 for k in range(words)]
        pointer_at = desc.fc_ptr_base - desc.weight_base
        entry_at = desc.fc_entry_base - desc.weight_base
        for i in range(inputs):
            pointer = (block[pointer_at + i // 8] >> (36 * (i % 8))) & (2**36 - 1)
            first, count = pointer & 0x1FF, (pointer >> 9) & 0x1FF
            for word in block[entry_at + first:entry_at + first + count]:
                seen = set()
                for slot in range(18):
                    entry = (word >> (16 * slot)) & 0xFFFF
                    if not entry >> 15:
                        continue
                    lane, address, bank = (entry >> 8) & 3, (entry >> 10) & 0x1F, slot % 9
                    if (lane, bank) in seen:
                        raise ValueError("two entries of one word name one lane and bank")
                    seen.add((lane, bank))
                    weights[fc_neuron(m.NUM_PE, pe, lane, bank, address), i] = signed_byte(entry & 0xFF)
    return weights


def brute_issues(layer, codes):
    """CNT_EVENTS and CNT_MACS by walking every loaded event of every work unit through its kernel positions."""
    d = layer.desc
    events = 0
    products = 0
    for strip in range(d.strips):
        first_col = strip * d.tile_w
        last_col = min(first_col + d.tile_w, d.out_w)
        if d.pool == m.POOL_3X3 and strip > 0:
            first_col -= 1
        left, right = d.input_cols(strip)
        for tile in range(d.tiles):
            first_row = tile * d.tile_h
            last_row = min(first_row + d.tile_h, d.out_h)
            if d.carry:
                last_row = min(first_row + 2 * d.tile_h, d.out_h)
            elif d.pool == m.POOL_3X3 and first_row > 0:
                first_row -= 1
            top, bottom = d.input_rows(tile)
            for y in range(max(top, 0), min(bottom, d.in_h - 1) + 1):
                for x in range(max(left, 0), min(right, d.in_w - 1) + 1):
                    for c in range(d.in_c):
                        if not codes[y, x, c]:
                            continue
                        for slice_index in range(d.slices):
                            if d.mode == m.MODE_CONV:
                                groups = range(d.groups_in_slice(slice_index))
                            else:
                                groups = [0]
                            for group in groups:
                                if d.mode == m.MODE_CONV:
                                    low = m.SLICE_CH * slice_index + m.GROUP_CH * group
                                    filters = min(m.GROUP_CH, d.out_c - low)
                                else:
                                    low = slice_index * d.slice_channels
                                    filters = min(d.slice_channels, d.out_c - low)
                                for pass_index in range(d.passes):
                                    reached = 0
                                    for ky in range(d.ksize):
                                        for kx in range(d.ksize):
                                            if d.mode == m.MODE_CONV and (ky // 3 * d.passes_x + kx // 3
                                                                          != pass_index):
                                                continue
                                            oy, ry = divmod(y + d.pad - ky, d.stride)
                                            ox, rx = divmod(x + d.pad - kx, d.stride)
                                            if (ry == 0 and rx == 0 and first_row <= oy < last_row
                                                    and first_col <= ox < last_col):
                                                reached += 1
                                    if reached:
                                        events += 1
                                        products += reached * filters
    return events, products


class LayerModesTest(unittest.TestCase):
    def pw_layer(self, rng, *, in_w, in_h, in_c, out_c, stride, e, g, f, int4=0, tile_w=4, tile_h=3, carry=0):
        desc = gen_cases.pw_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                                 groups_e=e, groups_g=g, pe_filters=f, stride=stride, int4=int4, carry=carry)
        low, high = (-8, 8) if int4 else (-128, 128)
        weights = rng.integers(low, high, size=(out_c, in_c, 1, 1))
        if int4:
            weights.reshape(-1)[::5] = -8
        zeros = np.zeros(out_c, dtype=np.int64)
        return m.Layer(desc, weights, zeros, zeros + 1, zeros)

    def test_pw_against_onnxruntime(self):
        rng = np.random.default_rng(11)
        for index, (stride, int4) in enumerate([(1, 0), (2, 0), (1, 1), (2, 1)] * 3):
            in_c = int(rng.integers(1, 40))
            out_c = int(rng.integers(1, 200))
            layer = self.pw_layer(rng, in_w=int(rng.integers(1, 20)), in_h=int(rng.integers(1, 12)), in_c=in_c,
                                  out_c=out_c, stride=stride, e=2, g=int(rng.integers(1, 9)),
                                  f=int(rng.integers(1, 37)), int4=int4)
            codes = random_int8(rng, (layer.desc.in_h, layer.desc.in_w, in_c), 0.5)
            codes.reshape(-1)[::9] = -128
            with self.subTest(index=index, stride=stride, int4=int4):
                image, words = layer.weight_image()
                self.assertEqual(len(image), layer.desc.groups_g * words * m.WORD_BYTES)
                decoded = decode_pw_weights(layer.desc, image)
                np.testing.assert_array_equal(decoded, layer.weights)
                expected = onnx_conv(codes, decoded, stride, 0)
                np.testing.assert_array_equal(layer.sums(codes), expected)
                self.assertEqual(layer.sums(codes).shape[:2], (layer.desc.out_h, layer.desc.out_w))

    def test_int4_nibbles(self):
        desc = gen_cases.pw_desc(in_w=4, in_h=4, in_c=3, out_c=8, tile_w=4, tile_h=4, groups_e=1, groups_g=1,
                                 pe_filters=8, int4=1)
        weights = np.zeros((8, 3, 1, 1), dtype=np.int64)
        weights[5, 1, 0, 0] = -8
        weights[2, 2, 0, 0] = 7
        image, words = m.pw_weight_image(desc, weights)
        self.assertEqual(words, 2)
        # filter 5 is multiplier 1, lane 1: nibble 36 + 10 of word 0
        self.assertEqual(image[(36 + 10) // 2], 0x08)
        # filter 2 is multiplier 0, lane 2: nibble 18 of word 1
        self.assertEqual(image[36 + 9], 0x07)
        self.assertEqual(sum(1 for byte in image if byte), 2)

    def test_fc_against_onnxruntime(self):
        rng = np.random.default_rng(12)
        for index in range(8):
            in_h, in_w, in_c = int(rng.integers(1, 5)), int(rng.integers(1, 12)), int(rng.integers(1, 9))
            size = in_h * in_w * in_c
            fc_inputs = [size, max(1, size - 5), size + 9][index % 3]
            out_c = int(rng.integers(1, 700))
            weights = gen_cases.sparse_weights(rng, (out_c, fc_inputs), 0.2)
            desc = gen_cases.fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, fc_inputs=fc_inputs)
            if index % 2:
                desc.weight_base = desc.fc_ptr_base = 9
                desc.fc_entry_base = 9 + -(-fc_inputs // 8)
            zeros = np.zeros(out_c, dtype=np.int64)
            layer = m.Layer(desc, weights, zeros, zeros + 1, zeros)
            codes = random_int8(rng, (in_h, in_w, in_c), 0.5)
            with self.subTest(index=index, fc_inputs=fc_inputs, size=size):
                image, _ = layer.weight_image()
                decoded = decode_fc_weights(desc, image, fc_inputs)
                np.testing.assert_array_equal(decoded, weights)
                vector = np.zeros(fc_inputs, dtype=np.int64)
                vector[:min(size, fc_inputs)] = codes.reshape(-1)[:fc_inputs]
                np.testing.assert_array_equal(layer.sums(codes).reshape(-1), onnx_matmul(vector, decoded))
                events, macs = layer.issue_counts(codes)
                self.assertEqual(events, int(np.count_nonzero(vector)))
                self.assertEqual(macs, sum(int(np.count_nonzero(decoded[:, i])) for i in np.nonzero(vector)[0]))

    def test_fc_parameter_slots(self):
        desc = gen_cases.fc_desc(in_w=1, in_h=1, in_c=4, out_c=700)
        bias = np.arange(700) * 3 - 1000
        mult = np.arange(700) + 1
        shift = np.arange(700) % 60
        image, words = m.param_image(desc, bias, mult, shift)
        self.assertEqual(words, 18)
        for n in (0, 5, 63, 64, 575, 576, 699):
            pe, lane, bank, address = m.fc_neuron_place(n)
            offset = (pe * words + 9 * address + bank) * m.WORD_BYTES
            word = int.from_bytes(image[offset:offset + m.WORD_BYTES], "little")
            self.assertEqual((word >> (72 * lane)) & 0xFFFFFFFF, int(bias[n]) & 0xFFFFFFFF)
            self.assertEqual((word >> (72 * lane + 32)) & 0xFFFFFFFF, int(mult[n]))
            self.assertEqual((word >> (72 * lane + 64)) & 0x3F, int(shift[n]))

    def test_fc_reduced_array(self):
        rng = np.random.default_rng(31)
        with reduced_array():
            for out_c, density in ((8, 0.5), (20, 0.5), (72, 0.3), (73, 0.3), (150, 0.3), (700, 0.1), (2016, 0.02)):
                in_h, in_w, in_c = 2, int(rng.integers(1, 6)), int(rng.integers(1, 5))
                fc_inputs = in_h * in_w * in_c
                weights = gen_cases.sparse_weights(rng, (out_c, fc_inputs), density)
                desc = gen_cases.fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c)
                zeros = np.zeros(out_c, dtype=np.int64)
                layer = m.Layer(desc, weights, zeros, zeros + 1, zeros)
                codes = random_int8(rng, (in_h, in_w, in_c), 0.6)
                with self.subTest(out_c=out_c):
                    self.assertEqual(desc.check(), m.ERR_NONE)
                    image, words = layer.weight_image()
                    self.assertEqual(len(image), 2 * words * m.WORD_BYTES)
                    decoded = decode_fc_weights(desc, image, fc_inputs)
                    np.testing.assert_array_equal(decoded, weights)
                    np.testing.assert_array_equal(layer.sums(codes).reshape(-1),
                                                  onnx_matmul(codes.reshape(-1), decoded))

    def test_fc_reduced_array_places(self):
        with reduced_array():
            # n = 72 w + 8 b + 4 p + l
            for n, place in ((0, (0, 0, 0, 0)), (7, (1, 3, 0, 0)), (8, (0, 0, 1, 0)), (19, (0, 3, 2, 0)),
                             (71, (1, 3, 8, 0)), (72, (0, 0, 0, 1)), (150, (1, 2, 0, 2)), (2015, (1, 3, 8, 27))):
                self.assertEqual(m.fc_neuron_place(n), place)
                self.assertEqual(fc_neuron(2, *place), n)
            desc = gen_cases.fc_desc(in_w=1, in_h=1, in_c=4, out_c=150)
            bias = np.arange(150) * 7 - 500
            mult = np.arange(150) + 3
            shift = np.arange(150) % 50
            image, words = m.param_image(desc, bias, mult, shift)
            self.assertEqual(words, 27)
            for pe in range(2):
                for word in range(words):
                    a, b = divmod(word, 9)
                    value = int.from_bytes(image[(pe * words + word) * m.WORD_BYTES:
                                                 (pe * words + word + 1) * m.WORD_BYTES], "little")
                    for lane in range(4):
                        n = fc_neuron(2, pe, lane, b, a)
                        expected = (int(bias[n]), int(mult[n]), int(shift[n])) if n < 150 else (0, 1, 0)
                        self.assertEqual(((value >> (72 * lane)) & 0xFFFFFFFF, (value >> (72 * lane + 32)) & 0xFFFFFFFF,
                                          (value >> (72 * lane + 64)) & 0xFF),
                                         (expected[0] & 0xFFFFFFFF, expected[1], expected[2]))

    def test_fc_neuron_limits(self):
        def refusal(out_c, int4):
            desc = gen_cases.fc_desc(in_w=4, in_h=1, in_c=2, out_c=out_c)
            desc.int4 = int4
            desc.weight_words, desc.param_base, desc.param_words = 2, 2, 9 * -(-out_c // (36 * m.NUM_PE))
            return desc.check()

        with reduced_array():
            self.assertEqual(refusal(2016, 0), m.ERR_NONE)
            self.assertEqual(refusal(2017, 0), m.ERR_DESC_SHAPE)
            self.assertEqual(refusal(1152, 1), m.ERR_NONE)
            self.assertEqual(refusal(1153, 1), m.ERR_DESC_SHAPE)
            weights = np.zeros((2017, 1), dtype=np.int64)
            weights[2016, 0] = 1
            with self.assertRaises(ValueError):
                m.fc_weight_image(gen_cases.fc_desc(in_w=1, in_h=1, in_c=1, out_c=2017), weights)
        # With 16 PEs both limits lie above the 4,096 that every mode allows.
        self.assertEqual(refusal(4096, 0), m.ERR_NONE)
        self.assertEqual(refusal(4096, 1), m.ERR_NONE)
        self.assertEqual(refusal(4097, 0), m.ERR_DESC_SHAPE)

    def test_issue_counts(self):
        rng = np.random.default_rng(13)
        descs = [
            gen_cases.conv_desc(in_w=11, in_h=10, in_c=3, out_c=70, tile_w=5, tile_h=3, carry=True),
            gen_cases.conv_desc(in_w=12, in_h=9, in_c=2, out_c=20, tile_w=4, tile_h=2, ksize=5, pad=2),
            gen_cases.conv_desc(in_w=13, in_h=11, in_c=2, out_c=8, tile_w=3, tile_h=4, ksize=7, pad=1, stride=2),
            gen_cases.conv_desc(in_w=14, in_h=10, in_c=2, out_c=640, tile_w=4, tile_h=2, stride=2, pad=0),
            gen_cases.conv_desc(in_w=12, in_h=12, in_c=2, out_c=8, tile_w=4, tile_h=4, pool=m.POOL_3X3),
            gen_cases.pw_desc(in_w=9, in_h=7, in_c=3, out_c=50, tile_w=2, tile_h=3, groups_e=2, groups_g=3,
                              pe_filters=7, stride=2),
            gen_cases.pw_desc(in_w=8, in_h=9, in_c=4, out_c=30, tile_w=3, tile_h=3, groups_e=1, groups_g=16,
                              pe_filters=2, carry=True),
        ]
        for index, desc in enumerate(descs):
            layer = m.Layer(desc, None, None, None, None)
            codes = random_int8(rng, (desc.in_h, desc.in_w, desc.in_c), 0.4)
            with self.subTest(index=index):
                self.assertEqual(layer.issue_counts(codes), brute_issues(layer, codes))

    def test_pw_and_fc_checks(self):
        pw = dict(in_w=12, in_h=8, in_c=16, out_c=40, tile_w=6, tile_h=8, groups_e=2, groups_g=5, pe_filters=8)

        def check(**changes):
            desc = gen_cases.pw_desc(**{**pw, **{k: v for k, v in changes.items() if k in pw}})
            desc.weight_words, desc.param_base, desc.param_words = 16, 16, 9
            for name, value in changes.items():
                setattr(desc, name, value)
            return desc.check()

        self.assertEqual(check(), m.ERR_NONE)
        self.assertEqual(check(stride2=1), m.ERR_DESC_SHAPE)
        self.assertEqual(check(pad=1), m.ERR_DESC_MODE)
        self.assertEqual(check(ksize=3), m.ERR_DESC_MODE)
        self.assertEqual(check(tile_h=8, tile_w=8, in_w=16, in_strip_w=8), m.ERR_DESC_ACC)
        self.assertEqual(check(groups_e=1), m.ERR_DESC_ACC)
        self.assertEqual(check(in_strip_w=5), m.ERR_DESC_STRIP)
        self.assertEqual(check(chan_major=1), m.ERR_DESC_ORDER)
        self.assertEqual(check(pool=m.POOL_3X3, tile_h=4, tile_w=6, in_band=1), m.ERR_DESC_ORDER)
        self.assertEqual(check(pool=m.POOL_3X3, tile_h=4, tile_w=6), m.ERR_DESC_STRIP)
        self.assertEqual(check(groups_g=9), m.ERR_DESC_GROUPS)
        self.assertEqual(check(pe_filters=37), m.ERR_DESC_GROUPS)
        self.assertEqual(check(groups_g=1, pe_filters=1, out_c=256), m.ERR_DESC_GROUPS)
        self.assertEqual(check(groups_g=1, pe_filters=1, out_c=255), m.ERR_NONE)
        self.assertEqual(check(int4=1), m.ERR_NONE)
        # 2x2 windows are dealt whole: 12 windows of 4 words over 2 groups.
        self.assertEqual(check(pool=m.POOL_2X2, tile_w=6, tile_h=8), m.ERR_NONE)
        self.assertEqual(check(pool=m.POOL_2X2, tile_w=8, tile_h=8, in_w=16, in_strip_w=8), m.ERR_DESC_ACC)

        def fc(**changes):
            desc = gen_cases.fc_desc(in_w=20, in_h=3, in_c=4, out_c=100, in_strip_w=10, in_join=2, in_band=1)
            desc.weight_words, desc.param_base, desc.param_words = 60, 60, 9
            for name, value in changes.items():
                setattr(desc, name, value)
            return desc.check()

        self.assertEqual(fc(), m.ERR_NONE)
        self.assertEqual(fc(tile_w=0, tile_h=0, groups_e=7, out_band=3), m.ERR_NONE)
        self.assertEqual(fc(int4=1), m.ERR_NONE)
        self.assertEqual(fc(int4=1, in_dense=1), m.ERR_DESC_MODE)
        self.assertEqual(fc(stride2=1), m.ERR_DESC_MODE)
        self.assertEqual(fc(pool=m.POOL_2X2), m.ERR_DESC_MODE)
        self.assertEqual(fc(out_w=2), m.ERR_DESC_SHAPE)
        self.assertEqual(fc(fc_inputs=0), m.ERR_DESC_SHAPE)
        self.assertEqual(fc(out_c=4097), m.ERR_DESC_SHAPE)
        self.assertEqual(fc(in_h=33), m.ERR_DESC_TILE)
        self.assertEqual(fc(in_w=129, in_strip_w=65), m.ERR_DESC_TILE)
        self.assertEqual(fc(in_join=3), m.ERR_DESC_STRIP)
        self.assertEqual(fc(in_w=10, in_strip_w=5, in_band=3), m.ERR_DESC_STRIP)
        self.assertEqual(fc(fc_ptr_base=227), m.ERR_DESC_WEIGHTS)
        self.assertEqual(fc(fc_ptr_base=226), m.ERR_NONE)
        # The ring must hold ceil(out_c / 8) + 3 words.
        self.assertEqual(fc(out_c=4072, ring_banks_log2=1), m.ERR_NONE)
        self.assertEqual(fc(out_c=4080, ring_banks_log2=1), m.ERR_DESC_BUFFER)


class CaseTest(unittest.TestCase):
    def test_regeneration_is_identical(self):
        first = gen_cases.build("conv3x3_s1_p1_relu")
        second = gen_cases.build("conv3x3_s1_p1_relu")
        self.assertEqual(first.initial.hex_text(), second.initial.hex_text())
        self.assertEqual(first.script, second.script)
        self.assertEqual(first.files, second.files)

    def test_committed_case_matches(self):
        directory = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                                 "conv3x3_s1_p1_relu")
        case = gen_cases.build("conv3x3_s1_p1_relu")
        names = sorted(os.listdir(directory))
        self.assertIn("case.txt", names)
        import tempfile
        with tempfile.TemporaryDirectory() as scratch:
            case.write_files(scratch)
            self.assertEqual(sorted(os.listdir(scratch)), names)
            for name in names:
                with open(os.path.join(directory, name)) as committed, open(os.path.join(scratch, name)) as fresh:
                    self.assertEqual(committed.read(), fresh.read(), name)

    def test_every_case_builds(self):
        for name in gen_cases.CASES:
            with self.subTest(case=name):
                case = gen_cases.build(name)
                self.assertTrue(any(line.startswith(("compare", "no_data_traffic", "expect 02c"))
                                    for line in case.script))

    def test_chained_list_reads_back(self):
        case = gen_cases.build("zero_chain")
        second = [layer for layer, label in case.compared if label == "second"][0]
        codes = m.read_list(case.memory, second.layout, second.desc.out_ptab)
        np.testing.assert_array_equal(codes, second.codes)
        self.assertGreater(np.count_nonzero(codes), 0)


if __name__ == "__main__":
    unittest.main()
