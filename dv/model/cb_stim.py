from cb_model import PIN_DELAY

APB_CYCLES = 2  # setup and access phase of one write


def parity_bit(word):
    return bin(word & 0x7FFFFFFF).count("1") & 1


def hit_word(tag, channel, stamp, amp, bad_parity=False):
    word = (tag & 0x1F) << 26 | (channel & 0xFF) << 18 | (stamp & 0x3FF) << 8 | (amp & 0xFF)
    word |= (parity_bit(word) ^ int(bad_parity)) << 31
    return word


def read_load_file(path):
    """APB writes of a table load file, as (addr, data) pairs."""
    writes = []
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if fields and fields[0] == "W":
                writes.append((int(fields[1], 16), int(fields[2], 16)))
    return writes


class StimWriter:
    """Builds a stim.log in the format the testbench writes after a run."""

    def __init__(self):
        self.items = []
        self.order = 0

    def add(self, cycle, text):
        self.items.append((cycle, self.order, text))
        self.order += 1

    def write(self, cycle, addr, data, slverr=0):
        self.add(cycle, "APB %d W %x %x %d" % (cycle, addr, data, slverr))
        return cycle + APB_CYCLES

    def writes(self, cycle, pairs):
        for addr, data in pairs:
            cycle = self.write(cycle, addr, data)
        return cycle

    def read(self, cycle, addr, data, slverr=0):
        self.add(cycle, "APB %d R %x %x %d" % (cycle, addr, data, slverr))
        return cycle + APB_CYCLES

    # The engine acts on window_start and eos one cycle after the pins, and the log keeps the
    # pin cycle. Both calls take the acting cycle.
    def window_start(self, start, tag):
        pin = start - PIN_DELAY
        self.add(pin, "WS %d %d" % (pin, tag))

    def eos(self, cycle):
        pin = cycle - PIN_DELAY
        self.add(pin, "EOS %d" % pin)

    def hit(self, cycle, port, word):
        self.add(cycle, "HIT %d %d %08x" % (cycle, port, word))

    def tready(self, cycle, level):
        self.add(cycle, "TREADY %d %d" % (cycle, level))

    def flip(self, cycle, core, bit, row):
        self.add(cycle, "FLIP %d %d %d %d" % (cycle, core, bit, row))

    def text(self, end):
        items = sorted(self.items)
        return "\n".join(text for _, _, text in items) + "\nEND %d\n" % end

    def save(self, path, end):
        with open(path, "w") as handle:
            handle.write(self.text(end))
