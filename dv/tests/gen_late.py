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


def proportional(case, rates, cycles):
    """Packets of every queue in order of their place in a steady grant at its rate"""
    events = []
    for queue, rate in rates.items():
        queued = 0
        count = 0
        while queued < rate * cycles or count < LEAST_COPIES:
            length = case.rng.randint(*SIZES)
            events.append((queued / rate, queue, length))
            queued += length
            count += 1
    events.sort()
    for _, queue, length in events:
        case.packet(queue, length, idle=0)
    return len(events)


def late_queues(name, seed):
    case = LateCase(name, "", seed)
    queues = [queue_of(beam, cls) for beam in range(model.BEAMS) for cls in (0, 1)]
    rates = dict((queue, case.rng.uniform(RATE_LOW, RATE_HIGH)) for queue in sorted(queues))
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
    for queue, rate in rates.items():
        case.ind("WRITE", "SHAPE_QUEUE", "RATE", queue, queue_rate_field(rate))
        case.ind("WRITE", "SHAPE_QUEUE", "DEPTH", queue, DEPTH)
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


BUILDERS = [late_queues_a, late_queues_b, late_queues_c]


def main():
    return gen_shape.scenario_main("gen_late", "Write the queue lateness scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
