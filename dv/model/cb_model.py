#!/usr/bin/env python3
import argparse
import bisect
import collections
import sys

import numpy as np

from cb_arith import (FULL, SMALL, COUNT_MAX, LayerParams, decide, fire, l1_contribution,
                      readout_membrane, shed_cut, spike_contribution, step_cycles, to_signed16,
                      trigger_issue, trigger_wanted)

INIT_CYCLES = 128
HIST_STEPS = 64
SHED_BACKLOG = 8
TRIG_PATH = 3
READ_WAIT = 1  # wait states of a register read
WEIGHT_WRITE_WAIT = 2  # wait states of an accepted weight write
PIN_DELAY = 1  # window_start, window_tag and eos act one cycle after their pin cycle
COUNTER_LAG = 3  # a counter shows an event of cycle t from t + 3
FAST_COUNTER_LAG = 2  # the same for FAST_COUNTERS, registered at the counter bank's port
RECORD_FIFO_DEPTH = 8
TRIG_QUEUE_DEPTH = 14
PQ_DEPTH = 4
HELD_SLOTS = 4  # seal updates a port holds stuck clears for, and as many for settings
CLEARS = "stuck clear"
SETTINGS = "settings change"
SEAL_TOKEN_SLACK = 18  # latest seal token after the timer seal, beyond ChPerPort

POOL_DEPTH = 1024
DESC_DEPTH = 32
FIFO_DEPTH = 16  # ingest FIFO, hits in the ingest checks included
INGEST_CHECK_CYCLES = 2  # from a hit's acceptance to its rejection event
FIFO_COVERED = 10  # hits waiting at a seal that the RELEASE_DELAY minimum covers
INTAKE_LAG = 3  # from acceptance to the conditioner's take with an empty FIFO
SEAL_CYCLES = 3  # a seal holds the conditioner's intake
UNBOUNDED = 1 << 62
SKIP_ALL = 1 << 30  # last GSN of a SKIP range that runs to the end
MEMBRANE_WRITE_BACK = 7  # a layer's membrane row is written back in f + 7 of its compare
MEMBRANE_WORD = 17  # membrane and parity bit of one lane
ROW_LANES = 16  # weight bytes of a synapse row, two half rows of eight, at both sizes
STEP_TAIL = 5  # readout write-back, the last result of a step: compare E - 2, write-back 7 later

# Longest RELEASE_DELAY that software may set, in step periods of its window. It keeps the
# descriptor queue from filling only with one parameter set.
DESC_SPAN = 22

# ==========================================================================
# REGISTER MAP
# ==========================================================================
ID_VALUE = 0xCB5E0100
ADDR_ID = 0x000
ADDR_CTRL = 0x004
ADDR_STATUS = 0x008
ADDR_COMMIT = 0x00C
ADDR_WIN_LENGTH = 0x010
ADDR_STEP_PERIOD = 0x014
ADDR_HIT_LATENCY = 0x018
ADDR_RELEASE_DELAY = 0x01C
ADDR_L1_CFG = 0x020
ADDR_L1_THR = 0x024
ADDR_L2_CFG = 0x028
ADDR_L2_THR = 0x02C
ADDR_RO_CFG = 0x030
ADDR_RO_THR = 0x034
ADDR_CLASS_THR = 0x038
ADDR_TRIG_CLASS_MASK = 0x03C
ADDR_TRIG_LOGIT_THR = 0x040
ADDR_TRIG_LATENCY = 0x044
ADDR_SHED_INPUTS = 0x048
ADDR_SHED_SPIKES1 = 0x04C
ADDR_SHED_SPIKES2 = 0x050
ADDR_MASK_CFG = 0x060
ADDR_RELEASE_STEPS = 0x064
ADDR_STEP_BUDGET = 0x068
ADDR_IRQ_STATUS = 0x080
ADDR_IRQ_ENABLE = 0x084
ADDR_MASK_STATUS = 0x200
ADDR_STUCK_STATUS = 0x220
ADDR_TBL_INDEX = 0x300
ADDR_TBL_DATA = 0x304
ADDR_TBL_CMD = 0x314

# Shadow registers: field mask, reset value, legal range of the field
SHADOWS = {
    ADDR_WIN_LENGTH: (0x1FF, 256, (1, 256)),
    ADDR_STEP_PERIOD: (0x3FF, 96, (72, 1023)),
    ADDR_HIT_LATENCY: (0x3FF, 96, None),
    ADDR_RELEASE_DELAY: (0xFFF, 384, None),
    ADDR_L1_CFG: (0xFFF, 0xC0, None),
    ADDR_L1_THR: (0x7FFF, 1024, (1, 32767)),
    ADDR_L2_CFG: (0x1FFF, 0xC0, None),
    ADDR_L2_THR: (0x7FFF, 1024, (1, 32767)),
    ADDR_RO_CFG: (0x7FFF, 0xC0, None),
    ADDR_RO_THR: (0x7FFF, 1024, (1, 32767)),
    ADDR_CLASS_THR: (0xFFFF, 0x1000, None),
    ADDR_TRIG_CLASS_MASK: (0xFFFF, 0xFFFF, None),
    ADDR_TRIG_LOGIT_THR: (0xFFFF, 0, None),
    ADDR_TRIG_LATENCY: (0x3FF, 0, None),
    ADDR_SHED_INPUTS: (0x1FF, 40, None),
    ADDR_SHED_SPIKES1: (0xFF, 16, None),
    ADDR_SHED_SPIKES2: (0x7F, 8, None),
}
# Shadows range-checked on the whole written word, against the field's range or its largest value
NUMERIC_SHADOWS = (ADDR_WIN_LENGTH, ADDR_STEP_PERIOD, ADDR_HIT_LATENCY, ADDR_RELEASE_DELAY,
                   ADDR_L1_THR, ADDR_L2_THR, ADDR_RO_THR, ADDR_TRIG_LATENCY)
FULL_STROBE = 0xF
GLOBALS = {
    ADDR_CTRL: (0x3, 0x1),
    ADDR_MASK_CFG: (0xFF7F7F, 48 | (8 << 8) | (32 << 16)),
    ADDR_RELEASE_STEPS: (0xFFFF, 128),
    ADDR_STEP_BUDGET: (0xFFFF, 96),
    ADDR_IRQ_ENABLE: (0xFFF, 0),
    ADDR_TBL_INDEX: (0x30FFF, 0),
    ADDR_TBL_DATA + 0: (0xFFFFFFFF, 0),
    ADDR_TBL_DATA + 4: (0xFFFFFFFF, 0),
    ADDR_TBL_DATA + 8: (0xFFFFFFFF, 0),
    ADDR_TBL_DATA + 12: (0xFFFFFFFF, 0),
}
COUNTERS = ["ACCEPTED", "REJ_PARITY", "REJ_RANGE", "REJ_TIMESTAMP", "REJ_DUPLICATE",
            "REJ_THRESHOLD", "MASKED", "BINNED", "SHED", "WIN_OPENED", "WIN_REFUSED",
            "RELEASE_MISS", "STEPS", "SHED_STEPS", "SPIKES_DROPPED", "STEP_OVERRUN", "STEP_MAX",
            "RECORDS", "RECORDS_DROPPED", "TRIGGERS", "TRIG_LATE", "TRIG_DROPPED",
            "SEC_CORRECTED", "DED", "PARITY_ERRORS", "SCRUB_CORRECTED", "SCRUB_DED",
            "POOL_STALL", "STUCK_EVENTS"]
COUNTER_BASE = 0x100
FAST_COUNTERS = ("WIN_OPENED", "WIN_REFUSED", "RECORDS", "RECORDS_DROPPED", "TRIGGERS",
                 "TRIG_LATE", "TRIG_DROPPED", "STEP_OVERRUN", "STEP_MAX")
SCRUB_DEPENDENT = ("SEC_CORRECTED", "SCRUB_CORRECTED", "SCRUB_DED")

# Interrupt status bits and the counters whose events set them
IRQ_MASK = 0xFFF
IRQ_DED = 0
IRQ_PARITY = 1
IRQ_REC_DROP = 2
IRQ_TRIG_LATE = 3
IRQ_TRIG_DROP = 4
IRQ_WIN_REFUSED = 5
IRQ_RELEASE_MISS = 6
IRQ_OVERRUN = 7
IRQ_DEGRADED = 8
IRQ_STUCK = 9
IRQ_RECORD = 10
IRQ_SEC = 11

# Set cycle of each interrupt status bit after the reference cycle of its event
IRQ_AFTER_BUS_CYCLE = 5  # DED, SEC
IRQ_AFTER_COMPARE = 3  # PARITY
IRQ_AFTER_PUSH = 2  # REC_DROP, DEGRADED, RECORD
IRQ_AFTER_ISSUE = 2  # TRIG_LATE
IRQ_AFTER_ARRIVAL = 2  # TRIG_DROP
IRQ_AFTER_START = 2  # WIN_REFUSED
IRQ_AFTER_RELEASE = 1  # RELEASE_MISS
IRQ_AFTER_END = 1  # OVERRUN
IRQ_AFTER_STUCK_CHANGE = 4  # STUCK
IRQ_SCRUB_DEPENDENT = (IRQ_DED, IRQ_SEC)
IRQ_STALL_DEPENDENT = (IRQ_REC_DROP, IRQ_TRIG_LATE, IRQ_TRIG_DROP, IRQ_RELEASE_MISS,
                       IRQ_OVERRUN, IRQ_DEGRADED, IRQ_RECORD)
STATUS_BACKLOG = 0x3F << 8
CHANNEL_FIELDS = 0x03FFFFFF
NEURON_FIELDS = 0x00FF7FFF
STATUS_SEQ_BUSY = 1 << 2
BUSY_MARGIN = 3
STATUS_TIMING = 1 << 0 | 1 << 2 | 0x7 << 16  # PAUSED, SEQ_BUSY, PQ_USED

# Results of a run with a pool stall that depend on when each step ran
STALL_DEPENDENT = ("BINNED", "SHED", "RELEASE_MISS", "SHED_STEPS", "SPIKES_DROPPED",
                   "STEP_OVERRUN", "STEP_MAX", "TRIGGERS", "TRIG_LATE", "TRIG_DROPPED",
                   "POOL_STALL")
# Record fields of a stalled window: class, decision step, shed hits, decided, early, trigger
# issued, trigger late, degraded
STALL_RECORD_BITS = 0xFFFFFFFFF | 0x1F << 56
# Counters whose reads also depend on step timing while releases can be late
RELEASE_DEPENDENT = STALL_DEPENDENT + ("STEPS", "RECORDS", "RECORDS_DROPPED")


def descriptor_latency(geometry):
    """Worst case from the last seal of a step to its queued descriptor."""
    return 4 * geometry.ch_per_port + 32


def min_release_delay(geometry, hit_latency):
    return hit_latency + descriptor_latency(geometry)


def effective_latency(window, earlier):
    """HL_eff of a window: its own HIT_LATENCY, or that of an earlier window less three cycles
    per GSN in between, whichever is larger."""
    latency = window.hit_latency
    for previous in earlier:
        if not previous.steps:
            continue
        distance = window.base_gsn - previous.steps[-1].gsn
        latency = max(latency, previous.hit_latency - 3 * distance)
    return latency


def shed_caps(values):
    return values[ADDR_SHED_INPUTS], values[ADDR_SHED_SPIKES1], values[ADDR_SHED_SPIKES2]


def caps_clash(first, second):
    """A shed step of either parameter set reaches the step period of the other."""
    return (step_cycles(*shed_caps(first)) >= second[ADDR_STEP_PERIOD]
            or step_cycles(*shed_caps(second)) >= first[ADDR_STEP_PERIOD])


def read_only(addr):
    if addr in (ADDR_ID, ADDR_STATUS):
        return True
    if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
        return True
    return ADDR_MASK_STATUS <= addr < ADDR_MASK_STATUS + 32


def shadow_refused(addr, data):
    mask, _, legal = SHADOWS[addr]
    if addr not in NUMERIC_SHADOWS:
        return False
    low, high = legal if legal is not None else (0, mask)
    return not low <= data <= high


def mapped(addr):
    if addr & 3:
        return False
    if addr in SHADOWS or addr in GLOBALS or read_only(addr):
        return True
    if ADDR_STUCK_STATUS <= addr < ADDR_STUCK_STATUS + 32:
        return True
    return addr in (ADDR_COMMIT, ADDR_IRQ_STATUS, ADDR_TBL_CMD)


# ==========================================================================
# STIMULUS
# ==========================================================================
class Stimulus:
    def __init__(self, path=None, text=None):
        self.lines = []
        self.flips = []
        self.membrane_flips = []
        self.tready = []
        self.end = None
        order = {"HIT": 0, "WS": 1, "EOS": 2, "APB": 3}
        last = 0
        if text is None:
            with open(path) as handle:
                text = handle.read()
        for number, line in enumerate(text.splitlines()):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            kind = fields[0]
            cycle = int(fields[1])
            if kind == "END":
                self.end = cycle
            elif kind == "TREADY":
                self.tready.append((cycle, int(fields[2])))
            elif kind == "FLIP":
                self.flips.append((cycle, int(fields[2]), int(fields[3]), int(fields[4])))
            elif kind == "MFLIP":
                self.membrane_flips.append((cycle, int(fields[2]), int(fields[3]),
                                            int(fields[4])))
            elif kind == "APB" and fields[2] == "R":
                self.lines.append((cycle, -1, number, fields))
            elif kind in ("WS", "EOS"):
                self.lines.append((cycle + PIN_DELAY, order[kind], number, fields))
            elif kind in order:
                self.lines.append((cycle, order[kind], number, fields))
            else:
                raise ValueError("unknown stimulus line %d: %s" % (number + 1, kind))
            if kind in order:
                last = max(last, cycle)
        if self.end is None:
            self.end = last

        # A pin logged in the last cycle acts in reset or after the run, so it is lost
        self.lines = [line for line in self.lines if line[0] <= self.end]
        self.lines.sort(key=lambda item: (item[0], item[1], item[2]))


class FlipHistory:
    """Stored bit flips of the weight rows, with row rewrites that clear them."""

    def __init__(self, flips):
        self.events = {}
        for cycle, core, bit, row in flips:
            self.events.setdefault((core, row), []).append((cycle, bit))

    def rewrite(self, core, row, cycle):
        if (core, row) in self.events:
            self.events[(core, row)].append((cycle, None))
            self.events[(core, row)].sort(key=lambda item: (item[0], item[1] is not None))

    def errors(self, core, row, cycle):
        """Flipped bits in each half row as seen by a read issued in cycle."""
        history = self.events.get((core, row))
        if not history:
            return 0, 0
        flipped = set()
        for when, bit in history:
            if when >= cycle:
                break
            if bit is None:
                flipped.clear()
            else:
                flipped ^= {bit}
        return sum(1 for bit in flipped if bit < 72), sum(1 for bit in flipped if bit >= 72)

    def flipped_data(self, core, row, cycle):
        history = self.events.get((core, row), [])
        flipped = set()
        for when, bit in history:
            if when > cycle:
                break
            if bit is None:
                flipped.clear()
            else:
                flipped ^= {bit}
        return flipped


# ==========================================================================
# WINDOWS, STEPS AND PARAMETERS
# ==========================================================================
class ParamEntry:
    def __init__(self, shadows, alloc_cycle):
        self.values = dict(shadows)
        self.alloc_cycle = alloc_cycle
        self.users = []
        self.next_alloc = None

    def field(self, addr, lsb=0, width=32):
        return (self.values[addr] >> lsb) & ((1 << width) - 1)

    def free_from(self):
        """First cycle in which the entry no longer counts as allocated, or None."""
        if self.next_alloc is None:
            return None
        pushes = [window.record_cycle for window in self.users]
        if any(push is None for push in pushes):
            return None
        return max([self.next_alloc] + pushes) + 1


class Window:
    def __init__(self, seq, tag, t0, fe, entry, base_gsn):
        self.seq = seq
        self.tag = tag
        self.t0 = t0
        self.length, self.period, self.hit_latency, self.release_delay = fe
        self.entry = entry
        self.base_gsn = base_gsn
        self.last = None  # final last step once known
        self.eos = False
        self.closed_at = None
        self.record_cycle = None
        self.live_until = None
        self.steps = []
        self.shed_hits = 0
        self.masked_hits = 0
        self.degraded = False
        self.poisoned = False
        self.decision = None
        self.minimum = None  # RELEASE_DELAY minimum from HL_eff
        self.inexact = False

    def t_end(self, step):
        return self.t0 + (step + 1) * self.period

    def last_step_seen(self):
        return self.last if self.last is not None else self.length - 1


class Step:
    def __init__(self, gsn, window, index, start, tseal, ports):
        self.gsn = gsn
        self.window = window
        self.index = index
        self.start = start
        self.t_end = window.t_end(index)
        self.tseal = tseal
        self.seal_cycle = [None] * ports
        self.samples = [None] * ports
        self.masked = [0] * ports
        self.release = None
        self.scheduled = None
        self.events = None
        self.run_start = None
        self.end = None


# ==========================================================================
# NOISE CONDITIONER
# ==========================================================================
class Port:
    def __init__(self, index, geometry):
        size = geometry.ch_per_port
        self.index = index
        self.size = size
        self.open_step = 0
        self.pending = {}
        self.dup_window = None
        self.dup = {}
        self.history = np.zeros((HIST_STEPS, size), dtype=bool)
        self.count = np.zeros(size, dtype=np.int64)
        self.auto_mask = np.zeros(size, dtype=bool)
        self.mask_gsn = np.zeros(size, dtype=np.int64)
        self.stuck = np.zeros(size, dtype=bool)
        self.run = np.zeros(size, dtype=np.int64)
        self.prev_had = np.zeros(size, dtype=bool)
        self.prev_amp = np.zeros(size, dtype=np.int64)
        self.clears = {}  # stuck clears by the GSN of the update that applies them
        self.settings = [(-1, GLOBALS[ADDR_MASK_CFG][1], GLOBALS[ADDR_RELEASE_STEPS][1])]
        self.slots = {CLEARS: [], SETTINGS: []}  # GSNs of the updates that hold each, oldest first
        self.stream_free = 0  # earliest cycle the sample stream can start the next flush
        self.update_first = {}  # earliest cycle at which the update of a GSN can be applied
        self.updates = []  # seal cycle, bound, auto masks, stuck masks
        self.intake = []  # FIFO order: (cycle, GSN, None) for a hit, (cycle, GSN, samples) a seal

    def settings_for(self, gsn):
        """MASK_CFG and RELEASE_STEPS of the update of gsn, the newest change held for it or an
        earlier update."""
        for tag, mask_cfg, release_steps in reversed(self.settings):
            if tag <= gsn:
                return mask_cfg, release_steps


def pack(bits):
    return sum(1 << int(index) for index in np.nonzero(bits)[0])


class Engine:
    def __init__(self, geometry, stimulus, merges=None):
        self.geo = geometry
        self.stim = stimulus
        self.merges = dict(merges or {})  # (kind, port, GSN) whose requests move to a later GSN
        self.new_merges = {}
        self.limits = []  # requests merged at the slot limit
        self.undecided = []
        self.unsettled = []
        self.flips = FlipHistory(stimulus.flips)
        self.counters = {name: [] for name in COUNTERS}
        self.step_max = []
        self.warnings = []
        self.apb_mismatch = []
        self.apb_refused = []

        # Registers
        self.shadows = {addr: reset for addr, (_, reset, _) in SHADOWS.items()}
        self.globals = {addr: reset for addr, (_, reset) in GLOBALS.items()}
        self.global_history = {addr: [(-1, reset)] for addr, (_, reset) in GLOBALS.items()}
        self.commit_pending = True
        self.shadows_written = False  # an accepted shadow write since the last COMMIT
        self.fe = None
        self.entries = []
        self.scrub_seen = False

        # Tables
        geo = geometry
        self.ch_ped = np.zeros(geo.num_ch, dtype=np.int64)
        self.ch_thr = np.zeros(geo.num_ch, dtype=np.int64)
        self.ch_input = np.zeros(geo.num_ch, dtype=np.int64)
        self.ch_mapped = np.zeros(geo.num_ch, dtype=bool)
        self.ch_enable = np.zeros(geo.num_ch, dtype=bool)
        self.weights = np.zeros((geo.cores, 512, ROW_LANES), dtype=np.int64)
        self.nrn_thr = np.zeros((3, 256), dtype=np.int64)
        self.nrn_decay = np.zeros((3, 256), dtype=np.int64)

        # Rows written since reset, the others read back undefined
        self.ch_written = np.zeros(geo.num_ch, dtype=bool)
        self.weight_written = np.zeros((geo.cores, 512), dtype=bool)
        self.nrn_written = np.zeros((3, 256), dtype=bool)

        # Windows and steps
        self.windows = []
        self.open_window = None
        self.tags = {}
        self.steps = []
        self.timer_seal = 0
        self.ports = [Port(p, geo) for p in range(geo.ports)]

        # Sequencer and outputs
        self.next_run = 0
        self.last_end = 0
        self.last_release = -1
        self.out_steps = []
        self.records = []
        self.triggers = []
        self.trigger_gsn = []
        self.drain_reads = []
        self.region = None
        self.inexact_from = None  # first GSN of a window below its RELEASE_DELAY minimum
        self.late_steps = range(0)  # steps whose release the model does not know
        self.fifo_risks = []  # (GSN, port, hits, covered) of seals with too long a backlog
        self.pileups = []  # (GSN, channel, hits, sum, first, last) of samples with several hits
        self.trig_last = -1
        self.trig_pending = []
        self.state = None
        self.running = None
        self.membrane_flips = sorted(stimulus.membrane_flips)  # (cycle, core, row, bit)
        self.membrane_undecided = []  # (cycle, core, reason)
        self.weight_undecided = []  # (cycle, core, row, completion of the TBL_CMD)
        self.membrane_lost = []  # (cycle, core, gsn of the write-back)
        self.reads = []
        self.staging_defined = [0xFFFFFFFF] * 4
        self.irq_clears = []
        self.irq_sets = {bit: [] for bit in range(12)}  # (first, last, certain) set cycles

    # ----------------------------------------------------------------------
    def count(self, name, cycle, amount=1, bound=None):
        """Counts an event of the model's cycle. bound gives the last cycle in which the design
        may count it, as a cycle or a function called once the run is over."""
        if amount:
            self.counters[name].append((cycle, amount, cycle if bound is None else bound))

    def irq_set(self, bit, first, last=None, certain=True):
        """An event that sets an interrupt status bit in cycle first, or in a cycle from first to
        last when the model does not know its reference cycle exactly. last may be a function
        called once the run is over."""
        self.irq_sets[bit].append((first, first if last is None else last, certain))

    def release_bound(self, gsn):
        """Release of GSN gsn once the run is over, also for a step that has not begun yet."""
        def bound():
            step = self.steps[gsn] if 0 <= gsn < len(self.steps) else None
            return (UNBOUNDED if step is None or step.release is None
                    or step.gsn in self.late_steps else step.release)
        return bound

    def global_at(self, addr, cycle):
        """Value of a live register as seen in cycle (writes of that cycle not yet visible)."""
        value = None
        for when, data in self.global_history[addr]:
            if when >= cycle:
                break
            value = data
        return value

    # ======================================================================
    # REAL TIME
    # ======================================================================
    def advance(self, cycle):
        window = self.open_window
        while window is not None:
            current = len(window.steps) - 1
            if window.last is not None and window.last == current or current == window.length - 1:
                window.last = current
                if window.t_end(current) <= cycle:
                    self.close_window(window)
                    window = None
                break
            start = window.t_end(current)
            if start > cycle:
                break
            self.new_step(window, current + 1)

        while self.timer_seal < len(self.steps) and self.steps[self.timer_seal].tseal <= cycle:
            step = self.steps[self.timer_seal]
            for port in self.ports:
                if port.open_step <= step.gsn:
                    self.seal_port(port, step.gsn, step.tseal)
                    port.open_step = step.gsn + 1
            self.timer_seal += 1

        self.run_backend(cycle)

    def new_step(self, window, index):
        gsn = len(self.steps)
        t_end = window.t_end(index)
        tseal = t_end + window.hit_latency
        if self.steps:
            tseal = max(tseal, self.steps[-1].tseal)
        step = Step(gsn, window, index, window.t0 + index * window.period, tseal, self.geo.ports)
        self.steps.append(step)
        window.steps.append(step)

    def close_window(self, window):
        window.closed_at = window.t_end(window.last)
        window.live_until = window.steps[-1].tseal
        self.open_window = None

    def rt_gsn(self, cycle):
        gsn = len(self.steps) - 1
        while gsn >= 0 and self.steps[gsn].start > cycle:
            gsn -= 1
        return gsn

    # ======================================================================
    # WINDOW START AND EOS
    # ======================================================================
    def pq_used(self, cycle):
        used = 0
        for entry in self.entries:
            if entry.alloc_cycle >= cycle:
                continue
            free = entry.free_from()
            if free is None or free > cycle:
                used += 1
        return used

    def allocated(self, cycle):
        entries = []
        for entry in self.entries:
            free = entry.free_from()
            if entry.alloc_cycle < cycle and (free is None or free > cycle):
                entries.append(entry)
        return entries

    def commit_refused(self, cycle):
        """COMMIT decided in cycle: the shadows against themselves and every allocated entry."""
        sets = [self.shadows] + [entry.values for entry in self.allocated(cycle)]
        return any(caps_clash(self.shadows, values) for values in sets)

    def window_start(self, cycle, tag):
        live = self.tags.get(tag)
        refuse = (self.open_window is not None
                  or self.global_at(ADDR_CTRL, cycle) & 1
                  or cycle < INIT_CYCLES
                  or (live is not None and (live.live_until is None or cycle < live.live_until))
                  or (self.commit_pending and self.pq_used(cycle) >= PQ_DEPTH)
                  or (not self.commit_pending and self.pq_used(cycle) == 0))
        if refuse:
            self.count("WIN_REFUSED", cycle)
            self.irq_set(IRQ_WIN_REFUSED, cycle + IRQ_AFTER_START)
            return
        if self.commit_pending:
            entry = ParamEntry(self.shadows, cycle)
            if self.entries:
                self.entries[-1].next_alloc = cycle
            self.entries.append(entry)
            self.fe = (self.shadows[ADDR_WIN_LENGTH], self.shadows[ADDR_STEP_PERIOD],
                       self.shadows[ADDR_HIT_LATENCY], self.shadows[ADDR_RELEASE_DELAY])
            self.commit_pending = False
        elif self.shadows_written:
            self.warnings.append("window_start with start cycle %d shares the newest entry, the "
                                 "shadows written since the last COMMIT are not taken" % cycle)
        entry = self.entries[-1]
        window = Window(len(self.windows), tag, cycle, self.fe, entry, len(self.steps))
        entry.users.append(window)
        self.windows.append(window)
        self.tags[tag] = window
        self.open_window = window
        self.count("WIN_OPENED", cycle)
        if window.release_delay > DESC_SPAN * window.period:
            self.warnings.append("window %d: RELEASE_DELAY %d exceeds %d step periods" % (
                window.seq, window.release_delay, DESC_SPAN))
        latency = effective_latency(window, self.windows[:-1])
        window.minimum = min_release_delay(self.geo, latency)
        if window.release_delay < window.minimum:
            window.inexact = True
            if self.inexact_from is None:
                self.inexact_from = window.base_gsn
            self.warnings.append("window %d: RELEASE_DELAY %d is below its minimum %d "
                                 "(HL_eff %d)" % (window.seq, window.release_delay,
                                                  window.minimum, latency))
        self.new_step(window, 0)

    def end_of_sequence(self, cycle):
        window = self.open_window
        if window is None:
            return
        window.eos = True
        if window.last is None:
            window.last = (cycle - window.t0) // window.period

    # ======================================================================
    # INGEST
    # ======================================================================
    def hit(self, cycle, port_index, word):
        geo = self.geo
        port = self.ports[port_index]
        self.count("ACCEPTED", cycle + COUNTER_LAG - 1)

        # The ingest checks take two cycles, so a rejection is an event two cycles after its hit
        judged = cycle + INGEST_CHECK_CYCLES
        if bin(word).count("1") & 1:
            self.count("REJ_PARITY", judged)
            return
        tag = (word >> 26) & 0x1F
        channel = (word >> 18) & 0xFF
        stamp = (word >> 8) & 0x3FF
        amp = word & 0xFF
        if channel >= geo.num_ch or channel // geo.ch_per_port != port_index:
            self.count("REJ_RANGE", judged)
            return
        window = self.tags.get(tag)
        if window is not None and window.t0 >= cycle:
            window = self.previous_with_tag(tag, cycle)
        if window is None or stamp > window.last_step_seen():
            self.count("REJ_TIMESTAMP", judged)
            return
        gsn = window.base_gsn + stamp
        if gsn > self.rt_gsn(cycle) or gsn < port.open_step:
            self.count("REJ_TIMESTAMP", judged)
            return
        if port.dup_window is not window:
            port.dup_window = window
            port.dup = {}
        local = channel - port_index * geo.ch_per_port
        if port.dup.get(local) == (stamp, amp):
            self.count("REJ_DUPLICATE", judged)
            return
        port.dup[local] = (stamp, amp)
        if gsn > port.open_step:
            for sealed in range(port.open_step, gsn):
                self.seal_port(port, sealed, cycle)
            port.open_step = gsn
        port.pending.setdefault(gsn, []).append((cycle, local, amp))
        port.intake.append((cycle, gsn, None))

    def previous_with_tag(self, tag, cycle):
        for window in reversed(self.windows):
            if window.tag == tag and window.t0 < cycle:
                return window
        return None

    # ======================================================================
    # CONDITIONER
    # ======================================================================
    def seal_port(self, port, gsn, cycle):
        geo = self.geo
        step = self.steps[gsn]
        first = port.index * geo.ch_per_port
        channels = slice(first, first + geo.ch_per_port)
        ped = self.ch_ped[channels]
        thr = self.ch_thr[channels]
        usable = self.ch_enable[channels] & self.ch_mapped[channels]

        mask_cfg, release_steps = port.settings_for(gsn)
        mask_on = mask_cfg & 0x7F
        mask_off = (mask_cfg >> 8) & 0x7F
        stuck_steps = (mask_cfg >> 16) & 0xFF

        blocked = ~usable | port.auto_mask | port.stuck

        # Stuck clears written before the seal take effect with this update, unless a later
        # clear found every slot held and took the latest one over
        cleared = port.clears.pop(gsn, np.zeros(port.size, dtype=bool))
        later = self.merges.get((CLEARS, port.index, gsn))
        if later is not None:
            port.clears[later] = port.clears.get(later, np.zeros(port.size, dtype=bool)) | cleared
            cleared = np.zeros(port.size, dtype=bool)
        port.stuck[cleared] = False
        total = np.zeros(port.size, dtype=np.int64)
        hits = np.zeros(port.size, dtype=np.int64)
        occupied = np.zeros(port.size, dtype=bool)
        had = np.zeros(port.size, dtype=bool)
        first_amp = np.zeros(port.size, dtype=np.int64)
        taken_first = np.zeros(port.size, dtype=np.int64)
        taken_last = np.zeros(port.size, dtype=np.int64)
        masked = 0
        pending = port.pending.pop(gsn, [])
        if pending:
            bound = self.release_bound(gsn)
            ped_list = ped.tolist()
            thr_list = thr.tolist()
            blocked_list = blocked.tolist()
            for when, local, amp in pending:
                effective = max(amp - ped_list[local], 0)
                over = effective > thr_list[local]
                if over:
                    occupied[local] = True
                if not had[local]:
                    had[local] = True
                    first_amp[local] = amp
                if blocked_list[local]:
                    masked += 1
                    self.count("MASKED", when, bound=bound)
                elif not over:
                    self.count("REJ_THRESHOLD", when, bound=bound)
                else:
                    if not hits[local]:
                        taken_first[local] = when
                    taken_last[local] = when
                    total[local] += effective
                    hits[local] += 1

        touched = np.nonzero(hits)[0]
        for local in np.nonzero(hits > 1)[0].tolist():
            self.pileups.append((gsn, first + local, int(hits[local]), int(total[local]),
                                 int(taken_first[local]), int(taken_last[local])))
        step.samples[port.index] = (self.ch_input[channels][touched], np.minimum(total[touched], 255),
                                    hits[touched])
        step.masked[port.index] = masked
        step.seal_cycle[port.index] = cycle

        # The stream carries the samples and the seal token of one step after the other, one
        # item per cycle, and a step's update is made while its own samples go out
        flush = max(cycle, port.stream_free)
        port.update_first[gsn] = flush
        port.stream_free = flush + len(touched) + 1
        port.intake.append((cycle, gsn, len(touched)))

        # Rate counters
        row = gsn % HIST_STEPS
        port.count += occupied.astype(np.int64) - port.history[row].astype(np.int64)
        port.history[row] = occupied

        # Auto masks
        release = port.auto_mask & (port.count <= mask_off) & (gsn - port.mask_gsn >= release_steps)
        engage = ~port.auto_mask & (port.count >= mask_on) & (mask_on != 0)
        port.auto_mask = (port.auto_mask & ~release) | engage
        port.mask_gsn[engage] = gsn

        # Stuck runs
        same = had & port.prev_had & (first_amp == port.prev_amp) & ~cleared
        port.run = np.where(same, port.run + 1, had.astype(np.int64))
        port.run[cleared] = 0
        port.prev_had = had & ~cleared
        port.prev_amp = first_amp
        if stuck_steps:
            newly = ~port.stuck & (port.run >= stuck_steps)
            port.stuck |= newly
            self.count("STUCK_EVENTS", cycle, int(newly.sum()), bound=self.release_bound(gsn))
            if newly.any():
                # The STUCK_STATUS change falls between the seal and the release of the step
                bound = self.release_bound(gsn)
                self.irq_set(IRQ_STUCK, cycle + IRQ_AFTER_STUCK_CHANGE,
                             lambda: bound() + IRQ_AFTER_STUCK_CHANGE)
        # Only updates that change a mask are kept for the status reads
        if release.any() or engage.any() or cleared.any() or stuck_steps and newly.any():
            port.updates.append((cycle, self.release_bound(gsn), pack(port.auto_mask),
                                 pack(port.stuck)))

    # ======================================================================
    # INGEST FIFO BACKLOG
    # ======================================================================
    def fifo_backlog(self, port):
        """Upper bound on the hits of each step waiting in the port's ingest FIFO at the step's
        seal, as {GSN: hits}."""
        # The conditioner is taken to be as slow as the intake figures allow: one hit per cycle,
        # INTAKE_LAG cycles after acceptance at the earliest, a seal starting once the last hit
        # has left the two-stage pipeline, the sealing entry has come through the ingest checks
        # and the flush of the step before has handed over its seal token, and the next hit three
        # cycles after the seal starts. Later takes only raise the count, so it is never low.
        waiting = collections.deque()
        free = last_take = stream_free = -UNBOUNDED
        backlog = {}
        for cycle, gsn, samples in port.intake:
            if samples is None:
                take = max(cycle + INTAKE_LAG, free)
                last_take = take
                free = take + 1
                waiting.append((take, gsn))
                continue
            # Count every hit of the step not yet taken in the seal cycle, those still in the
            # ingest checks included. That is up to INTAKE_LAG more than the hits that delay the
            # seal. A hit seal before the timer seal counts only the hits still waiting at the
            # timer seal, because the release minimum is measured from there.
            while waiting and (waiting[0][0] <= cycle or waiting[0][1] < gsn):
                waiting.popleft()
            reference = max(cycle, self.steps[gsn].tseal) if gsn < len(self.steps) else cycle
            if cycle <= self.stim.end:
                backlog[gsn] = min(sum(1 for take, hit_gsn in waiting
                                       if hit_gsn == gsn and take > reference), FIFO_DEPTH)
            start = max(last_take, cycle) + INTAKE_LAG
            start = max(start, stream_free)
            stream_free = start + SEAL_CYCLES + samples
            free = max(free, start + SEAL_CYCLES)
        return backlog

    def fifo_risk(self):
        """Steps of windows at or above their RELEASE_DELAY minimum whose release the model
        cannot know, because a port can have more hits waiting at their seal than the window's
        margin covers, as (GSN, port, hits, covered) in GSN order."""
        # Every cycle above the minimum covers one more waiting hit
        risky = []
        for port in self.ports:
            for gsn, hits in self.fifo_backlog(port).items():
                if gsn >= len(self.steps):
                    continue
                window = self.steps[gsn].window
                if window.inexact:
                    continue
                covered = FIFO_COVERED + window.release_delay - window.minimum
                if hits > covered:
                    risky.append((gsn, port.index, hits, covered))
        return sorted(risky)

    # ======================================================================
    # POOLING AND RELEASE
    # ======================================================================
    def complete(self, step):
        if step.events is not None:
            return True
        if any(cycle is None for cycle in step.seal_cycle):
            return False
        geo = self.geo
        value = np.zeros(geo.num_inputs, dtype=np.int64)
        hits = np.zeros(geo.num_inputs, dtype=np.int64)
        for inputs, values, counts in step.samples:
            np.add.at(value, inputs, values)
            np.add.at(hits, inputs, counts)
        value = np.minimum(value, 255)
        present = np.nonzero(hits)[0]
        order = np.lexsort((present, -value[present]))
        present = present[order]
        step.events = (present, value[present], hits[present])
        return True

    def release(self, gsn):
        """Release cycle of a step, or None while it cannot be known yet."""
        step = self.steps[gsn]
        if step.release is not None:
            return step.release
        if not self.complete(step):
            return None
        previous = self.last_release if gsn == 0 else self.release(gsn - 1)
        if previous is None:
            return None
        scheduled = max(step.t_end + step.window.release_delay, previous)
        step.scheduled = scheduled

        # At or above the minimum the step is always ready by then. Below it, the model keeps a
        # schedule of its own only to run the steps, and release_region marks what it cannot know.
        ready = max(step.seal_cycle) + descriptor_latency(self.geo)
        step.release = scheduled
        if ready > scheduled:
            step.release = ready
            self.count("RELEASE_MISS", scheduled, bound=ready)
            self.irq_set(IRQ_RELEASE_MISS, scheduled + 1 + IRQ_AFTER_RELEASE,
                         ready + IRQ_AFTER_RELEASE)
        return step.release

    def pool_overflow(self, from_t_end=False, first_gsn=0):
        """Lanes whose pool can exceed its depth, as (lane, events, cycle) at the first excess."""
        # A lane writes a step's n events into its pool no earlier than 2n cycles after the last
        # port sealed the step (its flush and low-digit passes come first), and frees them when
        # the step ends at the sequencer. A step that has not ended is held to the end of the run.
        # From T_end instead, the count can only be above the pool's true content.
        geo = self.geo
        changes = [[] for _ in range(geo.ports)]
        for step in self.steps[first_gsn:]:
            present = set()
            for sample in step.samples:
                if sample is not None:
                    present.update(int(index) for index in sample[0])
            per_lane = np.bincount([index // geo.ch_per_port for index in present],
                                   minlength=geo.ports)
            end = step.end if step.end is not None else self.stim.end + 1
            seals = [cycle for cycle in step.seal_cycle if cycle is not None]
            sealed = max(seals) if len(seals) == geo.ports else step.t_end
            for lane in np.nonzero(per_lane)[0]:
                events = int(per_lane[lane])
                written = step.t_end if from_t_end else sealed + 2 * events
                changes[lane].append((written, events))
                changes[lane].append((end, -events))

        excess = []
        for lane, lane_changes in enumerate(changes):
            held = 0
            for cycle, delta in sorted(lane_changes):
                held += delta
                if held > POOL_DEPTH:
                    excess.append((lane, held, cycle))
                    break
        return excess

    def desc_overflow(self, from_t_end=False, first_gsn=0):
        """Cycles in which the descriptor queue can hold DESC_DEPTH steps, as (steps, cycle) at
        the first one, or None."""
        # A step's descriptor is queued no earlier than the last port seal of the step and
        # leaves at the start. A step that has not started is held to the end of the run.
        changes = []
        for step in self.steps[first_gsn:]:
            seals = [cycle for cycle in step.seal_cycle if cycle is not None]
            sealed = max(seals) if len(seals) == self.geo.ports else step.t_end
            queued = step.t_end if from_t_end else sealed
            start = step.run_start if step.run_start is not None else self.stim.end + 1
            if queued < start:
                changes.append((queued, 1))
                changes.append((start, -1))
        held = 0
        for cycle, delta in sorted(changes, key=lambda change: (change[0], change[1])):
            held += delta
            if held >= DESC_DEPTH:
                return held, cycle
        return None

    # ======================================================================
    # POOL STALL AND FULL DESCRIPTOR QUEUE
    # ======================================================================
    def hold_onset(self, first_gsn=0):
        """First cycle in which a pool or the descriptor queue can be full, counting every step
        from T_end, or None."""
        cycles = [cycle for _, _, cycle in self.pool_overflow(from_t_end=True, first_gsn=first_gsn)]
        desc = self.desc_overflow(from_t_end=True, first_gsn=first_gsn)
        if desc is not None:
            cycles.append(desc[1])
        return min(cycles, default=None)

    def stall_region(self):
        """Steps and windows a pool stall or a full descriptor queue can reach, or an error text
        when the run cannot be resynchronised after it. None when neither can occur."""
        if not self.pool_overflow() and self.desc_overflow() is None:
            return None

        # Neither can be full before the first excess counted from T_end, so every step that
        # started before it ran exactly as predicted
        onset = self.hold_onset()
        first = next((step.gsn for step in self.steps
                      if step.end is None or step.run_start >= onset), len(self.steps))

        # A STEPS read that counts every GSN, with no window open, shows the sequencer idle.
        # The first window after such a read, and after the onset, starts on an idle engine.
        resync = None
        for window in self.windows:
            if window.t0 <= onset or window.base_gsn < first:
                continue
            if any(onset < cycle < window.t0 and count == window.base_gsn
                   for cycle, count in self.drain_reads):
                resync = window
                break
        if resync is None:
            return "no STEPS read shows the engine drained after the stall from cycle %d" % onset
        drained = max(cycle for cycle, count in self.drain_reads
                      if onset < cycle < resync.t0 and count == resync.base_gsn)
        last = resync.base_gsn

        if self.hold_onset(first_gsn=last) is not None:
            return "a pool or the descriptor queue can fill again after the resynchronised " \
                "window %d" % resync.seq
        late = [step.gsn for step in self.steps[:last] if step.end is None or step.end > drained]
        if late:
            return "step %d ends after the drained read in cycle %d" % (late[0], drained)
        if any(onset <= cycle <= resync.t0 and level == 0 for cycle, level in self.stim.tready):
            return "TREADY low during the stall"

        # Triggers of the stalled windows are issued by the drained read plus their latency and
        # one cycle each
        windows = [window for window in self.windows
                   if window.base_gsn + len(window.steps) > first and window.base_gsn < last]
        bound = drained + TRIG_PATH
        for window in windows:
            latency = window.entry.values[ADDR_TRIG_LATENCY]
            bound = max(bound, window.t_end(window.last_step_seen()) + latency)
        earlier = [issue for issue, gsn in self.trigger_gsn if gsn < first]
        if earlier:
            bound = max(bound, max(earlier))
        bound += len(windows)
        after = [issue for issue, gsn in self.trigger_gsn if gsn >= last]
        if after and min(after) <= bound:
            return "trigger at %d of the resynchronised window can follow a stalled one" % (
                min(after))
        return {"onset": onset, "first": first, "last": last, "windows": windows,
                "drained": drained, "trig_until": bound}

    # ======================================================================
    # RELEASE BELOW THE MINIMUM
    # ======================================================================
    def release_region(self):
        """Steps and windows whose release the model cannot know, because a window runs below
        its RELEASE_DELAY minimum or a port's FIFO backlog at a seal can exceed what the minimum
        covers, or an error text. None when neither occurs."""
        below = self.inexact_from
        risky = self.fifo_risk()
        stall = self.stall_region()
        if isinstance(stall, dict):
            # A queue hold can stop the conditioner, so the backlog bound does not hold in the
            # stall region, and there the steps are not predicted anyway
            risky = [risk for risk in risky
                     if not stall["first"] <= risk[0] < stall["last"]]
        self.fifo_risks = risky
        if risky and (below is None or risky[0][0] < below):
            below = risky[0][0]
        if below is None:
            return None

        # Every earlier step was released exactly, so no step can be late before the nominal
        # release of the window's first step. A step that starts from then on can find a late
        # step among the descriptors that decide its shed mode.
        step = self.steps[below]
        onset = step.scheduled
        if onset is None:
            onset = step.t_end + step.window.release_delay
        first = next((step.gsn for step in self.steps[:below]
                      if step.end is None or step.run_start >= onset), below)

        # The first window after a drained STEPS read and after the last window below its
        # minimum starts on an idle engine, as after a pool stall
        last_inexact = max([window.seq for window in self.windows if window.inexact]
                           + [self.steps[gsn].window.seq for gsn, _, _, _ in risky])
        resync = None
        for window in self.windows:
            if window.seq <= last_inexact or window.t0 <= onset:
                continue
            if any(onset < cycle < window.t0 and count == window.base_gsn
                   for cycle, count in self.drain_reads):
                resync = window
                break
        if resync is None:
            last = len(self.steps)
            drained = trig_until = SKIP_ALL
        else:
            last = resync.base_gsn
            drained = max(cycle for cycle, count in self.drain_reads
                          if onset < cycle < resync.t0 and count == last)
            late = [gsn for gsn in range(last)
                    if self.steps[gsn].end is None or self.steps[gsn].end > drained]
            if late:
                return "step %d ends after the drained read in cycle %d" % (late[0], drained)
            trig_until = drained + TRIG_PATH
        if any(onset <= cycle <= (drained if resync else self.stim.end) and level == 0
               for cycle, level in self.stim.tready):
            return "TREADY low while steps can be released late"

        windows = [window for window in self.windows
                   if window.base_gsn + len(window.steps) > first and window.base_gsn < last]
        if resync is not None:
            for window in windows:
                latency = window.entry.values[ADDR_TRIG_LATENCY]
                trig_until = max(trig_until, window.t_end(window.last_step_seen()) + latency)
            trig_until += len(windows)
            after = [issue for issue, gsn in self.trigger_gsn if gsn >= last]
            if after and min(after) <= trig_until:
                return "trigger at %d of the resynchronised window can follow a late one" % (
                    min(after))

        # A step released no later than its last seal cannot be complete. Were every step
        # before it on time, it would be released at its nominal cycle, so some step misses.
        nominal = self.last_release
        if first > 0 and self.steps[first - 1].release is not None:
            nominal = self.steps[first - 1].release
        certain = 0
        for step in self.steps[first:last]:
            if any(cycle is None for cycle in step.seal_cycle):
                break
            nominal = max(step.t_end + step.window.release_delay, nominal)
            if nominal <= max(step.seal_cycle):
                certain = 1
                break
        return {"onset": onset, "first": first, "last": last, "windows": windows,
                "drained": drained, "trig_until": trig_until, "release": True,
                "misses": (certain, last - below), "below": below,
                "fifo": bool(risky) and below == risky[0][0]}

    # ======================================================================
    # SEQUENCER
    # ======================================================================
    def run_backend(self, cycle):
        while self.next_run < len(self.steps):
            step = self.steps[self.next_run]
            release = self.release(step.gsn)
            if release is None:
                return
            start = max(release, self.last_end)
            if start > cycle:
                return
            waiting = 0
            ahead = step.gsn + 1
            while waiting < SHED_BACKLOG and ahead < len(self.steps):
                later = self.release(ahead)
                if later is None or later > start:
                    break
                waiting += 1
                ahead += 1
            self.execute(step, start, waiting >= SHED_BACKLOG)
            self.next_run += 1

    def layer_params(self, entry, cfg_addr, thr_addr, layer, size):
        cfg = entry.values[cfg_addr]
        per_decay = self.nrn_decay[layer, :size] if cfg >> 10 & 1 else None
        per_thr = self.nrn_thr[layer, :size] if cfg >> 11 & 1 else None
        return LayerParams(size, cfg & 0xFF, cfg >> 8 & 1, cfg >> 9 & 1, entry.values[thr_addr],
                           per_decay, per_thr)

    def read_rows(self, cores, row, cycle, window):
        """Weight row of several cores as read by the datapath, with SECDED effects."""
        geo = self.geo
        lanes = geo.lanes
        data = self.weights[cores, row, :lanes].copy()
        # The counters show the read from the set cycle of its interrupt status bit
        counted = cycle + IRQ_AFTER_BUS_CYCLE - COUNTER_LAG
        for position, core in enumerate(cores):
            errors = self.flips.errors(core, row, cycle)
            for half, flipped in enumerate(errors):
                if flipped == 1:
                    self.count("SEC_CORRECTED", counted)
                    self.irq_set(IRQ_SEC, cycle + IRQ_AFTER_BUS_CYCLE)
                elif flipped >= 2:
                    self.count("DED", counted)
                    self.irq_set(IRQ_DED, cycle + IRQ_AFTER_BUS_CYCLE)
                    window.poisoned = True
                    data[position, half * 8:min(lanes, half * 8 + 8)] = 0
        return data.reshape(-1)

    def membrane_cores(self, layer):
        """Cores that hold a layer's membrane row: layer 1 in row 0 of every core, layer 2 in
        row 1 of the layer 2 cores and the classes in row 1 of the readout core."""
        if layer == 0:
            return range(self.geo.cores), 0
        if layer == 1:
            return range(self.geo.l2_cores), 1
        return [self.geo.ro_core], 1

    def read_membrane_row(self, step, layer, compare, membranes):
        """A layer's compare in cycle compare reads its row, and the row is written back in
        compare + 7. A flip of cycle c is read when c lies before the compare, is overwritten
        when it lies in compare to compare + 6 and waits for a later compare from compare + 7
        on. Bit 17 * lane + k of a row is bit k of the lane's word, with the parity in k = 16.
        A word with odd parity is used as read, and each core with such a word counts once."""
        cores, row = self.membrane_cores(layer)
        lanes = self.geo.lanes
        kept = []
        words = {}
        for flip in self.membrane_flips:
            cycle, core, flip_row, bit = flip
            if core not in cores or flip_row != row or cycle >= compare + MEMBRANE_WRITE_BACK:
                kept.append(flip)
            elif cycle < INIT_CYCLES:
                self.membrane_undecided.append((cycle, core, "lies in init, which may or may "
                                                "not clear it"))
            elif cycle >= compare:
                self.membrane_lost.append((cycle, core, step.gsn))
            elif bit >= MEMBRANE_WORD * lanes:
                self.membrane_undecided.append((cycle, core, "is bit %d of a row of %d lanes"
                                                % (bit, lanes)))
            else:
                words.setdefault((core, bit // MEMBRANE_WORD), set()).symmetric_difference_update(
                    {bit % MEMBRANE_WORD})
        self.membrane_flips = kept

        membranes = membranes.copy()
        failed = set()
        for (core, lane), bits in sorted(words.items()):
            neuron = lane if layer == 2 else core * lanes + lane
            change = sum(1 << bit for bit in bits if bit < 16)
            membranes[neuron] = to_signed16((int(membranes[neuron]) & 0xFFFF) ^ change)
            if len(bits) % 2:
                failed.add(core)
        for core in sorted(failed):
            self.count("PARITY_ERRORS", compare)
            step.window.poisoned = True
            self.irq_set(IRQ_PARITY, compare + IRQ_AFTER_COMPARE)
        return membranes

    def execute(self, step, start, shed):
        geo = self.geo
        window = step.window
        entry = window.entry
        last = step.index == window.last
        if step.index == 0:
            self.state = {
                "m1": np.zeros(geo.n1, dtype=np.int64),
                "m2": np.zeros(geo.n2, dtype=np.int64),
                "mro": np.zeros(geo.classes, dtype=np.int64),
                "carry": np.zeros(geo.n2, dtype=np.int64),
                "counts": np.zeros(geo.classes, dtype=np.int64),
            }
        state = self.state
        self.running = step
        caps = None
        if shed:
            caps = (entry.values[ADDR_SHED_INPUTS], entry.values[ADDR_SHED_SPIKES1],
                    entry.values[ADDR_SHED_SPIKES2])
        inputs, values, hits = step.events
        l1 = self.layer_params(entry, ADDR_L1_CFG, ADDR_L1_THR, 0, geo.n1)
        l2 = self.layer_params(entry, ADDR_L2_CFG, ADDR_L2_THR, 1, geo.n2)
        ro = self.layer_params(entry, ADDR_RO_CFG, ADDR_RO_THR, 2, geo.classes)
        l2_cfg = entry.values[ADDR_L2_CFG]
        ro_cfg = entry.values[ADDR_RO_CFG]
        recurrent = bool(l2_cfg >> 12 & 1) and not last
        spike_mode = bool(ro_cfg >> 12 & 1)
        rule = ro_cfg >> 13 & 3

        # Layer 1
        n_in = len(inputs) if caps is None else min(len(inputs), caps[0])
        all_cores = list(range(geo.cores))
        acc1 = np.zeros(geo.n1, dtype=np.int64)
        for position in range(n_in):
            row = self.read_rows(all_cores, int(inputs[position]), start + 3 + position, window)
            acc1 += l1_contribution(row, int(values[position]))
        state["m1"] = self.read_membrane_row(step, 0, start + n_in + 6, state["m1"])
        _, spikes1, state["m1"] = fire(state["m1"], acc1, l1, last)

        # Layer 2
        sources1 = np.nonzero(spikes1)[0]
        _, n_s1, _ = shed_cut([], len(sources1), 0, caps)
        l2_cores = list(range(geo.l2_cores))
        acc2 = state["carry"].copy()
        for position in range(n_s1):
            row = self.read_rows(l2_cores, geo.w2_row(int(sources1[position])),
                                 start + n_in + 8 + position, window)
            acc2 += spike_contribution(row)
        state["m2"] = self.read_membrane_row(step, 1, start + n_in + n_s1 + 11, state["m2"])
        _, spikes2, state["m2"] = fire(state["m2"], acc2, l2, last)

        # Readout and recurrent carry
        sources2 = np.nonzero(spikes2)[0]
        _, _, n_s2 = shed_cut([], 0, len(sources2), caps)
        acc_ro = np.zeros(geo.classes, dtype=np.int64)
        carry = np.zeros(geo.n2, dtype=np.int64)
        for position in range(n_s2):
            cycle = start + n_in + n_s1 + 13 + position
            source = int(sources2[position])
            acc_ro += spike_contribution(self.read_rows([geo.ro_core], geo.w3_row(source), cycle,
                                                        window))
            if recurrent:
                carry += spike_contribution(self.read_rows(l2_cores, geo.wrec_row(source), cycle,
                                                           window))
        state["carry"] = carry
        state["mro"] = self.read_membrane_row(step, 2, start + step_cycles(n_in, n_s1, n_s2) - 2,
                                              state["mro"])
        if spike_mode:
            _, spikes_ro, state["mro"] = fire(state["mro"], acc_ro, ro, last)
            state["counts"] = np.minimum(state["counts"] + spikes_ro, COUNT_MAX)
            class_values = state["counts"].copy()
        else:
            class_values, state["mro"] = readout_membrane(state["mro"], acc_ro, ro, last)
            spikes_ro = np.zeros(geo.classes, dtype=bool)

        # Step accounting
        cycles = step_cycles(n_in, n_s1, n_s2)
        end = start + cycles
        decision_cycle = end - 1
        self.last_end = end
        step.run_start = start
        step.end = end
        binned = int(hits[:n_in].sum())
        shed_hits = int(hits.sum()) - binned
        # The specification gives these counters no closer cycle than the step's run, so a
        # read may see them from its start to E + 3
        done = end + TRIG_PATH
        self.count("STEPS", start, bound=done)
        self.count("BINNED", start, binned, bound=done)
        self.count("SHED", start, shed_hits, bound=done)
        if shed:
            self.count("SHED_STEPS", start, bound=done)
            window.degraded = True
            self.count("SPIKES_DROPPED", start,
                       len(sources1) - n_s1 + len(sources2) - n_s2, bound=done)

        self.step_max.append((decision_cycle, cycles))
        window.shed_hits += shed_hits
        window.masked_hits += sum(step.masked)
        self.out_steps.append((decision_cycle, step, start, cycles, shed, n_in, n_s1, n_s2,
                               state["m1"].copy(), state["m2"].copy(), state["mro"].copy(),
                               spikes1, spikes2, spikes_ro, class_values))

        # Decision and trigger
        if window.decision is None:
            verdict = decide(rule, class_values, to_signed16(entry.values[ADDR_CLASS_THR]), last,
                             step.index)
            if verdict is not None:
                decided, result, is_logit = verdict
                window.decision = {"decided": decided, "result": result, "logit": is_logit,
                                   "step": step.index if decided else window.last,
                                   "early": decided and not last, "issued": False, "late": False}
                self.schedule_trigger(window, step, end + TRIG_PATH)

        if last:
            self.write_record(window, end + TRIG_PATH)

    def schedule_trigger(self, window, step, arrival):
        entry = window.entry
        decision = window.decision
        wanted = trigger_wanted(decision["decided"], decision["result"], decision["logit"],
                                entry.values[ADDR_TRIG_CLASS_MASK],
                                to_signed16(entry.values[ADDR_TRIG_LOGIT_THR]))
        if not wanted:
            return
        self.trig_pending = [issue for issue in self.trig_pending if issue >= arrival]
        if len(self.trig_pending) >= TRIG_QUEUE_DEPTH:
            self.count("TRIG_DROPPED", arrival)
            self.irq_set(IRQ_TRIG_DROP, arrival + IRQ_AFTER_ARRIVAL)
            return
        latency = entry.values[ADDR_TRIG_LATENCY]
        due = window.t_end(decision["step"]) + latency
        issue, late = trigger_issue(due, arrival, self.trig_last, latency)
        self.trig_last = issue
        self.trig_pending.append(issue)
        self.triggers.append(issue)
        self.trigger_gsn.append((issue, window.base_gsn + decision["step"]))
        self.count("TRIGGERS", issue)
        if late:
            self.count("TRIG_LATE", issue)
            self.irq_set(IRQ_TRIG_LATE, issue + IRQ_AFTER_ISSUE)
        decision["issued"] = True
        decision["late"] = late

    def write_record(self, window, cycle):
        decision = window.decision
        result = decision["result"] & 0xFFFF
        word = result
        word |= (decision["step"] & 0xFF) << 16
        word |= min(window.shed_hits, 4095) << 24
        word |= min(window.masked_hits, 4095) << 36
        word |= (window.seq & 0xFF) << 48
        flags = (decision["decided"], decision["early"], decision["issued"], decision["late"],
                 window.degraded, window.poisoned, window.eos, decision["logit"])
        for position, flag in enumerate(flags):
            word |= int(bool(flag)) << (56 + position)
        window.record_cycle = cycle
        self.records.append((cycle, word, window.seq))

    # ======================================================================
    # APB
    # ======================================================================
    def paused(self, cycle):
        if cycle < INIT_CYCLES or not self.global_at(ADDR_CTRL, cycle) & 1:
            return False
        if self.open_window is not None:
            return False
        return all(window.record_cycle is not None and window.record_cycle < cycle
                   for window in self.windows)

    def write_refused(self, cycle, addr, data, strobe=FULL_STROBE):
        """PSLVERR of a write completing in cycle, without its effect."""
        if not mapped(addr) or strobe != FULL_STROBE or read_only(addr):
            return True
        if addr in SHADOWS:
            return shadow_refused(addr, data)
        # A write completes one cycle after its setup cycle, which decides PSLVERR. An accepted
        # TBL_CMD takes longer, but nothing can end the pause while it waits.
        if addr == ADDR_COMMIT:
            return bool(data & 1) and self.commit_refused(cycle - 1)
        if addr == ADDR_TBL_CMD:
            return self.table_refused(cycle - 1, data)
        return False

    def apb_write(self, cycle, addr, data, strobe=FULL_STROBE):
        """Apply a write and return the model's PSLVERR."""
        if self.write_refused(cycle, addr, data, strobe):
            return 1
        if addr in SHADOWS:
            self.shadows[addr] = data & SHADOWS[addr][0]
            self.commit_pending = False
            self.shadows_written = True
            return 0
        if addr in GLOBALS:
            value = data & GLOBALS[addr][0]
            changed = value != self.globals[addr]
            self.globals[addr] = value
            if changed and addr in (ADDR_MASK_CFG, ADDR_RELEASE_STEPS):
                for port in self.ports:
                    self.settings_change(port, cycle)
            self.global_history[addr].append((cycle, value))
            if ADDR_TBL_DATA <= addr < ADDR_TBL_DATA + 16:
                self.staging_defined[(addr - ADDR_TBL_DATA) // 4] = 0xFFFFFFFF
            if addr == ADDR_CTRL and value & 2:
                self.scrub_seen = True
            return 0
        if addr == ADDR_COMMIT:
            if data & 1:
                self.commit_pending = True
                self.shadows_written = False
            return 0
        if ADDR_STUCK_STATUS <= addr < ADDR_STUCK_STATUS + 32:
            first = (addr - ADDR_STUCK_STATUS) * 8
            bits = [np.zeros(self.geo.ch_per_port, dtype=bool) for _ in self.ports]
            for bit in range(32):
                channel = first + bit
                if data >> bit & 1 and channel < self.geo.num_ch:
                    bits[channel // self.geo.ch_per_port][channel % self.geo.ch_per_port] = True
            for port, chosen in zip(self.ports, bits):
                if chosen.any():
                    self.stuck_clear(port, chosen, cycle)
            return 0
        if addr == ADDR_IRQ_STATUS:
            self.irq_clears.append((cycle, data & IRQ_MASK))
            return 0
        if addr == ADDR_TBL_CMD:
            self.table_command(cycle, data)
        return 0

    def update_held(self, port, gsn, cycle):
        """The update of gsn is certainly not applied in cycle."""
        return gsn >= port.open_step or port.update_first[gsn] > cycle

    def update_done(self, port, gsn, cycle):
        """The update of gsn is certainly applied before cycle. Its seal token reaches the
        binner within SEAL_TOKEN_SLACK + ChPerPort cycles of the timer seal."""
        if gsn >= port.open_step:
            return False
        return self.steps[gsn].tseal + SEAL_TOKEN_SLACK + self.geo.ch_per_port < cycle

    def hold(self, port, kind, cycle):
        """Holds a request of kind written in cycle for the update of the port's open step in the
        next cycle, and returns that GSN. A request that finds every slot held moves the latest
        one to its own update."""
        tag = port.open_step
        slots = [gsn for gsn in port.slots[kind] if gsn == tag
                 or not self.update_done(port, gsn, cycle)]
        if not slots or slots[-1] != tag:
            if len(slots) >= HELD_SLOTS:
                held = [gsn for gsn in slots if self.update_held(port, gsn, cycle + 2)]
                if len(held) < HELD_SLOTS:
                    self.undecided.append((cycle, kind, port.index, len(held), len(slots)))
                latest = slots.pop()
                self.limits.append((cycle, kind, port.index, latest, tag))
                key = (kind, port.index, latest)
                if key not in self.merges:
                    self.new_merges[key] = tag
                elif self.merges[key] != tag:
                    self.unsettled.append((cycle, kind, port.index, latest, tag))
            slots.append(tag)
        port.slots[kind] = slots
        return tag

    def merged_into(self, kind, port, gsn):
        while (kind, port.index, gsn) in self.merges:
            gsn = self.merges[(kind, port.index, gsn)]
        return gsn

    def stuck_clear(self, port, bits, cycle):
        tag = self.hold(port, CLEARS, cycle)
        port.clears[tag] = port.clears.get(tag, np.zeros(port.size, dtype=bool)) | bits

    def settings_change(self, port, cycle):
        """A MASK_CFG or RELEASE_STEPS write of cycle that changes the register."""
        tag = self.merged_into(SETTINGS, port, self.hold(port, SETTINGS, cycle))
        port.settings.append((tag, self.globals[ADDR_MASK_CFG], self.globals[ADDR_RELEASE_STEPS]))

    def table_refused(self, cycle, command):
        geo = self.geo
        if command not in (1, 2) or not self.paused(cycle):
            return True
        selector = self.globals[ADDR_TBL_INDEX]
        index = selector & 0xFFF
        table = selector >> 16 & 3
        if table == 0:
            if index >= geo.num_ch:
                return True
            word = self.globals[ADDR_TBL_DATA]
            if command == 1 and word >> 24 & 1:
                target = word >> 16 & 0xFF
                if target >= geo.num_inputs:
                    return True
                others = self.ch_mapped & (self.ch_input == target)
                others[index] = False
                return bool(others.sum() >= 4)
            return False
        if table == 1:
            core, row = index >> 9, index & 0x1FF
            return core >= geo.cores or row >= geo.rows(core)
        if table == 2:
            layer, neuron = index >> 8, index & 0xFF
            sizes = (geo.n1, geo.n2, geo.classes)
            return layer > 2 or neuron >= sizes[layer]
        return True

    def table_command(self, cycle, command):
        """An accepted TBL_CMD."""
        selector = self.globals[ADDR_TBL_INDEX]
        index = selector & 0xFFF
        table = selector >> 16 & 3
        data = [self.globals[ADDR_TBL_DATA + 4 * k] for k in range(4)]
        if table == 0:
            if command == 2:
                word = (self.ch_ped[index] | self.ch_thr[index] << 8 | self.ch_input[index] << 16
                        | int(self.ch_mapped[index]) << 24 | int(self.ch_enable[index]) << 25)
                # Only the mapped and enable bits are reset
                fields = CHANNEL_FIELDS if self.ch_written[index] else CHANNEL_FIELDS & ~0xFFFFFF
                self.load_data([int(word), 0, 0, 0], cycle, [fields, 0, 0, 0])
                return
            word = data[0]
            self.ch_ped[index] = word & 0xFF
            self.ch_thr[index] = word >> 8 & 0xFF
            self.ch_input[index] = word >> 16 & 0xFF
            self.ch_mapped[index] = bool(word >> 24 & 1)
            self.ch_enable[index] = bool(word >> 25 & 1)
            self.ch_written[index] = True
        elif table == 1:
            core, row = index >> 9, index & 0x1FF
            if command == 2:
                lanes = self.weights[core, row].copy()
                flipped = self.flips.flipped_data(core, row, cycle)
                for half in range(2):
                    bits = [bit - 72 * half for bit in flipped if 72 * half <= bit < 72 * half + 72]
                    if len(bits) >= 2:
                        for bit in bits:
                            if bit < 64:
                                lanes[8 * half + bit // 8] ^= 1 << (bit % 8)
                lanes = [int(lane) & 0xFF for lane in lanes]
                row_bits = sum(value << (8 * lane) for lane, value in enumerate(lanes))
                defined = (1 << 8 * ROW_LANES) - 1 if self.weight_written[core, row] else 0
                self.load_data([(row_bits >> (32 * k)) & 0xFFFFFFFF for k in range(4)], cycle,
                               [(defined >> (32 * k)) & 0xFFFFFFFF for k in range(4)])
                return
            row_bits = sum(data[k] << (32 * k) for k in range(4))
            for lane in range(ROW_LANES):
                byte = row_bits >> (8 * lane) & 0xFF
                self.weights[core, row, lane] = byte - 256 if byte & 0x80 else byte
            for flipped, flip_core, bit, flip_row in self.stim.flips:
                if (flip_core, flip_row) == (core, row) and \
                        cycle - WEIGHT_WRITE_WAIT <= flipped < cycle:
                    self.weight_undecided.append((flipped, core, row, cycle))
            self.flips.rewrite(core, row, cycle)
            self.weight_written[core, row] = True
        else:
            layer, neuron = index >> 8, index & 0xFF
            if command == 2:
                word = self.nrn_thr[layer, neuron] | self.nrn_decay[layer, neuron] << 16
                fields = NEURON_FIELDS if self.nrn_written[layer, neuron] else 0
                self.load_data([int(word), 0, 0, 0], cycle, [fields, 0, 0, 0])
                return
            self.nrn_thr[layer, neuron] = data[0] & 0x7FFF
            self.nrn_decay[layer, neuron] = data[0] >> 16 & 0xFF
            self.nrn_written[layer, neuron] = True

    def load_data(self, words, cycle, defined):
        """A table read into the staging words. Bits outside the row's fields are not defined."""
        for k, word in enumerate(words):
            self.globals[ADDR_TBL_DATA + 4 * k] = word
            self.global_history[ADDR_TBL_DATA + 4 * k].append((cycle, word))
            self.staging_defined[k] = defined[k]

    # ======================================================================
    # MAIN LOOP
    # ======================================================================
    def run(self):
        for cycle, _, _, text in self.stim.lines:
            if cycle > self.stim.end:
                break
            kind = text[0]

            # A read shows the state of its first access cycle, the cycle before it completes
            if kind == "APB" and text[2] == "R":
                self.advance(cycle - READ_WAIT)
                self.logged_read(cycle, int(text[3], 16), int(text[4], 16), int(text[5]))
                continue
            self.advance(cycle)
            if kind == "HIT":
                self.hit(cycle, int(text[2]), int(text[3], 16))
            elif kind == "WS":
                self.window_start(cycle, int(text[2]) & 0x1F)
            elif kind == "EOS":
                self.end_of_sequence(cycle)
            elif kind == "APB" and text[2] == "W":
                strobe = int(text[6], 16) if len(text) > 6 else None
                self.logged_write(cycle, int(text[3], 16), int(text[4], 16), int(text[5]),
                                  strobe)
        self.advance(self.stim.end)
        for port in self.ports:
            for gsn in sorted(port.pending):
                self.seal_port(port, gsn, self.stim.end + 1)

        # A step runs ahead of the APB writes of its own cycles, so the budget is compared last
        for decision_cycle, cycles in self.step_max:
            if cycles > self.global_at(ADDR_STEP_BUDGET, decision_cycle):
                self.count("STEP_OVERRUN", decision_cycle)
                self.irq_set(IRQ_OVERRUN, decision_cycle + 1 + IRQ_AFTER_END)

    def logged_write(self, cycle, addr, data, logged_error, strobe=None):
        """Compares the logged PSLVERR of a write with the model's and applies an accepted one.
        A log without PSTRB cannot show a partial strobe, so there a refusal that the model
        would not make is compared only for COMMIT and warned about otherwise."""
        if strobe is None and logged_error:
            if addr == ADDR_COMMIT and data & 1 and not self.commit_refused(cycle - 1):
                self.apb_refused.append((cycle, addr, data))
            elif mapped(addr) and not read_only(addr) and self.apb_would_pass(addr, data):
                self.warnings.append("APB write %04x at %d ended in PSLVERR" % (addr, cycle))
            return
        if strobe is None:
            strobe = FULL_STROBE
        if logged_error:
            if not self.write_refused(cycle, addr, data, strobe):
                self.apb_refused.append((cycle, addr, data))
        elif self.apb_write(cycle, addr, data, strobe):
            self.apb_mismatch.append((cycle, addr, data))

    def logged_read(self, cycle, addr, data, logged_error):
        seen = cycle - READ_WAIT
        steps_addr = COUNTER_BASE + 4 * COUNTERS.index("STEPS")
        if addr == steps_addr and not logged_error and self.open_window is None:
            if data == len(self.steps):
                self.drain_reads.append((seen, len(self.steps)))

        # Values held in the model's state are taken now, the others once the run is over
        read = {"cycle": cycle, "seen": seen, "addr": addr, "value": 0, "mask": 0xFFFFFFFF,
                "late": None}
        if not mapped(addr):
            read["mask"] = 0
        elif addr == ADDR_ID:
            read["value"] = ID_VALUE
        elif addr in SHADOWS:
            read["value"] = self.shadows[addr]
        elif addr in GLOBALS:
            read["value"] = self.global_at(addr, seen)
            if ADDR_TBL_DATA <= addr < ADDR_TBL_DATA + 16:
                read["mask"] = self.staging_defined[(addr - ADDR_TBL_DATA) // 4]
        elif addr == ADDR_STATUS:
            read["value"], read["mask"] = self.status(seen)
        elif addr in (ADDR_COMMIT, ADDR_TBL_CMD):
            pass
        else:
            read["late"] = addr
        self.reads.append(read)

    def status(self, cycle):
        window_open = self.open_window is not None
        pending = self.commit_pending

        # A read with its first access in T0 sees the state before the start. The start took
        # commit pending exactly when it allocated an entry.
        if self.windows and self.windows[-1].t0 == cycle:
            window_open = False
            pending = self.windows[-1].entry.alloc_cycle == cycle
        value = (int(self.paused(cycle)) | int(window_open) << 1 | int(cycle < INIT_CYCLES) << 3
                 | int(pending) << 4 | self.pq_used(cycle) << 16)
        return value, 0xFFFFFFFF & ~STATUS_BACKLOG

    # ======================================================================
    # REGISTER READS
    # ======================================================================
    def sequencer_busy(self, cycle):
        """SEQ_BUSY as 1 or 0 where it is certain, or None near the edges of a step."""
        # The specification names the flag without its edges, so it is taken as certain from
        # the first event slot to the readout compare, and as clear three cycles away from any
        # step
        starts = self.run_starts
        position = bisect.bisect_right(starts, cycle + BUSY_MARGIN)
        for step in self.run_steps[max(0, position - 2):position]:
            if step.run_start + BUSY_MARGIN <= cycle <= step.end - 2:
                return 1
            if step.run_start - BUSY_MARGIN <= cycle < step.end + BUSY_MARGIN:
                return None
        return 0

    def counter_range(self, name, cycle):
        """Smallest and largest value a counter can show in cycle."""
        # ACCEPTED is counted COUNTER_LAG - 1 cycles late already, the others in their own cycle
        if name in FAST_COUNTERS:
            cycle -= FAST_COUNTER_LAG - 1
        elif name != "ACCEPTED":
            cycle -= COUNTER_LAG - 1
        if name == "STEP_MAX":
            value = max([cycles for decision, cycles in self.step_max if decision < cycle],
                        default=0)
            return value, value
        low = high = 0
        for when, amount, bound in self.counters[name]:
            if when >= cycle:
                continue
            high += amount
            if (bound() if callable(bound) else bound) < cycle:
                low += amount
        return min(low, 0xFFFFFFFF), min(high, 0xFFFFFFFF)

    def irq_status(self, cycle):
        """IRQ_STATUS as read with its first access in cycle. A W1C completing in c clears the
        events set by c, and an event set in c + 1 wins over it."""
        value = 0
        mask = IRQ_MASK
        region = self.region
        for bit in range(12):
            cleared = max([when for when, data in self.irq_clears
                           if data >> bit & 1 and when < cycle], default=-1)
            certain = possible = False
            for first, last, sure in self.irq_sets[bit]:
                last = last() if callable(last) else last
                if first <= cycle and last > cleared:
                    possible = True
                    if sure and last <= cycle and first > cleared:
                        certain = True
            if certain:
                value |= 1 << bit
            elif possible:
                mask &= ~(1 << bit)
            if self.scrub_seen and bit in IRQ_SCRUB_DEPENDENT:
                mask &= ~(1 << bit)
            if (region is not None and bit in IRQ_STALL_DEPENDENT and cycle >= region["onset"]
                    and cleared <= max(region["drained"], region["trig_until"])):
                mask &= ~(1 << bit)
        return value, mask | ~IRQ_MASK & 0xFFFFFFFF

    def channel_status(self, addr, cycle):
        """MASK_STATUS or STUCK_STATUS word, with the bits whose seal update may or may not have
        happened by cycle left out of the mask."""
        stuck = addr >= ADDR_STUCK_STATUS
        first = (addr - (ADDR_STUCK_STATUS if stuck else ADDR_MASK_STATUS)) * 8
        value = 0
        mask = 0xFFFFFFFF
        for bit in range(32):
            channel = first + bit
            if channel >= self.geo.num_ch:
                continue
            port = self.ports[channel // self.geo.ch_per_port]
            local = channel % self.geo.ch_per_port
            states = [0]
            done = 0
            for when, bound, auto, held in port.updates:
                if when >= cycle:
                    break
                states.append(held if stuck else auto)
                if (bound() if callable(bound) else bound) < cycle:
                    done = len(states) - 1
            seen = {state >> local & 1 for state in states[done:]}
            if len(seen) > 1:
                mask &= ~(1 << bit)
            elif seen.pop():
                value |= 1 << bit
        return value, mask

    def read_lines(self):
        lines = []
        region = self.region
        self.run_steps = [step for step in self.steps if step.end is not None]
        self.run_starts = [step.run_start for step in self.run_steps]
        for read in self.reads:
            cycle = read["seen"]
            addr = read["addr"]
            value, mask = read["value"], read["mask"]
            stalled = region is not None and region["onset"] <= cycle <= region["drained"]
            error = int(not mapped(addr))
            if read["late"] is not None:
                if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
                    name = COUNTERS[(addr - COUNTER_BASE) // 4]
                    if self.scrub_seen and name in SCRUB_DEPENDENT:
                        continue
                    if region is not None and cycle >= region["onset"] and (
                            name in STALL_DEPENDENT
                            or self.stim.flips and name in ("SEC_CORRECTED", "DED")):
                        continue
                    if region is not None and region.get("release") and stalled and (
                            name in RELEASE_DEPENDENT):
                        continue
                    low, high = self.counter_range(name, cycle)
                    lines.append("RDCNT %d %x %d %d" % (read["cycle"], addr, low, high))
                    continue
                if addr == ADDR_IRQ_STATUS:
                    value, mask = self.irq_status(cycle)
                else:
                    value, mask = self.channel_status(addr, cycle)
                    if stalled:
                        mask = 0
            elif addr == ADDR_STATUS:
                busy = self.sequencer_busy(cycle)
                if busy is None or stalled:
                    mask &= ~STATUS_SEQ_BUSY
                else:
                    value |= busy << 2
                if stalled:
                    mask &= ~STATUS_TIMING
            lines.append("RD %d %x %x %x %d" % (read["cycle"], addr, value, mask, error))
        return lines

    def apb_would_pass(self, addr, data):
        if addr in SHADOWS:
            return not shadow_refused(addr, data)
        return addr not in (ADDR_TBL_CMD, ADDR_COMMIT)

    # ======================================================================
    # RECORD STREAM
    # ======================================================================
    def deliver(self):
        """Records transferred on the stream, with drops at a full FIFO."""
        changes = sorted(self.stim.tready)
        change_cycles = [cycle for cycle, _ in changes]
        end = self.stim.end
        pushes = sorted(self.records)

        def ready_at(cycle):
            position = bisect.bisect_right(change_cycles, cycle)
            return 1 if position == 0 else changes[position - 1][1]

        fifo = []
        delivered = []
        index = 0
        cycle = pushes[0][0] if pushes else end + 1
        while cycle <= end and (fifo or index < len(pushes)):
            if not fifo and pushes[index][0] > cycle:
                cycle = pushes[index][0]
                continue
            full = len(fifo) >= RECORD_FIFO_DEPTH
            if fifo and fifo[0][0] < cycle and ready_at(cycle):
                delivered.append(fifo.pop(0)[1:])
            while index < len(pushes) and pushes[index][0] == cycle:
                # A dropped record sets REC_DROP alone
                if full:
                    self.count("RECORDS_DROPPED", cycle)
                    self.irq_set(IRQ_REC_DROP, cycle + IRQ_AFTER_PUSH)
                else:
                    fifo.append(pushes[index])
                    self.count("RECORDS", cycle)
                    self.irq_set(IRQ_RECORD, cycle + IRQ_AFTER_PUSH)
                    if pushes[index][1] >> 60 & 1:
                        self.irq_set(IRQ_DEGRADED, cycle + IRQ_AFTER_PUSH)
                index += 1
            cycle += 1
        return delivered

    # ======================================================================
    # OUTPUT
    # ======================================================================
    def expect_lines(self):
        end = self.stim.end
        geo = self.geo
        lines = []
        region = self.region
        stalled = range(0)
        if region is not None:
            stalled = range(region["first"], region["last"])
            lines.append("SKIP %d %d" % (region["first"], region["last"] - 1))
            lines.append("TRIGSKIP %d %d" % (region["onset"], region["trig_until"]))
        lines += self.step_lines(lambda step, decision: decision <= end and step.gsn not in stalled)
        stalled_windows = set() if region is None else {window.seq for window in region["windows"]}
        for number, (word, seq) in enumerate(self.deliver()):
            if seq in stalled_windows:
                lines.append("REC %d %016x %016x" % (number, word, STALL_RECORD_BITS))
            else:
                lines.append("REC %d %016x" % (number, word))
        for issue, gsn in self.trigger_gsn:
            if region is not None and (gsn in stalled
                                       or region["onset"] <= issue <= region["trig_until"]):
                continue
            if issue <= end:
                lines.append("TRIG %d" % issue)
        lines += self.limit_lines()
        lines += self.pileup_lines()
        if region is not None:
            value = sum(amount for name in ("BINNED", "SHED")
                        for cycle, amount, _ in self.counters[name] if cycle <= end)
            lines.append("CNT BINNED+SHED %d" % value)
            if region.get("release"):
                lines.append("CNTRANGE RELEASE_MISS %d %d" % region["misses"])
        for name in COUNTERS:
            if self.scrub_seen and name in SCRUB_DEPENDENT:
                continue
            if region is not None and (name in STALL_DEPENDENT
                                       or self.stim.flips and name in ("SEC_CORRECTED", "DED")):
                continue
            if name == "STEP_MAX":
                value = max([cycles for cycle, cycles in self.step_max if cycle <= end], default=0)
            else:
                value = sum(amount for cycle, amount, _ in self.counters[name] if cycle <= end)
            lines.append("CNT %s %d" % (name, min(value, 0xFFFFFFFF)))
        return lines + self.read_lines()

    def cut_lines(self, cut, last_trigger):
        """Results of a run that a reset ends after cycle cut, as far as they are complete by
        then: records transferred, triggers issued up to last_trigger, steps whose readout
        write-back is done and the register reads, counter reads included."""
        lines = ["CUT %d %d" % (cut, last_trigger)]
        done = [step.gsn for step in self.steps
                if step.end is not None and step.end + STEP_TAIL <= cut]
        first = max(done) + 1 if done else 0
        lines += self.step_lines(lambda step, decision: step.gsn < first)
        lines.append("SKIP %d %d" % (first, SKIP_ALL))
        self.stim.end = cut
        for number, (word, _) in enumerate(self.deliver()):
            lines.append("REC %d %016x" % (number, word))
        lines += ["TRIG %d" % issue for issue, _ in self.trigger_gsn if issue <= last_trigger]
        lines += self.limit_lines()
        self.reads = [read for read in self.reads if read["cycle"] <= cut]
        return lines + self.read_lines()

    def limit_lines(self):
        # The testbench counts LIMIT lines as merged stuck clears
        return ["LIMIT %d %d %d %d" % (port, cycle, latest, tag)
                for cycle, kind, port, latest, tag in self.limits if kind == CLEARS]

    def pileup_lines(self):
        # Unsaturated sums and the acceptance cycles of the first and last survivor, for the
        # tests that check their own pile-ups
        return ["PILEUP %d %d %d %d %d %d" % item for item in sorted(self.pileups)]

    def step_lines(self, wanted):
        lines = []
        for decision_cycle, step, start, cycles, shed, n_in, n_s1, n_s2, m1, m2, mro, s1, s2, sro, \
                values in self.out_steps:
            if not wanted(step, decision_cycle):
                continue
            gsn = step.gsn
            lines.append("STEP %d %d %d %d %d %d %d %d %d" % (
                gsn, step.window.seq & 0xFF, step.index, start, cycles, int(shed), n_in, n_s1, n_s2))
            for name, membranes, spikes in (("L1", m1, s1), ("L2", m2, s2), ("RO", mro, sro)):
                lines.append("MEM %d %s %s" % (gsn, name, " ".join(
                    map("%04x".__mod__, (np.asarray(membranes, dtype=np.int64) & 0xFFFF).tolist()))))
                bits = sum(1 << int(index) for index in np.nonzero(spikes)[0])
                lines.append("SPK %d %s %0*x" % (gsn, name, (len(spikes) + 3) // 4, bits))
            lines.append("RO %d %s" % (gsn, " ".join("%04x" % (int(value) & 0xFFFF)
                                                    for value in values)))
        return lines

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.expect_lines()) + "\n")


def run_engine(geometry, text):
    """Runs one reset segment, again while requests merged at the slot limit change an update
    that the run has already made."""
    merges = {}
    for _ in range(8):
        engine = Engine(geometry, Stimulus(text=text), merges)
        engine.run()
        if not engine.new_merges:
            return engine
        merges.update(engine.new_merges)
    return engine


def segment_lines(geometry, text, final):
    """Expected lines of one reset segment, status and messages."""
    messages = []
    status = 0
    engine = run_engine(geometry, text)
    for cycle, core, reason in engine.membrane_undecided:
        messages.append("error: the membrane flip of cycle %d in core %d %s, so its compare "
                        "cannot be decided" % (cycle, core, reason))
        status = 6
    for cycle, core, row, completion in engine.weight_undecided:
        messages.append("error: the weight flip of cycle %d in core %d row %d lies between the "
                        "table write of its row and the TBL_CMD completion in %d, which may or "
                        "may not overwrite it" % (cycle, core, row, completion))
        status = 6
    for cycle, core, gsn in engine.membrane_lost:
        messages.append("the membrane flip of cycle %d in core %d is overwritten by the "
                        "write-back of GSN %d" % (cycle, core, gsn))
    for cycle, kind, port, held, slots in engine.undecided:
        messages.append("error: %s of cycle %d on port %d finds %d of %d slots certainly held, "
                        "so the slot limit cannot be decided" % (kind, cycle, port, held, slots))
        status = 5
    for cycle, kind, port, latest, tag in engine.unsettled:
        messages.append("error: %s of cycle %d on port %d moves the update of GSN %d to GSN %d, "
                        "unlike the run before" % (kind, cycle, port, latest, tag))
        status = 5
    if engine.new_merges:
        messages.append("error: the requests merged at the slot limit do not settle")
        status = 5

    if not final:
        # A reset ends the run. A pool or a descriptor queue that can fill cuts the compared
        # part at its onset.
        cut = engine.stim.end
        reset = cut + 1  # first cycle with rst_n low
        onset = engine.hold_onset()
        if onset is not None and onset <= cut:
            cut = onset - 1
            messages.append("a pool or the descriptor queue can fill before the reset, compared "
                            "up to cycle %d" % cut)
        late = engine.release_region()
        if isinstance(late, dict) and late["onset"] <= cut:
            cut = late["onset"] - 1
            messages.append("a step can be released late before the reset, compared up to "
                            "cycle %d" % cut)
        # A trigger issued in the first cycle of the reset still pulses. It is compared unless
        # the compared part ends earlier.
        lines = engine.cut_lines(cut, reset if cut == reset - 1 else cut)
    else:
        # A pool that can fill stalls its lane, and a full descriptor queue holds every lane.
        # The model predicts neither, so it checks only what they cannot change until a window
        # starts on a drained engine.
        region = engine.stall_region()
        late = engine.release_region()
        if isinstance(late, str):
            messages.append("error: a window runs below its RELEASE_DELAY minimum and the run "
                            "cannot be checked: " + late)
            return engine.expect_lines(), 4, messages + ["warning: " + text
                                                          for text in engine.warnings]
        if late is not None and region is not None:
            messages.append("error: a pool stall or full descriptor queue and a window below "
                            "its RELEASE_DELAY minimum in one run are not modelled")
            return engine.expect_lines(), 4, messages
        if late is not None:
            region = late
            engine.late_steps = range(late["first"], late["last"])
            cause = "ingest FIFO backlog" if late["fifo"] else "release below the minimum"
            messages.append("%s from cycle %d, GSN %d to %d and %d windows checked in part, "
                            "RELEASE_MISS %d to %d" % (
                                cause, late["onset"], late["first"], late["last"] - 1,
                                len(late["windows"]), late["misses"][0], late["misses"][1]))
        elif isinstance(region, str):
            lines = engine.expect_lines()
            messages.append("error: a pool or the descriptor queue can fill and the run cannot "
                            "be resynchronised: " + region)
            for lane, events, cycle in engine.pool_overflow():
                messages.append("error: lane %d can hold %d events in cycle %d, above its "
                                "%d-entry pool" % (lane, events, cycle, POOL_DEPTH))
            desc = engine.desc_overflow()
            if desc is not None:
                messages.append("error: the descriptor queue can hold %d steps in cycle %d" % desc)
            return lines, 4, messages
        engine.region = region
        if region is not None and not region.get("release"):
            cause = "pool stall" if engine.pool_overflow() else "full descriptor queue"
            messages.append("%s possible from cycle %d, GSN %d to %d and %d windows checked in "
                            "part, drained at %d" % (
                                cause, region["onset"], region["first"], region["last"] - 1,
                                len(region["windows"]), region["drained"]))
        lines = engine.expect_lines()
    for gsn, port, hits, covered in engine.fifo_risks:
        messages.append("port %d can have %d hits waiting in its ingest FIFO at the seal of GSN "
                        "%d, %d covered, so its release is not predicted" % (
                            port, hits, gsn, covered))
    messages += ["warning: " + text for text in engine.warnings]
    for cycle, addr, data in engine.apb_mismatch:
        messages.append("error: APB write %04x data %08x at %d should end in PSLVERR" % (
            addr, data, cycle))
    for cycle, addr, data in engine.apb_refused:
        messages.append("error: APB write %04x data %08x at %d should not end in PSLVERR" % (
            addr, data, cycle))
    if (engine.apb_mismatch or engine.apb_refused) and not status:
        status = 3
    for cycle, kind, port, latest, tag in engine.limits:
        messages.append("%s of cycle %d on port %d found every slot held and moved the update of "
                        "GSN %d to GSN %d" % (kind, cycle, port, latest, tag))
    return lines, status, messages


def main(argv=None):
    parser = argparse.ArgumentParser(description="Cobourg-SNN reference model")
    parser.add_argument("stim")
    parser.add_argument("expect")
    parser.add_argument("--small", action="store_true",
                        help="2 ports, 8 channels per port, 2 cores of 4 lanes")
    args = parser.parse_args(argv)
    geometry = SMALL if args.small else FULL
    with open(args.stim) as handle:
        text = handle.read()

    # Every reset of the engine starts a segment of its own, with cycles counted from it
    segments = [[]]
    for line in text.splitlines():
        if line.strip() == "RESET":
            segments.append([])
        else:
            segments[-1].append(line)
    lines = []
    status = 0
    for index, segment in enumerate(segments):
        final = index == len(segments) - 1
        result, code, messages = segment_lines(geometry, "\n".join(segment) + "\n", final)
        if len(segments) > 1:
            lines.append("SEGMENT %d" % index)
        lines += result
        for message in messages:
            prefix = "" if len(segments) == 1 else "segment %d: " % index
            print("cb_model: " + prefix + message, file=sys.stderr)
        status = status or code
    with open(args.expect, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
