# Integrity and interrupt rules of the reference model

import os
import re

import mtm_model as model

# META_ERROR is set 3 cycles after the first beat and a clear acts in the cycle after its
# handshake, so a clear taken 2 cycles after the first beat meets the event.
SAME_CYCLE_OFFSET = 2

# An event or a clear in cycle c acts on the register at the end of that cycle, which is
# how a clear and an event can meet in one cycle. The bit set in cycle h + 3 is therefore
# held from h + 4, and a read returns what the register holds in the cycle after its AR
# handshake, so the first read that sees it is taken 3 cycles after the first beat.
FIRST_SET_READ_OFFSET = 3


def apply(evaluation):
    """Outcomes of the copies of a quarantined queue, from checks.txt lines
    'quarantine <queue> <first packet> <first may be sent> <release> <settled>'.
    The quarantine lasts until the next soft reset."""
    apply_abandoned(evaluation)
    for number, words in evaluation.scenario.checks:
        if words[0] != "quarantine":
            continue
        try:
            queue, first, may_send, release, settled = (int(word) for word in words[1:6])
        except (ValueError, IndexError):
            evaluation.problem(None, "checks.txt line %d: cannot parse '%s'"
                               % (number, " ".join(words)))
            continue
        for life in evaluation.queue_lives.get(queue, []):
            packet = life.packet
            if packet.number < first or life.arrival is None or not life.counted:
                continue
            if model.metadata_error(packet) is not None or not life.admitted:
                continue
            if any(end < life.arrival and start > release
                   for start, end in evaluation.soft_resets):
                continue
            reset = life.soft_reset is not None
            held = model.LOST if reset else model.HELD
            if life.last_vis is not None and life.last_vis < release:
                # Queued behind the bad word: held until a soft reset. The copy that meets
                # it is aborted or dropped with reason error and keeps its buffers.
                if packet.number == first:
                    life.replace("DROP_ERROR" if reset else model.POISONED, True,
                                 "met the uncorrectable word")
                    life.add(held, True, "quarantined before it was read")
                    life.bad_word = True
                    if may_send:
                        life.add(model.SENT, True, "read before the bad word was met")
                else:
                    # The flag is set a few cycles after the word is met, and copies chosen
                    # before then are sent, so a copy queued behind the bad one may leave.
                    life.replace(held, True, "queued in a quarantined queue")
                    life.add(model.SENT, True, "chosen before the quarantine")
            elif life.arrival >= settled:
                life.replace("DROP_ERROR", False, "arrival to a quarantined queue")
            else:
                evaluation.problem(life.arrival, "%s arrives while queue %d may be quarantined"
                                   % (packet.describe(), queue))


def apply_abandoned(evaluation):
    """A packet that waits for buffers after FATAL is abandoned by the next soft reset and
    counted once per copy as a drop with reason error ('abandoned <line>'). It is the last
    packet whose first beat was taken before the poll on that line of host.txt saw FATAL."""
    for number, words in evaluation.scenario.checks:
        if words[0] != "abandoned":
            continue
        entry = (evaluation.logs.host_log or {}).get(int(words[1]))
        arrivals = evaluation.logs.arrivals
        taken = [index for index, cycle in enumerate(arrivals)
                 if entry is not None and cycle <= entry[2]]
        if not taken:
            evaluation.problem(None, "checks.txt line %d: no packet before host line %s"
                               % (number, words[1]))
            continue
        for life in evaluation.copies_of[taken[-1]]:
            life.replace("DROP_ERROR", False, "abandoned by the soft reset after FATAL")


def check_irq_race(evaluation, words, differences):
    """checks.txt line 'irq_race': a clear swept across an event in one-cycle steps"""
    path = os.path.join(evaluation.logs.folder, "irq_race.txt")
    if not os.path.exists(path):
        return False, "irq_race: %s is missing" % path
    trials = []
    for number, fields in model.read_numbers(path, 5):
        try:
            trials.append(tuple(int(word) for word in fields[:5]))
        except ValueError:
            return False, "irq_race: %s:%d cannot be parsed" % (path, number)
    if not trials:
        return False, "irq_race: no trials"

    # Offsets are counted from the first beat of the packet that raises the event
    trials.sort(key=lambda trial: trial[2] - trial[1])
    bits = [trial[4] for trial in trials]
    offsets = [trial[2] - trial[1] for trial in trials]
    text = "irq_race: %d trials, clear at %d to %d cycles after the first beat, bits %s" % (
        len(trials), offsets[0], offsets[-1], "".join(str(bit) for bit in bits))
    if 1 not in bits or 0 not in bits:
        return False, text + ", the sweep does not cross the event"
    last_one = max(position for position, bit in enumerate(bits) if bit)
    first_zero = min(position for position, bit in enumerate(bits) if not bit)
    if first_zero < last_one and offsets[first_zero] != offsets[last_one]:
        return False, text + ", a clear lost an event that came later"

    # Look for the trial whose clear met the event in its own cycle. Every trial has an
    # event, so irq rises in each, also where a later clear removed the bit. A clear that
    # won in the event's cycle leaves a trial with no rise at all.
    missing = [offsets[position] for position, trial in enumerate(trials) if trial[3] < 0]
    if missing:
        return False, text + ", no irq rise in the trials at offsets %s" % missing
    crossing = offsets[first_zero] - offsets[last_one]
    if crossing != 1:
        return False, text + (", the last set bit and the first clear one are %d cycles apart, "
                              "so the sweep may have missed the event's cycle" % crossing)
    if (offsets[last_one], offsets[first_zero]) != (SAME_CYCLE_OFFSET, SAME_CYCLE_OFFSET + 1):
        return False, text + (", the last set bit is at offset %d and the first clear one at %d, "
                              "expected %d and %d" % (offsets[last_one], offsets[first_zero],
                                                      SAME_CYCLE_OFFSET, SAME_CYCLE_OFFSET + 1))
    rises = [trial[3] - trial[2] for trial in trials]
    text += (", irq rises %d cycles after the clear in the last set trial and %d in the first "
             "clear one" % (rises[last_one], rises[first_zero]))
    if rises[first_zero] != rises[last_one] - 1:
        return False, text + ", so the two trials are not one cycle apart at the event"
    return True, text


def check_irq_read(evaluation, words, differences):
    """checks.txt line 'irq_read': reads of IRQ_STATUS swept across an event (DR-22)"""
    path = os.path.join(evaluation.logs.folder, "irq_read.txt")
    if not os.path.exists(path):
        return False, "irq_read: %s is missing" % path
    trials = []
    for number, fields in model.read_numbers(path, 4):
        try:
            trials.append(tuple(int(word) for word in fields[:4]))
        except ValueError:
            return False, "irq_read: %s:%d cannot be parsed" % (path, number)
    if not trials:
        return False, "irq_read: no trials"

    # Offsets are counted from the first beat of the packet that raises the event
    trials.sort(key=lambda trial: trial[2] - trial[1])
    offsets = [trial[2] - trial[1] for trial in trials]
    bits = [trial[3] for trial in trials]
    text = "irq_read: %d reads at %d to %d cycles after the first beat, bits %s" % (
        len(trials), offsets[0], offsets[-1], "".join(str(bit) for bit in bits))
    early = [offset for offset, bit in zip(offsets, bits)
             if bit != (offset >= FIRST_SET_READ_OFFSET)]
    if early:
        return False, text + (", reads at offsets %s disagree with the first set read at "
                              "offset %d" % (sorted(set(early)), FIRST_SET_READ_OFFSET))
    for wanted in (FIRST_SET_READ_OFFSET - 1, FIRST_SET_READ_OFFSET):
        if wanted not in offsets:
            return False, text + ", no read at offset %d, so the sweep misses the event" % wanted
    return True, text


def read_errlog(folder):
    """Entries of errlog.txt as (cycle, RAM, kind, word)"""
    path = os.path.join(folder, "errlog.txt")
    entries = []
    if not os.path.exists(path):
        return None
    for number, fields in model.read_numbers(path, 2):
        try:
            cycle, word = int(fields[0]), int(fields[1], 16)
        except ValueError:
            raise ValueError("%s:%d cannot be parsed" % (path, number))
        entries.append((cycle, word >> 28 & 3, word >> 24 & 3, word & 0xFFFF))
    return entries


def check_fatal(evaluation, words, differences):
    """checks.txt line 'fatal <n>': soft reset n breaks the buffer list as it threads it"""
    index = int(words[1]) - 1
    softs = evaluation.soft_resets
    if len(softs) < index + 2:
        return False, "fatal: %d soft resets, the scenario needs %d" % (len(softs), index + 2)
    done, recovery = softs[index][1], softs[index + 1]
    arrivals = evaluation.logs.arrivals
    text = "fatal: set by the soft reset done at cycle %d, until the soft reset written at %d" % (
        done, recovery[0])

    # No first beat while FATAL is set, and packets were waiting for the recovery
    taken = [cycle for cycle in arrivals if done <= cycle <= recovery[0]]
    if taken:
        return False, text + ", first beats taken at cycles %s" % taken[:5]
    # The testbench sees RESETTING clear up to 16 cycles late, so a waiting packet can
    # enter shortly before the done cycle of resets.txt.
    waiting = [cycle for cycle in arrivals if recovery[0] < cycle < recovery[1] + 100]
    if not waiting:
        return False, text + ", no packet waited for the recovery, so the input was not tested"
    text += ", the first waiting packet taken at cycle %d, the recovery seen done at %d" % (
        waiting[0], recovery[1])

    # The fatal entry, the audit mismatch and the scrub's report of word 0, in this order
    entries = read_errlog(evaluation.logs.folder)
    if entries is None:
        return False, text + ", errlog.txt is missing"
    found = [(ram, kind, word) for _, ram, kind, word in entries]
    wanted = [(0, 2, 0), (3, 3, 0), (0, 1, 0)]
    if found[:3] != wanted:
        return False, text + ", the log begins with %s, expected %s" % (found[:3], wanted)
    return True, text + ", log %s" % found[:3]


def check_errlog_words(evaluation, words, differences):
    """checks.txt line 'errlog_words <RAM> <kind> <n> ...': the log read back holds entries
    of each RAM and kind for exactly n distinct words, and nothing else"""
    wanted = {}
    for position in range(1, len(words) - 2, 3):
        ram, kind, count = (int(word) for word in words[position:position + 3])
        wanted[(ram, kind)] = count
    entries = read_errlog(evaluation.logs.folder)
    if entries is None:
        return False, "errlog_words: errlog.txt is missing"
    found = dict((pair, set()) for pair in wanted)
    others = []
    for _, ram, kind, word in entries:
        if (ram, kind) in found:
            found[(ram, kind)].add(word)
        else:
            others.append((ram, kind, word))
    parts = ["%d of RAM %d kind %d (%d expected)" % (len(found[pair]), pair[0], pair[1],
                                                    wanted[pair]) for pair in sorted(wanted)]
    text = "errlog_words: %d entries, words %s" % (len(entries), ", ".join(parts))
    if others:
        return False, text + ", other entries %s" % others[:5]
    return all(len(found[pair]) == wanted[pair] for pair in wanted), text


AUDIT_REPORT = re.compile(r"audit: AUDIT_STATUS 0x([0-9a-fA-F]{8}) AUDIT_HELD (\d+)")


def quarantined_held(evaluation):
    """Buffers that the copies kept in quarantined queues hold, from the quarantine lines
    (every copy queued before the release that did not leave whole), and those of the
    packets on 'kept' lines"""
    held = {}
    for _, words in evaluation.scenario.checks:
        if words[0] == "kept":
            # A decrement met this packet's bad record, which is left in place
            packet = evaluation.scenario.packets[int(words[1])]
            held[packet.number] = packet.buffers
            continue
        if words[0] != "quarantine":
            continue
        queue, first, _, release = (int(word) for word in words[1:5])
        for life in evaluation.queue_lives.get(queue, []):
            packet = life.packet
            if packet.number < first or life.arrival is None or not life.admitted:
                continue
            if life.last_vis is None or life.last_vis >= release:
                continue
            if life.line is not None and not life.line.error:
                continue
            held[packet.number] = packet.buffers
    return sum(held.values()), len(held)


def check_audit_held(evaluation, words, differences):
    """checks.txt line 'audit_held <n>': the n-th audit report of the run holds exactly the
    buffers of the quarantined copies, and its free count plus AUDIT_HELD is the total"""
    index = int(words[1])
    path = os.path.join(evaluation.logs.folder, "sim.log")
    if not os.path.exists(path):
        return False, "audit_held: %s is missing" % path
    with open(path) as handle:
        reports = AUDIT_REPORT.findall(handle.read())
    if len(reports) < index:
        return False, "audit_held: %d audit reports in sim.log, the check needs %d" % (
            len(reports), index)
    status, held = int(reports[index - 1][0], 16), int(reports[index - 1][1])
    free = status & 0xFFFF
    expected, copies = quarantined_held(evaluation)
    text = ("audit_held: audit %d counts %d free and %d held, the model keeps %d buffers of "
            "%d quarantined copies" % (index, free, held, expected, copies))
    if not copies:
        return False, text + ", so there is nothing to measure"
    if free + held != model.BUFFERS:
        return False, text + ", which add up to %d, not %d" % (free + held, model.BUFFERS)
    return held == expected, text


def check_fatal_traffic(evaluation, words, differences):
    """checks.txt line 'fatal_traffic <host line>': the poll on that line of host.txt saw
    FATAL under traffic. From then to the next soft reset no first beat is taken, every
    admitted packet taken before it leaves whole before that reset, and the packets that
    waited are taken once it ends."""
    line = int(words[1])
    host_log = evaluation.logs.host_log or {}
    if line not in host_log:
        return False, "fatal_traffic: host.txt line %d is not in host_log.txt" % line
    seen = host_log[line][2]
    later = [reset for reset in evaluation.soft_resets if reset[0] > seen]
    if not later:
        return False, "fatal_traffic: no soft reset after FATAL was seen at cycle %d" % seen
    recovery = later[0]
    arrivals = evaluation.logs.arrivals
    text = "fatal_traffic: FATAL seen at cycle %d, soft reset written at %d" % (seen,
                                                                             recovery[0])
    taken = [cycle for cycle in arrivals if seen <= cycle <= recovery[0]]
    if taken:
        return False, text + ", first beats taken at cycles %s" % taken[:5]

    # Copies queued before FATAL are sent as usual
    before = [life for life in evaluation.lives if life.arrival is not None
              and life.arrival < seen and life.admitted is True]
    stuck = [life.packet.number for life in before
             if life.line is None or life.line.error or life.line.last >= recovery[0]]
    if stuck:
        return False, text + ", %d admitted packets taken before it did not leave whole " \
            "before the reset (first: packet %d)" % (len(stuck), stuck[0])
    text += ", %d admitted packets taken before it left whole" % len(before)

    waiting = [cycle for cycle in arrivals if recovery[0] < cycle < recovery[1] + 100]
    if not waiting:
        return False, text + ", no packet waited for the recovery, so the input was not tested"
    return True, text + ", the first waiting packet taken at cycle %d" % waiting[0]
