# WRED, EWMA and ECN marking of the reference model

PROFILE_SETS = 16
COLORS = 3
AVERAGE_FRACTION = 8
LFSR_WIDTH = 16
LFSR_MASK = (1 << LFSR_WIDTH) - 1

# Galois form of x^16 + x^14 + x^13 + x^11 + 1, shifted right
LFSR_TAPS = 0xB400
DEFAULT_SEED = 1

# Reset values of a profile
DEFAULT_MIN = 32768
DEFAULT_MAX = 32768
DEFAULT_SLOPE = 0
DEFAULT_ECN = 0
DEFAULT_SHIFT = 0

# WRED table fields: 4c + 0 to 3 for color c, and the shift of the set
FIELD_MIN, FIELD_MAX, FIELD_SLOPE, FIELD_ECN = 0, 1, 2, 3
FIELD_SHIFT = 12

PASS = "PASS"
DROP = "DROP"
MARK = "MARK"


def field_of(color, part):
    return 4 * color + part


class Lfsr:
    """16-bit Galois LFSR; each draw returns the state and then advances it once"""

    def __init__(self, seed=DEFAULT_SEED):
        self.load(seed)
        self.draws = 0

    def load(self, seed):
        self.state = (seed & LFSR_MASK) or 1

    def draw(self):
        value = self.state
        self.state >>= 1
        if value & 1:
            self.state ^= LFSR_TAPS
        self.draws += 1
        return value


class Profile:
    def __init__(self):
        self.minimum = DEFAULT_MIN
        self.maximum = DEFAULT_MAX
        self.slope = DEFAULT_SLOPE
        self.ecn = DEFAULT_ECN


def probability(average, profile):
    """Selection threshold in 1/65536 for an average in whole buffers"""
    return (average - profile.minimum) * profile.slope


class WredState:
    """Profile sets, per-queue averages and the shared LFSR"""

    def __init__(self, queues):
        self.sets = [[Profile() for _ in range(COLORS)] for _ in range(PROFILE_SETS)]
        self.shift = [DEFAULT_SHIFT] * PROFILE_SETS
        self.profile_of = [0] * queues
        self.average = [0] * queues
        self.lfsr = Lfsr()
        self.queues = queues
        self.last_probability = None

    def clear_datapath(self):
        self.average = [0] * self.queues

    def write(self, index, field, value):
        """Apply a write to one field of the WRED table"""
        if field == FIELD_SHIFT:
            self.shift[index] = value & 0xF
            return
        color, part = divmod(field, 4)
        if color >= COLORS:
            return
        profile = self.sets[index][color]
        if part == FIELD_MIN:
            profile.minimum = min(value & 0xFFFFFFFF, 32768)
        elif part == FIELD_MAX:
            profile.maximum = min(value & 0xFFFFFFFF, 32768)
        elif part == FIELD_SLOPE:
            profile.slope = value & 0xFFFF
        else:
            profile.ecn = value & 1

    def update_average(self, queue, usage):
        shift = self.shift[self.profile_of[queue]]
        difference = (usage << AVERAGE_FRACTION) - self.average[queue]
        self.average[queue] += difference >> shift
        return self.average[queue]

    def decide(self, queue, usage, color, capable):
        """Return PASS, DROP or MARK for one copy, then update the average

        The decision uses the whole buffers of the average as it was before the copy."""
        average = self.average[queue] >> AVERAGE_FRACTION
        self.update_average(queue, usage)
        profile = self.sets[self.profile_of[queue]][color]
        self.last_probability = None
        if average < profile.minimum:
            return PASS
        if average < profile.maximum:
            self.last_probability = probability(average, profile)
            if self.lfsr.draw() >= self.last_probability:
                return PASS
        if profile.ecn and capable:
            return MARK
        return DROP


# ECN field of a bare IP packet

def ecn_of(data):
    """(version, ECN codepoint) of a packet, or (version, None) when it has no field"""
    if len(data) < 2:
        return None, None
    version = data[0] >> 4
    if version == 4 and len(data) >= 20:
        return 4, data[1] & 3
    if version == 6 and len(data) >= 40:
        return 6, (data[1] >> 4) & 3
    return version, None


def capable(data):
    """ECT(0), ECT(1) and CE count as ECN-capable"""
    _, ecn = ecn_of(data)
    return ecn is not None and ecn != 0


def ones_sum(value):
    while value >> 16:
        value = (value & 0xFFFF) + (value >> 16)
    return value


def mark(data):
    """Bytes of a packet marked CE, with the IPv4 checksum updated by RFC 1624 (eqn. 3)"""
    version, ecn = ecn_of(data)
    if ecn is None or ecn == 0 or ecn == 3:
        return bytes(data)
    out = bytearray(data)
    if version == 4:
        old_word = data[0] << 8 | data[1]
        out[1] |= 3
        new_word = out[0] << 8 | out[1]
        checksum = data[10] << 8 | data[11]
        total = ones_sum((~checksum & 0xFFFF) + (~old_word & 0xFFFF) + new_word)
        checksum = ~total & 0xFFFF
        out[10], out[11] = checksum >> 8, checksum & 0xFF
    else:
        out[1] |= 0x30
    return bytes(out)
