import numpy as np

from cb_arith import RULE_ARGMAX, RULE_LOGIT, RULE_THR_ARGMAX

MEMBRANE_SCALE = 1024.0  # Q6.10
WEIGHT_SCALE = 16.0  # Q4.4
INPUT_SCALE = 256.0  # Q0.8


class FloatLayer:
    def __init__(self, size, decay=0xC0, if_mode=False, reset_zero=False, thr=1024):
        """Parameters in register units, kept as float64 in membrane units."""
        self.beta = np.broadcast_to(np.asarray(decay, dtype=np.float64) / 256.0, (size,))
        self.thr = np.broadcast_to(np.asarray(thr, dtype=np.float64) / MEMBRANE_SCALE, (size,))
        self.if_mode = if_mode
        self.reset_zero = reset_zero

    def fire(self, membrane, acc):
        v = membrane + acc
        spikes = v >= self.thr
        if self.reset_zero:
            after = np.where(spikes, 0.0, v)
        else:
            after = np.where(spikes, v - self.thr, v)
        stored = after if self.if_mode else self.beta * after
        return v, spikes, stored


class FloatNetwork:
    """The engine's network in float64, with the same phases and rules."""

    def __init__(self, w1, w2, w3, wrec=None, l1=None, l2=None, ro=None, recurrent=False,
                 spike_mode=False, rule=RULE_ARGMAX, class_thr=0x1000):
        self.w1 = np.asarray(w1, dtype=np.float64) / WEIGHT_SCALE
        self.w2 = np.asarray(w2, dtype=np.float64) / WEIGHT_SCALE
        self.w3 = np.asarray(w3, dtype=np.float64) / WEIGHT_SCALE
        n2 = self.w2.shape[1]
        self.wrec = np.zeros((n2, n2)) if wrec is None else np.asarray(wrec) / WEIGHT_SCALE
        self.l1 = l1 or FloatLayer(self.w1.shape[1])
        self.l2 = l2 or FloatLayer(n2)
        self.ro = ro or FloatLayer(self.w3.shape[1])
        self.recurrent = recurrent
        self.spike_mode = spike_mode
        self.rule = rule
        self.class_thr = class_thr

    def run(self, inputs):
        """Class values of every step for a batch of windows (windows, steps, inputs)."""
        inputs = np.asarray(inputs, dtype=np.float64) / INPUT_SCALE
        windows, steps, _ = inputs.shape
        m1 = np.zeros((windows, self.w1.shape[1]))
        m2 = np.zeros((windows, self.w2.shape[1]))
        mro = np.zeros((windows, self.w3.shape[1]))
        carry = np.zeros_like(m2)
        counts = np.zeros_like(mro)
        values = np.zeros((windows, steps, self.w3.shape[1]))
        for step in range(steps):
            _, s1, m1 = self.l1.fire(m1, inputs[:, step] @ self.w1)
            _, s2, m2 = self.l2.fire(m2, s1 @ self.w2 + carry)
            acc_ro = s2 @ self.w3
            carry = s2 @ self.wrec if self.recurrent else np.zeros_like(m2)
            if self.spike_mode:
                _, sro, mro = self.ro.fire(mro, acc_ro)
                counts = np.minimum(counts + sro, 511)
                values[:, step] = counts
            else:
                v = mro + acc_ro
                mro = v if self.ro.if_mode else self.ro.beta * v
                values[:, step] = v
        return values

    def decide(self, values):
        """Decisions of a batch: (decided, result, decision step) arrays."""
        windows, steps, _ = values.shape
        threshold = self.class_thr if self.spike_mode else self.class_thr / MEMBRANE_SCALE
        last = values[:, -1]
        decided = np.ones(windows, dtype=bool)
        step = np.full(windows, steps - 1)
        if self.rule == RULE_ARGMAX:
            result = np.argmax(last, axis=1)
        elif self.rule == RULE_THR_ARGMAX:
            result = np.argmax(last, axis=1)
            decided = last[np.arange(windows), result] >= threshold
            result = np.where(decided, result, 0)
        elif self.rule == RULE_LOGIT:
            result = last[:, 1] - last[:, 0]
        else:
            above = (values >= threshold).any(axis=2)
            decided = above.any(axis=1)
            step = np.where(decided, np.argmax(above, axis=1), steps - 1)
            chosen = values[np.arange(windows), step]
            result = np.where(decided, np.argmax(chosen, axis=1), 0)
        return decided, result, step

