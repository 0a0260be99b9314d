# Per-queue and per-beam statistics of the reference model

import collections
import os

import mtm_model as model

COUNTERS_PER_ENTRY = 26
ENQ_PKTS = 0
ENQ_BYTES = 1
SENT_PKTS = 2
SENT_BYTES = 3
MARKED = 4
DROP_BASE = 5
COLORS = 3


def drop_field(reason, color):
    """Counter of a drop reason (name or number) and a color, reason major"""
    if not isinstance(reason, int):
        reason = model.DROP_REASONS.index(reason)
    return DROP_BASE + COLORS * reason + color


def field_name(field):
    names = ["ENQ_PKTS", "ENQ_BYTES", "SENT_PKTS", "SENT_BYTES", "MARKED"]
    if field < DROP_BASE:
        return names[field]
    reason, color = divmod(field - DROP_BASE, COLORS)
    return "DROP_%s_%s" % (model.DROP_REASONS[reason], ("GREEN", "YELLOW", "RED")[color])


def outcome_fields(packet, outcome, linked):
    """Counter deltas of one copy of a packet for one outcome"""
    deltas = collections.Counter()
    if linked:
        deltas[ENQ_PKTS] += 1
        deltas[ENQ_BYTES] += packet.length
    if outcome == model.SENT:
        deltas[SENT_PKTS] += 1
        deltas[SENT_BYTES] += packet.length
    elif outcome in (model.ABORT, model.POISONED):
        deltas[drop_field("ERROR", packet.color)] += 1
    elif outcome.startswith("DROP_"):
        deltas[drop_field(outcome[5:], packet.color)] += 1
    return deltas


def expected_ranges(evaluation):
    """(low, high) of every counter of every queue and beam at the end of the run"""
    low = collections.defaultdict(lambda: [0] * COUNTERS_PER_ENTRY)
    high = collections.defaultdict(lambda: [0] * COUNTERS_PER_ENTRY)
    for life in evaluation.lives:
        if life.arrival is None or not life.counted or not life.final:
            continue
        packet = life.packet
        if any(outcome == model.META for outcome, _ in life.final):
            continue
        deltas = [outcome_fields(packet, outcome, linked) for outcome, linked in life.final]

        # A linked copy of a packet that WRED marked counts as marked
        for delta in deltas:
            if delta[ENQ_PKTS] and life.marked:
                delta[MARKED] += 1
        if life.marked is None:
            deltas += [collections.Counter(delta) for delta in deltas]
            for delta in deltas[len(deltas) // 2:]:
                if delta[ENQ_PKTS]:
                    delta[MARKED] += 1
        for key in (("queue", packet.queue), ("beam", packet.beam)):
            for field in range(COUNTERS_PER_ENTRY):
                values = [delta[field] for delta in deltas]
                low[key][field] += min(values)
                high[key][field] += max(values)
    return low, high


def read_stats(path):
    """Snapshots of stats.txt, in file order, keyed by (kind, index)"""
    snapshots = collections.defaultdict(list)
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 5 + COUNTERS_PER_ENTRY or words[2] not in ("queue", "beam"):
                raise model.ScenarioError("%s:%d: cannot parse the line" % (path, number))
            try:
                start, done, index, clear = (int(words[0]), int(words[1]), int(words[3]),
                                             int(words[4]))
                values = [int(word) for word in words[5:]]
            except ValueError:
                raise model.ScenarioError("%s:%d: cannot parse the line" % (path, number))
            snapshots[(words[2], index)].append((start, done, clear, values))
    return snapshots


def totals(entries):
    """Counts since the start: every clearing snapshot plus a last one that did not clear"""
    total = [0] * COUNTERS_PER_ENTRY
    for position, (_, _, clear, values) in enumerate(entries):
        if clear or position == len(entries) - 1:
            total = [a + b for a, b in zip(total, values)]
    return total


def check(evaluation, words, differences):
    """checks.txt line 'stats all' or 'stats queue <q> ...' or 'stats beam <b> ...'"""
    path = os.path.join(evaluation.logs.folder, "stats.txt")
    if not os.path.exists(path):
        differences.append("stats: %s is missing" % path)
        return False, "stats: no stats.txt"
    try:
        snapshots = read_stats(path)
    except model.ScenarioError as error:
        return False, "stats: %s" % error
    if words[1] == "all":
        keys = ([("queue", queue) for queue in range(model.QUEUES)]
                + [("beam", beam) for beam in range(model.BEAMS)])
    else:
        keys = [(words[1], int(index)) for index in words[2:]]
    low, high = expected_ranges(evaluation)
    found = {}
    compared = 0
    before = len(differences)
    for key in keys:
        if key not in snapshots:
            differences.append("stats: no snapshot of %s %d" % key)
            continue
        total = totals(snapshots[key])
        found[key] = total
        for field in range(COUNTERS_PER_ENTRY):
            compared += 1
            want_low, want_high = low[key][field], high[key][field]
            if not want_low <= total[field] <= want_high:
                want = str(want_low) if want_low == want_high else "%d to %d" % (want_low,
                                                                               want_high)
                differences.append("stats: %s %d %s reads %d, expected %s" % (
                    key[0], key[1], field_name(field), total[field], want))

    # Each beam counts exactly what its queues count
    for beam in range(model.BEAMS):
        queues = [("queue", beam << model.CLASS_BITS | cls) for cls in range(model.CLASSES)]
        if ("beam", beam) not in found or not all(queue in found for queue in queues):
            continue
        for field in range(COUNTERS_PER_ENTRY):
            summed = sum(found[queue][field] for queue in queues)
            if summed != found[("beam", beam)][field]:
                differences.append("stats: beam %d %s reads %d, its queues sum to %d" % (
                    beam, field_name(field), found[("beam", beam)][field], summed))

    # The queues together count what the global registers count
    if all(("queue", queue) in found for queue in range(model.QUEUES)):
        counters = evaluation.logs.counters
        pairs = [("ENQ_PKTS", [ENQ_PKTS]), ("SENT_PKTS", [SENT_PKTS]),
                 ("SENT_BYTES", [SENT_BYTES])]
        for number, reason in enumerate(model.DROP_REASONS):
            pairs.append(("DROP_" + reason, [drop_field(number, color) for color in
                                             range(COLORS)]))
        for name, fields in pairs:
            summed = sum(found[("queue", queue)][field] for queue in range(model.QUEUES)
                         for field in fields)
            if name in counters and counters[name] != summed:
                differences.append("stats: %s reads %d, the queue counters sum to %d" % (
                    name, counters[name], summed))
    failed = len(differences) - before
    return failed == 0, "stats: %d counters of %d entries compared, %d differences" % (
        compared, len(found), failed)
