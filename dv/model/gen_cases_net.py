import numpy as np

import gen_cases_dw as dw
import gen_cases_int4 as int4
import gen_cases_more as more
import gen_cases_st as st
from cmb_model import (
    ACT_NONE, ACT_RELU, IRQ_CMD, MERGE_ADD, MERGE_GAP_EVENTS, MODE_CONV, MODE_DW, MODE_FC, MODE_PW, MULTIPLIERS,
    OP_INTERRUPT, OP_LAYER, OP_MERGE, POOL_2X2, POOL_NONE, Layer, Merge, ceil_div, requantize, wrap32,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

UTILIZATION_TARGET = 65          # percent, sustained over the frame
FRAME_CYCLES = 1_600_000         # per 640x480 frame
FRAME_DENSITY = 0.4              # pixels of the tracking camera above black level
PRUNED = 1.25                    # channels before structured pruning, per channel after it
BANK_EVENTS = 2048               # events of one input buffer bank
STREAM_BLOCK = 64                # input channels per weight block of the streamed layer
FC_DENSITY = 0.25                # index-tagged weights kept in the head

# Layers in ring order. Widths follow from the frame: stage A runs at 1/8 of it and stage B at 1/16.
# name, mode or merge, input, output channels, settings
NETWORK = [
    ("stem", MODE_CONV, "frame", 16, dict(stride=2, pool=POOL_2X2)),
    ("dw1", MODE_DW, "stem", 16, dict(stride=2)),
    ("conv2", MODE_CONV, "dw1", 64, {}),
    ("conv3", MODE_CONV, "conv2", 64, {}),
    ("conv4", MODE_CONV, "conv3", 64, {}),
    ("conv5", MODE_CONV, "conv4", 64, dict(pool=POOL_2X2, pool_avg=1)),
    ("conv6", MODE_CONV, "conv5", 192, dict(int4=1)),
    ("conv7", MODE_CONV, "conv6", 64, dict(int4=1)),
    ("add1", "add", ("conv7", "conv5"), 64, {}),
    ("pw8", MODE_PW, "add1", 192, dict(int4=1, groups=(4, 4, 24))),
    ("dw9", MODE_DW, "pw8", 192, dict(int4=1)),
    ("pw10", MODE_PW, "dw9", 64, dict(int4=1, groups=(4, 4, 16))),
    ("add2", "add", ("pw10", "add1"), 64, {}),
    ("pw11", MODE_PW, "add2", 128, dict(groups=(4, 4, 32))),
    ("dw12", MODE_DW, "pw11", 128, dict(stride=2)),
    ("pw13", MODE_PW, "dw12", 192, dict(groups=(4, 4, 32), streamed=True)),
    ("gap", "gap", ("pw13",), 192, {}),
    ("fc", MODE_FC, "gap", 64, {}),
]


# DRAWS
def tracking_frame(rng, height, width):
    """A monochrome frame of a scene lit by the glasses' illuminator: camera content over a smooth field of
    illumination, zero below the black level."""
    codes = more.camera_codes(rng, height, width, 1)
    ys, xs = np.mgrid[0:height, 0:width]
    light = np.zeros((height, width))
    for _ in range(6):
        cy, cx = rng.uniform(0, height), rng.uniform(0, width)
        radius = rng.uniform(0.1, 0.3) * width
        light += np.exp(-((ys - cy) ** 2 + (xs - cx) ** 2) / (2 * radius ** 2))
    codes[light < np.quantile(light, 1 - FRAME_DENSITY / 0.8)] = 0
    return np.abs(codes)


def pooled(sums, bias, mult, shift, desc):
    """Output codes of a layer with at most 2x2 pooling, in whole windows, vectorized for the bias search."""
    if desc.pool == POOL_NONE:
        return requantize(sums, bias, mult, shift, desc.act)
    height, width, channels = sums.shape
    rows, cols = height // 2 * 2, width // 2 * 2
    if desc.pool_avg:
        codes = requantize(sums[:rows, :cols], bias, mult, shift, desc.act)
        total = codes.reshape(rows // 2, 2, cols // 2, 2, channels).sum(axis=(1, 3))
        return np.right_shift(total * 16384 + (1 << 15), 16)
    x = wrap32(sums[:rows, :cols] + np.asarray(bias)).reshape(rows // 2, 2, cols // 2, 2, channels).max(axis=(1, 3))
    return requantize(x, 0, mult, shift, desc.act)


def half_params(rng, desc, sums):
    """Scaled parameters with each channel's bias set so that about half of its outputs are nonzero."""
    _, mult, shift = base.scaled_params(rng, sums)
    reach = np.abs(sums).reshape(-1, sums.shape[-1]).max(axis=0) + 1
    low, high = -reach, reach.copy()

    def share(bias):
        codes = pooled(sums, bias, mult, shift, desc)
        return np.count_nonzero(codes.reshape(-1, codes.shape[-1]), axis=0) / (codes.size // codes.shape[-1])

    while np.any(high - low > 1):
        middle = (low + high) // 2
        above = share(middle) > 0.5
        high = np.where(above, middle, high)
        low = np.where(above, low, middle)
    # Positions with no input event share one sum, so a channel's share can step over one half.
    closer = np.abs(share(low) - 0.5) <= np.abs(share(high) - 0.5)
    return np.where(closer, low, high), mult, shift


def draw_weights(rng, mode, int4_weights, out_c, in_c, ksize):
    shape = (out_c, 3, 3) if mode == MODE_DW else (out_c, in_c, ksize, ksize)
    if int4_weights:
        return int4.int4_values(rng, shape)
    return rng.integers(-128, 128, size=shape).astype(np.int64)


# TILING
def strip_for(consumer_columns, limit):
    """The widest storage strip of at most limit columns that a consumer strip of the given input columns
    joins whole."""
    for join in range(1, consumer_columns + 1):
        if consumer_columns % join == 0 and consumer_columns // join <= limit:
            return consumer_columns // join
    raise ValueError(f"no strip for {consumer_columns} columns")


def plan(width, height):
    """Tile widths and heights of every layer for one frame size, chosen so that every list is read in strips
    that its consumer joins whole and the depthwise layers take the tiles of the specification's rule."""
    a_w, a_h = width // 8, height // 8
    b_w, b_h = a_w // 2, a_h // 2
    tiles = {}
    tiles["dw12"] = dw.dw_tiling(in_w=b_w, in_h=b_h, channels=128, stride=2)
    tiles["dw9"] = dw.dw_tiling(in_w=b_w, in_h=b_h, channels=192)
    tiles["dw1"] = dw.dw_tiling(in_w=width // 4, in_h=height // 4, channels=16, stride=2)
    strip_b = 2 * tiles["dw12"]["tile_w"]
    strip_a = tiles["dw1"]["tile_w"]
    if tiles["dw9"]["tile_w"] % strip_b or (2 * strip_b) % strip_a:
        raise ValueError(f"{width}x{height}: depthwise tiles do not join the stage strips")
    stem_strip = strip_for(2 * strip_a, 21)
    pw_rows = max(1, min(b_h, 112 // strip_b))
    return dict(
        stem=(2 * stem_strip, 6), dw1=(tiles["dw1"]["tile_w"], tiles["dw1"]["tile_h"]),
        conv2=(strip_a, 3), conv3=(strip_a, 3), conv4=(strip_a, 3), conv5=(2 * strip_b, 6),
        conv6=(strip_b, 3), conv7=(strip_b, 3), pw8=(strip_b, pw_rows),
        dw9=(tiles["dw9"]["tile_w"], tiles["dw9"]["tile_h"]), pw10=(strip_b, pw_rows), pw11=(strip_b, pw_rows),
        dw12=(tiles["dw12"]["tile_w"], tiles["dw12"]["tile_h"]),
        pw13=(strip_b, max(1, min(b_h // 2 + b_h % 2, 112 // strip_b))))


# NETWORK
class Network:
    def __init__(self, case, width, height):
        self.case = case
        self.width, self.height = width, height
        self.tiles = plan(width, height)
        self.items = {}
        self.order = []
        self.sub = 0
        self.band = self.bands()

    def bands(self):
        """Band of every list: 1 where a 3x3 or depthwise layer reads it, and one band for every list that a
        residual add reads or writes, because both inputs and the output share their storage."""
        bands = {name: 0 for name, *_ in NETWORK}
        for name, mode, source, _, _ in NETWORK:
            if mode in (MODE_CONV, MODE_DW) and isinstance(source, str) and source in bands:
                bands[source] = 1
        changed = True
        while changed:
            changed = False
            for name, mode, source, _, _ in NETWORK:
                if mode == "add":
                    group = (name,) + source
                    widest = max(bands[member] for member in group)
                    for member in group:
                        changed |= bands[member] != widest
                        bands[member] = widest
        return bands

    def build(self):
        case = self.case
        rng = case.rng
        for name, mode, source, out_c, settings in NETWORK:
            if mode in ("add", "gap"):
                self.merge(name, MERGE_ADD if mode == "add" else MERGE_GAP_EVENTS, source)
                continue
            settings = dict(settings)
            streamed = settings.pop("streamed", False)
            int4_weights = settings.pop("int4", 0)
            stride = settings.pop("stride", 1)
            if mode == MODE_FC:
                self.head(name, source, out_c)
                continue
            ksize = 1 if mode == MODE_PW else 3
            tile_w, tile_h = self.tiles[name]
            shared = dict(tile_w=tile_w, tile_h=tile_h, ksize=ksize, stride=stride, pad=ksize // 2,
                          out_band=self.band[name], **settings)
            if source == "frame":
                inputs = tracking_frame(rng, self.height, self.width)
                desc = more.layer_desc(mode, in_w=self.width, in_h=self.height, in_c=1, out_c=out_c, carry=True,
                                       in_dense=1, pixel_bytes=1, row_stride=self.width, **shared)
                stream = None
            else:
                stream = self.stream(source)
                layout = stream.layout
                in_c = layout.channels
                out_w = (layout.cols - 1) // stride + 1
                shared["tile_w"] = min(tile_w, out_w)
                if shared["tile_w"] * stride % layout.strip_w:
                    raise ValueError(f"{name}: a strip of {shared['tile_w']} does not join strips of {layout.strip_w}")
                desc = more.layer_desc(mode, in_w=layout.cols, in_h=layout.rows, in_c=in_c,
                                       out_c=in_c if mode == MODE_DW else out_c, carry=not streamed,
                                       in_strip_w=layout.strip_w, in_band=layout.band,
                                       in_join=shared["tile_w"] * stride // layout.strip_w, in_slices=layout.slices,
                                       **shared)
                inputs = stream.codes
            if desc.carry and not desc.check_carry():
                desc.carry = 0
            desc.int4 = int4_weights
            desc.weight_sub = self.sub
            self.sub = 0 if streamed else self.sub ^ 1
            weights = draw_weights(rng, mode, int4_weights, desc.out_c, desc.in_c, ksize)
            probe = Layer(desc, weights, np.zeros(desc.out_c, dtype=np.int64), np.ones(desc.out_c, dtype=np.int64),
                          np.zeros(desc.out_c, dtype=np.int64))
            params = half_params(rng, desc, probe.sums(inputs))
            # The smallest input buffer that holds the fullest tile, with both buffers below the ring's banks.
            events = probe.max_tile_events(inputs)
            desc.ibuf_banks_log2 = next((n for n in (1, 2) if events <= BANK_EVENTS << n), 3)
            if streamed:
                layer = st.place(case, st.stream(desc, STREAM_BLOCK), source=stream, weights=weights, params=params)
            elif mode == MODE_DW:
                layer = dw.dw_layer(case, desc, source=stream, weights=weights, params=params)
            else:
                layer = more.place_layer(case, desc, inputs=inputs if stream is None else None, source=stream,
                                         weights=weights, params=params)
                if layer.max_tile_events(layer.inputs) > desc.ibuf_events():
                    raise ValueError(f"{case.name}: {name} overflows its input buffer")
            self.add(name, layer)

    def stream(self, name):
        return more.stream_of(self.items[name])

    def merge(self, name, op, sources):
        streams = [self.stream(source) for source in sources]
        if op == MERGE_ADD:
            item = more.place_merge(self.case, MERGE_ADD, *streams, act=ACT_RELU, mult_a=1 << 14, mult_b=1 << 14,
                                    shift=15)
        else:
            layout = streams[0].layout
            shift = 20
            # Twice the mean over the positions, because about half of them hold no event.
            item = more.place_merge(self.case, MERGE_GAP_EVENTS, streams[0], act=ACT_RELU, shift=shift,
                                    mult_a=round(2 * (1 << shift) / (layout.rows * layout.cols)))
        self.add(name, item)

    def head(self, name, source, out_c):
        stream = self.stream(source)
        layout = stream.layout
        inputs = layout.rows * layout.cols * layout.channels
        weights = base.sparse_weights(self.case.rng, (out_c, inputs), FC_DENSITY)
        params = base.fc_params(self.case.rng, weights, stream.codes, inputs)
        desc = base.fc_desc(in_w=layout.cols, in_h=layout.rows, in_c=layout.channels, out_c=out_c,
                            in_strip_w=layout.strip_w, in_band=layout.band, in_slices=layout.slices, act=ACT_NONE)
        desc.weight_sub = self.sub
        layer = more.place_layer(self.case, desc, source=stream, weights=weights, params=params)
        self.add(name, layer)

    def add(self, name, item):
        self.items[name] = item
        self.order.append((name, item))


# FIGURES
def peak(desc):
    """Share of the 576 multipliers that the mode's issue rate and the filters of a slice allow, in percent."""
    if desc.mode == MODE_FC:
        return None
    if desc.mode == MODE_DW:
        return 100.0 * 16 * (9 if desc.stride == 1 else 9 / 4) / MULTIPLIERS
    if desc.mode == MODE_PW:
        per_issue = np.mean([min(desc.slice_channels, desc.out_c - s * desc.slice_channels)
                             for s in range(desc.slices)])
        return 100.0 * min(desc.groups_e, 4) * per_issue / MULTIPLIERS
    positions = 9 if desc.stride == 1 else 9 / 4
    per_group = np.mean([min(64, desc.out_c - 64 * g) for g in range(ceil_div(desc.out_c, 64))])
    return 100.0 * positions * per_group / MULTIPLIERS


def dense_macs(item):
    if isinstance(item, Merge):
        return 0
    desc = item.desc
    if desc.mode == MODE_FC:
        return desc.fc_inputs * desc.out_c
    per_output = desc.ksize ** 2 * (1 if desc.mode == MODE_DW else desc.in_c)
    return desc.out_w * desc.out_h * desc.out_c * per_output


def unpruned_macs(item):
    """Dense MACs before structured pruning, which kept 1 in PRUNED of the channels of every hidden tensor."""
    if isinstance(item, Merge):
        return 0
    desc = item.desc
    scale = 1.0 if desc.in_dense else PRUNED
    if desc.mode != MODE_FC and desc.mode != MODE_DW:
        scale *= PRUNED
    return dense_macs(item) * scale


def describe(name, item):
    """One row of the layer table."""
    if isinstance(item, Merge):
        d = item.desc
        kind = "MERGE add" if d.op == MERGE_ADD else "MERGE GAP"
        return dict(name=name, kind=kind, shape=f"{d.width}x{d.height}", channels=f"{d.channels}",
                    tiling=f"strip {d.strip_w}, band {d.band}, {d.slices} slice", dense=0, unpruned=0)
    d = item.desc
    kind = {MODE_CONV: f"CONV {d.ksize}x{d.ksize}", MODE_PW: "PW", MODE_DW: "DW", MODE_FC: "FC"}[d.mode]
    if d.mode != MODE_FC:
        kind += f" s{d.stride}"
    if d.pool:
        kind += ", avg 2x2" if d.pool_avg else ", max 2x2"
    if d.mode == MODE_FC:
        tiling = f"{d.fc_inputs} inputs"
    else:
        tiling = (f"{'carry' if d.carry else 'halo'} {d.tile_w}x{d.tile_h}, {d.strips}x{d.tiles}"
                  f"{f', {d.slices} slices' if d.slices > 1 else ''}")
    if d.mode == MODE_PW:
        tiling += f", E {d.groups_e} G {d.groups_g} F {d.pe_filters}"
    if d.blocks:
        tiling += f", {d.blocks} blocks of {d.block_channels}"
    return dict(name=name, kind=kind, shape=f"{d.in_w}x{d.in_h}", channels=f"{d.in_c}-{d.out_c}",
                tiling=tiling, weights="INT4" if d.int4 else "INT8",
                act={ACT_NONE: "none", ACT_RELU: "ReLU"}.get(d.act, "ReLU6"),
                order="channel" if d.chan_major else "row", dense=dense_macs(item), unpruned=unpruned_macs(item),
                peak=peak(d))


# CASE
def network_case(width, height, judged=True):
    def build(case):
        net = Network(case, width, height)
        net.build()
        items = net.order
        case.program(slots=32)
        for _, item in items:
            case.push(OP_MERGE if isinstance(item, Merge) else OP_LAYER, item)
        case.push(OP_INTERRUPT)
        case.go()
        case.script.append(f"collect_counters {len(items)}")
        case.wait_irq("network.irq")
        case.script.append("irq_writes_idle")
        case.acknowledge(IRQ_CMD)
        case.wait_idle("network.idle")

        # outputs, then every command's counters as read back when it completed
        for name, item in items:
            case.compare_layer(item, name)
        total = 0
        for index, (name, item) in enumerate(items):
            outcome = base.outcome_of(case, item)
            row = describe(name, item)
            is_layer = not isinstance(item, Merge)
            if is_layer:
                total += outcome.macs
            case.counters(name, outcome, index=index, peak=row.get("peak"), layer=is_layer)
        # A small frame is run for its checks, and its figures are printed without a target.
        targets = f"{UTILIZATION_TARGET} {FRAME_CYCLES}" if judged else "0 0"
        case.script.append(f"network {case.name} {total} {targets}")
        case.table = [(describe(name, item), base.outcome_of(case, item)) for name, item in items]
    return build


CASES = {
    "network_smoke": (901, network_case(128, 96, judged=False)),
    "target_network": (903, network_case(640, 480)),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES


def print_table(name):
    """The layer table of a case with the model's effectual MACs, as the network document gives it."""
    import gen_cases
    case = gen_cases.build(name)
    dense = unpruned = effectual = 0
    for row, outcome in case.table:
        if "peak" not in row:
            print(f"{row['name']:6} {row['kind']:22} {row['shape']:8} {row['channels']:8} {row['tiling']}")
            continue
        dense += row["dense"]
        unpruned += row["unpruned"]
        effectual += outcome.macs
        peak_text = "-" if row["peak"] is None else f"{row['peak']:.1f} %"
        print(f"{row['name']:6} {row['kind']:22} {row['shape']:8} {row['channels']:8} {row['weights']:5} "
              f"{row['act']:5} {row['tiling']:56} {row['dense'] / 1e6:8.2f} M {outcome.macs / 1e6:8.2f} M {peak_text}")
    print(f"dense {dense / 1e6:.1f} M, before pruning {unpruned / 1e6:.1f} M, effectual {effectual / 1e6:.1f} M")


if __name__ == "__main__":
    import sys
    print_table(sys.argv[1] if len(sys.argv) > 1 else "target_network")
