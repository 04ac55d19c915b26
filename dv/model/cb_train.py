#!/usr/bin/env python3
import argparse
import os

# The matrices are small, and a BLAS thread pool only adds contention
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import time

import numpy as np

import cb_showers
from cb_arith import FULL
from cb_model import (ADDR_CLASS_THR, ADDR_COMMIT, ADDR_HIT_LATENCY, ADDR_L1_CFG, ADDR_L1_THR,
                      ADDR_L2_CFG, ADDR_L2_THR, ADDR_RELEASE_DELAY, ADDR_RO_CFG, ADDR_RO_THR,
                      ADDR_STEP_PERIOD, ADDR_TBL_CMD, ADDR_TBL_DATA, ADDR_TBL_INDEX,
                      ADDR_TRIG_CLASS_MASK, ADDR_TRIG_LATENCY, ADDR_WIN_LENGTH)

SEED = 20260
TRAIN_WINDOWS = 3000
EPOCHS = 20
BATCH = 100
RATE = 3e-3
THRESHOLD = 1.0
BETA = 0xC0 / 256.0
SURROGATE_SLOPE = 4.0

OUTPUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                      "shower_model.txt")

# Window and network settings written with the weights
SHADOW_WRITES = [
    (ADDR_WIN_LENGTH, cb_showers.STEPS),
    (ADDR_STEP_PERIOD, 96),
    (ADDR_HIT_LATENCY, 96),
    (ADDR_RELEASE_DELAY, 384),
    (ADDR_L1_CFG, 0xC0),
    (ADDR_L1_THR, 1024),
    (ADDR_L2_CFG, 0xC0),
    (ADDR_L2_THR, 1024),
    (ADDR_RO_CFG, 0x1C0),  # integrate-and-fire membrane readout, argmax
    (ADDR_RO_THR, 1024),
    (ADDR_CLASS_THR, 0x1000),
    (ADDR_TRIG_CLASS_MASK, 0x000E),  # showers and muons trigger, noise does not
    (ADDR_TRIG_LATENCY, 0),
]


def quantize(weights):
    """Q4.4 fake quantization with convergent rounding and saturation."""
    return np.clip(np.round(weights * 16.0), -128, 127) / 16.0


def surrogate(v):
    return 1.0 / (1.0 + SURROGATE_SLOPE * np.abs(v - THRESHOLD)) ** 2


def forward(params, inputs):
    w1, w2, w3 = (quantize(params[name]) for name in ("w1", "w2", "w3"))
    batch, steps, _ = inputs.shape
    m1 = np.zeros((batch, w1.shape[1]))
    m2 = np.zeros((batch, w2.shape[1]))
    readout = np.zeros((batch, w3.shape[1]))
    trace = []
    for step in range(steps):
        v1 = m1 + inputs[:, step] @ w1
        s1 = (v1 >= THRESHOLD).astype(np.float64)
        m1 = BETA * (v1 - THRESHOLD * s1)
        v2 = m2 + s1 @ w2
        s2 = (v2 >= THRESHOLD).astype(np.float64)
        m2 = BETA * (v2 - THRESHOLD * s2)
        readout = readout + s2 @ w3
        trace.append((v1, s1, v2, s2))
    return readout, trace, (w1, w2, w3)


def backward(inputs, labels, readout, trace, weights):
    w1, w2, w3 = weights
    batch, steps, _ = inputs.shape
    logits = readout - readout.max(axis=1, keepdims=True)
    probs = np.exp(logits)
    probs /= probs.sum(axis=1, keepdims=True)
    loss = -np.log(probs[np.arange(batch), labels] + 1e-12).mean()
    d_readout = probs
    d_readout[np.arange(batch), labels] -= 1.0
    d_readout /= batch

    grads = {name: np.zeros_like(weight) for name, weight in zip(("w1", "w2", "w3"), weights)}
    carry1 = np.zeros((batch, w1.shape[1]))
    carry2 = np.zeros((batch, w2.shape[1]))
    for step in reversed(range(steps)):
        v1, s1, v2, s2 = trace[step]
        grads["w3"] += s2.T @ d_readout
        d_v2 = (d_readout @ w3.T) * surrogate(v2) + BETA * carry2
        grads["w2"] += s1.T @ d_v2
        d_v1 = (d_v2 @ w2.T) * surrogate(v1) + BETA * carry1
        grads["w1"] += inputs[:, step].T @ d_v1
        carry1, carry2 = d_v1, d_v2
    return loss, grads


def train(inputs, labels, rng):
    geo = FULL
    params = {
        "w1": rng.normal(0.0, 2.0, (geo.num_inputs, geo.n1)),
        "w2": rng.normal(0.0, 0.6, (geo.n1, geo.n2)),
        "w3": rng.normal(0.0, 0.3, (geo.n2, geo.classes)),
    }
    first = {name: np.zeros_like(value) for name, value in params.items()}
    second = {name: np.zeros_like(value) for name, value in params.items()}
    count = 0
    for epoch in range(EPOCHS):
        order = rng.permutation(len(labels))
        losses = []
        for begin in range(0, len(order), BATCH):
            batch = order[begin:begin + BATCH]
            readout, trace, weights = forward(params, inputs[batch])
            loss, grads = backward(inputs[batch], labels[batch], readout, trace, weights)
            losses.append(loss)
            count += 1
            for name in params:
                first[name] = 0.9 * first[name] + 0.1 * grads[name]
                second[name] = 0.999 * second[name] + 0.001 * grads[name] ** 2
                step = RATE * (first[name] / (1 - 0.9 ** count)) / (
                    np.sqrt(second[name] / (1 - 0.999 ** count)) + 1e-8)
                params[name] = np.clip(params[name] - step, -8.0, 127 / 16.0)
        print("epoch %2d loss %.4f" % (epoch, np.mean(losses)))
    return {name: quantize(value) for name, value in params.items()}


def accuracy(params, inputs, labels):
    readout, _, _ = forward(params, inputs)
    return float((np.argmax(readout, axis=1) == labels).mean())


def load_writes(weights):
    """APB writes that load the channel table, the weights and the window settings."""
    geo = FULL
    writes = []
    for channel in range(geo.num_ch):
        word = cb_showers.PEDESTAL | cb_showers.THRESHOLD << 8 | channel << 16 | 1 << 24 | 1 << 25
        writes += [(ADDR_TBL_INDEX, channel), (ADDR_TBL_DATA, word), (ADDR_TBL_CMD, 1)]

    w3_codes = np.round(weights["w3"] * 16).astype(np.int64)
    w1_codes = np.round(weights["w1"] * 16).astype(np.int64)
    w2_codes = np.round(weights["w2"] * 16).astype(np.int64)
    for core in range(geo.cores):
        lanes = slice(core * geo.lanes, (core + 1) * geo.lanes)
        rows = [w1_codes[:, lanes]]
        if core < geo.l2_cores:
            rows.append(w2_codes[:, lanes])
            rows.append(np.zeros((geo.n2, geo.lanes), dtype=np.int64))
        elif core == geo.ro_core:
            rows.append(w3_codes)
        table = np.concatenate(rows)
        assert len(table) == geo.rows(core)
        for row, lane_values in enumerate(table):
            bits = 0
            for lane, value in enumerate(lane_values):
                bits |= (int(value) & 0xFF) << (8 * lane)
            writes.append((ADDR_TBL_INDEX, 1 << 16 | core * 512 + row))
            writes += [(ADDR_TBL_DATA + 4 * k, bits >> (32 * k) & 0xFFFFFFFF) for k in range(4)]
            writes.append((ADDR_TBL_CMD, 1))
    writes += SHADOW_WRITES
    writes.append((ADDR_COMMIT, 1))
    return writes


def main():
    parser = argparse.ArgumentParser(description="Train the shower network in NumPy")
    parser.add_argument("--output", default=OUTPUT)
    args = parser.parse_args()
    started = time.time()
    rng = np.random.default_rng(SEED)
    labels, windows = cb_showers.dataset(TRAIN_WINDOWS, SEED)
    inputs = np.array([cb_showers.condition(hits) for hits in windows]) / 256.0
    weights = train(inputs, labels, rng)
    print("training accuracy %.3f" % accuracy(weights, inputs, labels))
    with open(args.output, "w") as handle:
        handle.write("# generated by dv/model/cb_train.py\n")
        for addr, data in load_writes(weights):
            handle.write("W %04x %08x\n" % (addr, data))
    print("wrote %s in %.1f s" % (os.path.relpath(args.output), time.time() - started))


if __name__ == "__main__":
    main()
