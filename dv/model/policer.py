# Two-rate three-color policers of the reference model (RFC 2698)

POLICERS = 512
RATE_FRACTION = 20
DEFAULT_RATE = 0xFFFFFF
DEFAULT_DEPTH = 16384

# POLICER table fields and MODE bits
FIELD_CIR, FIELD_PIR, FIELD_CBS, FIELD_PBS, FIELD_MODE = 0, 1, 2, 3, 4
MODE_AWARE = 1
MODE_DROP_RED = 2

GREEN, YELLOW, RED = 0, 1, 2


class Policer:
    def __init__(self):
        self.cir = self.pir = DEFAULT_RATE
        self.cbs = self.pbs = DEFAULT_DEPTH
        self.mode = 0
        self.tc = self.cbs << RATE_FRACTION
        self.tp = self.pbs << RATE_FRACTION
        self.time = None
        self.uncertain = 0

    def write(self, field, value):
        if field == FIELD_CIR:
            self.cir = value & 0xFFFFFF
        elif field == FIELD_PIR:
            self.pir = value & 0xFFFFFF
        elif field == FIELD_CBS:
            self.cbs = value & 0xFFFFFF
        elif field == FIELD_PBS:
            self.pbs = value & 0xFFFFFF
        elif field == FIELD_MODE:
            self.mode = value & 3

    def write_at(self, first, last, field, value):
        """A host write that acts at one cycle from first to last. The model refills to
        last and keeps the refill that the unknown cycle can change as uncertainty."""
        rates = (self.cir, self.pir)
        self.refill(last)
        self.write(field, value)
        change = max(abs(rates[0] - self.cir), abs(rates[1] - self.pir))
        self.uncertain += (last - first) * change

    def refill(self, cycle):
        """Lazy refill up to a cycle, capped at each depth"""
        if self.time is not None and cycle > self.time:
            elapsed = cycle - self.time
            self.tc = min(self.cbs << RATE_FRACTION, self.tc + elapsed * self.cir)
            self.tp = min(self.pbs << RATE_FRACTION, self.tp + elapsed * self.pir)
        else:
            self.tc = min(self.cbs << RATE_FRACTION, self.tc)
            self.tp = min(self.pbs << RATE_FRACTION, self.tp)
        if self.time is None or cycle > self.time:
            self.time = cycle

    def color(self, length, color_in):
        """RFC 2698 decision with the buckets as they are; returns (color, margin)

        The margin is how far, in bytes with fraction bits, the bucket that decided lay
        from the packet length. A small margin means the color depends on timing."""
        size = length << RATE_FRACTION
        aware = self.mode & MODE_AWARE
        if aware and color_in == RED:
            return RED, None
        if self.tp < size:
            return RED, size - self.tp
        if (aware and color_in == YELLOW) or self.tc < size:
            margin = None if aware and color_in == YELLOW else size - self.tc
            return YELLOW, margin if margin is None else min(margin, self.tp - size)
        return GREEN, min(self.tc - size, self.tp - size)

    def follow(self, length, color_in, color):
        """Move the buckets by the least amount that makes the decision give a color"""
        size = length << RATE_FRACTION
        aware = self.mode & MODE_AWARE
        if color == RED:
            if not (aware and color_in == RED):
                self.tp = min(self.tp, size - 1)
            return
        self.tp = max(self.tp, size)
        if color == GREEN:
            self.tc = max(self.tc, size)
        elif not (aware and color_in == YELLOW):
            self.tc = min(self.tc, size - 1)

    def charge(self, length, color):
        size = length << RATE_FRACTION
        if color in (GREEN, YELLOW):
            self.tp -= size
        if color == GREEN:
            self.tc -= size

    def jitter_bytes(self, cycles):
        """Token change, with fraction bits, that some cycles of timing uncertainty make"""
        return cycles * max(self.cir, self.pir)


def color_name(color):
    return ("green", "yellow", "red", "invalid")[color]
