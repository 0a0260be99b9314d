#!/usr/bin/env python3
# Queue lateness scenarios with many queues waiting

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, queue_of, model  # noqa: E402
from gen_rate import queue_rate_field  # noqa: E402

RATE_LOW = 0.031
RATE_HIGH = 0.0625
DEPTH = 356
SIZES = (64, 256)

# Cycles of each queue's rate that are queued behind XOFF. The rate fit starts once the
# full buckets of the release are spent, and needs 20 copies in the middle 80% of what
# is left, which 100,000 cycles at the lowest rate do not give.
BACKLOG_CYCLES = 150000
LEAST_COPIES = 32

# Cycles after the release by which every bucket has spent its depth and the copies
# they paid for have left
SPENT_CYCLES = 5000

# Read latency of the memory and the write latency left at its default
READ_LATENCY = 20
WRITE_LATENCY = 32


class LateCase(ShapeCase):
    TOOL = "gen_late.py"


def proportional(case, rates, cycles, least=LEAST_COPIES):
    """Packets of every queue in order of their place in a steady grant at its rate"""
    events = []
    for queue, rate in rates.items():
        queued = 0
        count = 0
        while queued < rate * cycles or count < least:
            length = case.rng.randint(*SIZES)
            events.append((queued / rate, queue, length))
            queued += length
            count += 1
    events.sort()
    for _, queue, length in events:
        case.packet(queue, length, idle=0)
    return len(events)


def strict_rates(case):
    """A rate drawn for each class 0 and 1 queue"""
    queues = [queue_of(beam, cls) for beam in range(model.BEAMS) for cls in (0, 1)]
    return dict((queue, case.rng.uniform(RATE_LOW, RATE_HIGH)) for queue in sorted(queues))


def write_rates(case, rates):
    for queue, rate in rates.items():
        case.ind("WRITE", "SHAPE_QUEUE", "RATE", queue, queue_rate_field(rate))
        case.ind("WRITE", "SHAPE_QUEUE", "DEPTH", queue, DEPTH)


def late_queues(name, seed):
    case = LateCase(name, "", seed)
    rates = strict_rates(case)
    fastest = max(rates, key=rates.get)
    case.title = (
        "The 64 class 0 and 1 queues, each with RATE drawn from %g to %g bytes a cycle "
        "(queue %d fastest at %.4f) and DEPTH %d bytes, so that every queue waits for "
        "tokens. %s cycles of each rate in packets of %d to %d bytes are queued behind "
        "XOFF in proportion to the rates and released, so that the run crosses several "
        "full passes of the shaper. Reads are answered %d cycles after AR without stalls. "
        "Every copy that waited leaves within the lateness bound for 64 waiting queues "
        "and the output's own jitter of a steady grant, and every queue keeps its rate "
        "within 0.5%%." % (RATE_LOW, RATE_HIGH, fastest, rates[fastest], DEPTH,
                           format(BACKLOG_CYCLES, ","), SIZES[0], SIZES[1], READ_LATENCY))
    case.cmd("mem_latency", READ_LATENCY, WRITE_LATENCY)

    # Set the queue rates and depths
    write_rates(case, rates)
    case.commit()
    case.xoff(gen_shape.mask_of(range(model.BEAMS)))
    case.start()

    # Queue the backlog, then release every beam at once
    proportional(case, rates, BACKLOG_CYCLES)
    case.release()
    release = "xoff%d" % (case.xoff_lines - 1)
    case.finish()
    case.check("queuelate", *sorted(rates), "from", release)
    for queue in sorted(rates):
        case.check("queuerate", queue, "0.5", "steady", "from", release, SPENT_CYCLES)
    return case


def late_queues_a():
    return late_queues("late_queues_a", 301)


def late_queues_b():
    return late_queues("late_queues_b", 302)


def late_queues_c():
    return late_queues("late_queues_c", 303)


# Commits under a flood of one-beat packets to one beam in the PIR tier, while every
# other beam is in the CIR tier with full rates. The spans are kept short enough for the
# scenario to stay below the size limit, with the 20 copies per queue that the check needs.
FLOOD_BACKLOG_CYCLES = 75000
FLOOD_LEAST_COPIES = 22
FLOOD_CYCLES = 80000
FLOOD_LENGTH = 16
FLOOD_PIRS = (15.0, 15.5)
FLOOD_WRITE_LATENCY = 4
FULL_DEPTH = 16384

# A bank copy under traffic takes about 2,000 cycles, so this many rounds of commits
# last about as long as the flood
COMMIT_ROUNDS = 40


def late_flood(name, seed, commits):
    case = LateCase(name, "", seed)
    rates = strict_rates(case)
    flood = case.rng.randrange(model.BEAMS)
    case.title = (
        "The 64 class 0 and 1 queues, each with RATE drawn from %g to %g bytes a cycle and "
        "DEPTH %d bytes. Beam %d is the flood beam, and every other beam has a CIR and a PIR "
        "of 2^24-1 and a CBS and a PBS of %s bytes. %s cycles of each rate in packets of %d "
        "to %d bytes are queued behind XOFF in proportion to the rates and released. From "
        "the release, %d-byte packets to classes 2 to 7 of beam %d in turn arrive one every "
        "6 cycles for %s cycles%s. Reads are answered %d cycles after AR and writes %d cycles "
        "after the last W beat, without stalls. Every copy that waited for tokens leaves "
        "within the lateness bound for 64 waiting queues and the output's own jitter of a "
        "steady grant."
        % (RATE_LOW, RATE_HIGH, DEPTH, flood, format(FULL_DEPTH, ","),
           format(FLOOD_BACKLOG_CYCLES, ","),
           SIZES[0], SIZES[1], FLOOD_LENGTH, flood, format(FLOOD_CYCLES, ","),
           ", while %d rounds write the flood beam's PIR to %.1f and %.1f bytes a cycle "
           "in turn, write COMMIT and poll until its bit 0 reads 0"
           % ((COMMIT_ROUNDS,) + FLOOD_PIRS) if commits else ", with no COMMIT",
           READ_LATENCY, FLOOD_WRITE_LATENCY))
    case.cmd("mem_latency", READ_LATENCY, FLOOD_WRITE_LATENCY)

    # Set the queue rates and the beams outside the flood
    write_rates(case, rates)
    for beam in range(model.BEAMS):
        if beam != flood:
            for field, value in (("CIR", gen_shape.FULL_RATE), ("PIR", gen_shape.FULL_RATE),
                                 ("CBS", FULL_DEPTH), ("PBS", FULL_DEPTH)):
                case.ind("WRITE", "SHAPE_BEAM", field, beam, value)
    case.commit()
    case.xoff(gen_shape.mask_of(range(model.BEAMS)))
    case.start()

    # Queue the backlog, then release every beam and start the flood in the same cycle
    proportional(case, rates, FLOOD_BACKLOG_CYCLES, FLOOD_LEAST_COPIES)
    begin = case.release()
    release = "xoff%d" % (case.xoff_lines - 1)
    case.pause(begin)
    flood_queues = [queue_of(flood, cls) for cls in range(2, model.CLASSES)]
    for number in range(FLOOD_CYCLES // 6):
        case.packet(flood_queues[number % len(flood_queues)], FLOOD_LENGTH, idle=0)

    # Commit the flood beam's PIR round after round, each as soon as the copy is done
    if commits:
        for round_number in range(COMMIT_ROUNDS):
            case.ind("WRITE", "SHAPE_BEAM", "PIR", flood,
                     queue_rate_field(FLOOD_PIRS[round_number % 2]))
            case.wr(gen_shape.COMMIT, 1)
            case.cmd("poll", "%03x" % gen_shape.COMMIT, "1", "0")
    case.finish()
    case.check("queuelate", *sorted(rates), "beside", *flood_queues, "from", release)
    return case


def late_flood_commits():
    return late_flood("late_flood_commits", 304, True)


def late_flood_steady():
    return late_flood("late_flood_steady", 304, False)


BUILDERS = [late_queues_a, late_queues_b, late_queues_c, late_flood_commits,
            late_flood_steady]


def main():
    return gen_shape.scenario_main("gen_late", "Write the queue lateness scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
