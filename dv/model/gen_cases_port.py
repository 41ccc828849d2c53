import gen_cases_dw as dw
import gen_cases_int4 as int4
import gen_cases_more as more
from cmb_model import (
    ACT_NONE, CTRL_CLEAR, CTRL_ENABLE, ID_VALUE, IRQ_CMD, IRQ_ERROR, MERGE_GAP_DENSE, MERGE_GAP_EVENTS,
    OP_INTERRUPT, OP_LAYER, REG_CNT_LAYERS, REG_CTRL, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_RING_HEAD,
    REG_RING_SIZE, REG_RING_TAIL, REG_STATUS, command, slice_bounds,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

FAST_MEMORY = (1, 1, 1, 1, 0, 0, 0, 0, 0)


# GLOBAL AVERAGE POOLING
def gap_hold(case, op):
    """A list of 3 rows of 5 columns and 25 channels in one storage strip and two slices, band 2, half of the
    codes nonzero, read and written by a memory of one cycle latency without backpressure."""
    case.axi = FAST_MEMORY
    codes = base.random_codes(case.rng, (3, 5, 25), 0.5)
    source = more.place_list(case, codes, 5, 2, slice_bounds(25, 13))
    merge = more.place_merge(case, op, source, act=ACT_NONE, mult_a=4369, shift=16)
    more.run_commands(case, [merge])
    more.compare_all(case, [("gap", merge)])
    case.counters("gap", base.outcome_of(case, merge))


def case_gap_dense_hold(case):
    gap_hold(case, MERGE_GAP_DENSE)


def case_gap_events_hold(case):
    gap_hold(case, MERGE_GAP_EVENTS)


# FC PARAMETER LOAD
def int4_fc_param_load(case, density):
    """An INT4 FC layer of 6 x 4 x 5 inputs, 120 indices and 19 neurons as the first command. Its parameters
    load into its sub-bank after its weights, while its entry reads begin."""
    case.axi = FAST_MEMORY
    weights = int4.int4_values(case.rng, (19, 120), 0.9)
    layer = case.fc(in_w=6, in_h=4, in_c=5, out_c=19, weights=weights, int4=1, density=density)
    more.single(case, layer, "fc")


def case_int4_fc_param_load(case):
    int4_fc_param_load(case, 0.4)


def case_int4_fc_param_load_dense(case):
    int4_fc_param_load(case, 1.0)


# ONE-CYCLE RESET
def reset_one_cycle(case, label):
    """Reset for one edge, a read in the first cycle after it and the reset values."""
    case.script.append("reset 1")
    case.block.reset()
    case.script.append(f"read_after_reset {REG_ID:03x} {ID_VALUE:x} {label}.ID")
    for offset, name in ((REG_CTRL, "CTRL"), (REG_STATUS, "STATUS"), (REG_RING_SIZE, "RING_SIZE"),
                         (REG_RING_HEAD, "RING_HEAD"), (REG_RING_TAIL, "RING_TAIL"), (REG_IRQ_STATUS, "IRQ_STATUS"),
                         (REG_IRQ_ENABLE, "IRQ_ENABLE"), (REG_CNT_LAYERS, "CNT_LAYERS")):
        case.expect(offset, 0, label=f"{label}.{name}")
    case.script.append("expect_irq 0")


def start_later(case, layers):
    case.program()
    case.write_later()
    for layer in layers:
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()


def case_reset_one_cycle(case):
    """A reset of one cycle while a PW, a DW and an FC layer run, each followed by a read in the first cycle
    after it, then the three layers in one ring, clean. The reset lands zero to three cycles after the
    dispatcher takes the layer's first tile job, where its job information is set up."""
    pw = case.pw(in_w=24, in_h=9, in_c=32, out_c=48, tile_w=12, tile_h=3, groups_e=2, groups_g=4, pe_filters=6,
                 density=0.4)
    depthwise = dw.dw_layer(case, dw.dw_desc(in_w=24, in_h=12, channels=64, tile_w=24, tile_h=3, carry=True),
                            density=0.4)
    weights = base.sparse_weights(case.rng, (100, 4 * 3 * 8), 0.3)
    fc = case.fc(in_w=4, in_h=3, in_c=8, out_c=100, weights=weights, density=0.5)
    layers = [pw, depthwise, fc]

    count = 0
    for layer in layers:
        for delay in range(4):
            start_later(case, [layer])
            case.script.append(f"wait_job 1 {case.cycles}")
            if count:
                case.script.append(f"fetch_after_reset {case.ring_base:x} reset_{count - 1}.fetch")
            case.script.append(f"wait_cycles {delay}")
            reset_one_cycle(case, f"reset_{count}")
            count += 1

    for item in layers:
        case.fill(item.desc.out_region, item.desc.out_region_bytes, now=True)
        case.fill(item.desc.out_ptab, 16 * item.layout.table_entries(), now=True)
    start_later(case, layers)
    case.wait_irq("clean")
    case.script.append(f"fetch_after_reset {case.ring_base:x} reset_{count - 1}.fetch")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("clean_idle")
    more.compare_all(case, [("pw", pw), ("dw", depthwise), ("fc", fc)])
    case.counters("fc", base.outcome_of(case, fc))


# DESCRIPTOR STRIP CHECK
def case_conv5x5_p0_band3(case):
    layer = case.conv(in_w=10, in_h=8, in_c=4, out_c=24, ksize=5, pad=0, tile_w=10, tile_h=3, in_strip_w=10,
                      in_band=3, in_join=1, density=0.4, act=ACT_NONE)
    base.single_layer(case, layer)


def case_conv7x7_p0_band3(case):
    layer = case.conv(in_w=10, in_h=8, in_c=4, out_c=24, ksize=7, pad=0, tile_w=10, tile_h=3, in_strip_w=10,
                      in_band=3, in_join=1, density=0.4, act=ACT_NONE)
    base.single_layer(case, layer)


def case_conv3x3_p1_band0(case):
    layer = case.conv(in_w=12, in_h=9, in_c=16, out_c=32, tile_w=12, tile_h=3, carry=True, in_strip_w=12,
                      in_band=0, density=0.4)
    base.single_layer(case, layer)


def case_desc_error_strip_left(case):
    # Two strips of 10 columns with pad 1 and no band.
    layer = case.conv(in_w=20, in_h=6, in_c=8, out_c=16, tile_w=10, tile_h=3, carry=True, in_strip_w=10,
                      in_band=0, check=False, density=0.2)
    base.descriptor_error_case(case, layer)


def case_desc_error_strip_right(case):
    # One strip of 10 outputs without padding reads a list of strips of 10 columns, so the right halo of two
    # columns lies in the next storage strip, whose band is one column.
    layer = case.conv(in_w=12, in_h=6, in_c=8, out_c=16, tile_w=10, tile_h=3, pad=0, carry=True, in_strip_w=10,
                      in_band=1, check=False, density=0.2)
    base.descriptor_error_case(case, layer)


# INTERRUPT OUTPUT
def irq_write(case, offset, value):
    block = case.block
    before = bool(block.irq_status & block.irq_enable)
    block.write(offset, value)
    after = bool(block.irq_status & block.irq_enable)
    case.script.append(f"irq_write {offset:03x} {value:x} {int(before)} {int(after)}")


def case_irq_registered(case):
    """irq follows IRQ_STATUS & IRQ_ENABLE one cycle later, for enable writes, W1C clears and a clear of one
    status bit while another stays set."""
    case.program(irq_enable=0)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_idle("cmd")
    case.expect(REG_IRQ_STATUS, IRQ_CMD, 0x7, "cmd.IRQ_STATUS")
    case.script.append("expect_irq 0")
    irq_write(case, REG_IRQ_ENABLE, IRQ_CMD)
    irq_write(case, REG_IRQ_ENABLE, 0)
    irq_write(case, REG_IRQ_ENABLE, IRQ_CMD)
    irq_write(case, REG_IRQ_STATUS, IRQ_CMD)

    # INTERRUPT then a bad opcode, with only ERROR enabled
    irq_write(case, REG_IRQ_ENABLE, IRQ_ERROR)
    case.push(OP_INTERRUPT)
    case.put(case.ring_base + 16 * case.next_slot, command(0x0E, 0x0BAD))
    case.next_slot += 1
    case.go()
    if case.block.run() != "interrupt":
        raise ValueError(f"{case.name}: the model does not run the INTERRUPT first")
    case.wait_irq("error")
    case.expect(REG_IRQ_STATUS, IRQ_CMD | IRQ_ERROR, 0x7, "error.IRQ_STATUS")
    irq_write(case, REG_IRQ_ENABLE, IRQ_CMD | IRQ_ERROR)
    irq_write(case, REG_IRQ_STATUS, IRQ_CMD)
    irq_write(case, REG_IRQ_STATUS, IRQ_ERROR)
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR)
    case.wait_idle("idle")


# The seeds of the first four cases were picked from a search, because most inputs never bring a refused
# scratchpad read and its hazard or pointer read into the same cycle.
CASES = {
    "gap_dense_hold": (9008, case_gap_dense_hold),
    "gap_events_hold": (9500, case_gap_events_hold),
    "int4_fc_param_load": (9606, case_int4_fc_param_load),
    "int4_fc_param_load_dense": (9608, case_int4_fc_param_load_dense),
    "reset_one_cycle": (4805, case_reset_one_cycle),
    "conv5x5_p0_band3": (4806, case_conv5x5_p0_band3),
    "conv7x7_p0_band3": (4807, case_conv7x7_p0_band3),
    "conv3x3_p1_band0": (4808, case_conv3x3_p1_band0),
    "desc_error_strip_left": (4809, case_desc_error_strip_left),
    "desc_error_strip_right": (4810, case_desc_error_strip_right),
    "irq_registered": (4811, case_irq_registered),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
