from cmb_model import (
    ACT_NONE, ACT_RELU, CHAN_CMD, CHAN_WEIGHT, CTRL_ENABLE, ERR_DESC_ACC, ERR_DESC_BUFFER, ERR_DESC_CARRY,
    ERR_DESC_GROUPS, ERR_DESC_MODE, ERR_DESC_ORDER, ERR_DESC_SHAPE, ERR_DESC_STRIP, ERR_DESC_TILE,
    ERR_DESC_WEIGHTS, IRQ_CMD, OP_BARRIER, OP_INTERRUPT, OP_LAYER, REG_CTRL, REG_RING_TAIL, RESP_DECERR,
    RESP_SLVERR,
)
from cmb_reads import read_bound

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None

READ_RATIO_TARGET = 1.1
MEASURED_AXI = (150, 250, 50, 100, 5, 5, 5, 5, 5)
DESCRIPTOR_BYTES = 128


# SPANS
def weight_span(layer):
    return layer.desc.weight_addr, layer.desc.weight_addr + len(layer.weight_image()[0])


def descriptor_span(layer):
    return layer.address, layer.address + DESCRIPTOR_BYTES


def table_span(layer):
    return layer.desc.out_ptab, layer.desc.out_ptab + 16 * layer.layout.table_entries()


def output_spans(layer):
    desc = layer.desc
    return (desc.out_region, desc.out_region + desc.out_region_bytes), table_span(layer)


# ORDER CHECKS
def read_order(case, label, mode, span, before):
    """The first read of span comes before or after the last write response of layer `before`."""
    spans = " ".join(f"{low:x} {high:x}" for low, high in (span, *output_spans(before)))
    case.script.append(f"read_order {label} {mode} {spans}")


def no_reads(case, label, span):
    case.script.append(f"no_reads {label} {span[0]:x} {span[1]:x}")


def input_after(case, label, producer):
    """A layer reads its input list only after the layer that wrote it has completed."""
    read_order(case, label, "after", table_span(producer), producer)


def activation_reads(case, label, layer):
    bound = read_bound(layer.desc, case.memory)
    case.script.append(f"note {label}: {bound.segment_bytes} bytes of input segments from {bound.entries} "
                       f"pointer entries ({16 * bound.entries} bytes)")
    case.script.append(f"act_reads {label} {bound.segment_bytes} {READ_RATIO_TARGET}")


# LAYERS
def big_conv(case, weight_sub, **settings):
    """A 3x3 layer of 12 tiles, long enough for the next layer's weights to load beside it."""
    layer = dict(in_w=24, in_h=36, in_c=32, out_c=64, tile_w=24, tile_h=3, carry=True, density=0.4)
    layer.update(settings)
    return case.conv(weight_sub=weight_sub, **layer)


def small_conv(case, weight_sub, **settings):
    layer = dict(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_NONE)
    layer.update(settings)
    return case.conv(weight_sub=weight_sub, **layer)


def chain(case, subs):
    """3x3, 1x1 and 3x3 layers, each reading the output of the one before."""
    first = big_conv(case, subs[0])
    second = case.pw(in_w=24, in_h=36, in_c=64, out_c=96, tile_w=24, tile_h=2, groups_e=2, groups_g=8,
                     pe_filters=12, input_list=base.ListRef(first), out_band=1, weight_sub=subs[1])
    third = case.conv(in_w=24, in_h=36, in_c=96, out_c=32, tile_w=24, tile_h=3, carry=True, act=ACT_NONE,
                      input_list=base.ListRef(second), weight_sub=subs[2], ibuf_banks_log2=2)
    layers = (first, second, third)
    case.program()
    for layer in layers:
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("chain.irq")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("chain.idle")
    for layer, label in zip(layers, ("first", "second", "third")):
        case.compare_layer(layer, label)
    case.counters("third", base.outcome_of(case, third))

    # reads past the next slot and reads of input lists
    read_order(case, "third_descriptor", "after", descriptor_span(third), first)
    input_after(case, "second_input", first)
    input_after(case, "third_input", second)
    return layers


# CASES
def case_pf_chain_modes(case):
    first, second, third = chain(case, (0, 1, 0))
    read_order(case, "second_weights", "before", weight_span(second), first)
    read_order(case, "third_weights", "before", weight_span(third), second)


def case_pf_chain_same_sub(case):
    first, second, third = chain(case, (0, 0, 0))
    read_order(case, "second_weights", "after", weight_span(second), first)
    read_order(case, "third_weights", "after", weight_span(third), second)


def case_pf_weight_error(case):
    """SLVERR on the first beat of the next layer's weights while the layer before still runs. That layer
    completes, then the error is reported on the next one, and after CLEAR a third layer runs clean in the
    sub-bank that the failed read was loading."""
    first = big_conv(case, 0)
    failing = small_conv(case, 1, out_c=64)
    clean = small_conv(case, 1)
    low = failing.desc.weight_addr
    case.inject(low, low + 15, False, RESP_SLVERR, CHAN_WEIGHT)
    case.program()
    for layer in (first, failing, clean):
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    case.compare_layer(first, "first")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))
    read_order(case, "failing_weights", "before", weight_span(failing), first)


def command_read_error(case, resp, span_of):
    """An AXI error on a command read of the next layer while the layer before runs, reported on the next layer
    once the layer before completes. After CLEAR a third layer runs clean."""
    first = big_conv(case, 0)
    failing = small_conv(case, 1)
    clean = small_conv(case, 1, out_c=48)
    case.program()
    for layer in (first, failing, clean):
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    low, high = span_of(case, failing)
    case.inject(low, high - 1, False, resp, CHAN_CMD)
    case.go()
    base.clear_after_error(case)
    case.compare_layer(first, "first")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))
    read_order(case, "failing_command", "before", (low, high), first)


def case_pf_slot_error(case):
    command_read_error(case, RESP_SLVERR, lambda case, failing: (case.ring_base + 16, case.ring_base + 32))


def case_pf_descriptor_read_error(case):
    command_read_error(case, RESP_DECERR, lambda case, failing: (failing.address, failing.address + 16))


def desc_error_ahead(case, cause, build):
    """The next layer's descriptor fails the check of the given cause. The error waits until the layer before
    completes, and the failing layer reads no weights, parameters or input."""
    first = big_conv(case, 0)
    failing = build()
    if failing.desc.check() != cause:
        raise ValueError(f"{case.name}: the descriptor fails check {failing.desc.check():#x}, not {cause:#x}")
    clean = small_conv(case, 1)
    case.program()
    for layer in (first, failing, clean):
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    base.clear_after_error(case)
    case.compare_layer(first, "first")
    case.compare_layer(clean, "clean")
    case.counters("clean", base.outcome_of(case, clean))
    desc = failing.desc
    no_reads(case, "failing_weights", weight_span(failing))
    no_reads(case, "failing_params", (desc.param_addr, desc.param_addr + len(failing.param_image()[0])))
    no_reads(case, "failing_input", (desc.in_ptab, desc.in_ptab + 16 * desc.input_layout().table_entries()))


def case_pf_desc_error(case):
    # too many accumulator words
    desc_error_ahead(case, ERR_DESC_ACC, lambda: case.conv(
        in_w=84, in_h=6, in_c=8, out_c=128, tile_w=84, tile_h=3, carry=True, density=0.1, weight_sub=1,
        check=False))


def case_pf_desc_error_mode(case):
    # a reserved bit of word 0
    desc_error_ahead(case, ERR_DESC_MODE, lambda: small_conv(case, 1, check=False, reserved={0: 1 << 18}))


def case_pf_desc_error_shape(case):
    desc_error_ahead(case, ERR_DESC_SHAPE, lambda: small_conv(case, 1, check=False, out_w=15))


def case_pf_desc_error_tile(case):
    # 129 input columns
    desc_error_ahead(case, ERR_DESC_TILE, lambda: case.conv(
        in_w=128, in_h=6, in_c=8, out_c=16, tile_w=64, tile_h=1, stride=2, pad=1, density=0.05, weight_sub=1,
        check=False))


def case_pf_desc_error_carry(case):
    # carry with tiles of 4 rows
    desc_error_ahead(case, ERR_DESC_CARRY, lambda: case.conv(
        in_w=21, in_h=12, in_c=8, out_c=16, tile_w=21, tile_h=4, carry=True, weight_sub=1, check=False))


def case_pf_desc_error_strip(case):
    # strips of 2 columns with bands of 2
    desc_error_ahead(case, ERR_DESC_STRIP, lambda: case.conv(
        in_w=20, in_h=6, in_c=8, out_c=16, tile_w=2, tile_h=3, carry=True, in_strip_w=2, in_band=2, in_join=1,
        density=0.2, weight_sub=1, check=False))


def case_pf_desc_error_weights(case):
    # parameters over the weights
    desc_error_ahead(case, ERR_DESC_WEIGHTS, lambda: small_conv(case, 1, check=False, param_base=0))


def case_pf_desc_error_buffer(case):
    # the ring over the input buffers
    desc_error_ahead(case, ERR_DESC_BUFFER, lambda: small_conv(case, 1, check=False, ring_bank=0))


def case_pf_desc_error_order(case):
    # channel-major output of two groups
    desc_error_ahead(case, ERR_DESC_ORDER, lambda: case.pw(
        in_w=12, in_h=8, in_c=8, out_c=32, tile_w=12, tile_h=4, groups_e=2, groups_g=8, pe_filters=2, weight_sub=1,
        check=False, chan_major=1))


def case_pf_desc_error_groups(case):
    # 18 groups on 16 PEs
    desc_error_ahead(case, ERR_DESC_GROUPS, lambda: case.pw(
        in_w=12, in_h=6, in_c=8, out_c=36, tile_w=12, tile_h=6, groups_e=3, groups_g=6, pe_filters=2, weight_sub=1,
        check=False))


def case_pf_abort(case):
    """ABORT once the next layer's weights are being read ahead, then two layers after enabling again, the first
    in the sub-bank that the aborted read was loading."""
    first = big_conv(case, 0)
    ahead = case.conv(in_w=16, in_h=9, in_c=64, out_c=128, tile_w=16, tile_h=3, carry=True, weight_sub=1)
    clean = small_conv(case, 1)
    after = small_conv(case, 0, in_c=8, out_c=48)
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_LAYER, ahead)
    case.push(OP_INTERRUPT)
    case.go()
    low, high = weight_span(ahead)
    case.script.append(f"wait_read {low:x} {high:x} {case.cycles}")
    # The tail still on the first layer shows that the weights are read ahead.
    case.expect(REG_RING_TAIL, 0, 0xFFFF, "before_abort.RING_TAIL")
    base.abort_and_acknowledge(case)
    base.enable_and_run(case, [clean, after], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.compare_layer(after, "after")
    case.counters("after", base.outcome_of(case, after))


def case_pf_disable(case):
    """ENABLE cleared once the next layer's weights are being read ahead. The running layer completes and the
    next one does not start. After ENABLE is set again, its slot, descriptor and weights are read again."""
    first = big_conv(case, 0)
    second = case.conv(in_w=16, in_h=9, in_c=64, out_c=128, tile_w=16, tile_h=3, carry=True, weight_sub=1)
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_LAYER, second)
    case.push(OP_INTERRUPT)
    case.go()
    low, high = weight_span(second)
    case.script.append(f"wait_read {low:x} {high:x} {case.cycles}")
    case.expect(REG_RING_TAIL, 0, 0xFFFF, "before_disable.RING_TAIL")
    case.write(REG_CTRL, 0, applies=False)

    # The model takes ENABLE at once, so it is run up to the end of the first layer before the write applies.
    head = case.block.head
    case.block.head = 1
    case.block.run()
    case.block.head = head
    case.block.write(REG_CTRL, 0)
    case.wait_idle("disabled")
    case.expect_state("disabled")

    case.write(REG_CTRL, CTRL_ENABLE)
    case.wait_irq("second")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(first, "first")
    case.compare_layer(second, "second")
    case.counters("second", base.outcome_of(case, second))
    slot = case.ring_base + 16
    read_order(case, "second_slot", "again", (slot, slot + 16), first)
    read_order(case, "second_descriptor", "again", descriptor_span(second), first)
    read_order(case, "second_weights", "again", weight_span(second), first)


def fenced(case, opcode):
    """A layer, a BARRIER or INTERRUPT, and two layers in alternating sub-banks. Nothing of the second layer is
    read before the first completes, and the third layer's weights are read ahead again."""
    first = big_conv(case, 0)
    second = big_conv(case, 1, in_c=16, out_c=48, act=ACT_NONE)
    third = small_conv(case, 0, in_c=24, out_c=40, act=ACT_RELU)
    case.program()
    case.push(OP_LAYER, first)
    case.push(opcode)
    case.push(OP_LAYER, second)
    case.push(OP_LAYER, third)
    case.push(OP_INTERRUPT)
    case.go()
    if opcode == OP_INTERRUPT:
        case.wait_irq("fence")
        case.script.append("irq_writes_idle")
        case.acknowledge(IRQ_CMD)
        case.compare_layer(first, "first")
    case.wait_irq("last")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    if opcode != OP_INTERRUPT:
        case.compare_layer(first, "first")
    case.compare_layer(second, "second")
    case.compare_layer(third, "third")
    case.counters("third", base.outcome_of(case, third))
    read_order(case, "second_descriptor", "after", descriptor_span(second), first)
    read_order(case, "second_weights", "after", weight_span(second), first)
    read_order(case, "third_weights", "before", weight_span(third), second)


def case_pf_barrier(case):
    fenced(case, OP_BARRIER)


def case_pf_interrupt(case):
    fenced(case, OP_INTERRUPT)


def case_pf_target_56x56_chain(case):
    """The layer of target_56x56 after a small one, each in its own sub-bank. The case takes the seed of
    target_56x56 and places that layer first, so that its inputs, weights and parameters are the same."""
    target = case.conv(in_w=56, in_h=56, in_c=64, out_c=64, tile_w=56, tile_h=3, carry=True, act=ACT_RELU,
                       density=0.5, ibuf_banks_log2=2, in_band=1, weight_sub=1)
    first = small_conv(case, 0)
    case.axi = MEASURED_AXI
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_LAYER, target)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    outcome = base.outcome_of(case, target)
    case.script.append(f"counted_utilization pf_target_56x56_chain {outcome.macs} 80")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(first, "first")
    case.compare_layer(target, "target")
    case.counters("target", outcome)


def case_pf_target_pw_64x160_chain(case):
    """The layer of target_pw_64x160 after a small one, each in its own sub-bank, with the seed of
    target_pw_64x160 so that the layer is the same."""
    target = base.target_pw_layer(case, weight_sub=1)
    first = small_conv(case, 0)
    case.axi = MEASURED_AXI
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_LAYER, target)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    outcome = base.outcome_of(case, target)
    case.script.append(f"counted_utilization pf_target_pw_64x160_chain {outcome.macs} 75")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(first, "first")
    case.compare_layer(target, "target")
    case.counters("target", outcome)


def case_target_reads_strips(case):
    """Three strips of 16 columns with bands of one column and halo tiles of 6 rows, so every tile loads its
    halo rows again and a band of each neighbour strip."""
    layer = case.conv(in_w=48, in_h=24, in_c=64, out_c=64, tile_w=16, tile_h=6, carry=False, act=ACT_RELU,
                      density=0.5, ibuf_banks_log2=2, in_band=1)
    case.axi = MEASURED_AXI
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    activation_reads(case, "target_reads_strips", layer)
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "target")
    case.counters("target", base.outcome_of(case, layer))


def measure_reads(name, build):
    """The case as it was registered, followed by its activation read ratio. It runs one layer after a mark,
    so the read counters hold that layer's reads only."""
    def run(case):
        build(case)
        layers = [outcome.layer for outcome in case.block.outcomes if outcome.stored is not None]
        if len(layers) != 1:
            raise ValueError(f"{case.name}: the read ratio needs exactly one layer")
        activation_reads(case, name, layers[0])
    return run


CASES = {
    "pf_chain_modes": (771, case_pf_chain_modes),
    "pf_chain_same_sub": (772, case_pf_chain_same_sub),
    "pf_weight_error": (773, case_pf_weight_error),
    "pf_desc_error": (774, case_pf_desc_error),
    "pf_desc_error_mode": (782, case_pf_desc_error_mode),
    "pf_desc_error_shape": (783, case_pf_desc_error_shape),
    "pf_desc_error_tile": (784, case_pf_desc_error_tile),
    "pf_desc_error_carry": (785, case_pf_desc_error_carry),
    "pf_desc_error_strip": (786, case_pf_desc_error_strip),
    "pf_desc_error_weights": (787, case_pf_desc_error_weights),
    "pf_desc_error_buffer": (788, case_pf_desc_error_buffer),
    "pf_desc_error_order": (789, case_pf_desc_error_order),
    "pf_desc_error_groups": (790, case_pf_desc_error_groups),
    "pf_slot_error": (779, case_pf_slot_error),
    "pf_descriptor_read_error": (780, case_pf_descriptor_read_error),
    "pf_abort": (775, case_pf_abort),
    "pf_disable": (781, case_pf_disable),
    "pf_barrier": (776, case_pf_barrier),
    "pf_interrupt": (777, case_pf_interrupt),
    "target_reads_strips": (778, case_target_reads_strips),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module, and the read ratio
    added to two of its measured cases."""
    global base
    base = module
    registered = dict(CASES)
    seed, _ = module.CASES["target_56x56"]
    registered["pf_target_56x56_chain"] = (seed, case_pf_target_56x56_chain)
    seed, _ = module.CASES["target_pw_64x160"]
    registered["pf_target_pw_64x160_chain"] = (seed, case_pf_target_pw_64x160_chain)
    for name in ("target_56x56", "target_pw_64x160"):
        seed, build = module.CASES[name]
        registered[name] = (seed, measure_reads(name, build))
    return registered
