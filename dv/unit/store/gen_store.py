#!/usr/bin/env python3
"""Writes the store engine's unit test cases as hex files for $readmemh.

Each case holds the output ring words and storage tile records that fire would produce, the
jobs that carry them, and the DRAM images that the interface specification expects: the output
event region and the tile pointer table. The packets are built here from the specification's
formats, independently of the RTL.
"""

import argparse
import os
import random
from dataclasses import dataclass, field

import numpy as np

EVENTS_PER_WORD = 8
BEAT = 16
RING_BANK_WORDS = 256
MAX_RECORDS = 255

# Expected outcome of a layer
EXPECT_CLEAN = 0
EXPECT_OVERFLOW = 1
EXPECT_EVT_ERROR = 2
EXPECT_PTR_ERROR = 3
EXPECT_STOP = 4
EXPECT_RESET = 5

RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class LayerSpec:
    """Shape and placement of one layer's output list."""

    width: int
    rows: int
    strip_w: int
    channels: int
    slice_ch: int
    tile_h: int
    band: int
    density: float
    out_region: int
    out_ptab: int
    region_bytes: int = 0            # zero: large enough
    ring_bank: int = 0
    ring_log2: int = 0
    ring_start: int = 0
    null_rate: float = 0.0           # null fillers inside ring words
    empty_rows: tuple = ()           # output rows forced empty
    isolated: bool = False           # at most one event per column and channel block
    expect: int = EXPECT_CLEAN
    err_beat: int = 0                # data beat (or table entry) given an error response
    err_resp: int = RESP_SLVERR
    stop_after: int = 0              # W beats before stop or reset
    chan_major: bool = False         # channel-major packets and ring order


@dataclass
class Layer:
    spec: LayerSpec
    strips: int = 0
    slices: int = 0
    jobs: list = field(default_factory=list)
    region: bytearray = field(default_factory=bytearray)
    table: list = field(default_factory=list)
    err_lo: int = 0
    err_hi: int = 0
    err_addr: int = 0


def segment_columns(width, band):
    """Columns of the left band, body and right band of a strip."""
    left = list(range(min(band, width)))
    if width >= 2 * band:
        body = list(range(band, width - band))
        right = list(range(width - band, width))
    else:
        body = []
        right = list(range(len(left), width))
    return left, body, right


def pack_segment(events, col_base):
    """Row-major packets of one segment. events: (col, chan, value) sorted by col, chan."""
    out = bytearray()
    index = 0
    while index < len(events):
        col, chan, _ = events[index]
        block = chan & ~31
        mask = 0
        values = bytearray()
        while index < len(events) and events[index][0] == col and (events[index][1] & ~31) == block:
            mask |= 1 << (events[index][1] - block)
            values.append(events[index][2] & 0xFF)
            index += 1
        header = ((block & 0xFFF) << 12) | ((col_base + col) & 0xFFF)
        out += header.to_bytes(4, "little") + mask.to_bytes(4, "little") + values
        out += bytes(-len(values) % 4)
    return out


def pack_segment_chan_major(events, col_base, seg_first):
    """Channel-major packets of one segment: one channel and a block of 32 columns counted from the
    segment's first column. events: (col, chan, value) sorted by chan, col."""
    out = bytearray()
    index = 0
    while index < len(events):
        col, chan, _ = events[index]
        block = seg_first + (col - seg_first) // 32 * 32
        mask = 0
        values = bytearray()
        while (index < len(events) and events[index][1] == chan
               and seg_first + (events[index][0] - seg_first) // 32 * 32 == block):
            mask |= 1 << (events[index][0] - block)
            values.append(events[index][2] & 0xFF)
            index += 1
        header = ((chan & 0xFFF) << 12) | ((col_base + block) & 0xFFF)
        out += header.to_bytes(4, "little") + mask.to_bytes(4, "little") + values
        out += bytes(-len(values) % 4)
    return out


def ring_words_of(events, rng, null_rate):
    """Scratchpad words of one segment, eight events each, with optional null fillers."""
    slots = []
    for col, chan, value in events:
        while rng.random() < null_rate:
            slots.append(0)
        slots.append(((value & 0xFF) << 24) | ((chan & 0xFFF) << 12) | (col & 0x7F))
    slots += [0] * (-len(slots) % EVENTS_PER_WORD)
    words = []
    for start in range(0, len(slots), EVENTS_PER_WORD):
        word = 0
        for i, event in enumerate(slots[start:start + EVENTS_PER_WORD]):
            word |= event << (32 * i)
        words.append(word)
    return words


def tile_events(spec, rng, strip_cols, chan_lo, chan_hi, row):
    """Nonzero outputs of one storage tile as (col, chan, value), col relative to the strip."""
    if row in spec.empty_rows or spec.density == 0.0:
        return []
    channels = np.arange(chan_lo, chan_hi)
    events = []
    for col in range(strip_cols):
        if spec.isolated:
            blocks = sorted(set(channels & ~31))
            chosen = [int(rng.choice([c for c in channels if (c & ~31) == b])) for b in blocks]
            present = [c for c in chosen if rng.random() < spec.density]
        else:
            draw = np.array([rng.random() for _ in channels])
            present = [int(c) for c, d in zip(channels, draw) if d < spec.density]
        for chan in present:
            value = rng.choice([v for v in range(-128, 128) if v != 0])
            events.append((col, chan, value))
    return events


def build_layer(spec, rng, ring_size, tag_base):
    layer = Layer(spec)
    layer.strips = -(-spec.width // spec.strip_w)
    layer.slices = -(-spec.channels // spec.slice_ch)
    entries = layer.strips * layer.slices * spec.rows + 2
    layer.table = [bytes(BEAT)] * entries
    running = spec.out_region
    tag = tag_base
    for strip in range(layer.strips):
        strip_cols = min(spec.strip_w, spec.width - strip * spec.strip_w)
        col_base = strip * spec.strip_w
        for tile_row in range(0, spec.rows, spec.tile_h):
            for slc in range(layer.slices):
                chan_lo = slc * spec.slice_ch
                chan_hi = min(chan_lo + spec.slice_ch, spec.channels)
                job = {"first": not layer.jobs, "tag": tag & 0xF, "records": [],
                       "data_addr": running, "entries": []}
                if job["first"]:
                    job["entries"] += [spec.out_ptab, spec.out_ptab + BEAT * (entries - 1)]
                tag += 1
                for row in range(tile_row, min(tile_row + spec.tile_h, spec.rows)):
                    events = tile_events(spec, rng, strip_cols, chan_lo, chan_hi, row)
                    packed = []
                    words = []
                    segments = segment_columns(strip_cols, spec.band)
                    firsts = [0, len(segments[0]), len(segments[0]) + len(segments[1])]
                    for cols, first in zip(segments, firsts):
                        seg_events = [e for e in events if e[0] in set(cols)]
                        if spec.chan_major:
                            seg_events.sort(key=lambda e: (e[1], e[0]))
                            packed.append(pack_segment_chan_major(seg_events, col_base, first))
                        else:
                            packed.append(pack_segment(seg_events, col_base))
                        words.append(ring_words_of(seg_events, rng, spec.null_rate))
                    total_words = sum(len(w) for w in words)
                    assert total_words <= ring_size, "a record must fit the ring"
                    data = b"".join(packed)
                    data += bytes(-len(data) % BEAT)
                    index = 1 + (strip * layer.slices + slc) * spec.rows + row
                    entry = (running.to_bytes(8, "little")
                             + (len(packed[0]) // 4).to_bytes(2, "little")
                             + (len(packed[1]) // 4).to_bytes(4, "little")
                             + (len(packed[2]) // 4).to_bytes(2, "little"))
                    layer.table[index] = entry
                    job["entries"].append(spec.out_ptab + BEAT * index)
                    job["records"].append({"row": row, "strip": strip, "slice": slc,
                                           "col_base": col_base, "words": words,
                                           "chan_major": int(spec.chan_major),
                                           "body_first": firsts[1], "right_first": firsts[2]})
                    layer.region += data
                    running += len(data)
                assert len(job["records"]) <= MAX_RECORDS
                job["data_beats"] = (running - job["data_addr"]) // BEAT
                layer.jobs.append(job)
    beats = len(layer.region) // BEAT
    if spec.expect == EXPECT_OVERFLOW:
        assert spec.region_bytes // BEAT < beats, "the overflow case must pass the region end"
        layer.err_addr = spec.out_region + BEAT * (spec.region_bytes // BEAT)
    elif spec.expect == EXPECT_EVT_ERROR:
        layer.err_lo = spec.out_region + BEAT * spec.err_beat
        layer.err_hi = layer.err_lo + BEAT - 1
    elif spec.expect == EXPECT_PTR_ERROR:
        layer.err_lo = spec.out_ptab + BEAT * spec.err_beat
        layer.err_hi = layer.err_lo + BEAT - 1
        layer.err_addr = layer.err_lo
    return layer, tag


# TEST CASES
def cases():
    """Every case as (name, plusargs, layer specs)."""
    base = dict(out_region=0x0010_0000, out_ptab=0x0080_0000)
    return {
        "density_0": ("", [
            LayerSpec(width=20, rows=6, strip_w=20, channels=80, slice_ch=40, tile_h=3, band=1,
                      density=0.0, **base)]),
        "density_3": ("", [
            LayerSpec(width=24, rows=6, strip_w=24, channels=128, slice_ch=128, tile_h=2, band=1,
                      density=0.03, **base)]),
        "density_50": ("+RING_READY=70", [
            LayerSpec(width=16, rows=6, strip_w=16, channels=96, slice_ch=96, tile_h=3, band=2,
                      density=0.5, null_rate=0.05, **base)]),
        "density_100": ("", [
            LayerSpec(width=12, rows=4, strip_w=12, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=1.0, **base)]),
        "bands": ("+SEG_GAP=30", [
            LayerSpec(width=14, rows=3, strip_w=7, channels=40, slice_ch=40, tile_h=3, band=band,
                      density=0.2, out_region=0x0010_0000 + 0x10000 * band,
                      out_ptab=0x0080_0000 + 0x1000 * band, ring_start=100 * band)
            for band in range(4)] + [
            LayerSpec(width=5, rows=2, strip_w=5, channels=40, slice_ch=40, tile_h=2, band=3,
                      density=0.5, out_region=0x0015_0000, out_ptab=0x0085_0000)]),
        "empty_tile": ("", [
            LayerSpec(width=16, rows=8, strip_w=16, channels=64, slice_ch=64, tile_h=4, band=2,
                      density=0.1, empty_rows=(1, 4, 5, 7), **base)]),
        "strips_slices": ("+RING_READY=80 +SEG_GAP=20", [
            LayerSpec(width=30, rows=5, strip_w=16, channels=100, slice_ch=60, tile_h=2, band=1,
                      density=0.25, ring_bank=3, ring_log2=1, ring_start=400, **base)]),
        "cross_4k": ("", [
            LayerSpec(width=24, rows=8, strip_w=24, channels=64, slice_ch=64, tile_h=4, band=0,
                      density=0.6, out_region=0x0010_0F60, out_ptab=0x0080_0FE0)]),
        "outstanding": ("+AXI_WLAT_MIN=350 +AXI_WLAT_MAX=450 +AXI_AW_STALL=20 +AXI_W_STALL=20"
                        " +MIN_OUTSTANDING=16", [
            LayerSpec(width=32, rows=6, strip_w=32, channels=128, slice_ch=128, tile_h=6, band=1,
                      density=0.7, ring_log2=2, **base)]),
        "overflow": ("", [
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.5, region_bytes=0x5a8, expect=EXPECT_OVERFLOW, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.3, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "write_error": ("+AXI_WLAT_MIN=300 +AXI_WLAT_MAX=400 +AXI_W_STALL=60", [
            LayerSpec(width=32, rows=4, strip_w=32, channels=128, slice_ch=128, tile_h=4, band=1,
                      density=0.6, ring_log2=2, expect=EXPECT_EVT_ERROR, err_beat=150,
                      err_resp=RESP_SLVERR, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "pointer_error": ("+AXI_WLAT_MIN=200 +AXI_WLAT_MAX=300 +AXI_W_STALL=60", [
            LayerSpec(width=16, rows=8, strip_w=16, channels=64, slice_ch=64, tile_h=4, band=1,
                      density=0.3, expect=EXPECT_PTR_ERROR, err_beat=5, err_resp=RESP_DECERR,
                      **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "stop": ("+AXI_WLAT_MIN=300 +AXI_WLAT_MAX=400 +AXI_W_STALL=60", [
            LayerSpec(width=32, rows=4, strip_w=32, channels=128, slice_ch=128, tile_h=4, band=1,
                      density=0.5, ring_log2=2, expect=EXPECT_STOP, stop_after=60, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "stop_starved": ("+AXI_WLAT_MIN=300 +AXI_WLAT_MAX=400 +AXI_W_STALL=85 +RING_READY=15", [
            LayerSpec(width=32, rows=4, strip_w=32, channels=128, slice_ch=128, tile_h=4, band=1,
                      density=0.5, ring_log2=2, expect=EXPECT_STOP, stop_after=40, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "reset": ("+AXI_WLAT_MIN=100 +AXI_WLAT_MAX=200 +AXI_W_STALL=30", [
            LayerSpec(width=32, rows=4, strip_w=32, channels=128, slice_ch=128, tile_h=2, band=1,
                      density=0.5, ring_log2=2, expect=EXPECT_RESET, stop_after=90, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "rate": ("+AXI_WLAT_MIN=20 +AXI_WLAT_MAX=40 +MIN_RATE=950", [
            LayerSpec(width=64, rows=2, strip_w=64, channels=256, slice_ch=256, tile_h=2, band=0,
                      density=1.0, isolated=True, ring_log2=3, **base)]),
        "rate_dense": ("+AXI_WLAT_MIN=20 +AXI_WLAT_MAX=40 +MIN_RATE=950", [
            LayerSpec(width=56, rows=3, strip_w=56, channels=160, slice_ch=160, tile_h=3, band=0,
                      density=0.5, ring_log2=3, **base)]),
        "rate_strips": ("+AXI_WLAT_MIN=20 +AXI_WLAT_MAX=40 +MIN_RATE=950", [
            LayerSpec(width=56, rows=6, strip_w=14, channels=160, slice_ch=160, tile_h=6, band=1,
                      density=0.5, ring_log2=3, **base)]),
        "chan_major": ("+RING_READY=80 +SEG_GAP=20", [
            LayerSpec(width=110, rows=3, strip_w=70, channels=100, slice_ch=60, tile_h=2, band=2,
                      density=0.3, null_rate=0.05, ring_log2=2, chan_major=True, **base),
            LayerSpec(width=16, rows=4, strip_w=16, channels=64, slice_ch=64, tile_h=2, band=1,
                      density=0.4, out_region=0x0020_0000, out_ptab=0x0090_0000)]),
        "chan_major_bands": ("", [
            LayerSpec(width=14, rows=3, strip_w=7, channels=40, slice_ch=40, tile_h=3, band=band,
                      density=0.4, chan_major=True, out_region=0x0010_0000 + 0x10000 * band,
                      out_ptab=0x0080_0000 + 0x1000 * band, ring_start=100 * band)
            for band in range(4)] + [
            LayerSpec(width=5, rows=2, strip_w=5, channels=40, slice_ch=40, tile_h=2, band=3,
                      density=0.7, chan_major=True, out_region=0x0015_0000, out_ptab=0x0085_0000),
            LayerSpec(width=64, rows=2, strip_w=64, channels=8, slice_ch=8, tile_h=1, band=0,
                      density=1.0, chan_major=True, out_region=0x0016_0000,
                      out_ptab=0x0086_0000)]),
        "mixed": ("+RING_READY=60 +SEG_GAP=40 +JOB_GAP=40 +DONE_READY=50 +AXI_AW_STALL=30"
                  " +AXI_W_STALL=30 +AXI_B_GAP=30", [
            LayerSpec(width=40, rows=6, strip_w=24, channels=200, slice_ch=72, tile_h=3,
                      band=2, density=0.15, null_rate=0.1, ring_bank=9, ring_log2=2,
                      ring_start=1000, empty_rows=(2,), **base),
            LayerSpec(width=10, rows=3, strip_w=4, channels=33, slice_ch=33, tile_h=1, band=2,
                      density=0.8, ring_bank=20, ring_log2=0, ring_start=250,
                      out_region=0x0030_0FF0, out_ptab=0x00A0_0000),
            LayerSpec(width=3, rows=4, strip_w=1, channels=20, slice_ch=20, tile_h=2, band=0,
                      density=0.9, ring_start=2000, ring_log2=3,
                      out_region=0x0040_0000, out_ptab=0x00B0_0000)]),
    }


# HEX OUTPUT
def pack_fields(fields):
    value = 0
    for offset, width, field_value in fields:
        assert 0 <= field_value < (1 << width), (offset, width, field_value)
        value |= field_value << offset
    return value


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w", encoding="ascii") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def write_case(name, out_dir, seed):
    plusargs, specs = cases()[name]
    rng = random.Random(f"{name}:{seed}")
    configs, jobs, records, ring, entries, region, table = [], [], [], [], [], [], []
    tag = 0
    for spec in specs:
        ring_size = RING_BANK_WORDS << spec.ring_log2
        layer, tag = build_layer(spec, rng, ring_size, tag)
        region_bytes = spec.region_bytes or len(layer.region) + 0x1000
        configs.append(pack_fields([
            (0, 40, spec.out_region), (40, 32, region_bytes), (72, 40, spec.out_ptab),
            (112, 5, spec.ring_bank), (117, 3, spec.ring_log2), (120, 16, layer.strips),
            (136, 8, layer.slices), (144, 16, spec.rows), (160, 16, len(layer.jobs)),
            (176, 16, len(jobs)), (192, 24, len(layer.region) // BEAT), (216, 24, len(region)),
            (240, 24, len(table)), (264, 24, len(layer.table)), (288, 4, spec.expect),
            (292, 2, spec.err_resp), (296, 40, layer.err_lo), (336, 40, layer.err_hi),
            (376, 40, layer.err_addr), (416, 24, spec.stop_after), (440, 11, spec.ring_start)]))
        for job in layer.jobs:
            jobs.append(pack_fields([
                (0, 8, len(job["records"])), (8, 1, int(job["first"])), (12, 4, job["tag"]),
                (16, 24, len(records)), (40, 40, job["data_addr"]), (80, 24, job["data_beats"]),
                (104, 24, len(entries)), (128, 16, len(job["entries"]))]))
            entries += job["entries"]
            for rec in job["records"]:
                left, body, right = (len(w) for w in rec["words"])
                records.append(pack_fields([
                    (0, 16, rec["row"]), (16, 16, rec["strip"]), (32, 8, rec["slice"]),
                    (40, 12, rec["col_base"]), (52, 16, left), (68, 16, body), (84, 16, right),
                    (100, 32, len(ring)), (132, 1, rec["chan_major"]),
                    (133, 8, rec["body_first"]), (141, 8, rec["right_first"])]))
                for words in rec["words"]:
                    ring += words
        region += [int.from_bytes(layer.region[i:i + BEAT], "little")
                   for i in range(0, len(layer.region), BEAT)]
        table += [int.from_bytes(entry, "little") for entry in layer.table]

    os.makedirs(out_dir, exist_ok=True)
    write_hex(os.path.join(out_dir, "sizes.hex"),
              [len(configs), len(jobs), len(records), len(ring), len(region), len(table)], 32)
    write_hex(os.path.join(out_dir, "config.hex"), configs, 512)
    write_hex(os.path.join(out_dir, "jobs.hex"), jobs, 160)
    write_hex(os.path.join(out_dir, "records.hex"), records, 160)
    write_hex(os.path.join(out_dir, "ring.hex"), ring or [0], 256)
    write_hex(os.path.join(out_dir, "entries.hex"), entries, 40)
    write_hex(os.path.join(out_dir, "region.hex"), region or [0], 128)
    write_hex(os.path.join(out_dir, "table.hex"), table, 128)
    with open(os.path.join(out_dir, "plusargs"), "w", encoding="ascii") as handle:
        handle.write(plusargs + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="folder that receives one folder per case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("case", nargs="*", help="cases to write (default: all)")
    args = parser.parse_args()
    names = args.case or list(cases())
    if args.list:
        print("\n".join(cases()))
        return
    for name in names:
        write_case(name, os.path.join(args.out, name), args.seed)


if __name__ == "__main__":
    main()
