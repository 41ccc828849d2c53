import numpy as np

import gen_cases_dw as dw
import gen_cases_err as err
import gen_cases_more as more
import gen_cases_pf as pf
from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, CHAN_EVT_RD, CHAN_NONE, CHAN_PTR_RD, CTRL_ENABLE, ERR_AXI_DECERR, ERR_AXI_SLVERR,
    ERR_IBUF_OVERFLOW, IRQ_CMD, MERGE_ADD, MODE_PW, OP_INTERRUPT, OP_LAYER, OP_MERGE, POOL_3X3, REG_CTRL, REG_STATUS,
    RESP_DECERR, RESP_SLVERR, STATUS_BUSY, Merge, ceil_div, slice_bounds, store_list,
)
from cmb_reads import read_bound, tile_rows

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

# Read latencies long enough to keep several pointer and packet bursts outstanding when a stop arrives.
SLOW_READS = (120, 200, 2, 30, 20, 20, 20, 10, 10)

# Largest ratio of an ideal loader's reads to the bound that a read case takes, so that the design keeps a
# margin below the target.
IDEAL_RATIO_LIMIT = 1.06


# INPUTS
def patterned_codes(rng, shape, *, dense=0.6, sparse=0.05, empty_rows=(), empty_blocks=(), start_dense=True):
    """Rows dense and sparse in turn, so that long and short segments follow each other, with whole rows and
    blocks of (rows, columns) left without events."""
    height, width, channels = shape
    codes = np.zeros(shape, dtype=np.int64)
    for row in range(height):
        density = dense if (row % 2 == 0) == start_dense else sparse
        codes[row] = base.random_codes(rng, (width, channels), density)
    for row in empty_rows:
        codes[row] = 0
    for rows, cols in empty_blocks:
        codes[rows[0]:rows[1], cols[0]:cols[1], :] = 0
    return codes


def storage_empty(codes, layout):
    """Storage tiles (strip, slice, row) of a list that hold no event."""
    empty = []
    for strip in range(layout.strips):
        first, last = strip * layout.strip_w, min((strip + 1) * layout.strip_w, layout.cols)
        for slice_index, (low, high) in enumerate(layout.slice_bounds):
            for row in range(layout.rows):
                if not np.any(codes[row, first:last, low:high]):
                    empty.append((strip, slice_index, row))
    return empty


def need_empty(case, layer, count=2):
    empty = storage_empty(layer.inputs, layer.desc.input_layout())
    if len(empty) < count:
        raise ValueError(f"{case.name}: the input list has {len(empty)} empty storage tiles")


# STALE TABLES
def fire_order(item):
    return item.fire_order() if isinstance(item, Merge) else item.desc.fire_order()


def stale_list(case, producer, outputs, expected, top=0, density=0.2):
    """An older list of the producer's shape, left in its region and pointer table before the ring starts,
    stored in the reverse order so that its entries point elsewhere. A consumer that read these entries would
    load other events, so the case checks that every entry of the consumer's first input row differs and that
    the consumer's outputs on the stale list (outputs, a function of the list's codes) differ from its real
    ones (expected)."""
    desc, layout = producer.desc, producer.layout
    while True:
        codes = base.random_codes(case.rng, (layout.rows, layout.cols, layout.channels), density)
        stored = store_list(codes, layout, desc.out_region, desc.out_ptab, list(reversed(fire_order(producer))))
        if len(stored.region_bytes) <= desc.out_region_bytes:
            break
        density /= 2
    real = store_list(producer.codes, layout, desc.out_region, desc.out_ptab, fire_order(producer))

    for strip in range(layout.strips):
        for slice_index in range(layout.slices):
            index = layout.entry_index(strip, slice_index, top)
            if stored.table_bytes[16 * index:16 * index + 16] == real.table_bytes[16 * index:16 * index + 16]:
                raise ValueError(f"{case.name}: stale entry {index} equals the real one")
    if np.array_equal(outputs(codes), expected):
        raise ValueError(f"{case.name}: the stale list gives the consumer's real outputs")

    case.put(desc.out_region, stored.region_bytes)
    case.put(desc.out_ptab, stored.table_bytes)


def stale_for(case, producer, consumer):
    stale_list(case, producer, consumer.evaluate, consumer.codes, consumer.desc.owned_rows(0)[0])


def guard_table(case, layer):
    """DECERR on the lines on either side of the layer's input table, so that a pointer read past the pad
    entries stops the layer."""
    table = layer.desc.in_ptab
    entries = layer.desc.input_layout().table_entries()
    case.inject(table - 16, table - 1, False, RESP_DECERR, CHAN_PTR_RD)
    case.inject(table + 16 * entries, table + 16 * entries + 15, False, RESP_DECERR, CHAN_PTR_RD)


# RINGS
def run_chain(case, layers, labels, stale=True, reads=None):
    """Every layer and merge of the chain in one ring, each later one reading the list of the one before over
    a stale table. Each command's counters are read back as it completes. reads names the lists read, as
    (label, producer), when they are not those of the commands before."""
    if stale:
        for producer, consumer in zip(layers, layers[1:]):
            if not isinstance(consumer, Merge):
                stale_for(case, producer, consumer)
    for layer in layers:
        if not isinstance(layer, Merge):
            guard_table(case, layer)
    case.program()
    for layer in layers:
        case.push(OP_MERGE if isinstance(layer, Merge) else OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"collect_counters {len(layers)}")
    case.wait_irq("chain.irq")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("chain.idle")
    more.compare_all(case, list(zip(labels, layers)))
    for index, (layer, label) in enumerate(zip(layers, labels)):
        case.counters(label, base.outcome_of(case, layer), index=index, layer=not isinstance(layer, Merge))
    if reads is None:
        reads = [(f"{label}_input", producer) for producer, label in zip(layers, labels[1:])]
    for label, producer in reads:
        pf.input_after(case, label, producer)


def single_guarded(case, layer, empty=2):
    need_empty(case, layer, empty)
    guard_table(case, layer)
    more.single(case, layer)


def sub_banks(descs):
    """Weight sub-banks in turn, so that each layer's descriptor and weights are read ahead."""
    for index, desc in enumerate(descs):
        desc.weight_sub = index % 2


# CHAINS
def pw_dw_chain(case, *, in_h, in_c, channels, pw_tile_h, groups):
    """PW, DW carry and DW stride 2 over three strips with bands, in one ring over stale tables."""
    pw_desc = more.layer_desc(MODE_PW, in_w=24, in_h=in_h, in_c=in_c, out_c=channels, tile_w=8, tile_h=pw_tile_h,
                              act=ACT_RELU, groups=groups, out_band=1)
    first_desc = dw.dw_desc(in_w=24, in_h=in_h, channels=channels, tile_w=8, tile_h=3, carry=True, in_band=1,
                            out_band=1)
    second_desc = dw.dw_desc(in_w=24, in_h=in_h, channels=channels, tile_w=4, tile_h=2, stride=2, in_band=1,
                             act=ACT_NONE)
    sub_banks((pw_desc, first_desc, second_desc))
    producer = more.place_layer(case, pw_desc, density=0.4)
    first = dw.dw_layer(case, first_desc, source=more.stream_of(producer))
    second = dw.dw_layer(case, second_desc, source=more.stream_of(first))
    run_chain(case, [producer, first, second], ["pw", "dw_s1", "dw_s2"])


def case_ahead_chain_dw(case):
    """PW, DW stride 1 and DW stride 2 in one ring, each DW layer reading the list of the layer before over
    stale tables, three strips with bands."""
    pw_dw_chain(case, in_h=18, in_c=24, channels=64, pw_tile_h=6, groups=(2, 8, 8))


def case_ahead_chain_conv(case):
    """CONV carry, CONV halo and CONV stride 2 over joined strips in one ring, over stale tables."""
    first_desc = more.layer_desc(in_w=30, in_h=18, in_c=16, out_c=32, tile_w=10, tile_h=3, carry=True, out_band=1)
    second_desc = more.layer_desc(in_w=30, in_h=18, in_c=32, out_c=32, tile_w=10, tile_h=2, in_band=1,
                                  out_band=2, act=ACT_RELU6, relu6_code=90)
    third_desc = more.layer_desc(in_w=30, in_h=18, in_c=32, out_c=24, tile_w=10, tile_h=3, stride=2, carry=True,
                                 in_strip_w=10, in_join=2, in_band=2, act=ACT_NONE)
    sub_banks((first_desc, second_desc, third_desc))
    first = more.place_layer(case, first_desc, density=0.4)
    second = more.place_layer(case, second_desc, source=more.stream_of(first))
    third = more.place_layer(case, third_desc, source=more.stream_of(second))
    run_chain(case, [first, second, third], ["conv_carry", "conv_halo", "conv_s2"])


def case_ahead_chain_pw(case):
    """CONV, PW with channel-major output and PW stride 2 reading it, four strips, over stale tables."""
    first_desc = more.layer_desc(in_w=32, in_h=12, in_c=16, out_c=32, tile_w=8, tile_h=3, carry=True, out_band=0)
    second_desc = more.layer_desc(MODE_PW, in_w=32, in_h=12, in_c=32, out_c=48, tile_w=8, tile_h=3,
                                  groups=(1, 16, 3), chan_major=1)
    third_desc = more.layer_desc(MODE_PW, in_w=32, in_h=12, in_c=48, out_c=32, tile_w=4, tile_h=2, stride=2,
                                 groups=(2, 8, 4), in_chan_major=1, act=ACT_NONE)
    sub_banks((first_desc, second_desc, third_desc))
    first = more.place_layer(case, first_desc, density=0.4)
    second = more.place_layer(case, second_desc, source=more.stream_of(first))
    third = more.place_layer(case, third_desc, source=more.stream_of(second))
    run_chain(case, [first, second, third], ["conv", "pw_chan", "pw_s2"])


def case_ahead_chain_merge(case):
    """CONV, a residual add of its list and a placed list, and DW reading the sum, over stale tables of the
    CONV layer and of the merge."""
    conv_desc = more.layer_desc(in_w=24, in_h=12, in_c=16, out_c=32, tile_w=8, tile_h=3, carry=True, out_band=1)
    conv = more.place_layer(case, conv_desc, density=0.4)
    layout = conv.layout
    other = more.place_list(case, base.random_codes(case.rng, conv.codes.shape, 0.3), layout.strip_w, layout.band,
                            slice_bounds(32, 32))
    merge = more.place_merge(case, MERGE_ADD, more.stream_of(conv), other, act=ACT_RELU, mult_a=1 << 14,
                             mult_b=3 << 13, shift=15)
    dw_desc = dw.dw_desc(in_w=24, in_h=12, channels=32, tile_w=8, tile_h=3, carry=True, in_band=1, act=ACT_NONE)
    dw_desc.weight_sub = 1
    consumer = dw.dw_layer(case, dw_desc, source=more.Stream(merge.codes, merge.layout, merge.table))
    stale_list(case, conv, lambda codes: merge.evaluate(codes, other.codes), merge.codes)
    stale_for(case, merge, consumer)
    run_chain(case, [conv, merge, consumer], ["conv", "merge", "dw"], stale=False)


def case_ahead_chain_skip(case):
    """A DW layer's list is read by the layer two commands later, after a CONV layer on another list, which
    must complete before the reader takes any of its input."""
    first_desc = dw.dw_desc(in_w=24, in_h=12, channels=32, tile_w=8, tile_h=3, carry=True, out_band=1)
    middle_desc = more.layer_desc(in_w=24, in_h=18, in_c=32, out_c=32, tile_w=12, tile_h=3, carry=True,
                                  in_band=1)
    last_desc = more.layer_desc(in_w=24, in_h=12, in_c=32, out_c=16, tile_w=8, tile_h=2, in_band=1,
                                act=ACT_NONE)
    sub_banks((first_desc, middle_desc, last_desc))
    first = dw.dw_layer(case, first_desc)
    middle = more.place_layer(case, middle_desc, density=0.4)
    last = more.place_layer(case, last_desc, source=more.stream_of(first))
    stale_for(case, first, last)
    run_chain(case, [first, middle, last], ["dw", "conv", "reader"], stale=False,
              reads=[("reader_input", first)])
    pf.read_order(case, "reader_after_conv", "after", pf.table_span(first), middle)


def case_ahead_chain_dw_slices(case):
    """DW of 640 channels in two slices feeding a DW stride-2 layer of two slices, strips of two and one
    columns, over a stale table."""
    first_desc = dw.dw_desc(in_w=8, in_h=5, channels=640, tile_w=2, tile_h=1, in_strip_w=2, in_band=1,
                            in_slices=2, out_band=1)
    second_desc = dw.dw_desc(in_w=8, in_h=5, channels=640, tile_w=1, tile_h=1, stride=2, in_strip_w=2, in_band=1,
                             in_slices=2, act=ACT_NONE)
    sub_banks((first_desc, second_desc))
    first = dw.dw_layer(case, first_desc, density=0.3)
    second = dw.dw_layer(case, second_desc, source=more.stream_of(first))
    run_chain(case, [first, second], ["dw_s1", "dw_s2"])


# TILE SHAPES
def case_ahead_dw_empty_tiles(case):
    """DW carry of three strips and eight tiles, rows long and short in turn, empty storage tiles at the
    start of a strip, in the middle and in a whole carry tile of one strip."""
    shape = (24, 36, 64)
    inputs = patterned_codes(case.rng, shape, empty_rows=(13,),
                             empty_blocks=(((0, 1), (12, 24)), ((6, 9), (24, 36)), ((18, 20), (0, 12))))
    desc = dw.dw_desc(in_w=36, in_h=24, channels=64, tile_w=12, tile_h=3, carry=True, in_band=1, out_band=1)
    single_guarded(case, dw.dw_layer(case, desc, inputs=inputs), empty=8)


def case_ahead_dw_chan_major_join(case):
    """DW stride 2 in halo tiling over a channel-major list of six strips joined in pairs, with empty and
    alternating rows."""
    shape = (20, 48, 48)
    inputs = patterned_codes(case.rng, shape, start_dense=False, empty_rows=(4,),
                             empty_blocks=(((9, 12), (16, 24)), ((0, 2), (40, 48))))
    desc = dw.dw_desc(in_w=48, in_h=20, channels=48, tile_w=8, tile_h=2, stride=2, in_strip_w=8, in_join=2,
                      in_band=1, in_chan_major=1, out_band=1, act=ACT_RELU6, relu6_code=100)
    single_guarded(case, dw.dw_layer(case, desc, inputs=inputs), empty=6)


def case_ahead_dw_two_slices(case):
    """DW of 640 channels in two slices, halo tiles of one row and four strips of two columns, so that every
    tile reads two slices of pointer entries from three storage strips."""
    shape = (5, 8, 640)
    inputs = patterned_codes(case.rng, shape, dense=0.4, sparse=0.03, empty_blocks=(((2, 3), (2, 4)),))
    desc = dw.dw_desc(in_w=8, in_h=5, channels=640, tile_w=2, tile_h=1, in_strip_w=2, in_band=1, in_slices=2,
                      out_band=1)
    layer = dw.dw_layer(case, desc, inputs=inputs)
    if desc.slices != 2:
        raise ValueError(f"{case.name}: the layer must have two slices")
    single_guarded(case, layer, empty=1)


def case_ahead_dw_one_slice_rows(case):
    """DW stride 1 in halo tiling of one slice, tiles of one row over four strips, each tile reading its
    pointer entries of three rows from three storage strips."""
    shape = (10, 32, 32)
    inputs = patterned_codes(case.rng, shape, empty_blocks=(((3, 5), (8, 16)), ((0, 1), (24, 32))))
    desc = dw.dw_desc(in_w=32, in_h=10, channels=32, tile_w=8, tile_h=1, in_band=2, out_band=1, act=ACT_NONE)
    single_guarded(case, dw.dw_layer(case, desc, inputs=inputs), empty=3)


def case_ahead_conv_halo_strips(case):
    """CONV 5x5 in halo tiling over four strips of joined storage strips with bands of two, so that tiles read
    their halo rows' entries again, with empty and alternating rows."""
    shape = (20, 40, 24)
    inputs = patterned_codes(case.rng, shape, dense=0.4, empty_rows=(9,),
                             empty_blocks=(((0, 2), (10, 20)), ((14, 17), (30, 35))))
    desc = more.layer_desc(in_w=40, in_h=20, in_c=24, out_c=32, ksize=5, pad=2, tile_w=10, tile_h=4,
                           in_strip_w=5, in_join=2, in_band=2, out_band=1)
    layer = more.place_layer(case, desc, inputs=inputs)
    single_guarded(case, layer, empty=8)


def case_ahead_pw_strips_chan_major(case):
    """PW over a channel-major list of ten storage strips joined in pairs, empty and alternating rows."""
    shape = (12, 40, 40)
    inputs = patterned_codes(case.rng, shape, dense=0.5, empty_rows=(5,),
                             empty_blocks=(((0, 1), (8, 16)), ((6, 8), (32, 40))))
    desc = more.layer_desc(MODE_PW, in_w=40, in_h=12, in_c=40, out_c=64, tile_w=8, tile_h=2, in_strip_w=4,
                           in_join=2, in_chan_major=1, groups=(1, 16, 4), out_band=1)
    layer = more.place_layer(case, desc, inputs=inputs)
    single_guarded(case, layer, empty=8)


# ERRORS
def entry_address(layer, strip, row, slice_index=0):
    desc = layer.desc
    return desc.in_ptab + 16 * desc.input_layout().entry_index(strip, slice_index, row)


def pointer_error(case, failing, clean, strip, row, resp):
    address = entry_address(failing, strip, row)
    case.inject(address, address + 15, False, resp, CHAN_PTR_RD)
    err.failing_then_clean(case, failing, clean, ERR_AXI_SLVERR if resp == RESP_SLVERR else ERR_AXI_DECERR,
                           CHAN_PTR_RD)


def dw_strips(case, density=0.4, **settings):
    layer = dict(in_w=36, in_h=18, channels=32, tile_w=12, tile_h=3, carry=True, in_band=1, out_band=1)
    layer.update(settings)
    return dw.dw_layer(case, dw.dw_desc(**layer), density=density)


def case_ahead_ptr_error_late_tile(case):
    """SLVERR on the pointer entry of the last tile of the last strip of a DW layer, then a clean DW layer
    on another list after CLEAR."""
    failing = dw_strips(case)
    clean = dw_strips(case, act=ACT_NONE)
    pointer_error(case, failing, clean, failing.desc.input_layout().strips - 1, failing.desc.in_h - 2,
                  RESP_SLVERR)


def case_ahead_ptr_error_strip_start(case):
    """DECERR on the pointer entry of the first tile of the third strip of a PW layer, which no other strip
    reads, then a clean PW layer after CLEAR."""
    settings = dict(in_w=32, in_h=12, in_c=32, out_c=48, tile_w=8, tile_h=3, groups=(1, 16, 3))
    failing = more.place_layer(case, more.layer_desc(MODE_PW, **settings), density=0.4)
    clean = more.place_layer(case, more.layer_desc(MODE_PW, act=ACT_NONE, **settings), density=0.4)
    pointer_error(case, failing, clean, 2, 0, RESP_DECERR)


def case_ahead_ptr_error_dw_strip_start(case):
    """DECERR on the pointer entry of the first tile of the second strip of a DW layer in halo tiling, then a
    clean DW layer after CLEAR."""
    failing = dw_strips(case, carry=False, tile_h=2)
    clean = dw_strips(case, carry=False, tile_h=2, act=ACT_NONE)
    pointer_error(case, failing, clean, 1, 0, RESP_DECERR)


def case_ahead_ptr_error_in_flight(case):
    """SLVERR on the pointer entry of the first tile of the second strip of a CONV layer under slow reads, so
    that pointer and packet bursts are outstanding when the layer stops, then CLEAR and a clean layer."""
    case.axi = SLOW_READS
    settings = dict(in_w=36, in_h=18, in_c=16, out_c=32, tile_w=12, tile_h=3, carry=True, in_band=1)
    failing = more.place_layer(case, more.layer_desc(**settings), density=0.4)
    clean = more.place_layer(case, more.layer_desc(act=ACT_NONE, **settings), density=0.4)
    pointer_error(case, failing, clean, 1, 0, RESP_SLVERR)


def case_ahead_packet_error_strip_end(case):
    """SLVERR on the packets of the last row of the first strip of a DW layer under slow reads, while the
    entries of the next strip may be in flight, then CLEAR and a clean layer."""
    case.axi = SLOW_READS
    failing = dw_strips(case)
    clean = dw_strips(case, act=ACT_NONE)
    entry = case.memory.read(entry_address(failing, 0, failing.desc.in_h - 1), 16)
    address = int.from_bytes(entry[0:8], "little")
    if not any(entry[8:16]):
        raise ValueError(f"{case.name}: the storage tile is empty")
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_EVT_RD)
    err.failing_then_clean(case, failing, clean, ERR_AXI_SLVERR, CHAN_EVT_RD)


def case_ahead_overflow_late_tile(case):
    """A CONV layer of two strips whose fourth tile of the second strip overflows its one-bank input buffer
    while the entries of the tiles after it may be read ahead, then CLEAR and a clean layer."""
    shape = (18, 32, 48)
    inputs = base.random_codes(case.rng, shape, 0.2)
    inputs[10:13, 16:, :] = base.random_codes(case.rng, (3, 16, 48), 0.95)
    settings = dict(in_w=32, in_h=18, in_c=48, out_c=32, tile_w=16, tile_h=3, carry=True, in_band=1,
                    ibuf_banks_log2=0)
    failing = more.place_layer(case, more.layer_desc(**settings), inputs=inputs)
    clean = more.place_layer(case, more.layer_desc(**settings), density=0.2)
    desc = failing.desc
    over = [(strip, tile) for strip in range(desc.strips) for tile in range(desc.tiles)
            if np.count_nonzero(inputs[slice(*desc.owned_rows(tile)),
                                       max(desc.input_cols(strip)[0], 0):desc.input_cols(strip)[1] + 1])
            > desc.ibuf_events()]
    if over != [(1, 3)]:
        raise ValueError(f"{case.name}: tiles {over} overflow")
    case.program()
    case.push(OP_LAYER, failing)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    err.expect_cause_at_error(case, ERR_IBUF_OVERFLOW, CHAN_NONE)
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_ahead_abort_dw_strips(case):
    """ABORT once the entries of the second strip of a DW layer are being read, then a clean DW layer on
    another list."""
    case.axi = SLOW_READS
    aborted = dw_strips(case, density=0.5)
    clean = dw_strips(case, act=ACT_NONE)
    layout = aborted.desc.input_layout()
    low = entry_address(aborted, 1, 0)
    case.program()
    case.push(OP_LAYER, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_read {low:x} {low + 16 * layout.rows:x} {case.cycles}")
    case.script.append(f"wait_traffic 2 0 {case.cycles}")
    case.expect(REG_STATUS, STATUS_BUSY, STATUS_BUSY, "before_abort.STATUS.BUSY")
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_ahead_error_then_chain(case):
    """A DW layer stops on a pointer entry error with reads in flight, and after CLEAR a DW layer that reads
    the list of the PW layer before it, over a stale table."""
    case.axi = SLOW_READS
    failing = dw_strips(case)
    pw_desc = more.layer_desc(MODE_PW, in_w=24, in_h=12, in_c=16, out_c=32, tile_w=8, tile_h=3,
                              groups=(1, 16, 2), out_band=1)
    dw_desc = dw.dw_desc(in_w=24, in_h=12, channels=32, tile_w=8, tile_h=3, carry=True, in_band=1,
                         act=ACT_NONE)
    sub_banks((pw_desc, dw_desc))
    producer = more.place_layer(case, pw_desc, density=0.4)
    consumer = dw.dw_layer(case, dw_desc, source=more.stream_of(producer))
    stale_for(case, producer, consumer)
    address = entry_address(failing, 2, 3)
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_PTR_RD)
    case.program()
    for layer in (failing, producer, consumer):
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    err.expect_cause_at_error(case, ERR_AXI_SLVERR, CHAN_PTR_RD)
    case.compare_layer(producer, "pw")
    case.compare_layer(consumer, "dw")
    case.counters("dw", base.outcome_of(case, consumer))
    pf.input_after(case, "dw_input", producer)


def rewritten_reader(case, stopped, density=0.4):
    """A clean DW layer of the stopped layer's shape that reads the stopped layer's pointer table once
    software has written a new list into it. Returns the layer and the new table bytes, which the case puts
    in DRAM only after the stop."""
    desc = stopped.desc
    layout = desc.input_layout()
    order = [(strip, slice_index, row) for strip in range(layout.strips) for slice_index in range(layout.slices)
             for row in range(layout.rows)]
    codes = base.random_codes(case.rng, stopped.inputs.shape, density)
    region = case.take(len(store_list(codes, layout, 0, 0, order).region_bytes) + 16)
    stored = store_list(codes, layout, region, desc.in_ptab, order)
    case.put(region, stored.region_bytes)
    settings = dict(in_w=desc.in_w, in_h=desc.in_h, channels=desc.in_c, tile_w=desc.tile_w, tile_h=desc.tile_h,
                    carry=bool(desc.carry), in_band=desc.in_band, out_band=desc.out_band, act=ACT_NONE)
    reader = dw.dw_layer(case, dw.dw_desc(**settings), source=more.Stream(codes, layout, desc.in_ptab))
    if np.array_equal(reader.evaluate(stopped.inputs), reader.codes):
        raise ValueError(f"{case.name}: the old list gives the reader's outputs")
    return reader, stored.table_bytes


def run_reader(case, reader, table_bytes, label):
    """Software writes the new list's table over the old one while the block is idle, then runs the reader."""
    case.write(REG_CTRL, CTRL_ENABLE)
    case.write_later()
    case.put(reader.desc.in_ptab, table_bytes)
    case.push(OP_LAYER, reader)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq(f"{label}.irq")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle(f"{label}.idle")
    case.compare_layer(reader, label)
    case.counters(label, base.outcome_of(case, reader))


def case_ahead_abort_table_rewrite(case):
    """ABORT while a DW layer reads the entries of its second strip, then software writes a new list into the
    same pointer table and a clean layer reads it, so that entries read ahead before the abort must be
    dropped."""
    case.axi = SLOW_READS
    aborted = dw_strips(case, density=0.5)
    reader, table_bytes = rewritten_reader(case, aborted)
    low = entry_address(aborted, 1, 0)
    case.program()
    case.push(OP_LAYER, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_read {low:x} {low + 16 * aborted.desc.input_layout().rows:x} {case.cycles}")
    case.script.append(f"wait_traffic 2 0 {case.cycles}")
    case.expect(REG_STATUS, STATUS_BUSY, STATUS_BUSY, "before_abort.STATUS.BUSY")
    base.abort_and_acknowledge(case)
    run_reader(case, reader, table_bytes, "reader")


def case_ahead_error_table_rewrite(case):
    """A DW layer stops on a pointer entry error of its third strip under slow reads. After CLEAR software
    writes a new list into the same pointer table and a clean layer reads it."""
    case.axi = SLOW_READS
    failing = dw_strips(case, density=0.5)
    reader, table_bytes = rewritten_reader(case, failing)
    address = entry_address(failing, 2, 0)
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_PTR_RD)
    case.program()
    case.push(OP_LAYER, failing)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    err.expect_cause_at_error(case, ERR_AXI_SLVERR, CHAN_PTR_RD)
    run_reader(case, reader, table_bytes, "reader")


# READ RATIO
def ideal_reads(desc, memory):
    """Bytes that a loader reads when it takes every pointer entry once per use and every segment that the
    loading rule names in whole beats, halo segments again for every tile that loads them."""
    bound = read_bound(desc, memory)
    layout = desc.input_layout()
    left_halo, right_halo = desc.halo()
    if desc.pool == POOL_3X3:
        left_halo += desc.stride

    def spans(strip, slice_index, row):
        entry = memory.read(desc.in_ptab + 16 * layout.entry_index(strip, slice_index, row), 16)
        start = int.from_bytes(entry[0:8], "little")
        left, body, right = (int.from_bytes(entry[8:10], "little"), int.from_bytes(entry[10:14], "little"),
                             int.from_bytes(entry[14:16], "little"))
        middle = start + 4 * (left + body)
        return (start, start + 4 * left), (start, middle + 4 * right), (middle, middle + 4 * right)

    beats = 0
    for consumer in range(desc.strips):
        first = consumer * desc.in_join
        last = min(first + desc.in_join, layout.strips)
        for tile in range(desc.tiles):
            for row in tile_rows(desc, tile):
                for slice_index in range(layout.slices):
                    loaded = [spans(strip, slice_index, row)[1] for strip in range(first, last)]
                    if first >= 1 and left_halo > 0:
                        loaded.append(spans(first - 1, slice_index, row)[2])
                    if last < layout.strips and right_halo > 0:
                        loaded.append(spans(last, slice_index, row)[0])
                    beats += sum(ceil_div(high, 16) - low // 16 for low, high in loaded if high > low)
    return bound, 16 * bound.entries + 16 * beats


def reads_case(case, layer):
    desc = layer.desc
    bound, ideal = ideal_reads(desc, case.memory)
    if ideal > IDEAL_RATIO_LIMIT * bound.segment_bytes:
        raise ValueError(f"{case.name}: an ideal loader reads {ideal} bytes against {bound.segment_bytes}")
    case.axi = pf.MEASURED_AXI
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    pf.activation_reads(case, case.name, layer)
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "layer")
    case.counters("layer", base.outcome_of(case, layer))


def case_ahead_reads_dw_strips(case):
    """Activation reads of a DW carry layer of three strips with bands of one column and eight tiles."""
    desc = dw.dw_desc(in_w=48, in_h=24, channels=64, tile_w=16, tile_h=3, carry=True, in_band=1, out_band=1)
    reads_case(case, dw.dw_layer(case, desc, density=0.6))


def case_ahead_reads_dw_s2(case):
    """Activation reads of a DW stride-2 layer in halo tiling of three strips, whose tiles read their halo rows
    and the band of the strip to the left again."""
    desc = dw.dw_desc(in_w=48, in_h=24, channels=64, tile_w=8, tile_h=2, stride=2, in_band=1, out_band=1)
    reads_case(case, dw.dw_layer(case, desc, density=0.6))


# REDUCED ARRAY
def case_pe2_ahead_chain_dw(case):
    """PW, DW stride 1 and DW stride 2 at 2 PEs in one ring over stale tables, three strips with bands."""
    pw_dw_chain(case, in_h=12, in_c=8, channels=16, pw_tile_h=3, groups=(1, 2, 8))


def case_pe2_ahead_chain_conv(case):
    """CONV carry and CONV halo at 2 PEs in one ring over a stale table, three groups and three strips."""
    first_desc = more.layer_desc(in_w=24, in_h=12, in_c=8, out_c=20, tile_w=8, tile_h=3, carry=True, out_band=1)
    second_desc = more.layer_desc(in_w=24, in_h=12, in_c=20, out_c=12, tile_w=8, tile_h=2, in_band=1,
                                  act=ACT_NONE)
    sub_banks((first_desc, second_desc))
    first = more.place_layer(case, first_desc, density=0.4)
    second = more.place_layer(case, second_desc, source=more.stream_of(first))
    run_chain(case, [first, second], ["conv_carry", "conv_halo"])


def case_pe2_ahead_dw_slices(case):
    """DW of 100 channels in two slices at 2 PEs, tiles of one row over four strips, with empty storage
    tiles."""
    shape = (5, 8, 100)
    inputs = patterned_codes(case.rng, shape, dense=0.5, sparse=0.05, empty_blocks=(((1, 2), (4, 6)),))
    desc = dw.dw_desc(in_w=8, in_h=5, channels=100, tile_w=2, tile_h=1, in_strip_w=2, in_band=1, in_slices=2,
                      out_band=1)
    layer = dw.dw_layer(case, desc, inputs=inputs)
    if desc.slices != 2:
        raise ValueError(f"{case.name}: the layer must have two slices")
    single_guarded(case, layer, empty=1)


def case_pe2_ahead_dw_empty_tiles(case):
    """DW carry at 2 PEs, three strips, rows long and short in turn and empty storage tiles."""
    shape = (15, 24, 16)
    inputs = patterned_codes(case.rng, shape, empty_rows=(7,), empty_blocks=(((0, 1), (8, 16)),
                                                                              ((9, 12), (16, 24))))
    desc = dw.dw_desc(in_w=24, in_h=15, channels=16, tile_w=8, tile_h=3, carry=True, in_band=1, out_band=1)
    single_guarded(case, dw.dw_layer(case, desc, inputs=inputs), empty=6)


def case_pe2_ahead_ptr_error(case):
    """DECERR on the pointer entry of the first tile of the third strip of a DW layer at 2 PEs, then a clean
    layer after CLEAR."""
    case.axi = SLOW_READS
    failing = dw_strips(case, channels=16, in_h=12)
    clean = dw_strips(case, channels=16, in_h=12, act=ACT_NONE)
    pointer_error(case, failing, clean, 2, 0, RESP_DECERR)


CASES = {
    "ahead_chain_dw": (2401, case_ahead_chain_dw),
    "ahead_chain_conv": (2402, case_ahead_chain_conv),
    "ahead_chain_pw": (2403, case_ahead_chain_pw),
    "ahead_chain_merge": (2404, case_ahead_chain_merge),
    "ahead_chain_skip": (2405, case_ahead_chain_skip),
    "ahead_chain_dw_slices": (2406, case_ahead_chain_dw_slices),
    "ahead_dw_empty_tiles": (2411, case_ahead_dw_empty_tiles),
    "ahead_dw_chan_major_join": (2412, case_ahead_dw_chan_major_join),
    "ahead_dw_two_slices": (2413, case_ahead_dw_two_slices),
    "ahead_dw_one_slice_rows": (2414, case_ahead_dw_one_slice_rows),
    "ahead_conv_halo_strips": (2415, case_ahead_conv_halo_strips),
    "ahead_pw_strips_chan_major": (2416, case_ahead_pw_strips_chan_major),
    "ahead_ptr_error_late_tile": (2421, case_ahead_ptr_error_late_tile),
    "ahead_ptr_error_strip_start": (2422, case_ahead_ptr_error_strip_start),
    "ahead_ptr_error_dw_strip_start": (2423, case_ahead_ptr_error_dw_strip_start),
    "ahead_ptr_error_in_flight": (2424, case_ahead_ptr_error_in_flight),
    "ahead_packet_error_strip_end": (2425, case_ahead_packet_error_strip_end),
    "ahead_abort_dw_strips": (2426, case_ahead_abort_dw_strips),
    "ahead_overflow_late_tile": (2430, case_ahead_overflow_late_tile),
    "ahead_error_then_chain": (2427, case_ahead_error_then_chain),
    "ahead_abort_table_rewrite": (2428, case_ahead_abort_table_rewrite),
    "ahead_error_table_rewrite": (2429, case_ahead_error_table_rewrite),
    "ahead_reads_dw_strips": (2431, case_ahead_reads_dw_strips),
    "ahead_reads_dw_s2": (2432, case_ahead_reads_dw_s2),
}

def case_pe2_ahead_abort_table_rewrite(case):
    """ABORT at 2 PEs while a DW layer reads the entries of its second strip, then a clean layer on a new list
    written into the same pointer table."""
    case_ahead_abort_table_rewrite(case)


PE2_CASES = {
    "pe2_ahead_chain_dw": (2451, case_pe2_ahead_chain_dw),
    "pe2_ahead_chain_conv": (2452, case_pe2_ahead_chain_conv),
    "pe2_ahead_dw_slices": (2453, case_pe2_ahead_dw_slices),
    "pe2_ahead_dw_empty_tiles": (2454, case_pe2_ahead_dw_empty_tiles),
    "pe2_ahead_ptr_error": (2455, case_pe2_ahead_ptr_error),
    "pe2_ahead_abort_table_rewrite": (2456, case_pe2_ahead_abort_table_rewrite),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
