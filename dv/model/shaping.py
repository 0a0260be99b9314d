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


def check_wdrr(evaluation, parameters, words):
    """wdrr <beam> ...: exact order of beams that only the PIR tier serves, from reset"""
    beams = [int(word) for word in words[1:]]
    lines = [line for line in beam_lines(evaluation, None)]
    if not lines:
        return False, "wdrr: nothing sent"
    start = lines[0].first
    weights = dict((beam, parameters.value("WEIGHT", beam, start)[0])
                   for beam in range(BeamWdrr.BEAMS))
    for beam in beams:
        cir, _ = parameters.value("CIR", beam, start)
        if cir:
            raise ShapeError("beam %d has a CIR, so the CIR tier can serve it" % beam)
    queues = dict((beam, [line for line in lines if line.tdest == beam]) for beam in beams)
    if any(not queues[beam] for beam in beams):
        return False, "wdrr: a listed beam sent nothing"
    end = min(queues[beam][-1].first for beam in beams)
    position = dict((beam, 0) for beam in beams)
    replay = BeamWdrr(weights)
    checked = 0
    for line in lines:
        if line.first > end:
            break
        if line.tdest not in beams:
            return False, "wdrr: %s is on a beam outside the list" % line.describe()
        candidates = dict((beam, queues[beam][position[beam]].count) for beam in beams
                          if position[beam] < len(queues[beam]))
        # A decision that sends nothing leaves no trace at the ports, so replay empty
        # decisions until one chooses a beam
        expected = replay.decide(candidates)
        for _ in range(MAX_PACKET):
            if expected is not None:
                break
            expected = replay.decide(candidates)
        if expected != line.tdest:
            return False, ("wdrr: %s, where the weighted DRR replay chooses beam %s after %d "
                           "packets" % (line.describe(), expected, checked))
        position[line.tdest] += 1
        if position[line.tdest] == len(queues[line.tdest]):
            replay.empty(line.tdest)
        checked += 1
    return True, "wdrr: %d packets of beams %s in weighted DRR order" % (checked, words[1:])


CHECKS = {
    "queuerate": check_rate,
    "wdrr": check_wdrr,
    "beamrate": check_rate,
    "pktrate": check_packet_rate,
    "beamshares": check_shares,
    "burst": check_burst,
    "noreset": check_no_reset,
    "stopped": check_stopped,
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
