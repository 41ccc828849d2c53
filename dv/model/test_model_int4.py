#!/usr/bin/env python3
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402
from test_model import fc_neuron, onnx_matmul, random_int8, reduced_array  # noqa: E402


def signed_nibble(value):
    return value - 16 if value >= 8 else value


def image_words(image, pes, words):
    return [[int.from_bytes(image[(pe * words + k) * m.WORD_BYTES:(pe * words + k + 1) * m.WORD_BYTES], "little")
             for k in range(words)] for pe in range(pes)]


def nibble(word, n):
    return signed_nibble((word >> (4 * n)) & 0xF)


# DECODERS
def decode_dw_int4(desc, image):
    """Kernels [C, 3, 3] back from an INT4 DW image. Word s * ceil(G9 / 2) + g div 2 holds group g in nibbles
    36 (g mod 2) + 9 l + m."""
    g9 = min(9, -(-desc.out_c // 64))
    pairs = -(-g9 // 2)
    words = len(image) // (m.NUM_PE * m.WORD_BYTES)
    if words != desc.slices * pairs:
        raise ValueError(f"{words} words per PE against {desc.slices * pairs}")
    kernels = np.zeros((desc.out_c, 3, 3), dtype=np.int64)
    for pe, block in enumerate(image_words(image, m.NUM_PE, words)):
        for index, word in enumerate(block):
            s, pair = divmod(index, pairs)
            for half in range(2):
                g = 2 * pair + half
                for lane in range(m.LANES):
                    for position in range(m.MULTS):
                        value = nibble(word, 36 * half + 9 * lane + position)
                        channel = 576 * s + 64 * g + 16 * lane + pe
                        if g < 9 and channel < desc.out_c:
                            kernels[channel, position // 3, position % 3] = value
                        elif value:
                            raise ValueError(f"nonzero nibble of PE {pe} word {index} names no channel")
    return kernels


def decode_fc_int4(desc, image, inputs):
    """Weights [N, I] back from an INT4 FC image: 27 entries of 10 bits, weight 3:0, lane 5:4, word 9:6."""
    words = len(image) // (m.NUM_PE * m.WORD_BYTES)
    weights = np.zeros((desc.out_c, inputs), dtype=np.int64)
    pointer_at = desc.fc_ptr_base - desc.weight_base
    entry_at = desc.fc_entry_base - desc.weight_base
    for pe, block in enumerate(image_words(image, m.NUM_PE, words)):
        for i in range(inputs):
            pointer = (block[pointer_at + i // 8] >> (36 * (i % 8))) & (2**36 - 1)
            first, count = pointer & 0x1FF, (pointer >> 9) & 0x1FF
            for word in block[entry_at + first:entry_at + first + count]:
                if word >> 270:
                    raise ValueError("bits 287 to 270 of an INT4 entry word are set")
                seen = set()
                for slot in range(27):
                    entry = (word >> (10 * slot)) & 0x3FF
                    value = signed_nibble(entry & 0xF)
                    if value == 0:
                        if entry:
                            raise ValueError("an empty INT4 entry with lane or word bits set")
                        continue
                    lane, address, bank = (entry >> 4) & 3, entry >> 6, slot % 9
                    if (lane, bank) in seen:
                        raise ValueError("two entries of one word name one lane and bank")
                    seen.add((lane, bank))
                    neuron = fc_neuron(m.NUM_PE, pe, lane, bank, address)
                    if weights[neuron, i]:
                        raise ValueError(f"neuron {neuron} has two entries for input {i}")
                    weights[neuron, i] = value
    return weights


def int4_kernels(rng, shape, density=1.0):
    values = rng.integers(-8, 8, size=shape)
    values.reshape(-1)[::5] = -8
    values.reshape(-1)[2::7] = 7
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def depthwise(channels, int4=1):
    desc = m.LayerDesc(mode=m.MODE_DW, ksize=3, pad=1, int4=int4, in_w=6, in_h=5, in_c=channels, out_c=channels,
                       out_w=6, out_h=5, tile_w=6, tile_h=3, in_strip_w=6, in_band=1, ring_bank=16)
    return desc


class DepthwiseInt4Test(unittest.TestCase):
    def test_round_trip(self):
        rng = np.random.default_rng(41)
        for channels in (1, 16, 64, 65, 130, 200, 576, 577, 700, 960, 1216):
            desc = depthwise(channels)
            kernels = int4_kernels(rng, (channels, 3, 3))
            with self.subTest(channels=channels):
                image, words = m.dw_weight_image(desc, kernels)
                self.assertEqual(words, desc.slices * -(-desc.full_groups // 2))
                self.assertEqual(len(image), m.NUM_PE * words * m.WORD_BYTES)
                np.testing.assert_array_equal(decode_dw_int4(desc, image), kernels)
                self.assertTrue((kernels == -8).any() and (kernels == 7).any())

    def test_placement_by_hand(self):
        # 200 channels: G9 = 4, two words a slice. Channel 64 * 3 + 16 * 2 + 5 = 229 is past out_c, so channel
        # 64 * 2 + 16 * 3 + 5 = 181 is taken instead: group 2, lane 3, PE 5, word 1, nibble 27 + m.
        desc = depthwise(200)
        kernels = np.zeros((200, 3, 3), dtype=np.int64)
        kernels[181, 2, 1] = -8
        kernels[181, 0, 0] = 7
        # group 1, lane 0, PE 0: word 0, nibble 36 + m
        kernels[64, 1, 1] = -1
        image, words = m.dw_weight_image(desc, kernels)
        self.assertEqual(words, 2)
        word = image_words(image, m.NUM_PE, words)
        self.assertEqual(nibble(word[5][1], 27 + 7), -8)
        self.assertEqual(nibble(word[5][1], 27 + 0), 7)
        self.assertEqual(nibble(word[0][0], 36 + 4), -1)
        self.assertEqual(sum(bin(w).count("1") for block in word for w in block), 1 + 3 + 4)

    def test_odd_groups_leave_high_nibbles_zero(self):
        rng = np.random.default_rng(42)
        for channels in (64, 192, 320, 960):
            desc = depthwise(channels)
            image, words = m.dw_weight_image(desc, int4_kernels(rng, (channels, 3, 3)))
            pairs = words // desc.slices
            with self.subTest(channels=channels):
                self.assertEqual(desc.full_groups % 2, 1)
                for block in image_words(image, m.NUM_PE, words):
                    for s in range(desc.slices):
                        self.assertEqual(block[s * pairs + pairs - 1] >> 144, 0)

    def test_sums_against_numpy(self):
        rng = np.random.default_rng(43)
        for channels, stride in ((48, 1), (130, 2), (576, 1)):
            desc = depthwise(channels)
            kernels = int4_kernels(rng, (channels, 3, 3))
            codes = random_int8(rng, (7, 9, channels), 0.5)
            codes.reshape(-1)[::13] = -128
            decoded = decode_dw_int4(desc, m.dw_weight_image(desc, kernels)[0])
            padded = np.pad(codes, ((1, 1), (1, 1), (0, 0)))
            out_h, out_w = (7 - 1) // stride + 1, (9 - 1) // stride + 1
            expected = np.zeros((out_h, out_w, channels), dtype=np.int64)
            for y in range(out_h):
                for x in range(out_w):
                    window = padded[y * stride:y * stride + 3, x * stride:x * stride + 3, :]
                    expected[y, x] = np.einsum("ijc,cij->c", window, decoded)
            with self.subTest(channels=channels, stride=stride):
                np.testing.assert_array_equal(m.depthwise_sums(codes, kernels, stride, 1), expected)

    def test_checks(self):
        def check(**changes):
            desc = depthwise(32)
            desc.weight_words, desc.param_base, desc.param_words = 1, 1, 1
            for name, value in changes.items():
                setattr(desc, name, value)
            return desc.check()

        self.assertEqual(check(), m.ERR_NONE)
        self.assertEqual(check(int4=0), m.ERR_NONE)
        self.assertEqual(check(in_dense=1, dense_row_stride=256, dense_pixel_bytes=32), m.ERR_DESC_MODE)
        self.assertEqual(check(blocks=2, block_channels=16), m.ERR_DESC_MODE)


def fc_layer_desc(out_c, fc_inputs, int4=1):
    desc = gen_cases.fc_desc(in_w=fc_inputs, in_h=1, in_c=1, out_c=out_c, fc_inputs=fc_inputs)
    desc.int4 = int4
    return desc


class FullyConnectedInt4Test(unittest.TestCase):
    def test_round_trip(self):
        rng = np.random.default_rng(44)
        for index, (out_c, inputs, density) in enumerate([(1, 3, 1.0), (64, 20, 0.5), (577, 9, 0.3),
                                                           (700, 33, 0.2), (4096, 5, 0.05), (576, 4, 1.0)]):
            desc = fc_layer_desc(out_c, inputs)
            if index % 2:
                desc.weight_base = desc.fc_ptr_base = 9
                desc.fc_entry_base = 9 + -(-inputs // 8)
            weights = int4_kernels(rng, (out_c, inputs), density)
            with self.subTest(out_c=out_c, inputs=inputs):
                image, words = m.fc_weight_image(desc, weights)
                self.assertEqual(len(image), m.NUM_PE * words * m.WORD_BYTES)
                np.testing.assert_array_equal(decode_fc_int4(desc, image, inputs), weights)

    def test_round_trip_reduced_array(self):
        rng = np.random.default_rng(46)
        with reduced_array():
            for out_c, inputs, density in ((20, 6, 0.5), (100, 12, 0.3), (577, 7, 0.2), (1152, 4, 0.1)):
                desc = fc_layer_desc(out_c, inputs)
                weights = int4_kernels(rng, (out_c, inputs), density)
                with self.subTest(out_c=out_c):
                    self.assertEqual(desc.check(), m.ERR_NONE)
                    image, words = m.fc_weight_image(desc, weights)
                    self.assertEqual(len(image), 2 * words * m.WORD_BYTES)
                    np.testing.assert_array_equal(decode_fc_int4(desc, image, inputs), weights)
            weights = np.zeros((1153, 1), dtype=np.int64)
            weights[1152, 0] = 1
            with self.assertRaises(ValueError):
                m.fc_weight_image(fc_layer_desc(1153, 1), weights)

    def test_fewer_bytes_than_int8(self):
        rng = np.random.default_rng(45)
        # Eight neurons a PE and bank: four INT8 entry words an input, three INT4 ones.
        weights = int4_kernels(rng, (1152, 40), 1.0)
        weights[weights == 0] = 3
        int8_words = m.fc_weight_image(fc_layer_desc(1152, 40, 0), weights)[1]
        int4_words = m.fc_weight_image(fc_layer_desc(1152, 40, 1), weights)[1]
        self.assertEqual((int8_words, int4_words), (5 + 4 * 40, 5 + 3 * 40))

    def test_entry_by_hand(self):
        # Neuron 4 * 3 + 2 + 64 * 5 + 576 * 6 is PE 3, lane 2, bank 5, word 6.
        desc = fc_layer_desc(4096, 2)
        weights = np.zeros((4096, 2), dtype=np.int64)
        neuron = 576 * 6 + 64 * 5 + 4 * 3 + 2
        weights[neuron, 1] = -8
        image, words = m.fc_weight_image(desc, weights)
        block = image_words(image, m.NUM_PE, words)[3]
        pointer = block[0] >> 36 & (2**36 - 1)
        first, count = pointer & 0x1FF, pointer >> 9 & 0x1FF
        self.assertEqual(count, 1)
        entry = block[desc.fc_entry_base + first] >> 50 & 0x3FF
        self.assertEqual(entry, 0x8 | 2 << 4 | 6 << 6)

    def test_three_rows_of_one_bank(self):
        # Four neurons of one PE and bank (lanes 0 to 3) take three rows of one word and row 0 of a second.
        desc = fc_layer_desc(4, 1)
        weights = np.array([[7], [-8], [1], [-1]], dtype=np.int64)
        image, words = m.fc_weight_image(desc, weights)
        block = image_words(image, m.NUM_PE, words)[0]
        self.assertEqual(words, 3)
        entries = [[block[1] >> (10 * (9 * row)) & 0x3FF for row in range(3)], [block[2] & 0x3FF]]
        self.assertEqual(sorted(e >> 4 & 3 for e in entries[0]), [0, 1, 2])
        self.assertEqual(entries[1][0] >> 4 & 3, 3)
        self.assertEqual(block[2] >> 10, 0)

    def test_sums_against_onnxruntime(self):
        rng = np.random.default_rng(46)
        for index in range(6):
            in_h, in_w, in_c = int(rng.integers(1, 5)), int(rng.integers(1, 12)), int(rng.integers(1, 9))
            size = in_h * in_w * in_c
            fc_inputs = [size, max(1, size - 5), size + 9][index % 3]
            out_c = int(rng.integers(1, 1300))
            weights = int4_kernels(rng, (out_c, fc_inputs), 0.2)
            desc = gen_cases.fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, fc_inputs=fc_inputs)
            desc.int4 = 1
            zeros = np.zeros(out_c, dtype=np.int64)
            layer = m.Layer(desc, weights, zeros, zeros + 1, zeros)
            codes = random_int8(rng, (in_h, in_w, in_c), 0.5)
            codes.reshape(-1)[::7] = -128
            with self.subTest(index=index):
                decoded = decode_fc_int4(desc, layer.weight_image()[0], fc_inputs)
                np.testing.assert_array_equal(decoded, weights)
                vector = np.zeros(fc_inputs, dtype=np.int64)
                vector[:min(size, fc_inputs)] = codes.reshape(-1)[:fc_inputs]
                np.testing.assert_array_equal(layer.sums(codes).reshape(-1), onnx_matmul(vector, decoded))
                events, macs = layer.issue_counts(codes)
                self.assertEqual(events, int(np.count_nonzero(vector)))
                self.assertEqual(macs, sum(int(np.count_nonzero(decoded[:, i])) for i in np.nonzero(vector)[0]))

    def test_checks(self):
        def fc(**changes):
            desc = gen_cases.fc_desc(in_w=20, in_h=3, in_c=4, out_c=100, in_strip_w=10, in_join=2, in_band=1)
            desc.int4 = 1
            desc.weight_words, desc.param_base, desc.param_words = 60, 60, 9
            for name, value in changes.items():
                setattr(desc, name, value)
            return desc.check()

        self.assertEqual(fc(), m.ERR_NONE)
        self.assertEqual(fc(out_c=4096), m.ERR_NONE)
        # Every mode refuses out_c above 4,096, so that check fails before the INT4 limit of 9,216.
        self.assertEqual(fc(out_c=4097), m.ERR_DESC_SHAPE)
        self.assertEqual(fc(out_c=9217), m.ERR_DESC_SHAPE)
        self.assertEqual(fc(in_dense=1), m.ERR_DESC_MODE)
        self.assertEqual(fc(blocks=2, block_channels=40), m.ERR_DESC_MODE)
        self.assertEqual(fc(stride2=1), m.ERR_DESC_MODE)

    def test_word_field_limit(self):
        desc = fc_layer_desc(9217, 1)
        weights = np.zeros((9217, 1), dtype=np.int64)
        weights[9216, 0] = 1
        with self.assertRaises(ValueError):
            m.fc_weight_image(desc, weights)
        weights[9216, 0] = 0
        weights[9215, 0] = 1
        self.assertEqual(decode_fc_int4(desc, m.fc_weight_image(desc, weights)[0], 1)[9215, 0], 1)


if __name__ == "__main__":
    unittest.main()
