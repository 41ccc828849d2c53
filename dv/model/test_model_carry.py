#!/usr/bin/env python3
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as m  # noqa: E402
import gen_cases  # noqa: E402
import gen_cases_carry as carry  # noqa: E402
import gen_cases_more as more  # noqa: E402


def carry_shapes():
    """Legal carry tilings of every kernel, stride and padding, with layers of one to several tiles."""
    for mode, ksize in ((m.MODE_DW, 3), (m.MODE_CONV, 3), (m.MODE_CONV, 5), (m.MODE_CONV, 7)):
        for stride in (1, 2):
            for pad in range(ksize // 2 + 1):
                for tile_h in range(3, 31, 3):
                    if tile_h < ksize - 1:
                        continue
                    for in_h in (ksize, 2 * tile_h + 1, 3 * tile_h * stride + 2):
                        if in_h + 2 * pad < ksize:
                            continue
                        desc = more.layer_desc(mode, in_w=8, in_h=in_h, in_c=8, out_c=8, tile_w=8, tile_h=tile_h,
                                               ksize=ksize, stride=stride, pad=pad, carry=True)
                        if desc.check_tile():
                            yield desc


def spec_owner(desc, y):
    k, s, p = desc.ksize, desc.stride, desc.pad
    top = -((k - 1 - y - p) // s)
    return max(top, 0) // desc.tile_h


class CarryRowsTest(unittest.TestCase):
    def test_model_rows_follow_the_input_tile_rule(self):
        count = 0
        for desc in carry_shapes():
            owners = {}
            for tile in range(desc.tiles):
                top, bottom = desc.owned_rows(tile)
                for y in range(top, bottom):
                    self.assertNotIn(y, owners)
                    owners[y] = tile
            with self.subTest(ksize=desc.ksize, stride=desc.stride, pad=desc.pad, tile_h=desc.tile_h, in_h=desc.in_h):
                self.assertEqual(owners, {y: spec_owner(desc, y) for y in range(desc.in_h)
                                          if spec_owner(desc, y) < desc.tiles})
            count += 1
        self.assertGreater(count, 100)

    def test_updates_reach_the_next_tile_by_at_most_k_minus_1_rows(self):
        for desc in carry_shapes():
            for y in range(desc.in_h):
                tile = spec_owner(desc, y)
                for row in carry.reached_rows(desc, y):
                    self.assertIn(row // desc.tile_h, (tile, tile + 1))
                    if row // desc.tile_h > tile:
                        self.assertLess(row - (tile + 1) * desc.tile_h, desc.ksize - 1)

    def test_late_and_early_rows_split_every_tile(self):
        for desc in carry_shapes():
            late, early = carry.row_classes(desc)
            for tile in range(desc.tiles):
                for y in late.get(tile, []):
                    self.assertGreater(max(carry.reached_rows(desc, y)) // desc.tile_h, tile)
                for y in early.get(tile, []):
                    self.assertTrue(all(row // desc.tile_h == tile for row in carry.reached_rows(desc, y)))
            self.assertNotIn(desc.tiles - 1, late)


def carried_sums(layer):
    """The part of each sum that input rows of the tile above add under carry tiling."""
    desc = layer.desc
    carried = np.zeros_like(layer.sums(layer.inputs))
    for tile in range(1, desc.tiles):
        top, bottom = desc.owned_rows(tile - 1)
        above = np.zeros_like(layer.inputs)
        above[top:bottom] = layer.inputs[top:bottom]
        first = tile * desc.tile_h
        carried[first:first + desc.tile_h] = layer.sums(above)[first:first + desc.tile_h]
    return carried


def misplaced_outputs(layer):
    """Output codes that differ from the model's when every carried update is lost, and when every carried update
    lands at its position in the work unit two before, which last held the half."""
    desc = layer.desc
    sums = layer.sums(layer.inputs)
    carried = carried_sums(layer)
    units = [(strip, tile) for strip in range(desc.strips) for tile in range(desc.tiles)]
    early = sums - carried
    for index in range(2, len(units)):
        (strip, tile), (old_strip, old_tile) = units[index], units[index - 2]
        rows = range(tile * desc.tile_h, min((tile + 1) * desc.tile_h, desc.out_h))
        cols = range(strip * desc.tile_w, min((strip + 1) * desc.tile_w, desc.out_w))
        for row in rows:
            old_row = old_tile * desc.tile_h + row - rows.start
            if old_row >= min((old_tile + 1) * desc.tile_h, desc.out_h):
                continue
            for col in cols:
                old_col = old_strip * desc.tile_w + col - cols.start
                if old_col < min((old_strip + 1) * desc.tile_w, desc.out_w):
                    early[old_row, old_col] += carried[row, col]
    code = desc.relu6_code or 127
    lost = m.fire(sums - carried, layer.bias, layer.mult, layer.shift, desc.act, code, desc.pool, bool(desc.pool_avg))
    moved = m.fire(early, layer.bias, layer.mult, layer.shift, desc.act, code, desc.pool, bool(desc.pool_avg))
    return int(np.count_nonzero(lost != layer.codes)), int(np.count_nonzero(moved != layer.codes))


class CarryCasesTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.built = {name: gen_cases.build(name, gen_cases.CASES) for name in carry.CASES}

    def test_a_misplaced_carry_update_changes_the_outputs(self):
        for name, case in self.built.items():
            for layer, label in case.compared:
                if layer.desc.tiles < 2:
                    continue
                lost, moved = misplaced_outputs(layer)
                with self.subTest(case=name, layer=label):
                    self.assertGreater(lost, 0)
                    self.assertGreater(moved, 0)

    def test_an_uncleared_unread_row_changes_the_outputs(self):
        # The sums of conv row 22 of strip 0, which fire never reads, left in the half for tile 1 of strip 1.
        layer = self.built["carry_pool_max2x2_odd_strips"].compared[0][0]
        desc = layer.desc
        sums = layer.sums(layer.inputs)
        unread = desc.out_h - 1
        row = desc.tile_h + unread % desc.tile_h
        stale = sums.copy()
        stale[row, desc.tile_w:2 * desc.tile_w] += sums[unread, 0:desc.tile_w]
        codes = m.fire(stale, layer.bias, layer.mult, layer.shift, desc.act, 127, desc.pool, bool(desc.pool_avg))
        self.assertEqual((unread, row), (22, 10))
        self.assertGreater(int(np.count_nonzero(codes != layer.codes)), 0)

    def test_cases_cover_the_release_settings(self):
        seen = set()
        for name, case in self.built.items():
            self.assertTrue(case.compared, name)
            for layer, _ in case.compared:
                desc = layer.desc
                self.assertTrue(desc.carry, name)
                self.assertEqual(desc.check(), m.ERR_NONE, name)
                seen.add(("tile_h", desc.tile_h))
                seen.add(("stride", desc.stride))
                seen.add(("pad", desc.pad))
                seen.add(("pool", desc.pool, desc.pool_avg))
                seen.add(("int4", desc.int4))
                seen.add(("short", desc.out_h % desc.tile_h != 0))
                seen.add(("one tile", desc.tiles == 1))
                if desc.mode == m.MODE_CONV:
                    seen.add(("ksize", desc.ksize))
        for item in [("tile_h", h) for h in (3, 6, 9, 12, 15, 30)] + [("stride", 1), ("stride", 2), ("pad", 0),
                                                                      ("pad", 1), ("pool", m.POOL_2X2, 0),
                                                                      ("pool", m.POOL_2X2, 1), ("int4", 1),
                                                                      ("short", True), ("one tile", True),
                                                                      ("ksize", 5), ("ksize", 7)]:
            self.assertIn(item, seen)

    def test_events_sit_in_the_chosen_rows(self):
        case = self.built["carry_s1_late_h6"]
        layer = case.compared[0][0]
        rows = carry.late_rows(layer.desc)
        self.assertEqual(rows, [5, 6, 11, 12, 17, 18])
        with self.assertRaisesRegex(ValueError, "hold only"):
            carry.require_overlap(case, layer, carry.early_rows(layer.desc))


if __name__ == "__main__":
    unittest.main()
