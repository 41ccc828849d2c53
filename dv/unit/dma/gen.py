#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

BEAT = 16
WGT_BYTES = 36
EVT_PER_WORD = 8
EVT_DEPTH = 256
TILE_ROWS = 32
TILE_COLS = 128

JOB_FETCH, JOB_WLOAD, JOB_ELOAD, JOB_ESTORE, JOB_DLOAD, JOB_DSTORE = 0, 1, 2, 3, 4, 5
ERR_AXI_SLVERR, ERR_AXI_DECERR, ERR_IBUF_OVERFLOW = 0x01, 0x02, 0x20
CHAN_CMD, CHAN_WEIGHT, CHAN_PTR_RD, CHAN_EVT_RD = 0, 1, 2, 3
CHAN_DENSE_RD, CHAN_DENSE_WR, CHAN_NONE = 4, 10, 0xF


class Memory:
    """Sparse byte-addressed DRAM image, written out as 16-byte lines."""

    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        for offset, byte in enumerate(bytes(data)):
            line = (addr + offset) & ~0xF
            self.lines.setdefault(line, bytearray(BEAT))[(addr + offset) & 0xF] = byte

    def read(self, addr, count):
        return bytes(self.lines.get((addr + i) & ~0xF, bytearray(BEAT))[(addr + i) & 0xF] for i in range(count))

    def save(self, path):
        with open(path, "w") as out:
            expected = None
            for line in sorted(self.lines):
                if line != expected:
                    out.write(f"@{line:010x}\n")
                out.write(f"{int.from_bytes(self.lines[line], 'little'):032x}\n")
                expected = line + BEAT


class EventList:
    """A layer's output event list: storage tiles of (strip, slice, row) and their pointer table."""

    def __init__(self, rng, width, strip_w, band, slices, slice_chans, rows, density, chan_major):
        self.width = width
        self.strip_w = strip_w
        self.strips = (width + strip_w - 1) // strip_w
        self.band = band
        self.slices = slices
        self.slice_chans = slice_chans
        self.rows = rows
        self.chan_major = chan_major
        self.values = {}
        for strip in range(self.strips):
            for sl in range(slices):
                for row in range(rows):
                    cols = self.strip_cols(strip)
                    shape = (len(cols), slice_chans)
                    present = rng.random(shape) < density
                    codes = rng.integers(1, 256, size=shape)
                    self.values[(strip, sl, row)] = np.where(present, codes, 0).astype(np.uint8)
        self.tiles = {}
        self.table = None

    def strip_cols(self, strip):
        first = strip * self.strip_w
        return list(range(first, min(first + self.strip_w, self.width)))

    def segments(self, strip):
        """Columns of the left band, the body and the right band of a strip."""
        cols = self.strip_cols(strip)
        if len(cols) >= 2 * self.band:
            return cols[:self.band], cols[self.band:len(cols) - self.band], cols[len(cols) - self.band:]
        left = cols[:min(self.band, len(cols))]
        return left, [], cols[len(left):]

    def value(self, strip, sl, row, col, chan):
        return int(self.values[(strip, sl, row)][col - strip * self.strip_w, chan - sl * self.slice_chans])

    def packets(self, strip, sl, row, cols):
        """Packet bytes of one segment and its events (column, channel, value) in stored order."""
        data = bytearray()
        events = []
        lo, hi = sl * self.slice_chans, (sl + 1) * self.slice_chans
        if not cols:
            return data, events
        blocks = []
        if not self.chan_major:
            for col in cols:
                for base in range(lo - lo % 32, hi, 32):
                    members = [(col, c) for c in range(max(base, lo), min(base + 32, hi))]
                    blocks.append(((col & 0xFFF) | (base << 12), members, lambda cc, b=base: cc[1] - b))
        else:
            for chan in range(lo, hi):
                for base in range(cols[0], cols[-1] + 1, 32):
                    members = [(x, chan) for x in range(base, min(base + 32, cols[-1] + 1))]
                    blocks.append(((base & 0xFFF) | (chan << 12), members, lambda cc, b=base: cc[0] - b))
        for header, members, bit_of in blocks:
            mask = 0
            found = []
            for col, chan in members:
                code = self.value(strip, sl, row, col, chan)
                if code:
                    mask |= 1 << bit_of((col, chan))
                    found.append((bit_of((col, chan)), col, chan, code))
            if not mask:
                continue
            found.sort()
            payload = bytes(code for _, _, _, code in found)
            payload += bytes(-len(payload) % 4)
            data += header.to_bytes(4, "little") + mask.to_bytes(4, "little") + payload
            events += [(col, chan, code) for _, col, chan, code in found]
        return data, events

    def place(self, mem, region, table):
        """Writes the storage tiles from region on and the pointer table at table."""
        addr = region
        entries = 1 + self.strips * self.slices * self.rows + 1
        mem.write(table, bytes(16 * entries))
        for strip in range(self.strips):
            for sl in range(self.slices):
                for row in range(self.rows):
                    parts = [self.packets(strip, sl, row, cols) for cols in self.segments(strip)]
                    blob = b"".join(p[0] for p in parts)
                    mem.write(addr, blob + bytes(-len(blob) % BEAT))
                    lengths = [len(p[0]) // 4 for p in parts]
                    self.tiles[(strip, sl, row)] = (addr, lengths, [p[1] for p in parts])
                    entry = (addr.to_bytes(8, "little") + lengths[0].to_bytes(2, "little")
                             + lengths[1].to_bytes(4, "little") + lengths[2].to_bytes(2, "little"))
                    index = 1 + (strip * self.slices + sl) * self.rows + row
                    mem.write(table + 16 * index, entry)
                    addr += len(blob) + (-len(blob) % BEAT)
        self.table = table
        return addr

    def load(self, row_first, row_last, strip_first, join, left_band, right_band, frame_row, frame_col):
        """Events of one input tile in load order, already in the tile frame."""
        out = []
        for y in range(row_first, min(row_last, self.rows - 1) + 1):
            for sl in range(self.slices):
                pieces = []
                if left_band and 0 <= strip_first - 1 < self.strips:
                    pieces.append(self.tiles[(strip_first - 1, sl, y)][2][2])
                for strip in range(strip_first, strip_first + join):
                    if strip < self.strips:
                        pieces += self.tiles[(strip, sl, y)][2]
                if right_band and strip_first + join < self.strips:
                    pieces.append(self.tiles[(strip_first + join, sl, y)][2][0])
                for events in pieces:
                    for col, chan, code in events:
                        row_rel, col_rel = y - frame_row, col - frame_col
                        if 0 <= row_rel < TILE_ROWS and 0 <= col_rel < TILE_COLS:
                            out.append((code << 24) | (chan << 12) | (row_rel << 7) | col_rel)
        return out


def buffer_words(events, bank, banks_log2):
    words = []
    for i in range(0, len(events), EVT_PER_WORD):
        group = events[i:i + EVT_PER_WORD]
        value = sum(e << (32 * k) for k, e in enumerate(group))
        index = i // EVT_PER_WORD
        words.append(((bank + (index % (1 << banks_log2))) % 32, index >> banks_log2, value))
    return words


class Test:
    def __init__(self, out_dir, name, seed, num_pe):
        self.dir = os.path.join(out_dir, name)
        os.makedirs(self.dir, exist_ok=True)
        self.rng = np.random.default_rng(seed)
        self.mem = Memory()
        self.lines = []
        self.num_pe = num_pe
        self.files = 0

    def say(self, *words):
        """One script line; numbers go out in hex."""
        self.lines.append(" ".join(f"{w:x}" if isinstance(w, int) else w for w in words))

    def expect_file(self, kind, rows):
        self.files += 1
        name = f"{kind}{self.files}.hex"
        with open(os.path.join(self.dir, name), "w") as out:
            for row in rows:
                out.write(" ".join(f"{v:x}" for v in row) + "\n")
        self.say("check_" + kind, name, len(rows))

    def expect_half(self, half, rows):
        """Words of one half of the per-PE banks, checked and then forgotten by the testbench."""
        self.files += 1
        name = f"pe{self.files}.hex"
        with open(os.path.join(self.dir, name), "w") as out:
            for row in rows:
                out.write(" ".join(f"{v:x}" for v in row) + "\n")
        self.say("check_pe_half", half, name, len(rows))

    def job(self, kind, tag, addr=0, beats=0, words=0, image_pes=0, copies=0, sub=0, dst=0,
            row_first=0, row_last=0, strip_first=0, join=0, strips=0, slices=0, rows=0,
            frame_row=0, frame_col=0, left=0, right=0, buf_bank=0, buf_log2=0):
        fields = [kind, tag, addr, beats, words, image_pes, copies, sub, dst, row_first, row_last, strip_first,
                  join, strips, slices, rows, frame_row & 0xFFFF, frame_col & 0xFFFF, left, right, buf_bank,
                  buf_log2]
        self.say("job", *fields)

    # JOB BUILDERS
    def fetch(self, tag, addr, beats):
        data = self.rng.integers(0, 256, size=beats * BEAT, dtype=np.uint8).tobytes()
        self.mem.write(addr, data)
        self.job(JOB_FETCH, tag, addr=addr, beats=beats)
        return [(int.from_bytes(data[BEAT * i:BEAT * i + BEAT], "little"), int(i == beats - 1))
                for i in range(beats)]

    def wload(self, tag, addr, words, image_pes, copies, sub, dst):
        pes = image_pes or 16
        data = self.rng.integers(0, 256, size=pes * words * WGT_BYTES, dtype=np.uint8).tobytes()
        self.mem.write(addr, data)
        self.job(JOB_WLOAD, tag, addr=addr, words=words, image_pes=image_pes, copies=copies, sub=sub, dst=dst)
        expect = {}
        for p in range(pes):
            for i in range(words):
                word = int.from_bytes(data[WGT_BYTES * (p * words + i):WGT_BYTES * (p * words + i + 1)], "little")
                for k in range(copies):
                    if p + k * pes < self.num_pe:
                        expect[(p + k * pes, sub, (dst + i) & 0xFF)] = word
        return [(pe, s, a, w) for (pe, s, a), w in sorted(expect.items())]

    def eload(self, tag, lst, row_first, row_last, strip_first, join, left, right, frame_row, frame_col,
              buf_bank, buf_log2):
        self.job(JOB_ELOAD, tag, addr=lst.table, row_first=row_first, row_last=row_last,
                 strip_first=strip_first, join=join, strips=lst.strips, slices=lst.slices, rows=lst.rows,
                 frame_row=frame_row, frame_col=frame_col, left=left, right=right, buf_bank=buf_bank,
                 buf_log2=buf_log2)
        events = lst.load(row_first, row_last, strip_first, join, left, right, frame_row, frame_col)
        return events, buffer_words(events, buf_bank, buf_log2)

    def finish(self):
        self.mem.save(os.path.join(self.dir, "mem.hex"))
        with open(os.path.join(self.dir, "script.txt"), "w") as out:
            out.write("\n".join(self.lines + ["end"]) + "\n")


# TESTS
def check_eload(t, tag, lst, **kw):
    events, words = t.eload(tag, lst, **kw)
    assert len(events) <= (EVT_DEPTH * EVT_PER_WORD) << kw["buf_log2"], "the load overflows its buffer"
    t.say("wait")
    t.say("expect_done", tag, len(events), 0)
    t.expect_file("evt", words)
    t.say("clear")
    return events


def test_fetch_4k(t):
    t.say("latency", 20, 60)
    t.say("rgap", 20)
    beats = t.fetch(1, 0x1F80, 40)
    t.say("wait")
    t.say("expect_done", 1, 0, 0)
    t.expect_file("fetch", beats)
    t.say("clear")
    beats = t.fetch(2, 0x3FFF0, 255)
    t.say("wait")
    t.say("expect_done", 2, 0, 0)
    t.expect_file("fetch", beats)


def test_outstanding(t):
    t.say("latency", 250, 250)
    t.say("clear_counters")
    t.say("rate_begin")
    rows = t.wload(1, 0x20000, 250, 16, 1, 0, 0)
    t.say("wait")
    t.say("rate_end", 900)
    t.say("expect_max_reads", 16)
    t.say("expect_done", 1, 0, 0)
    t.expect_file("wgt", rows)


def test_density(t, chan_major):
    t.say("chan_major", int(chan_major))
    t.say("latency", 30, 120)
    t.say("rgap", 10)
    t.say("evt_stall", 20)
    tag = 1
    region = 0x100000
    for density in (0.0, 0.03, 0.5, 1.0):
        lst = EventList(t.rng, width=24, strip_w=24, band=0, slices=1, slice_chans=64, rows=4,
                        density=density, chan_major=chan_major)
        table = region + 0x800
        region = lst.place(t.mem, region + 0x1000, table)
        region = (region + 0xFFF) & ~0xFFF
        check_eload(t, tag, lst, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
                    frame_row=0, frame_col=0, buf_bank=4, buf_log2=2)
        tag += 1


def test_halo(t):
    t.say("latency", 10, 200)
    t.say("rgap", 15)
    t.say("ar_stall", 20)
    t.say("evt_stall", 30)
    # three strips of 10 columns with 2-column bands, 20 rows, 2 slices of 40 channels
    lst = EventList(t.rng, width=28, strip_w=10, band=2, slices=2, slice_chans=40, rows=20,
                    density=0.2, chan_major=False)
    lst.place(t.mem, 0x1FFC00, 0x180000)
    tag = 1
    for strip in range(lst.strips):
        check_eload(t, tag, lst, row_first=0, row_last=19, strip_first=strip, join=1, left=1, right=1,
                    frame_row=0, frame_col=strip * 10 - 2, buf_bank=0, buf_log2=3)
        tag += 1
    # rows past the list and a frame that cuts off rows and columns
    check_eload(t, tag, lst, row_first=15, row_last=40, strip_first=1, join=1, left=1, right=0,
                frame_row=17, frame_col=12, buf_bank=9, buf_log2=1)
    tag += 1
    # a frame wide enough to show a whole neighbour strip loaded in place of its band
    check_eload(t, tag, lst, row_first=0, row_last=4, strip_first=1, join=1, left=1, right=1,
                frame_row=0, frame_col=0, buf_bank=16, buf_log2=2)
    tag += 1
    # two storage strips per consumer strip, the right one past the list
    check_eload(t, tag, lst, row_first=3, row_last=9, strip_first=2, join=2, left=1, right=1,
                frame_row=3, frame_col=18, buf_bank=2, buf_log2=0)


def test_slices(t):
    t.say("latency", 40, 90)
    t.say("evt_stall", 10)
    # 3 strips x 12 slices is more blocks than half the entry buffer holds
    lst = EventList(t.rng, width=18, strip_w=6, band=1, slices=12, slice_chans=8, rows=3,
                    density=0.4, chan_major=True)
    lst.place(t.mem, 0x300000, 0x2FF000)
    t.say("chan_major", 1)
    check_eload(t, 1, lst, row_first=0, row_last=2, strip_first=1, join=1, left=1, right=1,
                frame_row=0, frame_col=5, buf_bank=12, buf_log2=2)


def test_dr10(t):
    t.say("latency", 20, 60)
    # the table starts a region whose preceding 4 KB answer DECERR
    t.say("decerr", 0xFF000, 0xFFFFF)
    lst = EventList(t.rng, width=20, strip_w=10, band=1, slices=1, slice_chans=32, rows=2,
                    density=0.3, chan_major=False)
    lst.place(t.mem, 0x110000, 0x100000)
    check_eload(t, 1, lst, row_first=0, row_last=1, strip_first=0, join=1, left=1, right=1,
                frame_row=0, frame_col=0, buf_bank=0, buf_log2=0)
    t.say("expect_no_error")


def test_multicast(t):
    t.say("latency", 10, 80)
    t.say("rgap", 10)
    t.say("wgt_stall", 40)
    rows = t.wload(1, 0x40000 - 0x90, 7, 5, 3, 1, 0x10)
    t.say("wait")
    t.say("expect_done", 1, 0, 0)
    t.expect_file("wgt", rows)
    t.say("clear")
    rows = t.wload(2, 0x50000, 13, 0, 1, 0, 0xF8)
    t.say("wait")
    t.say("expect_done", 2, 0, 0)
    t.expect_file("wgt", rows)
    t.say("clear")
    rows = t.wload(3, 0x60000, 3, 1, 2, 1, 0)
    t.say("wait")
    t.say("expect_done", 3, 0, 0)
    t.expect_file("wgt", rows)


def test_overflow(t):
    t.say("latency", 10, 50)
    lst = EventList(t.rng, width=40, strip_w=40, band=0, slices=1, slice_chans=64, rows=2,
                    density=0.5, chan_major=False)
    lst.place(t.mem, 0x400000, 0x3FF000)
    events, _ = t.eload(1, lst, row_first=0, row_last=1, strip_first=0, join=1, left=0, right=0,
                        frame_row=0, frame_col=0, buf_bank=3, buf_log2=0)
    assert len(events) > EVT_DEPTH * EVT_PER_WORD
    t.say("wait")
    t.say("expect_error", ERR_IBUF_OVERFLOW, CHAN_NONE, 0)
    t.say("expect_done", 1, "x", 1)
    t.say("flush")
    t.say("clear")
    check_eload(t, 2, lst, row_first=0, row_last=1, strip_first=0, join=1, left=0, right=0,
                frame_row=0, frame_col=-20, buf_bank=3, buf_log2=2)


def test_error(t):
    t.say("latency", 60, 140)
    t.say("rgap", 5)
    t.say("evt_stall", 50)
    lst = EventList(t.rng, width=100, strip_w=100, band=0, slices=1, slice_chans=128, rows=8,
                    density=0.5, chan_major=False)
    lst.place(t.mem, 0x500000, 0x4FF000)
    t.eload(1, lst, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    image = 0x600000
    t.wload(2, image, 200, 16, 1, 0, 0)
    # SLVERR inside the fifth burst of the weight image
    t.say("slverr", image + 0x480, image + 0x48F)
    t.say("wait")
    t.say("expect_error", ERR_AXI_SLVERR, CHAN_WEIGHT, image + 0x400)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_done", 2, "x", 1)
    t.say("expect_drained")
    # a job offered between the error and the flush is neither taken nor kept
    t.fetch(5, 0x10000, 4)
    t.say("hold", 200)
    t.say("expect_queued", 1)
    t.say("flush")
    t.say("clear_errors")
    t.say("clear")
    t.say("evt_stall", 0)
    rows = t.wload(3, image, 20, 16, 1, 1, 0x40)
    events, words = t.eload(4, lst, row_first=2, row_last=3, strip_first=0, join=1, left=0, right=0,
                            frame_row=2, frame_col=0, buf_bank=8, buf_log2=3)
    t.say("wait")
    t.say("expect_done", 3, 0, 0)
    t.say("expect_done", 4, len(events), 0)
    t.expect_file("wgt", rows)
    t.expect_file("evt", words)
    t.say("expect_no_error")


def test_stop_held(t):
    # A tile is stopped while a word waits for its bank, which stays busy. The word stays offered until the
    # bank takes it, the words behind it are dropped, and the tile completes with the error flag only after
    # that write.
    t.say("latency", 10, 40)
    t.say("evt_stall", 100)
    lst = EventList(t.rng, width=32, strip_w=32, band=0, slices=1, slice_chans=64, rows=4, density=0.5,
                    chan_major=False)
    lst.place(t.mem, 0x100000, 0x0FF000)
    events, words = t.eload(1, lst, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
                            frame_row=0, frame_col=0, buf_bank=4, buf_log2=2)
    assert len(words) > 2
    t.say("hold", 1000)
    t.say("expect_waiting", "evt")
    t.say("stop", 1)
    t.say("hold", 50)
    t.say("expect_waiting", "evt")
    t.say("expect_pending", 1)
    t.say("evt_stall", 0)
    t.say("wait")
    t.say("expect_done", 1, "x", 1)
    t.expect_file("evt", words[:1])
    t.say("flush")
    t.say("stop", 0)
    t.say("clear")
    check_eload(t, 2, lst, row_first=1, row_last=2, strip_first=0, join=1, left=0, right=0,
                frame_row=1, frame_col=0, buf_bank=4, buf_log2=2)
    t.say("expect_no_error")


def test_wgt_stop_held(t):
    # A weight load is stopped while a word waits for its bank, which stays busy. The word stays offered
    # until the bank takes it, the words behind it are dropped, and the load completes with the error flag
    # only after that write.
    t.say("latency", 10, 40)
    t.say("wgt_stall", 100)
    rows = t.wload(1, 0x200000, 24, 16, 1, 0, 0)
    assert rows[0][:3] == (0, 0, 0)
    t.say("hold", 500)
    t.say("expect_waiting", "wgt")
    t.say("stop", 1)
    t.say("hold", 50)
    t.say("expect_waiting", "wgt")
    t.say("expect_pending", 1)
    t.say("wgt_stall", 0)
    t.say("wait")
    t.say("expect_done", 1, "x", 1)
    t.expect_file("wgt", rows[:1])
    t.say("flush")
    t.say("stop", 0)
    t.say("clear")
    rows = t.wload(2, 0x300000, 24, 16, 1, 1, 0x20)
    t.say("wait")
    t.say("expect_done", 2, 0, 0)
    t.expect_file("wgt", rows)
    t.say("expect_no_error")


def test_rate(t):
    t.say("latency", 250, 250)
    lst = EventList(t.rng, width=128, strip_w=128, band=0, slices=1, slice_chans=128, rows=32,
                    density=0.03, chan_major=False)
    lst.place(t.mem, 0x700000, 0x6FF000)
    t.say("rate_begin")
    events = check_eload(t, 1, lst, row_first=0, row_last=31, strip_first=0, join=1, left=0, right=0,
                         frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    t.say("rate_end", 850)
    assert len(events) <= 8 * EVT_DEPTH * EVT_PER_WORD


def test_reset(t):
    t.say("latency", 100, 200)
    t.say("rgap", 10)
    t.say("evt_stall", 30)
    lst = EventList(t.rng, width=64, strip_w=32, band=2, slices=1, slice_chans=64, rows=12,
                    density=0.3, chan_major=False)
    lst.place(t.mem, 0x800000, 0x7FF000)
    t.eload(1, lst, row_first=0, row_last=11, strip_first=0, join=1, left=0, right=1,
            frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    t.wload(2, 0x900000, 100, 16, 1, 0, 0)
    t.fetch(3, 0xA00000, 200)
    t.say("hold", 500)
    t.say("reset", 3)
    # jobs offered from the first cycle after reset
    beats = t.fetch(4, 0xA10000, 24)
    events, words = t.eload(5, lst, row_first=4, row_last=7, strip_first=1, join=1, left=1, right=0,
                            frame_row=4, frame_col=30, buf_bank=20, buf_log2=1)
    t.say("wait")
    t.say("expect_done", 4, 0, 0)
    t.say("expect_done", 5, len(events), 0)
    t.expect_file("fetch", beats)
    t.expect_file("evt", words)
    t.say("expect_no_error")


def test_pw_tile(t):
    # An input tile of the 1x1 target layer: 3 rows of a 28-column strip, 64 channels at half density, at a
    # latency of 250 cycles. Two pointer reads and the packet reads of one tile cannot take less than about
    # two latencies and one beat a cycle.
    t.say("latency", 250, 250)
    lst = EventList(t.rng, width=56, strip_w=28, band=0, slices=1, slice_chans=64, rows=6, density=0.5,
                    chan_major=False)
    lst.place(t.mem, 0x100000, 0x0FF000)
    t.say("clear_counters")
    t.say("rate_begin")
    events = check_eload(t, 1, lst, row_first=0, row_last=2, strip_first=1, join=1, left=0, right=0,
                         frame_row=0, frame_col=28, buf_bank=0, buf_log2=2)
    t.say("time_end", 900)
    assert len(events) > 2000


# DENSE TRANSFERS
def dense_events(tensor, in_c, rows, cols, frame_row, frame_col):
    """Events of a dense HWC window in ingest order: row, column, channel."""
    out = []
    for y in rows:
        for x in cols:
            for c in range(in_c):
                code = int(tensor[y, x, c])
                if code:
                    out.append(((code & 0xFF) << 24) | (c << 12) | ((y - frame_row) << 7) | (x - frame_col))
    return out


def place_dense(t, addr, height, width, in_c, pixel_bytes, row_stride, density):
    """A dense INT8 tensor with padded channels; the pad bytes are nonzero so that ingest must skip them."""
    tensor = t.rng.integers(-128, 128, size=(height, width, pixel_bytes))
    tensor[t.rng.random(size=tensor.shape) >= density] = 0
    pad = t.rng.integers(1, 128, size=(height, width, pixel_bytes))
    tensor[:, :, in_c:] = pad[:, :, in_c:]
    for y in range(height):
        row = bytes(int(v) & 0xFF for v in tensor[y].reshape(-1))
        t.mem.write(addr + y * row_stride, row)
    return tensor


def dload(t, tag, addr, tensor, in_c, row_first, row_last, col_first, col_last, frame_row, frame_col,
          buf_bank, buf_log2):
    t.say("dload", tag, addr, row_first, row_last, col_first, col_last, frame_row & 0xFFFF,
          frame_col & 0xFFFF, buf_bank, buf_log2)
    events = dense_events(tensor, in_c, range(row_first, row_last + 1), range(col_first, col_last + 1),
                          frame_row, frame_col)
    return events, buffer_words(events, buf_bank, buf_log2)


def check_dload(t, tag, *args, **kw):
    events, words = dload(t, tag, *args, **kw)
    t.say("wait")
    t.say("expect_done", tag, len(events), 0)
    t.expect_file("evt", words)
    t.say("clear")
    return events


def test_dense_load(t):
    t.say("latency", 20, 80)
    t.say("rgap", 10)
    t.say("evt_stall", 20)
    # camera-like: 3 channels in 4-byte pixels, an unaligned row stride, a window with padding
    addr = 0x100008 & ~0xF
    tensor = place_dense(t, addr, 20, 50, 3, 4, 50 * 4 + 20, 0.6)
    t.say("dense_desc", 50 * 4 + 20, 4, 3)
    check_dload(t, 1, addr, tensor, 3, row_first=0, row_last=9, col_first=0, col_last=33,
                frame_row=-1, frame_col=-1, buf_bank=0, buf_log2=2)
    check_dload(t, 2, addr, tensor, 3, row_first=8, row_last=19, col_first=31, col_last=49,
                frame_row=8, frame_col=31, buf_bank=4, buf_log2=1)
    # one channel in one byte: sixteen pixels a beat, rows that start in the middle of a beat
    addr = 0x200000
    tensor = place_dense(t, addr, 12, 100, 1, 1, 103, 0.5)
    t.say("dense_desc", 103, 1, 1)
    check_dload(t, 3, addr, tensor, 1, row_first=1, row_last=11, col_first=5, col_last=99,
                frame_row=0, frame_col=3, buf_bank=8, buf_log2=3)
    # a pixel of two beats, channels 0 to 19 of 32
    addr = 0x300000
    tensor = place_dense(t, addr, 6, 9, 20, 32, 9 * 32, 0.5)
    t.say("dense_desc", 9 * 32, 32, 20)
    check_dload(t, 4, addr, tensor, 20, row_first=0, row_last=5, col_first=0, col_last=8,
                frame_row=0, frame_col=0, buf_bank=16, buf_log2=0)


def test_dense_zero(t):
    t.say("latency", 10, 40)
    addr = 0x100000
    tensor = place_dense(t, addr, 8, 32, 3, 4, 128, 0.0)
    t.say("dense_desc", 128, 4, 3)
    events = check_dload(t, 1, addr, tensor, 3, row_first=0, row_last=7, col_first=0, col_last=31,
                         frame_row=0, frame_col=0, buf_bank=0, buf_log2=0)
    assert not events
    # an empty window loads nothing and still completes
    t.say("dload", 2, addr, 5, 4, 0, 31, 0, 0, 0, 0)
    t.say("wait")
    t.say("expect_done", 2, 0, 0)
    t.say("expect_no_error")


def test_dense_rate(t):
    t.say("latency", 250, 250)
    addr = 0x100000
    tensor = place_dense(t, addr, 32, 128, 3, 4, 512, 0.1)
    t.say("dense_desc", 512, 4, 3)
    t.say("ingest_begin")
    check_dload(t, 1, addr, tensor, 3, row_first=0, row_last=31, col_first=0, col_last=127,
                frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    t.say("ingest_end", 850)


def test_dense_stop_held(t):
    # A dense load is stopped while a beat waits for ingest, whose banks stay busy. The load completes with
    # the error flag at once, and the beat stays offered until the flush, because ingest takes nothing more
    # once its staging is full. Ingest writes the two words it offered to its banks before the stop.
    t.say("latency", 10, 40)
    t.say("evt_stall", 100)
    addr = 0x100000
    tensor = place_dense(t, addr, 16, 64, 4, 4, 256, 1.0)
    t.say("dense_desc", 256, 4, 4)
    events, words = dload(t, 1, addr, tensor, 4, row_first=0, row_last=15, col_first=0, col_last=63,
                          frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    assert len(words) > 2
    t.say("hold", 1000)
    t.say("expect_waiting", "dense")
    t.say("stop", 1)
    t.say("hold", 50)
    t.say("expect_waiting", "dense")
    t.say("evt_stall", 0)
    t.say("wait")
    t.say("expect_done", 1, "x", 1)
    t.say("hold", 50)
    t.say("expect_waiting", "dense")
    t.expect_file("evt", words[:2])
    t.say("flush")
    t.say("stop", 0)
    t.say("clear")
    check_dload(t, 2, addr, tensor, 4, row_first=2, row_last=5, col_first=0, col_last=63,
                frame_row=2, frame_col=0, buf_bank=0, buf_log2=3)
    t.say("expect_no_error")


def test_dense_overflow(t):
    t.say("latency", 10, 50)
    addr = 0x100000
    tensor = place_dense(t, addr, 32, 64, 4, 4, 256, 1.0)
    t.say("dense_desc", 256, 4, 4)
    events, _ = dload(t, 1, addr, tensor, 4, row_first=0, row_last=31, col_first=0, col_last=63,
                      frame_row=0, frame_col=0, buf_bank=2, buf_log2=0)
    assert len(events) > EVT_DEPTH * EVT_PER_WORD
    t.say("wait")
    t.say("expect_error", ERR_IBUF_OVERFLOW, CHAN_NONE, 0)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear")
    check_dload(t, 2, addr, tensor, 4, row_first=0, row_last=3, col_first=0, col_last=63,
                frame_row=0, frame_col=0, buf_bank=2, buf_log2=0)
    t.say("expect_no_error")


def test_dense_error(t):
    t.say("latency", 40, 120)
    t.say("evt_stall", 30)
    addr = 0x100000
    tensor = place_dense(t, addr, 16, 64, 3, 4, 256, 0.5)
    t.say("dense_desc", 256, 4, 3)
    dload(t, 1, addr, tensor, 3, row_first=0, row_last=15, col_first=0, col_last=63,
          frame_row=0, frame_col=0, buf_bank=0, buf_log2=3)
    # DECERR in the second burst of row 9
    t.say("decerr", addr + 9 * 256 + 0x100, addr + 9 * 256 + 0x10F)
    t.say("wait")
    t.say("expect_error", ERR_AXI_DECERR, CHAN_DENSE_RD, addr + 9 * 256 + 0x100)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear_errors")
    t.say("clear")
    check_dload(t, 2, addr, tensor, 3, row_first=6, row_last=11, col_first=10, col_last=40,
                frame_row=5, frame_col=9, buf_bank=0, buf_log2=3)
    t.say("expect_no_error")


def vector_beats(data):
    beats = []
    for i in range(0, len(data), BEAT):
        chunk = data[i:i + BEAT]
        beats.append((int.from_bytes(chunk + bytes(BEAT - len(chunk)), "little"), (1 << len(chunk)) - 1))
    return beats


def dstore(t, tag, addr, data):
    beats = vector_beats(data)
    t.say("vector", len(beats))
    for value, strb in beats:
        t.say(f"{value:x}", f"{strb:x}")
    t.say("dstore", tag, addr, len(data))


def expect_lines(t, lo, hi, image):
    rows = []
    for line in range(lo & ~0xF, (hi + 15) & ~0xF, BEAT):
        rows.append((line, int.from_bytes(image.read(line, BEAT), "little")))
    t.expect_file("mem", rows)


def test_dense_store(t):
    t.say("latency", 20, 60)
    # the region is filled first, so that bytes past a partial beat must keep their value
    for addr, size in ((0x100000, 1280), (0x200F80, 37), (0x300000, 4096)):
        t.mem.write(addr, t.rng.integers(0, 256, size=size + 64, dtype=np.uint8).tobytes())
    image = Memory()
    image.lines = {k: bytearray(v) for k, v in t.mem.lines.items()}
    tag = 1
    for addr, size in ((0x100000, 1280), (0x200F80, 37), (0x300000, 4096)):
        data = t.rng.integers(-128, 128, size=size).astype(np.int8).tobytes()
        data = bytes(b if i % 3 else 0 for i, b in enumerate(data))
        dstore(t, tag, addr, data)
        image.write(addr, data)
        t.say("wait")
        t.say("bwait")
        t.say("expect_done", tag, 0, 0)
        expect_lines(t, addr, addr + size + 64, image)
        tag += 1
    t.say("expect_no_error")


def test_dense_store_error(t):
    t.say("latency", 20, 60)
    addr = 0x100000
    data = t.rng.integers(1, 128, size=1280).astype(np.int8).tobytes()
    # SLVERR on the third burst's response
    t.say("write_error", addr + 0x200, addr + 0x20F, 0)
    dstore(t, 1, addr, data)
    t.say("wait")
    t.say("expect_error", ERR_AXI_SLVERR, CHAN_DENSE_WR, addr + 0x200)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear_errors")
    image = Memory()
    image.lines = {k: bytearray(v) for k, v in t.mem.lines.items()}
    second = t.rng.integers(-128, 128, size=300).astype(np.int8).tobytes()
    dstore(t, 2, 0x400000, second)
    image.write(0x400000, second)
    t.say("wait")
    t.say("bwait")
    t.say("expect_done", 2, 0, 0)
    expect_lines(t, 0x400000, 0x400000 + 300, image)
    t.say("expect_no_error")


def test_dense_store_stop(t):
    t.say("latency", 20, 60)
    addr = 0x200F80
    data = t.rng.integers(1, 128, size=1280).astype(np.int8).tobytes()
    # the first burst ends at the page boundary
    first_beats = min(16, (len(data) + BEAT - 1) // BEAT, (0x1000 - (addr & 0xFFF)) // BEAT)
    t.say("aw_stall", 100)
    t.say("count_writes")
    dstore(t, 1, addr, data)
    t.say("await_aw")
    t.say("stop", 1)
    t.say("expect_aw_held", 20, addr, first_beats - 1)
    t.say("aw_stall", 0)
    t.say("wait")
    t.say("bwait")
    t.say("expect_done", 1, "x", 1)
    t.say("expect_writes", 1, first_beats, 1)
    t.say("expect_drained")
    t.say("stop", 0)
    t.say("flush")
    image = Memory()
    image.lines = {k: bytearray(v) for k, v in t.mem.lines.items()}
    second = t.rng.integers(-128, 128, size=300).astype(np.int8).tobytes()
    dstore(t, 2, 0x400000, second)
    image.write(0x400000, second)
    t.say("wait")
    t.say("bwait")
    t.say("expect_done", 2, 0, 0)
    expect_lines(t, 0x400000, 0x400000 + 300, image)
    t.say("expect_no_error")


def test_dense_store_starved(t):
    t.say("latency", 20, 60)
    addr = 0x100000
    t.mem.write(addr, t.rng.integers(0, 256, size=1280, dtype=np.uint8).tobytes())
    image = Memory()
    image.lines = {k: bytearray(v) for k, v in t.mem.lines.items()}
    data = t.rng.integers(1, 128, size=1280).astype(np.int8).tobytes()
    # The producer stops after three beats while the addresses of later bursts are out, so the
    # store ends those bursts itself and nothing past the third beat changes in memory.
    sent = 3
    beats = vector_beats(data)[:sent]
    t.say("w_stall", 50)
    t.say("count_writes")
    t.say("vector", len(beats))
    for value, strb in beats:
        t.say(f"{value:x}", f"{strb:x}")
    t.say("dstore", 1, addr, len(data))
    image.write(addr, data[:sent * BEAT])
    t.say("hold", 200)
    t.say("stop", 1)
    t.say("wait")
    t.say("bwait")
    t.say("expect_done", 1, "x", 1)
    t.say("expect_writes_whole")
    t.say("expect_drained")
    t.say("stop", 0)
    t.say("flush")
    expect_lines(t, addr, addr + len(data), image)
    t.say("w_stall", 30)
    second = t.rng.integers(-128, 128, size=300).astype(np.int8).tobytes()
    dstore(t, 2, 0x400000, second)
    image.write(0x400000, second)
    t.say("wait")
    t.say("bwait")
    t.say("expect_done", 2, 0, 0)
    expect_lines(t, 0x400000, 0x400000 + 300, image)
    t.say("expect_no_error")


# DEPTHWISE LOADS
DW_BANKS = 16
DW_HALF_WORDS = EVT_DEPTH // 2
DW_BANK_LIMIT = DW_HALF_WORDS * EVT_PER_WORD
DW_SLICE_CHANS = 576
DW_MAX_SLICES = 8


def dw_banks(events):
    """Events of each per-PE bank in load order."""
    banks = [[] for _ in range(DW_BANKS)]
    for e in events:
        banks[((e >> 12) & 0xFFF) % DW_BANKS].append(e)
    return banks


def dw_regions(events, slices):
    """Events of each region of each per-PE bank in load order: channel c goes to region c div 576."""
    regions = [[[] for _ in range(slices)] for _ in range(DW_BANKS)]
    for e in events:
        chan = (e >> 12) & 0xFFF
        regions[chan % DW_BANKS][chan // DW_SLICE_CHANS].append(e)
    return regions


def dw_words(events, half, slices=1):
    """Bank words of a depthwise tile: each region dense from its first word, region r of S at word
    r floor(128 / S) of the half."""
    words = []
    region_words = DW_HALF_WORDS // slices
    for bank, groups in enumerate(dw_regions(events, slices)):
        for region, group in enumerate(groups):
            assert len(group) <= region_words * EVT_PER_WORD
            for i in range(0, len(group), EVT_PER_WORD):
                value = sum(e << (32 * k) for k, e in enumerate(group[i:i + EVT_PER_WORD]))
                words.append((bank, half * DW_HALF_WORDS + region * region_words + i // EVT_PER_WORD, value))
    return words


def region_counts(events, slices):
    """Words of every region of every bank, in the order of the loader's progress counts."""
    counts = []
    for groups in dw_regions(events, slices):
        counts += [(len(groups[r]) + EVT_PER_WORD - 1) // EVT_PER_WORD if r < slices else 0
                   for r in range(DW_MAX_SLICES)]
    return counts


def dw_load(t, tag, lst, half, **kw):
    events, _ = t.eload(tag, lst, buf_bank=half, buf_log2=0, **kw)
    return events, [len(group) for group in dw_banks(events)]


def check_dw(t, tag, lst, half, slices=1, **kw):
    events, counts = dw_load(t, tag, lst, half, **kw)
    t.say("wait")
    t.say("expect_done", tag, len(events), 0)
    t.say("expect_region_words", half, *region_counts(events, slices))
    t.expect_file("pe", dw_words(events, half, slices))
    t.say("clear")
    return counts


def fill_bank(t, lst, bank, density):
    """Raises the density of the channels of one bank, so that its list is much longer than the others."""
    for key, values in lst.values.items():
        chans = [c for c in range(values.shape[1]) if (key[1] * lst.slice_chans + c) % DW_BANKS == bank]
        present = t.rng.random((values.shape[0], len(chans))) < density
        codes = t.rng.integers(1, 256, size=present.shape)
        values[:, chans] = np.where(present, codes, 0).astype(np.uint8)


def dw_list(t, chans, density, rows, width=32, strip_w=None, band=0, chan_major=False):
    return EventList(t.rng, width=width, strip_w=strip_w or width, band=band, slices=1, slice_chans=chans,
                     rows=rows, density=density, chan_major=chan_major)


def test_dw_channels(t):
    t.say("dw", 1)
    t.say("latency", 30, 120)
    t.say("rgap", 10)
    t.say("pe_stall", 20)
    region = 0x100000
    tag = 1
    for chans, chan_major in ((16, False), (32, False), (64, False), (32, True)):
        t.say("chan_major", int(chan_major))
        lst = dw_list(t, chans, 0.5, rows=6, width=30, strip_w=10, band=1, chan_major=chan_major)
        table = region + 0x800
        region = lst.place(t.mem, region + 0x1000, table)
        region = (region + 0xFFF) & ~0xFFF
        for strip in range(lst.strips):
            counts = check_dw(t, tag, lst, tag % 2, row_first=1, row_last=5, strip_first=strip, join=1,
                              left=1, right=1, frame_row=1, frame_col=strip * 10 - 1)
            assert min(counts) > 0
            tag += 1
    t.say("expect_no_error")


def test_dw_skew(t):
    t.say("dw", 1)
    t.say("latency", 20, 90)
    t.say("pe_stall", 30)
    lst = dw_list(t, 64, 0.1, rows=8, width=24)
    fill_bank(t, lst, 5, 1.0)
    lst.place(t.mem, 0x200000, 0x1FF000)
    counts = check_dw(t, 1, lst, 0, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0,
                      frame_row=0, frame_col=0)
    assert counts[5] > 4 * max(c for b, c in enumerate(counts) if b != 5)
    # a bank filled to its limit exactly
    lst = dw_list(t, 16, 0.3, rows=8, width=128)
    fill_bank(t, lst, 11, 1.0)
    lst.place(t.mem, 0x300000, 0x2FF000)
    counts = check_dw(t, 2, lst, 1, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0,
                      frame_row=0, frame_col=0)
    assert counts[11] == DW_BANK_LIMIT
    t.say("expect_no_error")


def test_dw_overflow(t):
    t.say("dw", 1)
    t.say("latency", 10, 50)
    t.say("pe_stall", 10)
    lst = dw_list(t, 32, 0.05, rows=9, width=128)
    fill_bank(t, lst, 3, 1.0)
    lst.place(t.mem, 0x400000, 0x3FF000)
    events, counts = dw_load(t, 1, lst, 0, row_first=0, row_last=8, strip_first=0, join=1, left=0, right=0,
                             frame_row=0, frame_col=0)
    assert counts[3] > DW_BANK_LIMIT and sorted(counts)[-2] <= DW_BANK_LIMIT
    t.say("wait")
    t.say("expect_error", ERR_IBUF_OVERFLOW, CHAN_NONE, 0)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear")
    check_dw(t, 2, lst, 1, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
             frame_row=0, frame_col=0)
    t.say("expect_no_error")


def test_dw_error(t):
    t.say("dw", 1)
    t.say("latency", 40, 120)
    t.say("rgap", 5)
    t.say("pe_stall", 30)
    lst = dw_list(t, 64, 0.5, rows=10, width=24)
    lst.place(t.mem, 0x500000, 0x4FF000)
    dw_load(t, 1, lst, 0, row_first=0, row_last=9, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0)
    # SLVERR on the first beat of row 6, which starts a segment and so its first burst
    start = lst.tiles[(0, 0, 6)][0]
    t.say("slverr", start, start + 0xF)
    t.say("wait")
    t.say("expect_error", ERR_AXI_SLVERR, CHAN_EVT_RD, start)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear_errors")
    t.say("clear")
    check_dw(t, 2, lst, 1, row_first=2, row_last=8, strip_first=0, join=1, left=0, right=0,
             frame_row=2, frame_col=0)
    # a non-depthwise load after the depthwise ones still fills the interleaved buffer
    t.say("dw", 0)
    check_eload(t, 3, lst, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
                frame_row=0, frame_col=0, buf_bank=8, buf_log2=3)
    t.say("expect_no_error")


def test_dw_rate(t):
    # 64 channels at half density, 14 rows of 32 columns: about 900 events a bank and 1,400 beats. At a
    # latency of 40 cycles the 16 bursts in flight cover the round trip, so the loader alone sets the rate.
    t.say("dw", 1)
    t.say("latency", 40, 40)
    lst = dw_list(t, 64, 0.5, rows=14, width=32)
    lst.place(t.mem, 0x600000, 0x5FF000)
    t.say("pkt_rate_begin")
    check_dw(t, 1, lst, 0, row_first=0, row_last=13, strip_first=0, join=1, left=0, right=0,
             frame_row=0, frame_col=0)
    t.say("pkt_rate_end", 950)


def fill_region(t, lst, bank, region, count):
    """Gives one region of one bank exactly count events over the whole list, in list order."""
    left = count
    for key in sorted(lst.values):
        values = lst.values[key]
        for col in range(values.shape[0]):
            for c in range(values.shape[1]):
                chan = key[1] * lst.slice_chans + c
                if chan % DW_BANKS == bank and chan // DW_SLICE_CHANS == region:
                    values[col, c] = t.rng.integers(1, 256) if left > 0 else 0
                    left -= values[col, c] != 0
    assert left <= 0


def test_dw_regions(t):
    # Layers of 2, 3, 5 and 8 slices. The events of a position cross the slices, so every bank
    # switches regions within a beat, and each region must keep its own partial word.
    t.say("dw", 1)
    t.say("latency", 20, 90)
    t.say("rgap", 5)
    t.say("pe_stall", 20)
    region = 0x100000
    tag = 1
    for chans, width, rows, density, chan_major in ((1000, 6, 3, 0.3, False), (1500, 5, 4, 0.25, False),
                                                    (2600, 4, 2, 0.2, True), (4096, 3, 2, 0.2, False)):
        slices = (chans + DW_SLICE_CHANS - 1) // DW_SLICE_CHANS
        t.say("out_c", chans)
        t.say("chan_major", int(chan_major))
        lst = dw_list(t, chans, density, rows=rows, width=width, chan_major=chan_major)
        table = region + 0x800
        region = lst.place(t.mem, region + 0x1000, table)
        region = (region + 0xFFF) & ~0xFFF
        events = lst.load(0, rows - 1, 0, 1, 0, 0, 0, 0)
        assert sum(len(g) > EVT_PER_WORD for g in dw_regions(events, slices)[3]) >= slices - 1
        check_dw(t, tag, lst, tag % 2, slices=slices, row_first=0, row_last=rows - 1, strip_first=0, join=1,
                 left=0, right=0, frame_row=0, frame_col=0)
        tag += 1
    t.say("expect_no_error")


def test_dw_region_full(t):
    # One region of a three-slice layer filled to its limit of 8 x 42 events exactly, the
    # regions on either side of it partly.
    t.say("dw", 1)
    t.say("latency", 10, 60)
    t.say("pe_stall", 10)
    t.say("out_c", 1500)
    lst = dw_list(t, 1500, 0.05, rows=4, width=12)
    fill_region(t, lst, 6, 1, 8 * 42)
    lst.place(t.mem, 0x200000, 0x1FF000)
    events = lst.load(0, 3, 0, 1, 0, 0, 0, 0)
    assert len(dw_regions(events, 3)[6][1]) == 8 * 42
    check_dw(t, 1, lst, 1, slices=3, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
             frame_row=0, frame_col=0)
    t.say("expect_no_error")


def test_dw_region_overflow(t):
    # One event over the limit of one region of a three-slice layer stops the tile, although its
    # bank holds far fewer than 1,024 events. A clean tile of the same layer follows the flush.
    t.say("dw", 1)
    t.say("latency", 10, 60)
    t.say("pe_stall", 10)
    t.say("out_c", 1500)
    lst = dw_list(t, 1500, 0.05, rows=4, width=12)
    fill_region(t, lst, 9, 2, 8 * 42 + 1)
    lst.place(t.mem, 0x300000, 0x2FF000)
    events, counts = dw_load(t, 1, lst, 0, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
                             frame_row=0, frame_col=0)
    regions = dw_regions(events, 3)
    assert len(regions[9][2]) == 8 * 42 + 1 and counts[9] < DW_BANK_LIMIT
    assert all(len(g) <= 8 * 42 for b, groups in enumerate(regions) for r, g in enumerate(groups) if (b, r) != (9, 2))
    t.say("wait")
    t.say("expect_error", ERR_IBUF_OVERFLOW, CHAN_NONE, 0)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear")
    # the region's events all lie in rows 0 and 1
    check_dw(t, 2, lst, 1, slices=3, row_first=2, row_last=3, strip_first=0, join=1, left=0, right=0,
             frame_row=2, frame_col=0)
    t.say("expect_no_error")


# TWO JOBS IN FLIGHT
def test_two_tiles(t):
    # Two input tiles of a 1x1 layer offered back to back at a latency of 200 cycles. Both jobs are taken at
    # once, so the second tile's pointer entries and packets are read while the first one's stream. The buffer
    # writes take about 850 cycles at 8 events a cycle, and the two loads end within 1,450 cycles, where one
    # load after the other needs two more round trips of about 420 cycles.
    t.say("latency", 200, 200)
    lst = EventList(t.rng, width=56, strip_w=28, band=0, slices=1, slice_chans=64, rows=8, density=0.5,
                    chan_major=False)
    lst.place(t.mem, 0x100000, 0x0FF000)
    t.say("rate_begin")
    first, first_words = t.eload(1, lst, row_first=0, row_last=2, strip_first=1, join=1, left=0, right=0,
                                 frame_row=0, frame_col=28, buf_bank=0, buf_log2=2)
    second, second_words = t.eload(2, lst, row_first=3, row_last=6, strip_first=0, join=1, left=0, right=0,
                                   frame_row=2, frame_col=-1, buf_bank=4, buf_log2=2)
    t.say("hold", 20)
    t.say("expect_queued", 0)
    t.say("wait")
    t.say("time_end", 1450)
    t.say("expect_done", 1, len(first), 0)
    t.say("expect_done", 2, len(second), 0)
    t.expect_file("evt", first_words + second_words)
    t.say("expect_no_error")


def test_dw_two_tiles(t):
    # Two tiles of the depthwise target layer (64 channels at half density, 56 columns) back to back, one in
    # each half, with different frames. The packet beats of both stream at 850 per mille or more, where one
    # load after the other leaves a gap of two round trips (about 700 per mille).
    t.say("dw", 1)
    t.say("latency", 150, 250)
    t.say("pe_stall", 10)
    lst = dw_list(t, 64, 0.5, rows=8, width=56)
    lst.place(t.mem, 0x200000, 0x1FF000)
    t.say("pkt_rate_begin")
    first, first_counts = dw_load(t, 1, lst, 0, row_first=0, row_last=2, strip_first=0, join=1, left=0,
                                  right=0, frame_row=0, frame_col=0)
    second, second_counts = dw_load(t, 2, lst, 1, row_first=3, row_last=6, strip_first=0, join=1, left=0,
                                    right=0, frame_row=2, frame_col=-1)
    t.say("hold", 20)
    t.say("expect_queued", 0)
    t.say("wait")
    t.say("pkt_rate_end", 850)
    t.say("expect_done", 1, len(first), 0)
    t.say("expect_done", 2, len(second), 0)
    t.say("expect_region_words", 0, *region_counts(first, 1))
    t.say("expect_region_words", 1, *region_counts(second, 1))
    t.expect_file("pe", dw_words(first, 0) + dw_words(second, 1))
    t.say("clear")
    # a third tile into the first half once both are done
    check_dw(t, 3, lst, 0, row_first=5, row_last=7, strip_first=0, join=1, left=0, right=0,
             frame_row=5, frame_col=0)
    t.say("expect_no_error")


def test_dw_two_error(t):
    # SLVERR in the first tile's packets while the second tile is taken: both complete with the error flag,
    # the reads drain, and a clean tile follows the flush.
    t.say("dw", 1)
    t.say("latency", 40, 120)
    t.say("pe_stall", 20)
    lst = dw_list(t, 64, 0.5, rows=10, width=24)
    lst.place(t.mem, 0x300000, 0x2FF000)
    dw_load(t, 1, lst, 0, row_first=0, row_last=5, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0)
    dw_load(t, 2, lst, 1, row_first=6, row_last=9, strip_first=0, join=1, left=0, right=0,
            frame_row=6, frame_col=0)
    start = lst.tiles[(0, 0, 4)][0]
    t.say("slverr", start, start + 0xF)
    t.say("wait")
    t.say("expect_queued", 0)
    t.say("expect_error", ERR_AXI_SLVERR, CHAN_EVT_RD, start)
    t.say("expect_done", 1, "x", 1)
    t.say("expect_done", 2, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear_errors")
    t.say("clear")
    check_dw(t, 3, lst, 1, row_first=6, row_last=9, strip_first=0, join=1, left=0, right=0,
             frame_row=6, frame_col=0)
    t.say("expect_no_error")


def test_dw_two_overflow(t):
    # The second of two tiles overflows a bank. The first completes whole, because the second one's writes
    # start only after it, and the second stops the layer with the overflow.
    t.say("dw", 1)
    t.say("latency", 10, 60)
    t.say("pe_stall", 10)
    lst = dw_list(t, 32, 0.05, rows=12, width=128)
    fill_bank(t, lst, 9, 1.0)
    lst.place(t.mem, 0x400000, 0x3FF000)
    first, first_counts = dw_load(t, 1, lst, 0, row_first=0, row_last=2, strip_first=0, join=1, left=0,
                                  right=0, frame_row=0, frame_col=0)
    second, second_counts = dw_load(t, 2, lst, 1, row_first=3, row_last=11, strip_first=0, join=1,
                                    left=0, right=0, frame_row=3, frame_col=0)
    assert max(first_counts) <= DW_BANK_LIMIT and second_counts[9] > DW_BANK_LIMIT
    t.say("wait")
    t.say("expect_error", ERR_IBUF_OVERFLOW, CHAN_NONE, 0)
    t.say("expect_done", 1, len(first), 0)
    t.say("expect_region_words", 0, *region_counts(first, 1))
    t.say("expect_done", 2, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear")
    check_dw(t, 3, lst, 1, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
             frame_row=0, frame_col=0)
    t.say("expect_no_error")


def test_dw_two_reset(t):
    # Reset with two tiles in flight, then two more back to back from the first cycle after it.
    t.say("dw", 1)
    t.say("latency", 60, 160)
    t.say("pe_stall", 20)
    lst = dw_list(t, 64, 0.5, rows=8, width=40)
    lst.place(t.mem, 0x500000, 0x4FF000)
    dw_load(t, 1, lst, 0, row_first=0, row_last=3, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0)
    dw_load(t, 2, lst, 1, row_first=4, row_last=7, strip_first=0, join=1, left=0, right=0,
            frame_row=4, frame_col=0)
    t.say("hold", 400)
    t.say("reset", 3)
    first, first_counts = dw_load(t, 3, lst, 1, row_first=1, row_last=4, strip_first=0, join=1, left=0,
                                  right=0, frame_row=1, frame_col=3)
    second, second_counts = dw_load(t, 4, lst, 0, row_first=5, row_last=7, strip_first=0, join=1, left=0,
                                    right=0, frame_row=5, frame_col=0)
    t.say("wait")
    t.say("expect_done", 3, len(first), 0)
    t.say("expect_done", 4, len(second), 0)
    t.say("expect_region_words", 1, *region_counts(first, 1))
    t.say("expect_region_words", 0, *region_counts(second, 1))
    t.expect_file("pe", dw_words(first, 1) + dw_words(second, 0))
    t.say("expect_no_error")


def test_dw_stop_plain(t):
    # A depthwise tile is stopped while every per-PE bank is held, with words waiting in the scatter. A
    # plain tile taken once stop is released and then stopped in turn must end at once, because it writes
    # none of the depthwise tile's words.
    t.say("dw", 1)
    t.say("latency", 10, 40)
    t.say("pe_stall", 100)
    lst = dw_list(t, 64, 0.5, rows=8, width=32)
    lst.place(t.mem, 0x600000, 0x5FF000)
    dw_load(t, 1, lst, 0, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0)
    t.say("hold", 1000)
    t.say("stop", 1)
    t.say("pe_stall", 0)
    t.say("wait")
    t.say("expect_done", 1, "x", 1)
    t.say("pe_stall", 100)
    t.say("hold", 4)
    t.say("stop", 0)
    t.say("dw", 0)
    t.eload(2, lst, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0, frame_row=0,
            frame_col=0, buf_bank=0, buf_log2=2)
    t.say("hold", 20)
    t.say("expect_queued", 0)
    t.say("stop", 1)
    t.say("hold", 20)
    t.say("expect_done", 2, "x", 1)
    t.say("pe_stall", 0)
    t.say("wait")
    # the command processor keeps stop asserted into its flush
    t.say("flush")
    t.say("stop", 0)
    t.say("clear")
    t.say("dw", 1)
    check_dw(t, 3, lst, 1, row_first=2, row_last=5, strip_first=0, join=1, left=0, right=0,
             frame_row=2, frame_col=0)
    t.say("expect_no_error")


def test_dw_stop_release(t):
    # A depthwise tile is stopped while every per-PE bank is held, with a word waiting for each bank and
    # more staged behind them. The waiting words are written and the tile completes with the error flag.
    # Stop then falls before the flush, and no bank may be written after that completion, because the
    # stop dropped the staged words. Stop rises again for the flush, as the command processor keeps it.
    t.say("dw", 1)
    t.say("latency", 10, 40)
    t.say("pe_stall", 100)
    lst = dw_list(t, 64, 0.5, rows=8, width=32)
    lst.place(t.mem, 0x600000, 0x5FF000)
    dw_load(t, 1, lst, 0, row_first=0, row_last=7, strip_first=0, join=1, left=0, right=0,
            frame_row=0, frame_col=0)
    t.say("hold", 1000)
    t.say("stop", 1)
    t.say("pe_stall", 0)
    t.say("wait")
    t.say("expect_done", 1, "x", 1)
    t.say("clear")
    t.say("stop", 0)
    t.say("hold", 200)
    t.expect_file("pe", [])
    t.say("stop", 1)
    t.say("wait")
    t.say("flush")
    t.say("stop", 0)
    t.say("clear")
    check_dw(t, 2, lst, 1, row_first=2, row_last=5, strip_first=0, join=1, left=0, right=0,
             frame_row=2, frame_col=0)
    t.say("expect_no_error")


def test_ahead(t):
    # Four tiles of one strip back to back, each in its own buffer banks. A tile taken behind another
    # reads the entries of the rows after its own, and the tiles after it take theirs from there, so no
    # entry of the table is read twice.
    t.say("latency", 60, 160)
    lst = EventList(t.rng, width=28, strip_w=28, band=0, slices=1, slice_chans=64, rows=16, density=0.4,
                    chan_major=False)
    lst.place(t.mem, 0x100000, 0x0FF000)
    t.say("clear_counters")
    loads = []
    for tag, first in ((1, 0), (2, 3), (3, 6), (4, 9)):
        loads.append(t.eload(tag, lst, row_first=first, row_last=first + 2, strip_first=0, join=1, left=0,
                             right=0, frame_row=first, frame_col=tag - 2, buf_bank=4 * tag, buf_log2=2))
    t.say("wait")
    t.say("expect_ptr_bytes", 16 * lst.rows)
    for tag, (events, _) in enumerate(loads, start=1):
        t.say("expect_done", tag, len(events), 0)
    t.expect_file("evt", [word for _, words in loads for word in words])
    t.say("clear")

    # A command fetched with no job in flight drops the entries read ahead: the table is rewritten, as for
    # a later layer, so that rows 12 to 14 point to the storage tiles of another list, and the next tile
    # loads those.
    other = EventList(t.rng, width=28, strip_w=28, band=0, slices=1, slice_chans=64, rows=16, density=0.4,
                      chan_major=False)
    other.place(t.mem, 0x300000, 0x2FF000)
    for row in range(12, 15):
        index = 1 + row
        entry = int.from_bytes(t.mem.read(other.table + 16 * index, 16), "little")
        t.say("poke", lst.table + 16 * index, entry >> 64, entry & ((1 << 64) - 1))
    t.fetch(6, 0x10000, 2)
    t.eload(5, lst, row_first=12, row_last=14, strip_first=0, join=1, left=0, right=0, frame_row=12,
            frame_col=0, buf_bank=0, buf_log2=2)
    expected = other.load(12, 14, 0, 1, 0, 0, 12, 0)
    t.say("wait")
    t.say("expect_done", 5, len(expected), 0)
    t.say("expect_done", 6, 0, 0)
    t.expect_file("evt", buffer_words(expected, 0, 2))
    t.say("expect_no_error")


def test_dw_ring(t):
    # Two strips of 20 rows with a band each, loaded as the depthwise tiles of a layer: five rows a tile,
    # every tile of a strip taken behind the one before, and the second strip only once the first has
    # completed. The first tile reads its own entries and the rest of its strip's, the second the first
    # chunk of the next strip, and the last tile of that strip runs on from one half into the other. No
    # entry is read twice, and every tile is checked as it completes, before the tile two behind it
    # writes its half.
    t.say("dw", 1)
    t.say("latency", 60, 200)
    t.say("pe_stall", 10)
    lst = dw_list(t, 64, 0.3, rows=20, width=40, strip_w=20, band=2)
    lst.place(t.mem, 0x700000, 0x6FF000)
    t.say("clear_counters")
    tag = 1
    for strip in range(2):
        loads = []
        for first in range(0, 20, 5):
            events, _ = dw_load(t, tag, lst, tag % 2, row_first=first, row_last=first + 4, strip_first=strip,
                                join=1, left=1, right=1, frame_row=first, frame_col=strip * 20 - 1)
            loads.append((tag, events))
            tag += 1
        for done, events in loads:
            t.say("wait_tag", done)
            t.say("expect_done", done, len(events), 0)
            t.expect_half(done % 2, dw_words(events, done % 2))
        t.say("wait")
    t.say("expect_ptr_bytes", 16 * 2 * 2 * lst.rows)
    t.say("clear")

    # SLVERR on an entry that only the chunk read ahead holds: the layer fails, the reads drain, and after
    # the flush a tile of those rows reads its entries again.
    first_entry = lst.table + 16 * (1 + 5)
    t.say("slverr", lst.table + 16 * (1 + 10), lst.table + 16 * (1 + 10) + 0xF)
    dw_load(t, 9, lst, 0, row_first=0, row_last=4, strip_first=0, join=1, left=1, right=1, frame_row=0,
            frame_col=-1)
    t.say("wait")
    t.say("expect_error", ERR_AXI_SLVERR, CHAN_PTR_RD, first_entry)
    t.say("expect_done", 9, "x", 1)
    t.say("expect_drained")
    t.say("flush")
    t.say("clear_errors")
    t.say("clear")
    check_dw(t, 10, lst, 1, row_first=8, row_last=12, strip_first=0, join=1, left=1, right=1, frame_row=8,
             frame_col=-1)
    t.say("expect_no_error")


TESTS = {
    "fetch_4k": test_fetch_4k,
    "outstanding": test_outstanding,
    "density_row": lambda t: test_density(t, False),
    "density_chan": lambda t: test_density(t, True),
    "halo": test_halo,
    "slices": test_slices,
    "dr10": test_dr10,
    "multicast": test_multicast,
    "overflow": test_overflow,
    "error": test_error,
    "stop_held": test_stop_held,
    "wgt_stop_held": test_wgt_stop_held,
    "rate": test_rate,
    "reset": test_reset,
    "pw_tile": test_pw_tile,
    "dense_load": test_dense_load,
    "dense_zero": test_dense_zero,
    "dense_rate": test_dense_rate,
    "dense_stop_held": test_dense_stop_held,
    "dense_overflow": test_dense_overflow,
    "dense_error": test_dense_error,
    "dense_store": test_dense_store,
    "dense_store_error": test_dense_store_error,
    "dense_store_stop": test_dense_store_stop,
    "dense_store_starved": test_dense_store_starved,
    "dw_channels": test_dw_channels,
    "dw_skew": test_dw_skew,
    "dw_overflow": test_dw_overflow,
    "dw_error": test_dw_error,
    "dw_rate": test_dw_rate,
    "two_tiles": test_two_tiles,
    "dw_two_tiles": test_dw_two_tiles,
    "dw_two_error": test_dw_two_error,
    "dw_two_overflow": test_dw_two_overflow,
    "dw_two_reset": test_dw_two_reset,
    "dw_stop_plain": test_dw_stop_plain,
    "dw_stop_release": test_dw_stop_release,
    "dw_regions": test_dw_regions,
    "dw_region_full": test_dw_region_full,
    "dw_region_overflow": test_dw_region_overflow,
    "ahead": test_ahead,
    "dw_ring": test_dw_ring,
}


def main():
    parser = argparse.ArgumentParser(description="DMA unit test cases: DRAM images, job scripts, expected results")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--num-pe", type=int, default=16)
    parser.add_argument("tests", nargs="*", default=sorted(TESTS))
    args = parser.parse_args()
    for name in args.tests:
        if name not in TESTS:
            sys.exit(f"unknown test {name}")
        test = Test(args.out, name, args.seed, args.num_pe)
        TESTS[name](test)
        test.finish()


if __name__ == "__main__":
    main()
