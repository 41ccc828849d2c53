import gen_cases_pf as pf
from cmb_model import (
    ACT_NONE, CHAN_CMD, CHAN_PTR_RD, CHAN_PTR_WR, ERR_AXI_DECERR, ERR_AXI_SLVERR, ERR_BAD_OPCODE, ID_VALUE,
    IRQ_CMD, OP_INTERRUPT, OP_LAYER, REG_CNT_LAYERS, REG_CTRL, REG_ERR_CAUSE, REG_ID, REG_IRQ_STATUS,
    REG_LAST_TAG, REG_RING_HEAD, REG_RING_TAIL, REG_STATUS, RESP_DECERR, RESP_SLVERR, command,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

# Read latencies long enough for an APB write to land while a descriptor read is outstanding.
SLOW_READS = (150, 250, 2, 30, 20, 20, 20, 10, 10)
QUIET_CYCLES = 200


# LAYERS
def plain_conv(case, **settings):
    layer = dict(in_w=16, in_h=24, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, density=0.35)
    layer.update(settings)
    return case.conv(**layer)


def heavy_conv(case):
    """One 7x7 tile, whose nine passes per event keep the array busy long after its input has arrived and
    before its first output is written."""
    return case.conv(in_w=16, in_h=6, in_c=16, out_c=32, tile_w=16, tile_h=6, ksize=7, pad=3, density=0.5)


def failing_then_clean(case, failing, clean, cause, channel):
    base.layer_error_then_clean(case, failing, clean)
    expect_cause_at_error(case, cause, channel)


def expect_cause_at_error(case, cause, channel):
    """The ERR_CAUSE the testbench read at the error, from the expectations written for it."""
    for line in case.script:
        parts = line.split()
        if parts[0] == "expect" and parts[1] == f"{REG_ERR_CAUSE:03x}" and parts[-1] == "error.ERR_CAUSE":
            value = int(parts[2], 16)
            if value & 0xFF == cause and (value >> 8) & 0xF == channel:
                return
            raise ValueError(f"{case.name}: ERR_CAUSE {value:x} at the error")
    raise ValueError(f"{case.name}: no ERR_CAUSE check at the error")


# ERRORS
def case_cmd_descriptor_slverr(case):
    # The first command of the ring has no layer before it, so its descriptor is fetched, not read ahead.
    failing = plain_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    case.inject(failing.address, failing.address + 15, False, RESP_SLVERR, CHAN_CMD)
    failing_then_clean(case, failing, clean, ERR_AXI_SLVERR, CHAN_CMD)


def case_cmd_slot_decerr(case):
    failing = plain_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    case.ring_base = case.take(16 * 16)
    case.inject(case.ring_base, case.ring_base + 15, False, RESP_DECERR, CHAN_CMD)
    failing_then_clean(case, failing, clean, ERR_AXI_DECERR, CHAN_CMD)


def case_ptr_read_decerr(case):
    failing = plain_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    desc = failing.desc
    entry = desc.in_ptab + 16 * desc.input_layout().entry_index(0, 0, 12)
    case.inject(entry, entry + 15, False, RESP_DECERR, CHAN_PTR_RD)
    failing_then_clean(case, failing, clean, ERR_AXI_DECERR, CHAN_PTR_RD)


def case_ptr_write_slverr(case):
    failing = plain_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    entry = failing.desc.out_ptab + 16 * failing.layout.entry_index(0, 0, failing.layout.rows // 2)
    case.inject(entry, entry + 15, True, RESP_SLVERR, CHAN_PTR_WR)
    failing_then_clean(case, failing, clean, ERR_AXI_SLVERR, CHAN_PTR_WR)


def case_pf_bad_opcode(case):
    """A bad opcode in the slot after a running layer is held until that layer completes, and then halts the
    ring on its own slot. After CLEAR a clean layer runs."""
    first = pf.big_conv(case, 0)
    clean = pf.small_conv(case, 1)
    case.program()
    case.push(OP_LAYER, first)
    case.put(case.ring_base + 16 * case.next_slot, command(0x0E, 0x0BAD))
    case.next_slot += 1
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    expect_cause_at_error(case, ERR_BAD_OPCODE, 0xF)
    case.compare_layer(first, "first")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


# ABORT AND RESET
def reset_and_check(case, label):
    """Reset, then every register holds its reset value."""
    case.script.append("reset 4")
    case.block.reset()
    case.expect(REG_ID, ID_VALUE, label=f"{label}.ID")
    for offset, name in ((REG_CTRL, "CTRL"), (REG_STATUS, "STATUS"), (REG_RING_HEAD, "RING_HEAD"),
                         (REG_RING_TAIL, "RING_TAIL"), (REG_IRQ_STATUS, "IRQ_STATUS"),
                         (REG_ERR_CAUSE, "ERR_CAUSE"), (REG_LAST_TAG, "LAST_TAG"), (REG_CNT_LAYERS, "CNT_LAYERS")):
        case.expect(offset, 0, label=f"{label}.{name}")
    case.script.append("expect_irq 0")


def rerun(case, layer, label):
    """Runs the layer again into a freshly filled region, from slot 0 of a ring programmed again."""
    desc = layer.desc
    case.fill(desc.out_region, desc.out_region_bytes, now=True)
    case.fill(desc.out_ptab, 16 * layer.layout.table_entries(), now=True)
    start_layer(case, layer, later=True)
    case.wait_irq(label)
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle(f"{label}_idle")
    case.compare_layer(layer, label)
    case.counters(label, base.outcome_of(case, layer))


def start_layer(case, layer, later=False):
    """Slot 0 runs the layer and slot 1 raises the interrupt. Commands written later replace those of the DRAM
    image only when the testbench reaches them."""
    case.program()
    if later:
        case.write_later()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()


def wait_descriptor_read(case, layer):
    case.script.append(f"wait_read {layer.address:x} {layer.address + 128:x} {case.cycles}")


def wait_compute(case, layer):
    # The input read comes first, so that the quiet stretch lies between input and output.
    desc = layer.desc
    table = desc.in_ptab, desc.in_ptab + 16 * desc.input_layout().table_entries()
    case.script.append(f"wait_read {table[0]:x} {table[1]:x} {case.cycles}")
    case.script.append(f"wait_quiet {QUIET_CYCLES} {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "before_stop.STATUS.BUSY")


def case_abort_fetch(case):
    """ABORT while the descriptor read of the first layer is outstanding, then a clean layer."""
    case.axi = SLOW_READS
    aborted = plain_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    start_layer(case, aborted)
    wait_descriptor_read(case, aborted)
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_abort_compute(case):
    """ABORT while a layer computes with no AXI transfer outstanding, then a clean layer."""
    aborted = heavy_conv(case)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    start_layer(case, aborted)
    wait_compute(case, aborted)
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))


def case_reset_fetch(case):
    """Reset while the descriptor read of a layer is outstanding, then run the layer again."""
    case.axi = SLOW_READS
    layer = plain_conv(case)
    start_layer(case, layer)
    wait_descriptor_read(case, layer)
    reset_and_check(case, "after_reset")
    rerun(case, layer, "rerun")


def case_reset_compute(case):
    """Reset while a layer computes with no AXI transfer outstanding, then run the layer again."""
    layer = heavy_conv(case)
    start_layer(case, layer)
    wait_compute(case, layer)
    reset_and_check(case, "after_reset")
    rerun(case, layer, "rerun")


def case_reset_idle_halted(case):
    """Reset once while idle after a completed layer and once while the ring is halted on a descriptor error,
    then run a layer clean."""
    first = plain_conv(case)
    refused = plain_conv(case, out_c=64, tile_w=16, tile_h=4, check=False)
    clean = plain_conv(case, out_c=48, act=ACT_NONE)
    start_layer(case, first)
    case.wait_irq("first")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("first_idle")
    case.compare_layer(first, "first")
    reset_and_check(case, "idle_reset")

    start_layer(case, refused, later=True)
    case.wait_irq("error")
    if not case.block.halted:
        raise ValueError(f"{case.name}: the refused layer passes its checks")
    case.script.append("axi_idle")
    reset_and_check(case, "halted_reset")
    rerun(case, clean, "clean")


CASES = {
    "cmd_descriptor_slverr": (1401, case_cmd_descriptor_slverr),
    "cmd_slot_decerr": (1402, case_cmd_slot_decerr),
    "ptr_read_decerr": (1403, case_ptr_read_decerr),
    "ptr_write_slverr": (1404, case_ptr_write_slverr),
    "pf_bad_opcode": (1405, case_pf_bad_opcode),
    "abort_fetch": (1411, case_abort_fetch),
    "abort_compute": (1412, case_abort_compute),
    "reset_fetch": (1413, case_reset_fetch),
    "reset_compute": (1414, case_reset_compute),
    "reset_idle_halted": (1415, case_reset_idle_halted),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
