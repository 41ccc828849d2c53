import gen_cases_dw as dw
import gen_cases_int4 as int4
import gen_cases_more as more
import gen_cases_pf as pf
from cmb_model import (
    ACT_NONE, ACT_RELU, ACT_RELU6, IRQ_CMD, MODE_CONV, MODE_PW, OP_INTERRUPT, OP_LAYER, POOL_2X2, POOL_3X3,
)

# Filled in by cases() with the module that defines Case and the shared helpers.
base = None


# LAYERS
def fc_layer(case, *, in_w, in_h, in_c, out_c, fc_inputs, weight_density, density, weight_sub, int4_weights=0,
             **settings):
    desc = base.fc_desc(in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, fc_inputs=fc_inputs, act=ACT_NONE,
                        **settings)
    desc.weight_sub = weight_sub
    desc.int4 = int4_weights
    inputs = base.random_codes(case.rng, (in_h, in_w, in_c), density)
    if int4_weights:
        weights = int4.int4_values(case.rng, (out_c, fc_inputs), weight_density)
        int4.require_extremes(case, weights)
    else:
        weights = base.sparse_weights(case.rng, (out_c, fc_inputs), weight_density)
    params = base.fc_params(case.rng, weights, inputs, fc_inputs)
    return more.place_layer(case, desc, inputs=inputs, weights=weights, params=params)


def placed(case, mode, weight_sub, density=0.4, **settings):
    desc = more.layer_desc(mode, **settings)
    desc.weight_sub = weight_sub
    return more.place_layer(case, desc, density=density)


def placed_dw(case, weight_sub, density=0.4, int4_weights=0, **settings):
    desc = dw.dw_desc(**settings)
    desc.weight_sub = weight_sub
    if int4_weights:
        return int4.int4_dw_layer(case, desc, density=density)
    return dw.dw_layer(case, desc, density=density)


# HAND-OVER
def hand_over(case, running, ahead):
    """The running layer, then a layer of another mode, kernel, pooling and order in the other weight sub-bank.
    The second layer's slot, descriptor, weights and parameters are read whole before the first completes, so
    its descriptor replaces the running one two cycles after that completion, the earliest cycle there is."""
    if running.desc.weight_sub == ahead.desc.weight_sub:
        raise ValueError(f"{case.name}: the two layers share a weight sub-bank")
    for field in ("mode", "ksize", "pool", "chan_major"):
        if getattr(running.desc, field) == getattr(ahead.desc, field):
            raise ValueError(f"{case.name}: the two layers share their {field}")
    case.program()
    case.push(OP_LAYER, running)
    case.push(OP_LAYER, ahead)
    case.push(OP_INTERRUPT)
    case.go()
    case.wait_irq("irq")
    case.script.append("irq_writes_idle")
    case.acknowledge(IRQ_CMD)
    case.wait_idle("idle")
    case.compare_layer(running, "running")
    case.compare_layer(ahead, "ahead")
    case.counters("ahead", base.outcome_of(case, ahead))

    desc = ahead.desc
    slot = case.ring_base + 16
    pf.read_order(case, "ahead_slot", "whole", (slot, slot + 16), running)
    pf.read_order(case, "ahead_descriptor", "whole", pf.descriptor_span(ahead), running)
    pf.read_order(case, "ahead_weights", "whole", pf.weight_span(ahead), running)
    pf.read_order(case, "ahead_params", "whole", (desc.param_addr, desc.param_addr + len(ahead.param_image()[0])),
                  running)
    table = (desc.in_ptab, desc.in_ptab + 16 * desc.input_layout().table_entries())
    pf.read_order(case, "ahead_input", "after", table, running)


def case_ho_conv(case):
    # 5x5 with 2x2 max pooling in channel-major order, then a 1x1 stride-2 layer in row-major order.
    running = placed(case, MODE_CONV, 0, in_w=24, in_h=24, in_c=16, out_c=64, tile_w=12, tile_h=6, ksize=5, pad=2,
                     act=ACT_NONE, pool=POOL_2X2, chan_major=1, out_band=1)
    ahead = placed(case, MODE_PW, 1, in_w=15, in_h=11, in_c=24, out_c=96, tile_w=8, tile_h=3, stride=2,
                   groups=(2, 8, 6), act=ACT_RELU, density=0.3)
    hand_over(case, running, ahead)


def case_ho_pw(case):
    # 1x1 with 3x3 average pooling in channel-major order, then a stride-2 depthwise layer with 2x2 max pooling
    # under carry tiling in row-major order.
    running = placed(case, MODE_PW, 1, in_w=32, in_h=28, in_c=64, out_c=144, tile_w=4, tile_h=4,
                     groups=(1, 16, 9), act=ACT_RELU6, relu6_code=100, pool=POOL_3X3, pool_avg=1, chan_major=1,
                     ibuf_banks_log2=2)
    ahead = placed_dw(case, 0, in_w=26, in_h=24, channels=64, tile_w=12, tile_h=6, stride=2, carry=True,
                      pool=POOL_2X2, act=ACT_NONE, out_band=1)
    hand_over(case, running, ahead)


def case_ho_dw(case):
    # Depthwise with 2x2 average pooling in channel-major order, then an FC layer.
    running = placed_dw(case, 0, in_w=40, in_h=30, channels=64, tile_w=20, tile_h=4, pool=POOL_2X2, pool_avg=1,
                        chan_major=1, act=ACT_RELU, density=0.5)
    ahead = fc_layer(case, in_w=4, in_h=3, in_c=4, out_c=200, fc_inputs=48, weight_density=0.15, density=0.5,
                     weight_sub=1)
    hand_over(case, running, ahead)


def case_ho_fc(case):
    """An FC layer whose input list holds many events past fc_inputs, which are read and dropped, then a 7x7
    layer with 3x3 max pooling in channel-major order."""
    running = fc_layer(case, in_w=32, in_h=24, in_c=16, out_c=576, fc_inputs=256, weight_density=0.03,
                       density=0.4, weight_sub=1, ibuf_banks_log2=2)
    ahead = placed(case, MODE_CONV, 0, in_w=12, in_h=12, in_c=2, out_c=8, tile_w=12, tile_h=4, ksize=7, pad=3,
                   in_band=3, act=ACT_NONE, pool=POOL_3X3, chan_major=1)
    hand_over(case, running, ahead)


def case_ho_dw_int4(case):
    # INT4 depthwise with 2x2 average pooling in channel-major order, then an INT4 FC layer.
    running = placed_dw(case, 1, in_w=40, in_h=30, channels=192, tile_w=10, tile_h=4, pool=POOL_2X2, pool_avg=1,
                        chan_major=1, act=ACT_NONE, density=0.3, int4_weights=1)
    ahead = fc_layer(case, in_w=4, in_h=3, in_c=5, out_c=1500, fc_inputs=60, weight_density=0.05, density=0.5,
                     weight_sub=0, int4_weights=1)
    hand_over(case, running, ahead)


def case_ho_fc_int4(case):
    # INT4 FC, then INT4 depthwise at stride 2 with 3x3 max pooling in channel-major order.
    running = fc_layer(case, in_w=32, in_h=24, in_c=16, out_c=1100, fc_inputs=160, weight_density=0.02,
                       density=0.4, weight_sub=0, ibuf_banks_log2=2, int4_weights=1)
    ahead = placed_dw(case, 1, in_w=23, in_h=19, channels=80, tile_w=4, tile_h=4, stride=2, pool=POOL_3X3,
                      chan_major=1, act=ACT_RELU, in_band=3, out_band=1, int4_weights=1)
    hand_over(case, running, ahead)


CASES = {
    "ho_conv": (1301, case_ho_conv),
    "ho_pw": (1302, case_ho_pw),
    "ho_dw": (1303, case_ho_dw),
    "ho_fc": (1304, case_ho_fc),
    "ho_dw_int4": (1305, case_ho_dw_int4),
    "ho_fc_int4": (1306, case_ho_fc_int4),
}


def cases(module):
    """The cases of this file, which take Case and the shared helpers from the given module."""
    global base
    base = module
    return CASES
