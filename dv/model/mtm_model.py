# Malaga-TM transaction-level model

import bisect
import collections
import copy as copying
import heapq
import itertools
import math
import os
import struct

import policer as policing
import wred

# Block sizes
BUFFERS = 32768
RECORDS = 16384
ENTRIES = 16384
QUEUES = 256
BEAMS = 32
CLASS_BITS = 3
CLASSES = 1 << CLASS_BITS
MAX_PACKET = 9216
BUFFER_BYTES = 256
BEAT_BYTES = 16
UNFINISHED_LIMIT = 9216
START_SPACING = 6
TIME_MODULUS = 1024

# Reset values
DEFAULT_QUANTUM = 1500
DEFAULT_TIME_TICK = 96
DEFAULT_ALPHA_EXPONENT = 6
DEFAULT_READ_LATENCY = 96
DEFAULT_WRITE_LATENCY = 32

DROP_REASONS = ["POLICED", "WRED", "THRESHOLD", "EXHAUSTED", "AGE", "ERROR", "FLUSH"]
COUNTERS = (["SENT_PKTS", "SENT_BYTES", "ENQ_PKTS", "META_ERRORS"]
            + ["DROP_" + reason for reason in DROP_REASONS])

# Register offsets used by the timeline
REG_CTRL = 0x004
REG_AGE_LIMIT = 0x010
REG_TIME_TICK = 0x014
REG_ADMIT_CFG = 0x018
REG_LFSR_SEED = 0x01C
REG_COMMIT = 0x094

OPS = {"READ": 0, "WRITE": 1, "FLUSH": 2, "RESUME": 3}
TABLES = {"ADMIT_QUEUE": 1, "BEAM_CAP": 2, "SCHED_QUEUE": 3, "QUEUE_STATE": 4,
          "GROUP": 9, "WRED": 10, "POLICER": 11}
TABLES.update({"SCHED_BEAM": 5, "SHAPE_BEAM": 6, "SHAPE_QUEUE": 7, "SHAPE_LINK": 8})
FIELDS = {
    "ADMIT_QUEUE": {"RESERVED": 0, "USAGE": 1, "CHARGED": 2, "PROFILE": 3, "AVERAGE": 4},
    "GROUP": {"MASK": 0},
    "WRED": {"SHIFT": wred.FIELD_SHIFT},
    "POLICER": {"CIR": 0, "PIR": 1, "CBS": 2, "PBS": 3, "MODE": 4, "TC": 5, "TP": 6},
    "BEAM_CAP": {"CAP": 0, "USAGE": 1},
    "SCHED_QUEUE": {"QUANTUM": 0, "DEFICIT": 1},
    "QUEUE_STATE": {"PACKETS": 0, "BYTES": 1, "FLAGS": 2},
    "SCHED_BEAM": {"WEIGHT": 0, "DEFICIT": 1},
    "SHAPE_BEAM": {"CIR": 0, "PIR": 1, "CBS": 2, "PBS": 3, "CIR_TOKENS": 4, "PIR_TOKENS": 5},
    "SHAPE_QUEUE": {"RATE": 0, "DEPTH": 1, "TOKENS": 2},
    "SHAPE_LINK": {"RATE": 0, "DEPTH": 1, "TOKENS": 2},
}
RETURN_CODES = {"OK": 0, "BUSY": 1, "BAD_TABLE": 2, "BAD_INDEX": 3, "BAD_OP": 4, "BAD_FIELD": 5}

# Timing margins in cycles. They bound what the ports cannot show (a decision, a
# write response, a record read) and are wide on purpose, because a scenario keeps
# its phases further apart than these.
ADMIT_LATENCY = 400
VISIBLE_MARGIN = 3000
LAST_PACKET_MARGIN = 5000
HOST_ACCESS_CYCLES = 40
HOST_COMMAND_CYCLES = 1000
INIT_CYCLES = 60000
NEVER = float("inf")

# A soft reset takes effect a few cycles after its CTRL write, and a packet whose first
# beat falls in that time may still be taken and then lost.
SOFT_RESET_TAKE = 8

# RESETTING may clear up to a poll interval and a register read before the testbench
# sees it, so traffic may start again that much before the logged end of a soft reset.
SOFT_RESET_POLL = 60

# A packet is policed at the cycle of its first beat, exactly. The model can try later
# fixed delays (up to POLICE_LATENCY) and let a packet take either color when
# POLICE_JITTER cycles of refill would change it, but the specification allows neither.
POLICE_LATENCY = 0
POLICE_JITTER = 0


# Host commands of the statistics, interrupt and integrity checks, whose length the
# model does not bound. A scenario pins the commands after them with xoff.
LONG_COMMANDS = {
    "stats": (100, NEVER),
    "poll": (2, NEVER),
    "errlog": (2, NEVER),
    "audit": (2, NEVER),
    "irq": (2, 2),
    "irq_race": (10, NEVER),
    "irq_read": (10, NEVER),
    "indrc": (2, NEVER),
    "irqrise": (0, NEVER),
    "unwritten": (0, 2),
    "counts": (8, NEVER),
    "atmost": (2, NEVER),
    "wrs": (2, NEVER),
    "wrrd": (2, NEVER),
    "wrirq": (2, NEVER),
}


class ScenarioError(Exception):
    pass


def ceil_div(value, divisor):
    return -(-value // divisor)


def beam_of(queue):
    return queue >> CLASS_BITS


def class_of(queue):
    return queue & (CLASSES - 1)


# Scenario files

def _strip(line):
    return line.split("#", 1)[0].strip()


def read_pcap(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < 24:
        raise ScenarioError("%s: too short for a pcap header" % path)
    magic = struct.unpack_from("<I", data, 0)[0]
    if magic in (0xA1B2C3D4, 0xA1B23C4D):
        order = "<"
    elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
        order = ">"
    else:
        raise ScenarioError("%s: magic 0x%08x is not pcap" % (path, magic))
    linktype = struct.unpack_from(order + "I", data, 20)[0]
    if linktype != 101:
        raise ScenarioError("%s: link type %d, expected 101 (raw IP)" % (path, linktype))
    records = []
    offset = 24
    while offset < len(data):
        if offset + 16 > len(data):
            raise ScenarioError("%s: truncated record header" % path)
        included = struct.unpack_from(order + "I", data, offset + 8)[0]
        offset += 16
        if offset + included > len(data):
            raise ScenarioError("%s: truncated record %d" % (path, len(records)))
        records.append(bytes(data[offset:offset + included]))
        offset += included
    return records


def write_pcap(path, records):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 101))
        for index, record in enumerate(records):
            handle.write(struct.pack("<IIII", index, 0, len(record), len(record)))
            handle.write(record)


def read_meta(path):
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if not text:
                continue
            words = text.split()
            try:
                tuser = int(words[0], 16)
                idle = int(words[1])
                keep_error = None
                for word in words[2:]:
                    name, value = word.split("=")
                    if name == "keep_error_beat":
                        keep_error = int(value)
                    elif name == "keep_beat":
                        beat, keep = value.split(":")
                        keep_error = (int(beat), int(keep, 16))
                    else:
                        raise ValueError(word)
            except (ValueError, IndexError):
                raise ScenarioError("%s:%d: cannot parse '%s'" % (path, number, text))
            entries.append((tuser, idle, keep_error))
    return entries


def read_checks(path):
    checks = []
    if not os.path.exists(path):
        return checks
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if text:
                checks.append((number, text.split()))
    return checks


class Packet:
    def __init__(self, index, data, tuser, idle, keep_error):
        self.index = index
        self.data = data
        self.tuser = tuser
        self.idle = idle
        self.keep_error = keep_error
        self.beats = max(1, ceil_div(len(data), BEAT_BYTES))
        if isinstance(keep_error, tuple):
            self.keep_error = keep_fault(keep_error[0], keep_error[1], len(data), self.beats)
        self.queue = tuser & 0xFF
        self.beam = (tuser >> 8) & 0x1F
        self.policer = (tuser >> 13) & 0x1FF
        self.police_enable = (tuser >> 22) & 1
        self.multicast = (tuser >> 23) & 1
        self.group = (tuser >> 24) & 0xFF
        self.color = (tuser >> 32) & 0x3
        self.length = (tuser >> 34) & 0x3FFF
        self.beats = max(1, ceil_div(len(data), BEAT_BYTES))
        self.buffers = ceil_div(self.length, BUFFER_BYTES)
        self.number = index
        self.mask = 0
        self.copy_rank = 0
        self.copies = 1

    @property
    def qclass(self):
        return class_of(self.queue)

    def describe(self):
        if self.multicast:
            return "packet %d (copy to queue %d, %d bytes)" % (self.number, self.queue,
                                                              self.length)
        return "packet %d (queue %d, %d bytes)" % (self.number, self.queue, self.length)


def keep_fault(beat, keep, length, beats):
    """The beat of a TKEEP given in meta.txt when it breaks the packet, or None"""
    if beat >= beats:
        return None
    contiguous = keep != 0 and (keep + 1) & keep == 0
    if beat + 1 < beats:
        return None if keep == 0xFFFF else beat
    if not contiguous or bin(keep).count("1") != length - 16 * beat:
        return beat
    return None


def metadata_error(packet):
    """Name the metadata fault that drops a packet at intake, or None"""
    if packet.length == 0 or packet.length > MAX_PACKET:
        return "length %d" % packet.length
    if packet.color == 3:
        return "color 3"
    if not packet.multicast and beam_of(packet.queue) != packet.beam:
        return "queue %d is not on beam %d" % (packet.queue, packet.beam)
    if packet.keep_error == 0:
        return "TKEEP of the first beat"
    return None


def length_error(packet):
    if len(packet.data) != packet.length:
        return True
    return packet.keep_error is not None and 0 < packet.keep_error < packet.beats


def write_bursts(packet):
    """Write bursts (and responses) of an admitted packet"""
    return max(1, ceil_div(min(len(packet.data), packet.length), BUFFER_BYTES))


def read_beats(packet):
    return ceil_div(packet.length, BEAT_BYTES)


def last_beat_bytes(length):
    return length - BEAT_BYTES * (ceil_div(length, BEAT_BYTES) - 1)


# Admission arithmetic

def alpha_times(exponent, value):
    """alpha * max(0, value), truncated to whole buffers"""
    exponent = min(exponent & 0xF, 9)
    value = max(0, value)
    if exponent >= 6:
        return value << (exponent - 6)
    return value >> (6 - exponent)


class AdmitState:
    def __init__(self):
        self.reserved = [0] * QUEUES
        self.cap = [BUFFERS] * BEAMS
        self.exponent = DEFAULT_ALPHA_EXPONENT
        self.wred = wred.WredState(QUEUES)
        self.clear_datapath()

    def clear_datapath(self):
        self.wred.clear_datapath()
        self.free = BUFFERS
        self.records = RECORDS
        self.entries = ENTRIES
        self.usage = [0] * QUEUES
        self.charged = [0] * QUEUES
        self.beam_usage = [0] * BEAMS
        self.unused_total = sum(self.reserved)

    def unused(self, queue):
        return max(0, self.reserved[queue] - self.charged[queue])

    def shared_free(self):
        return self.free - self.unused_total

    def set_reserved(self, queue, value):
        self.unused_total -= self.unused(queue)
        self.reserved[queue] = min(value, BUFFERS)
        self.unused_total += self.unused(queue)

    def _charge(self, queue, delta):
        self.unused_total -= self.unused(queue)
        self.charged[queue] += delta
        self.unused_total += self.unused(queue)

    def decide(self, queue, buffers, flushing=False, quarantined=False, owner=None):
        """Return None when the copy is admitted, else the drop reason

        owner names the queue that a multicast packet's chain is already charged to, for
        every copy after the first admitted one. Such a copy needs only an entry, and its
        queue and beam limits, because its buffers and record are already taken."""
        if flushing:
            return "FLUSH"
        if quarantined:
            return "ERROR"
        if owner is not None:
            if self.entries < 1:
                return "EXHAUSTED"
            shared = self.shared_free()
            beam = beam_of(queue)
            if (self.usage[queue] + buffers <= self.reserved[queue]
                    + alpha_times(self.exponent, shared)
                    and self.beam_usage[beam] + buffers <= self.cap[beam]):
                return None
            return "THRESHOLD"
        if self.records < 1 or self.entries < 1 or self.free < buffers:
            return "EXHAUSTED"
        unused = self.unused(queue)
        if buffers <= unused:
            return None
        shared = self.shared_free()
        beam = beam_of(queue)
        if (self.usage[queue] + buffers <= self.reserved[queue] + alpha_times(self.exponent, shared)
                and self.beam_usage[beam] + buffers <= self.cap[beam]
                and shared >= buffers - unused):
            return None
        return "THRESHOLD"

    def admit(self, queue, buffers, owner=True):
        """Admit a copy; owner is False for a later copy of a charged multicast chain"""
        self.usage[queue] += buffers
        self.beam_usage[beam_of(queue)] += buffers
        if owner:
            self._charge(queue, buffers)
            self.free -= buffers
            self.records -= 1
        self.entries -= 1

    def release_entry(self):
        self.entries += 1

    def release_copy(self, queue, buffers):
        self.usage[queue] -= buffers
        self.beam_usage[beam_of(queue)] -= buffers

    def release_record(self, owner, buffers):
        self._charge(owner, -buffers)
        self.free += buffers
        self.records += 1


# Scheduler of one beam

class BeamScheduler:
    """Strict priority for classes 0 and 1, then DRR over classes 2 to 7"""

    def __init__(self, beam, quanta=None):
        self.beam = beam
        self.quanta = quanta if quanta is not None else {}
        self.packets = {cls: collections.deque() for cls in range(CLASSES)}
        self.active = collections.deque()
        self.on_list = set()
        self.deficit = collections.defaultdict(int)
        self.turn_open = False

    def queue(self, cls):
        return (self.beam << CLASS_BITS) | cls

    def quantum(self, cls):
        return self.quanta.get(self.queue(cls), DEFAULT_QUANTUM)

    def enqueue(self, cls, key, length):
        self.packets[cls].append((key, length))
        if cls >= 2 and cls not in self.on_list:
            self.on_list.add(cls)
            self.active.append(cls)
            self.deficit[cls] = 0

    def flush(self, cls):
        removed = list(self.packets[cls])
        self.packets[cls].clear()
        return removed

    def backlogged(self):
        return any(self.packets[cls] for cls in range(CLASSES))

    def _drr_step(self, active, deficit, turn_open, commit):
        """Run DRR steps until one sends; return (cls, turn_open after it)"""
        steps = 0
        while active and steps < 1_000_000:
            steps += 1
            cls = active[0]
            queue = self.packets[cls]
            if not queue:
                active.popleft()
                deficit[cls] = 0
                if commit:
                    self.on_list.discard(cls)
                turn_open = False
                continue
            if not turn_open:
                deficit[cls] += self.quantum(cls)
                turn_open = True
            length = queue[0][1]
            if length <= deficit[cls]:
                deficit[cls] -= length
                if commit:
                    queue.popleft()
                    if not queue:
                        active.popleft()
                        self.on_list.discard(cls)
                        deficit[cls] = 0
                        turn_open = False
                    elif queue[0][1] > deficit[cls]:
                        active.rotate(-1)
                        turn_open = False
                return cls, turn_open
            active.rotate(-1)
            turn_open = False
        return None, False

    def peek(self):
        """The (cls, key, length) that the next decision would send"""
        for cls in (0, 1):
            if self.packets[cls]:
                key, length = self.packets[cls][0]
                return cls, key, length
        active = collections.deque(self.active)
        deficit = collections.defaultdict(int, self.deficit)
        cls, _ = self._drr_step(active, deficit, self.turn_open, commit=False)
        if cls is None:
            return None
        key, length = self.packets[cls][0]
        return cls, key, length

    def decide(self):
        """Make one decision; return (cls, key, length) or None"""
        for cls in (0, 1):
            if self.packets[cls]:
                key, length = self.packets[cls].popleft()
                return cls, key, length
        head = {cls: self.packets[cls][0] for cls in self.active if self.packets[cls]}
        cls, self.turn_open = self._drr_step(self.active, self.deficit, self.turn_open,
                                             commit=True)
        if cls is None:
            return None
        key, length = head[cls]
        return cls, key, length

    def drain(self):
        order = []
        while True:
            chosen = self.decide()
            if chosen is None:
                return order
            order.append(chosen)


# Testbench outputs

class OutLine:
    def __init__(self, number, first, last, tdest, tuser, count, payload):
        self.number = number
        self.first = first
        self.last = last
        self.tdest = tdest
        self.tuser = tuser
        self.count = count
        self.payload = payload
        self.error = tuser & 1
        self.color = (tuser >> 1) & 3
        self.queue = (tuser >> 3) & 0xFF
        self.packet = None

    def describe(self):
        return "out.txt line %d (cycles %d-%d, beam %d, queue %d, %d bytes%s)" % (
            self.number, self.first, self.last, self.tdest, self.queue, self.count,
            ", error" if self.error else "")


def _number(word):
    word = word.strip()
    if word.lower().startswith("0x"):
        return int(word, 16)
    return int(word)


def read_out(path):
    lines = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if not text:
                continue
            words = text.split()
            try:
                first, last, tdest = int(words[0]), int(words[1]), int(words[2])
                tuser = int(words[3], 16)
                count = int(words[4])
                payload = bytes.fromhex(words[5]) if len(words) > 5 else b""
            except (ValueError, IndexError):
                raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
            if len(payload) != count:
                raise ScenarioError("%s:%d: %d payload bytes for a count of %d"
                                    % (path, number, len(payload), count))
            lines.append(OutLine(number, first, last, tdest, tuser, count, payload))
    return lines


def read_counters(path):
    values = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if not text:
                continue
            words = text.split()
            if len(words) != 2:
                raise ScenarioError("%s:%d: expected '<name> <value>'" % (path, number))
            name = words[0].upper()
            for index, reason in enumerate(DROP_REASONS):
                if name in ("DROP[%d]" % index, "DROP_%d" % index, "DROP%d" % index):
                    name = "DROP_" + reason
            try:
                values[name] = _number(words[1])
            except ValueError:
                raise ScenarioError("%s:%d: '%s' is not a number" % (path, number, words[1]))
    return values


def read_numbers(path, columns):
    rows = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if not text:
                continue
            words = text.split()
            if len(words) < columns:
                raise ScenarioError("%s:%d: expected %d columns" % (path, number, columns))
            rows.append((number, words))
    return rows


def read_xoff(path):
    """(cycle, mask, raised by the sink on a beat) of every line of xoff.txt"""
    changes = []
    for number, words in read_numbers(path, 2):
        try:
            changes.append((int(words[0]), int(words[1], 16), words[2:] == ["beat"]))
        except ValueError:
            raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
        if words[2:] not in ([], ["beat"]):
            raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
    return changes


def read_resets(path):
    resets = []
    if not os.path.exists(path):
        return None
    for number, words in read_numbers(path, 3):
        try:
            resets.append((int(words[0]), int(words[1]), words[2]))
        except ValueError:
            raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
    return resets


def read_runs(path):
    """Runs of back-to-back beats of one beam: (first, last, beam, bytes)"""
    runs = []
    for number, words in read_numbers(path, 4):
        try:
            runs.append(tuple(int(word) for word in words[:4]))
        except ValueError:
            raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
    return runs


def read_host_log(path):
    """{host.txt line: (kind, first cycle, last cycle)}, or None without the file"""
    if not os.path.exists(path):
        return None
    entries = {}
    for number, words in read_numbers(path, 4):
        try:
            entries[int(words[0])] = (words[1], int(words[2]), int(words[3]))
        except ValueError:
            raise ScenarioError("%s:%d: cannot parse the line" % (path, number))
    return entries


# Host timeline

class HostEvent:
    def __init__(self, number, words, start, end):
        self.number = number
        self.words = words
        self.kind = words[0]
        self.start = start
        self.end = end

    def describe(self):
        return "host.txt line %d (%s)" % (self.number, " ".join(self.words))


def _code(word, names):
    upper = word.upper()
    if upper in names:
        return names[upper]
    return int(word, 0)


def parse_indirect(words):
    """(op, table, field, index, data) of an ind command, with names resolved"""
    op = _code(words[1], OPS)
    table = _code(words[2], TABLES)
    table_name = {value: key for key, value in TABLES.items()}.get(table, "")
    field_names = dict(FIELDS.get(table_name, {}))
    field = _code(words[3], field_names)
    index = int(words[4], 0)
    data = int(words[5], 16)
    return op, table, field, index, data


def read_host(path):
    """Parse host.txt into events with the earliest and latest cycle of each"""
    events = []
    early = late = 0
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = _strip(raw)
            if not text:
                continue
            words = text.split()
            kind = words[0]
            try:
                if kind == "at":
                    target = int(words[1])
                    early = max(early, target)
                    late = max(late, target)
                    cost = (0, 0)
                elif kind == "wait":
                    cost = (int(words[1]), int(words[1]))
                elif kind in ("wr", "rd"):
                    cost = (2, HOST_ACCESS_CYCLES)
                elif kind == "ind":
                    parse_indirect(words)
                    cost = (8, HOST_COMMAND_CYCLES)
                elif kind == "drain":
                    cost = (int(words[1]) if len(words) > 1 else 2000, NEVER)
                elif kind == "rst":
                    cost = (16, 20)
                elif kind == "init":
                    cost = (30000, INIT_CYCLES)
                elif kind == "softrst":
                    cost = (100, INIT_CYCLES + HOST_COMMAND_CYCLES)
                elif kind in LONG_COMMANDS:
                    cost = LONG_COMMANDS[kind]
                elif kind in ("xoff", "tready", "start", "mem_slverr", "mem_decerr", "mem_bresp_err",
                              "mem_latency", "mem_stall", "mem_strict", "limit", "end"):
                    cost = (0, 2)
                else:
                    raise ScenarioError("%s:%d: unknown command '%s'" % (path, number, kind))
            except (ValueError, IndexError, KeyError):
                raise ScenarioError("%s:%d: cannot parse '%s'" % (path, number, text))
            events.append(HostEvent(number, words, early, late))
            early += cost[0]
            late += cost[1]
            if kind == "end":
                break
    return events


# XOFF history

class XoffHistory:
    def __init__(self, changes):
        self.cycles = [0]
        self.masks = [0]
        for cycle, mask in sorted(changes, key=lambda change: change[0]):
            if cycle == self.cycles[-1]:
                self.masks[-1] = mask
            else:
                self.cycles.append(cycle)
                self.masks.append(mask)

    def mask_at(self, cycle):
        return self.masks[bisect.bisect_right(self.cycles, cycle) - 1]

    def held(self, beam, cycle):
        return (self.mask_at(cycle) >> beam) & 1

    def clear_after(self, beam, cycle):
        """First cycle at or after cycle where the beam's XOFF bit is clear"""
        position = bisect.bisect_right(self.cycles, cycle) - 1
        if not (self.masks[position] >> beam) & 1:
            return cycle
        for index in range(position + 1, len(self.cycles)):
            if not (self.masks[index] >> beam) & 1:
                return self.cycles[index]
        return NEVER

    def held_through(self, beam, start, end):
        return self.clear_after(beam, start) > end

    def rises(self, beam):
        """(rise, fall) cycles of every XOFF episode of a beam"""
        episodes = []
        rise = None
        for cycle, mask in zip(self.cycles, self.masks):
            bit = (mask >> beam) & 1
            if bit and rise is None:
                rise = cycle
            elif not bit and rise is not None:
                episodes.append((rise, cycle))
                rise = None
        if rise is not None:
            episodes.append((rise, NEVER))
        return episodes

    def final_mask(self):
        return self.masks[-1]


# Scenario and run folders

class Scenario:
    def __init__(self, folder):
        self.folder = folder
        for name in ("packets.pcap", "meta.txt", "host.txt"):
            if not os.path.exists(os.path.join(folder, name)):
                raise ScenarioError("%s is missing" % os.path.join(folder, name))
        records = read_pcap(os.path.join(folder, "packets.pcap"))
        meta = read_meta(os.path.join(folder, "meta.txt"))
        if len(records) != len(meta):
            raise ScenarioError("packets.pcap holds %d packets and meta.txt %d lines"
                                % (len(records), len(meta)))
        self.packets = [Packet(index, data, *entry)
                        for index, (data, entry) in enumerate(zip(records, meta))]
        self.host = read_host(os.path.join(folder, "host.txt"))
        self.checks = read_checks(os.path.join(folder, "checks.txt"))


class RunLogs:
    def __init__(self, folder):
        self.folder = folder
        for name in ("out.txt", "counters.txt", "arrivals.txt", "xoff.txt"):
            if not os.path.exists(os.path.join(folder, name)):
                raise ScenarioError("%s is missing" % os.path.join(folder, name))
        self.out = read_out(os.path.join(folder, "out.txt"))
        self.counters = read_counters(os.path.join(folder, "counters.txt"))
        self.arrivals = [int(words[0]) for _, words in
                         read_numbers(os.path.join(folder, "arrivals.txt"), 1)]
        # Lines of xoff commands time the host, and the sink's own rises join them in
        # the XOFF history
        changes = read_xoff(os.path.join(folder, "xoff.txt"))
        self.xoff_all = [(cycle, mask) for cycle, mask, _ in changes]
        self.xoff = [(cycle, mask) for cycle, mask, beat in changes if not beat]
        self.xoff_beats = [(cycle, mask) for cycle, mask, beat in changes if beat]
        self.resets = read_resets(os.path.join(folder, "resets.txt"))
        runs = os.path.join(folder, "runs.txt")
        self.runs = read_runs(runs) if os.path.exists(runs) else None
        self.host_log = read_host_log(os.path.join(folder, "host_log.txt"))


def admission_key(key):
    """False for the tables that admission never reads (groups are read at arrival)"""
    return not (isinstance(key, tuple) and key[1] in (TABLES["GROUP"], TABLES["POLICER"]))


# Outcomes of a copy

SENT = "SENT"
ABORT = "ABORT"
CUT = "CUT"
META = "META"
LOST = "LOST"
HELD = "HELD"
POISONED = "POISONED"

# A copy of a multicast packet that intake dropped whole, counted on its first copy
GONE = "GONE"


def outcome_counters(packet, outcome, linked):
    deltas = collections.Counter()
    if outcome == SENT:
        deltas["SENT_PKTS"] += 1
        deltas["SENT_BYTES"] += packet.length
    elif outcome in (ABORT, POISONED):
        deltas["DROP_ERROR"] += 1
    elif outcome == META:
        deltas["META_ERRORS"] += 1
    elif outcome.startswith("DROP_"):
        deltas[outcome] += 1
    if linked:
        deltas["ENQ_PKTS"] += 1
    return deltas


class Life:
    """What the model knows about one input packet"""

    def __init__(self, packet):
        self.packet = packet
        self.arrival = None
        self.last_low = self.last_high = None
        self.soft_reset = None
        self.write_error = False
        self.final = set()
        self.segment = None
        self.counted = True
        self.options = set()
        self.reasons = []
        self.line = None
        self.admitted = None
        self.first_vis = None
        self.last_vis = None
        self.reader_low = None
        self.abort_beat = None
        self.marked = False
        self.bad_word = False
        self.police_free = False
        self.wred_probability = None
        self.admit_high = None

    def add(self, outcome, linked, reason=""):
        self.options.add((outcome, linked))
        if reason:
            self.reasons.append(reason)

    def replace(self, outcome, linked, reason=""):
        self.options = set()
        self.add(outcome, linked, reason)


class Problem:
    def __init__(self, cycle, text):
        self.cycle = cycle
        self.text = text


class Evaluation:
    def __init__(self, scenario, logs):
        self.scenario = scenario
        self.logs = logs
        self.problems = []
        self.notes = []
        self.lives = [Life(packet) for packet in scenario.packets]
        self.xoff = XoffHistory(logs.xoff_all)
        self.static_orders = {}
        self.expected_counters = {}
        self.timing_dependent = []

    def problem(self, cycle, text):
        self.problems.append(Problem(cycle, text))

    def note(self, text):
        self.notes.append(text)

    def run(self):
        self._timeline()
        self._copies()
        self._arrivals()
        self._match_output()
        self._police()
        self._admission()
        self._downstream()
        import integ
        integ.apply(self)
        self._static_orders()
        self._read_errors()
        self._resolve()
        self._marks()
        self._queue_order()
        self._strict_priority()
        self._counters()
        return self

    # Host timeline, resets and configuration changes

    def _timeline(self):
        events = self.scenario.host

        # Pin the host commands whose cycle the testbench logged. Each xoff command has a
        # line in xoff.txt and each reset one in resets.txt, and start comes before the
        # first arrival. Every other command lies between the pinned ones around it.
        anchors = {}
        xoff_events = [event for event in events if event.kind == "xoff"]
        if len(xoff_events) == len(self.logs.xoff):
            for event, (cycle, _) in zip(xoff_events, self.logs.xoff):
                anchors[id(event)] = (cycle - 1, cycle - 1)
        elif xoff_events:
            self.note("xoff.txt has %d lines for %d xoff commands, so they are not used "
                      "to time the host" % (len(self.logs.xoff), len(xoff_events)))
        reset_events = [event for event in events if event.kind in ("rst", "softrst")]
        resets = self.logs.resets
        if resets is not None and len(resets) == len(reset_events):
            for event, (start, end, _) in zip(reset_events, resets):
                anchors[id(event)] = (start, end)
        elif reset_events:
            self.note("resets.txt does not list every reset, so reset cycles are estimated")
        # Pin register writes and indirect commands from host_log.txt, and keep the cycle
        # in which each soft reset's CTRL write was taken
        self.soft_accepts = []
        host_log = self.logs.host_log or {}
        for event in events:
            logged = host_log.get(event.number)
            if logged is None or logged[0] != event.kind:
                continue
            if event.kind in ("wr", "ind"):
                anchors[id(event)] = (logged[1], max(logged[1], logged[2]))
            elif event.kind == "softrst":
                self.soft_accepts.append(logged[1])
        start_events = [event for event in events if event.kind == "start"]
        if start_events and self.logs.arrivals:
            anchors.setdefault(id(start_events[0]), (None, self.logs.arrivals[0] - 1))
        floor = 0
        for event in events:
            if id(event) in anchors:
                low, high = anchors[id(event)]
                if low is not None:
                    event.start = low
                    event.end = high
                    floor = high
                    continue
            event.start = max(event.start, floor)
        ceiling = NEVER
        for event in reversed(events):
            if id(event) in anchors:
                low, high = anchors[id(event)]
                ceiling = min(ceiling, high if low is None else low)
                if low is None:
                    event.end = min(event.end, high)
                continue
            event.end = min(event.end, ceiling)
            event.start = min(event.start, event.end)

        self.resets = []
        for event in reset_events:
            self.resets.append((event.start, event.end, "hard" if event.kind == "rst" else "soft"))
        self.hard_resets = [(start, end) for start, end, kind in self.resets if kind == "hard"]
        self.soft_resets = [(start, end) for start, end, kind in self.resets if kind == "soft"]

        self.config = []
        self.flushes = collections.defaultdict(list)
        self.read_errors = []
        self.write_errors = []
        self.latency = [(0, DEFAULT_READ_LATENCY, DEFAULT_WRITE_LATENCY)]
        for event in events:
            words = event.words
            if event.kind == "wr":
                address = int(words[1], 16)
                value = int(words[2], 16)
                if address in (REG_AGE_LIMIT, REG_TIME_TICK, REG_ADMIT_CFG, REG_LFSR_SEED,
                               REG_COMMIT):
                    self.config.append((event, address, 0, value))
            elif event.kind == "ind":
                op, table, field, index, data = parse_indirect(words)
                rc = words[6].upper() if len(words) > 6 else "OK"
                if rc not in ("OK", "0"):
                    continue
                if op == OPS["WRITE"]:
                    self.config.append((event, ("table", table, field), index, data))
                elif op in (OPS["FLUSH"], OPS["RESUME"]) and table == TABLES["QUEUE_STATE"]:
                    self.flushes[index].append((event, op))
            elif event.kind in ("mem_slverr", "mem_decerr"):
                self.read_errors.append((event, int(words[1])))
            elif event.kind == "mem_bresp_err":
                self.write_errors.append((event, int(words[1])))
            elif event.kind == "mem_latency":
                self.latency.append((event.start, int(words[1]), int(words[2])))
        self.read_latency_floor = min(entry[1] for entry in self.latency)

        # Pair each FLUSH with the RESUME that ends it. A reset clears the queue state, so
        # a flush still open at a reset ends with it.
        self.flush_windows = collections.defaultdict(list)
        for queue, entries in self.flushes.items():
            opened = None
            for event, op in entries + [(None, None)]:
                if opened is not None:
                    reset = self._reset_after(opened.end)
                    ends = event.start if event is not None else NEVER
                    if reset is not None and reset[0] < ends:
                        self.flush_windows[queue].append((opened.start, opened.end) + reset)
                        opened = None
                if event is None:
                    break
                if op == OPS["FLUSH"] and opened is None:
                    opened = event
                elif op == OPS["RESUME"] and opened is not None:
                    self.flush_windows[queue].append((opened.start, opened.end, event.start,
                                                      event.end))
                    opened = None
            if opened is not None:
                self.flush_windows[queue].append((opened.start, opened.end, NEVER, NEVER))

    def _reset_after(self, cycle):
        """(start, end) of the first reset that starts after the cycle, or None"""
        later = [(start, end) for start, end, _ in self.resets if start > cycle]
        return min(later) if later else None

    def write_latency_at(self, cycle):
        value = DEFAULT_WRITE_LATENCY
        for start, _, write in self.latency:
            if start <= cycle:
                value = write
        return value

    def quantum_at(self, queue, cycle):
        """Quantum in force at a cycle: a write goes to the shadow bank, and a COMMIT makes
        the shadow bank active"""
        key = ("table", TABLES["SCHED_QUEUE"], FIELDS["SCHED_QUEUE"]["QUANTUM"])
        shadow = DEFAULT_QUANTUM
        value = DEFAULT_QUANTUM
        for event, name, index, data in self.config:
            if event.end >= cycle or self._segment_of(event.start) != self._segment_of(cycle):
                continue
            if name == key and index == queue:
                shadow = data & 0xFFFF
            elif name == REG_COMMIT and data & 1:
                value = shadow
        return value

    def register_at(self, address, cycle, default):
        value = default
        for event, key, _, data in self.config:
            if key == address and event.start <= cycle and self._segment_of(event.start) == \
                    self._segment_of(cycle):
                value = data
        return value

    def _segment_of(self, cycle):
        """Index of the hard-reset epoch that a cycle falls in"""
        return sum(1 for start, _ in self.hard_resets if start <= cycle)

    # Copies of each packet

    def table_at(self, table, field, index, cycle, default):
        """Value of a table field that every write done before a cycle leaves"""
        key = ("table", table, field)
        value = default
        for event, name, entry, data in self.config:
            if name != key or entry != index:
                continue
            if self._segment_of(event.start) != self._segment_of(cycle):
                continue
            if event.end < cycle:
                value = data
            elif event.start <= cycle:
                self.problem(cycle, "%s may be pending when a packet needs it" % event.describe())
        return value

    def _copies(self):
        """One life per copy. A multicast packet has one per beam of its group, in beam
        order, with the class of its TUSER queue."""
        arrivals = self.logs.arrivals
        lives = []
        self.copies_of = []
        for packet in self.scenario.packets:
            copies = [copying.copy(packet)]
            if packet.multicast and packet.index < len(arrivals):
                mask = self.table_at(TABLES["GROUP"], 0, packet.group, arrivals[packet.index], 0)
                copies[0].mask = mask
                beams = [beam for beam in range(BEAMS) if mask >> beam & 1]
                if metadata_error(copies[0]) is None and beams:
                    copies = []
                    for rank, beam in enumerate(beams):
                        duplicate = copying.copy(packet)
                        duplicate.mask = mask
                        duplicate.beam = beam
                        duplicate.queue = beam << CLASS_BITS | class_of(packet.queue)
                        duplicate.copy_rank = rank
                        copies.append(duplicate)
            group = []
            for duplicate in copies:
                duplicate.index = len(lives)
                duplicate.copies = len(copies)
                life = Life(duplicate)
                lives.append(life)
                group.append(life)
            self.copies_of.append(group)
        self.lives = lives

    # Arrivals and visibility windows

    def _arrivals(self):
        arrivals = self.logs.arrivals
        packets = self.scenario.packets
        if len(arrivals) > len(packets):
            self.problem(None, "arrivals.txt has %d lines for %d packets"
                         % (len(arrivals), len(packets)))
        if len(arrivals) < len(packets):
            self.problem(None, "the source sent %d of %d packets" % (len(arrivals), len(packets)))
        for life in self.lives:
            if life.packet.number < len(arrivals):
                life.arrival = arrivals[life.packet.number]
                life.segment = self._segment_of(life.arrival)
        self.final_segment = len(self.hard_resets)
        sent = [life for life in self.lives if life.arrival is not None
                and life.packet.copy_rank == 0]

        # Check the spacing of packet starts on s_axis
        for before, after in zip(sent, sent[1:]):
            if after.segment == before.segment and after.arrival - before.arrival < START_SPACING:
                self.problem(after.arrival, "%s started %d cycles after %s, less than %d"
                             % (after.packet.describe(), after.arrival - before.arrival,
                                before.packet.describe(), START_SPACING))
                break
        for position, life in enumerate(sent):
            packet = life.packet
            last_low = life.arrival + packet.beats - 1
            if position + 1 < len(sent):
                following = sent[position + 1]
                last_high = following.arrival - following.packet.idle - 1
            else:
                last_high = life.arrival + 4 * packet.beats + LAST_PACKET_MARGIN
            last_high = max(last_high, last_low)
            life.last_low = last_low
            life.last_high = last_high
            life.first_vis = last_low + 2
            life.last_vis = last_high + self.write_latency_at(life.arrival) + VISIBLE_MARGIN
            life.counted = life.segment == self.final_segment
            life.soft_reset = None
            for position, (start, end) in enumerate(self.soft_resets):
                taken = start + HOST_ACCESS_CYCLES
                if position < len(self.soft_accepts):
                    taken = self.soft_accepts[position]
                if self._segment_of(start) != life.segment:
                    continue
                if life.arrival < start or start <= life.arrival <= taken + SOFT_RESET_TAKE:
                    life.soft_reset = (start, end)
                    break
                if life.arrival <= end - SOFT_RESET_POLL:
                    self.problem(life.arrival, "%s was taken during the soft reset of cycles "
                                 "%d to %d" % (life.packet.describe(), start, end))

        # Admission decides one copy per 6 cycles, so the copies of the packets ahead
        # can hold a packet's decision, and all that follows it, back beyond the usual
        # bound. Unicast traffic never does.
        backlog = -NEVER
        previous = -NEVER
        for life in sent:
            if any(previous < start <= life.arrival for start, _, _ in self.resets):
                backlog = -NEVER
            previous = life.arrival
            copies = len(self.copies_of[life.packet.number])
            backlog = max(life.arrival + ADMIT_LATENCY, backlog + START_SPACING * copies)
            life.admit_high = backlog
            life.last_vis += backlog - (life.arrival + ADMIT_LATENCY)

        # Copies share the timing of their packet
        for group in self.copies_of:
            for life in group[1:]:
                for name in ("last_low", "last_high", "first_vis", "last_vis", "counted",
                             "soft_reset", "admit_high"):
                    setattr(life, name, getattr(group[0], name))

    # Output lines matched to packets, per queue in order

    def _match_output(self):
        pending = collections.defaultdict(list)
        for life in self.lives:
            if life.arrival is not None and metadata_error(life.packet) is None \
                    and not length_error(life.packet):
                pending[life.packet.queue].append(life)
        skipped = {}
        position = collections.defaultdict(int)
        self.lines = sorted(self.logs.out, key=lambda line: (line.first, line.number))
        for line in self.lines:
            queue = line.queue
            candidates = pending[queue]
            start = position[queue]
            found = None
            for index in range(start, len(candidates)):
                if self._line_matches(line, candidates[index].packet):
                    found = index
                    break
            if found is None:
                earlier = [life for life in skipped.values()
                           if life.packet.queue == queue and self._line_matches(line, life.packet)]
                if earlier:
                    self.problem(line.first, "%s is %s, sent after later packets of its queue"
                                 % (line.describe(), earlier[0].packet.describe()))
                    earlier[0].line = line
                    line.packet = earlier[0].packet
                    del skipped[earlier[0].packet.index]
                else:
                    self.problem(line.first, "%s matches no packet of queue %d still to be sent"
                                 % (line.describe(), queue))
                continue
            for life in candidates[start:found]:
                skipped[life.packet.index] = life
            life = candidates[found]
            position[queue] = found + 1
            life.line = line
            line.packet = life.packet

    @staticmethod
    def _line_matches(line, packet):
        # A copy may leave as sent or marked CE, and _marks checks which one it had to be
        data = packet.data[:packet.length]
        variants = set([data, wred.mark(data)])
        if not line.error:
            return line.payload in variants
        if line.count % BEAT_BYTES or line.count > ceil_div(packet.length, BEAT_BYTES) * BEAT_BYTES:
            return False
        keep = line.count - BEAT_BYTES
        return keep >= 0 and any(line.payload[:keep] == variant[:keep] for variant in variants)

    # Policers

    @staticmethod
    def _seen_color(group):
        for life in group:
            if life.line is not None and not life.line.error:
                return life.line.color
        return None

    def _police_run(self, groups, writes, latency):
        """Color the policed packets with a fixed update delay; return the mismatches"""
        policers = collections.defaultdict(policing.Policer)
        pending = list(writes)
        mismatches = []
        results = []
        for group in groups:
            packet = group[0].packet
            cycle = group[0].arrival + latency
            # A host command acts at one cycle h within its window, and the buckets are
            # refilled with the old values up to h
            while pending and pending[0][0].end < cycle:
                event, index, field, value = pending.pop(0)
                policers[index].write_at(event.start + 1, event.end, field, value)
            racing = [(field, value) for event, index, field, value in pending
                      if event.start <= cycle and index == packet.policer]
            bucket = policers[packet.policer]
            bucket.refill(cycle)
            color, margin = bucket.color(packet.length, packet.color)
            drop_red = bool(bucket.mode & policing.MODE_DROP_RED)
            seen = observed = self._seen_color(group)
            reach = bucket.jitter_bytes(POLICE_JITTER) + bucket.uncertain
            bucket.uncertain = 0
            free = bool(racing) or (margin is not None and margin <= reach)
            if free:
                # Timing inside the allowed window decides, so follow the output and move
                # the buckets by the least amount that explains it. A racing MODE write
                # may turn red drop on or off for this packet.
                drop_red = drop_red or any(field == policing.FIELD_MODE
                                           and value & policing.MODE_DROP_RED
                                           for field, value in racing)
                if seen is None and drop_red:
                    seen = policing.RED
                if seen is not None:
                    bucket.follow(packet.length, packet.color, seen)
                    color = seen
            elif seen is None:
                # No copy left, so the counters and the admission replay judge the color
                pass
            elif seen is not None and (seen != color or (color == policing.RED and drop_red)):
                mismatches.append("%s left %s, expected %s%s" % (
                    packet.describe(), policing.color_name(seen), policing.color_name(color),
                    " and dropped" if color == policing.RED and drop_red else ""))
            bucket.charge(packet.length, color)
            results.append((group, color, color == policing.RED and drop_red and observed is None,
                            free))
        return mismatches, results

    def _police(self):
        """Color every policed packet by RFC 2698, and drop red ones where the mode says"""
        self.police_latency = None
        self.police_results = []
        groups = [group for group in self.copies_of if group and group[0].arrival is not None
                  and group[0].packet.police_enable and metadata_error(group[0].packet) is None]
        if not groups:
            return
        writes = sorted(((event, index, key[2], data) for event, key, index, data in self.config
                         if isinstance(key, tuple) and key[1] == TABLES["POLICER"]),
                        key=lambda write: write[0].end)
        best = None
        for latency in range(POLICE_LATENCY + 1):
            mismatches, results = self._police_run(groups, writes, latency)
            if best is None or len(mismatches) < len(best[1]):
                best = (latency, mismatches, results)
            if not mismatches:
                break
        latency, mismatches, results = best
        self.police_latency = latency
        self.police_results = results
        self.note("policers: %d of %d colors as the model gives them (policed %d cycles "
                  "after the first beat)" % (len(results) - len(mismatches), len(results),
                                             latency))
        for text in mismatches:
            self.problem(None, "policer: " + text)
        for group, color, dropped, free in results:
            for life in group:
                life.packet.color = color
                life.police_free = free
            if dropped:
                # A policed drop counts once, against the packet's TUSER queue
                first = group[0].packet
                first.queue = first.tuser & 0xFF
                first.beam = beam_of(first.queue)
                group[0].replace("DROP_POLICED", False, "policed red")
                for life in group[1:]:
                    life.replace(GONE, False, "policed red")

    # Admission replay with release windows

    def _release_windows(self, life):
        """(low, high) of the entry release and of the record release"""
        packet = life.packet
        if length_error(packet) or life.write_error:
            high = life.last_high + self.write_latency_at(life.arrival) + VISIBLE_MARGIN
            return (life.first_vis, high), (life.first_vis, high)

        # Nothing of a copy is released before its beam can be served or its queue flushed
        low = self.xoff.clear_after(packet.beam, life.first_vis)
        for flush_start, _, _, resume_end in self.flush_windows.get(packet.queue, []):
            if resume_end >= life.first_vis:
                low = min(low, max(flush_start, life.first_vis))
        if life.line is not None:
            pop_high = life.line.first
            end_high = life.line.last + (VISIBLE_MARGIN if life.line.error else 0)
            return (min(low, pop_high), pop_high), (min(low, end_high), end_high)
        return (low, NEVER), (low, NEVER)

    def _flag_state(self, queue, low, high):
        """1 when the flush flag is surely set over [low, high], 0 surely clear, None unsure"""
        for flush_start, flush_end, resume_start, resume_end in self.flush_windows.get(queue, []):
            if flush_end < low and high < resume_start:
                return 1
            if high < flush_start or low > resume_end:
                continue
            return None
        return 0

    def _admission(self):
        states = None
        releases = None
        segment = None
        soft_index = 0
        # Shaper and beam tables and COMMIT never change an admission decision
        shaper_tables = (TABLES["SCHED_BEAM"], TABLES["SHAPE_BEAM"], TABLES["SHAPE_QUEUE"],
                         TABLES["SHAPE_LINK"])
        config = sorted((entry for entry in self.config
                         if entry[1] != REG_COMMIT
                         and not (isinstance(entry[1], tuple) and entry[1][1] in shaper_tables)),
                        key=lambda entry: entry[0].start)
        applied = 0
        write_targets = [[event, target, 0] for event, target in self.write_errors]
        sequence = itertools.count()

        def apply_config(state, key, index, value):
            if key == REG_ADMIT_CFG:
                state.exponent = value & 0xF
            elif key == REG_LFSR_SEED:
                state.wred.lfsr.load(value)
            elif key == ("table", TABLES["ADMIT_QUEUE"], FIELDS["ADMIT_QUEUE"]["PROFILE"]):
                state.wred.profile_of[index] = value & 0xF
            elif isinstance(key, tuple) and key[1] == TABLES["WRED"]:
                state.wred.write(index, key[2], value)
            elif key == ("table", TABLES["ADMIT_QUEUE"], FIELDS["ADMIT_QUEUE"]["RESERVED"]):
                state.set_reserved(index, value & 0xFFFFFFFF)
            elif key == ("table", TABLES["BEAM_CAP"], FIELDS["BEAM_CAP"]["CAP"]):
                state.cap[index] = min(value & 0xFFFFFFFF, BUFFERS)

        def release(state, action):
            kind, queue, buffers = action
            if kind == "entry":
                state.release_entry()
            elif kind == "copy":
                state.release_copy(queue, buffers)
            else:
                state.release_record(queue, buffers)

        for group in self.copies_of:
            if not group or group[0].arrival is None:
                continue
            life = group[0]
            packet = life.packet
            if life.segment != segment:
                segment = life.segment
                states = [AdmitState(), AdmitState()]
                releases = [[], []]
                applied = 0
                while applied < len(config) and self._segment_of(config[applied][0].start) < segment:
                    applied += 1
            decision = life.arrival
            while soft_index < len(self.soft_resets) and \
                    self.soft_resets[soft_index][1] - SOFT_RESET_POLL < decision:
                start, end = self.soft_resets[soft_index]
                if self._segment_of(start) == segment:
                    for state in states:
                        state.clear_datapath()
                    releases = [[], []]
                soft_index += 1

            # Apply host writes that are surely done, and refuse ones that race the decision
            while applied < len(config) and config[applied][0].end < decision:
                event, key, index, value = config[applied]
                if self._segment_of(event.start) == segment:
                    for state in states:
                        apply_config(state, key, index, value)
                applied += 1
            racing = [entry for entry in config[applied:] if admission_key(entry[1])]
            if racing and racing[0][0].start <= life.admit_high:
                event = racing[0][0]
                self.problem(life.arrival, "%s arrives while %s may still be pending, so the "
                             "scenario does not fix its admission" % (packet.describe(),
                                                                    event.describe()))

            # Intake checks
            fault = metadata_error(packet)
            if fault is not None:
                life.replace(META, False, "metadata error: " + fault)
                continue
            if life.options:
                continue
            if packet.multicast and not packet.mask:
                life.replace("DROP_ERROR", False, "multicast group %d has no beam" % packet.group)
                continue

            # Apply releases, in one state at their latest cycle and in the other at their earliest
            for which, state in enumerate(states):
                bound = decision if which == 0 else life.admit_high
                heap = releases[which]
                while heap and heap[0][0] < bound:
                    release(state, heapq.heappop(heap)[2])

            # Decide each copy in beam order. The first admitted copy takes the record
            # and the buffers and charges its queue, and later copies take an entry each.
            owners = [None, None]
            capable = wred.capable(packet.data[:packet.length])
            admitted_lives = []
            marks = set()
            for life in group:
                packet = life.packet
                flag = self._flag_state(packet.queue, decision, group[0].admit_high)
                verdicts = []
                for which, state in enumerate(states):
                    usage = state.usage[packet.queue]
                    if flag is None:
                        verdict = state.decide(packet.queue, packet.buffers, owner=owners[which])
                        extra = ["FLUSH"]
                    else:
                        verdict = state.decide(packet.queue, packet.buffers, flushing=bool(flag),
                                               owner=owners[which])
                        extra = []
                    if verdict is None:
                        outcome = state.wred.decide(packet.queue, usage, packet.color, capable)
                        if which == 0:
                            life.wred_probability = state.wred.last_probability
                        if outcome == wred.DROP:
                            verdict = "WRED"
                        elif outcome == wred.MARK:
                            verdict = "MARK"
                    else:
                        state.wred.update_average(packet.queue, usage)
                    verdicts += [verdict] + extra
                drops = set(verdict for verdict in verdicts if verdict not in (None, "MARK"))
                passes = set(verdict for verdict in verdicts if verdict in (None, "MARK"))
                for reason in sorted(drops):
                    life.add("DROP_" + reason, False, "admission: " + reason.lower())
                if passes and drops:
                    # Follow what came out when release timing decides, and keep both outcomes
                    life.admitted = "maybe"
                    if life.line is None:
                        self.timing_dependent.append(packet.number)
                        continue
                else:
                    life.admitted = bool(passes)
                    if not passes:
                        continue
                marks.add(True if passes == set(["MARK"]) else (None if "MARK" in passes
                                                                else False))
                for which, state in enumerate(states):
                    state.admit(packet.queue, packet.buffers, owner=owners[which] is None)
                    if owners[which] is None:
                        owners[which] = packet.queue
                admitted_lives.append(life)
            if not admitted_lives:
                continue

            # A multicast packet is marked when any admitted copy was marked
            marked = True if True in marks else (None if None in marks else False)
            for life in admitted_lives:
                life.marked = marked

            # Count write responses from each pending write-error injection
            packet = group[0].packet
            responses = write_bursts(packet)
            for target in write_targets:
                event, number, seen = target
                if event.end < group[0].arrival:
                    if seen <= number < seen + responses:
                        for life in group:
                            life.write_error = True
                    target[2] = seen + responses
                elif event.start < group[0].last_vis:
                    self.problem(group[0].arrival, "%s may race %s" % (packet.describe(),
                                                                      event.describe()))

            # Each copy returns its entry and usage, and the last copy the chain
            record_low = record_high = 0
            for life in admitted_lives:
                packet = life.packet
                entry, record = self._release_windows(life)
                record_low = max(record_low, record[0])
                record_high = max(record_high, record[1])
                actions = [(entry, ("entry", packet.queue, 0)),
                           (record, ("copy", packet.queue, packet.buffers))]
                for window, action in actions:
                    heapq.heappush(releases[0], (window[1], next(sequence), action))
                    heapq.heappush(releases[1], (window[0], next(sequence), action))
            for which in (0, 1):
                owner = owners[which]
                if owner is None:
                    continue
                action = ("record", owner, packet.buffers)
                bound = record_high if which == 0 else record_low
                heapq.heappush(releases[which], (bound, next(sequence), action))

    # Fates after admission

    def _flush_fate(self, life):
        """'removed', 'maybe' or None for a copy that reached its queue"""
        packet = life.packet
        for flush_start, flush_end, resume_start, resume_end in \
                self.flush_windows.get(packet.queue, []):
            if life.first_vis > resume_end:
                continue
            if life.last_vis < flush_start:
                if self.xoff.held_through(packet.beam, life.first_vis, flush_end):
                    return "removed"
                return "maybe"
            return "maybe"
        return None

    def _flush_settled(self, life, flush, start):
        """Whether a flush drop was settled before a soft reset written at start: True for
        a copy removed by a flush whose queue then read 0 packets, False for a copy refused
        at a flushed queue and surely decided, None otherwise"""
        packet = life.packet
        for flush_start, flush_end, resume_start, _ in self.flush_windows.get(packet.queue, []):
            if flush_end >= start:
                continue
            if flush == "removed" and life.last_vis < flush_start:
                for event in self.scenario.host:
                    if event.kind != "ind" or not flush_end < event.start <= event.end < start:
                        continue
                    op, table, field, index, _ = parse_indirect(event.words)
                    if op == OPS["READ"] and table == TABLES["QUEUE_STATE"] and \
                            field == FIELDS["QUEUE_STATE"]["PACKETS"] and \
                            index == packet.queue and len(event.words) > 7 and \
                            int(event.words[7], 16) == 0:
                        return True
            elif flush_end < life.arrival and life.admit_high < min(resume_start, start):
                return False
        return None

    def _later_line(self, life):
        """First cycle of the next packet of the same queue that was sent"""
        best = NEVER
        for other in self.queue_lives[life.packet.queue]:
            if other.packet.index > life.packet.index and other.line is not None:
                best = min(best, other.line.first)
                break
        return best

    def _age_fate(self, life):
        packet = life.packet
        tick = max(1, self.register_at(REG_TIME_TICK, life.first_vis, DEFAULT_TIME_TICK) & 0xFFFF)
        reader_low = life.reader_low
        if reader_low == NEVER:
            return "pass"
        reader_high = life.line.first if life.line is not None else self._later_line(life)

        # The limit in force when the copy reaches the reader decides, and 0 passes a copy
        # whose record the scrub marked aged
        limits = set(self.register_at(REG_AGE_LIMIT, cycle, 0) & 0x3FF
                     for cycle in (reader_low, min(reader_high, NEVER - 1)))
        if limits == {0}:
            return "pass"
        if len(limits) > 1:
            return "maybe"
        limit = limits.pop()
        age_low = max(0, reader_low - life.last_vis) // tick
        age_high = NEVER if reader_high == NEVER else ceil_div(reader_high - life.first_vis, tick)

        # The scrub marks a record aged before its time field wraps
        if age_low >= TIME_MODULUS:
            return "drop"
        if age_high >= TIME_MODULUS:
            return "maybe"
        if age_low >= limit:
            return "drop"
        if age_high < limit:
            return "pass"
        return "maybe"

    def _downstream(self):
        self.queue_lives = collections.defaultdict(list)
        for life in self.lives:
            if life.arrival is not None:
                self.queue_lives[life.packet.queue].append(life)
        final_mask = self.xoff.final_mask()
        for life in self.lives:
            if life.arrival is None or not life.admitted:
                continue
            packet = life.packet
            if length_error(packet):
                life.add("DROP_ERROR", False, "length mismatch")
                continue
            if life.write_error:
                life.add("DROP_ERROR", False, "write response error")
                continue
            life.reader_low = self.xoff.clear_after(packet.beam, life.first_vis)
            flush = self._flush_fate(life)
            age = self._age_fate(life)
            if flush in ("removed", "maybe"):
                life.add("DROP_FLUSH", True, "flush")
            if flush == "maybe":
                life.add("DROP_FLUSH", False, "flush at enqueue")
            if flush != "removed":
                if age in ("drop", "maybe"):
                    life.add("DROP_AGE", True, "age")
                if age in ("pass", "maybe"):
                    life.add(SENT, True)
            if (final_mask >> packet.beam) & 1:
                life.add(HELD, True, "held by XOFF at the end")
            if life.soft_reset is not None:
                start, end = life.soft_reset
                settled = self._flush_settled(life, flush, start)
                if settled is not None:
                    life.replace("DROP_FLUSH", settled, "flush settled before the soft reset")
                elif (life.line is None or life.line.last >= start) and \
                        self._later_line(life) >= start:
                    # A packet whose first beat came before the write is received in
                    # full and may be linked before the queues are cleared
                    linked = []
                    if life.first_vis <= start or life.arrival < start:
                        linked.append(True)
                    if life.last_vis >= start:
                        linked.append(False)
                    for value in linked:
                        life.add(LOST, value, "soft reset")
                    life.add(CUT, True, "cut by soft reset")

    # Exact order of beams whose queues were filled while the beam was held

    def _group_key(self, life):
        return (life.segment, life.soft_reset)

    def _static_orders(self):
        groups = collections.defaultdict(list)
        for life in self.lives:
            if life.arrival is None or not any(linked for _, linked in life.options):
                continue
            groups[(self._group_key(life), life.packet.beam)].append(life)
        self.static_beams = set()
        periods = []
        for (group, beam), lives in groups.items():
            lives.sort(key=lambda life: life.arrival)
            # Split where every earlier copy of the beam had left before the next arrived
            current = []
            finished = -1
            for life in lives:
                if current and finished is not None and finished < life.first_vis:
                    periods.append((group, beam, current))
                    current = []
                current.append(life)
                if life.line is None:
                    finished = None
                elif finished is not None:
                    finished = max(finished, life.line.last)
            periods.append((group, beam, current))
        limited = self._passed_over_queues()
        for number, (group, beam, lives) in enumerate(periods):
            key = (group, beam, number)

            # A strict queue with a maximum rate is passed over while its bucket is
            # negative, so only the order of the other queues is fixed
            lives = [life for life in lives if life.packet.queue not in limited]
            if not lives:
                continue
            queues = set(life.packet.queue for life in lives)
            if len(queues) == 1:
                self.static_orders[key] = [life.packet.index for life in lives]
                self.static_beams.add(beam)
                continue
            release = self.xoff.clear_after(beam, min(life.first_vis for life in lives))
            reason = None
            if max(life.last_vis for life in lives) >= release:
                reason = "packets still arrive after XOFF clears at cycle %s" % release
            for life in lives:
                kinds = set(outcome for outcome, _ in life.options)
                if any(kind.startswith("DROP_") and kind not in ("DROP_AGE", "DROP_FLUSH")
                       for kind in kinds):
                    reason = "the admission of %s is not fixed" % life.packet.describe()
            quanta = {}
            shadow = {}
            for event, name, index, value in sorted(self.config, key=lambda entry: entry[0].start):
                if self._segment_of(event.start) != group[0]:
                    continue
                if name == REG_COMMIT and value & 1:
                    if event.end < release:
                        quanta.update(shadow)
                    elif shadow and event.start < NEVER and reason is None:
                        reason = "%s may change a quantum after XOFF clears" % event.describe()
                    continue
                if name != ("table", TABLES["SCHED_QUEUE"], FIELDS["SCHED_QUEUE"]["QUANTUM"]):
                    continue
                if index in queues:
                    shadow[index] = value & 0xFFFF
            service_end = max((life.line.last if life.line is not None else NEVER)
                              for life in lives)
            flushes = []
            for queue in queues:
                for flush_start, flush_end, _, _ in self.flush_windows.get(queue, []):
                    if self._segment_of(flush_start) != group[0]:
                        continue
                    if flush_end >= release and flush_start <= service_end and reason is None:
                        reason = "a flush of queue %d may overlap the service" % queue
                    flushes.append((flush_end, queue))
            if reason is not None:
                self.static_orders[key] = reason
                continue

            # Replay arrivals and flushes in time order, then drain the beam
            scheduler = BeamScheduler(beam, quanta)
            flushes.sort()
            for life in lives:
                while flushes and flushes[0][0] < life.arrival:
                    scheduler.flush(class_of(flushes.pop(0)[1]))
                scheduler.enqueue(life.packet.qclass, life.packet.index, life.packet.length)
            for flush_end, queue in flushes:
                if flush_end < release:
                    scheduler.flush(class_of(queue))
            self.static_orders[key] = [index for _, index, _ in scheduler.drain()]
            self.static_beams.add(beam)

    # Read errors placed on the copy that holds the n-th read beat

    def _read_errors(self):
        for event, number in self.read_errors:
            later = []
            for life in self.lives:
                if life.reader_low is None or life.arrival is None:
                    continue
                if not any(outcome in (SENT, "DROP_AGE") for outcome, _ in life.options):
                    continue
                reader_high = life.line.first if life.line is not None else NEVER
                if reader_high < event.start:
                    continue
                if life.reader_low <= event.end:
                    self.problem(event.start, "%s while %s may be read" % (
                        event.describe(), life.packet.describe()))
                    continue
                later.append(life)
            if not later:
                self.problem(event.start, "%s: no copy is read after it" % event.describe())
                continue

            # Order the copies read after the command, each beam in its exact order, and
            # beams one after another only where one had finished before the next began
            rank = {}
            for key in sorted(self.static_orders, key=lambda key: key[2]):
                order = self.static_orders[key]
                if isinstance(order, list):
                    for index in order:
                        rank[index] = (key[2], len(rank))
            unplaced = [life for life in later if life.packet.index not in rank]
            later.sort(key=lambda life: (life.reader_low, rank.get(life.packet.index, (0, 0))))
            beat = 0
            previous = None
            placed = False
            for life in later:
                if life.packet.index not in rank or (
                        previous is not None and previous.packet.beam != life.packet.beam and
                        (previous.line is None or previous.line.last >= life.reader_low)):
                    break
                previous = life
                kinds = set(outcome for outcome, _ in life.options)
                if "DROP_AGE" in kinds:
                    if SENT in kinds:
                        break
                    continue
                beats = read_beats(life.packet)
                if beat <= number < beat + beats:
                    life.abort_beat = number - beat
                    life.options = set(option for option in life.options if option[0] != SENT)
                    life.add(ABORT, True, "read SLVERR on beat %d" % life.abort_beat)
                    placed = True
                    break
                beat += beats
            if not placed:
                self.problem(event.start, "%s: the copy that takes read beat %d is not fixed%s"
                             % (event.describe(), number,
                                " (%s has no exact order)" % unplaced[0].packet.describe()
                                if unplaced else ""))

    # Observed outcome of every packet

    def _resolve(self):
        hard_starts = [start for start, _ in self.hard_resets]
        for life in self.lives:
            packet = life.packet
            if life.arrival is None:
                if life.line is not None:
                    self.problem(life.line.first, "%s was never sent by the source"
                                 % life.line.describe())
                continue
            line = life.line
            if not life.counted:
                reset_start = hard_starts[life.segment]
                if line is not None and (line.error or line.last >= reset_start):
                    self.problem(line.first, "%s of %s does not end before the hardware "
                                 "reset at cycle %d" % (line.describe(), packet.describe(),
                                                       reset_start))
                later = self._later_line(life)
                if line is None and later < reset_start and \
                        any(outcome == SENT for outcome, _ in life.options):
                    self.problem(later, "%s is missing, but a later packet of its queue left "
                                 "before the hardware reset" % packet.describe())
                life.final = set([(LOST, False)])
                continue
            options = set(life.options)
            if not options:
                self.problem(life.arrival, "the model found no outcome for %s" % packet.describe())
                continue
            if line is not None and not line.error:
                keep = set(option for option in options if option[0] == SENT)
                if not keep:
                    self.problem(line.first, "%s was sent (%s) but should have ended as %s"
                                 % (packet.describe(), line.describe(), self._explain(life)))
                    keep = set([(SENT, True)])
                if line.tdest != packet.beam or line.color != packet.color:
                    self.problem(line.first, "%s carries beam %d color %d, expected beam %d "
                                 "color %d" % (line.describe(), line.tdest, line.color,
                                               packet.beam, packet.color))
            elif line is not None:
                keep = set()
                if (POISONED, True) in options:
                    keep.add((POISONED, True))
                if life.bad_word and ("DROP_ERROR", True) in options:
                    keep.add(("DROP_ERROR", True))
                if (ABORT, True) in options and life.abort_beat and \
                        line.count <= BEAT_BYTES * (life.abort_beat + 1):
                    keep.add((ABORT, True))
                if (CUT, True) in options:
                    start, end = life.soft_reset
                    if start <= line.last <= end:
                        keep.add((CUT, True))
                if not keep:
                    self.problem(line.first, "%s of %s carries the error flag, expected %s"
                                 % (line.describe(), packet.describe(), self._explain(life)))
                    keep = set([(ABORT, True)])
            else:
                keep = set(option for option in options if option[0] not in (SENT, CUT))
                if not keep:
                    self.problem(life.arrival, "%s on beam %d is missing from m_axis"
                                 % (packet.describe(), packet.beam))
                    keep = set([(LOST, True)])
            life.final = keep

    def _explain(self, life):
        names = sorted(set(outcome.lower().replace("drop_", "drop ") for outcome, _ in life.options))
        text = " or ".join(names)
        if life.reasons:
            text += " (" + ", ".join(sorted(set(life.reasons))) + ")"
        return text

    # Marked copies carry the CE bytes

    def _marks(self):
        self.marked_lives = []
        for life in self.lives:
            line = life.line
            if line is None or line.error or not life.admitted or life.admitted == "maybe":
                continue
            data = life.packet.data[:life.packet.length]
            marked = wred.mark(data)
            if life.marked is None or marked == data:
                if life.marked and marked == data:
                    self.marked_lives.append(life)
                continue
            expected = marked if life.marked else data
            if line.payload != expected:
                self.problem(line.first, "%s left %s, but the model %s it" % (
                    life.packet.describe(), "marked" if line.payload == marked else "unmarked",
                    "marks" if life.marked else "does not mark"))
            if life.marked:
                self.marked_lives.append(life)

    # Order within each queue and within each static beam

    def _queue_order(self):
        for key, order in self.static_orders.items():
            if not isinstance(order, list):
                continue
            rank = {index: position for position, index in enumerate(order)}
            seen = [life for life in (self.lives[index] for index in order)
                    if life.line is not None]
            seen.sort(key=lambda life: life.line.first)
            expected = sorted(seen, key=lambda life: rank[life.packet.index])
            for position, (got, want) in enumerate(zip(seen, expected)):
                if got is not want:
                    after = ("after %s, " % seen[position - 1].packet.describe()
                             if position else "")
                    self.problem(got.line.first, "beam %d order: %sthe specification sends %s "
                                 "next, but %s came" % (key[1], after, want.packet.describe(),
                                                        got.packet.describe()))
                    break

        # A flushed copy is never followed by a sent copy that was queued before the flush
        for queue, windows in self.flush_windows.items():
            for flush_start, _, _, _ in windows:
                flushed = None
                for life in self.queue_lives.get(queue, []):
                    if life.last_vis is None or life.last_vis >= flush_start:
                        continue
                    outcomes = set(outcome for outcome, _ in life.final)
                    if outcomes == set(["DROP_FLUSH"]) and flushed is None:
                        flushed = life
                    elif SENT in outcomes and flushed is not None and \
                            life.line.first > flush_start:
                        self.problem(life.line.first, "queue %d: %s was sent after %s was "
                                     "flushed" % (queue, life.packet.describe(),
                                                  flushed.packet.describe()))
                        break

    def _passed_over_queues(self):
        """Strict queues given a maximum rate, which their beam may pass over"""
        key = ("table", TABLES["SHAPE_QUEUE"], FIELDS["SHAPE_QUEUE"]["RATE"])
        return set(index for event, name, index, value in self.config
                   if name == key and class_of(index) < 2 and value & 0xFFFFFF != 0xFFFFFF)

    def _strict_priority(self):
        """A copy never leaves after a lower class copy chosen once it was visible"""
        limited = self._passed_over_queues()
        by_beam = collections.defaultdict(list)
        for life in self.lives:
            if life.line is not None and life.counted and life.first_vis is not None:
                by_beam[life.packet.beam].append(life)
        for beam, lives in by_beam.items():
            lives.sort(key=lambda life: life.line.first)

            # Find the earliest decision for each copy. It was visible, its XOFF bit was
            # clear, and the beam's earlier copies that had not started left it room
            total = 0
            sums = [0]
            for life in lives:
                total += life.line.count
                sums.append(total)
            earliest = {}
            for position, life in enumerate(lives):
                room = UNFINISHED_LIMIT - life.packet.length
                index = bisect.bisect_left(sums, sums[position] - room, 0, position + 1)
                start = lives[index - 1].line.first if index > 0 else 0
                low = max(life.first_vis, start)
                earliest[life.packet.index] = self.xoff.clear_after(beam, low)

            for level in (1, 2):
                higher = sorted((life for life in lives if min(life.packet.qclass, 2) < level
                                 and self._flush_fate(life) is None
                                 and life.packet.queue not in limited),
                                key=lambda life: life.last_vis)
                lower = sorted((life for life in lives if min(life.packet.qclass, 2) == level),
                               key=lambda life: earliest[life.packet.index])
                position = 0
                latest = None
                for life in lower:
                    limit = earliest[life.packet.index]
                    while position < len(higher) and higher[position].last_vis < limit:
                        candidate = higher[position]
                        if latest is None or candidate.line.first > latest.line.first:
                            latest = candidate
                        position += 1
                    if latest is not None and latest.line.first > life.line.first and \
                            latest.segment == life.segment:
                        waited = min((other for other in higher[:position]
                                      if other.line.first > life.line.first
                                      and other.segment == life.segment),
                                     key=lambda other: other.packet.index)
                        self.problem(life.line.first, "beam %d strict priority: %s (class %d) "
                                     "was chosen while %s (class %d) waited" % (
                                         beam, life.packet.describe(), life.packet.qclass,
                                         waited.packet.describe(), waited.packet.qclass))
                        break

    # Global counters

    def _counters(self):
        low = collections.Counter()
        high = collections.Counter()
        held = [0, 0]
        chains = {}
        for life in self.lives:
            if life.arrival is None or not life.counted or not life.final:
                continue
            deltas = [outcome_counters(life.packet, outcome, linked)
                      for outcome, linked in life.final]
            for name in COUNTERS:
                values = [delta[name] for delta in deltas]
                low[name] += min(values)
                high[name] += max(values)
            # A multicast chain is held once, however many of its copies wait
            holds = [life.packet.buffers if outcome in (HELD, POISONED) else 0 for outcome, _ in life.final]
            number = life.packet.number
            chain = chains.setdefault(number, [0, 0])
            chain[0] = max(chain[0], min(holds))
            chain[1] = max(chain[1], max(holds))
        for low_hold, high_hold in chains.values():
            held[0] += low_hold
            held[1] += high_hold
        self.expected_counters = {name: (low[name], high[name]) for name in COUNTERS}
        self.expected_counters["FREE_BUFFERS"] = (BUFFERS - held[1], BUFFERS - held[0])


def evaluate(case_folder, run_folder):
    return Evaluation(Scenario(case_folder), RunLogs(run_folder)).run()
