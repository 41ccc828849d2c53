from dataclasses import dataclass, field

import numpy as np

# REGISTERS
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_RING_BASE_LO = 0x010
REG_RING_BASE_HI = 0x014
REG_RING_SIZE = 0x018
REG_RING_HEAD = 0x01C
REG_RING_TAIL = 0x020
REG_IRQ_STATUS = 0x024
REG_IRQ_ENABLE = 0x028
REG_ERR_CAUSE = 0x02C
REG_ERR_ADDR_LO = 0x030
REG_ERR_ADDR_HI = 0x034
REG_LAST_TAG = 0x038
REG_CNT_CYCLES = 0x040
REG_CNT_EVENTS = 0x044
REG_CNT_MACS_LO = 0x048
REG_CNT_MACS_HI = 0x04C
REG_CNT_STALL_HAZARD = 0x050
REG_CNT_STALL_INPUT = 0x054
REG_CNT_STALL_OUTPUT = 0x058
REG_CNT_STALL_WEIGHT = 0x05C
REG_CNT_LAYERS = 0x060
REG_CNT_STALL_BLOCK = 0x064

ID_VALUE = 0x434D4201

CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1
CTRL_CLEAR = 1 << 2

STATUS_BUSY = 1 << 0
STATUS_HALTED = 1 << 1
STATUS_ABORTING = 1 << 2

IRQ_CMD = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_ABORTED = 1 << 2

# COMMANDS
OP_LAYER = 0x01
OP_MERGE = 0x02
OP_BARRIER = 0x03
OP_INTERRUPT = 0x04

# ERRORS
ERR_NONE = 0x00
ERR_AXI_SLVERR = 0x01
ERR_AXI_DECERR = 0x02
ERR_BAD_OPCODE = 0x03
ERR_DESC_MODE = 0x10
ERR_DESC_SHAPE = 0x11
ERR_DESC_ACC = 0x12
ERR_DESC_TILE = 0x13
ERR_DESC_CARRY = 0x14
ERR_DESC_STRIP = 0x15
ERR_DESC_WEIGHTS = 0x16
ERR_DESC_BUFFER = 0x17
ERR_DESC_ORDER = 0x18
ERR_DESC_GROUPS = 0x19
ERR_DESC_MERGE = 0x1A
ERR_PARAM = 0x1B
ERR_IBUF_OVERFLOW = 0x20
ERR_OUT_OVERFLOW = 0x21

# AXI CHANNELS
CHAN_CMD = 0
CHAN_WEIGHT = 1
CHAN_PTR_RD = 2
CHAN_EVT_RD = 3
CHAN_DENSE_RD = 4
CHAN_EVT_WR = 8
CHAN_PTR_WR = 9
CHAN_DENSE_WR = 10
CHAN_NONE = 0xF

RESP_SLVERR = 2
RESP_DECERR = 3

# MODES
MODE_CONV = 0
MODE_PW = 1
MODE_DW = 2
MODE_FC = 3

ACT_NONE = 0
ACT_RELU = 1
ACT_RELU6 = 2

POOL_NONE = 0
POOL_2X2 = 1
POOL_3X3 = 2

# ARRAY
NUM_PE = 16
LANES = 4
MULTS = 9
ACC_DEPTH = 28
GROUP_CH = 64
SLICE_CH = 576
MULTIPLIERS = 576
WORD_BYTES = 36
SUB_BANK_WORDS = 256
FC_NEURONS = ACC_DEPTH * SLICE_CH       # an INT8 FC layer's words 0 to 27
FC_INT4_NEURONS = 16 * SLICE_CH         # the 4-bit word field of an INT4 entry
EVENT_BANKS = 28
BANK_WORDS = 256
MAX_SLICES = 8  # CONV and DW slices, one event bank region each in DW mode
EVENTS_PER_WORD = 8
MAX_TILE_ROWS = 32
MAX_TILE_COLS = 128
BLOCK = 32



def use_pes(count):
    """Array size for the functions below, 16 or the reduced array's 2. Call it before a generator
    module is imported, because those copy the constants."""
    global NUM_PE, GROUP_CH, SLICE_CH, FC_NEURONS, FC_INT4_NEURONS
    NUM_PE, GROUP_CH, SLICE_CH = count, LANES * count, LANES * MULTS * count
    FC_NEURONS, FC_INT4_NEURONS = ACC_DEPTH * SLICE_CH, 16 * SLICE_CH


AVG_RECIPROCAL = [0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282]


def ceil_div(a, b):
    return -(-a // b)


def align16(value):
    return (value + 15) & ~15


# ARITHMETIC
def wrap32(values):
    values = np.asarray(values, dtype=np.int64)
    return ((values + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def conv_sums(inputs, weights, stride=1, pad=0):
    """KxK convolution sums of an HWC INT8 tensor with weights [F, C, K, K], wrapped to 32 bits."""
    height, width, _ = inputs.shape
    filters, _, kernel, _ = weights.shape
    out_h = (height + 2 * pad - kernel) // stride + 1
    out_w = (width + 2 * pad - kernel) // stride + 1
    padded = np.zeros((height + 2 * pad, width + 2 * pad, inputs.shape[2]), dtype=np.int64)
    padded[pad:pad + height, pad:pad + width, :] = inputs
    sums = np.zeros((out_h, out_w, filters), dtype=np.int64)
    for ky in range(kernel):
        for kx in range(kernel):
            window = padded[ky:ky + stride * (out_h - 1) + 1:stride, kx:kx + stride * (out_w - 1) + 1:stride, :]
            sums += window @ weights[:, :, ky, kx].astype(np.int64).T
    return wrap32(sums)


def depthwise_sums(inputs, weights, stride=1, pad=0):
    """Depthwise sums with weights [C, K, K], one filter per channel."""
    height, width, channels = inputs.shape
    kernel = weights.shape[1]
    out_h = (height + 2 * pad - kernel) // stride + 1
    out_w = (width + 2 * pad - kernel) // stride + 1
    padded = np.zeros((height + 2 * pad, width + 2 * pad, channels), dtype=np.int64)
    padded[pad:pad + height, pad:pad + width, :] = inputs
    sums = np.zeros((out_h, out_w, channels), dtype=np.int64)
    for ky in range(kernel):
        for kx in range(kernel):
            window = padded[ky:ky + stride * (out_h - 1) + 1:stride, kx:kx + stride * (out_w - 1) + 1:stride, :]
            sums += window * weights[:, ky, kx].astype(np.int64)
    return wrap32(sums)


def fc_sums(vector, weights):
    """Fully connected sums, weights [N, I] against an input vector of I codes."""
    return wrap32(weights.astype(np.int64) @ np.asarray(vector, dtype=np.int64))


def round_shift(product, shift):
    product = np.asarray(product, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    half = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    return np.right_shift(product + half, shift)


def clamp(values, act, relu6_code=127):
    if act == ACT_NONE:
        return np.clip(values, -128, 127)
    if act == ACT_RELU:
        return np.clip(values, 0, 127)
    if act == ACT_RELU6:
        return np.clip(values, 0, relu6_code)
    raise ValueError(f"activation {act}")


def requantize(sums, bias, mult, shift, act, relu6_code=127):
    """Bias, multiply, round half up, clamp. Channel parameters broadcast on the last axis."""
    x = wrap32(np.asarray(sums, dtype=np.int64) + np.asarray(bias, dtype=np.int64))
    product = x * np.asarray(mult, dtype=np.int64)
    return clamp(round_shift(product, shift), act, relu6_code).astype(np.int64)


def requantize_scalar(a, b, m, s, act, relu6_code=127):
    """Plain integer version of the requantizer, used to cross-check the vector one."""
    x = (a + b) & 0xFFFFFFFF
    if x >= 1 << 31:
        x -= 1 << 32
    p = x * m
    y = p if s == 0 else (p + (1 << (s - 1))) >> s
    if act == ACT_NONE:
        return max(-128, min(127, y))
    top = 127 if act == ACT_RELU else relu6_code
    return max(0, min(top, y))


def pool_windows(out_h, out_w, pool):
    """Yields (py, px, rows, cols) for every pooled output, with the window clipped to the layer."""
    if pool == POOL_2X2:
        for py in range(out_h // 2):
            for px in range(out_w // 2):
                yield py, px, range(2 * py, 2 * py + 2), range(2 * px, 2 * px + 2)
    elif pool == POOL_3X3:
        for py in range(ceil_div(out_h, 2)):
            for px in range(ceil_div(out_w, 2)):
                rows = range(max(0, 2 * py - 1), min(out_h, 2 * py + 2))
                cols = range(max(0, 2 * px - 1), min(out_w, 2 * px + 2))
                yield py, px, rows, cols
    else:
        raise ValueError(f"pool {pool}")


def pooled_size(out_h, out_w, pool):
    if pool == POOL_NONE:
        return out_h, out_w
    if pool == POOL_2X2:
        return out_h // 2, out_w // 2
    return ceil_div(out_h, 2), ceil_div(out_w, 2)


def fire(sums, bias, mult, shift, act, relu6_code=127, pool=POOL_NONE, pool_avg=False):
    """Bias, activation, requantization and pooling of conv sums [H, W, F] into output codes."""
    if pool == POOL_NONE:
        return requantize(sums, bias, mult, shift, act, relu6_code)
    out_h, out_w, filters = sums.shape
    ph, pw = pooled_size(out_h, out_w, pool)
    result = np.zeros((ph, pw, filters), dtype=np.int64)
    if pool_avg:
        codes = requantize(sums, bias, mult, shift, act, relu6_code)
        for py, px, rows, cols in pool_windows(out_h, out_w, pool):
            window = codes[rows.start:rows.stop, cols.start:cols.stop, :]
            count = window.shape[0] * window.shape[1]
            total = window.sum(axis=(0, 1))
            result[py, px, :] = np.right_shift(total * AVG_RECIPROCAL[count] + (1 << 15), 16)
        return result
    x = wrap32(sums + np.asarray(bias, dtype=np.int64))
    for py, px, rows, cols in pool_windows(out_h, out_w, pool):
        largest = x[rows.start:rows.stop, cols.start:cols.stop, :].max(axis=(0, 1))
        result[py, px, :] = requantize(largest, 0, mult, shift, act, relu6_code)
    return result


def residual_add(a_codes, b_codes, mult_a, mult_b, shift, act, relu6_code=127):
    a = np.asarray(a_codes, dtype=np.int64)
    b = np.asarray(b_codes, dtype=np.int64)
    return clamp(round_shift(a * mult_a + b * mult_b, shift), act, relu6_code)


def global_average(codes, mult, shift, act, relu6_code=127):
    totals = wrap32(np.asarray(codes, dtype=np.int64).sum(axis=(0, 1)))
    return clamp(round_shift(totals * mult, shift), act, relu6_code)


# EVENT PACKETS
def encode_packets(events, order, first_column=0):
    """Packs (column, channel, value) events of one segment into packets.

    Row-major packets hold one column and a block of 32 channels. Channel-major
    packets hold one channel and a block of 32 columns counted from the
    segment's first column.
    """
    groups = {}
    for column, channel, value in events:
        if value == 0:
            raise ValueError("an event value is never zero")
        if order == "row":
            key = (column, channel // BLOCK * BLOCK)
            bit = channel % BLOCK
        else:
            block_start = first_column + (column - first_column) // BLOCK * BLOCK
            key = (channel, block_start)
            bit = column - block_start
        groups.setdefault(key, {})
        if bit in groups[key]:
            raise ValueError("duplicate event")
        groups[key][bit] = value
    out = bytearray()
    for key in sorted(groups):
        bits = groups[key]
        if order == "row":
            column, channel = key
        else:
            channel, column = key
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        out += ((column & 0xFFF) | ((channel & 0xFFF) << 12)).to_bytes(4, "little")
        out += mask.to_bytes(4, "little")
        values = bytes((bits[bit] & 0xFF) for bit in sorted(bits))
        out += values + bytes(-len(values) % 4)
    return bytes(out)


def decode_packets(data, order):
    """Returns the (column, channel, value) events of a packet sequence."""
    events = []
    offset = 0
    while offset < len(data):
        header = int.from_bytes(data[offset:offset + 4], "little")
        mask = int.from_bytes(data[offset + 4:offset + 8], "little")
        if header >> 24:
            raise ValueError(f"packet header {header:08x} has reserved bits set")
        if mask == 0:
            raise ValueError("packet with an empty mask")
        count = bin(mask).count("1")
        values = data[offset + 8:offset + 8 + count]
        if len(values) != count:
            raise ValueError("packet runs past the segment")
        column = header & 0xFFF
        channel = (header >> 12) & 0xFFF
        position = 0
        for bit in range(BLOCK):
            if mask >> bit & 1:
                value = values[position] - 256 if values[position] >= 128 else values[position]
                if value == 0:
                    raise ValueError("packet holds a zero value")
                if order == "row":
                    events.append((column, channel + bit, value))
                else:
                    events.append((column + bit, channel, value))
                position += 1
        offset += 8 + count + (-count % 4)
    return events


# EVENT LISTS
@dataclass
class ListLayout:
    """Storage geometry of an event list in DRAM."""
    rows: int
    cols: int
    channels: int
    strip_w: int
    band: int
    slice_bounds: list
    order: str = "row"

    @property
    def strips(self):
        return ceil_div(self.cols, self.strip_w)

    @property
    def slices(self):
        return len(self.slice_bounds)

    def table_entries(self):
        return 2 + self.strips * self.slices * self.rows

    def entry_index(self, strip, slice_index, row):
        return 1 + (strip * self.slices + slice_index) * self.rows + row

    def segments(self, strip):
        """Column ranges of the left band, body and right band of a strip."""
        first = strip * self.strip_w
        last = min(first + self.strip_w, self.cols)
        width = last - first
        if width >= 2 * self.band:
            return [(first, first + self.band), (first + self.band, last - self.band), (last - self.band, last)]
        split = first + min(self.band, width)
        return [(first, split), (split, split), (split, last)]


def slice_bounds(channels, per_slice):
    return [(start, min(start + per_slice, channels)) for start in range(0, channels, per_slice)]


def storage_tile(codes, layout, strip, slice_index, row):
    """Packets of one storage tile, as the three segments."""
    channel_lo, channel_hi = layout.slice_bounds[slice_index]
    segments = []
    for first, last in layout.segments(strip):
        block = codes[row, first:last, channel_lo:channel_hi]
        ys, cs = np.nonzero(block)
        events = [(int(first + x), int(channel_lo + c), int(block[x, c])) for x, c in zip(ys, cs)]
        segments.append(encode_packets(events, layout.order, first))
    return segments


@dataclass
class StoredList:
    layout: ListLayout
    region: int
    table: int
    region_bytes: bytes
    table_bytes: bytes
    tiles: list            # (strip, slice, row, address, bytes)
    overflow: bool = False


def store_list(codes, layout, region, table, fire_order, region_limit=None):
    """Writes storage tiles at a running 16-byte aligned address, in fire order.

    Returns the region bytes from the region start to the end of the last
    storage tile and the whole pointer table, pad entries included.
    """
    entries = [bytes(16)] * layout.table_entries()
    body = bytearray()
    tiles = []
    overflow = False
    for strip, slice_index, row in fire_order:
        segments = storage_tile(codes, layout, strip, slice_index, row)
        data = b"".join(segments)
        address = region + len(body)
        if region_limit is not None and len(body) + align16(len(data)) > region_limit:
            overflow = True
            break
        lengths = [len(segment) // 4 for segment in segments]
        entry = address.to_bytes(8, "little") + lengths[0].to_bytes(2, "little")
        entry += lengths[1].to_bytes(4, "little") + lengths[2].to_bytes(2, "little")
        entries[layout.entry_index(strip, slice_index, row)] = entry
        tiles.append((strip, slice_index, row, address, align16(len(data))))
        body += data + bytes(-len(data) % 16)
    return StoredList(layout, region, table, bytes(body), b"".join(entries), tiles, overflow)


def read_list(memory, layout, table):
    """Reads a list back from a memory image into an HWC tensor of codes."""
    codes = np.zeros((layout.rows, layout.cols, layout.channels), dtype=np.int64)
    for strip in range(layout.strips):
        for slice_index in range(layout.slices):
            for row in range(layout.rows):
                entry = memory.read(table + 16 * layout.entry_index(strip, slice_index, row), 16)
                address = int.from_bytes(entry[0:8], "little")
                lengths = [int.from_bytes(entry[8:10], "little"), int.from_bytes(entry[10:14], "little"),
                           int.from_bytes(entry[14:16], "little")]
                offset = address
                for (first, last), words in zip(layout.segments(strip), lengths):
                    for column, channel, value in decode_packets(memory.read(offset, 4 * words), layout.order):
                        if not first <= column < last:
                            raise ValueError(f"event at column {column} outside its segment")
                        codes[row, column, channel] = value
                    offset += 4 * words
    return codes


def dense_image(codes, row_stride, pixel_bytes, background=None):
    """HWC bytes of a dense tensor, written over a background that fills the unused bytes."""
    height, width, channels = codes.shape
    image = bytearray(background if background is not None else bytes(height * row_stride))
    for y in range(height):
        for x in range(width):
            offset = y * row_stride + x * pixel_bytes
            image[offset:offset + channels] = bytes(int(v) & 0xFF for v in codes[y, x])
    return bytes(image)


def read_dense(memory, desc):
    """The input tensor of a dense-input layer. Bytes of channels at or above in_c are ignored."""
    codes = np.zeros((desc.in_h, desc.in_w, desc.in_c), dtype=np.int64)
    for y in range(desc.in_h):
        row = memory.read(desc.dense_addr + y * desc.dense_row_stride, desc.in_w * desc.dense_pixel_bytes)
        for x in range(desc.in_w):
            pixel = row[x * desc.dense_pixel_bytes:x * desc.dense_pixel_bytes + desc.in_c]
            codes[y, x, :] = [v - 256 if v >= 128 else v for v in pixel]
    return codes


# DRAM IMAGE
class Memory:
    """Sparse byte image of DRAM, kept as 16-byte lines."""

    def __init__(self):
        self.lines = {}

    def write(self, address, data):
        for offset in range(0, len(data)):
            line = self.lines.setdefault((address + offset) >> 4, bytearray(16))
            line[(address + offset) & 15] = data[offset]

    def write_fast(self, address, data):
        if address & 15:
            self.write(address, data)
            return
        for offset in range(0, len(data), 16):
            chunk = data[offset:offset + 16]
            line = self.lines.setdefault((address + offset) >> 4, bytearray(16))
            line[0:len(chunk)] = chunk

    def read(self, address, length):
        out = bytearray()
        for offset in range(length):
            line = self.lines.get((address + offset) >> 4)
            out.append(line[(address + offset) & 15] if line else 0)
        return bytes(out)

    def hex_text(self):
        text = []
        previous = None
        for key in sorted(self.lines):
            if previous is None or key != previous + 1:
                text.append(f"@{key << 4:010x}")
            text.append(bytes(reversed(self.lines[key])).hex())
            previous = key
        return "\n".join(text) + "\n"


def hex_lines(address, data):
    """Lines for $readmemh-style loading of data at a 16-byte aligned address."""
    assert address % 16 == 0
    padded = bytes(data) + bytes(-len(data) % 16)
    text = [f"@{address:010x}"]
    for offset in range(0, len(padded), 16):
        text.append(bytes(reversed(padded[offset:offset + 16])).hex())
    return "\n".join(text) + "\n"


class Allocator:
    def __init__(self, base):
        self.next = base
        self.regions = []

    def take(self, size, align=16, gap=256):
        address = (self.next + align - 1) // align * align
        self.next = address + size + gap
        self.regions.append((address, address + align16(size)))
        return address


# LAYER DESCRIPTOR
@dataclass
class LayerDesc:
    mode: int = MODE_CONV
    ksize: int = 3
    stride2: int = 0
    pad: int = 1
    carry: int = 0
    int4: int = 0
    act: int = ACT_RELU
    pool: int = POOL_NONE
    pool_avg: int = 0
    chan_major: int = 0
    in_dense: int = 0
    in_chan_major: int = 0
    relu6_code: int = 0
    in_w: int = 0
    in_h: int = 0
    in_c: int = 0
    out_c: int = 0
    out_w: int = 0
    out_h: int = 0
    tile_w: int = 0
    tile_h: int = 0
    groups_e: int = 0
    groups_g: int = 0
    pe_filters: int = 0
    in_strip_w: int = 0
    in_band: int = 0
    in_join: int = 1
    in_slices: int = 1
    out_band: int = 0
    block_channels: int = 0
    blocks: int = 0
    ibuf_bank: int = 0
    ibuf_banks_log2: int = 1
    ring_bank: int = 16
    ring_banks_log2: int = 3
    weight_sub: int = 0
    weight_base: int = 0
    param_base: int = 0
    weight_words: int = 0
    param_words: int = 0
    weight_addr: int = 0
    param_addr: int = 0
    in_ptab: int = 0
    out_ptab: int = 0
    out_region: int = 0
    out_region_bytes: int = 0
    dense_addr: int = 0
    dense_row_stride: int = 0
    dense_pixel_bytes: int = 0
    fc_ptr_base: int = 0
    fc_entry_base: int = 0
    fc_inputs: int = 0
    reserved: dict = field(default_factory=dict)     # word -> bits forced on, for error tests

    # GEOMETRY
    @property
    def stride(self):
        return 2 if self.stride2 else 1

    @property
    def passes_x(self):
        return ceil_div(self.ksize, 3) if self.mode == MODE_CONV else 1

    @property
    def passes(self):
        return self.passes_x ** 2

    @property
    def image_pes(self):
        return self.groups_g if self.mode == MODE_PW else NUM_PE

    @property
    def block_width(self):
        """Input channels that one weight image spans: block_channels when streamed, else in_c."""
        return self.block_channels if self.blocks else self.in_c

    def block_stride(self):
        return align16(WORD_BYTES * self.weight_words * self.image_pes)

    def weight_image_bytes(self):
        if self.blocks:
            return self.blocks * self.block_stride()
        return WORD_BYTES * self.weight_words * self.image_pes

    @property
    def slice_channels(self):
        if self.mode == MODE_PW:
            return self.groups_g * self.pe_filters
        if self.mode == MODE_FC:
            return max(self.out_c, 1)
        return SLICE_CH

    @property
    def slices(self):
        return ceil_div(self.out_c, self.slice_channels)

    @property
    def full_groups(self):
        return min(9, ceil_div(self.out_c, GROUP_CH))

    def groups_in_slice(self, slice_index):
        channels = min(self.out_c - slice_index * SLICE_CH, SLICE_CH)
        return ceil_div(channels, GROUP_CH)

    @property
    def pool_stride(self):
        return 1 if self.pool == POOL_NONE else 2

    @property
    def strips(self):
        if self.mode == MODE_FC:
            return 1
        return ceil_div(self.out_w, self.tile_w)

    @property
    def tiles(self):
        if self.mode == MODE_FC:
            return 1
        return ceil_div(self.out_h, self.tile_h)

    @property
    def pooled(self):
        return pooled_size(self.out_h, self.out_w, self.pool)

    @property
    def out_strip_w(self):
        return self.tile_w // self.pool_stride

    def input_layout(self):
        # The consumer only needs the number of slices, so the producer's
        # split is taken as even.
        bounds = slice_bounds(self.in_c, ceil_div(self.in_c, max(self.in_slices, 1)))
        if len(bounds) != self.in_slices:
            raise ValueError("input slices do not divide the channels")
        return ListLayout(self.in_h, self.in_w, self.in_c, self.in_strip_w, self.in_band, bounds,
                          "chan" if self.in_chan_major else "row")

    def output_layout(self):
        rows, cols = self.pooled
        if self.mode == MODE_FC:
            rows, cols = 1, 1
            strip_w = 1
        else:
            strip_w = self.out_strip_w
        return ListLayout(rows, cols, self.out_c, strip_w, self.out_band,
                          slice_bounds(self.out_c, self.slice_channels), "chan" if self.chan_major else "row")

    def fire_order(self):
        """Storage tiles in the order they are fired: strip, tile, slice, row."""
        layout = self.output_layout()
        if self.mode == MODE_FC:
            return [(0, 0, 0)]
        order = []
        for strip in range(min(self.strips, layout.strips)):
            for tile in range(self.tiles):
                for slice_index in range(self.slices):
                    for row in range(layout.rows):
                        if row * self.pool_stride // self.tile_h == tile:
                            order.append((strip, slice_index, row))
        return order

    def halo(self):
        left = self.pad
        right = self.ksize - 1 - self.pad - (self.stride - 1)
        return left, max(right, 0)

    def input_rows(self, tile):
        """Absolute input rows of a tile, before clipping to the layer."""
        if self.mode == MODE_FC:
            return 0, self.in_h - 1
        k, s, p = self.ksize, self.stride, self.pad
        first_out = tile * self.tile_h
        rows_out = min(self.tile_h, self.out_h - first_out)
        if not self.carry:
            top = first_out * s - p
            if self.pool == POOL_3X3 and first_out > 0:
                top -= s
            return top, (first_out + rows_out - 1) * s - p + k - 1
        owners = [y for y in range(self.in_h) if max(0, ceil_div(y + p - k + 1, s)) // self.tile_h == tile]
        if not owners:
            return first_out * s, first_out * s - 1
        return owners[0], owners[-1]

    def input_cols(self, strip):
        if self.mode == MODE_FC:
            return 0, self.in_join * self.in_strip_w - 1
        first_out = strip * self.tile_w
        cols_out = min(self.tile_w, self.out_w - first_out)
        left = first_out * self.stride - self.pad
        if self.pool == POOL_3X3 and first_out > 0:
            left -= self.stride
        return left, (first_out + cols_out - 1) * self.stride - self.pad + self.ksize - 1

    def output_rows(self, tile):
        """Conv output rows whose sums a tile's issues update, as a half-open range."""
        first_out = tile * self.tile_h
        if self.carry:
            return first_out, min(first_out + 2 * self.tile_h, self.out_h)
        top = first_out - 1 if self.pool == POOL_3X3 and first_out > 0 else first_out
        return top, min(first_out + self.tile_h, self.out_h)

    def output_cols(self, strip):
        first_out = strip * self.tile_w
        left = first_out - 1 if self.pool == POOL_3X3 and first_out > 0 else first_out
        return left, min(first_out + self.tile_w, self.out_w)

    def owned_rows(self, tile):
        """Input rows a tile loads, clipped to the layer."""
        top, bottom = self.input_rows(tile)
        return max(top, 0), min(bottom, self.in_h - 1) + 1

    def pass_taps(self, index):
        """Kernel rows (or columns) of 3x3 pass row index."""
        if self.mode != MODE_CONV:
            return list(range(self.ksize))
        return [3 * index + m for m in range(3) if 3 * index + m < self.ksize]

    def issue_groups(self):
        """Issues per event and pass, and the filters they hold in all."""
        if self.mode == MODE_CONV:
            return sum(self.groups_in_slice(s) for s in range(self.slices)), self.out_c
        if self.mode == MODE_PW:
            return self.slices, self.out_c
        return 1, 1

    # PACKING
    def words(self):
        w = [0] * 32
        w[0] = (self.mode | self.ksize << 2 | self.stride2 << 5 | self.pad << 6 | self.carry << 8
                | self.int4 << 9 | self.act << 10 | self.pool << 12 | self.pool_avg << 14
                | self.chan_major << 15 | self.in_dense << 16 | self.in_chan_major << 17
                | self.relu6_code << 24)
        w[2] = self.in_w | self.in_h << 16
        w[3] = self.in_c | self.out_c << 16
        w[4] = self.out_w | self.out_h << 16
        w[5] = (self.tile_w | self.tile_h << 8 | self.groups_e << 16 | self.groups_g << 19
                | self.pe_filters << 24)
        w[6] = self.in_strip_w | self.in_band << 12 | self.in_join << 16 | self.in_slices << 24
        w[7] = self.out_band
        w[8] = self.block_channels | self.blocks << 16
        w[10] = (self.ibuf_bank | self.ibuf_banks_log2 << 5 | self.ring_bank << 8
                 | self.ring_banks_log2 << 13)
        w[11] = self.weight_sub | self.weight_base << 8 | self.param_base << 16
        w[12] = self.weight_words | self.param_words << 16
        for index, value in ((13, self.weight_addr), (15, self.param_addr), (17, self.in_ptab),
                             (19, self.out_ptab), (21, self.out_region), (24, self.dense_addr)):
            w[index] = value & 0xFFFFFFFF
            w[index + 1] = value >> 32
        w[23] = self.out_region_bytes
        w[26] = self.dense_row_stride
        w[27] = self.dense_pixel_bytes
        w[28] = self.fc_ptr_base | self.fc_entry_base << 8
        w[29] = self.fc_inputs
        for index, bits in self.reserved.items():
            w[index] |= bits
        return w

    def pack(self):
        return b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in self.words())

    # CHECKS
    def check(self):
        """The first failing descriptor check in the order of the error table, or ERR_NONE."""
        for check in (self.check_mode, self.check_shape, self.check_acc, self.check_tile,
                      self.check_carry, self.check_strip, self.check_weights, self.check_buffer,
                      self.check_order, self.check_groups):
            if not check():
                return {self.check_mode: ERR_DESC_MODE, self.check_shape: ERR_DESC_SHAPE,
                        self.check_acc: ERR_DESC_ACC, self.check_tile: ERR_DESC_TILE,
                        self.check_carry: ERR_DESC_CARRY, self.check_strip: ERR_DESC_STRIP,
                        self.check_weights: ERR_DESC_WEIGHTS, self.check_buffer: ERR_DESC_BUFFER,
                        self.check_order: ERR_DESC_ORDER, self.check_groups: ERR_DESC_GROUPS}[check]
        return ERR_NONE

    def reserved_clear(self):
        words = self.words()
        masks = {0: 0x00FC0000, 1: 0xFFFFFFFF, 5: 0xC0000000, 6: 0x00F0C000, 7: 0xFFFFFFFC,
                 8: 0xFF00F000, 9: 0xFFFFFFFF, 10: 0xFFFF0000, 11: 0xFF0000FE, 14: 0xFFFFFF00,
                 16: 0xFFFFFF00, 18: 0xFFFFFF00, 20: 0xFFFFFF00, 22: 0xFFFFFF00, 25: 0xFFFFFF00,
                 28: 0xFFFF0000, 30: 0xFFFFFFFF, 31: 0xFFFFFFFF}
        return all(words[index] & mask == 0 for index, mask in masks.items())

    def check_mode(self):
        kernels = {MODE_CONV: (3, 5, 7), MODE_PW: (1,), MODE_DW: (3,), MODE_FC: (1,)}
        if self.ksize not in kernels[self.mode] or self.pad > self.ksize - 1:
            return False
        if self.act not in (ACT_NONE, ACT_RELU, ACT_RELU6) or self.pool not in (POOL_NONE, POOL_2X2, POOL_3X3):
            return False
        if self.mode == MODE_FC and (self.stride2 or self.pool or self.carry or self.in_dense):
            return False
        if self.mode == MODE_DW and self.in_dense:
            return False
        if self.mode in (MODE_DW, MODE_FC) and self.blocks:
            return False
        if self.act == ACT_RELU6 and self.relu6_code == 0:
            return False
        if self.act == ACT_RELU6 and self.relu6_code > 127:
            return False
        return self.reserved_clear()

    def check_shape(self):
        if self.in_c > 4096 or self.out_c > 4096:
            return False
        if self.mode == MODE_FC:
            if self.out_c > (FC_INT4_NEURONS if self.int4 else FC_NEURONS):
                return False
            sizes = (self.in_w, self.in_h, self.in_c, self.out_c, self.fc_inputs)
            return min(sizes) > 0 and self.out_w == 1 and self.out_h == 1
        sizes = (self.in_w, self.in_h, self.in_c, self.out_c, self.out_w, self.out_h, self.tile_w, self.tile_h)
        if min(sizes) == 0:
            return False
        if self.mode == MODE_DW and self.out_c != self.in_c:
            return False
        if self.mode in (MODE_CONV, MODE_DW) and self.out_c > MAX_SLICES * SLICE_CH:
            return False
        k, s, p = self.ksize, self.stride, self.pad
        if self.in_h + 2 * p < k or self.in_w + 2 * p < k:
            return False
        return (self.out_h == (self.in_h + 2 * p - k) // s + 1
                and self.out_w == (self.in_w + 2 * p - k) // s + 1)

    def accumulator_words(self):
        extra = 1 if self.pool == POOL_3X3 else 0
        if self.mode in (MODE_CONV, MODE_DW):
            per_group = ceil_div(self.tile_h + extra, 3) * ceil_div(self.tile_w + extra, 3)
            return self.full_groups * per_group
        if self.mode == MODE_PW:
            e = max(self.groups_e, 1)
            if self.pool == POOL_2X2:
                windows = (self.tile_h // 2) * (self.tile_w // 2)
                return 4 * ceil_div(windows, e)
            return ceil_div((self.tile_h + extra) * (self.tile_w + extra), e)
        return 0

    def check_acc(self):
        return self.mode == MODE_FC or self.accumulator_words() <= ACC_DEPTH

    def tile_frames(self):
        for tile in range(self.tiles):
            top, bottom = self.input_rows(tile)
            yield bottom - top + 1
        for strip in range(self.strips):
            left, right = self.input_cols(strip)
            yield -(right - left + 1)

    def check_tile(self):
        if self.mode == MODE_FC:
            return self.in_h <= MAX_TILE_ROWS and self.in_w <= MAX_TILE_COLS
        for size in self.tile_frames():
            if size > MAX_TILE_ROWS or -size > MAX_TILE_COLS:
                return False
        return True

    def check_carry(self):
        if not self.carry:
            return True
        if self.blocks:
            return False
        return (self.slices == 1 and self.tile_h % 3 == 0 and self.tile_h >= self.ksize - 1
                and self.tile_h % self.pool_stride == 0 and self.pool != POOL_3X3)

    def check_strip(self):
        if self.mode == MODE_FC:
            # The input tile is every strip of the list.
            strips = ceil_div(self.in_w, self.in_strip_w) if self.in_strip_w else 0
            return strips == self.in_join and (strips == 1 or self.in_strip_w >= 2 * self.in_band)
        if self.strips > 1 and self.tile_w // self.pool_stride < 2 * self.out_band:
            return False
        # Dense input has no list, so only the output list is checked.
        if self.in_dense:
            return True
        if self.tile_w * self.stride != self.in_join * self.in_strip_w:
            return False
        # A list narrower than two bands can keep a later strip's halo columns in its left band, which the loader
        # never takes as halo, so it is read only whole, as one strip by a layer of one strip.
        if (ceil_div(self.in_w, self.in_strip_w) > 1 or self.strips > 1) and self.in_strip_w < 2 * self.in_band:
            return False
        # Only loaded halos need a band. The left band comes from the strip to the left of a later consumer strip,
        # and the right band from a storage strip right of a consumer strip, which exists when the list has more
        # strips than the first consumer strip covers.
        left, right = self.halo()
        # Under 3x3 pooling a strip's conv region starts one conv column left of the strip.
        if self.pool == POOL_3X3 and self.strips > 1:
            left += self.stride
        if self.strips > 1 and self.in_band < left:
            return False
        return ceil_div(self.in_w, self.in_strip_w) <= self.in_join or self.in_band >= right

    def check_weights(self):
        weight_end = self.weight_base + self.weight_words
        param_end = self.param_base + self.param_words
        if weight_end > SUB_BANK_WORDS or param_end > SUB_BANK_WORDS:
            return False
        if self.mode == MODE_FC and self.fc_ptr_base + ceil_div(self.fc_inputs, 8) > SUB_BANK_WORDS:
            return False
        if self.mode == MODE_DW:
            kernel_words = ceil_div(self.full_groups, 2) if self.int4 else self.full_groups
            if self.weight_words < self.slices * kernel_words or self.param_words < self.slices * self.full_groups:
                return False
        if self.blocks:
            width = self.block_channels
            if width == 0 or self.int4 and width % 2:
                return False
            if self.blocks * width < self.in_c or (self.blocks - 1) * width >= self.in_c:
                return False
        return weight_end <= self.param_base or param_end <= self.weight_base

    def check_buffer(self):
        ibuf = set(range(self.ibuf_bank, self.ibuf_bank + 2 * (1 << self.ibuf_banks_log2)))
        ring = set(range(self.ring_bank, self.ring_bank + (1 << self.ring_banks_log2)))
        if self.mode == MODE_DW:
            ibuf = set()
            if ring & set(range(NUM_PE)):
                return False
        if max(ibuf | ring) >= EVENT_BANKS or ibuf & ring:
            return False
        # The ring must hold one full output row of a slice, plus a word per segment.
        if self.ring_banks_log2 > 3:
            return False
        width = 1 if self.mode == MODE_FC else self.tile_w // self.pool_stride
        row_events = width * min(self.out_c, self.slice_channels)
        return 256 << self.ring_banks_log2 >= ceil_div(row_events, 8) + 3

    def check_order(self):
        if self.mode == MODE_FC:
            return True
        e = self.groups_e if self.mode == MODE_PW else 1
        if self.chan_major and e > 1:
            return False
        if self.pool != POOL_NONE and (self.tile_h % 2 or self.tile_w % 2):
            return False
        if self.mode == MODE_PW and self.pool == POOL_3X3 and e > 1:
            return False
        return True

    def check_groups(self):
        if self.mode == MODE_PW:
            if min(self.groups_e, self.groups_g, self.pe_filters) == 0 or self.groups_e > 4:
                return False
            if self.groups_e * self.groups_g > NUM_PE or self.pe_filters > 36:
                return False
        if self.slices > 255:
            return False
        return self.in_slices != 0

    # CAPACITY
    def ibuf_events(self):
        """Events an input buffer holds. In DW mode the limit applies to each PE's region of each slice."""
        if self.mode == MODE_DW:
            return EVENTS_PER_WORD * (BANK_WORDS // 2 // self.slices)
        return (1 << self.ibuf_banks_log2) * BANK_WORDS * EVENTS_PER_WORD


# WEIGHT AND PARAMETER IMAGES
def channel_words(desc, channels):
    return ceil_div(channels, 2) if desc.int4 else channels


def conv_weight_words(desc):
    return desc.slices * desc.full_groups * desc.passes * channel_words(desc, desc.block_width)


def param_words(desc):
    if desc.mode == MODE_PW:
        return 9 * desc.slices
    if desc.mode == MODE_FC:
        return 9 * ceil_div(desc.out_c, SLICE_CH)
    return desc.slices * desc.full_groups


def set_weight(word, position, value, int4):
    if int4:
        if not -8 <= value <= 7:
            raise ValueError(f"INT4 weight {value}")
        nibble = value & 0xF
        byte = position // 2
        word[byte] |= nibble << (4 * (position % 2))
    else:
        word[position] = value & 0xFF


def streamed_image(desc, weights, build):
    """One image per weight block, each padded to a 16-byte boundary."""
    parts = []
    count = 0
    for block in range(desc.blocks):
        image, count = build(desc, weights, block * desc.block_channels)
        parts.append(image + bytes(align16(len(image)) - len(image)))
    return b"".join(parts), count


def conv_weight_image(desc, weights):
    """Weight image of a CONV layer, weights [F, C, K, K]: 16 PEs of weight_words words."""
    if desc.blocks:
        return streamed_image(desc, weights, conv_block_image)
    return conv_block_image(desc, weights, 0)


def conv_block_image(desc, weights, first):
    """Words of input channels from first on, block_width of them, counted from first."""
    count = conv_weight_words(desc)
    g9, passes, px = desc.full_groups, desc.passes, desc.passes_x
    width = desc.block_width
    stride = channel_words(desc, width)
    image = []
    for pe in range(NUM_PE):
        words = [bytearray(WORD_BYTES) for _ in range(count)]
        for s in range(desc.slices):
            for g in range(g9):
                for p in range(passes):
                    for c in range(first, min(first + width, desc.in_c)):
                        offset = c - first
                        index = ((s * g9 + g) * passes + p) * stride + (offset // 2 if desc.int4 else offset)
                        for lane in range(LANES):
                            f = SLICE_CH * s + GROUP_CH * g + 4 * pe + lane
                            if f >= desc.out_c:
                                continue
                            for m in range(MULTS):
                                ky = 3 * (p // px) + m // 3
                                kx = 3 * (p % px) + m % 3
                                if ky >= desc.ksize or kx >= desc.ksize:
                                    continue
                                value = int(weights[f, c, ky, kx])
                                if desc.int4:
                                    set_weight(words[index], 36 * (offset % 2) + 9 * lane + m, value, True)
                                else:
                                    set_weight(words[index], 9 * lane + m, value, False)
        image.append(b"".join(words))
    return b"".join(image), count


def pw_weight_image(desc, weights):
    """Weight image of a PW layer, weights [F, C, 1, 1]: G image PEs."""
    if desc.blocks:
        return streamed_image(desc, weights, pw_block_image)
    return pw_block_image(desc, weights, 0)


def pw_block_image(desc, weights, first):
    g, f_per_pe = desc.groups_g, desc.pe_filters
    width = desc.block_width
    stride = channel_words(desc, width)
    count = desc.slices * stride
    image = []
    for pe in range(g):
        words = [bytearray(WORD_BYTES) for _ in range(count)]
        for s in range(desc.slices):
            for c in range(first, min(first + width, desc.in_c)):
                offset = c - first
                index = s * stride + (offset // 2 if desc.int4 else offset)
                for lane in range(LANES):
                    for m in range(MULTS):
                        local = 4 * m + lane
                        f = s * g * f_per_pe + f_per_pe * pe + local
                        if local >= f_per_pe or f >= desc.out_c:
                            continue
                        value = int(weights[f, c, 0, 0])
                        if desc.int4:
                            set_weight(words[index], 36 * (offset % 2) + 9 * lane + m, value, True)
                        else:
                            set_weight(words[index], 9 * lane + m, value, False)
        image.append(b"".join(words))
    return b"".join(image), count


def dw_weight_words(desc):
    if desc.int4:
        return desc.slices * ceil_div(desc.full_groups, 2)
    return desc.slices * desc.full_groups


def dw_weight_image(desc, weights):
    """Weight image of a DW layer, weights [C, 3, 3]. With INT4 two groups share a word."""
    count = dw_weight_words(desc)
    pairs = ceil_div(desc.full_groups, 2)
    image = []
    for pe in range(NUM_PE):
        words = [bytearray(WORD_BYTES) for _ in range(count)]
        for s in range(desc.slices):
            for g in range(9):
                for lane in range(LANES):
                    channel = SLICE_CH * s + GROUP_CH * g + NUM_PE * lane + pe
                    if channel >= desc.out_c:
                        continue
                    for m in range(MULTS):
                        value = int(weights[channel, m // 3, m % 3])
                        if desc.int4:
                            set_weight(words[s * pairs + g // 2], 36 * (g % 2) + 9 * lane + m, value, True)
                        else:
                            set_weight(words[s * desc.full_groups + g], 9 * lane + m, value, False)
        image.append(b"".join(words))
    return b"".join(image), count


def param_word(entries):
    """One parameter word from four (bias, multiplier, shift) entries."""
    value = 0
    for k, (bias, mult, shift) in enumerate(entries):
        value |= (bias & 0xFFFFFFFF) << (72 * k)
        value |= (mult & 0xFFFFFFFF) << (72 * k + 32)
        value |= (shift & 0xFF) << (72 * k + 64)
    return value.to_bytes(WORD_BYTES, "little")


def param_image(desc, bias, mult, shift):
    """Parameter image. Channels that do not exist get multiplier 1 so no check can trip on them."""
    def entry(channel):
        if channel < desc.out_c:
            return int(bias[channel]), int(mult[channel]), int(shift[channel])
        return 0, 1, 0

    count = param_words(desc)
    image = []
    if desc.mode == MODE_PW:
        g, f_per_pe = desc.groups_g, desc.pe_filters
        for pe in range(g):
            for s in range(desc.slices):
                for m in range(MULTS):
                    channels = [s * g * f_per_pe + f_per_pe * pe + 4 * m + k for k in range(LANES)]
                    image.append(param_word([entry(c) if 4 * m + k < f_per_pe else (0, 1, 0)
                                             for k, c in enumerate(channels)]))
        return b"".join(image), count
    for pe in range(NUM_PE):
        for word in range(count):
            if desc.mode == MODE_FC:
                a, b = divmod(word, 9)
                channels = [SLICE_CH * a + GROUP_CH * b + 4 * pe + k for k in range(LANES)]
            else:
                s, g = divmod(word, desc.full_groups)
                if desc.mode == MODE_DW:
                    channels = [SLICE_CH * s + GROUP_CH * g + NUM_PE * k + pe for k in range(LANES)]
                else:
                    channels = [SLICE_CH * s + GROUP_CH * g + 4 * pe + k for k in range(LANES)]
            image.append(param_word([entry(c) for c in channels]))
    return b"".join(image), count


def decode_conv_weights(desc, image):
    """Inverse of conv_weight_image, written from the table independently of it."""
    count = conv_weight_words(desc)
    weights = np.zeros((desc.out_c, desc.in_c, desc.ksize, desc.ksize), dtype=np.int64)
    channel_words = ceil_div(desc.in_c, 2) if desc.int4 else desc.in_c
    for pe in range(NUM_PE):
        for index in range(count):
            word = image[(pe * count + index) * WORD_BYTES:(pe * count + index + 1) * WORD_BYTES]
            row, cw = divmod(index, channel_words)
            sg, p = divmod(row, desc.passes)
            s, g = divmod(sg, desc.full_groups)
            for half in range(2 if desc.int4 else 1):
                c = 2 * cw + half if desc.int4 else cw
                if c >= desc.in_c:
                    continue
                for lane in range(LANES):
                    for m in range(MULTS):
                        if desc.int4:
                            nibble = (word[(36 * half + 9 * lane + m) // 2] >> (4 * ((9 * lane + m) % 2))) & 0xF
                            value = nibble - 16 if nibble >= 8 else nibble
                        else:
                            value = word[9 * lane + m] - 256 if word[9 * lane + m] >= 128 else word[9 * lane + m]
                        f = SLICE_CH * s + GROUP_CH * g + 4 * pe + lane
                        ky = 3 * (p // desc.passes_x) + m // 3
                        kx = 3 * (p % desc.passes_x) + m % 3
                        if f < desc.out_c and ky < desc.ksize and kx < desc.ksize:
                            weights[f, c, ky, kx] = value
                        elif value:
                            raise ValueError("nonzero weight outside the kernel or filters")
    return weights


# FULLY CONNECTED IMAGE
def fc_neuron_place(n):
    """PE, lane, bank and word of output neuron n."""
    return (n // LANES) % NUM_PE, n % LANES, (n // GROUP_CH) % MULTS, n // SLICE_CH


FC_INT8_ENTRY = (16, 2)    # entry bits and rows of an entry word
FC_INT4_ENTRY = (10, 3)


def fc_entry(desc, weight, lane, word):
    if desc.int4:
        if not -8 <= weight <= 7:
            raise ValueError(f"INT4 weight {weight}")
        if word >= 16:
            raise ValueError(f"INT4 FC neuron in word {word}")
        return (weight & 0xF) | lane << 4 | word << 6
    if word >= ACC_DEPTH:
        raise ValueError(f"FC neuron in word {word}")
    return (weight & 0xFF) | lane << 8 | word << 10 | 1 << 15


def fc_weight_image(desc, weights):
    """Pointer and entry words for every PE. INT8 entries are 16 bits in two rows, INT4 entries 10 bits in three
    rows, and entry k of a row sits at bits width * (9 row + k)."""
    outputs, inputs = weights.shape
    width, rows = FC_INT4_ENTRY if desc.int4 else FC_INT8_ENTRY
    pointer_words = ceil_div(inputs, 8)
    per_pe = []
    for pe in range(NUM_PE):
        entry_words = []
        pointers = []
        neurons = [n for n in range(outputs) if fc_neuron_place(n)[0] == pe]
        for i in range(inputs):
            pending = [[] for _ in range(MULTS)]
            for n in neurons:
                weight = int(weights[n, i])
                if weight:
                    _, lane, bank, word = fc_neuron_place(n)
                    pending[bank].append((fc_entry(desc, weight, lane, word), lane))
            first = len(entry_words)
            while any(pending):
                value = 0
                for k in range(MULTS):
                    lanes_used = set()
                    for row in range(rows):
                        for position, (entry, lane) in enumerate(pending[k]):
                            if lane not in lanes_used:
                                value |= entry << (width * (9 * row + k))
                                lanes_used.add(lane)
                                pending[k].pop(position)
                                break
                entry_words.append(value)
            if first >= 512 or len(entry_words) - first >= 512:
                raise ValueError("FC entry list past the pointer fields")
            pointers.append((first, len(entry_words) - first))
        words = []
        for k in range(pointer_words):
            value = 0
            for slot in range(8):
                if 8 * k + slot < inputs:
                    first, number = pointers[8 * k + slot]
                    value |= (first | number << 9) << (36 * slot)
            words.append(value)
        per_pe.append((words, entry_words))
    # The bases are sub-bank words and image word i lands at weight_base + i.
    pointer_at = desc.fc_ptr_base - desc.weight_base
    entry_at = desc.fc_entry_base - desc.weight_base
    if min(pointer_at, entry_at) < 0:
        raise ValueError("FC pointer or entry words below weight_base")
    count = max(entry_at + len(entries) for _, entries in per_pe)
    count = max(count, pointer_at + pointer_words)
    image = bytearray()
    for words, entries in per_pe:
        block = [0] * count
        for k, value in enumerate(words):
            block[pointer_at + k] = value
        for k, value in enumerate(entries):
            block[entry_at + k] = value
        for value in block:
            image += value.to_bytes(WORD_BYTES, "little")
    return bytes(image), count


# LAYERS
def reach(coordinates, taps, stride, pad, low, high):
    """Outputs in [low, high) that each input coordinate reaches through the given kernel taps."""
    counts = np.zeros(len(coordinates), dtype=np.int64)
    for tap in taps:
        offset = coordinates + pad - tap
        output = offset // stride
        counts += (offset % stride == 0) & (offset >= 0) & (output >= low) & (output < high)
    return counts


@dataclass
class Layer:
    desc: LayerDesc
    weights: np.ndarray          # [F, C, K, K], DW [C, 3, 3], FC [N, I]
    bias: np.ndarray
    mult: np.ndarray
    shift: np.ndarray

    def sums(self, codes):
        d = self.desc
        if d.mode == MODE_DW:
            return depthwise_sums(codes, self.weights, d.stride, d.pad)
        if d.mode == MODE_FC:
            return fc_sums(self.fc_vector(codes), self.weights).reshape(1, 1, -1)
        return conv_sums(codes, self.weights, d.stride, d.pad)

    def fc_vector(self, codes):
        """Input vector of an FC layer. Indices at or above fc_inputs are dropped."""
        vector = np.zeros(self.desc.fc_inputs, dtype=np.int64)
        flat = codes.reshape(-1)[:self.desc.fc_inputs]
        vector[:len(flat)] = flat
        return vector

    def evaluate(self, codes):
        d = self.desc
        return fire(self.sums(codes), self.bias, self.mult, self.shift, d.act, d.relu6_code or 127,
                    d.pool, bool(d.pool_avg))

    def effectual_macs(self, codes):
        return self.issue_counts(codes)[1]

    def issue_counts(self, codes):
        """CNT_EVENTS and CNT_MACS of the layer: issues that reach an output of their work unit."""
        d = self.desc
        if d.mode == MODE_FC:
            vector = self.fc_vector(codes)
            return int(np.count_nonzero(vector)), int(np.count_nonzero(self.weights[:, vector != 0]))
        per_position = np.count_nonzero(codes, axis=2).astype(np.int64)
        issues_per_event, filters = d.issue_groups()
        events = 0
        products = 0
        for strip in range(d.strips):
            left, right = d.input_cols(strip)
            left, right = max(left, 0), min(right, d.in_w - 1) + 1
            col_lo, col_hi = d.output_cols(strip)
            for tile in range(d.tiles):
                top, bottom = d.owned_rows(tile)
                row_lo, row_hi = d.output_rows(tile)
                block = per_position[top:bottom, left:right]
                for pass_y in range(d.passes_x):
                    rows = reach(np.arange(top, bottom), d.pass_taps(pass_y), d.stride, d.pad, row_lo, row_hi)
                    for pass_x in range(d.passes_x):
                        cols = reach(np.arange(left, right), d.pass_taps(pass_x), d.stride, d.pad, col_lo, col_hi)
                        events += int(((rows[:, None] > 0) & (cols[None, :] > 0)).astype(np.int64).ravel()
                                      @ block.ravel())
                        products += int((rows[:, None] * cols[None, :]).ravel() @ block.ravel())
        return events * issues_per_event, products * filters

    def weight_image(self):
        d = self.desc
        if d.mode == MODE_CONV:
            return conv_weight_image(d, self.weights)
        if d.mode == MODE_PW:
            return pw_weight_image(d, self.weights)
        if d.mode == MODE_DW:
            return dw_weight_image(d, self.weights)
        return fc_weight_image(d, self.weights)

    def param_image(self):
        return param_image(self.desc, self.bias, self.mult, self.shift)

    def max_tile_events(self, codes):
        """Largest number of events any input tile loads, after dropping events outside the frame."""
        d = self.desc
        largest = 0
        for strip in range(d.strips):
            left, right = d.input_cols(strip)
            for tile in range(d.tiles):
                top, bottom = d.input_rows(tile)
                block = codes[max(top, 0):max(bottom + 1, 0), max(left, 0):max(right + 1, 0), :]
                if d.mode == MODE_DW:
                    # Each PE bank holds one region per slice, so the limit applies per PE and slice.
                    for first in range(0, d.out_c, SLICE_CH):
                        region = block[:, :, first:first + SLICE_CH]
                        for pe in range(NUM_PE):
                            largest = max(largest, int(np.count_nonzero(region[:, :, pe::NUM_PE])))
                else:
                    largest = max(largest, int(np.count_nonzero(block)))
        return largest


# MERGE DESCRIPTOR
MERGE_ADD = 0
MERGE_GAP_EVENTS = 1
MERGE_GAP_DENSE = 2
MAX_CHANNELS = 4096
MERGE_TILE_EVENTS = {MERGE_ADD: 8192, MERGE_GAP_EVENTS: 16384, MERGE_GAP_DENSE: 16384}


def largest_storage_tile(codes, layout):
    """Most events that one storage tile of a list holds."""
    largest = 0
    for strip in range(layout.strips):
        first = strip * layout.strip_w
        for low, high in layout.slice_bounds:
            counts = np.count_nonzero(codes[:, first:first + layout.strip_w, low:high], axis=(1, 2))
            largest = max(largest, int(counts.max(initial=0)))
    return largest


@dataclass
class MergeDesc:
    op: int = MERGE_ADD
    act: int = ACT_NONE
    chan_major: int = 0
    relu6_code: int = 0
    width: int = 0
    height: int = 0
    channels: int = 0
    strip_w: int = 0
    band: int = 0
    slices: int = 1
    a_ptab: int = 0
    b_ptab: int = 0
    out_ptab: int = 0
    out_region: int = 0
    out_region_bytes: int = 0
    mult_a: int = 0
    mult_b: int = 0
    shift: int = 0
    reserved: dict = field(default_factory=dict)     # word -> bits forced on, for error tests

    def words(self):
        w = [0] * 16
        w[0] = self.op | self.act << 2 | self.chan_major << 4 | self.relu6_code << 24
        w[1] = self.width | self.height << 16
        w[2] = self.channels
        w[3] = self.strip_w | self.band << 12 | self.slices << 24
        for index, value in ((4, self.a_ptab), (6, self.b_ptab), (8, self.out_ptab), (10, self.out_region)):
            w[index] = value & 0xFFFFFFFF
            w[index + 1] = value >> 32
        w[12] = self.out_region_bytes
        w[13] = self.mult_a & 0xFFFFFFFF
        w[14] = self.mult_b & 0xFFFFFFFF
        w[15] = self.shift
        for index, bits in self.reserved.items():
            w[index] |= bits
        return w

    def pack(self):
        return b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in self.words())

    def check(self):
        """ERR_DESC_MERGE for a bad op, activation, size, storage, alignment or reserved bit."""
        words = self.words()
        masks = {0: 0x00FFFFE0, 2: 0xFFFF0000, 3: 0x00FFC000, 5: 0xFFFFFF00, 7: 0xFFFFFF00, 9: 0xFFFFFF00,
                 11: 0xFFFFFF00, 15: 0xFFFFFFC0}
        if any(words[index] & mask for index, mask in masks.items()):
            return ERR_DESC_MERGE
        if self.op not in (MERGE_ADD, MERGE_GAP_EVENTS, MERGE_GAP_DENSE):
            return ERR_DESC_MERGE
        if self.act not in (ACT_NONE, ACT_RELU, ACT_RELU6):
            return ERR_DESC_MERGE
        if self.act == ACT_RELU6 and not 1 <= self.relu6_code <= 127:
            return ERR_DESC_MERGE
        if min(self.width, self.height, self.channels, self.strip_w, self.slices, self.shift) == 0:
            return ERR_DESC_MERGE
        # A storage strip is loaded into one input frame.
        if self.channels > MAX_CHANNELS or self.strip_w > MAX_TILE_COLS:
            return ERR_DESC_MERGE
        if ceil_div(self.width, self.strip_w) > 1 and self.strip_w < 2 * self.band:
            return ERR_DESC_MERGE
        addresses = [self.a_ptab, self.out_ptab, self.out_region] + ([self.b_ptab] if self.op == MERGE_ADD else [])
        if any(address & 15 for address in addresses):
            return ERR_DESC_MERGE
        return ERR_NONE

    @property
    def order(self):
        return "chan" if self.chan_major else "row"

    def output_layout(self, input_layout):
        if self.op == MERGE_ADD:
            return input_layout
        return ListLayout(1, 1, self.channels, 1, 0, [(0, self.channels)], self.order)


@dataclass
class Merge:
    desc: MergeDesc
    inputs: ListLayout             # storage of both inputs, slice bounds included

    @property
    def layout(self):
        return self.desc.output_layout(self.inputs)

    def evaluate(self, a_codes, b_codes=None):
        d = self.desc
        code = d.relu6_code or 127
        if d.op == MERGE_ADD:
            return residual_add(a_codes, b_codes, d.mult_a, d.mult_b, d.shift, d.act, code).astype(np.int64)
        pooled = global_average(a_codes, d.mult_a, d.shift, d.act, code).astype(np.int64)
        return pooled.reshape(1, 1, -1)

    def fire_order(self):
        layout = self.layout
        return [(strip, slice_index, row) for strip in range(layout.strips)
                for slice_index in range(layout.slices) for row in range(layout.rows)]


# COMMAND RING
def command(opcode, tag, address=0):
    data = bytearray(16)
    data[0] = opcode
    data[2:4] = tag.to_bytes(2, "little")
    data[4:9] = address.to_bytes(5, "little")
    return bytes(data)


# BLOCK
@dataclass
class Injection:
    low: int
    high: int              # inclusive, as the memory model takes it
    is_write: bool
    resp: int
    channel: int


@dataclass
class Outcome:
    """What one layer or merge left behind, for the checks of a case."""
    slot: int
    tag: int
    layer: object
    error: int = ERR_NONE
    channel: int = 0
    err_low: int = 0
    err_high: int = 0
    stored: object = None
    macs: int = 0
    events: int = 0
    layers: int = 0              # CNT_LAYERS once it completes


class Block:
    """Register and ring behaviour of the block, run against a memory image."""

    def __init__(self, memory):
        self.memory = memory
        self.layers = {}
        self.merges = {}
        self.injections = []
        self.outcomes = []
        self.reset()

    def reset(self):
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.enabled = False
        self.halted = False
        self.irq_status = 0
        self.irq_enable = 0
        self.err_cause = 0
        self.err_low = 0
        self.err_high = 0
        self.err_channel_known = False
        self.last_tag = 0
        self.layers_done = 0

    # REGISTER WRITES
    def write(self, offset, value):
        if offset == REG_RING_BASE_LO:
            self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (value & 0xFFFFFFF0)
            self.head = 0
            self.tail = 0
        elif offset == REG_RING_BASE_HI:
            self.ring_base = (self.ring_base & 0xFFFFFFFF) | (value & 0xFF) << 32
        elif offset == REG_RING_SIZE:
            self.ring_size = value & 0xFFFF
        elif offset == REG_RING_HEAD:
            if (value & 0xFFFF) < self.ring_size:
                self.head = value & 0xFFFF
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = value & 7
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~value & 7
        elif offset == REG_CTRL:
            self.enabled = bool(value & CTRL_ENABLE)
            if value & CTRL_ABORT:
                self.abort()
            elif value & CTRL_CLEAR and self.halted:
                self.halted = False
                self.err_cause = 0
                self.err_low = 0
                self.err_high = 0
                self.tail = (self.tail + 1) % self.ring_size

    def abort(self):
        # HALTED clears, but ERR_CAUSE and ERR_ADDR keep the error
        self.tail = self.head
        self.enabled = False
        self.halted = False
        self.irq_status |= IRQ_ABORTED

    def status(self):
        return STATUS_HALTED if self.halted else 0

    # RING
    def run(self):
        """Runs commands until an INTERRUPT completes, an error halts the ring or the ring is empty.

        Returns "interrupt", "error" or "idle".
        """
        while self.enabled and not self.halted and self.tail != self.head:
            slot = self.tail
            data = self.memory.read(self.ring_base + 16 * slot, 16)
            injection = self.read_injection(self.ring_base + 16 * slot, 16)
            if injection is not None:
                outcome = self.axi_error(Outcome(slot, 0, None), injection, CHAN_CMD)
                self.fail(outcome.error, slot, outcome.channel, outcome.err_low, outcome.err_high)
                return "error"
            opcode = data[0]
            tag = int.from_bytes(data[2:4], "little")
            address = int.from_bytes(data[4:9], "little")
            if opcode in (OP_LAYER, OP_MERGE):
                if opcode == OP_LAYER:
                    outcome = self.run_layer(slot, tag, address)
                else:
                    outcome = self.run_merge(slot, tag, address)
                self.outcomes.append(outcome)
                if outcome.error:
                    self.fail(outcome.error, slot, outcome.channel, outcome.err_low, outcome.err_high)
                    return "error"
                self.layers_done += 1
                outcome.layers = self.layers_done & 0xFFFFFFFF
            elif opcode in (OP_BARRIER, OP_INTERRUPT):
                pass
            else:
                self.fail(ERR_BAD_OPCODE, slot)
                return "error"
            self.tail = (self.tail + 1) % self.ring_size
            self.last_tag = tag
            if opcode == OP_INTERRUPT:
                self.irq_status |= IRQ_CMD
                return "interrupt"
        return "idle"

    def fail(self, cause, slot, channel=0, low=0, high=0):
        self.halted = True
        self.err_channel_known = cause in (ERR_AXI_SLVERR, ERR_AXI_DECERR)
        if not self.err_channel_known:
            channel, low, high = CHAN_NONE, 0, 0
        self.err_cause = cause | channel << 8 | slot << 16
        self.err_low = low
        self.err_high = high
        self.irq_status |= IRQ_ERROR

    # LAYER
    def run_layer(self, slot, tag, address):
        layer = self.layers[address]
        desc = layer.desc
        outcome = Outcome(slot, tag, layer)
        injection = self.read_injection(address, 128)
        if injection is not None:
            return self.axi_error(outcome, injection, CHAN_CMD)
        if self.memory.read(address, 128) != desc.pack():
            raise ValueError(f"descriptor at {address:x} differs from its layer")
        outcome.error = desc.check()
        if outcome.error:
            return outcome

        if desc.in_dense:
            inputs = read_dense(self.memory, desc)
        else:
            inputs = read_list(self.memory, desc.input_layout(), desc.in_ptab)
        reads = self.read_footprint(desc)
        for injection in self.injections:
            if not injection.is_write:
                for channel, low, high in reads:
                    if low <= injection.high and high > injection.low:
                        return self.axi_error(outcome, injection, channel)
        if layer.max_tile_events(inputs) > desc.ibuf_events():
            outcome.error = ERR_IBUF_OVERFLOW
            return outcome
        if np.any(np.asarray(layer.mult)[:desc.out_c] <= 0):
            outcome.error = ERR_PARAM
            return outcome

        codes = layer.evaluate(inputs)
        stored = store_list(codes, desc.output_layout(), desc.out_region, desc.out_ptab, desc.fire_order(),
                            desc.out_region_bytes)
        if stored.overflow:
            outcome.error = ERR_OUT_OVERFLOW
            return outcome
        writes = [(CHAN_EVT_WR, desc.out_region, desc.out_region + len(stored.region_bytes)),
                  (CHAN_PTR_WR, desc.out_ptab, desc.out_ptab + len(stored.table_bytes))]
        for injection in self.injections:
            if injection.is_write:
                for channel, low, high in writes:
                    if low <= injection.high and high > injection.low:
                        return self.axi_error(outcome, injection, channel)

        self.memory.write_fast(desc.out_region, stored.region_bytes)
        self.memory.write_fast(desc.out_ptab, stored.table_bytes)
        outcome.stored = stored
        outcome.events, outcome.macs = layer.issue_counts(inputs)
        return outcome

    # MERGE
    def run_merge(self, slot, tag, address):
        merge = self.merges[address]
        desc = merge.desc
        outcome = Outcome(slot, tag, merge)
        injection = self.read_injection(address, 64)
        if injection is not None:
            return self.axi_error(outcome, injection, CHAN_CMD)
        if self.memory.read(address, 64) != desc.pack():
            raise ValueError(f"merge descriptor at {address:x} differs from its merge")
        outcome.error = desc.check()
        if outcome.error:
            return outcome

        layout = merge.inputs
        tables = [desc.a_ptab] + ([desc.b_ptab] if desc.op == MERGE_ADD else [])
        reads = []
        for table in tables:
            reads.append((CHAN_PTR_RD, table, table + 16 * layout.table_entries()))
            for index in range(1, layout.table_entries() - 1):
                entry = self.memory.read(table + 16 * index, 16)
                words = (int.from_bytes(entry[8:10], "little") + int.from_bytes(entry[10:14], "little")
                         + int.from_bytes(entry[14:16], "little"))
                start = int.from_bytes(entry[0:8], "little")
                if words:
                    reads.append((CHAN_EVT_RD, start, start + 4 * words))
        for injection in self.injections:
            if not injection.is_write:
                for channel, low, high in reads:
                    if low <= injection.high and high > injection.low:
                        return self.axi_error(outcome, injection, channel)

        inputs = [read_list(self.memory, layout, table) for table in tables]
        if max(largest_storage_tile(codes_in, layout) for codes_in in inputs) > MERGE_TILE_EVENTS[desc.op]:
            outcome.error = ERR_IBUF_OVERFLOW
            return outcome
        codes = merge.evaluate(*inputs)
        outcome.events = sum(int(np.count_nonzero(codes_in)) for codes_in in inputs)
        outcome.macs = outcome.events if desc.op == MERGE_ADD else desc.channels
        if desc.op == MERGE_GAP_DENSE:
            vector = bytes(int(v) & 0xFF for v in codes.reshape(-1))
            writes = [(CHAN_DENSE_WR, desc.out_ptab, desc.out_ptab + len(vector))]
        else:
            stored = store_list(codes, desc.output_layout(layout), desc.out_region, desc.out_ptab,
                                merge.fire_order(), desc.out_region_bytes)
            if stored.overflow:
                outcome.error = ERR_OUT_OVERFLOW
                return outcome
            writes = [(CHAN_EVT_WR, desc.out_region, desc.out_region + len(stored.region_bytes)),
                      (CHAN_PTR_WR, desc.out_ptab, desc.out_ptab + len(stored.table_bytes))]
        for injection in self.injections:
            if injection.is_write:
                for channel, low, high in writes:
                    if low <= injection.high and high > injection.low:
                        return self.axi_error(outcome, injection, channel)

        if desc.op == MERGE_GAP_DENSE:
            self.memory.write_fast(desc.out_ptab, vector)
        else:
            self.memory.write_fast(desc.out_region, stored.region_bytes)
            self.memory.write_fast(desc.out_ptab, stored.table_bytes)
            outcome.stored = stored
        return outcome

    def read_injection(self, address, length):
        """The read injection that a burst over address to address + length - 1 meets, if any."""
        for injection in self.injections:
            if not injection.is_write and injection.low < address + length and injection.high >= address:
                return injection
        return None

    def axi_error(self, outcome, injection, channel):
        if injection.channel != channel:
            raise ValueError(f"injection meant for channel {injection.channel} hits channel {channel}")
        outcome.error = ERR_AXI_SLVERR if injection.resp == RESP_SLVERR else ERR_AXI_DECERR
        outcome.channel = channel
        # The burst that takes the error starts at most 15 beats before the
        # region and never in an earlier 4 KB page.
        outcome.err_low = max(injection.low - 240, injection.low & ~0xFFF) & ~15
        outcome.err_high = injection.high & ~15
        return outcome

    def read_footprint(self, desc):
        """Byte ranges a layer must read, by channel."""
        weight_bytes = desc.weight_image_bytes() if desc.blocks else NUM_PE * desc.weight_words * WORD_BYTES
        ranges = [(CHAN_WEIGHT, desc.weight_addr, desc.weight_addr + weight_bytes),
                  (CHAN_WEIGHT, desc.param_addr, desc.param_addr + NUM_PE * desc.param_words * WORD_BYTES)]
        used_rows = set()
        for tile in range(desc.tiles):
            top, bottom = desc.input_rows(tile)
            used_rows.update(range(max(top, 0), min(bottom + 1, desc.in_h)))
        if desc.in_dense:
            for row in sorted(used_rows):
                for strip in range(desc.strips):
                    left, right = desc.input_cols(strip)
                    left, right = max(left, 0), min(right, desc.in_w - 1)
                    start = desc.dense_addr + row * desc.dense_row_stride + left * desc.dense_pixel_bytes
                    ranges.append((CHAN_DENSE_RD, start, start + (right - left + 1) * desc.dense_pixel_bytes))
            return ranges
        layout = desc.input_layout()
        for strip in range(layout.strips):
            for slice_index in range(layout.slices):
                for row in sorted(used_rows):
                    entry_address = desc.in_ptab + 16 * layout.entry_index(strip, slice_index, row)
                    ranges.append((CHAN_PTR_RD, entry_address, entry_address + 16))
                    entry = self.memory.read(entry_address, 16)
                    words = (int.from_bytes(entry[8:10], "little") + int.from_bytes(entry[10:14], "little")
                             + int.from_bytes(entry[14:16], "little"))
                    start = int.from_bytes(entry[0:8], "little")
                    if words:
                        ranges.append((CHAN_EVT_RD, start, start + 4 * words))
        return ranges
