#!/usr/bin/env python3
# Scenario check against the reference model

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mtm_model as model  # noqa: E402
import integ  # noqa: E402
import stats  # noqa: E402
import shaping  # noqa: E402
import policer as policing  # noqa: E402
import wred  # noqa: E402

CLOCK_HZ = 96e6
MEASURED_SHARE = 0.8
SHARE_TOLERANCE = 1.0
SHOWN_DIFFERENCES = 20

# The fitted slope of a rate at exactly the design limit (16 Mpps, where the input
# itself offers no more) scatters a few parts per million either side of it, so the
# pass line sits 0.01% below the target and no further.
RATE_RESOLUTION = 1e-4


def usage():
    print("usage: check.py <scenario folder> <run folder>")
    print("TEST FAILED")
    return 1


def fit_rate(points):
    """Least-squares slope of cumulative amount against cycle"""
    count = len(points)
    mean_x = sum(x for x, _ in points) / count
    mean_y = sum(y for _, y in points) / count
    spread = sum((x - mean_x) ** 2 for x, _ in points)
    if spread == 0:
        return 0.0
    return sum((x - mean_x) * (y - mean_y) for x, y in points) / spread


def measure_rate(evaluation, words):
    """Sustained output rate over the middle of the run"""
    target = float(words[1])
    unit = words[2]
    beam = queue = None
    options = words[3:]
    for name, value in zip(options[::2], options[1::2]):
        if name == "beam":
            beam = int(value)
        elif name == "queue":
            queue = int(value)
        else:
            raise ValueError("unknown rate option '%s'" % name)
    lines = [line for line in evaluation.lines if not line.error
             and (beam is None or line.tdest == beam) and (queue is None or line.queue == queue)]
    if len(lines) < 20:
        return None, "rate: only %d packets to measure" % len(lines)
    skip = len(lines) // 10
    middle = lines[skip:len(lines) - skip]
    points = []
    total = 0
    for line in middle:
        amount = 1 if unit == "Mpps" else 8 * line.count
        points.append((line.first, total))
        total += amount
    per_cycle = fit_rate(points)
    scale = 1e-6 if unit == "Mpps" else 1e-9
    measured = per_cycle * CLOCK_HZ * scale
    where = ""
    if beam is not None:
        where += " beam %d" % beam
    if queue is not None:
        where += " queue %d" % queue
    text = ("rate%s: %.4f %s over %d packets (cycles %d to %d), target %g %s"
            % (where, measured, unit, len(middle), middle[0].first, middle[-1].first,
               target, unit))
    return measured >= target * (1 - RATE_RESOLUTION), text


def measure_shares(evaluation, words):
    """DRR byte shares of a beam while all its DRR queues stay backlogged"""
    beam = int(words[1])
    rest = words[2:]
    tolerance = SHARE_TOLERANCE
    if rest and rest[0] not in ("from", "to"):
        tolerance = float(rest[0])
        rest = rest[1:]
    low, high = 0, float("inf")
    if rest:
        try:
            low, high = shaping.phase_bounds(evaluation, shaping.Parameters(evaluation), rest)
        except shaping.ShapeError as error:
            raise ValueError(str(error))
    lines = [line for line in evaluation.lines if line.tdest == beam and not line.error
             and model.class_of(line.queue) >= 2 and line.packet is not None
             and low <= line.first <= high]
    if not lines:
        return None, "shares beam %d: no DRR packet in the phase" % beam
    queues = sorted(set(line.queue for line in lines))
    if len(queues) < 2:
        return None, "shares beam %d: %d DRR queues sent" % (beam, len(queues))
    start = lines[0].first
    end = min(max(line.first for line in lines if line.queue == queue) for queue in queues)
    sent = dict((queue, 0) for queue in queues)
    for line in lines:
        if line.first < end:
            sent[line.queue] += line.count
    release = evaluation.xoff.clear_after(beam, start - 1)
    quanta = dict((queue, evaluation.quantum_at(queue, min(release, start))) for queue in queues)
    total_bytes = sum(sent.values())
    total_quanta = sum(quanta.values())
    worst = 0.0
    parts = []
    for queue in queues:
        expected = quanta[queue] / total_quanta
        measured = sent[queue] / total_bytes if total_bytes else 0.0
        error = abs(measured / expected - 1) * 100 if expected else 100.0
        worst = max(worst, error)
        parts.append("q%d %.4f/%.4f" % (queue, measured, expected))
    text = ("shares beam %d over cycles %d to %d (%d bytes): %s, worst %.2f%%, limit %g%%"
            % (beam, start, end, total_bytes, " ".join(parts), worst, tolerance))
    return worst <= tolerance, text


BEAM_WEIGHT_RESET = 1500


def measure_rotation(evaluation, words):
    """Beams of equal weight served alike while every one of them is backlogged. Deficit
    round robin keeps the bytes of two backlogged beams of equal weight within two
    weights plus two maximum packets of each other over any interval, which is the
    fairness bound of deficit round robin."""
    beams = sorted(int(word) for word in words[1:])
    lines = [line for line in evaluation.lines if line.tdest in beams]
    if len(lines) < 4 * len(beams):
        return None, "rotation: only %d packets on beams %s" % (len(lines), words[1:])
    end = min(max(line.first for line in lines if line.tdest == beam) for beam in beams)
    kept = [line for line in lines if line.first < end]
    if kept[0].tdest != beams[0]:
        return False, "rotation: the first packet is beam %d's" % kept[0].tdest
    sent = dict((beam, 0) for beam in beams)
    for line in kept:
        sent[line.tdest] += line.count
        spread = max(sent.values()) - min(sent.values())
        if spread > 2 * (BEAM_WEIGHT_RESET + model.MAX_PACKET):
            return False, ("rotation: at cycle %d the beams have sent %s bytes"
                           % (line.first, [sent[beam] for beam in beams]))
    return True, "rotation of beams %s held over %d packets, bytes %s" % (
        beams, len(kept), [sent[beam] for beam in beams])


def bytes_within(line, start, end):
    """Most bytes of a line that can have left in cycles [start, end)"""
    low = max(line.first, start)
    high = min(line.last, end - 1)
    if high < low:
        return 0
    cycles = high - low + 1
    if high == line.last:
        return min(line.count, model.BEAT_BYTES * (cycles - 1)
                   + model.last_beat_bytes(line.count))
    return min(line.count, model.BEAT_BYTES * cycles)


def xoff_headroom(evaluation):
    """Bytes of each beam that left after its XOFF bit rose"""
    results = {}
    for beam in range(model.BEAMS):
        lines = [line for line in evaluation.lines if line.tdest == beam]
        for rise, fall in evaluation.xoff.rises(beam):
            sent = sum(bytes_within(line, rise, fall) for line in lines)
            best = results.get(beam, (0, None))
            if sent >= best[0]:
                results[beam] = (sent, rise)
    return results


def measure_beat_rises(evaluation, words):
    """headroom <beam> <n>: n or more rises raised on a beat, each with bytes to measure"""
    beam, wanted = int(words[1]), int(words[2])
    lines = [line for line in evaluation.lines if line.tdest == beam]
    rises = [cycle for cycle, mask in evaluation.logs.xoff_beats if (mask >> beam) & 1
             and not evaluation.xoff.held(beam, cycle - 1)]
    episodes = dict(evaluation.xoff.rises(beam))
    measured = []
    for rise in rises:
        fall = episodes.get(rise)
        sent = 0 if fall is None else sum(bytes_within(line, rise, fall) for line in lines)
        if sent == 0:
            return False, ("headroom beam %d: the rise at cycle %d has nothing to measure"
                           % (beam, rise))
        measured.append(sent)
    if len(measured) < wanted:
        return False, "headroom beam %d: %d rises on a beat, at least %d needed" % (
            beam, len(measured), wanted)
    return True, ("headroom beam %d: %d rises on a beat, %d to %d bytes after them, limit %d"
                  % (beam, len(measured), min(measured), max(measured),
                     model.UNFINISHED_LIMIT))


def measure_wred(evaluation, words):
    """Selections of one queue and color against the mean WRED probability"""
    queue, color = int(words[1]), int(words[2])
    compared = [life for life in evaluation.lives if life.packet.queue == queue
                and life.packet.color == color and life.wred_probability is not None
                and life.final]
    if len(compared) < 20:
        return False, "wred queue %d color %d: only %d copies compared" % (queue, color,
                                                                           len(compared))
    expected = sum(min(1.0, life.wred_probability / 65536.0) for life in compared)
    spread = sum(min(1.0, life.wred_probability / 65536.0)
                 * (1 - min(1.0, life.wred_probability / 65536.0)) for life in compared) ** 0.5
    selected = 0
    for life in compared:
        outcomes = set(outcome for outcome, _ in life.final)
        if outcomes == set(["DROP_WRED"]) or life.marked:
            selected += 1
    passed = abs(selected - expected) <= 4 * spread + 1
    return passed, ("wred queue %d color %d: %d of %d compared copies selected, %.1f expected "
                    "(spread %.1f)" % (queue, color, selected, len(compared), expected, spread))


def check_checksums(evaluation):
    """Recompute with scapy the IPv4 checksum of every marked copy that left"""
    marked = []
    for life in evaluation.lives:
        line = life.line
        if line is None or line.error:
            continue
        data = life.packet.data[:life.packet.length]
        version, ecn = wred.ecn_of(data)
        if version == 4 and line.payload != data and line.payload == wred.mark(data):
            marked.append(line)
    if not marked:
        return 0, []
    try:
        from scapy.layers.inet import IP
    except ImportError as error:
        return len(marked), ["scapy is needed to check marked IPv4 checksums: %s" % error]
    failures = []
    for line in marked:
        header = IP(line.payload)
        seen = header.chksum
        del header.chksum
        recomputed = IP(bytes(header)).chksum
        if seen != recomputed or line.payload[1] & 3 != 3:
            failures.append("%s: IPv4 checksum 0x%04x, scapy computes 0x%04x" % (
                line.describe(), seen, recomputed))
    return len(marked), failures


def measure_phases(evaluation, words):
    """Phases of the 6-cycle frame that the soft reset writes fell in"""
    wanted = int(words[1])
    arrivals = sorted(evaluation.logs.arrivals)
    phases = set()
    for accept in evaluation.soft_accepts:
        position = model.bisect.bisect_right(arrivals, accept) - 1
        if position >= 0 and accept - arrivals[position] < 60:
            phases.add((accept - arrivals[position]) % model.START_SPACING)
    text = "soft reset writes fell in phases %s of the frame after a first beat (%d resets)" % (
        sorted(phases), len(evaluation.soft_accepts))
    return len(phases) >= wanted, text


def police_groups(evaluation, index):
    return [(group, color) for group, color, _, _ in evaluation.police_results
            if group[0].packet.policer == index]


def measure_police(evaluation, words):
    texts = []
    passed = True
    for index in (int(word) for word in words[1:]):
        groups = police_groups(evaluation, index)
        counts = [0, 0, 0]
        for _, color in groups:
            counts[color] += 1
        passed = passed and bool(groups)
        texts.append("%d: %d green, %d yellow, %d red" % (index, counts[0], counts[1],
                                                            counts[2]))
    return passed, "policers (update %s cycles after the first beat) %s" % (
        evaluation.police_latency, "; ".join(texts))


def measure_police_rate(evaluation, words):
    """Green bytes of a policer over the middle of the run against its CIR"""
    index = int(words[1])
    groups = police_groups(evaluation, index)
    if len(groups) < 100:
        return False, "police_rate %d: only %d packets" % (index, len(groups))
    skip = len(groups) // 10
    middle = groups[skip:len(groups) - skip]
    first, last = middle[0][0][0].arrival, middle[-1][0][0].arrival
    green = sum(group[0].packet.length for group, color in middle[:-1] if color == 0)
    cir = policing.DEFAULT_RATE
    depth = policing.DEFAULT_DEPTH
    for event, key, entry, data in evaluation.config:
        if isinstance(key, tuple) and key[1] == model.TABLES["POLICER"] and entry == index:
            if key[2] == policing.FIELD_CIR:
                cir = data & 0xFFFFFF
            elif key[2] == policing.FIELD_CBS:
                depth = data & 0xFFFFFF
    allowed = cir * (last - first) / float(1 << policing.RATE_FRACTION)
    error = (green - allowed) / allowed * 100 if allowed else 100.0
    bound = depth + model.MAX_PACKET
    text = ("police_rate %d: %d green bytes in cycles %d to %d against %.0f at the CIR "
            "(%.3f Gb/s), %+.3f%%, bound %d bytes" % (
                index, green, first, last, allowed,
                cir / float(1 << policing.RATE_FRACTION) * 8 * CLOCK_HZ / 1e9, error, bound))
    return abs(green - allowed) <= bound, text


def measure_green_tail(evaluation, words):
    count = int(words[1])
    groups = evaluation.police_results[-count:]
    colors = [color for _, color, _, _ in groups]
    seen = [evaluation._seen_color(group) for group, _, _, _ in groups]
    passed = len(groups) == count and all(color == 0 for color in colors + seen)
    return passed, "the last %d policed packets are %s (model %s)" % (
        count, [policing.color_name(color) if color is not None else "missing"
                for color in seen], [policing.color_name(color) for color in colors])


def measure_least(evaluation, words):
    """A count of counters.txt that must reach a floor, so that a reset check had
    something to act on"""
    name, floor = words[1], int(words[2])
    value = evaluation.logs.counters.get(name.upper())
    passed = value is not None and value >= floor
    return passed, "%s %s, at least %d" % (name, "missing" if value is None else value, floor)


def host_cycles(evaluation, line):
    """First and last cycle of a host.txt line from host_log.txt, or None"""
    entry = (evaluation.logs.host_log or {}).get(line)
    return None if entry is None else (entry[1], entry[2])


def measure_window(evaluation, words):
    """window <line> <packet> <low> <high>: the host command of that line starts between
    low and high cycles after the packet's first beat"""
    line, packet, low, high = (int(word) for word in words[1:5])
    cycles = host_cycles(evaluation, line)
    arrivals = evaluation.logs.arrivals
    if cycles is None or packet >= len(arrivals):
        return False, "window: host line %d or packet %d not in the run" % (line, packet)
    offset = cycles[0] - arrivals[packet]
    return low <= offset <= high, "host line %d starts %d cycles after packet %d, within %d to %d" % (
        line, offset, packet, low, high)


def measure_last_before(evaluation, words):
    """last_before <line> <first> <last> <span>: the last first beat taken before host line
    line ended is one of packets first to last, and no more than span cycles before it"""
    line, first, last, span = (int(word) for word in words[1:5])
    cycles = host_cycles(evaluation, line)
    if cycles is None:
        return False, "last_before: host line %d not in the run" % line
    taken = [index for index, cycle in enumerate(evaluation.logs.arrivals) if cycle <= cycles[1]]
    if not taken:
        return False, "last_before: no first beat before host line %d ended" % line
    packet = taken[-1]
    age = cycles[1] - evaluation.logs.arrivals[packet]
    passed = first <= packet <= last and age <= span
    return passed, "last first beat before host line %d ended: packet %d, %d cycles before, " \
        "expected packet %d to %d within %d" % (line, packet, age, first, last, span)


def measure_closes(evaluation, words):
    """Copies that closed in the cycle after the copy before them, on another beam"""
    floor = int(words[1])
    lines = sorted(evaluation.logs.out, key=lambda line: line.last)
    count = sum(1 for before, after in zip(lines, lines[1:])
                if after.last == before.last + 1 and after.tdest != before.tdest)
    return count >= floor, "%d copies closed a cycle after another beam's copy, at least %d" % (
        count, floor)


def compare_counters(evaluation, counters):
    differences = []
    for name, (low, high) in evaluation.expected_counters.items():
        if name not in counters:
            differences.append("counters.txt has no %s" % name)
            continue
        value = counters[name]
        if not low <= value <= high:
            expected = str(low) if low == high else "%d to %d" % (low, high)
            differences.append("%s reads %d, expected %s" % (name, value, expected))
    return differences


def run_checks(evaluation, differences):
    count, failures = check_checksums(evaluation)
    if count:
        print("check: %d marked IPv4 copies left, %d checksum failures" % (count, len(failures)))
    differences += failures
    headroom = xoff_headroom(evaluation)
    for beam, (sent, rise) in sorted(headroom.items()):
        if sent > model.UNFINISHED_LIMIT:
            differences.append("beam %d sent up to %d bytes after its XOFF rose at cycle %d, "
                               "limit %d" % (beam, sent, rise, model.UNFINISHED_LIMIT))

    for number, words in evaluation.scenario.checks:
        try:
            measure = MEASUREMENTS.get(words[0])
            if measure is None and words[0] in shaping.CHECKS:
                passed, text = shaping.run_check(evaluation, words)
            elif measure is None:
                raise ValueError("unknown check '%s'" % words[0])
            else:
                passed, text = measure(evaluation, words, differences, headroom)
        except (ValueError, IndexError) as error:
            passed, text = False, "checks.txt line %d: %s" % (number, error)
        print("check: " + text)
        if not passed:
            differences.append(text)


def measure_static(evaluation, words):
    """static <beam>: the exact order of the beam is known"""
    beam = int(words[1])
    orders = [value for key, value in evaluation.static_orders.items() if key[1] == beam]
    passed = any(isinstance(value, list) and value for value in orders)
    reasons = [value for value in orders if not isinstance(value, list)]
    return passed, "static order of beam %d: %s" % (
        beam, "fixed" if passed else (reasons[0] if reasons else "no packets"))


def measure_most(evaluation, words):
    """most <counter> <value>: a count of counters.txt is at most the value"""
    name, limit = words[1], int(words[2])
    value = evaluation.logs.counters.get(name.upper())
    passed = value is not None and value <= limit
    return passed, "%s %s, at most %d" % (name, "missing" if value is None else value, limit)


def measure_ecn(evaluation, words):
    """ecn <n>: marked IPv4 copies left, each with the checksum that scapy computes"""
    count, failures = check_checksums(evaluation)
    passed = count >= int(words[1]) and not failures
    return passed, "ecn: %d marked IPv4 copies left, checksums recomputed by scapy, " \
        "at least %s needed" % (count, words[1])


def measure_headroom(evaluation, words, headroom):
    """headroom <beam> [<n>]: an XOFF episode of the beam saw traffic"""
    if len(words) > 2:
        return measure_beat_rises(evaluation, words)
    beam = int(words[1])
    sent, rise = headroom.get(beam, (0, None))
    return sent > 0, "headroom beam %d: at most %d bytes after XOFF%s" % (
        beam, sent, "" if rise is None else " (rise at cycle %d)" % rise)


def _plain(measure):
    return lambda evaluation, words, differences, headroom: measure(evaluation, words)


def _noted(text):
    return lambda evaluation, words, differences, headroom: (
        True, text % tuple(words[1:1 + text.count("%s")]))


# Measurements of checks.txt by their first word. Each takes the evaluation, the words,
# the list of differences and the XOFF headroom, and returns (passed, text).
MEASUREMENTS = {
    "rate": _plain(measure_rate),
    "shares": _plain(measure_shares),
    "rotation": _plain(measure_rotation),
    "static": _plain(measure_static),
    "most": _plain(measure_most),
    "closes": _plain(measure_closes),
    "window": _plain(measure_window),
    "last_before": _plain(measure_last_before),
    "least": _plain(measure_least),
    "wred": _plain(measure_wred),
    "ecn": _plain(measure_ecn),
    "phases": _plain(measure_phases),
    "police": _plain(measure_police),
    "police_rate": _plain(measure_police_rate),
    "green_tail": _plain(measure_green_tail),
    "headroom": lambda evaluation, words, differences, headroom:
        measure_headroom(evaluation, words, headroom),
    "stats": lambda evaluation, words, differences, headroom:
        stats.check(evaluation, words, differences),
    "irq_race": lambda evaluation, words, differences, headroom:
        integ.check_irq_race(evaluation, words, differences),
    "irq_read": lambda evaluation, words, differences, headroom:
        integ.check_irq_read(evaluation, words, differences),
    "fatal": lambda evaluation, words, differences, headroom:
        integ.check_fatal(evaluation, words, differences),
    "fatal_traffic": lambda evaluation, words, differences, headroom:
        integ.check_fatal_traffic(evaluation, words, differences),
    "errlog_words": lambda evaluation, words, differences, headroom:
        integ.check_errlog_words(evaluation, words, differences),
    "audit_held": lambda evaluation, words, differences, headroom:
        integ.check_audit_held(evaluation, words, differences),
    "abandoned": _noted("the packet in flight at host line %s is abandoned"),
    "kept": _noted("packet %s keeps its buffers"),
    "quarantine": _noted("quarantine of queue %s from packet %s"),
}


def main(argv):
    if len(argv) != 3:
        return usage()
    case_folder, run_folder = argv[1], argv[2]
    print("check: scenario %s, run %s" % (case_folder, run_folder))
    try:
        evaluation = model.evaluate(case_folder, run_folder)
    except (model.ScenarioError, OSError) as error:
        print("check: %s" % error)
        print("TEST FAILED")
        return 1

    # Summarize what the model expected and what came out
    lives = [life for life in evaluation.lives if life.arrival is not None]
    print("check: %d packets in, %d packets out, exact order on beams %s" % (
        len(lives), len(evaluation.lines),
        ", ".join(str(beam) for beam in sorted(evaluation.static_beams)) or "none"))
    if evaluation.timing_dependent:
        print("check: note: the admission of %d packets depends on timing and was taken from "
              "the output (first: packet %d)" % (len(evaluation.timing_dependent),
                                                 evaluation.timing_dependent[0]))
    for text in evaluation.notes[:SHOWN_DIFFERENCES]:
        print("check: note: " + text)

    differences = ["cycle %s: %s" % ("-" if problem.cycle is None else problem.cycle, problem.text)
                   for problem in sorted(evaluation.problems,
                                         key=lambda problem: (problem.cycle is not None,
                                                              problem.cycle or 0))]
    differences += compare_counters(evaluation, evaluation.logs.counters)
    run_checks(evaluation, differences)
    for name, (low, high) in sorted(evaluation.expected_counters.items()):
        value = evaluation.logs.counters.get(name, "-")
        expected = str(low) if low == high else "%d..%d" % (low, high)
        print("check: counter %-15s %10s  expected %s" % (name, value, expected))

    if differences:
        for text in differences[:SHOWN_DIFFERENCES]:
            print("check: difference: " + text)
        if len(differences) > SHOWN_DIFFERENCES:
            print("check: %d more differences" % (len(differences) - SHOWN_DIFFERENCES))
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
