import numpy as np

MEM_MAX = 32767
MEM_MIN = -32768
VALUE_MAX = 255
COUNT_MAX = 511

RULE_ARGMAX = 0
RULE_FIRST = 1
RULE_THR_ARGMAX = 2
RULE_LOGIT = 3


class Geometry:
    def __init__(self, ports=4, ch_per_port=64, cores=8, lanes=16):
        self.ports = ports
        self.ch_per_port = ch_per_port
        self.cores = cores
        self.lanes = lanes
        self.num_ch = ports * ch_per_port
        self.num_inputs = self.num_ch
        self.n1 = cores * lanes
        self.l2_cores = cores // 2
        self.n2 = self.l2_cores * lanes
        self.ro_core = cores // 2
        self.classes = lanes

    def rows(self, core):
        if core < self.l2_cores:
            return self.num_inputs + self.n1 + self.n2
        if core == self.ro_core:
            return self.num_inputs + self.n2
        return self.num_inputs

    # Synapse row of each matrix, as (core, row) for a source and a target neuron
    def w2_row(self, source):
        return self.num_inputs + source

    def wrec_row(self, source):
        return self.num_inputs + self.n1 + source

    def w3_row(self, source):
        return self.num_inputs + source


FULL = Geometry()
SMALL = Geometry(2, 8, 2, 4)


# ROUNDING AND SATURATION
def round_shift(value, shift):
    """Convergent (half to even) rounding of value / 2**shift on integers."""
    value = np.asarray(value, dtype=np.int64)
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def sat16(value):
    return np.clip(np.asarray(value, dtype=np.int64), MEM_MIN, MEM_MAX)


def l1_contribution(weight, value):
    """Q4.4 weight times Q0.8 input, rounded to Q6.10."""
    return round_shift(np.asarray(weight, dtype=np.int64) * np.asarray(value, dtype=np.int64), 2)


def spike_contribution(weight):
    return np.asarray(weight, dtype=np.int64) << 6


def decay(value, beta):
    return round_shift(np.asarray(beta, dtype=np.int64) * np.asarray(value, dtype=np.int64), 8)


class LayerParams:
    def __init__(self, size, decay_value=0xC0, if_mode=False, reset_zero=False, thr=1024,
                 per_decay=None, per_thr=None):
        self.decay = np.full(size, decay_value, dtype=np.int64) if per_decay is None else \
            np.asarray(per_decay, dtype=np.int64)
        self.thr = np.full(size, thr, dtype=np.int64) if per_thr is None else \
            np.asarray(per_thr, dtype=np.int64)
        self.if_mode = bool(if_mode)
        self.reset_zero = bool(reset_zero)


def fire(membrane, acc, params, last):
    """Fire compare, reset and decay of one LIF layer.

    Returns (v, spikes, stored membrane)."""
    v = sat16(membrane + acc)
    spikes = v >= params.thr
    if params.reset_zero:
        after = np.where(spikes, 0, v)
    else:
        after = np.where(spikes, sat16(v - params.thr), v)
    if last:
        stored = np.zeros_like(v)
    elif params.if_mode:
        stored = after
    else:
        stored = decay(after, params.decay)
    return v, spikes, stored


def readout_membrane(membrane, acc, params, last):
    v = sat16(membrane + acc)
    if last:
        stored = np.zeros_like(v)
    elif params.if_mode:
        stored = v
    else:
        stored = decay(v, params.decay)
    return v, stored


def argmax_low(values):
    """Index of the largest value, ties to the lowest index."""
    return int(np.argmax(np.asarray(values)))


def decide(rule, values, class_thr, last, step):
    """Decision of one step. Returns None or (decided, result, is_logit)."""
    values = np.asarray(values, dtype=np.int64)
    if rule == RULE_FIRST:
        above = values >= class_thr
        if above.any():
            candidates = np.where(above, values, np.iinfo(np.int64).min)
            return True, argmax_low(candidates), False
        if last:
            return False, 0, False
        return None
    if not last:
        return None
    if rule == RULE_ARGMAX:
        return True, argmax_low(values), False
    if rule == RULE_THR_ARGMAX:
        best = argmax_low(values)
        if values[best] >= class_thr:
            return True, best, False
        return False, 0, False
    logit = int(sat16(values[1] - values[0]))
    return True, logit, True


def trigger_wanted(decided, result, is_logit, class_mask, logit_thr):
    if not decided:
        return False
    if is_logit:
        return result >= logit_thr
    return bool((class_mask >> result) & 1)


def shed_cut(events, spikes1, spikes2, caps):
    """Kept counts of one step in shed mode (caps is None outside shed mode)."""
    if caps is None:
        return len(events), spikes1, spikes2
    return min(len(events), caps[0]), min(spikes1, caps[1]), min(spikes2, caps[2])


def step_cycles(n_in, n_s1, n_s2):
    return 18 + n_in + n_s1 + n_s2


def trigger_issue(due, arrival, previous, latency):
    """Issue cycle and late flag of a trigger."""
    if latency == 0:
        issue = max(arrival, previous + 1)
        return issue, False
    issue = max(due, arrival, previous + 1)
    return issue, issue > due


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value
