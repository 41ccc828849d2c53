#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cmb_model import (  # noqa: E402
    ACT_NONE, ACT_RELU, ACT_RELU6, CHAN_EVT_RD, CHAN_EVT_WR, CHAN_WEIGHT, CTRL_ABORT, CTRL_CLEAR, CTRL_ENABLE,
    ERR_NONE, ID_VALUE, IRQ_ABORTED, IRQ_CMD, IRQ_ERROR, MAX_TILE_ROWS, MODE_CONV, MODE_FC, MODE_PW, MULTIPLIERS,
    NUM_PE, OP_BARRIER, OP_INTERRUPT, OP_LAYER, OP_MERGE, POOL_NONE, REG_CNT_LAYERS, REG_CNT_STALL_BLOCK, REG_CTRL,
    REG_ERR_ADDR_HI, REG_ERR_ADDR_LO, REG_ERR_CAUSE, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_LAST_TAG,
    REG_RING_BASE_HI, REG_RING_BASE_LO, REG_RING_HEAD, REG_RING_SIZE, REG_RING_TAIL, REG_STATUS, RESP_DECERR,
    RESP_SLVERR, STATUS_BUSY, STATUS_HALTED, Allocator, Block, Injection, Layer, LayerDesc, Memory, Merge, align16,
    ceil_div, command, conv_sums, fc_neuron_place, fc_weight_image, hex_lines, param_words, store_list,
)

BASE = 0x12_3400_0000
CANARY = 0xC5
DEFAULT_AXI = (4, 60, 2, 30, 20, 20, 20, 10, 10)


def conv_desc(*, in_w, in_h, in_c, out_c, tile_w, tile_h, ksize=3, stride=1, pad=1, carry=False, act=ACT_RELU,
              relu6_code=0, in_strip_w=None, in_band=None, in_join=1, in_slices=1, out_band=0, ibuf_banks_log2=1,
              pool=POOL_NONE, pool_avg=0):
    desc = LayerDesc(mode=MODE_CONV, ksize=ksize, stride2=int(stride == 2), pad=pad, carry=int(carry),
                     act=act, relu6_code=relu6_code, pool=pool, pool_avg=pool_avg,
                     in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c,
                     out_w=(in_w + 2 * pad - ksize) // stride + 1, out_h=(in_h + 2 * pad - ksize) // stride + 1,
                     tile_w=tile_w, tile_h=tile_h, in_join=in_join, in_slices=in_slices, out_band=out_band,
                     ibuf_bank=0, ibuf_banks_log2=ibuf_banks_log2, ring_bank=16, ring_banks_log2=3)
    desc.in_strip_w = in_strip_w if in_strip_w is not None else tile_w * stride // in_join
    desc.in_band = in_band if in_band is not None else max(desc.halo())
    return desc


def pw_desc(*, in_w, in_h, in_c, out_c, tile_w, tile_h, groups_e, groups_g, pe_filters, stride=1, carry=False,
            act=ACT_RELU, relu6_code=0, in_strip_w=None, in_band=0, in_join=1, in_slices=1, out_band=0,
            ibuf_banks_log2=1, pool=POOL_NONE, pool_avg=0, int4=0):
    desc = LayerDesc(mode=MODE_PW, ksize=1, stride2=int(stride == 2), pad=0, carry=int(carry), int4=int4,
                     act=act, relu6_code=relu6_code, pool=pool, pool_avg=pool_avg,
                     in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c,
                     out_w=(in_w - 1) // stride + 1, out_h=(in_h - 1) // stride + 1,
                     tile_w=tile_w, tile_h=tile_h, groups_e=groups_e, groups_g=groups_g, pe_filters=pe_filters,
                     in_band=in_band, in_join=in_join, in_slices=in_slices, out_band=out_band,
                     ibuf_bank=0, ibuf_banks_log2=ibuf_banks_log2, ring_bank=16, ring_banks_log2=3)
    desc.in_strip_w = in_strip_w if in_strip_w is not None else tile_w * stride // in_join
    return desc


def fc_desc(*, in_w, in_h, in_c, out_c, fc_inputs=None, in_strip_w=None, in_join=1, in_band=0, in_slices=1,
            act=ACT_RELU, relu6_code=0, ibuf_banks_log2=1):
    inputs = fc_inputs if fc_inputs is not None else in_w * in_h * in_c
    desc = LayerDesc(mode=MODE_FC, ksize=1, pad=0, act=act, relu6_code=relu6_code, in_w=in_w, in_h=in_h,
                     in_c=in_c, out_c=out_c, out_w=1, out_h=1, in_join=in_join, in_band=in_band,
                     in_slices=in_slices, ibuf_bank=0, ibuf_banks_log2=ibuf_banks_log2, ring_bank=16,
                     ring_banks_log2=3, fc_inputs=inputs, fc_ptr_base=0, fc_entry_base=ceil_div(inputs, 8))
    desc.in_strip_w = in_strip_w if in_strip_w is not None else ceil_div(in_w, in_join)
    return desc


def sparse_weights(rng, shape, density, low=-128, high=128):
    """Unstructured INT8 weights with no zero among the kept ones."""
    values = rng.integers(low, high - 1, size=shape)
    values = np.where(values >= 0, values + 1, values)
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def fc_params(rng, weights, inputs, fc_inputs, spread=40):
    """Per-neuron parameters scaled to the magnitude of each neuron's sum."""
    vector = np.zeros(fc_inputs, dtype=np.int64)
    flat = inputs.reshape(-1)[:fc_inputs]
    vector[:len(flat)] = flat
    deviation = np.sqrt((weights.astype(np.float64) ** 2) @ (vector.astype(np.float64) ** 2)) / 2 + 1.0
    shift = rng.integers(18, 27, size=weights.shape[0])
    mult = np.clip(np.round(np.ldexp(spread / deviation, shift)), 1, (1 << 31) - 1).astype(np.int64)
    bias = np.round(rng.normal(0, deviation / 4)).astype(np.int64)
    return bias, mult, shift.astype(np.int64)


def random_codes(rng, shape, density):
    values = rng.integers(1, 128, size=shape) * rng.choice([-1, 1], size=shape)
    return np.where(rng.random(shape) < density, values, 0).astype(np.int64)


def scaled_params(rng, sums, spread=40, shift_low=18, shift_high=26):
    """Per-channel bias, multiplier and shift that spread the outputs over the INT8 range."""
    channels = sums.shape[-1]
    deviation = sums.reshape(-1, channels).astype(np.float64).std(axis=0) + 1.0
    shift = rng.integers(shift_low, shift_high + 1, size=channels)
    mult = np.clip(np.round(np.ldexp(spread / deviation, shift)), 1, (1 << 31) - 1).astype(np.int64)
    bias = np.round(rng.normal(0, deviation / 4)).astype(np.int64)
    return bias, mult, shift.astype(np.int64)


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.initial = Memory()
        self.memory = Memory()
        self.block = Block(self.memory)
        self.alloc = Allocator(BASE)
        self.script = [f"name {name}"]
        self.files = {}
        self.later = None
        self.loads = 0
        self.tag = 0x100
        self.ring_base = None
        self.ring_size = 0
        self.next_slot = 0
        self.cycles = 20000
        self.compared = []
        self.axi = DEFAULT_AXI

    # DRAM
    def put(self, address, data):
        target = self.later if self.later is not None else self.initial
        target.write_fast(address, data)
        self.memory.write_fast(address, data)

    def take(self, size, align=16, gap=256):
        return self.alloc.take(size, align, gap)

    def fill(self, address, size, byte=CANARY, now=False):
        data = bytes([byte]) * size
        if now:
            self.script.append(f"fill {address:x} {size:x} {byte:x}")
            self.memory.write_fast(address, data)
        else:
            self.put(address, data)

    # EVENT LISTS
    def put_list(self, codes, layout, order=None):
        """Stores a tensor as an event list, as a producer layer would have."""
        if order is None:
            order = [(strip, slice_index, row) for strip in range(layout.strips)
                     for slice_index in range(layout.slices) for row in range(layout.rows)]
        probe = store_list(codes, layout, 0, 0, order)
        region = self.take(max(len(probe.region_bytes), 16))
        table = self.take(16 * layout.table_entries())
        stored = store_list(codes, layout, region, table, order)
        self.put(region, stored.region_bytes)
        self.put(table, stored.table_bytes)
        return stored

    # LAYERS
    def conv(self, *, in_w, in_h, in_c, out_c, tile_w, tile_h, ksize=3, stride=1, pad=1, carry=False,
             act=ACT_RELU, relu6_code=0, in_strip_w=None, in_band=None, in_join=1, in_slices=1,
             out_band=0, density=0.3, inputs=None, input_list=None, weights=None, params=None,
             ibuf_banks_log2=1, pool=POOL_NONE, pool_avg=0, region_bytes=None, region_slack=256,
             check=True, int4=0, **overrides):
        desc = conv_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                         ksize=ksize, stride=stride, pad=pad, carry=carry, act=act, relu6_code=relu6_code,
                         in_strip_w=in_strip_w, in_band=in_band, in_join=in_join, in_slices=in_slices,
                         out_band=out_band, ibuf_banks_log2=ibuf_banks_log2, pool=pool, pool_avg=pool_avg)
        desc.int4 = int4
        return self.place(desc, density=density, inputs=inputs, input_list=input_list, weights=weights,
                          params=params, region_bytes=region_bytes, region_slack=region_slack, check=check,
                          overrides=overrides)

    def pw(self, *, in_w, in_h, in_c, out_c, tile_w, tile_h, groups_e, groups_g, pe_filters, stride=1,
           carry=False, act=ACT_RELU, relu6_code=0, in_strip_w=None, in_band=0, in_join=1, in_slices=1,
           out_band=0, density=0.3, inputs=None, input_list=None, weights=None, params=None, ibuf_banks_log2=1,
           pool=POOL_NONE, pool_avg=0, int4=0, region_bytes=None, region_slack=256, check=True, **overrides):
        desc = pw_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                       groups_e=groups_e, groups_g=groups_g, pe_filters=pe_filters, stride=stride, carry=carry,
                       act=act, relu6_code=relu6_code, in_strip_w=in_strip_w, in_band=in_band, in_join=in_join,
                       in_slices=in_slices, out_band=out_band, ibuf_banks_log2=ibuf_banks_log2, pool=pool,
                       pool_avg=pool_avg, int4=int4)
        return self.place(desc, density=density, inputs=inputs, input_list=input_list, weights=weights,
                          params=params, region_bytes=region_bytes, region_slack=region_slack, check=check,
                          overrides=overrides)

    def fc(self, *, in_w, in_h, in_c, out_c, weights, fc_inputs=None, in_strip_w=None, in_join=1, in_band=0,
           in_slices=1, act=ACT_RELU, relu6_code=0, density=0.3, inputs=None, input_list=None, params=None,
           ibuf_banks_log2=1, params_first=False, region_slack=256, check=True, int4=0, **overrides):
        desc = fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, fc_inputs=fc_inputs, in_strip_w=in_strip_w,
                       in_join=in_join, in_band=in_band, in_slices=in_slices, act=act, relu6_code=relu6_code,
                       ibuf_banks_log2=ibuf_banks_log2)
        desc.int4 = int4
        if params_first:
            # Parameters at word 0 and the pointer words right after them.
            desc.param_base = 0
            desc.weight_base = param_words(desc)
            desc.fc_ptr_base = desc.weight_base
            desc.fc_entry_base = desc.weight_base + ceil_div(desc.fc_inputs, 8)
        return self.place(desc, density=density, inputs=inputs, input_list=input_list, weights=weights,
                          params=params, region_bytes=None, region_slack=region_slack, check=check,
                          overrides=overrides)

    def place(self, desc, *, density, inputs, input_list, weights, params, region_bytes, region_slack, check,
              overrides):
        """Puts a layer's input list, weights, parameters, output region and descriptor in DRAM."""
        in_h, in_w, in_c, out_c = desc.in_h, desc.in_w, desc.in_c, desc.out_c

        # inputs
        if input_list is not None:
            inputs = input_list.codes
            in_layout = input_list.layout
            if (in_layout.strip_w, in_layout.band, in_layout.slices) != (desc.in_strip_w, desc.in_band,
                                                                        desc.in_slices):
                raise ValueError("the layer does not describe the list it reads")
            desc.in_ptab = input_list.table
        else:
            if inputs is None:
                inputs = random_codes(self.rng, (in_h, in_w, in_c), density)
            in_layout = desc.input_layout()
            desc.in_ptab = self.put_list(inputs, in_layout).table

        # weights and parameters
        if weights is None:
            low, high = (-8, 8) if desc.int4 else (-128, 128)
            shape = (out_c, in_c, desc.ksize, desc.ksize)
            weights = self.rng.integers(low, high, size=shape).astype(np.int64)
        if params is None:
            if desc.mode == MODE_FC:
                params = fc_params(self.rng, weights, inputs, desc.fc_inputs)
            else:
                params = scaled_params(self.rng, conv_sums(inputs, weights, desc.stride, desc.pad))
        bias, mult, shift = (np.asarray(p, dtype=np.int64) for p in params)
        layer = Layer(desc, weights, bias, mult, shift)
        weight_image, desc.weight_words = layer.weight_image()
        param_image, desc.param_words = layer.param_image()
        if desc.mode != MODE_FC or desc.param_base == 0 and desc.weight_base == 0:
            desc.weight_base = 0
            desc.param_base = desc.weight_words
        desc.weight_addr = self.take(len(weight_image))
        self.put(desc.weight_addr, weight_image)
        desc.param_addr = self.take(len(param_image))
        self.put(desc.param_addr, param_image)

        # output region and table, filled with a canary so that a missing write shows
        codes = layer.evaluate(inputs)
        layout = desc.output_layout()
        used = len(store_list(codes, layout, 0, 0, desc.fire_order()).region_bytes)
        if region_bytes is None:
            desc.out_region_bytes = align16(used) + region_slack
        else:
            desc.out_region_bytes = region_bytes(used)
        desc.out_region = self.take(desc.out_region_bytes + region_slack)
        desc.out_ptab = self.take(16 * layout.table_entries())
        self.fill(desc.out_region, desc.out_region_bytes)
        self.fill(desc.out_ptab, 16 * layout.table_entries())

        for name, value in overrides.items():
            setattr(desc, name, value)
        if check and desc.check() != ERR_NONE:
            raise ValueError(f"{self.name}: descriptor fails check {desc.check():#x}")
        address = self.take(128)
        self.put(address, desc.pack())
        self.block.layers[address] = layer

        layer.address = address
        layer.inputs = inputs
        layer.codes = codes
        layer.layout = layout
        layer.table = desc.out_ptab
        layer.used = used
        self.script.append(f"window {desc.out_region:x} {desc.out_region + desc.out_region_bytes:x}")
        self.script.append(f"window {desc.out_ptab:x} {desc.out_ptab + 16 * layout.table_entries():x}")
        weight_beats = (len(weight_image) + len(param_image)) // 16
        self.cycles += 12 * layer.effectual_macs(inputs) // MULTIPLIERS + 4 * weight_beats + 2 * used + 40000
        return layer

    # RING
    def program(self, slots=16, irq_enable=7):
        self.ring_size = slots
        if self.ring_base is None:
            self.ring_base = self.take(16 * slots)
        self.write(REG_RING_BASE_LO, self.ring_base & 0xFFFFFFFF)
        self.write(REG_RING_BASE_HI, self.ring_base >> 32)
        self.write(REG_RING_SIZE, slots)
        self.write(REG_IRQ_ENABLE, irq_enable)
        self.write(REG_CTRL, CTRL_ENABLE)
        self.next_slot = 0

    def push(self, opcode, layer=None, tag=None):
        if tag is None:
            self.tag += 1
            tag = self.tag
        address = layer.address if layer is not None else 0
        self.put(self.ring_base + 16 * self.next_slot, command(opcode, tag, address))
        self.next_slot = (self.next_slot + 1) % self.ring_size
        return tag

    def go(self):
        if self.later is not None:
            self.loads += 1
            name = f"load{self.loads}.hex"
            self.files[name] = self.later.hex_text()
            self.script.append(f"load {name}")
            self.later = None
        self.write(REG_RING_HEAD, self.next_slot)

    def write_later(self):
        """Commands placed from here on are loaded by the testbench while the block runs."""
        self.later = Memory()

    def write(self, offset, value, applies=True):
        self.script.append(f"write {offset:03x} {value:x}")
        if applies:
            self.block.write(offset, value)

    # CHECKS
    def expect(self, offset, value, mask=0xFFFFFFFF, label="reg"):
        self.script.append(f"expect {offset:03x} {value & mask:x} {mask:x} {label}")

    def expect_state(self, label):
        b = self.block
        self.expect(REG_RING_TAIL, b.tail, 0xFFFF, f"{label}.RING_TAIL")
        self.expect(REG_LAST_TAG, b.last_tag, 0xFFFF, f"{label}.LAST_TAG")
        self.expect(REG_IRQ_STATUS, b.irq_status, 0x7, f"{label}.IRQ_STATUS")
        self.expect(REG_STATUS, b.status(), STATUS_HALTED, f"{label}.STATUS.HALTED")
        self.expect(REG_ERR_CAUSE, b.err_cause, label=f"{label}.ERR_CAUSE")
        if b.err_cause == 0 or not b.err_channel_known:
            self.expect(REG_ERR_ADDR_LO, 0, label=f"{label}.ERR_ADDR_LO")
            self.expect(REG_ERR_ADDR_HI, 0, 0xFF, f"{label}.ERR_ADDR_HI")
        else:
            self.script.append(f"expect_range {REG_ERR_ADDR_LO:03x} {b.err_low & 0xFFFFFFFF:x} "
                               f"{b.err_high & 0xFFFFFFFF:x} {label}.ERR_ADDR_LO")
            self.expect(REG_ERR_ADDR_HI, b.err_high >> 32, 0xFF, f"{label}.ERR_ADDR_HI")
        self.script.append(f"expect_irq {int(bool(b.irq_status & b.irq_enable))}")

    def wait_irq(self, label):
        result = self.block.run()
        if result not in ("interrupt", "error") and not self.block.irq_status & self.block.irq_enable:
            raise ValueError(f"{self.name}: the model raises no interrupt at {label}")
        self.script.append(f"wait_irq {self.cycles}")
        self.expect_state(label)
        return result

    def wait_idle(self, label):
        result = self.block.run()
        while result == "interrupt":
            result = self.block.run()
        if result != "idle":
            raise ValueError(f"{self.name}: the model is not idle at {label}")
        self.script.append(f"wait_idle {self.cycles}")
        self.expect(REG_STATUS, self.block.status(), STATUS_BUSY | STATUS_HALTED, f"{label}.STATUS")
        self.script.append("axi_idle")

    def acknowledge(self, bits):
        self.write(REG_IRQ_STATUS, bits)
        self.script.append(f"expect_irq {int(bool(self.block.irq_status & self.block.irq_enable))}")

    def clear(self):
        self.script.append("clear_inject")
        self.block.injections.clear()
        self.acknowledge(IRQ_ERROR)
        self.write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR)

    def inject(self, low, high, is_write, resp, channel):
        self.script.append(f"inject {low:x} {high:x} {int(is_write)} {resp}")
        self.block.injections.append(Injection(low, high, is_write, resp, channel))

    def counters(self, label, outcome, index=None, peak=None, layer=True):
        """Counter checks of the last completed layer or merge, with the windows its writes land in. With an
        index, the counters are those the testbench read back when that command of the ring completed."""
        desc = outcome.layer.desc
        slot = self.ring_base + 16 * outcome.slot
        if outcome.stored is not None:
            table = (outcome.stored.table, outcome.stored.table + len(outcome.stored.table_bytes))
        else:
            table = (desc.out_ptab, desc.out_ptab + 16 * ceil_div(desc.channels, 16))
        region = (desc.out_region, desc.out_region + desc.out_region_bytes)
        windows = " ".join(f"{low:x} {high:x}" for low, high in (region, table))
        # CNT_STALL_BLOCK stays zero unless the layer streams its weights.
        streamed = int(bool(getattr(desc, "blocks", 0)))
        fields = f"{outcome.macs} {outcome.events} {outcome.layers} {slot:x} {windows} {streamed}"
        if index is None:
            self.script.append(f"counters {label} {fields}")
        else:
            tenths = -1 if peak is None else round(10 * peak)
            self.script.append(f"counters_at {label} {index} {fields} {tenths} {int(layer)}")

    def utilization(self, label, outcome, target):
        self.script.append(f"utilization {label} {outcome.macs} {target}")

    def compare_layer(self, layer, label):
        """Expected output region and pointer table, as the final memory must hold them."""
        desc = layer.desc
        self.compared.append((layer, label))
        outcome = [o for o in self.block.outcomes if o.layer is layer and o.stored is not None][-1]
        tiles = outcome.stored.tiles
        entries = layer.layout.table_entries()
        region_map = [f"{address:x} {size:x} {strip:x} {slice_index:x} {row:x}"
                      for strip, slice_index, row, address, size in tiles if size]
        table_map = [f"{desc.out_ptab:x} 10 ffff ffff ffff"]
        for strip in range(layer.layout.strips):
            for slice_index in range(layer.layout.slices):
                for row in range(layer.layout.rows):
                    index = layer.layout.entry_index(strip, slice_index, row)
                    table_map.append(f"{desc.out_ptab + 16 * index:x} 10 {strip:x} {slice_index:x} {row:x}")
        table_map.append(f"{desc.out_ptab + 16 * (entries - 1):x} 10 ffff ffff ffff")
        for kind, base, size, mapping in (("region", desc.out_region, desc.out_region_bytes, region_map),
                                          ("table", desc.out_ptab, 16 * entries, table_map)):
            name = f"{label}_{kind}"
            self.files[f"{name}.hex"] = hex_lines(base, self.memory.read(base, size))
            self.files[f"{name}.map"] = "\n".join(mapping) + "\n"
            self.script.append(f"compare {name} {base:x} {size:x} {name}.hex {name}.map")

    # OUTPUT
    def write_files(self, directory):
        os.makedirs(directory, exist_ok=True)
        files = dict(self.files)
        files["dram.hex"] = self.initial.hex_text()
        axi = " ".join(str(v) for v in self.axi)
        # Every read must fall inside a region the case placed in DRAM.
        regions = [f"read_window {low:x} {high:x}" for low, high in self.alloc.regions]
        head = [self.script[0], f"watchdog {self.cycles * 2}", f"axi {axi}", "load dram.hex"] + regions
        files["case.txt"] = "\n".join(head + self.script[1:] + ["end"]) + "\n"
        for name, text in files.items():
            with open(os.path.join(directory, name), "w") as handle:
                handle.write(text)


class ListRef:
    """A layer's output list as the next layer reads it."""

    def __init__(self, layer):
        self.codes = layer.codes
        self.layout = layer.layout
        self.table = layer.table


def outcome_of(case, layer):
    return [o for o in case.block.outcomes if o.layer is layer][-1]


def single_layer(case, layer, label="layer"):
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq(f"{label}.irq")
    case.acknowledge(IRQ_CMD)
    case.wait_idle(f"{label}.idle")
    case.compare_layer(layer, label)
    case.counters(label, outcome_of(case, layer))


# CASES
def case_conv3x3_s1_p1_relu(case):
    layer = case.conv(in_w=16, in_h=16, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_RELU)
    single_layer(case, layer)


def case_conv3x3_s1_p0_relu6(case):
    layer = case.conv(in_w=14, in_h=14, in_c=24, out_c=48, tile_w=6, tile_h=3, pad=0, carry=False,
                      act=ACT_RELU6, relu6_code=48, density=0.4)
    single_layer(case, layer)


def case_conv3x3_s2_p1_carry(case):
    layer = case.conv(in_w=24, in_h=24, in_c=16, out_c=32, tile_w=12, tile_h=3, stride=2, pad=1, carry=True,
                      act=ACT_NONE, density=0.35)
    single_layer(case, layer)


def case_conv3x3_s2_p0_edges(case):
    # Column and row 15 reach no output under stride 2 without padding.
    inputs = random_codes(case.rng, (16, 16, 8), 0.25)
    inputs[15, :, :] = random_codes(case.rng, (16, 8), 0.8)
    inputs[:, 15, :] = random_codes(case.rng, (16, 8), 0.8)
    layer = case.conv(in_w=16, in_h=16, in_c=8, out_c=16, tile_w=4, tile_h=3, stride=2, pad=0, carry=False,
                      act=ACT_RELU, inputs=inputs)
    single_layer(case, layer)


def case_conv3x3_two_groups(case):
    layer = case.conv(in_w=20, in_h=12, in_c=16, out_c=128, tile_w=10, tile_h=3, carry=True, act=ACT_RELU,
                      out_band=1)
    single_layer(case, layer)


def case_conv3x3_two_slices(case):
    layer = case.conv(in_w=12, in_h=9, in_c=8, out_c=640, tile_w=6, tile_h=3, carry=False, act=ACT_NONE,
                      density=0.4)
    single_layer(case, layer)


def case_conv5x5_passes(case):
    layer = case.conv(in_w=16, in_h=12, in_c=8, out_c=40, ksize=5, pad=2, tile_w=16, tile_h=3, carry=False,
                      act=ACT_RELU)
    single_layer(case, layer)


def case_conv5x5_carry(case):
    layer = case.conv(in_w=16, in_h=14, in_c=8, out_c=32, ksize=5, pad=2, tile_w=16, tile_h=6, carry=True,
                      act=ACT_NONE)
    single_layer(case, layer)


def case_conv7x7_passes(case):
    layer = case.conv(in_w=12, in_h=10, in_c=4, out_c=16, ksize=7, pad=3, tile_w=12, tile_h=3, carry=False,
                      act=ACT_RELU)
    single_layer(case, layer)


def case_multistrip_bands(case):
    layer = case.conv(in_w=40, in_h=12, in_c=32, out_c=32, tile_w=10, tile_h=3, carry=True, act=ACT_RELU,
                      in_band=1, in_join=1, out_band=1, density=0.3)
    # The pad entries keep every table read inside the table, so the lines on
    # either side answer DECERR.
    table = layer.desc.in_ptab
    entries = layer.desc.input_layout().table_entries()
    case.inject(table - 16, table - 1, False, RESP_DECERR, CHAN_EVT_RD)
    case.inject(table + 16 * entries, table + 16 * entries + 15, False, RESP_DECERR, CHAN_EVT_RD)
    single_layer(case, layer)


def case_join2(case):
    layer = case.conv(in_w=32, in_h=9, in_c=16, out_c=16, tile_w=16, tile_h=3, carry=True, act=ACT_RELU,
                      in_strip_w=8, in_join=2, in_band=1, density=0.3)
    single_layer(case, layer)


def case_eventless_tile(case):
    # Input rows 4 to 6 belong to carry tile 1, so that tile loads no event.
    inputs = random_codes(case.rng, (12, 12, 16), 0.3)
    inputs[4:7, :, :] = 0
    weights = case.rng.integers(-128, 128, size=(16, 16, 3, 3)).astype(np.int64)
    bias = case.rng.integers(2000, 60000, size=16)
    mult = np.full(16, 1 << 12)
    shift = np.full(16, 20)
    layer = case.conv(in_w=12, in_h=12, in_c=16, out_c=16, tile_w=12, tile_h=3, carry=True, act=ACT_RELU,
                      inputs=inputs, weights=weights, params=(bias, mult, shift))
    single_layer(case, layer)


def case_forwarding_dense(case):
    # Channel 3 is dense, so consecutive events update overlapping windows.
    inputs = random_codes(case.rng, (12, 24, 8), 0.05)
    inputs[:, :, 3] = random_codes(case.rng, (12, 24), 1.0)
    inputs[2:5, 4:20, 5] = random_codes(case.rng, (3, 16), 1.0)
    layer = case.conv(in_w=24, in_h=12, in_c=8, out_c=16, tile_w=24, tile_h=3, carry=True, act=ACT_NONE,
                      inputs=inputs)
    single_layer(case, layer)


def case_padded_border(case):
    inputs = np.zeros((12, 12, 16), dtype=np.int64)
    border = random_codes(case.rng, (12, 12, 16), 0.7)
    inputs[0, :, :] = border[0]
    inputs[11, :, :] = border[11]
    inputs[:, 0, :] = border[:, 0]
    inputs[:, 11, :] = border[:, 11]
    layer = case.conv(in_w=12, in_h=12, in_c=16, out_c=16, tile_w=12, tile_h=3, carry=True, act=ACT_NONE,
                      inputs=inputs)
    single_layer(case, layer)


def case_zero_chain(case):
    """A layer whose output is all zero feeds an empty list into a second layer."""
    in_c, mid_c, out_c = 16, 16, 16
    bias = np.full(mid_c, -(1 << 28))
    first = case.conv(in_w=12, in_h=9, in_c=in_c, out_c=mid_c, tile_w=12, tile_h=3, carry=True, act=ACT_RELU,
                      params=(bias, np.full(mid_c, 1 << 10), np.full(mid_c, 16)), out_band=1)
    if np.count_nonzero(first.codes):
        raise ValueError("the first layer must give no output")
    bias2 = case.rng.integers(-30000, 60000, size=out_c)
    second = case.conv(in_w=12, in_h=9, in_c=mid_c, out_c=out_c, tile_w=12, tile_h=3, carry=True,
                       act=ACT_RELU, input_list=ListRef(first),
                       params=(bias2, np.full(out_c, 1 << 14), np.full(out_c, 20)))
    if not np.count_nonzero(second.codes):
        raise ValueError("the second layer must fire its biases")
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_LAYER, second)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("chain.irq")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("chain.idle")
    case.compare_layer(first, "first")
    case.compare_layer(second, "second")
    case.counters("second", outcome_of(case, second))


def case_requant_saturation(case):
    out_c = 32
    inputs = random_codes(case.rng, (9, 12, 16), 0.4)
    weights = case.rng.integers(-128, 128, size=(out_c, 16, 3, 3)).astype(np.int64)
    bias = case.rng.integers(-1000, 1000, size=out_c)
    mult = case.rng.integers(1 << 20, 1 << 30, size=out_c)
    shift = case.rng.integers(8, 20, size=out_c)
    # shift 0 and 63, and a bias that wraps the sum past 2^31
    mult[0], shift[0] = 1, 0
    mult[1], shift[1] = (1 << 31) - 1, 63
    mult[2], shift[2] = (1 << 31) - 1, 62
    bias[3] = (1 << 31) - 1 - 2000
    bias[4] = -(1 << 31) + 2000
    mult[5], shift[5] = 1, 1
    layer = case.conv(in_w=12, in_h=9, in_c=16, out_c=out_c, tile_w=12, tile_h=3, carry=True, act=ACT_NONE,
                      inputs=inputs, weights=weights, params=(bias, mult, shift))
    single_layer(case, layer)


def inject_input_read_error(case, layer, row=12):
    """SLVERR on the first packet beat of input row `row` (strip 0, slice 0) of the layer's list."""
    layout = layer.desc.input_layout()
    entry = case.memory.read(layer.desc.in_ptab + 16 * layout.entry_index(0, 0, row), 16)
    address = int.from_bytes(entry[0:8], "little")
    case.inject(address, address + 15, False, RESP_SLVERR, CHAN_EVT_RD)


def inject_output_write_error(case, layer):
    """DECERR on the first beat of the middle storage tile that the layer writes."""
    stored = store_list(layer.codes, layer.layout, layer.desc.out_region, 0, layer.desc.fire_order())
    written = [tile for tile in stored.tiles if tile[4]]
    address = written[len(written) // 2][3]
    case.inject(address, address + 15, True, RESP_DECERR, CHAN_EVT_WR)


def clear_after_error(case):
    """Wait for the error interrupt, let the AXI port drain, CLEAR, and wait for the ring to finish."""
    case.wait_irq("error")
    if not case.block.halted:
        raise ValueError(f"{case.name}: the injected error is never met")
    case.script.append("axi_idle")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def layer_error_then_clean(case, failing, clean):
    """The failing layer meets the injected error, and after CLEAR the clean one runs to the end."""
    case.program()
    case.push(OP_LAYER, failing)
    case.push(OP_LAYER, clean)
    case.push(OP_INTERRUPT)
    case.go()
    clear_after_error(case)
    case.compare_layer(clean, "clean")
    case.counters("clean", outcome_of(case, clean))


def dma_error_case(case, is_write):
    """A layer meets an AXI error mid-way. After CLEAR the same layer runs clean into its own region."""
    inputs = random_codes(case.rng, (24, 16, 16), 0.35)
    weights = case.rng.integers(-128, 128, size=(32, 16, 3, 3)).astype(np.int64)
    sums = conv_sums(inputs, weights, 1, 1)
    params = scaled_params(case.rng, sums)
    failing = case.conv(in_w=16, in_h=24, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_RELU,
                        inputs=inputs, weights=weights, params=params)
    clean = case.conv(in_w=16, in_h=24, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_RELU,
                      inputs=inputs, weights=weights, params=params)
    if is_write:
        inject_output_write_error(case, failing)
    else:
        inject_input_read_error(case, failing)
    layer_error_then_clean(case, failing, clean)


def case_dma_read_error(case):
    dma_error_case(case, False)


def case_dma_write_error(case):
    dma_error_case(case, True)


def error_then_interrupt(case, layer):
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("error")
    case.script.append("axi_idle")
    return case


def descriptor_error_case(case, layer):
    error_then_interrupt(case, layer)
    # The checks run before the layer reads anything but its descriptor.
    case.script.append("no_data_traffic")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_desc_error_carry(case):
    layer = case.conv(in_w=21, in_h=12, in_c=8, out_c=16, tile_w=21, tile_h=4, carry=True, check=False)
    descriptor_error_case(case, layer)


def case_desc_error_acc(case):
    layer = case.conv(in_w=84, in_h=6, in_c=8, out_c=128, tile_w=84, tile_h=3, carry=True, check=False,
                      density=0.1)
    descriptor_error_case(case, layer)


def case_desc_error_tile(case):
    layer = case.conv(in_w=128, in_h=6, in_c=8, out_c=16, tile_w=64, tile_h=1, stride=2, pad=1, carry=False,
                      check=False, density=0.05)
    descriptor_error_case(case, layer)


def case_desc_error_strip(case):
    # Strips of 2 columns with bands of 2 leave the right bands empty.
    layer = case.conv(in_w=20, in_h=6, in_c=8, out_c=16, tile_w=2, tile_h=3, carry=True, in_strip_w=2,
                      in_band=2, in_join=1, check=False, density=0.2)
    descriptor_error_case(case, layer)


def case_ibuf_overflow(case):
    # One bank per buffer holds 2,048 events and the first tile loads more.
    layer = case.conv(in_w=32, in_h=9, in_c=32, out_c=16, tile_w=32, tile_h=3, carry=True, density=0.7,
                      ibuf_banks_log2=0)
    if layer.max_tile_events(layer.inputs) <= 2048:
        raise ValueError("the tile must overflow its buffer")
    error_then_interrupt(case, layer)
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_out_overflow(case):
    layer = case.conv(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, density=0.4,
                      region_bytes=lambda used: align16(used // 2))
    error_then_interrupt(case, layer)
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_bad_opcode(case):
    case.program()
    case.push(OP_BARRIER)
    case.put(case.ring_base + 16, command(0x07, 0x0BAD))
    case.next_slot = 2
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("error")
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_barrier_wrap(case):
    """BARRIER and INTERRUPT, an INTERRUPT between layers, and a ring of 4 slots that wraps."""
    first = case.conv(in_w=12, in_h=9, in_c=16, out_c=16, tile_w=12, tile_h=3, carry=True)
    second = case.conv(in_w=12, in_h=9, in_c=16, out_c=32, tile_w=12, tile_h=3, carry=True, act=ACT_NONE)
    case.program(slots=4)
    case.push(OP_BARRIER)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("barrier")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("barrier.idle")

    case.write_later()
    case.push(OP_LAYER, first)
    case.push(OP_INTERRUPT)
    case.push(OP_LAYER, second)
    case.go()
    case.wait_irq("first")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("first.idle")
    case.compare_layer(first, "first")

    case.write_later()
    case.push(OP_BARRIER)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("wrap")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("wrap.idle")
    case.compare_layer(second, "second")


def case_interrupt_between(case):
    """The first INTERRUPT completes while the second layer is still to run."""
    first = case.conv(in_w=16, in_h=12, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True)
    second = case.conv(in_w=16, in_h=12, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_NONE)
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_INTERRUPT)
    case.push(OP_LAYER, second)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("first")
    case.acknowledge(IRQ_CMD)
    case.compare_layer(first, "first")
    case.wait_irq("second")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(second, "second")


def case_reset_mid_traffic(case):
    """Reset once while reads are outstanding and once while writes are, then run the layer again."""
    layer = case.conv(in_w=32, in_h=18, in_c=32, out_c=32, tile_w=32, tile_h=3, carry=True, density=0.4)
    desc = layer.desc
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    for reads, writes in ((4, 0), (0, 2)):
        case.script.append(f"wait_traffic {reads} {writes} {case.cycles}")
        case.script.append("reset 4")
        case.block.reset()
        # The first access follows in the first cycle after reset.
        case.expect(REG_ID, ID_VALUE, label="after_reset.ID")
        for offset, name in ((REG_CTRL, "CTRL"), (REG_STATUS, "STATUS"), (REG_RING_BASE_LO, "RING_BASE_LO"),
                             (REG_RING_BASE_HI, "RING_BASE_HI"), (REG_RING_SIZE, "RING_SIZE"),
                             (REG_RING_HEAD, "RING_HEAD"), (REG_RING_TAIL, "RING_TAIL"),
                             (REG_IRQ_STATUS, "IRQ_STATUS"), (REG_IRQ_ENABLE, "IRQ_ENABLE"),
                             (REG_ERR_CAUSE, "ERR_CAUSE"), (REG_LAST_TAG, "LAST_TAG"),
                             (REG_CNT_LAYERS, "CNT_LAYERS")):
            case.expect(offset, 0, label=f"after_reset.{name}")
        case.script.append("expect_irq 0")
        case.fill(desc.out_region, desc.out_region_bytes, now=True)
        case.fill(desc.out_ptab, 16 * layer.layout.table_entries(), now=True)
        case.program()
        case.next_slot = 2
        case.go()
    case.wait_irq("rerun")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "rerun")


def case_target_56x56(case):
    layer = case.conv(in_w=56, in_h=56, in_c=64, out_c=64, tile_w=56, tile_h=3, carry=True, act=ACT_RELU,
                      density=0.5, ibuf_banks_log2=2, in_band=1)
    case.axi = (150, 250, 50, 100, 5, 5, 5, 5, 5)
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    outcome = outcome_of(case, layer)
    case.utilization("target_56x56", outcome, 80)
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "target")
    case.counters("target", outcome)


def case_input_two_slices(case):
    # The list holds channels 0 to 23 and 24 to 47 as two slices, so channel block 0 is split between them.
    layer = case.conv(in_w=20, in_h=9, in_c=48, out_c=32, tile_w=10, tile_h=3, carry=True, in_slices=2,
                      in_band=1, density=0.3)
    single_layer(case, layer)


def case_wide_band_drop(case):
    # Bands of 3 columns against a halo of 1: the loader drops the band columns outside the frame.
    layer = case.conv(in_w=30, in_h=9, in_c=16, out_c=16, tile_w=10, tile_h=3, carry=True, in_band=3, out_band=3,
                      density=0.4)
    single_layer(case, layer)


def case_param_error(case):
    out_c = 16
    inputs = random_codes(case.rng, (9, 12, 8), 0.3)
    weights = case.rng.integers(-128, 128, size=(out_c, 8, 3, 3)).astype(np.int64)
    bias, mult, shift = scaled_params(case.rng, conv_sums(inputs, weights, 1, 1))
    mult[5] = 0
    mult[11] = -3
    layer = case.conv(in_w=12, in_h=9, in_c=8, out_c=out_c, tile_w=12, tile_h=3, carry=True, inputs=inputs,
                      weights=weights, params=(bias, mult, shift))
    error_then_interrupt(case, layer)
    case.clear()
    case.wait_irq("after_clear")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def abort_and_acknowledge(case):
    """ABORT, then check that the block stopped, disabled and idle, with nothing left on AXI."""
    case.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT)
    case.wait_irq("abort")
    case.script.append("axi_idle")
    case.expect(REG_CTRL, 0, 7, "abort.CTRL")
    case.expect(REG_STATUS, 0, 7, "abort.STATUS")
    case.acknowledge(IRQ_ABORTED)


def enable_and_run(case, layers, writes_idle=False):
    """Enable again and run the layers and merges up to an INTERRUPT."""
    case.write(REG_CTRL, CTRL_ENABLE)
    case.write_later()
    for layer in layers:
        case.push(OP_MERGE if isinstance(layer, Merge) else OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("clean")
    if writes_idle:
        case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")


def case_abort_mid_layer(case):
    """ABORT while the layer writes its output, then a clean layer after enabling again."""
    aborted = case.conv(in_w=32, in_h=18, in_c=32, out_c=32, tile_w=32, tile_h=3, carry=True, density=0.4)
    clean = case.conv(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_NONE)
    case.program()
    case.push(OP_LAYER, aborted)
    case.push(OP_INTERRUPT)
    case.go()
    case.script.append(f"wait_traffic 0 1 {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "before_abort.STATUS.BUSY")
    abort_and_acknowledge(case)
    enable_and_run(case, [clean])
    case.compare_layer(clean, "clean")


def case_abort_halted(case):
    """ABORT while the ring is halted on a SLVERR of the weights. HALTED clears and ERR_CAUSE and ERR_ADDR keep
    the error, then a clean layer runs after enabling again."""
    failing = case.conv(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True)
    clean = case.conv(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True, act=ACT_NONE)
    low = failing.desc.weight_addr + 32
    case.inject(low, low + 15, False, RESP_SLVERR, CHAN_WEIGHT)
    error_then_interrupt(case, failing)
    if not case.block.halted:
        raise ValueError(f"{case.name}: the injected error is never met")
    case.script.append("clear_inject")
    case.block.injections.clear()
    case.acknowledge(IRQ_ERROR)
    abort_and_acknowledge(case)
    enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(clean, "clean")
    case.counters("clean", outcome_of(case, clean))


def case_abort_idle(case):
    """ABORT with the ring empty after a layer and its interrupt, then a clean layer after enabling again."""
    first = case.conv(in_w=16, in_h=9, in_c=16, out_c=32, tile_w=16, tile_h=3, carry=True)
    clean = case.conv(in_w=12, in_h=9, in_c=8, out_c=48, tile_w=12, tile_h=3, carry=True, act=ACT_NONE)
    case.program()
    case.push(OP_LAYER, first)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("first")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("first_idle")
    abort_and_acknowledge(case)
    enable_and_run(case, [clean], writes_idle=True)
    case.compare_layer(first, "first")
    case.compare_layer(clean, "clean")
    case.counters("clean", outcome_of(case, clean))


def case_registers(case):
    """Register access rules of the interface specification."""
    s = case.script
    case.expect(REG_ID, ID_VALUE, label="ID")
    for offset in (0x03C, 0x068, 0x100, 0xFFC):
        s.append(f"expect_slverr {offset:03x} 0")
        s.append(f"expect_slverr {offset:03x} 1")
    case.write(REG_ID, 0x12345678, applies=False)
    case.expect(REG_ID, ID_VALUE, label="ID.after_write")
    case.write(REG_RING_TAIL, 5, applies=False)
    case.expect(REG_RING_TAIL, 0, label="RING_TAIL.after_write")
    case.expect(REG_CNT_STALL_BLOCK, 0, label="CNT_STALL_BLOCK")
    case.write(REG_CNT_STALL_BLOCK, 0xFFFFFFFF, applies=False)
    case.expect(REG_CNT_STALL_BLOCK, 0, label="CNT_STALL_BLOCK.after_write")
    s.append(f"write_strb {REG_RING_SIZE:03x} 1234 1")
    case.expect(REG_RING_SIZE, 0x34, 0xFFFF, "RING_SIZE.byte0")
    s.append(f"write_strb {REG_RING_SIZE:03x} ab00 2")
    case.expect(REG_RING_SIZE, 0xAB34, 0xFFFF, "RING_SIZE.byte1")
    case.write(REG_RING_SIZE, 8)
    case.write(REG_RING_BASE_LO, 0x1234567F)
    case.expect(REG_RING_BASE_LO, 0x12345670, label="RING_BASE_LO")
    case.write(REG_RING_BASE_HI, 0xAB)
    case.expect(REG_RING_BASE_HI, 0xAB, 0xFF, "RING_BASE_HI")
    case.write(REG_RING_HEAD, 9)
    case.expect(REG_RING_HEAD, 0, 0xFFFF, "RING_HEAD.over_size")
    case.write(REG_RING_HEAD, 7)
    case.expect(REG_RING_HEAD, 7, 0xFFFF, "RING_HEAD")
    case.write(REG_RING_BASE_LO, 0x100)
    case.expect(REG_RING_HEAD, 0, 0xFFFF, "RING_HEAD.after_base")
    case.expect(REG_RING_TAIL, 0, 0xFFFF, "RING_TAIL.after_base")
    case.write(REG_IRQ_ENABLE, 5)
    case.expect(REG_IRQ_ENABLE, 5, 7, "IRQ_ENABLE")

    # A disabled ring fetches nothing.
    layer = case.conv(in_w=16, in_h=9, in_c=16, out_c=16, tile_w=16, tile_h=3, carry=True)
    case.program(irq_enable=0)
    case.write(REG_CTRL, 0)
    case.push(OP_BARRIER)
    case.push(OP_INTERRUPT)
    case.go()
    s.append("wait_cycles 400")
    case.expect(REG_RING_TAIL, 0, 0xFFFF, "disabled.RING_TAIL")
    case.expect(REG_STATUS, 0, 1, "disabled.STATUS.BUSY")
    s.append("axi_idle")

    # An interrupt with its enable clear sets the status bit only.
    case.write(REG_CTRL, CTRL_ENABLE)
    case.expect(REG_CTRL, CTRL_ENABLE, 7, "CTRL")
    case.wait_idle("masked")
    case.expect(REG_IRQ_STATUS, IRQ_CMD, 7, "masked.IRQ_STATUS")
    s.append("expect_irq 0")
    case.write(REG_IRQ_ENABLE, IRQ_CMD)
    s.append("expect_irq 1")
    case.acknowledge(IRQ_CMD)

    # Ring registers hold while busy.
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    s.append(f"wait_traffic 1 0 {case.cycles}")
    case.expect(REG_STATUS, 1, 1, "busy.STATUS.BUSY")
    case.write(REG_RING_SIZE, 5, applies=False)
    case.write(REG_RING_BASE_LO, 0x200, applies=False)
    case.expect(REG_RING_SIZE, case.ring_size, 0xFFFF, "busy.RING_SIZE")
    case.expect(REG_RING_BASE_LO, case.ring_base & 0xFFFFFFFF, label="busy.RING_BASE_LO")
    case.wait_irq("layer")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "layer")


def case_random_conv(case):
    """A random legal CONV layer: kernel, stride, padding, tiling, strips, bands and channels."""
    rng = case.rng
    while True:
        ksize = int(rng.choice([3, 3, 3, 5, 7]))
        stride = int(rng.choice([1, 2]))
        pad = int(rng.integers(0, ksize // 2 + 1))
        out_c = int(rng.choice([4, 16, 40, 64, 100, 128, 192]))
        out_w = int(rng.integers(3, 40))
        out_h = int(rng.integers(3, 20))
        in_w = (out_w - 1) * stride + ksize - 2 * pad + int(rng.integers(0, stride))
        in_h = (out_h - 1) * stride + ksize - 2 * pad + int(rng.integers(0, stride))
        if min(in_w, in_h) < 1:
            continue
        groups = min(9, ceil_div(out_c, 64))
        passes = ceil_div(ksize, 3) ** 2
        in_c = int(rng.integers(1, min(48, (256 - groups) // (groups * passes)) + 1))
        carry = bool(rng.random() < 0.5)
        tile_h = 3 * int(rng.integers(1, 3)) if carry else int(rng.integers(1, 7))
        if carry and tile_h < ksize - 1:
            tile_h = 6
        rows = ceil_div(tile_h, 3)
        widest = min(3 * (28 // (groups * rows)), (128 - ksize) // stride + 1)
        if widest < 1:
            continue
        tile_w = int(rng.integers(1, min(widest, out_w) + 1))
        in_join = int(rng.choice([1, 2])) if tile_w * stride % 2 == 0 else 1
        halo = max(pad, ksize - stride - pad, 0)
        in_band = min(3, halo + int(rng.integers(0, 2)))
        act = int(rng.integers(0, 3))
        relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
        desc = conv_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h, ksize=ksize,
                         stride=stride, pad=pad, carry=carry, act=act, relu6_code=relu6_code, in_join=in_join,
                         in_band=in_band, out_band=int(rng.integers(0, 4)), ibuf_banks_log2=2)
        desc.weight_words = groups * passes * in_c
        desc.param_base = desc.weight_words
        desc.param_words = groups
        if desc.check() == ERR_NONE:
            break
    # Keep the densest input tile well inside its buffer.
    frames = [(min(bottom, in_h - 1) - max(top, 0) + 1) * (min(right, in_w - 1) - max(left, 0) + 1)
              for top, bottom in (desc.input_rows(t) for t in range(desc.tiles))
              for left, right in (desc.input_cols(j) for j in range(desc.strips))]
    density = min(float(rng.uniform(0.05, 0.5)), 0.7 * desc.ibuf_events() / (max(frames) * in_c))
    layer = case.conv(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h, ksize=ksize,
                      stride=stride, pad=pad, carry=carry, act=act, relu6_code=relu6_code, in_join=in_join,
                      in_band=in_band, out_band=desc.out_band, ibuf_banks_log2=2, density=density)
    case.script.append(f"note K {ksize} S {stride} pad {pad} in {in_w}x{in_h}x{in_c} out_c {out_c} "
                       f"tile {tile_w}x{tile_h} carry {int(carry)} join {in_join} band {in_band} "
                       f"out_band {desc.out_band} act {act} density {density:.2f}")
    single_layer(case, layer)


# PW LAYERS
def pw_case(case, **settings):
    layer = case.pw(**settings)
    single_layer(case, layer)


def case_pw_s1(case):
    pw_case(case, in_w=16, in_h=12, in_c=24, out_c=48, tile_w=8, tile_h=6, groups_e=2, groups_g=8, pe_filters=6)


def case_pw_s2(case):
    # Odd rows and columns reach no output and are dropped before issue.
    pw_case(case, in_w=17, in_h=13, in_c=16, out_c=40, tile_w=5, tile_h=4, stride=2, groups_e=2, groups_g=5,
            pe_filters=8, act=ACT_NONE, density=0.35)


def case_pw_e1_g16(case):
    pw_case(case, in_w=14, in_h=8, in_c=20, out_c=48, tile_w=7, tile_h=4, groups_e=1, groups_g=16, pe_filters=3)


def case_pw_e1_g3(case):
    pw_case(case, in_w=10, in_h=6, in_c=32, out_c=100, tile_w=5, tile_h=5, groups_e=1, groups_g=3, pe_filters=36,
            act=ACT_NONE)


def case_pw_e2_g7(case):
    pw_case(case, in_w=12, in_h=10, in_c=16, out_c=35, tile_w=6, tile_h=8, groups_e=2, groups_g=7, pe_filters=5,
            act=ACT_RELU6, relu6_code=60)


def case_pw_e3_g5(case):
    pw_case(case, in_w=14, in_h=12, in_c=32, out_c=160, tile_w=14, tile_h=6, groups_e=3, groups_g=5,
            pe_filters=32, carry=True, density=0.5)


def case_pw_e3_g2(case):
    pw_case(case, in_w=9, in_h=9, in_c=12, out_c=33, tile_w=9, tile_h=9, groups_e=3, groups_g=2, pe_filters=20,
            act=ACT_NONE)


def case_pw_e4_g4(case):
    pw_case(case, in_w=16, in_h=7, in_c=24, out_c=64, tile_w=16, tile_h=7, groups_e=4, groups_g=4,
            pe_filters=16, density=0.4)


def case_pw_e4_g1(case):
    pw_case(case, in_w=10, in_h=10, in_c=8, out_c=30, tile_w=10, tile_h=10, groups_e=4, groups_g=1,
            pe_filters=36, density=0.5)


def case_pw_slices(case):
    # Slices of 30 channels, the last one holding 10, with pe_filters not a multiple of 4.
    pw_case(case, in_w=10, in_h=8, in_c=16, out_c=100, tile_w=10, tile_h=5, groups_e=2, groups_g=3,
            pe_filters=10, out_band=1, act=ACT_NONE)


def case_pw_wide_1280(case):
    pw_case(case, in_w=6, in_h=4, in_c=32, out_c=1280, tile_w=6, tile_h=4, groups_e=1, groups_g=16,
            pe_filters=36, density=0.4)


def case_random_pw(case):
    """A random legal PW layer: stride, groups, filters per PE, slices, tiling, strips and INT4."""
    rng = case.rng
    while True:
        stride = int(rng.choice([1, 2]))
        groups_e = int(rng.integers(1, 5))
        groups_g = int(rng.integers(1, NUM_PE // groups_e + 1))
        pe_filters = int(rng.integers(1, 37))
        slice_channels = groups_g * pe_filters
        out_c = int(rng.integers(1, min(8 * slice_channels, 400) + 1))
        slices = ceil_div(out_c, slice_channels)
        int4 = int(rng.random() < 0.3)
        widest_c = (256 // slices - 9) * (2 if int4 else 1)
        if widest_c < 1:
            continue
        in_c = int(rng.integers(1, min(64, widest_c) + 1))
        out_w = int(rng.integers(1, 25))
        out_h = int(rng.integers(1, 17))
        in_w = (out_w - 1) * stride + 1 + int(rng.integers(0, stride))
        in_h = (out_h - 1) * stride + 1 + int(rng.integers(0, stride))
        tile_w = int(rng.integers(1, min(out_w, 28 * groups_e) + 1))
        tile_h = int(rng.integers(1, min(out_h, 28 * groups_e // tile_w, MAX_TILE_ROWS) + 1))
        carry = slices == 1 and tile_h % 3 == 0 and bool(rng.random() < 0.5)
        in_join = int(rng.choice([1, 2])) if tile_w * stride % 2 == 0 else 1
        in_band = int(rng.integers(0, 2))
        in_slices = 2 if in_c >= 2 and rng.random() < 0.3 else 1
        out_band = int(rng.integers(0, 2))
        act = int(rng.integers(0, 3))
        relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
        settings = dict(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, tile_w=tile_w, tile_h=tile_h,
                        groups_e=groups_e, groups_g=groups_g, pe_filters=pe_filters, stride=stride, carry=carry,
                        act=act, relu6_code=relu6_code, in_join=in_join, in_band=in_band, in_slices=in_slices,
                        out_band=out_band, ibuf_banks_log2=2, int4=int4)
        desc = pw_desc(**settings)
        desc.weight_words = slices * (ceil_div(in_c, 2) if int4 else in_c)
        desc.param_base = desc.weight_words
        desc.param_words = 9 * slices
        if desc.check() == ERR_NONE:
            break
    density = float(rng.uniform(0.05, 0.5))
    case.script.append(f"note PW S {stride} E {groups_e} G {groups_g} F {pe_filters} in {in_w}x{in_h}x{in_c} "
                       f"out_c {out_c} tile {tile_w}x{tile_h} carry {int(carry)} join {in_join} band {in_band} "
                       f"in_slices {in_slices} out_band {out_band} int4 {int4} act {act} density {density:.2f}")
    pw_case(case, density=density, **settings)


# FC LAYERS
def pe_neurons(out_c, pe):
    return [n for n in range(out_c) if fc_neuron_place(n)[0] == pe]


def case_fc_unequal(case):
    """PE 7 holds two entry words per input and the others almost none, so its queue drains long after the last
    event has been dispatched."""
    in_w, in_h, in_c, out_c = 4, 4, 6, 576
    weights = sparse_weights(case.rng, (out_c, in_w * in_h * in_c), 0.02)
    busy = pe_neurons(out_c, 7)
    weights[busy, :] = sparse_weights(case.rng, (len(busy), in_w * in_h * in_c), 1.0)
    layer = case.fc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, weights=weights, density=0.6, act=ACT_NONE)
    single_layer(case, layer)


def case_fc_scales(case):
    """Odd neurons have ten times the multiplier of even ones, so a slot read for the wrong neuron shows."""
    in_w, in_h, in_c, out_c = 8, 2, 8, 200
    inputs = random_codes(case.rng, (in_h, in_w, in_c), 0.4)
    weights = sparse_weights(case.rng, (out_c, in_w * in_h * in_c), 0.3)
    sums = weights @ inputs.reshape(-1)
    shift = np.full(out_c, 24)
    mult = np.full(out_c, int(round(2**24 * 12 / max(1, np.abs(sums).max()))))
    mult[1::2] *= 10
    bias = case.rng.integers(-200, 200, size=out_c)
    layer = case.fc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, weights=weights, inputs=inputs,
                    params=(bias, mult, shift), act=ACT_NONE)
    single_layer(case, layer)


def case_fc_chan_major(case):
    """Channel-major output of a fully connected layer: one packet per neuron."""
    in_w, in_h, in_c, out_c = 4, 3, 8, 300
    weights = sparse_weights(case.rng, (out_c, in_w * in_h * in_c), 0.3)
    # The region is sized for row-major packets, and channel-major packets hold one channel each.
    layer = case.fc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, weights=weights, density=0.5, act=ACT_RELU,
                    region_slack=8192, chan_major=1)
    single_layer(case, layer)


def random_fc_layer(rng, limits, draw_weights, int4=0, act=None, chan_major=0):
    """Draws a random legal FC layer: list strips, bands and slices, fc_inputs below or above the list size, and
    parameters ahead of the pointer words or after the entries. limits bounds in_h, in_w, in_c and out_c from above,
    and draw_weights returns None to draw the layer again. The activation is drawn too unless it is given."""
    chosen = act
    max_h, max_w, max_c, max_out = limits
    while True:
        in_h = int(rng.integers(1, max_h))
        in_w = int(rng.integers(1, max_w))
        in_c = int(rng.integers(1, max_c))
        in_join = int(rng.integers(1, 4))
        in_strip_w = ceil_div(in_w, in_join)
        in_join = ceil_div(in_w, in_strip_w)
        in_band = int(rng.integers(0, min(3, in_strip_w // 2) + 1)) if in_join > 1 else int(rng.integers(0, 2))
        in_slices = 2 if in_c % 2 == 0 and rng.random() < 0.4 else 1
        size = in_w * in_h * in_c
        fc_inputs = int(rng.choice([size, size, max(1, size - int(rng.integers(1, 20))), size + 7]))
        out_c = int(rng.integers(1, max_out))
        act = int(rng.integers(0, 3)) if chosen is None else chosen
        relu6_code = int(rng.integers(1, 128)) if act == ACT_RELU6 else 0
        params_first = bool(rng.random() < 0.5)
        weights = draw_weights(rng, (out_c, fc_inputs))
        if weights is None:
            continue
        settings = dict(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, fc_inputs=fc_inputs, in_strip_w=in_strip_w,
                        in_join=in_join, in_band=in_band, in_slices=in_slices, act=act, relu6_code=relu6_code)
        desc = fc_desc(**settings)
        desc.int4 = int4
        desc.chan_major = chan_major
        if params_first:
            desc.weight_base = desc.fc_ptr_base = param_words(desc)
            desc.fc_entry_base = desc.weight_base + ceil_div(fc_inputs, 8)
        try:
            desc.weight_words = fc_weight_image(desc, weights)[1]
        except ValueError:
            continue
        desc.param_words = param_words(desc)
        if not params_first:
            desc.param_base = desc.weight_words
        if desc.check() == ERR_NONE:
            return settings, weights, params_first


# (act, chan_major) of every FC combination of one weight width
FC_SETTINGS = [(act, chan_major) for act in (ACT_NONE, ACT_RELU, ACT_RELU6) for chan_major in (0, 1)]


def fc_note(kind, settings, chan_major, params_first, density):
    return (f"note {kind} in {settings['in_w']}x{settings['in_h']}x{settings['in_c']} "
            f"strips {settings['in_join']} of {settings['in_strip_w']} band {settings['in_band']} "
            f"slices {settings['in_slices']} fc_inputs {settings['fc_inputs']} "
            f"out_c {settings['out_c']} act {settings['act']} chan_major {chan_major} "
            f"params_first {int(params_first)} density {density:.2f}")


def fc_region_slack(out_c, chan_major):
    """Region slack past the row-major size, which a channel-major list of one packet per neuron needs."""
    return 16 * out_c + 256 if chan_major else 256


def case_random_fc(case, hand):
    """Random legal FC layers in one ring, whose activation and output order are this case's hand of their
    combinations."""
    rng = case.rng
    layers = []
    for act, chan_major in gen_cases_more.dealt(FC_SETTINGS, hand, FC_HANDS):
        settings, weights, params_first = random_fc_layer(
            rng, (7, 25, 13, 700), lambda rng, shape: sparse_weights(rng, shape, float(rng.uniform(0.02, 0.3))),
            act=act, chan_major=chan_major)
        density = float(rng.uniform(0.05, 0.6))
        case.script.append(fc_note("FC", settings, chan_major, params_first, density))
        layers.append(case.fc(weights=weights, params_first=params_first, density=density, chan_major=chan_major,
                              region_slack=fc_region_slack(settings["out_c"], chan_major), **settings))
    gen_cases_more.run_ring(case, layers, "layer")


# INT4 WEIGHTS
def int4_weights(rng, shape):
    weights = rng.integers(-8, 8, size=shape).astype(np.int64)
    weights.reshape(-1)[::7] = -8
    return weights


def saturating_params(rng, sums):
    """Scaled parameters with a third of the channels pushed into saturation both ways."""
    bias, mult, shift = scaled_params(rng, sums)
    mult[::3] = np.minimum(mult[::3] * 64, (1 << 31) - 1)
    mult[1], shift[1] = (1 << 31) - 1, 0
    return bias, mult, shift


def case_int4_conv(case):
    # An odd in_c leaves the upper half of the last channel word empty.
    in_c, out_c = 7, 70
    inputs = random_codes(case.rng, (9, 12, in_c), 0.4)
    inputs.reshape(-1)[::11] = -128
    weights = int4_weights(case.rng, (out_c, in_c, 3, 3))
    params = saturating_params(case.rng, conv_sums(inputs, weights, 1, 1))
    layer = case.conv(in_w=12, in_h=9, in_c=in_c, out_c=out_c, tile_w=12, tile_h=3, carry=True, act=ACT_NONE,
                      int4=1, inputs=inputs, weights=weights, params=params)
    single_layer(case, layer)


def case_int4_pw(case):
    in_c, out_c = 13, 48
    inputs = random_codes(case.rng, (10, 16, in_c), 0.4)
    inputs.reshape(-1)[::13] = -128
    weights = int4_weights(case.rng, (out_c, in_c, 1, 1))
    params = saturating_params(case.rng, conv_sums(inputs, weights, 1, 0))
    layer = case.pw(in_w=16, in_h=10, in_c=in_c, out_c=out_c, tile_w=8, tile_h=5, groups_e=2, groups_g=4,
                    pe_filters=6, act=ACT_NONE, int4=1, inputs=inputs, weights=weights, params=params)
    single_layer(case, layer)


def case_int4_pw_s2(case):
    in_c, out_c = 20, 72
    weights = int4_weights(case.rng, (out_c, in_c, 1, 1))
    layer = case.pw(in_w=15, in_h=11, in_c=in_c, out_c=out_c, tile_w=8, tile_h=3, stride=2, groups_e=3,
                    groups_g=3, pe_filters=24, int4=1, weights=weights, density=0.4)
    single_layer(case, layer)


# PW SEQUENCING AND ERRORS
def case_pw_dma_error(case):
    """A PW layer meets SLVERR on an input read mid-layer. After CLEAR the same layer runs clean."""
    inputs = random_codes(case.rng, (24, 16, 32), 0.35)
    weights = case.rng.integers(-128, 128, size=(80, 32, 1, 1)).astype(np.int64)
    params = scaled_params(case.rng, conv_sums(inputs, weights, 1, 0))
    settings = dict(in_w=16, in_h=24, in_c=32, out_c=80, tile_w=16, tile_h=3, groups_e=3, groups_g=5,
                    pe_filters=16, inputs=inputs, weights=weights, params=params)
    failing = case.pw(**settings)
    clean = case.pw(**settings)
    inject_input_read_error(case, failing)
    layer_error_then_clean(case, failing, clean)


def case_pw_reset_mid_traffic(case):
    """Reset while a PW layer has reads outstanding and again while it writes, then run it to the end."""
    layer = case.pw(in_w=32, in_h=18, in_c=32, out_c=96, tile_w=16, tile_h=3, groups_e=3, groups_g=4,
                    pe_filters=8, density=0.4)
    desc = layer.desc
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    for reads, writes in ((4, 0), (0, 2)):
        case.script.append(f"wait_traffic {reads} {writes} {case.cycles}")
        case.script.append("reset 4")
        case.block.reset()
        case.expect(REG_ID, ID_VALUE, label="after_reset.ID")
        for offset, name in ((REG_STATUS, "STATUS"), (REG_RING_TAIL, "RING_TAIL"), (REG_CNT_LAYERS, "CNT_LAYERS")):
            case.expect(offset, 0, label=f"after_reset.{name}")
        case.script.append("expect_irq 0")
        case.fill(desc.out_region, desc.out_region_bytes, now=True)
        case.fill(desc.out_ptab, 16 * layer.layout.table_entries(), now=True)
        case.program()
        case.next_slot = 2
        case.go()
    case.wait_irq("rerun")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "rerun")
    case.counters("rerun", outcome_of(case, layer))


def case_conv_then_pw(case):
    """CONV, then a PW layer on its output in the other weight sub-bank, then a PW layer back in the first
    sub-bank, with no barrier between them."""
    conv = case.conv(in_w=16, in_h=12, in_c=16, out_c=48, tile_w=16, tile_h=3, carry=True, act=ACT_RELU)
    first = case.pw(in_w=16, in_h=12, in_c=48, out_c=64, tile_w=16, tile_h=3, groups_e=2, groups_g=8,
                    pe_filters=4, input_list=ListRef(conv), weight_sub=1, act=ACT_NONE)
    second = case.pw(in_w=10, in_h=8, in_c=24, out_c=40, tile_w=10, tile_h=4, groups_e=4, groups_g=4,
                     pe_filters=10, weight_sub=0)
    case.program()
    for layer in (conv, first, second):
        case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("chain.irq")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("chain.idle")
    case.compare_layer(conv, "conv")
    case.compare_layer(first, "first")
    case.compare_layer(second, "second")
    case.counters("second", outcome_of(case, second))


def case_desc_error_pw_groups(case):
    layer = case.pw(in_w=12, in_h=6, in_c=8, out_c=36, tile_w=12, tile_h=6, groups_e=3, groups_g=6, pe_filters=2,
                    check=False)
    descriptor_error_case(case, layer)


def case_desc_error_pw_acc(case):
    # 32 positions in one group against 28 words a half.
    layer = case.pw(in_w=8, in_h=8, in_c=8, out_c=32, tile_w=8, tile_h=4, groups_e=1, groups_g=16, pe_filters=2,
                    check=False)
    descriptor_error_case(case, layer)


def case_desc_error_fc_int4(case):
    # INT4 is legal in FC mode, but dense input is not.
    weights = int4_weights(case.rng, (40, 48))
    layer = case.fc(in_w=4, in_h=2, in_c=6, out_c=40, weights=weights, check=False, int4=1, in_dense=1,
                    dense_row_stride=64, dense_pixel_bytes=8)
    descriptor_error_case(case, layer)


def case_desc_error_fc_pointers(case):
    # 12 pointer words from word 250 pass the end of the sub-bank.
    weights = sparse_weights(case.rng, (40, 96), 0.2)
    layer = case.fc(in_w=8, in_h=2, in_c=6, out_c=40, weights=weights, check=False, fc_ptr_base=250)
    descriptor_error_case(case, layer)


def target_pw_layer(case, **overrides):
    # Two strips of 28 columns and tiles of 3 rows fill the accumulator with 84 positions in 38 work units, and
    # the last tile of each strip has 2 rows, so the layer ends on a short work unit. Strips of 14 columns and
    # tiles of 6 rows would end on a third of a unit but take 40 units and twice the storage tiles, which cost
    # more than the shorter last fire saves.
    layer = case.pw(in_w=56, in_h=56, in_c=64, out_c=160, tile_w=28, tile_h=3, groups_e=3, groups_g=5,
                    pe_filters=32, act=ACT_RELU, density=0.5, ibuf_banks_log2=2, **overrides)
    desc = layer.desc
    last_rows = desc.out_h - (desc.tiles - 1) * desc.tile_h
    last_cols = desc.out_w - (desc.strips - 1) * desc.tile_w
    if last_rows * last_cols >= desc.tile_h * desc.tile_w:
        raise ValueError(f"{case.name}: the last work unit is a full one")
    return layer


def case_target_pw_64x160(case):
    layer = target_pw_layer(case)
    case.axi = (150, 250, 50, 100, 5, 5, 5, 5, 5)
    case.program()
    case.push(OP_LAYER, layer)
    case.push(OP_INTERRUPT)
    case.script.append("mark")
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    outcome = outcome_of(case, layer)
    case.utilization("target_pw_64x160", outcome, 75)
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(layer, "target")
    case.counters("target", outcome)


CASES = {
    "conv3x3_s1_p1_relu": (101, case_conv3x3_s1_p1_relu),
    "conv3x3_s1_p0_relu6": (102, case_conv3x3_s1_p0_relu6),
    "conv3x3_s2_p1_carry": (103, case_conv3x3_s2_p1_carry),
    "conv3x3_s2_p0_edges": (104, case_conv3x3_s2_p0_edges),
    "conv3x3_two_groups": (105, case_conv3x3_two_groups),
    "conv3x3_two_slices": (106, case_conv3x3_two_slices),
    "conv5x5_passes": (107, case_conv5x5_passes),
    "conv5x5_carry": (108, case_conv5x5_carry),
    "conv7x7_passes": (109, case_conv7x7_passes),
    "multistrip_bands": (110, case_multistrip_bands),
    "join2": (111, case_join2),
    "eventless_tile": (112, case_eventless_tile),
    "forwarding_dense": (113, case_forwarding_dense),
    "padded_border": (114, case_padded_border),
    "zero_chain": (115, case_zero_chain),
    "requant_saturation": (116, case_requant_saturation),
    "dma_read_error": (117, case_dma_read_error),
    "dma_write_error": (118, case_dma_write_error),
    "desc_error_carry": (119, case_desc_error_carry),
    "desc_error_acc": (120, case_desc_error_acc),
    "desc_error_tile": (121, case_desc_error_tile),
    "desc_error_strip": (134, case_desc_error_strip),
    "ibuf_overflow": (122, case_ibuf_overflow),
    "out_overflow": (123, case_out_overflow),
    "bad_opcode": (124, case_bad_opcode),
    "barrier_wrap": (125, case_barrier_wrap),
    "interrupt_between": (126, case_interrupt_between),
    "reset_mid_traffic": (127, case_reset_mid_traffic),
    "target_56x56": (128, case_target_56x56),
    "input_two_slices": (129, case_input_two_slices),
    "wide_band_drop": (130, case_wide_band_drop),
    "param_error": (131, case_param_error),
    "abort_mid_layer": (132, case_abort_mid_layer),
    "registers": (133, case_registers),
    "abort_halted": (135, case_abort_halted),
    "abort_idle": (136, case_abort_idle),
}
CASES.update({f"random_conv_{index}": (200 + index, case_random_conv) for index in range(1, 13)})
CASES.update({
    "pw_s1": (301, case_pw_s1),
    "pw_s2": (302, case_pw_s2),
    "pw_e1_g16": (303, case_pw_e1_g16),
    "pw_e1_g3": (304, case_pw_e1_g3),
    "pw_e2_g7": (305, case_pw_e2_g7),
    "pw_e3_g5": (306, case_pw_e3_g5),
    "pw_e3_g2": (307, case_pw_e3_g2),
    "pw_e4_g4": (308, case_pw_e4_g4),
    "pw_e4_g1": (309, case_pw_e4_g1),
    "pw_slices": (310, case_pw_slices),
    "pw_wide_1280": (311, case_pw_wide_1280),
    "pw_dma_error": (312, case_pw_dma_error),
    "pw_reset_mid_traffic": (313, case_pw_reset_mid_traffic),
    "conv_then_pw": (314, case_conv_then_pw),
    "desc_error_pw_groups": (315, case_desc_error_pw_groups),
    "desc_error_pw_acc": (316, case_desc_error_pw_acc),
    "fc_unequal": (321, case_fc_unequal),
    "fc_scales": (322, case_fc_scales),
    "fc_chan_major": (391, case_fc_chan_major),
    "desc_error_fc_int4": (323, case_desc_error_fc_int4),
    "desc_error_fc_pointers": (324, case_desc_error_fc_pointers),
    "int4_conv": (331, case_int4_conv),
    "int4_pw": (332, case_int4_pw),
    "int4_pw_s2": (333, case_int4_pw_s2),
    "target_pw_64x160": (340, case_target_pw_64x160),
})
CASES.update({f"random_pw_{index}": (400 + index, case_random_pw) for index in range(1, 9)})
FC_HANDS = len(FC_SETTINGS)
CASES.update({f"random_fc_{index}": (500 + index, lambda case, hand=index: case_random_fc(case, hand))
              for index in range(1, FC_HANDS + 1)})

import gen_cases_more  # noqa: E402
CASES.update(gen_cases_more.cases(sys.modules[__name__]))
import gen_cases_dw  # noqa: E402
CASES.update(gen_cases_dw.cases(sys.modules[__name__]))
import gen_cases_st  # noqa: E402
CASES.update(gen_cases_st.cases(sys.modules[__name__]))
import gen_cases_pf  # noqa: E402
CASES.update(gen_cases_pf.cases(sys.modules[__name__]))
import gen_cases_int4  # noqa: E402
CASES.update(gen_cases_int4.cases(sys.modules[__name__]))
import gen_cases_lsb  # noqa: E402
CASES.update(gen_cases_lsb.cases(sys.modules[__name__]))
import gen_cases_ho  # noqa: E402
CASES.update(gen_cases_ho.cases(sys.modules[__name__]))
import gen_cases_net  # noqa: E402
CASES.update(gen_cases_net.cases(sys.modules[__name__]))
import gen_cases_err  # noqa: E402
CASES.update(gen_cases_err.cases(sys.modules[__name__]))
import gen_cases_ahead  # noqa: E402
CASES.update(gen_cases_ahead.cases(sys.modules[__name__]))
import gen_cases_carry  # noqa: E402
CASES.update(gen_cases_carry.cases(sys.modules[__name__]))
import gen_cases_port  # noqa: E402
CASES.update(gen_cases_port.cases(sys.modules[__name__]))


def build(name, cases=CASES):
    seed, function = cases[name]
    case = Case(name, seed)
    function(case)
    return case


def main(cases=CASES, description="Write top-level test cases for the testbench."):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True, help="directory that receives one folder per case")
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("cases", nargs="*", help="cases to write, all when none is named")
    args = parser.parse_args()
    if args.list:
        print("\n".join(cases))
        return 0
    for name in args.cases or cases:
        if name not in cases:
            print(f"unknown case {name}", file=sys.stderr)
            return 1
        build(name, cases).write_files(os.path.join(args.out, name))
    return 0


if __name__ == "__main__":
    sys.exit(main())
