import numpy as np

GROUPS = 4
STRIPS = 64
CHANNELS = GROUPS * STRIPS
STEPS = 16
PEDESTAL = 10
THRESHOLD = 6

CLASSES = ("noise", "electromagnetic", "hadronic", "muon")

# Hot channels fire far more often than the pedestal noise, above threshold
HOT_CHANNELS = (17, 90, 161, 230)
HOT_RATE = 0.25
NOISE_RATE = 0.05
NOISE_SIGMA = 3.0


def channel(group, strip):
    return group * STRIPS + strip


def _deposits(rng, step, group, strip, energy, pileup):
    """Deposits on a grid of cells, each split into one or more hits (pile-up)."""
    step, group, strip, energy = np.broadcast_arrays(step, group, strip, energy)
    keep = (strip >= 0) & (strip < STRIPS) & (energy >= 1)
    step, group, strip, energy = step[keep], group[keep], strip[keep], energy[keep]
    pieces = 1 + rng.binomial(2, pileup, len(energy))
    cell = np.repeat(np.arange(len(energy)), pieces)
    shares = rng.random(len(cell)) + 0.2
    totals = np.bincount(cell, shares)
    values = np.round(energy[cell] * shares / totals[cell])
    return np.stack([step[cell], group[cell] * STRIPS + strip[cell], values], axis=1)


def electromagnetic(rng):
    centre = rng.integers(4, STRIPS - 4)
    energy = rng.uniform(120, 220)
    start = rng.integers(1, 5)
    group, offset, delay = np.meshgrid(np.arange(4), np.arange(-2, 3), np.arange(2), indexing="ij")
    profile = np.array([1.0, 0.7, 0.3, 0.1])[group]
    share = np.where(delay == 0, 0.7, 0.3)
    value = energy * profile * np.exp(-0.5 * offset ** 2) * share
    value = value * rng.uniform(0.8, 1.2, value.shape)
    return _deposits(rng, start + delay, group, centre + offset, value, 0.1)


def hadronic(rng):
    centre = rng.integers(8, STRIPS - 8)
    energy = rng.uniform(60, 120)
    start = rng.integers(1, 5)
    group, offset, delay = np.meshgrid(np.arange(4), np.arange(-8, 9), np.arange(7), indexing="ij")
    profile = np.array([0.2, 0.5, 0.8, 0.8])[group]
    value = energy * profile * np.exp(-0.5 * (offset / 4.0) ** 2) * 0.45 * np.exp(-delay / 2.5)
    value = value * rng.uniform(0.5, 1.5, value.shape) * (rng.random(value.shape) < 0.7)
    return _deposits(rng, start + delay, group, centre + offset, value, 0.4)


def muon(rng):
    strip = rng.integers(6, STRIPS - 6)
    slope = rng.integers(-1, 2)
    step = rng.integers(1, 8)
    group = np.arange(GROUPS)
    value = 25 + rng.gamma(2.0, 6.0, GROUPS)
    return _deposits(rng, step, group, strip + slope * group, value, 0.0)


SHAPES = (None, electromagnetic, hadronic, muon)


def noise(rng, steps):
    """Pedestal noise around zero deposit, and hot channels."""
    count = rng.binomial(CHANNELS * steps, NOISE_RATE)
    pedestal = np.stack([rng.integers(0, steps, count), rng.integers(0, CHANNELS, count),
                         np.round(rng.normal(0.0, NOISE_SIGMA, count))], axis=1)
    firing = rng.random((len(HOT_CHANNELS), steps)) < HOT_RATE
    groups, when = np.nonzero(firing)
    hot = np.stack([when, np.asarray(HOT_CHANNELS)[groups], rng.integers(10, 60, len(when))],
                   axis=1)
    return np.concatenate([pedestal, hot]).astype(np.int64)


def window(label, rng, steps=STEPS):
    """Hits of one window as an array of (step, channel, amplitude) rows."""
    parts = [noise(rng, steps)]
    if SHAPES[label] is not None:
        parts.insert(0, SHAPES[label](rng).astype(np.int64))
    rows = np.concatenate(parts)
    rows = rows[rows[:, 0] < steps]
    rows[:, 2] = np.clip(PEDESTAL + rows[:, 2], 0, 255)

    # The engine rejects a repeated channel, step and amplitude as a duplicate
    while True:
        keys = (rows[:, 0] * CHANNELS + rows[:, 1]) * 256 + rows[:, 2]
        _, first = np.unique(keys, return_index=True)
        repeated = np.ones(len(rows), dtype=bool)
        repeated[first] = False
        if not repeated.any():
            break
        rows[repeated, 2] += 1
        rows = rows[rows[:, 2] <= 255]
    return rows[np.lexsort((rows[:, 1], rows[:, 0]))]


def dataset(count, seed, steps=STEPS):
    rng = np.random.default_rng(seed)
    labels = rng.integers(0, len(CLASSES), count)
    return labels, [window(int(label), rng, steps) for label in labels]


def condition(hits, steps=STEPS, pedestal=PEDESTAL, threshold=THRESHOLD):
    """Pile-up sums of the surviving hits, one input per channel, without masking."""
    values = np.zeros((steps, CHANNELS), dtype=np.int64)
    if len(hits):
        effective = np.maximum(hits[:, 2] - pedestal, 0)
        keep = effective > threshold
        np.add.at(values, (hits[keep, 0], hits[keep, 1]), effective[keep])
    return np.minimum(values, 255)
