# Shaper and beam scheduler measurements

import bisect

CLOCK_HZ = 96e6
RATE_ONE = 1 << 20
MAX_PACKET = 9216
REG_COMMIT = 0x094
RATE_TOLERANCE = 0.5
SHARE_TOLERANCE = 1.0

# Shadow tables and the reset values of their fields
SCHED_BEAM = 5
SHAPE_BEAM = 6
SHAPE_QUEUE = 7
SHAPE_LINK = 8
RESET_VALUES = {
    (SCHED_BEAM, 0): 1500,
    (SHAPE_BEAM, 0): 0,
    (SHAPE_BEAM, 1): 0xFFFFFF,
    (SHAPE_BEAM, 2): 16384,
    (SHAPE_BEAM, 3): 16384,
    (SHAPE_QUEUE, 0): 0xFFFFFF,
    (SHAPE_QUEUE, 1): 16384,
    (SHAPE_LINK, 0): 0xFFFFFF,
    (SHAPE_LINK, 1): 16384,
}
PARAMETERS = {
    "WEIGHT": (SCHED_BEAM, 0),
    "CIR": (SHAPE_BEAM, 0),
    "PIR": (SHAPE_BEAM, 1),
    "CBS": (SHAPE_BEAM, 2),
    "PBS": (SHAPE_BEAM, 3),
    "QRATE": (SHAPE_QUEUE, 0),
    "QDEPTH": (SHAPE_QUEUE, 1),
    "LINK": (SHAPE_LINK, 0),
    "LDEPTH": (SHAPE_LINK, 1),
}
DEPTH_OF = {"CIR": "CBS", "PIR": "PBS", "LINK": "LDEPTH", "QRATE": "QDEPTH"}
WIDTH_MASK = 0xFFFFFF

# Slack of the no-reset check. A backlogged beam holds in its bucket at most its
# committed bytes (the 9,216 unfinished bytes and one packet partly sent) and the refill
# of a late decision, taken as 1,000 cycles of the highest rate, and one more packet may
# overdraw it. The beam must be backlogged over its last 10 packets before the commit.
LATE_CYCLES = 1000
BACKLOG_BEFORE = 10

# Refill that a backlogged beam keeps for its bytes in flight and a late decision (2 us)
STEADY_CYCLES = 192

# Resolution of a packet rate fit: 0.01%, or two decision slots over the fitted span
RATE_RESOLUTION = 1e-4
DECISION_CYCLES = 6
SLOT_SLACK = 2


def bytes_per_cycle(value):
    return value / RATE_ONE


def gbps(value):
    return bytes_per_cycle(value) * 8 * CLOCK_HZ / 1e9


class ShapeError(Exception):
    pass


class Parameters:
    """Active shaper and beam parameters over time, from the host's shadow writes and commits"""

    def __init__(self, evaluation):
        self.evaluation = evaluation
        self.commits = []
        shadow = {}
        for event in evaluation.scenario.host:
            words = event.words
            if event.kind == "rst":
                shadow = {}
                self.commits.append((event.start, event.end, {}, True))
            elif event.kind == "ind":
                op, table, field, index, data = _indirect(words)
                rc = words[6].upper() if len(words) > 6 else "OK"
                if op == 1 and rc in ("OK", "0") and (table, field) in RESET_VALUES:
                    shadow[(table, field, index)] = data & _mask(table, field)
            elif event.kind == "wr" and int(words[1], 16) == REG_COMMIT and \
                    int(words[2], 16) & 1:
                self.commits.append((event.start, event.end, dict(shadow), False))

    def commit_window(self, number):
        """(start, end) of the given COMMIT write, counted from 0"""
        commits = [entry for entry in self.commits if not entry[3]]
        if number >= len(commits):
            raise ShapeError("host.txt has %d commits, no commit %d" % (len(commits), number))
        return commits[number][0], commits[number][1]

    def value(self, name, index, cycle):
        """Value in force at a cycle, and whether a commit around it leaves it unsure"""
        table, field = PARAMETERS[name]
        value = RESET_VALUES[(table, field)]
        sure = True
        for start, end, bank, reset in self.commits:
            new = RESET_VALUES[(table, field)] if reset else \
                bank.get((table, field, index), value)
            if end < cycle:
                value = new
            elif start <= cycle and new != value:
                sure = False
        return value, sure

    def steps(self, name, index):
        """(start, end, value before, value after) of every change of a parameter"""
        table, field = PARAMETERS[name]
        value = RESET_VALUES[(table, field)]
        changes = []
        for start, end, bank, reset in self.commits:
            new = RESET_VALUES[(table, field)] if reset else \
                bank.get((table, field, index), value)
            if new != value:
                changes.append((start, end, value, new))
                value = new
        return changes


def _indirect(words):
    from mtm_model import parse_indirect
    return parse_indirect(words)


def _mask(table, field):
    if (table, field) == (SCHED_BEAM, 0):
        return 0xFFFF
    return WIDTH_MASK


# Phases of a run named in checks.txt

def phase_bounds(evaluation, parameters, words):
    """[low, high] cycles from 'from <anchor> [offset]' and 'to <anchor> [offset]'"""
    low, high = 0, float("inf")
    position = 0
    while position < len(words):
        keyword = words[position]
        if keyword not in ("from", "to"):
            raise ShapeError("unknown phase word '%s'" % keyword)
        anchor = words[position + 1]
        offset = 0
        position += 2
        if position < len(words) and words[position].lstrip("-").isdigit():
            offset = int(words[position])
            position += 1
        cycle = anchor_cycle(evaluation, parameters, anchor, keyword == "from")
        if keyword == "from":
            low = max(low, cycle + offset)
        else:
            high = min(high, cycle + offset)
    return low, high


def anchor_cycle(evaluation, parameters, anchor, after):
    if anchor == "start":
        return 0
    if anchor.startswith("commit"):
        start, end = parameters.commit_window(int(anchor[len("commit"):]))
        return end + 1 if after else start - 1
    if anchor.startswith("xoff"):
        number = int(anchor[len("xoff"):])
        changes = evaluation.logs.xoff
        if number >= len(changes):
            raise ShapeError("xoff.txt has %d lines, no line %d" % (len(changes), number))
        return changes[number][0]
    raise ShapeError("unknown anchor '%s'" % anchor)


# Helpers on the output

def fit_slope(points):
    count = len(points)
    mean_x = sum(x for x, _ in points) / count
    mean_y = sum(y for _, y in points) / count
    spread = sum((x - mean_x) ** 2 for x, _ in points)
    if spread == 0:
        return 0.0
    return sum((x - mean_x) * (y - mean_y) for x, y in points) / spread


def beam_lines(evaluation, beam):
    return [line for line in evaluation.lines
            if not line.error and (beam is None or line.tdest == beam)]


def backlog_gap(evaluation, lines):
    """First line at whose start the beam surely had no other packet waiting"""
    lives = dict((life.packet.index, life) for life in evaluation.lives)
    for line, following in zip(lines, lines[1:]):
        life = lives.get(following.packet.index) if following.packet is not None else None
        if life is None or life.last_vis is None or life.last_vis > line.first:
            return line
    return None


# Checks

def check_rate(evaluation, parameters, words):
    """beamrate <beam|*> <CIR|PIR|LINK> [tolerance] [min] [steady] [from ...] [to ...],
    or queuerate <queue> [tolerance] [min] [steady] [from ...] [to ...]"""
    queue = None
    if words[0] == "queuerate":
        queue = int(words[1])
        beam = queue >> 3
        name = "QRATE"
        rest = words[2:]
    else:
        beam = None if words[1] == "*" else int(words[1])
        name = words[2].upper()
        if name not in ("CIR", "PIR", "LINK"):
            raise ShapeError("beamrate measures against CIR, PIR or LINK, not %s" % name)
        if (beam is None) != (name == "LINK"):
            raise ShapeError("beamrate takes LINK with every beam (*) and CIR or PIR with one")
        rest = words[3:]
    tolerance = RATE_TOLERANCE
    if rest and rest[0].replace(".", "", 1).isdigit():
        tolerance = float(rest[0])
        rest = rest[1:]
    floor_only = bool(rest) and rest[0] == "min"
    if floor_only:
        rest = rest[1:]
    steady = bool(rest) and rest[0] == "steady"
    if steady:
        rest = rest[1:]
    low, high = phase_bounds(evaluation, parameters, rest)

    lines = [line for line in beam_lines(evaluation, beam) if low <= line.first <= high
             and (queue is None or line.queue == queue)]
    where = ("queue %d" % queue) if queue is not None else ("beam %s" % words[1])
    if not lines:
        return False, "%s %s: nothing sent in cycles %s to %s" % (words[0], where, low, high)

    # The setting must hold from the first packet of the phase to its last
    low, high = lines[0].first, lines[-1].first
    index = 0 if name == "LINK" else (queue if queue is not None else beam)
    setting, sure_low = parameters.value(name, index, low)
    _, sure_high = parameters.value(name, index, high)
    changes = [change for change in parameters.steps(name, index)
               if low <= change[1] and change[0] <= high]
    if changes or not sure_low or not sure_high:
        raise ShapeError("%s of %s changes inside the measured phase" % (name, where))
    depth, _ = parameters.value(DEPTH_OF[name], index, low)
    if not setting:
        raise ShapeError("%s of %s is 0, which measures nothing" % (name, where))

    # Skip the packets that a full bucket could have paid for, unless the scenario starts
    # the phase in steady state. The replay starts the bucket at its depth and refills it
    # without a cap, so it never holds less than the real bucket. The measurement starts
    # once even the replay is down to what a backlogged beam keeps in its bucket: the
    # largest packet and 2 us of refill, for the bytes in flight and a late decision.
    skip = 0
    if not steady:
        tokens = depth
        time = lines[0].first
        largest = max(line.count for line in lines)
        level = largest + STEADY_CYCLES * bytes_per_cycle(setting)
        while skip < len(lines) and tokens > level:
            tokens += (lines[skip].last - time) * bytes_per_cycle(setting) - lines[skip].count
            time = lines[skip].last
            skip += 1
    skip = max(skip, len(lines) // 10)
    middle = lines[skip:len(lines) - len(lines) // 10]
    if len(middle) < 20:
        return False, "%s %s: only %d packets to measure in cycles %s to %s" % (
            words[0], where, len(middle), low, high)
    gap = backlog_gap(evaluation, lines[skip:len(lines) - len(lines) // 10 + 1])
    if gap is not None:
        return False, ("%s %s: it may have run empty after %s, so the phase does not "
                       "measure the shaper" % (words[0], where, gap.describe()))
    points = []
    total = 0
    for line in middle:
        points.append((line.first, total))
        total += line.count
    measured = fit_slope(points)
    expected = bytes_per_cycle(setting)
    error = (measured / expected - 1) * 100 if expected else float("inf")
    text = ("%s %s: %.5f Gb/s over %d packets (cycles %d to %d), %s %.5f Gb/s, "
            "%+.3f%%, limit %s%g%%" % (words[0], where, measured * 8 * CLOCK_HZ / 1e9,
                                       len(middle),
                                       middle[0].first, middle[-1].first, name, gbps(setting),
                                       error, "-" if floor_only else "+-", tolerance))
    passed = error >= -tolerance if floor_only else abs(error) <= tolerance
    return passed, text


def check_packet_rate(evaluation, parameters, words):
    """pktrate <Mpps> [from ...] [to ...]: packets of all beams, least-squares rate"""
    target = float(words[1])
    low, high = phase_bounds(evaluation, parameters, words[2:])
    lines = [line for line in beam_lines(evaluation, None) if low <= line.first <= high]
    skip = len(lines) // 10
    middle = lines[skip:len(lines) - skip]
    if len(middle) < 20:
        return False, "pktrate: only %d packets in cycles %s to %s" % (len(middle), low, high)
    measured = fit_slope([(line.first, number) for number, line in enumerate(middle)])
    mpps = measured * CLOCK_HZ / 1e6

    # Memory stalls let the output lag the 6-cycle grid by a slot and catch up, which
    # moves the fitted slope of a short phase by that slot over the phase's span.
    resolution = max(RATE_RESOLUTION, SLOT_SLACK * DECISION_CYCLES
                     / (middle[-1].first - middle[0].first))
    text = ("pktrate: %.4f Mpps over %d packets (cycles %d to %d), target %g Mpps, "
            "resolution %.3f%%" % (mpps, len(middle), middle[0].first, middle[-1].first,
                                   target, resolution * 100))
    return mpps >= target * (1 - resolution), text


def check_shares(evaluation, parameters, words):
    """beamshares [tolerance] <beam> <beam> ...: bytes against WDRR weights"""
    rest = words[1:]
    tolerance = SHARE_TOLERANCE
    if "." in rest[0]:
        tolerance = float(rest[0])
        rest = rest[1:]
    beams = [int(word) for word in rest]
    lines = [line for line in beam_lines(evaluation, None) if line.tdest in beams]
    if any(not [line for line in lines if line.tdest == beam] for beam in beams):
        return False, "beamshares: a listed beam sent nothing"
    start = lines[0].first
    end = min(max(line.first for line in lines if line.tdest == beam) for beam in beams)
    sent = dict((beam, 0) for beam in beams)
    for line in lines:
        if line.first < end:
            sent[line.tdest] += line.count
    weights = {}
    for beam in beams:
        weights[beam], sure = parameters.value("WEIGHT", beam, start)
        changes = [change for change in parameters.steps("WEIGHT", beam)
                   if start <= change[1] and change[0] <= end]
        if not sure or changes:
            raise ShapeError("the weight of beam %d changes while it is measured" % beam)
    total_bytes = sum(sent.values())
    total_weight = sum(weights.values())
    worst = 0.0
    parts = []
    for beam in beams:
        expected = weights[beam] / total_weight
        measured = sent[beam] / total_bytes if total_bytes else 0.0
        error = abs(measured / expected - 1) * 100 if expected else 100.0
        worst = max(worst, error)
        parts.append("b%d %.4f/%.4f" % (beam, measured, expected))
    text = "beamshares over cycles %d to %d (%d bytes): %s, worst %.2f%%, limit %g%%" % (
        start, end, total_bytes, " ".join(parts), worst, tolerance)
    return worst <= tolerance, text


class Allowance:
    """Bytes that a rate allows from cycle 0, with the higher rate where a commit is unsure"""

    def __init__(self, parameters, name, index):
        self.points = [0]
        self.rates = []
        value = RESET_VALUES[PARAMETERS[name]]
        for start, end, old, new in parameters.steps(name, index):
            self.points += [start, end + 1]
            self.rates += [bytes_per_cycle(old), bytes_per_cycle(max(old, new))]
            value = new
        self.rates.append(bytes_per_cycle(value))
        self.sums = [0.0]
        for position in range(1, len(self.points)):
            span = self.points[position] - self.points[position - 1]
            self.sums.append(self.sums[-1] + span * self.rates[position - 1])

    def at(self, cycle):
        position = bisect.bisect_right(self.points, cycle) - 1
        return self.sums[position] + (cycle - self.points[position]) * self.rates[position]

    def highest(self):
        return max(self.rates)


def worst_window(runs, allowance, low=0):
    """Most bytes above the allowance in any window [s, e] with s >= low, and that window"""
    best = (-float("inf"), None, None)
    lowest = None
    sent = 0
    for first, last, count in runs:
        if last < low:
            sent += count
            continue
        start = max(first, low)
        before = sent + (0 if start == first else min(count, 16 * (start - first)))
        value = before - allowance.at(start)
        if lowest is None or value < lowest[0]:
            lowest = (value, start)
        sent += count

        # The last beat holds 1 to 16 bytes, so the window that ends a cycle earlier is
        # taken with all but one byte, which can only overstate it.
        for end, through in ((last, sent), (last - 1, sent - 1)):
            if end < start:
                continue
            excess = through - allowance.at(end + 1) - lowest[0]
            if excess > best[0]:
                best = (excess, lowest[1], end)
    return best


def beam_runs(evaluation, beam):
    runs = evaluation.logs.runs
    if runs is None:
        raise ShapeError("runs.txt is missing")
    return [(first, last, count) for first, last, tdest, count in runs
            if beam is None or tdest == beam]


def check_burst(evaluation, parameters, words):
    """burst <beam> [from <anchor> [offset]]: every window that starts in the phase within
    PIR times the window plus PBS plus 9,216, with the largest PBS in force in the phase"""
    beam = int(words[1])
    low, _ = phase_bounds(evaluation, parameters, words[2:])
    if words[2:] and "to" in words[2:]:
        raise ShapeError("burst takes a start of its windows and no end")
    allowance = Allowance(parameters, "PIR", beam)
    depth = max([parameters.value("PBS", beam, low)[0]]
                + [change[3] for change in parameters.steps("PBS", beam) if change[1] >= low]
                + [change[2] for change in parameters.steps("PBS", beam) if change[1] >= low])
    runs = beam_runs(evaluation, beam)
    if not [run for run in runs if run[1] >= low]:
        return False, "burst beam %d: no beats sent from cycle %d" % (beam, low)
    excess, start, end = worst_window(runs, allowance, low)
    limit = depth + MAX_PACKET
    text = ("burst beam %d: at most %.0f bytes above PIR times the window (cycles %s to %s), "
            "limit PBS + 9,216 = %d" % (beam, excess, start, end, limit))
    return excess <= limit, text


def check_no_reset(evaluation, parameters, words):
    """noreset <beam> <commit>: no window after the commit exceeds the rate by a bucket"""
    beam = int(words[1])
    commit = int(words[2])
    start, _ = parameters.commit_window(commit)
    allowance = Allowance(parameters, "PIR", beam)
    runs = beam_runs(evaluation, beam)
    lines = beam_lines(evaluation, beam)
    if not lines:
        return False, "noreset beam %d: nothing sent" % beam
    largest = max(line.count for line in lines)
    slack = MAX_PACKET + 2 * largest + LATE_CYCLES * allowance.highest()
    before = [line for line in lines if line.last < start]
    if len(before) < 2:
        return False, "noreset beam %d: too few packets before commit %d" % (beam, commit)
    gap = backlog_gap(evaluation, before[-BACKLOG_BEFORE:] +
                      [line for line in lines if line.last >= start][:1])
    if gap is not None:
        return False, ("noreset beam %d: the beam may have been empty at commit %d (%s)"
                       % (beam, commit, gap.describe()))
    excess, low, high = worst_window(runs, allowance, start)
    text = ("noreset beam %d: at most %.0f bytes above PIR times the window after commit %d "
            "(cycles %s to %s), limit %.0f" % (beam, excess, commit, low, high, slack))
    return excess <= slack, text


def check_stopped(evaluation, parameters, words):
    """stopped <beam> from <anchor> [offset] to <anchor> [offset]: a PIR of 0 in force,
    the beam backlogged, and at most the 9,216 bytes already chosen leave in the phase"""
    beam = int(words[1])
    low, high = phase_bounds(evaluation, parameters, words[2:])
    if high == float("inf"):
        raise ShapeError("stopped needs an end of its phase")
    for name in ("PIR", "CIR"):
        value, sure = parameters.value(name, beam, low)
        changes = [change for change in parameters.steps(name, beam)
                   if low <= change[1] and change[0] <= high]
        if value or not sure or changes:
            raise ShapeError("the %s of beam %d is not 0 throughout cycles %d to %d"
                             % (name, beam, low, high))

    # A packet of the beam visible before the phase and sent after it shows the backlog
    lives = dict((life.packet.index, life) for life in evaluation.lives)
    held = [line for line in beam_lines(evaluation, beam) if line.first > high
            and line.packet is not None and lives[line.packet.index].last_vis is not None
            and lives[line.packet.index].last_vis < low]
    if not held:
        return False, ("stopped beam %d: no packet of the beam waited through cycles %d to %d"
                       % (beam, low, high))
    sent = 0
    for first, last, count in beam_runs(evaluation, beam):
        if last < low or first > high:
            continue
        beats = min(last, high) - max(first, low) + 1
        sent += min(count, 16 * beats)
    text = ("stopped beam %d: %d bytes left in cycles %d to %d with a PIR of 0, %d packets "
            "waited, limit %d" % (beam, sent, low, high, len(held), MAX_PACKET))
    return sent <= MAX_PACKET, text


class BeamWdrr:
    """The PIR tier's weighted DRR across beams, with every beam fresh from reset"""

    BEAMS = 32

    def __init__(self, weights):
        self.weights = weights
        self.current = 0
        self.deficit = dict((beam, 0) for beam in range(self.BEAMS))
        self.turn = dict((beam, False) for beam in range(self.BEAMS))

    def _look(self, beam, length):
        """Start the beam's turn if needed and take the packet if the deficit covers it"""
        if not self.turn[beam]:
            self.deficit[beam] += self.weights[beam]
            self.turn[beam] = True
        if length <= self.deficit[beam]:
            self.current = beam
            self.deficit[beam] -= length
            return True
        self.turn[beam] = False
        return False

    def decide(self, candidates):
        """Beam chosen for the candidate lengths of the beams in the tier, or None.
        A backlogged beam outside the tier is left out of candidates and keeps its state."""
        current = self.current
        second_look = False
        for step in range(self.BEAMS):
            beam = (current + step) % self.BEAMS
            if beam not in candidates:
                continue
            started = self.turn[beam]
            if self._look(beam, candidates[beam]):
                return beam
            if step == 0 and started:
                second_look = True

        # Only a turn of the current beam that had started before this look gets a
        # second look, so that a weight is never added twice in one decision
        if second_look and self._look(current, candidates[current]):
            return current
        return None

    def empty(self, beam):
        self.deficit[beam] = 0
        self.turn[beam] = False


# Decision windows of the weighted DRR replay. A beam's XOFF bit is registered once, so a
# decision in the cycle after a rise may still choose the beam, and one in the first two
# cycles after a fall may still pass it over. A pop is answered within 8 cycles of its
# decision.
XOFF_RISE_CYCLES = 1
XOFF_FALL_CYCLES = 2
POP_ANSWER_CYCLES = 8

# Most replay states kept at once, and the empty decisions tried before a choice
STATE_LIMIT = 200000
EMPTY_DECISIONS = MAX_PACKET

WDRR_OPTIONS = ("held", "unfinished", "cir", "resumed", "rejoined", "newweight")

# Most cycles from a queue's grant to the first beat of its decision, taken as four
# decision slots, beyond the latency of the read. A queue whose tokens return sooner
# than that after its last decision is held by its own pop and charge instead.
GRANT_PIPELINE = 24

# A condition of a bucket is granted late by at most 96 cycles
GRANT_CYCLES = 96
NEVER_CYCLE = float("inf")

# Phases of a hold episode at a decision
BEFORE, HELD, AFTER = 0, 1, 2


class ReplayState(BeamWdrr):
    """One explanation of the decisions so far: the beam DRR state, the earliest cycle of
    the last decision, the beams on the beam ActiveList, how far each XOFF episode has
    gone, the beam just chosen whose next packet may have come during its pop, and the
    events that the scenario wants counted"""

    def __init__(self, weights):
        super().__init__(weights)
        self.low = 0
        self.joined = set()
        self.left = set()
        self.pending = set()
        self.phases = {}
        self.new_weight = frozenset()
        self.counts = {}
        self.lose_held = False
        self.unknown = None

    def copy(self):
        other = ReplayState.__new__(ReplayState)
        other.weights = self.weights
        other.current = self.current
        other.deficit = dict(self.deficit)
        other.turn = dict(self.turn)
        other.low = self.low
        other.joined = set(self.joined)
        other.left = set(self.left)
        other.pending = set(self.pending)
        other.phases = dict(self.phases)
        other.new_weight = self.new_weight
        other.counts = dict(self.counts)
        other.lose_held = self.lose_held
        other.unknown = self.unknown
        return other

    def key(self, beams):
        return (self.current, self.low, tuple(self.deficit[beam] for beam in beams),
                tuple(self.turn[beam] for beam in beams),
                tuple(beam in self.joined for beam in beams),
                tuple(beam in self.pending for beam in beams),
                tuple(sorted(self.phases.items())), self.unknown)

    def count(self, kind, beam):
        self.counts[(kind, beam)] = self.counts.get((kind, beam), 0) + 1

    def _look(self, beam, length):
        if beam in self.pending and self.turn[beam]:
            self.count("resumed", beam)
        self.pending.discard(beam)
        if not self.turn[beam] and beam in self.new_weight:
            self.count("newweight", beam)
        return super()._look(beam, length)

    def hold(self, beam):
        """The beam is backlogged but outside the tier at this decision"""
        if self.turn[beam] and self.deficit[beam] > 0:
            self.pending.add(beam)
        if self.lose_held:
            self.empty(beam)


class WdrrReplay:
    """The PIR tier's weighted DRR replayed on the observed decisions. The ports do not
    show when a decision was made, so the replay keeps every explanation that the
    decision windows allow and fails at the first decision that none of them makes."""

    def __init__(self, evaluation, parameters, beams, held, unfinished=(), cir=()):
        self.evaluation = evaluation
        self.parameters = parameters
        self.beams = beams
        self.held = held
        self.unfinished = unfinished
        self.cir = cir
        self.latency = getattr(evaluation, "read_latency_floor", 0)
        self.lives = dict((life.packet.index, life) for life in evaluation.lives)
        self.episodes = self._episodes()
        self.leaders = self._leaders()
        self.weight_steps = dict((beam, self._weight_windows(beam)) for beam in beams)

    def _copy_done(self, end):
        """End of the first poll that reads COMMIT bit 0 clear after a commit, when the
        banks of the shaper and the scheduler agree again"""
        for event in self.evaluation.scenario.host:
            if event.start >= end and event.kind == "poll" and \
                    int(event.words[1], 16) == REG_COMMIT and int(event.words[3], 16) & 1 == 0:
                return event.end
        return NEVER_CYCLE

    def _episodes(self):
        """(beam, last cycle before, first held, last held, first after) of every XOFF
        episode and every stop by a PIR of 0 of the listed beams"""
        episodes = []
        xoff = getattr(self.evaluation, "xoff", None)
        for beam in self.beams:
            for rise, fall in (xoff.rises(beam) if xoff is not None else []):
                episodes.append((beam, rise + XOFF_RISE_CYCLES, rise + XOFF_RISE_CYCLES,
                                 fall + XOFF_FALL_CYCLES, fall + 1))
            stop = None
            for start, end, old, new in self.parameters.steps("PIR", beam):
                if new == 0:
                    stop = (start, end)
                elif old == 0 and stop is not None:
                    episodes.append((beam, stop[1], stop[0] + 1,
                                     self._copy_done(end) + GRANT_CYCLES, start + 1))
                    stop = None
            if stop is not None:
                episodes.append((beam, stop[1], stop[0] + 1, NEVER_CYCLE, NEVER_CYCLE))
        return episodes

    def _leaders(self):
        """For every XOFF episode, the first episode of another beam whose bit rose and
        fell in the same cycles. The bits pass through one register, so both episodes
        stand in the same phase at every decision."""
        leaders = {}
        first = {}
        xoff = getattr(self.evaluation, "xoff", None)
        for beam in self.beams:
            for rise, fall in (xoff.rises(beam) if xoff is not None else []):
                number = self.episodes.index((beam, rise + XOFF_RISE_CYCLES,
                                              rise + XOFF_RISE_CYCLES,
                                              fall + XOFF_FALL_CYCLES, fall + 1))
                leaders[number] = first.setdefault((rise, fall), number)
        return leaders

    def moved_step(self, beam, earlier):
        """The weight changes with the beam's last change left out, or made together
        with the change before it (at reset when there is none)"""
        steps = dict(self.weight_steps)
        own = list(steps[beam])
        last = own.pop()
        if earlier and own:
            before = own.pop()
            own.append((before[0], before[1], before[2], last[3]))
        elif earlier:
            own.append((-1, -1, last[2], last[3]))
        steps[beam] = own
        return steps

    def _weight_windows(self, beam):
        """(start, copy done, old, new) of every weight change. A commit's copy of the
        scheduler's banks is done when COMMIT bit 0 next reads 0."""
        return [(start, self._copy_done(end), old, new)
                for start, end, old, new in self.parameters.steps("WEIGHT", beam)]

    def visible(self, line):
        """Earliest and latest cycle at which the line's packet became visible"""
        life = self.lives.get(line.packet.index) if line.packet is not None else None
        if life is None or life.last_vis is None:
            return 0, 0
        first = getattr(life, "first_vis", None)
        return (life.last_vis if first is None else first), life.last_vis

    def backlog(self, beam, index):
        """Earliest and latest cycle at which the beam holds a packet again, from any of
        its packets sent from the given one on. A packet of a higher class can leave
        ahead of one that was waiting, so the next packet sent is not enough."""
        return self.backlogs[beam][index]

    def weight_choices(self, low, high):
        """Weights that a turn started in [low, high] can take, and the beams surely on
        a new weight"""
        choices = [({}, frozenset())]
        for beam in self.beams:
            options = []
            for start, done, old, new in self.steps[beam]:
                if high < start:
                    options = [(old, False)]
                    break
                if low > done:
                    options = [(new, True)]
                    continue
                options = [(old, False), (new, False)]
                break
            if not options:
                continue
            choices = [(_with(weights, beam, weight), used | {beam} if marked else used)
                       for weights, used in choices for weight, marked in options]
        return choices

    def phase_choices(self, state, chosen, low, high):
        """(phases, low, high) for every way the XOFF episodes can stand at a decision in
        [low, high]. An episode goes from before its rise to held to after its fall."""
        results = [({}, low, high)]
        for number, (beam, before, held_first, held_last, after) in enumerate(self.episodes):
            phase = state.phases.get(number, BEFORE)
            leader = self.leaders.get(number, number)
            grown = []
            for phases, first, last in results:
                for next_phase in range(phase, AFTER + 1):
                    if next_phase == HELD and beam == chosen:
                        continue
                    if leader != number and phases[leader] != next_phase:
                        continue
                    if next_phase == BEFORE:
                        window = (first, min(last, before))
                    elif next_phase == HELD:
                        window = (max(first, held_first), min(last, held_last))
                    else:
                        window = (max(first, after), last)
                    if window[0] <= window[1]:
                        grown.append((_with(phases, number, next_phase),) + window)
            results = grown
        return results

    def unfinished_out(self, beam, chosen, length, high):
        """Whether the 9,216-byte rule surely holds the beam at every cycle up to high"""
        firsts, totals = self.sums[beam]
        started = min(chosen, bisect.bisect_right(firsts, high))
        left = totals[started]
        if started:
            line = self.by_beam[beam][started - 1]
            left -= line.count - min(line.count, 16 * (min(line.last, high) - line.first + 1))
        return totals[chosen] - left + length > MAX_PACKET

    def unfinished_in(self, beam, chosen, length, low):
        """Whether the 9,216-byte rule surely lets the beam go at every cycle from low"""
        _, totals = self.sums[beam]
        done = bisect.bisect_right(self.lasts[beam], low, 0, chosen)
        left = totals[done]
        if done < chosen:
            line = self.by_beam[beam][done]
            left += max(0, line.count - 16 * (line.last - low))
        return totals[chosen] - left + length <= MAX_PACKET

    def unfinished_low(self, beam, chosen, length):
        """Earliest cycle at which the beam's earlier packets have left enough bytes for
        the 9,216-byte rule to let this one be chosen"""
        _, totals = self.sums[beam]
        need = totals[chosen] + length - MAX_PACKET
        if need <= 0:
            return 0
        index = bisect.bisect_left(totals, need) - 1
        line = self.by_beam[beam][index]
        return line.first + -(-(need - totals[index]) // 16) - 1

    def run(self, lines, lose_held=False, keep_on_empty=False, steps=None):
        """(None, states, checked) when every decision is explained, or (text, states,
        checked) at the first decision that no state explains"""
        self.steps = steps or self.weight_steps
        self.by_beam = dict((beam, [line for line in lines if line.tdest == beam])
                            for beam in list(self.beams) + list(self.cir))
        self.backlogs = {}
        for beam, own in self.by_beam.items():
            bounds = [(NEVER_CYCLE, NEVER_CYCLE)]
            for line in reversed(own):
                earliest, latest = self.visible(line)
                bounds.append((min(earliest, bounds[-1][0]), min(latest, bounds[-1][1])))
            self.backlogs[beam] = bounds[::-1]
        self.sums = {}
        for beam, own in self.by_beam.items():
            totals = [0]
            for line in own:
                totals.append(totals[-1] + line.count)
            self.sums[beam] = ([line.first for line in own], totals)
        self.lasts = dict((beam, [line.last for line in own])
                          for beam, own in self.by_beam.items())
        position = dict((beam, 0) for beam in self.by_beam)
        start = ReplayState(dict((beam, self.parameters.value("WEIGHT", beam, 0)[0])
                                 for beam in range(BeamWdrr.BEAMS)))
        start.lose_held = lose_held
        states = [start]
        for checked, line in enumerate(lines):
            chosen = line.tdest
            high = line.first - self.latency
            earliest, _ = self.visible(line)
            survivors = {}
            earliest = max(earliest, self.unfinished_low(chosen, position[chosen], line.count))
            for state in states:
                low = max(state.low + (DECISION_CYCLES if checked else 0), earliest)
                if chosen in self.cir:
                    results = self.cir_decision(state, low, high)
                else:
                    results = self.explain(state, position, chosen, low, high,
                                           keep_on_empty)
                for result in results:
                    key = result.key(self.beams)
                    kept = survivors.get(key)
                    if kept is None:
                        survivors[key] = result
                        continue
                    for name in set(kept.counts) | set(result.counts):
                        kept.counts[name] = min(kept.counts.get(name, 0),
                                                result.counts.get(name, 0))
            if not survivors:
                expected = sorted(set(self.expected(states, position, line)))
                return ("%s, where the weighted DRR replay chooses beam %s after %d packets"
                        % (line.describe(), " or ".join(str(beam) for beam in expected)
                           or "none", checked)), states, checked
            if len(survivors) > STATE_LIMIT:
                return ("%s leaves %d explanations, more than the replay follows, so the "
                        "order is not decided" % (line.describe(), len(survivors))), states, \
                    checked
            states = list(survivors.values())
            position[chosen] += 1
        return None, states, len(lines)

    def cir_decision(self, state, low, high):
        """A decision of the CIR tier takes a slot and leaves the PIR tier's state alone"""
        if low > high:
            return []
        state = state.copy()
        state.low = low
        state.unknown = None
        return [state]

    def tier_options(self, state, position, chosen, phases, low, high):
        """For every backlogged beam, the (beam, how) choices that the window allows:
        away (not yet on the list), in or held, each with join when it joins now"""
        xoff_held = set(self.episodes[number][0] for number, phase in phases.items()
                        if phase == HELD)
        options = []
        for beam in self.beams:
            if position[beam] >= len(self.by_beam[beam]):
                continue
            line = self.by_beam[beam][position[beam]]
            joins = [False]
            if beam in state.joined:
                joins = [True]
            else:
                earliest, latest = self.backlog(beam, position[beam])
                if latest <= low:
                    joins = [True]
                elif earliest <= high:
                    joins = [False, True]
            out = beam in xoff_held or \
                self.unfinished_out(beam, position[beam], line.count, high)
            free = beam not in self.unfinished or \
                self.unfinished_in(beam, position[beam], line.count, low)
            if beam == chosen:
                if True not in joins or out:
                    return None
                joins = [True]
            choices = []
            if beam == state.unknown and not out and beam in state.joined:
                choices.append((beam, "late"))
            for joined in joins:
                if not joined:
                    choices.append((beam, "away"))
                    continue
                join = "join " if beam not in state.joined else ""
                if not out:
                    choices.append((beam, join + "in"))
                if beam != chosen and (out or not free or beam in self.held):
                    choices.append((beam, join + "held"))
            options.append(choices)
        return options

    def explain(self, state, position, chosen, low, high, keep_on_empty):
        """Every state that chooses the observed beam in a decision within [low, high]"""
        results = []
        for phases, first, last in self.phase_choices(state, chosen, low, high):
            options = self.tier_options(state, position, chosen, phases, first, last)
            if options is None:
                continue
            combinations = [[]]
            for choices in options:
                combinations = [done + [choice] for done in combinations
                                for choice in choices]
            for weights, used in self.weight_choices(first, last):
                for combination in combinations:
                    trial = state.copy()
                    trial.weights = _merged(state.weights, weights)
                    trial.new_weight = used
                    trial.low = first
                    trial.phases = phases
                    picked = self.decide(trial, position, combination)
                    if picked == chosen:
                        results.extend(self.after_choice(trial, position, chosen, first,
                                                         last, keep_on_empty))
        return results

    def decide(self, state, position, combination):
        candidates = {}
        for beam, how in combination:
            if how == "away":
                continue
            if how.startswith("join"):
                state.joined.add(beam)
                if beam in state.left:
                    state.count("rejoined", beam)
            if how.endswith("held"):
                state.hold(beam)
            else:
                candidates[beam] = self.by_beam[beam][position[beam]].count

        # A late beam is not looked at in the first decision, which its pop's answer
        # reaches too late. Only a first decision that sends nothing is tried, to keep
        # the explanations few. One that chooses another beam would hold the late beam,
        # which the replay allows only for beams listed under held.
        late = dict((beam, candidates.pop(beam)) for beam, how in combination
                    if how == "late")
        if late:
            if state.decide(candidates) is not None:
                return None
            candidates.update(late)
        for _ in range(EMPTY_DECISIONS):
            picked = state.decide(candidates)
            if picked is not None:
                return picked
        return None

    def after_choice(self, state, position, chosen, low, high, keep_on_empty):
        """The chosen beam leaves the list when the pop's answer shows it empty. When its
        next packet may come during the pop, it may stay with no known length, so that
        the next decision may leave it out of its first look."""
        state.unknown = None
        following = position[chosen] + 1
        if following >= len(self.by_beam[chosen]):
            return [self.leave(state, chosen, keep_on_empty)]
        earliest, latest = self.backlog(chosen, following)
        if latest <= low:
            return [state]
        if earliest > high + POP_ANSWER_CYCLES:
            return [self.leave(state, chosen, keep_on_empty)]
        stay = state.copy()
        stay.unknown = chosen
        return [stay, self.leave(state, chosen, keep_on_empty)]

    def leave(self, state, beam, keep_on_empty):
        state.joined.discard(beam)
        state.pending.discard(beam)
        state.left.add(beam)
        if not keep_on_empty:
            state.empty(beam)
        return state

    def expected(self, states, position, line):
        """Beams that the states would choose at the decision, for the report"""
        chosen = []
        high = line.first - self.latency
        for state in states[:50]:
            for phases, first, last in self.phase_choices(state, None, state.low, high):
                options = self.tier_options(state, position, None, phases, first, last)
                combination = [choices[-1] if choices[-1][1].endswith("in") else choices[0]
                               for choices in options or []]
                picked = self.decide(state.copy(), position, combination)
                if picked is not None:
                    chosen.append(picked)
        return chosen


def check_wdrr(evaluation, parameters, words):
    """wdrr <beam> ... [held <beam> ...] [unfinished <beam> ...] [cir <beam> ...]
    [resumed|rejoined|newweight <beam> <n>] ...: the exact order of the listed beams under
    the PIR tier's weighted DRR, from reset, between the decisions of the CIR beams"""
    beams = []
    lists = {"held": set(), "unfinished": set(), "cir": set()}
    wanted = []
    position = 1
    while position < len(words) and words[position] not in WDRR_OPTIONS:
        beams.append(int(words[position]))
        position += 1
    while position < len(words):
        option = words[position]
        if option in lists:
            position += 1
            while position < len(words) and words[position] not in WDRR_OPTIONS:
                lists[option].add(int(words[position]))
                position += 1
        elif option in WDRR_OPTIONS:
            wanted.append((option, int(words[position + 1]), int(words[position + 2])))
            position += 3
        else:
            raise ShapeError("unknown wdrr word '%s'" % option)
    for beam in beams:
        cir, _ = parameters.value("CIR", beam, 0)
        if cir or parameters.steps("CIR", beam):
            raise ShapeError("beam %d has a CIR, so the CIR tier can serve it" % beam)


    lines = beam_lines(evaluation, None)
    if not lines:
        return False, "wdrr: nothing sent"

    # Keep a CIR beam out of the PIR tier with a PIR of 0, so that every packet it sends
    # is a decision of the CIR tier
    for beam in lists["cir"]:
        cir, sure_cir = parameters.value("CIR", beam, lines[0].first)
        pir, sure_pir = parameters.value("PIR", beam, lines[0].first)
        later = [change for name in ("CIR", "PIR") for change in parameters.steps(name, beam)
                 if change[1] >= lines[0].first]
        if beam in beams or not cir or pir or not sure_cir or not sure_pir or later:
            raise ShapeError("beam %d under cir needs a fixed CIR and a PIR of 0" % beam)
    if any(not [line for line in lines if line.tdest == beam] for beam in beams):
        return False, "wdrr: a listed beam sent nothing"
    last = max(line.first for line in lines if line.tdest in beams)
    lines = [line for line in lines if line.first <= last]
    for line in lines:
        if line.tdest not in beams and line.tdest not in lists["cir"]:
            return False, "wdrr: %s is on a beam outside the list" % line.describe()

    replay = WdrrReplay(evaluation, parameters, beams, lists["held"], lists["unfinished"],
                        lists["cir"])
    failure, states, checked = replay.run(lines)
    if failure is not None:
        return False, "wdrr: " + failure
    texts = []
    for kind, beam, floor in wanted:
        least = min(state.counts.get((kind, beam), 0) for state in states)
        if kind == "resumed":
            variant = {"lose_held": True}
        elif kind == "rejoined":
            variant = {"keep_on_empty": True}
        elif not replay.weight_steps.get(beam):
            raise ShapeError("the weight of beam %d never changes" % beam)
        else:
            variant = {"steps": replay.moved_step(beam, False)}
        departed, _, where = replay.run(lines, **variant)
        texts.append("%s beam %d %d times (at least %d), the replay %s %s" % (
            kind, beam, least, floor, COUNTERFACTUAL[kind],
            "leaves the order after %d packets" % where if departed else "also holds"))
        if least < floor or departed is None:
            return False, "wdrr: %d packets of beams %s in order, but %s" % (
                checked, words[1:len(beams) + 1], texts[-1])
        if kind == "newweight":
            departed, _, where = replay.run(lines, steps=replay.moved_step(beam, True))
            texts.append("the replay with the new weight from the change before %s" % (
                "leaves the order after %d packets" % where if departed else "also holds"))
            if departed is None:
                return False, "wdrr: %s" % texts[-1]
    return True, "wdrr: %d packets of beams %s in weighted DRR order (%d explanations)%s" % (
        checked, " ".join(str(beam) for beam in beams), len(states),
        "".join(", " + text for text in texts))


def _with(weights, beam, weight):
    changed = dict(weights)
    changed[beam] = weight
    return changed


def _merged(weights, changes):
    if not changes:
        return weights
    merged = dict(weights)
    merged.update(changes)
    return merged


COUNTERFACTUAL = {
    "resumed": "that clears a held beam's turn and deficit",
    "rejoined": "that keeps the deficit of a beam that left",
    "newweight": "without the last weight change",
}


def check_beam_order(evaluation, parameters, words):
    """beamorder <beam> ...: the beams of every copy that left, in order"""
    wanted = [int(word) for word in words[1:]]
    seen = [line.tdest for line in beam_lines(evaluation, None)]
    text = "beamorder: copies left from beams %s, expected %s" % (
        " ".join(str(beam) for beam in seen), " ".join(str(beam) for beam in wanted))
    return seen == wanted, text


def check_queue_grant(evaluation, parameters, words):
    """queuegrant <queue> <cycles> [from ...] [to ...]: a backlogged queue alone under its
    rate sends no copy before its tokens return, and each copy that waited for them
    within the given cycles of the earliest one"""
    queue, limit = int(words[1]), int(words[2])
    low, high = phase_bounds(evaluation, parameters, words[3:])
    lines = [line for line in beam_lines(evaluation, None)
             if line.queue == queue and low <= line.first <= high]
    if len(lines) < 20:
        return False, "queuegrant queue %d: only %d copies in the phase" % (queue, len(lines))
    others = [line for line in beam_lines(evaluation, None)
              if line.queue != queue and lines[0].first <= line.first <= lines[-1].first]
    if others:
        raise ShapeError("%s shares the output with the measured queue" % others[0].describe())
    rate, sure_rate = parameters.value("QRATE", queue, lines[0].first)
    depth, sure_depth = parameters.value("QDEPTH", queue, lines[0].first)
    for name in ("QRATE", "QDEPTH"):
        if [change for change in parameters.steps(name, queue)
                if change[1] >= lines[0].first]:
            raise ShapeError("%s of queue %d changes inside the measured phase" % (name, queue))
    if not rate or not sure_rate or not sure_depth:
        raise ShapeError("queue %d has no settled rate in the phase" % queue)

    # Replay the bucket on the first beats, starting full because the queue is idle
    # until its first copy. The decision to first beat latency is the same for every
    # copy while the output is idle, so it drops out of every difference.
    lives = dict((life.packet.index, life) for life in evaluation.lives)
    full = depth << 20
    tokens = full
    waits = []
    for number, line in enumerate(lines):
        if number:
            before = lines[number - 1]
            tokens = min(full, tokens + rate * (line.first - before.first))
            life = lives.get(line.packet.index) if line.packet is not None else None
            backlogged = life is not None and life.last_vis is not None and \
                life.last_vis < low
            if waiting and backlogged and line.first > before.last + 1 and \
                    ready - before.first >= GRANT_PIPELINE:
                waits.append((line.first - ready, line))
        tokens -= line.count << 20
        waiting = tokens < 0
        ready = line.first - (tokens // rate)
    if not waits:
        return False, "queuegrant queue %d: no copy waited for tokens" % queue

    # The ports do not show the fixed cycles from a grant to its decision, so the
    # earliest copy stands for them, within a bound that keeps a late grant of every
    # copy from passing
    earliest = min(waits, key=lambda wait: wait[0])
    latest = max(waits, key=lambda wait: wait[0])
    late = [line for cycles, line in waits if cycles - earliest[0] > limit]
    text = ("queuegrant queue %d: %d copies waited for tokens and left %d to %d cycles after "
            "they returned (latest %s), limit %d to %d, %d late%s"
            % (queue, len(waits), earliest[0], latest[0], latest[1].describe(), 0,
               min(earliest[0], GRANT_PIPELINE) + limit, len(late),
               "" if not late else ", first " + late[0].describe()))
    return 0 <= earliest[0] <= GRANT_PIPELINE and not late, text


# A queue condition is late by at most 1.5 cycles per waiting queue, and 16 at least
LATE_PER_QUEUE = 1.5
LATE_LEAST = 16

# The fixed latency of the decisions drops out of the departures, but the output adds
# its own jitter to each copy, beyond the lateness of its grant:
# * its decision waits for the next 6-cycle decision slot,
# * its pop is answered within POP_ANSWER_CYCLES, which moves its first beat,
# * every other copy that leaves ahead of it can hold its decision for one decision,
#   which with strict classes waits for that copy's pop answer and the 2 cycles that
#   load the beam's next queue,
# * and every beat of another copy on m_axis ahead of it holds its first beat a cycle.
# A copy is therefore allowed the lateness bound, 6 and 8 cycles, and 10 cycles and the
# beats on m_axis of each other copy in the span that these allowances reach back from
# its first beat. Two other 256-byte copies make 96 + 6 + 8 + 2 * (10 + 16) = 162 cycles
# with 64 queues waiting.
OTHER_DECISION_CYCLES = POP_ANSWER_CYCLES + 2

# Cycles of a 9,216-byte copy on m_axis with tready high, and a margin
LONGEST_COPY = 600


def late_allowance(lines, starts, line, queue, base, beside=()):
    """Cycles that a copy may depart above the earliest of its queue, and the other copies
    that it counts. Copies of the beside queues add their beats, but only one of them
    adds a decision."""
    span = base
    while True:
        begin = line.first - span
        position = bisect.bisect_left(starts, begin - LONGEST_COPY)
        others = [other for other in lines[position:bisect.bisect_left(starts, line.first)]
                  if other.queue != queue and other.last >= begin]
        busy = sum(min(other.last, line.first - 1) - max(other.first, begin) + 1
                   for other in others)
        aside = len([other for other in others if other.queue in beside])
        decisions = len(others) - aside + min(aside, 1)
        reach = base + busy + OTHER_DECISION_CYCLES * decisions
        if reach <= span:
            return span, others
        span = reach


def check_queue_late(evaluation, parameters, words):
    """queuelate <queue> ... [beside <queue> ...] [from ...] [to ...]: every listed queue
    backlogged under its rate, with all of them waiting for tokens, sends each copy that
    waited within the lateness bound and the output's jitter of its earliest departure
    from a steady grant. The beside queues never wait for tokens, and their beam is served
    only when no listed queue's beam is eligible, so at most one of their decisions comes
    between a grant and its decision."""
    queues = []
    beside = []
    listed = queues
    position = 1
    while position < len(words) and words[position] not in ("from", "to"):
        if words[position] == "beside":
            listed = beside
        else:
            listed.append(int(words[position]))
        position += 1
    low, high = phase_bounds(evaluation, parameters, words[position:])
    lines = sorted((line for line in beam_lines(evaluation, None)
                    if low <= line.first <= high), key=lambda line: line.first)
    starts = [line.first for line in lines]
    strangers = [line for line in lines if line.queue not in queues + beside]
    if strangers:
        raise ShapeError("%s is of a queue outside the list, which may also wait for "
                         "tokens" % strangers[0].describe())
    lives = dict((life.packet.index, life) for life in evaluation.lives)
    late = max(LATE_LEAST, LATE_PER_QUEUE * len(queues))
    base = late + DECISION_CYCLES + POP_ANSWER_CYCLES

    judged = 0
    over = []
    worst = None
    for queue in queues:
        mine = [line for line in lines if line.queue == queue]
        if len(mine) < 20:
            return False, "queuelate queue %d: only %d copies in the phase" % (queue, len(mine))
        rate, sure_rate = parameters.value("QRATE", queue, mine[0].first)
        depth, sure_depth = parameters.value("QDEPTH", queue, mine[0].first)
        for name in ("QRATE", "QDEPTH"):
            if [change for change in parameters.steps(name, queue)
                    if change[1] >= mine[0].first]:
                raise ShapeError("%s of queue %d changes inside the measured phase"
                                 % (name, queue))
        if not rate or not sure_rate or not sure_depth:
            raise ShapeError("queue %d has no settled rate in the phase" % queue)

        # Replay the bucket on the first beats, full at the first copy, and take the
        # departure of every copy that waited for tokens while the queue was backlogged
        full = depth << 20
        tokens = full
        sent = 0
        waiting = False
        departures = []
        for number, line in enumerate(mine):
            life = lives.get(line.packet.index) if line.packet is not None else None
            if life is None or life.last_vis is None or life.last_vis >= low:
                break
            if number:
                tokens = min(full, tokens + rate * (line.first - mine[number - 1].first))
                if waiting:
                    departures.append((line.first - (sent << 20) / rate, line))
            tokens -= line.count << 20
            waiting = tokens < 0
            sent += line.count
        if len(departures) < 10:
            return False, "queuelate queue %d: only %d copies waited for tokens" % (
                queue, len(departures))

        # Judge each copy against the earliest departure of its queue, less what the
        # other copies ahead of it may add
        earliest = min(departure for departure, _ in departures)
        for departure, line in departures:
            allowance, others = late_allowance(lines, starts, line, queue, base, beside)
            own = departure - earliest - (allowance - base)
            judged += 1
            if worst is None or own > worst[0]:
                worst = (own, departure - earliest, allowance, len(others), line)
            if own > base:
                over.append(line)

    text = ("queuelate: %d copies of %d queues waited for tokens, widest spread %.0f cycles "
            "above the earliest of its queue, %.0f less the %d allowed for %d other copies "
            "ahead, limit %g, %s" % (judged, len(queues), worst[1], worst[0],
                                     worst[2] - base, worst[3], base, worst[4].describe()))
    if over:
        text += ", %d copies over the limit, first %s" % (len(over), over[0].describe())
    return not over, text


CHECKS = {
    "queuerate": check_rate,
    "wdrr": check_wdrr,
    "beamrate": check_rate,
    "pktrate": check_packet_rate,
    "beamshares": check_shares,
    "burst": check_burst,
    "noreset": check_no_reset,
    "stopped": check_stopped,
    "beamorder": check_beam_order,
    "queuegrant": check_queue_grant,
    "queuelate": check_queue_late,
}


def run_check(evaluation, words):
    """(passed, text) of one shaping check, or None when the kind is not one of them"""
    if words[0] not in CHECKS:
        return None
    try:
        parameters = Parameters(evaluation)
        return CHECKS[words[0]](evaluation, parameters, words)
    except ShapeError as error:
        return False, "%s: %s" % (words[0], error)
