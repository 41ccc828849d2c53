from dataclasses import dataclass

MODE_FC = 3
POOL_3X3 = 2
ENTRY_BYTES = 16
SEGMENT_WORD_BYTES = 4


def ceil_div(a, b):
    return -(-a // b)


@dataclass
class ReadBound:
    segment_bytes: int = 0     # bytes of the segments the loading rule names
    entries: int = 0           # pointer entries those segments come from, once per tile, row and slice


def entry_words(memory, table, index):
    """Left band, body and right band lengths of one pointer entry, in 4-byte words."""
    entry = memory.read(table + ENTRY_BYTES * index, ENTRY_BYTES)
    return (int.from_bytes(entry[8:10], "little"), int.from_bytes(entry[10:14], "little"),
            int.from_bytes(entry[14:16], "little"))


def tile_rows(desc, tile):
    """Input rows that an input tile loads, clipped to the layer."""
    kernel, stride, pad = desc.ksize, 2 if desc.stride2 else 1, desc.pad
    if desc.mode == MODE_FC:
        return list(range(desc.in_h))
    first = tile * desc.tile_h
    if desc.carry:
        # A row goes to the tile of its topmost output. A row whose topmost output lies past the layer reaches
        # no output and is loaded by no tile.
        return [y for y in range(desc.in_h) if max(0, ceil_div(y + pad - kernel + 1, stride)) // desc.tile_h == tile]
    count = min(desc.tile_h, desc.out_h - first)
    top = first * stride - pad
    if desc.pool == POOL_3X3 and first > 0:
        top -= stride
    bottom = (first + count - 1) * stride - pad + kernel - 1
    return list(range(max(top, 0), min(bottom, desc.in_h - 1) + 1))


def read_bound(desc, memory):
    """Segment bytes that the loading rule names for every input tile of a layer, with the halo counted again.

    This follows the interface specification (sections Input tile and Loading an input tile) apart from the rest
    of the model, so that it checks the model's tiling as well as the loader. memory holds the input list's
    pointer table as the layer will read it. A layer with dense input reads no event list and has no bound.
    """
    if desc.in_dense:
        raise ValueError("a layer with dense input reads no event list")
    stride = 2 if desc.stride2 else 1
    join = desc.in_join
    slices = desc.in_slices
    rows = desc.in_h
    storage_strips = ceil_div(desc.in_w, desc.in_strip_w)

    # halo
    if desc.mode == MODE_FC:
        consumer_strips, tiles, left_halo, right_halo = 1, 1, 0, 0
    else:
        consumer_strips = ceil_div(desc.out_w, desc.tile_w)
        tiles = ceil_div(desc.out_h, desc.tile_h)
        left_halo = desc.pad + (stride if desc.pool == POOL_3X3 else 0)
        right_halo = desc.ksize - 1 - desc.pad - (stride - 1)

    def index(strip, slice_index, row):
        return 1 + (strip * slices + slice_index) * rows + row

    # segments per tile
    bound = ReadBound()
    for consumer in range(consumer_strips):
        first = consumer * join
        whole = [strip for strip in range(first, first + join) if strip < storage_strips]
        left = first - 1 if first >= 1 and left_halo > 0 else None
        right = first + join if first + join < storage_strips and right_halo > 0 else None
        for tile in range(tiles):
            for row in tile_rows(desc, tile):
                for slice_index in range(slices):
                    words = 0
                    if left is not None:
                        words += entry_words(memory, desc.in_ptab, index(left, slice_index, row))[2]
                        bound.entries += 1
                    for strip in whole:
                        words += sum(entry_words(memory, desc.in_ptab, index(strip, slice_index, row)))
                        bound.entries += 1
                    if right is not None:
                        words += entry_words(memory, desc.in_ptab, index(right, slice_index, row))[0]
                        bound.entries += 1
                    bound.segment_bytes += SEGMENT_WORD_BYTES * words
    return bound
