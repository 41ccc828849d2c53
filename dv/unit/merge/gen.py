#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cmb_model as model  # noqa: E402

EVT_PER_WORD = 8
SET_BANKS = 8
ADD_BANKS = 4
A_BANK, B_BANK, SUM_BANK = 0, 4, 24
MJ_ADD, MJ_CLEAR, MJ_SUM, MJ_OUT = 0, 1, 2, 3
OP_ADD, OP_GAP, OP_DENSE = 0, 1, 2
ACT_NONE, ACT_RELU, ACT_RELU6 = model.ACT_NONE, model.ACT_RELU, model.ACT_RELU6


def encode(value, chan, col):
    return ((value & 0xFF) << 24) | (chan << 12) | col


def segment(col, width, band):
    if col < band:
        return 0
    if col >= width - band:
        return 2
    return 1


def order_key(col, chan, width, band, chan_major):
    seg = segment(col, width, band)
    return (seg, chan, col) if chan_major else (seg, col, chan)


def words_of(events):
    words = []
    for i in range(0, len(events), EVT_PER_WORD):
        group = events[i:i + EVT_PER_WORD]
        words.append(sum(e << (32 * k) for k, e in enumerate(group)))
    return words


class Case:
    def __init__(self, out_dir, name, seed):
        self.dir = os.path.join(out_dir, name)
        os.makedirs(self.dir, exist_ok=True)
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.set = 0

    def say(self, *words):
        self.lines.append(" ".join(f"{w:x}" if isinstance(w, int) else w for w in words))

    def config(self, op, act, relu6, chan_major, mult_a, mult_b, shift, channels, stall):
        self.act, self.relu6, self.chan_major = act, relu6, chan_major
        self.mult_a, self.mult_b, self.shift = mult_a, mult_b, shift
        self.say("cfg", op, act, relu6, chan_major, mult_a & 0xFFFFFFFF, mult_b & 0xFFFFFFFF, shift, channels,
                 stall)

    def load_buffer(self, bank, banks, events):
        for i, word in enumerate(words_of(events)):
            self.say("load", bank + i % banks, i // banks, word)

    def job(self, *fields):
        """A tile job on the current set of buffers. The other set is overwritten while the job runs, as
        the next tile's loads would."""
        self.say("job", *fields, self.set)
        other = SET_BANKS * (1 - self.set)
        for bank in range(other, other + SET_BANKS):
            for addr in range(8):
                self.say("load", bank, addr, int(self.rng.integers(1, 1 << 62)) << 64 | 0x7F00_1001)
        self.set = 1 - self.set

    def random_tile(self, width, channels, density):
        """Codes of one storage tile, [width, channels], with zeros where no event is."""
        codes = self.rng.integers(-128, 128, size=(width, channels))
        codes[self.rng.random(size=codes.shape) >= density] = 0
        return codes

    def stored(self, codes, width, band):
        """Events of a tile in stored order."""
        cols, chans = np.nonzero(codes)
        items = sorted(zip(cols.tolist(), chans.tolist()),
                       key=lambda p: order_key(p[0], p[1], width, band, self.chan_major))
        return [encode(int(codes[x, c]), c, x) for x, c in items]

    def add_tile(self, a, b, width, band, col_base, row, strip, slice_index, rate=False):
        """One residual add job and the record the store must see."""
        ea = self.stored(a, width, band)
        eb = self.stored(b, width, band)
        result = model.residual_add(a, b, self.mult_a, self.mult_b, self.shift, self.act, self.relu6)
        present = (a != 0) | (b != 0)
        cols, chans = np.nonzero(present & (result != 0))
        items = sorted(zip(cols.tolist(), chans.tolist()),
                       key=lambda p: order_key(p[0], p[1], width, band, self.chan_major))
        segs = [[], [], []]
        for x, c in items:
            segs[segment(x, width, band)].append(encode(int(result[x, c]), c, x))
        words = [words_of(s) for s in segs]
        right_first = width - band if width >= 2 * band else min(band, width)
        self.say("expect_rec", row, strip, slice_index, col_base, *(len(w) for w in words), self.chan_major,
                 min(band, width), right_first)
        for w in words[0] + words[1] + words[2]:
            self.say("word", w)
        base = SET_BANKS * self.set
        self.load_buffer(base + A_BANK, ADD_BANKS, ea)
        self.load_buffer(base + B_BANK, ADD_BANKS, eb)
        if rate:
            self.say("rate_begin")
        self.job(MJ_ADD, len(ea), len(eb), width, band, col_base, row, strip, slice_index, 0)
        self.say("wait_done")
        return sum(len(s) for s in segs)

    def finish(self):
        with open(os.path.join(self.dir, "script.txt"), "w") as out:
            out.write("\n".join(self.lines + ["check", "end"]) + "\n")


# RESIDUAL ADD
def add_case(c, act, relu6, chan_major, mult_a, mult_b, shift, tiles, stall, overlap=0.5, empty=None):
    c.config(OP_ADD, act, relu6, chan_major, mult_a, mult_b, shift, 64, stall)
    total = 0
    for width, band, channels, density in tiles:
        a = c.random_tile(width, channels, density)
        b = c.random_tile(width, channels, density)
        # the share of positions held by both lists
        both = c.rng.random(size=a.shape) < overlap
        only_a = c.rng.random(size=a.shape) < 0.5
        b[~both & only_a] = 0
        a[~both & ~only_a] = 0
        if empty == "a":
            a[:] = 0
        elif empty == "b":
            b[:] = 0
        elif empty == "both":
            a[:] = 0
            b[:] = 0
        col_base = int(c.rng.integers(0, 4)) * 40
        total += c.add_tile(a, b, width, band, col_base, int(c.rng.integers(0, 50)),
                            int(c.rng.integers(0, 4)), int(c.rng.integers(0, 3)))
    return total


def test_add_overlap(c):
    add_case(c, ACT_RELU, 127, 0, 23000, 17000, 15,
             [(40, 2, 64, 0.3), (40, 2, 64, 0.6), (17, 1, 33, 0.5), (40, 3, 64, 0.05)], stall=20, overlap=0.7)


def test_add_disjoint(c):
    add_case(c, ACT_NONE, 127, 0, 30000, -21000, 15,
             [(32, 2, 48, 0.4), (32, 0, 48, 0.4), (9, 2, 20, 0.8)], stall=0, overlap=0.0)


def test_add_empty(c):
    c.config(OP_ADD, ACT_NONE, 127, 0, 40000, 25000, 16, 64, 30)
    for empty in ("a", "b", "both"):
        a = c.random_tile(24, 40, 0.4)
        b = c.random_tile(24, 40, 0.4)
        if empty in ("a", "both"):
            a[:] = 0
        if empty in ("b", "both"):
            b[:] = 0
        c.add_tile(a, b, 24, 2, 0, 3, 0, 0)


def test_add_saturate(c):
    # rescaling that saturates both ways without activation, then under ReLU6
    add_case(c, ACT_NONE, 127, 0, 1 << 20, 3 << 19, 17, [(20, 1, 40, 0.7), (20, 1, 40, 0.7)], stall=10)
    c.config(OP_ADD, ACT_RELU6, 45, 0, 1 << 19, 1 << 18, 16, 64, 10)
    for _ in range(2):
        a = c.random_tile(20, 40, 0.6)
        b = c.random_tile(20, 40, 0.6)
        c.add_tile(a, b, 20, 1, 20, 5, 1, 0)


def test_add_chan(c):
    add_case(c, ACT_RELU, 127, 1, 26000, 19000, 15,
             [(40, 3, 70, 0.3), (30, 2, 64, 0.5), (5, 3, 40, 0.5)], stall=25, overlap=0.6)


def test_add_narrow(c):
    # a strip narrower than two bands: every column past the left band lies in the right band
    add_case(c, ACT_NONE, 127, 0, 20000, 20000, 15,
             [(3, 2, 64, 0.6), (1, 1, 64, 0.6), (5, 3, 50, 0.6), (2, 3, 40, 0.6)],
             stall=15, overlap=0.5)
    c.config(OP_ADD, ACT_NONE, 127, 1, 20000, 20000, 15, 64, 15)
    for width, band in ((3, 2), (5, 3), (2, 3)):
        c.add_tile(c.random_tile(width, 50, 0.6), c.random_tile(width, 50, 0.6), width, band, 0, 1, 0, 0)


def test_add_wide_mult(c):
    # multipliers with every byte set, one of each sign, so that every digit product of the
    # rescaler counts
    add_case(c, ACT_NONE, 127, 0, 0x5A3C96E1, -0x3B7F12C5, 31,
             [(24, 2, 48, 0.5), (24, 1, 48, 0.5)], stall=5, overlap=0.6)


def test_add_dense(c):
    # every position of both lists at once, to measure one event a cycle from each stream
    c.config(OP_ADD, ACT_NONE, 127, 0, 1 << 14, 1 << 14, 15, 64, 0)
    a = c.random_tile(32, 64, 1.0)
    b = c.random_tile(32, 64, 1.0)
    a[a == 0] = 1
    b[b == 0] = 1
    c.add_tile(a, b, 32, 2, 0, 0, 0, 0, rate=True)
    c.say("rate_end", 2 * 32 * 64, 2)


# GLOBAL AVERAGE POOLING
def gap_case(c, op, channels, tiles, width, density, mult, shift, act, relu6, stall, rate=False):
    c.config(op, act, relu6, 0, mult, 0, shift, channels, stall)
    # sums of an earlier merge are left in the banks, so the clear is seen to work
    for g in range(0, (channels + 7) // 8, 3):
        c.say("load", SUM_BANK + g % 2, g // 2, int(c.rng.integers(1, 1 << 62)))
    c.say("job", MJ_CLEAR, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0)
    c.say("wait_done")
    codes = np.zeros((tiles, width, channels), dtype=np.int64)
    for row in range(tiles):
        tile = c.random_tile(width, channels, density)
        codes[row] = tile
        events = c.stored(tile, width, 0)
        c.load_buffer(SET_BANKS * c.set + A_BANK, SET_BANKS, events)
        if rate:
            c.say("rate_begin")
        c.job(MJ_SUM, len(events), 0, width, 0, 0, row, 0, 0, 0)
        c.say("wait_done")
        if rate:
            c.say("rate_end", len(events), 2)
    result = model.global_average(codes, mult, shift, act, relu6)
    if op == OP_GAP:
        events = [encode(int(result[k]), k, 0) for k in range(channels) if result[k] != 0]
        words = words_of(events)
        c.say("expect_rec", 0, 0, 0, 0, 0, len(words), 0, 0, 0, 1)
        for w in words:
            c.say("word", w)
        c.say("job", MJ_OUT, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0)
    else:
        data = bytes(int(v) & 0xFF for v in result)
        for i in range(0, channels, 16):
            chunk = data[i:i + 16]
            c.say("expect_beat", int.from_bytes(chunk + bytes(16 - len(chunk)), "little"), (1 << len(chunk)) - 1)
        c.say("job", MJ_OUT, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0)
    c.say("wait_done")


def test_gap_events(c):
    gap_case(c, OP_GAP, 1280, 4, 6, 0.3, 9000, 16, ACT_NONE, 127, 20)


def test_gap_relu(c):
    gap_case(c, OP_GAP, 100, 3, 10, 0.5, 30000, 15, ACT_RELU, 127, 0)


def test_gap_dense(c):
    gap_case(c, OP_DENSE, 1280, 3, 5, 0.4, 12000, 16, ACT_NONE, 127, 20)


def test_gap_wide_mult(c):
    # sums of either sign times a negative multiplier with every byte set
    gap_case(c, OP_GAP, 64, 3, 8, 0.6, -0x2468ACE1, 36, ACT_NONE, 127, 5)


def test_gap_dense_odd(c):
    gap_case(c, OP_DENSE, 37, 2, 7, 0.8, 50000, 15, ACT_RELU6, 60, 10)


def test_gap_few_words(c):
    # two words of sums, so a word comes back while its last sum is still being written
    gap_case(c, OP_GAP, 16, 3, 40, 0.3, 20000, 16, ACT_NONE, 127, 0)


def test_gap_few_words_stall(c):
    gap_case(c, OP_DENSE, 11, 3, 40, 0.3, 20000, 16, ACT_NONE, 127, 30)


def test_gap_one_word(c):
    gap_case(c, OP_GAP, 8, 2, 30, 0.5, 20000, 16, ACT_NONE, 127, 10)


def test_gap_bank_clash(c):
    # three words of sums, two of them in one bank, so a read often waits while its bank writes
    # the other word
    gap_case(c, OP_DENSE, 20, 10, 30, 0.5, 20000, 16, ACT_NONE, 127, 10)


def test_gap_rate(c):
    # a tile as dense as the benchmark network's last layer, at no less than two events a cycle
    gap_case(c, OP_GAP, 192, 2, 20, 0.5, 700, 16, ACT_NONE, 127, 0, rate=True)


TESTS = {
    "add_overlap": test_add_overlap,
    "add_disjoint": test_add_disjoint,
    "add_empty": test_add_empty,
    "add_saturate": test_add_saturate,
    "add_chan": test_add_chan,
    "add_narrow": test_add_narrow,
    "add_wide_mult": test_add_wide_mult,
    "add_dense": test_add_dense,
    "gap_events": test_gap_events,
    "gap_relu": test_gap_relu,
    "gap_dense": test_gap_dense,
    "gap_dense_odd": test_gap_dense_odd,
    "gap_wide_mult": test_gap_wide_mult,
    "gap_few_words": test_gap_few_words,
    "gap_few_words_stall": test_gap_few_words_stall,
    "gap_one_word": test_gap_one_word,
    "gap_bank_clash": test_gap_bank_clash,
    "gap_rate": test_gap_rate,
}


def main():
    parser = argparse.ArgumentParser(description="Merge unit test cases: buffers, jobs and expected output")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("tests", nargs="*", default=sorted(TESTS))
    args = parser.parse_args()
    for name in args.tests:
        if name not in TESTS:
            sys.exit(f"unknown test {name}")
        case = Case(args.out, name, args.seed)
        TESTS[name](case)
        case.finish()


if __name__ == "__main__":
    main()
