# Integrity and interrupt rules of the reference model

import os

import mtm_model as model


def apply(evaluation):
    """Outcomes of the copies of a quarantined queue, from checks.txt lines
    'quarantine <queue> <first packet> <first may be sent> <release> <settled>'.
    The quarantine lasts until the next soft reset."""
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
    rises = [trial[3] - trial[2] for trial in trials]
    text += (", irq rises %d cycles after the clear in the last set trial and %d in the first "
             "clear one" % (rises[last_one], rises[first_zero]))
    if rises[first_zero] != rises[last_one] - 1:
        return False, text + ", so the two trials are not one cycle apart at the event"
    return True, text
