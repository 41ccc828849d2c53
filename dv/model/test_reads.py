#!/usr/bin/env python3
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
from cmb_reads import read_bound  # noqa: E402

TABLE = 0x4000


def table_memory(strips, slices, rows, lengths):
    """A pointer table whose entry (strip, slice, row) holds lengths(strip, slice, row) as left, body, right."""
    memory = m.Memory()
    for strip in range(strips):
        for slice_index in range(slices):
            for row in range(rows):
                left, body, right = lengths(strip, slice_index, row)
                entry = (0x10000).to_bytes(8, "little") + left.to_bytes(2, "little") + body.to_bytes(4, "little")
                entry += right.to_bytes(2, "little")
                memory.write(TABLE + 16 * (1 + (strip * slices + slice_index) * rows + row), entry)
    return memory


def conv(**fields):
    desc = m.LayerDesc(mode=m.MODE_CONV, ksize=3, in_c=8, out_c=8, in_ptab=TABLE, in_slices=1, in_join=1)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


class ReadBoundTest(unittest.TestCase):
    def test_halo_rows_and_bands(self):
        # Two strips of 4 columns, bands of 1, pad 1, halo tiles of 2 output rows.
        # Tile 0 loads input rows 0 to 2 and tile 1 rows 1 to 3.
        # Strip 0 takes its own tiles (13 + r words) and the left band of strip 1 (3 words):
        #   tile 0: 13 + 14 + 15 + 3 * 3 = 51, tile 1: 14 + 15 + 16 + 9 = 54.
        # Strip 1 takes the right band of strip 0 (2 words) and its own tiles (27 + r words):
        #   tile 0: 3 * 2 + 27 + 28 + 29 = 90, tile 1: 6 + 28 + 29 + 30 = 93.
        # 288 words, 1,152 bytes, from 24 entries.
        desc = conv(pad=1, in_w=8, in_h=4, out_w=8, out_h=4, tile_w=4, tile_h=2, in_strip_w=4, in_band=1)
        memory = table_memory(2, 1, 4, lambda strip, _, row: (1, 10 + row, 2) if strip == 0 else (3, 20 + row, 4))
        bound = read_bound(desc, memory)
        self.assertEqual(bound.segment_bytes, 1152)
        self.assertEqual(bound.entries, 24)

    def test_carry_join_slices(self):
        # Carry tiles of 3 rows: rows 0 to 3 go to tile 0 and rows 4 and 5 to tile 1, each loaded once.
        # One consumer strip joins both storage strips, so no band is loaded.
        # Entry words are r + 3 + 10 k + 20 s: 33 per slice and strip for k = s = 0, plus 6 (10 k + 20 s),
        # so 4 * 33 + 6 * (0 + 10 + 20 + 30) = 492 words, 1,968 bytes, from 24 entries.
        desc = conv(pad=1, carry=1, in_w=8, in_h=6, out_w=8, out_h=6, tile_w=8, tile_h=3, in_strip_w=4, in_join=2,
                    in_band=1, in_slices=2, in_c=16)
        memory = table_memory(2, 2, 6, lambda strip, slice_index, row: (1, row + 1 + 10 * slice_index + 20 * strip, 1))
        bound = read_bound(desc, memory)
        self.assertEqual(bound.segment_bytes, 1968)
        self.assertEqual(bound.entries, 24)

    def test_pool3x3_loads_left_band_without_pad(self):
        # Pad 0 under 3x3 pooling: the left halo is 1 and the right halo 2.
        # Tile 0 loads rows 0 to 3, tile 1 starts one row higher and loads rows 1 to 5, 9 rows per strip.
        # Strip 0: 9 * (10 + 4) = 126 words. Strip 1: 9 * (3 + 11) = 126 words. 1,008 bytes from 36 entries.
        desc = conv(pad=0, pool=m.POOL_3X3, in_w=8, in_h=6, out_w=6, out_h=4, tile_w=4, tile_h=2, in_strip_w=4,
                    in_band=1)
        memory = table_memory(2, 1, 6, lambda strip, _, row: (2, 5, 3) if strip == 0 else (4, 6, 1))
        bound = read_bound(desc, memory)
        self.assertEqual(bound.segment_bytes, 1008)
        self.assertEqual(bound.entries, 36)

    def test_carry_row_past_last_output(self):
        # Stride 2 without padding on 8 rows gives 3 outputs. Row 7 reaches none and is not loaded.
        # Rows 0 to 6 of strip 0 with r + 1 words and the one-word left band of strip 1, which holds input
        # column 6: 28 + 7 = 35 words, 140 bytes, from 14 entries.
        desc = conv(pad=0, stride2=1, carry=1, in_w=8, in_h=8, out_w=3, out_h=3, tile_w=3, tile_h=3, in_strip_w=6,
                    in_band=1)
        memory = table_memory(2, 1, 8, lambda strip, _, row: (0, row + 1, 0) if strip == 0 else (1, 100, 0))
        bound = read_bound(desc, memory)
        self.assertEqual(bound.segment_bytes, 140)
        self.assertEqual(bound.entries, 14)

    def test_fully_connected_reads_every_strip_once(self):
        # Both strips of all 3 rows, bands included, and no halo: 3 * (6 + 9) = 45 words.
        desc = m.LayerDesc(mode=m.MODE_FC, ksize=1, pad=0, in_w=8, in_h=3, in_c=4, out_c=10, out_w=1, out_h=1,
                           in_strip_w=4, in_band=1, in_join=2, in_slices=1, in_ptab=TABLE)
        memory = table_memory(2, 1, 3, lambda strip, _, row: (1, 4, 1) if strip == 0 else (2, 5, 2))
        self.assertEqual(read_bound(desc, memory).segment_bytes, 180)

    def test_dense_input_has_no_bound(self):
        with self.assertRaises(ValueError):
            read_bound(conv(in_dense=1), m.Memory())

    def test_stored_list_once_without_halo(self):
        # One carry strip without bands loads every segment once, so the bound is the list's packet bytes.
        rng = np.random.default_rng(5)
        codes = np.where(rng.random((9, 10, 40)) < 0.3, rng.integers(1, 128, size=(9, 10, 40)), 0)
        layout = m.ListLayout(9, 10, 40, 10, 0, m.slice_bounds(40, 40))
        stored = m.store_list(codes, layout, 0x10000, TABLE, [(0, 0, row) for row in range(9)])
        memory = m.Memory()
        memory.write(TABLE, stored.table_bytes)
        packets = sum(len(b"".join(m.storage_tile(codes, layout, 0, 0, row))) for row in range(9))
        desc = conv(pad=1, carry=1, in_w=10, in_h=9, out_w=10, out_h=9, tile_w=10, tile_h=3, in_strip_w=10,
                    in_band=0, in_c=40)
        self.assertGreater(packets, 0)
        self.assertEqual(read_bound(desc, memory).segment_bytes, packets)


if __name__ == "__main__":
    unittest.main()
