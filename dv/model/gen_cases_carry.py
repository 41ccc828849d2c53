import numpy as np

import gen_cases_dw as dw
import gen_cases_int4 as int4
import gen_cases_more as more
from cmb_model import (
    ACT_NONE, ACT_RELU6, CHAN_EVT_RD, CHAN_EVT_WR, CTRL_ABORT, CTRL_ENABLE, ERR_NONE, IRQ_ABORTED, IRQ_CMD, MODE_CONV,
    NUM_PE, OP_INTERRUPT, OP_LAYER, POOL_2X2, POOL_NONE, REG_CTRL, REG_STATUS, RESP_DECERR, RESP_SLVERR, SLICE_CH,
    ceil_div, conv_sums, depthwise_sums, store_list,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None


# ROWS OF A CARRY TILE
def reached_rows(desc, y):
    """Conv output rows that input row y updates."""
    k, s, p = desc.ksize, desc.stride, desc.pad
    rows = []
    for ky in range(k):
        if (y + p - ky) % s == 0 and 0 <= (y + p - ky) // s < desc.out_h:
            rows.append((y + p - ky) // s)
    return rows


def owner_tile(desc, y):
    return max(0, ceil_div(y + desc.pad - desc.ksize + 1, desc.stride)) // desc.tile_h


def row_classes(desc):
    """Per tile, its input rows that update the next tile and the others, from the input tile rule. The model's
    own row split must agree."""
    late, early = {}, {}
    for y in range(desc.in_h):
        tile = owner_tile(desc, y)
        reached = reached_rows(desc, y)
        target = late if reached and max(reached) // desc.tile_h > tile else early
        target.setdefault(tile, []).append(y)
    for tile in range(desc.tiles):
        top, bottom = desc.owned_rows(tile)
        if sorted(late.get(tile, []) + early.get(tile, [])) != list(range(top, bottom)):
            raise ValueError(f"tile {tile}: rows {top} to {bottom - 1} in the model, others by the rule")
    return late, early


def late_rows(desc):
    late, _ = row_classes(desc)
    return sorted(y for rows in late.values() for y in rows)


def early_rows(desc, count=2):
    """The first rows of every tile that reach only their own tile."""
    _, early = row_classes(desc)
    return sorted(y for rows in early.values() for y in rows[:count])


def painted_input(case, desc, dense_rows, dense=0.9, sparse=0.03):
    inputs = base.random_codes(case.rng, (desc.in_h, desc.in_w, desc.in_c), sparse)
    for y in dense_rows:
        inputs[y] = base.random_codes(case.rng, (desc.in_w, desc.in_c), dense)
    return inputs


def biased_params(case, sums, low=6, high=60):
    """Parameters scaled to the sums, with a bias that alone requantizes to low to high, so that an output with
    no update is still an event under ReLU."""
    bias, mult, shift = base.scaled_params(case.rng, sums)
    target = case.rng.integers(low, high, size=bias.shape)
    bias = np.round(np.ldexp(target.astype(np.float64), shift) / mult).astype(np.int64)
    return bias, mult, shift


# LAYERS
def carry_desc(**settings):
    desc = dw.dw_desc(carry=True, **settings)
    if not desc.check_carry():
        raise ValueError(f"carry tiling refused for {settings}")
    return desc


def carry_layer(case, desc, *, rows, dense=0.9, sparse=0.03, inputs=None, params=None, int4_weights=False):
    """A DW layer under carry tiling whose input is dense in the named rows and sparse elsewhere."""
    if inputs is None:
        inputs = painted_input(case, desc, rows, dense, sparse)
    if int4_weights:
        weights = int4.int4_values(case.rng, (desc.out_c, 3, 3))
        if params is None:
            params = base.scaled_params(case.rng, depthwise_sums(inputs, weights, desc.stride, desc.pad))
        return int4.int4_dw_layer(case, desc, inputs=inputs, weights=weights, params=params)
    return dw.dw_layer(case, desc, inputs=inputs, params=params)


def require_overlap(case, layer, rows):
    """Events in the named rows must be most of the layer's events."""
    inputs = layer.inputs
    share = np.count_nonzero(inputs[rows]) / max(np.count_nonzero(inputs), 1)
    if share < 0.6:
        raise ValueError(f"{case.name}: the chosen rows hold only {share:.0%} of the events")


def timed_ring(case, layers, label="layer"):
    """Layers in one ring, each output and the last layer's counters compared with the model. The timeline of
    every work unit is printed, to show whether updates waited for a half being fired."""
    case.program(slots=max(16, len(layers) + 2))
    for layer in layers:
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq(f"{label}.irq")
    case.script.append("irq_writes_idle")

    # the tile spans of the last layer
    last = layers[-1]
    desc = last.desc
    outcome = base.outcome_of(case, last)
    spans = {}
    for strip, _, row, address, size in outcome.stored.tiles:
        tile = row * desc.pool_stride // desc.tile_h
        low, high = spans.get((strip, tile), (address, address))
        spans[(strip, tile)] = (min(low, address), max(high, address + size))
    counts = dw.tile_events(desc, last.inputs)
    total = sum(events for _, _, events in counts)
    for index, (strip, tile, events) in enumerate(counts):
        low, high = spans.get((strip, tile), (0, 0))
        case.script.append(f"dw_tile {index} {low:x} {high:x} {events}")
    case.script.append(f"dw_timing {label} {(3 * total) // 40 + 300 * len(counts)} {total}")

    case.acknowledge(IRQ_CMD)
    case.wait_idle(f"{label}.idle")
    for index, layer in enumerate(layers):
        case.compare_layer(layer, label if len(layers) == 1 else f"{label}{index}")
    case.counters(label if len(layers) == 1 else f"{label}{len(layers) - 1}", outcome)


def timed_single(case, layer, label="layer"):
    timed_ring(case, [layer], label)


def late_case(case, dense=0.9, sparse=0.03, **settings):
    desc = carry_desc(**settings)
    rows = late_rows(desc)
    layer = carry_layer(case, desc, rows=rows, dense=dense, sparse=sparse)
    require_overlap(case, layer, rows)
    timed_single(case, layer)
    return layer


def early_case(case, dense=0.9, sparse=0.03, **settings):
    desc = carry_desc(**settings)
    rows = early_rows(desc)
    layer = carry_layer(case, desc, rows=rows, dense=dense, sparse=sparse)
    require_overlap(case, layer, rows)
    timed_single(case, layer)
    return layer


# STRIDE 1
def case_carry_s1_late_h3(case):
    """Dense carry rows at tile_h 3, which reach rows 0 and 1 of the next tile of the half being fired."""
    late_case(case, in_w=26, in_h=18, channels=64, tile_w=26, tile_h=3)


def case_carry_s1_late_h6(case):
    """Dense carry rows at tile_h 6, so rows 0 and 1 are released while rows 3 to 5 of the same banks are read."""
    late_case(case, in_w=24, in_h=24, channels=64, tile_w=24, tile_h=6, act=ACT_NONE)


def case_carry_s1_late_h9(case):
    """Dense carry rows at tile_h 9 in two strips of three tiles, so the halves alternate across the strip edge."""
    late_case(case, in_w=24, in_h=27, channels=96, tile_w=12, tile_h=9, act=ACT_RELU6, relu6_code=90)


def case_carry_s1_early_h9(case):
    """Dense first rows and sparse carry rows at tile_h 9, the reverse of carry_s1_late_h9."""
    early_case(case, in_w=24, in_h=27, channels=96, tile_w=12, tile_h=9)


def case_carry_s1_early_h3(case):
    """Dense first rows at tile_h 3, whose own updates reach rows 0 to 2 of their tile."""
    early_case(case, in_w=26, in_h=18, channels=64, tile_w=26, tile_h=3, act=ACT_NONE)


def case_carry_s1_p0_late_h6(case):
    """Dense carry rows at tile_h 6 without padding, three tiles of 48 channels."""
    late_case(case, in_w=22, in_h=20, channels=48, tile_w=20, tile_h=6, pad=0)


def case_carry_s1_h12_short(case):
    """Dense carry rows at tile_h 12 and a last tile of 4 rows."""
    late_case(case, in_w=18, in_h=40, channels=32, tile_w=18, tile_h=12, sparse=0.08)


def case_carry_s1_h15_short(case):
    """Dense carry rows at tile_h 15, five word rows per bank, and a last tile of 3 rows."""
    late_case(case, in_w=15, in_h=33, channels=64, tile_w=15, tile_h=15, act=ACT_NONE)


def case_carry_s1_h30_tall(case):
    """Dense carry rows at tile_h 30, the tallest that a 32-row input tile allows, and a last tile of 2 rows."""
    late_case(case, in_w=6, in_h=62, channels=64, tile_w=6, tile_h=30, act=ACT_NONE, sparse=0.005)


# STRIDE 2
def case_carry_s2_p0_late_h3(case):
    """Stride 2 without padding, one dense carry row per tile, which reaches row 0 of the next tile only."""
    late_case(case, in_w=25, in_h=25, channels=128, tile_w=12, tile_h=3, stride=2, pad=0, in_band=1, act=ACT_NONE,
              sparse=0.003)


def case_carry_s2_late_h6(case):
    """Stride 2 with padding 1 at tile_h 6, 128 channels, and a last tile of 1 row."""
    late_case(case, in_w=28, in_h=26, channels=128, tile_w=14, tile_h=6, stride=2, act=ACT_NONE, sparse=0.003)


def case_carry_s2_h9_strips(case):
    """Stride 2 at tile_h 9 (18 input rows) in two strips, and a last tile of 2 rows."""
    late_case(case, in_w=36, in_h=40, channels=64, tile_w=9, tile_h=9, stride=2, in_band=1, out_band=1,
              sparse=0.003)


def case_carry_s2_early_h6(case):
    """Stride 2 with dense first rows and sparse carry rows."""
    early_case(case, in_w=28, in_h=26, channels=64, tile_w=14, tile_h=6, stride=2, act=ACT_RELU6,
               relu6_code=40)


# 2X2 POOLING
def case_carry_pool_max2x2_h6(case):
    """2x2 max pooling at tile_h 6, fired in pooled rows, and a last tile of one conv row and no pooled row."""
    late_case(case, in_w=24, in_h=25, channels=64, tile_w=12, tile_h=6, pool=POOL_2X2, act=ACT_NONE, out_band=1)


def case_carry_pool_avg2x2_h12(case):
    """2x2 average pooling at stride 2 and tile_h 12 in two strips."""
    late_case(case, in_w=32, in_h=50, channels=64, tile_w=8, tile_h=12, stride=2, pool=POOL_2X2, pool_avg=1,
              in_band=1, out_band=1, sparse=0.003)


def case_carry_pool_avg2x2_h6_early(case):
    """2x2 average pooling at tile_h 6 with dense first rows."""
    early_case(case, in_w=20, in_h=24, channels=32, tile_w=20, tile_h=6, pool=POOL_2X2, pool_avg=1)


# FIRE SPEED
def case_carry_slow_fire_c576(case):
    """576 channels in nine groups of 3 words (27 of 28), so every fire is long while dense carry rows arrive."""
    late_case(case, in_w=18, in_h=12, channels=576, tile_w=9, tile_h=3, act=ACT_NONE, in_band=1, out_band=1,
              dense=0.85, sparse=0.02)


def case_carry_slow_fire_c128_h9(case):
    """Two groups of 12 words at tile_h 9 with every output an event, so fires are long."""
    late_case(case, in_w=12, in_h=27, channels=128, tile_w=12, tile_h=9, act=ACT_NONE)


def case_carry_fast_fire_c16(case):
    """One channel per PE in strips of 3 columns, so fires are short and units follow closely."""
    late_case(case, in_w=12, in_h=18, channels=16, tile_w=3, tile_h=3, in_band=1, out_band=1, dense=1.0)


# INT4 WEIGHTS
def case_carry_int4_h6(case):
    """INT4 kernels, 320 channels (five groups), tile_h 6 in two strips, dense carry rows."""
    desc = carry_desc(in_w=12, in_h=18, channels=320, tile_w=6, tile_h=6, act=ACT_NONE, in_band=1, out_band=1)
    rows = late_rows(desc)
    layer = carry_layer(case, desc, rows=rows, int4_weights=True)
    require_overlap(case, layer, rows)
    timed_single(case, layer)


def case_carry_int4_s2_h9(case):
    """INT4 kernels at stride 2 and tile_h 9, dense carry rows."""
    desc = carry_desc(in_w=20, in_h=40, channels=64, tile_w=10, tile_h=9, stride=2)
    rows = late_rows(desc)
    layer = carry_layer(case, desc, rows=rows, int4_weights=True, sparse=0.003)
    require_overlap(case, layer, rows)
    timed_single(case, layer)


# EVENTLESS TILES AND BIASES
def eventless_case(case, **settings):
    """Tile 0 dense in its last rows, tile 1 without events, tile 2 dense in its first rows only, tile 3 without
    events and without updates from tile 2, tile 4 dense in its last rows, which update tile 5. The biases alone
    give events, so tile 3's outputs come from its biases alone."""
    desc = carry_desc(**settings)
    if desc.tiles != 6:
        raise ValueError(f"{case.name}: the layer needs six tiles")
    late, early = row_classes(desc)
    inputs = np.zeros((desc.in_h, desc.in_w, desc.in_c), dtype=np.int64)
    for y in late[0] + early[2] + late[4]:
        inputs[y] = base.random_codes(case.rng, (desc.in_w, desc.in_c), 0.9)
    weights = dw.dw_weights(case.rng, desc.out_c)
    params = biased_params(case, depthwise_sums(inputs, weights, desc.stride, desc.pad))
    layer = dw.dw_layer(case, desc, inputs=inputs, weights=weights, params=params)
    top = 3 * desc.tile_h
    quiet = layer.codes[top:top + desc.tile_h] if desc.pool == POOL_NONE else None
    if quiet is not None and np.count_nonzero(quiet) != quiet.size:
        raise ValueError(f"{case.name}: tile 3 must give an event at every output")
    timed_single(case, layer)


def case_carry_eventless_between(case):
    """Eventless tiles between dense ones, one of them given its outputs by its biases alone."""
    eventless_case(case, in_w=20, in_h=36, channels=64, tile_w=20, tile_h=6)


# ONE TILE AND LAYER CHAINS
def case_carry_one_tile(case):
    """A layer of one tile, then a carry layer on the other weight sub-bank that may start during its fire."""
    first_desc = carry_desc(in_w=16, in_h=9, channels=64, tile_w=16, tile_h=9, act=ACT_NONE)
    if first_desc.tiles != 1 or first_desc.strips != 1:
        raise ValueError(f"{case.name}: the first layer must be one tile")
    first = carry_layer(case, first_desc, rows=[], sparse=0.5)
    second_desc = carry_desc(in_w=20, in_h=24, channels=64, tile_w=20, tile_h=6)
    second_desc.weight_sub = 1
    second = carry_layer(case, second_desc, rows=late_rows(second_desc))
    more.run_ring(case, [first, second], "layer")


def case_carry_chain(case):
    """A tile_h 9 carry layer reading the dense output of a tile_h 6 one, on alternating weight sub-banks."""
    first_desc = carry_desc(in_w=16, in_h=18, channels=128, tile_w=8, tile_h=6, act=ACT_NONE, out_band=1)
    first = carry_layer(case, first_desc, rows=late_rows(first_desc))
    desc = carry_desc(in_w=16, in_h=18, channels=128, tile_w=8, tile_h=9, in_band=1)
    desc.weight_sub = 1
    second = dw.dw_layer(case, desc, source=more.stream_of(first))
    more.run_ring(case, [first, second], "layer")


# LAYERS BACK TO BACK
def case_carry_layers_three(case):
    """Three carry layers of other channels and tile sizes on alternating sub-banks, 5, 4 and 4 work units."""
    shapes = [dict(in_w=18, in_h=15, channels=192, tile_w=18, tile_h=3, act=ACT_NONE),
              dict(in_w=20, in_h=18, channels=64, tile_w=10, tile_h=9, in_band=1, out_band=1),
              dict(in_w=16, in_h=24, channels=128, tile_w=16, tile_h=6, act=ACT_RELU6, relu6_code=100)]
    layers = []
    for index, shape in enumerate(shapes):
        desc = carry_desc(**shape)
        desc.weight_sub = index % 2
        layers.append(carry_layer(case, desc, rows=late_rows(desc)))
    if [layer.desc.strips * layer.desc.tiles for layer in layers] != [5, 4, 4]:
        raise ValueError(f"{case.name}: the layers must have 5, 4 and 4 work units")
    timed_ring(case, layers)


# ODD POOLED HEIGHT
def odd_pool_case(case, pool_avg, **settings):
    """2x2 pooling with an odd conv height: the last tile of strip 0 holds a conv row outside every window, whose
    sums its fire never reads, and the half is taken next by tile 1 of strip 1, which updates that row."""
    desc = carry_desc(pool=POOL_2X2, pool_avg=pool_avg, **settings)
    if desc.out_h % 2 == 0 or desc.tiles % 2 or desc.strips < 2 or desc.out_h % desc.tile_h % 2 == 0:
        raise ValueError(f"{case.name}: the last tile must end in a row outside every window")
    rows = late_rows(desc) + [desc.in_h - 2, desc.in_h - 1]
    layer = carry_layer(case, desc, rows=rows)
    require_overlap(case, layer, rows)
    timed_single(case, layer)


def case_carry_pool_max2x2_odd_strips(case):
    """2x2 max pooling, conv height 23 in tiles of 6, two strips, the unread conv row 22 dense."""
    odd_pool_case(case, 0, in_w=16, in_h=23, channels=64, tile_w=8, tile_h=6, act=ACT_NONE, out_band=1)


# RUN-AHEAD
def case_carry_run_ahead_h6(case):
    """PE 5 reaches tile 2, on the half of tile 0, while tile 0 is fired, and updates every row there."""
    channels, in_w, in_h = 64, 24, 30
    desc = carry_desc(in_w=in_w, in_h=in_h, channels=channels, tile_w=in_w, tile_h=6, act=ACT_NONE)
    first_two = set(range(*desc.owned_rows(0))) | set(range(*desc.owned_rows(1)))
    third = set(range(*desc.owned_rows(2)))
    waiting = dw.pe_channels(channels, 5)
    others = [c for c in range(channels) if c % NUM_PE != 5]
    inputs = base.random_codes(case.rng, (in_h, in_w, channels), 0.2)
    for row in sorted(first_two | third):
        if row in first_two:
            inputs[row, :, waiting] = 0
            inputs[row, :, others] = base.random_codes(case.rng, (len(others), in_w), 0.6)
        else:
            inputs[row, :, others] = base.random_codes(case.rng, (len(others), in_w), 0.05)
            inputs[row, :, waiting] = base.random_codes(case.rng, (len(waiting), in_w), 1.0)
    timed_single(case, dw.dw_layer(case, desc, inputs=inputs))


# CONV UNDER CARRY
def conv_late_case(case, *, ksize, tile_h, in_w, in_h, in_c, out_c, tile_w):
    """A CONV layer under carry tiling with dense last K-1 rows of every tile, whose updates reach rows 0 to K-2
    of the next tile."""
    pad = ksize // 2
    probe = base.conv_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                           ksize=ksize, pad=pad, carry=True)
    rows = late_rows(probe)
    inputs = painted_input(case, probe, rows, 0.8, 0.03)
    weights = case.rng.integers(-128, 128, size=(out_c, in_c, ksize, ksize)).astype(np.int64)
    params = base.scaled_params(case.rng, conv_sums(inputs, weights, 1, pad))
    layer = case.conv(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h, ksize=ksize,
                      pad=pad, carry=True, act=ACT_NONE, inputs=inputs, weights=weights, params=params)
    if layer.desc.mode != MODE_CONV or layer.desc.check() != ERR_NONE:
        raise ValueError(f"{case.name}: the layer is not a legal CONV layer")
    require_overlap(case, layer, rows)
    base.single_layer(case, layer)


def case_carry_conv5x5_late_h6(case):
    """CONV 5x5 under carry at tile_h 6, dense last 4 rows, which reach rows 0 to 3 of the next tile."""
    conv_late_case(case, ksize=5, tile_h=6, in_w=18, in_h=24, in_c=8, out_c=64, tile_w=18)


def case_carry_conv7x7_late_h9(case):
    """CONV 7x7 under carry at tile_h 9, dense last 6 rows, which reach rows 0 to 5 of the next tile."""
    conv_late_case(case, ksize=7, tile_h=9, in_w=15, in_h=27, in_c=4, out_c=64, tile_w=15)


# ABORT AND ERRORS IN THE RELEASE
# The layers have events in carry rows alone, so every issue of a work unit updates the next tile, whose half
# is the one the previous unit's fire reads. Unit RELEASE_UNIT + 1 issuing during the fire of RELEASE_UNIT is
# then the row release at work, and the stimulus waits for it. An error on a read targets the input tile that is
# loaded while the window is open, RELEASE_LOAD tiles after the one being fired.
RELEASE_UNIT = 1
RELEASE_LOAD = 3
RELEASE_LAYER = dict(in_w=12, in_h=54, channels=96, tile_w=12, tile_h=9)


def release_twins(case, **settings):
    """A carry layer dense in its carry rows and empty elsewhere, and its twin, which reads the same list with
    the same weights and parameters into its own region."""
    desc = carry_desc(**settings)
    if desc.strips != 1 or desc.tiles < RELEASE_UNIT + 4:
        raise ValueError(f"{case.name}: the layer needs one strip and {RELEASE_UNIT + 4} tiles")
    first = carry_layer(case, desc, rows=late_rows(desc), sparse=0.0)
    params = (first.bias, first.mult, first.shift)
    twin = dw.dw_layer(case, carry_desc(**settings), inputs=first.inputs, weights=first.weights, params=params)
    return first, twin


def tile_packet(case, layer, tile):
    """The first 16 bytes of the first event packet that the load of the given input tile reads."""
    desc = layer.desc
    layout = desc.input_layout()
    for row in range(*desc.owned_rows(tile)):
        entry = case.memory.read(desc.in_ptab + 16 * layout.entry_index(0, 0, row), 16)
        words = (int.from_bytes(entry[8:10], "little") + int.from_bytes(entry[10:14], "little")
                 + int.from_bytes(entry[14:16], "little"))
        if words:
            address = int.from_bytes(entry[0:8], "little")
            return address, address + 15
    raise ValueError(f"{case.name}: input tile {tile} has no events")


def tile_store(layer, tile):
    """The first beat of the storage tile of the middle output row of the given tile."""
    desc = layer.desc
    stored = store_list(layer.codes, layer.layout, desc.out_region, 0, desc.fire_order())
    row = tile * desc.tile_h + desc.tile_h // 2
    for _, _, stored_row, address, size in stored.tiles:
        if stored_row == row and size:
            return address, address + 15
    raise ValueError(f"row {row} stores nothing")


def start_release(case, layers):
    case.program()
    for layer in layers:
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_release {RELEASE_UNIT} {case.cycles}")


def abort_in_release(case, **settings):
    """ABORT while the fire of a unit reads its half and the next unit updates rows of it already released, then
    the twin layer after enabling again. Only the aborted layer's status is checked, because its outputs are
    undefined."""
    aborted, clean = release_twins(case, **settings)
    start_release(case, [aborted])
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT)
    case.script.append("release_check abort abort")
    case.wait_irq("abort")
    case.script.append("axi_idle")
    case.expect(REG_CTRL, 0, 7, "abort.CTRL")
    case.expect(REG_STATUS, 0, 7, "abort.STATUS")
    case.acknowledge(IRQ_ABORTED)
    base.enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def error_in_release(case, is_write, **settings):
    """An AXI error armed once the window is open, on the event load of a later input tile or on a store of the
    tile being fired, then CLEAR and the twin layer, which the ring holds next."""
    failing, clean = release_twins(case, **settings)
    start_release(case, [failing, clean])
    if is_write:
        low, high = tile_store(failing, RELEASE_UNIT)
        case.inject(low, high, True, RESP_DECERR, CHAN_EVT_WR)
    else:
        low, high = tile_packet(case, failing, RELEASE_UNIT + RELEASE_LOAD)
        case.inject(low, high, False, RESP_SLVERR, CHAN_EVT_RD)
    if case.wait_irq("error") != "error":
        raise ValueError(f"{case.name}: the injected error is never met")
    case.script.append("release_check error error")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_carry_abort_in_release(case):
    """ABORT in the row release of tile 1, six tiles of 9 rows, then the twin layer."""
    abort_in_release(case, **RELEASE_LAYER)


def case_carry_error_in_release(case):
    """SLVERR on the event load of tile 4 while tile 1 is fired under the row release, then CLEAR and the twin."""
    error_in_release(case, False, **RELEASE_LAYER)


def case_carry_write_error_in_release(case):
    """DECERR on the store of row 13 while tile 1 is fired under the row release, then CLEAR and the twin."""
    error_in_release(case, True, **RELEASE_LAYER)


CASES = {
    "carry_s1_late_h3": (2201, case_carry_s1_late_h3),
    "carry_s1_late_h6": (2202, case_carry_s1_late_h6),
    "carry_s1_late_h9": (2203, case_carry_s1_late_h9),
    "carry_s1_early_h9": (2204, case_carry_s1_early_h9),
    "carry_s1_early_h3": (2205, case_carry_s1_early_h3),
    "carry_s1_p0_late_h6": (2206, case_carry_s1_p0_late_h6),
    "carry_s1_h12_short": (2207, case_carry_s1_h12_short),
    "carry_s1_h15_short": (2208, case_carry_s1_h15_short),
    "carry_s1_h30_tall": (2209, case_carry_s1_h30_tall),
    "carry_s2_p0_late_h3": (2210, case_carry_s2_p0_late_h3),
    "carry_s2_late_h6": (2211, case_carry_s2_late_h6),
    "carry_s2_h9_strips": (2212, case_carry_s2_h9_strips),
    "carry_s2_early_h6": (2213, case_carry_s2_early_h6),
    "carry_pool_max2x2_h6": (2214, case_carry_pool_max2x2_h6),
    "carry_pool_avg2x2_h12": (2215, case_carry_pool_avg2x2_h12),
    "carry_pool_avg2x2_h6_early": (2216, case_carry_pool_avg2x2_h6_early),
    "carry_slow_fire_c576": (2217, case_carry_slow_fire_c576),
    "carry_slow_fire_c128_h9": (2218, case_carry_slow_fire_c128_h9),
    "carry_fast_fire_c16": (2219, case_carry_fast_fire_c16),
    "carry_int4_h6": (2220, case_carry_int4_h6),
    "carry_int4_s2_h9": (2221, case_carry_int4_s2_h9),
    "carry_eventless_between": (2222, case_carry_eventless_between),
    "carry_one_tile": (2223, case_carry_one_tile),
    "carry_chain": (2224, case_carry_chain),
    "carry_run_ahead_h6": (2225, case_carry_run_ahead_h6),
    "carry_layers_three": (2228, case_carry_layers_three),
    "carry_pool_max2x2_odd_strips": (2229, case_carry_pool_max2x2_odd_strips),
    "carry_conv5x5_late_h6": (2226, case_carry_conv5x5_late_h6),
    "carry_conv7x7_late_h9": (2227, case_carry_conv7x7_late_h9),
    "carry_abort_in_release": (2230, case_carry_abort_in_release),
    "carry_error_in_release": (2231, case_carry_error_in_release),
    "carry_write_error_in_release": (2232, case_carry_write_error_in_release),
}


# REDUCED ARRAY
# At 2 PEs a group is 8 channels and a slice 72.
def case_pe2_carry_s1_late_h9(case):
    """Two groups of 12 words at tile_h 9, dense carry rows."""
    late_case(case, in_w=12, in_h=27, channels=16, tile_w=12, tile_h=9, act=ACT_NONE)


def case_pe2_carry_s1_early_h6(case):
    """Dense first rows at tile_h 6 in two strips."""
    early_case(case, in_w=20, in_h=24, channels=8, tile_w=10, tile_h=6, in_band=1, out_band=1)


def case_pe2_carry_s2_p0_late_h6(case):
    """Stride 2 without padding at tile_h 6, three groups, dense carry rows."""
    late_case(case, in_w=13, in_h=37, channels=24, tile_w=6, tile_h=6, stride=2, pad=0, in_band=1, out_band=1)


def case_pe2_carry_pool_avg2x2_h6(case):
    """2x2 average pooling at tile_h 6 in two strips, dense carry rows."""
    late_case(case, in_w=16, in_h=26, channels=16, tile_w=8, tile_h=6, pool=POOL_2X2, pool_avg=1, out_band=1,
              act=ACT_NONE)


def case_pe2_carry_pool_max2x2_h12(case):
    """2x2 max pooling at tile_h 12, dense carry rows."""
    late_case(case, in_w=12, in_h=36, channels=8, tile_w=12, tile_h=12, pool=POOL_2X2, sparse=0.04)


def case_pe2_carry_slow_fire_c72(case):
    """A full slice of 72 channels, nine groups of 3 words, every output an event."""
    late_case(case, in_w=9, in_h=12, channels=72, tile_w=9, tile_h=3, act=ACT_NONE, dense=0.85, sparse=0.02)


def case_pe2_carry_eventless_between(case):
    """Eventless tiles between dense ones, one of them given its outputs by its biases alone."""
    eventless_case(case, in_w=12, in_h=36, channels=16, tile_w=12, tile_h=6)


def case_pe2_carry_int4_h9(case):
    """INT4 kernels, five groups, tile_h 9 in strips of 3 columns."""
    desc = carry_desc(in_w=9, in_h=27, channels=40, tile_w=3, tile_h=9, act=ACT_NONE, in_band=1, out_band=1)
    rows = late_rows(desc)
    layer = carry_layer(case, desc, rows=rows, int4_weights=True)
    require_overlap(case, layer, rows)
    timed_single(case, layer)


def case_pe2_carry_pool_avg2x2_odd_strips(case):
    """2x2 average pooling, conv height 23 in tiles of 6, two strips, the unread conv row 22 dense."""
    odd_pool_case(case, 1, in_w=16, in_h=23, channels=16, tile_w=8, tile_h=6, out_band=1)


def case_pe2_carry_h15_short(case):
    """Dense carry rows at tile_h 15 and a last tile of 3 rows."""
    late_case(case, in_w=9, in_h=33, channels=8, tile_w=9, tile_h=15, sparse=0.06)


# At 2 PEs the same layer has 16 channels, two groups.
RELEASE_LAYER_PE2 = dict(RELEASE_LAYER, channels=16)


def case_pe2_carry_abort_in_release(case):
    """ABORT in the row release of tile 1, then the twin layer."""
    abort_in_release(case, **RELEASE_LAYER_PE2)


def case_pe2_carry_error_in_release(case):
    """SLVERR on the event load of tile 4 while tile 1 is fired, then CLEAR and the twin."""
    error_in_release(case, False, **RELEASE_LAYER_PE2)


def case_pe2_carry_write_error_in_release(case):
    """DECERR on the store of row 13 while tile 1 is fired, then CLEAR and the twin."""
    error_in_release(case, True, **RELEASE_LAYER_PE2)


PE2_CASES = {
    "pe2_carry_s1_late_h9": (2301, case_pe2_carry_s1_late_h9),
    "pe2_carry_s1_early_h6": (2302, case_pe2_carry_s1_early_h6),
    "pe2_carry_s2_p0_late_h6": (2303, case_pe2_carry_s2_p0_late_h6),
    "pe2_carry_pool_avg2x2_h6": (2304, case_pe2_carry_pool_avg2x2_h6),
    "pe2_carry_pool_max2x2_h12": (2305, case_pe2_carry_pool_max2x2_h12),
    "pe2_carry_slow_fire_c72": (2306, case_pe2_carry_slow_fire_c72),
    "pe2_carry_eventless_between": (2307, case_pe2_carry_eventless_between),
    "pe2_carry_int4_h9": (2308, case_pe2_carry_int4_h9),
    "pe2_carry_h15_short": (2309, case_pe2_carry_h15_short),
    "pe2_carry_pool_avg2x2_odd_strips": (2310, case_pe2_carry_pool_avg2x2_odd_strips),
    "pe2_carry_abort_in_release": (2311, case_pe2_carry_abort_in_release),
    "pe2_carry_error_in_release": (2312, case_pe2_carry_error_in_release),
    "pe2_carry_write_error_in_release": (2313, case_pe2_carry_write_error_in_release),
}


def reduced_cases():
    """The cases written for 2 PEs, which the 2-PE generator adds to its table."""
    if (NUM_PE, SLICE_CH) != (2, 72):
        raise ValueError("the model must be set to 2 PEs before this module is imported")
    return PE2_CASES


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
