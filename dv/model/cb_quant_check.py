#!/usr/bin/env python3
import argparse
import os

# The matrices are small, and a BLAS thread pool only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import sys

import numpy as np

import cb_showers
from cb_arith import FULL
from cb_float import FloatLayer, FloatNetwork
from cb_model import (ADDR_CLASS_THR, ADDR_CTRL, ADDR_L1_CFG, ADDR_L1_THR, ADDR_L2_CFG,
                      ADDR_L2_THR, ADDR_RO_CFG, ADDR_RO_THR, Engine, Stimulus)
from cb_stim import StimWriter, hit_word, read_load_file

SEED = 77031  # held out from the training seed
TARGET = 0.97
HERE = os.path.dirname(os.path.abspath(__file__))
MODEL_FILE = os.path.join(HERE, "..", "tests", "cases", "shower_model.txt")


def build_stimulus(load, windows, period=96, steps=cb_showers.STEPS):
    stim = StimWriter()
    cycle = stim.writes(130, load)
    cycle = stim.write(cycle, ADDR_CTRL, 0) + 20
    length = steps * period
    starts = []
    for number, hits in enumerate(windows):
        t0 = cycle + number * length
        tag = number % 32
        stim.window_start(t0, tag)
        starts.append(t0)
        ports = hits[:, 1] // cb_showers.STRIPS
        for port in range(cb_showers.GROUPS):
            mine = hits[ports == port]
            for step in range(steps):
                in_step = mine[mine[:, 0] == step]
                if len(in_step) > 2 * period - 2:
                    raise ValueError("window %d step %d port %d is too dense" % (number, step, port))
                for slot, (_, where, amp) in enumerate(in_step):
                    stim.hit(t0 + step * period + 1 + slot, port, hit_word(tag, where, step, amp))
    end = starts[-1] + length + 4000
    return stim, end


def layer(entry, cfg_addr, thr_addr, size):
    cfg = entry.values[cfg_addr]
    return FloatLayer(size, cfg & 0xFF, bool(cfg >> 8 & 1), bool(cfg >> 9 & 1),
                      entry.values[thr_addr])


def float_network(engine):
    geo = engine.geo
    weights = engine.weights[:, :, :geo.lanes]
    w1 = np.concatenate([weights[core, :geo.num_inputs, :] for core in range(geo.cores)], axis=1)
    w2 = np.concatenate([weights[core, geo.num_inputs:geo.num_inputs + geo.n1, :]
                         for core in range(geo.l2_cores)], axis=1)
    w3 = weights[geo.ro_core, geo.num_inputs:geo.num_inputs + geo.n2, :]
    entry = engine.windows[0].entry
    ro_cfg = entry.values[ADDR_RO_CFG]
    class_thr = entry.values[ADDR_CLASS_THR]
    return FloatNetwork(w1, w2, w3,
                        l1=layer(entry, ADDR_L1_CFG, ADDR_L1_THR, geo.n1),
                        l2=layer(entry, ADDR_L2_CFG, ADDR_L2_THR, geo.n2),
                        ro=layer(entry, ADDR_RO_CFG, ADDR_RO_THR, geo.classes),
                        spike_mode=bool(ro_cfg >> 12 & 1), rule=ro_cfg >> 13 & 3,
                        class_thr=class_thr - 0x10000 if class_thr & 0x8000 else class_thr)


def binned_inputs(engine, count, steps):
    """Inputs of every step as the engine's conditioner and pooling lanes produced them."""
    inputs = np.zeros((count, steps, engine.geo.num_inputs), dtype=np.int64)
    for window in engine.windows[:count]:
        for step in window.steps:
            where, values, _ = step.events
            inputs[window.seq, step.index, where] = values
    return inputs


def main():
    parser = argparse.ArgumentParser(description="Fixed-point against float64 decisions")
    parser.add_argument("--windows", type=int, default=300)
    parser.add_argument("--model", default=MODEL_FILE)
    args = parser.parse_args()

    labels, windows = cb_showers.dataset(args.windows, SEED)
    stim, end = build_stimulus(read_load_file(args.model), windows)
    engine = Engine(FULL, Stimulus(text=stim.text(end)))
    engine.run()
    records = [record[1] for record in sorted(engine.records)]
    if len(records) != args.windows:
        print("fixed-point model closed %d of %d windows" % (len(records), args.windows))
        print("0 passed, 1 failed")
        return 1
    fixed = np.array([word & 0xFFFF for word in records])
    degraded = np.array([word >> 60 & 1 for word in records], dtype=bool)

    network = float_network(engine)
    values = network.run(binned_inputs(engine, args.windows, cb_showers.STEPS))
    _, reference, _ = network.decide(values)

    agree = fixed == reference
    agreement = agree.mean()
    print("windows %d, degraded %d" % (args.windows, int(degraded.sum())))
    print("accuracy against the shower class: fixed point %.3f, float64 %.3f" % (
        (fixed == labels).mean(), (reference == labels).mean()))
    print("agreement %.2f%% (%d of %d windows), target %.0f%%" % (
        100 * agreement, int(agree.sum()), args.windows, 100 * TARGET))
    misses = np.nonzero(~agree)[0]
    if len(misses):
        print("misses:")
        print("  window  class            fixed  float  float margin")
        for number in misses:
            last = np.sort(values[number, -1])[::-1]
            print("  %6d  %-15s  %5d  %5d  %12.4f" % (
                number, cb_showers.CLASSES[labels[number]], fixed[number], reference[number],
                last[0] - last[1]))
    passed = agreement >= TARGET
    print("%d passed, %d failed" % (int(passed), int(not passed)))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
