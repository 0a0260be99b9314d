#!/usr/bin/env python3
# Beam order scenarios around the last pop of a strict class

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, queue_of, memory, model  # noqa: E402
from gen_sched_order import LINK_DEPTH, DRR_CLASSES, hold  # noqa: E402

SMALL_PACKET = 64

# Bytes a cycle offered under service, below what the writes carry with 10% of beats
# stalled, so that the model places every arrival within a few cycles
INPUT_LIMIT = 10.0


class RaceCase(ShapeCase):
    TOOL = "gen_strict_race.py"


def race_case(name, title, seed, weights, stalls=True):
    """PIR beams on a shallow link bucket at the reset rate, not committed yet. Without
    stalls the memory answers in a fixed time, so that the arrival gaps of the input
    reach the scheduler unchanged."""
    case = RaceCase(name, title, seed)
    if stalls:
        memory(case)
    else:
        case.cmd("mem_latency", 96, 96)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.link(depth=LINK_DEPTH)
    return case


def beats(length):
    return model.ceil_div(length, model.BEAT_BYTES)


def drawn(rng, sizes):
    return rng.randint(*sizes)


def mean(sizes):
    return (sizes[0] + sizes[1]) / 2


def preload(case, flows):
    """Back-to-back packets of (queue, count, sizes) flows, interleaved"""
    lists = [(queue, [drawn(case.rng, sizes) for _ in range(count)])
             for queue, count, sizes in flows]
    for position in range(max(len(lengths) for _, lengths in lists)):
        for queue, lengths in lists:
            if position < len(lengths):
                case.packet(queue, lengths[position], idle=0)


class Background:
    """Packets of weighted flows drawn one at a time, (queue, share, sizes) each"""

    def __init__(self, rng, flows):
        self.rng = rng
        self.flows = flows
        self.total = sum(share for _, share, _ in flows)

    def draw(self):
        point = self.rng.uniform(0, self.total)
        for queue, share, sizes in self.flows:
            point -= share
            if point <= 0:
                break
        return queue, drawn(self.rng, sizes)


def next_start(case):
    return max(case.clock + 1, case.last_start + 6)


def pair(case, background, queue, first, second, gap):
    """One packet, then a second to the same queue whose last beat comes gap cycles after
    the first one's, with background packets in between where they fit. False when the
    gap is too short for the second packet."""
    case.packet(queue, first, idle=0)
    end = case.clock
    target = end + gap - beats(second) + 1
    if target < next_start(case):
        return False
    while True:
        other, length = background.draw()
        start = next_start(case)
        if start + beats(length) + 6 > target:
            break
        case.packet(other, length, idle=0)
    case.packet(queue, second, idle=target - case.clock - 1)
    return True


def feed(case, begin, events):
    """Packets of (cycle, queue, length) events, each cycle counted from begin"""
    for cycle, queue, length in sorted(events):
        case.packet(queue, length, idle=max(0, begin + cycle - case.clock - 1))


# Last known class 0 packet chosen, the next one a few cycles behind it

RACE_TARGET = 5


def strict_race(name, seed, weights, sizes, others, rounds, title):
    """Beam 5 keeps class 1 and class 3 backlogged while pairs of class 0 packets arrive,
    the second a swept gap after the first"""
    target = RACE_TARGET
    case = race_case(name, title, seed, weights, stalls=False)
    hold(case, weights)
    strict, middle, drr = sizes
    flows = [(queue_of(target, 1), 60, middle), (queue_of(target, 3), 40, drr)]
    flows += [(queue_of(beam, cls), 30, others) for beam in weights if beam != target
              for cls in (2, 4)]
    preload(case, flows)
    case.pause(case.release() + 300)

    # Share the background by packets per turn, so that every beam stays backlogged
    shares = [(queue_of(target, 1), 0.8 * weights[target] / mean(middle), middle),
              (queue_of(target, 3), 0.2 * weights[target] / mean(drr), drr)]
    shares += [(queue_of(beam, cls), weights[beam] / mean(others) / 2, others)
               for beam in weights if beam != target for cls in (2, 4)]
    background = Background(case.rng, shares)

    # Sweep the gap between the last beats of the pair one cycle at a time
    for gap in list(range(6, 47)) * rounds:
        if not pair(case, background, queue_of(target, 0), drawn(case.rng, strict),
                    drawn(case.rng, strict), gap):
            continue
        for _ in range(case.rng.randint(8, 16)):
            case.packet(*background.draw(), idle=0)
    case.finish()
    case.check("wdrr", *weights)
    return case


def strict_race_64():
    weights = {5: 3000, 6: 300, 9: 500, 14: 200}
    return strict_race(
        "strict_race_64", 501, weights, ((64, 64),) * 3, (64, 64), 2,
        "Beams 5, 6, 9 and 14 in the PIR tier with weights of 3,000, 300, 500 and 200 "
        "bytes and a CIR of 0, on a link bucket of 4,096 bytes at the reset rate, with "
        "64-byte packets offered every 6 cycles and the memory answering in 96 cycles "
        "without stalls. Beam 5 keeps its class 1 and class 3 queues backlogged, and 82 "
        "pairs of class 0 packets arrive, the second with its last beat 6 to 46 cycles "
        "after the first's, so that it becomes visible before, at and after the "
        "decision that takes the first and the answer to its pop. The class 0 packets "
        "leave ahead of class 1 once visible, and the copies leave in the exact weighted "
        "DRR order.")


def strict_race_mixed():
    weights = {5: 6000, 6: 1200, 9: 2000, 14: 800}
    return strict_race(
        "strict_race_mixed", 502, weights, ((97, 256), (65, 96), (64, 64)), (64, 1500), 3,
        "The beams and link bucket of strict_race_64 with weights of 6,000, 1,200, 2,000 "
        "and 800 bytes. Beams 6, 9 and 14 send DRR packets of 64 to 1,500 bytes. Beam 5 "
        "sends class 0 packets of 97 to 256 bytes in pairs with the gaps swept three "
        "times, class 1 "
        "packets of 65 to 96 bytes and class 3 packets of 64 bytes, so that a wrong "
        "candidate length of beam 5 changes the weighted DRR order.")


# Strict classes that empty while the other strict class arrives

def strict_race_classes():
    weights = {10: 2500, 11: 1800, 12: 900, 13: 1400}
    case = race_case(
        "strict_race_classes", "Beams 10 to 13 in the PIR tier with weights of 2,500, "
        "1,800, 900 and 1,400 bytes on a link bucket of 4,096 bytes, the memory answering "
        "after 1 us and stalling 10% of beats. Beam 10's class 1 queue gets one packet at "
        "a time while class 0 packets arrive at random times, and beam 11's class 0 queue "
        "gets one packet at a time while its class 1 queue stays backlogged. Both keep "
        "DRR queues backlogged with 64-byte packets, class 1 packets are 65 to 128 bytes "
        "and class 0 packets 129 to 256 bytes, and beams 12 and 13 send DRR packets of "
        "64 to 1,500 bytes. The copies leave in the exact weighted DRR order.",
        503, weights)
    hold(case, weights)
    class0, class1, drr, others = (129, 256), (65, 128), (64, 64), (64, 1500)
    flows = [(queue_of(beam, cls), 40, drr) for beam in (10, 11) for cls in (2, 3)]
    flows += [(queue_of(11, 1), 40, class1)]
    flows += [(queue_of(beam, cls), 15, others) for beam in (12, 13) for cls in (2, 5)]
    preload(case, flows)
    begin = case.release()

    # Strict arrivals at random cycles, with backlog feeds at a steady pace
    span = 24000
    events = []
    clock = 0
    while clock < span:
        clock += case.rng.randint(40, 160)
        events.append((clock, queue_of(10, 1), drawn(case.rng, class1)))
        events.append((clock + case.rng.randint(-20, 40), queue_of(10, 0),
                       drawn(case.rng, class0)))
    clock = 0
    while clock < span:
        clock += case.rng.randint(60, 200)
        events.append((clock, queue_of(11, 0), drawn(case.rng, class0)))
    for queue, step, sizes in ((queue_of(10, 2), 90, drr), (queue_of(10, 3), 90, drr),
                               (queue_of(11, 1), 70, class1), (queue_of(11, 2), 110, drr),
                               (queue_of(12, 2), 900, others), (queue_of(13, 5), 700, others)):
        clock = case.rng.randint(0, step)
        while clock < span:
            events.append((clock, queue, drawn(case.rng, sizes)))
            clock += step
    feed(case, begin, [(max(0, cycle), queue, length) for cycle, queue, length in events])
    case.finish()
    case.check("wdrr", *weights)
    return case


# One strict packet in flight at a time

SINGLE_WEIGHTS = {16: 2000, 17: 700, 18: 1300, 19: 400}


def single(name, seed):
    weights = SINGLE_WEIGHTS
    case = race_case(
        name, "Beams 16 to 19 in the PIR tier with weights of 2,000, 700, 1,300 and 400 "
        "bytes on a link bucket of 4,096 bytes, the memory answering after 1 us and "
        "stalling 10% of beats. Every beam keeps two DRR queues backlogged with packets "
        "of 64 to 128 bytes, and its strict class (class 0 for beams 16 and 18, class 1 "
        "for beams 17 and 19) gets one packet of 129 to 256 bytes at a time, 40 to 200 "
        "cycles apart, so that the class runs empty after most packets and its pop is "
        "often unanswered when the next one arrives. A beam keeps its deficit and turn "
        "through every such pop, and the copies leave in the exact weighted DRR order.",
        seed, weights)
    hold(case, weights)
    strict_sizes, drr = (129, 256), (64, 128)
    preload(case, [(queue_of(beam, cls), 80, drr) for beam in weights for cls in (2, 6)])
    begin = case.release()
    span = 12000
    events = []
    for beam in weights:
        cls = 0 if beam in (16, 18) else 1
        clock = case.rng.randint(0, 100)
        while clock < span:
            events.append((clock, queue_of(beam, cls), drawn(case.rng, strict_sizes)))
            clock += case.rng.randint(40, 200)
        for drr_class in (2, 6):
            clock = case.rng.randint(0, 100)
            step = int(48 * sum(weights.values()) / weights[beam])
            while clock < span:
                events.append((clock, queue_of(beam, drr_class), drawn(case.rng, drr)))
                clock += step
    feed(case, begin, events)
    case.finish()
    case.check("wdrr", *weights)
    return case


def strict_race_single():
    return single("strict_race_single", 504)


def strict_race_single_2():
    return single("strict_race_single_2", 505)


# Random strict arrivals over eight beams

def strict_race_fuzz(seed, name=None, span=40000, loaded=40, limit=INPUT_LIMIT, gaps=40):
    rng = random.Random(seed)
    beams = sorted(rng.sample(range(model.BEAMS), 8))
    weights = dict((beam, rng.choice((rng.randint(200, 1000), rng.randint(1000, 4000),
                                      rng.randint(4000, 8000)))) for beam in beams)

    # Strict packets at least as long as the beam's DRR packets, class 0 at least as
    # long as class 1. The replay takes a beam's next copy as its candidate, and a
    # strict copy that arrives after a decision passed over the beam then stands in for
    # the shorter copy that the decision saw, which gives the same outcome.
    bands = {}
    for beam in beams:
        drr_top = rng.choice((64, rng.randint(64, 512)))
        middle = rng.randint(drr_top, drr_top + 300)
        bands[beam] = ((middle, rng.randint(middle, middle + 600)), (drr_top, middle),
                       (SMALL_PACKET, drr_top))
    drr_classes = dict((beam, sorted(rng.sample(DRR_CLASSES, rng.randint(1, 3))))
                       for beam in beams)
    name = name or "strict_race_fuzz%d" % seed
    case = race_case(
        name, "Random strict arrivals (seed %d): beams %s in the PIR tier with weights %s "
        "bytes on a link bucket of 4,096 bytes, the memory answering after 1 us and "
        "stalling 10%% of beats. Every beam has one to three DRR queues loaded with 40 "
        "packets each behind XOFF, and seven of ten arrivals go to class 0 or class 1 of a beam drawn at random, alone "
        "or in bursts of two or three, at about 10 bytes a cycle for 40,000 cycles. "
        "Strict packets are at "
        "least as long as their beam's DRR packets. The copies leave in the exact "
        "weighted DRR order." % (seed, ", ".join(str(beam) for beam in beams),
                                 ", ".join("{:,}".format(weights[beam]) for beam in beams)),
        seed, weights)
    hold(case, weights)
    preload(case, [(queue_of(beam, cls), loaded, bands[beam][2]) for beam in beams
                   for cls in drr_classes[beam]])
    begin = case.release()
    events = []
    clock = 0
    while clock < span:
        beam = rng.choice(beams)
        if rng.random() < 0.7:
            cls = rng.choice((0, 0, 1))
            burst = rng.choice((1, 1, 1, 2, 3))
            lengths = [drawn(rng, bands[beam][cls]) for _ in range(burst)]
        else:
            cls = rng.choice(drr_classes[beam])
            lengths = [drawn(rng, bands[beam][2])]
        events += [(clock, queue_of(beam, cls), length) for length in lengths]
        clock += int(sum(lengths) / limit) + rng.randint(0, gaps)
    feed(case, begin, events)
    case.finish()
    case.check("wdrr", *beams)
    return case


FUZZ_SEEDS = (511, 512, 513)


def strict_race_full_input():
    case = strict_race_fuzz(512, "strict_race_full_input", span=15000, loaded=12,
                            limit=1e9, gaps=40)
    case.title = (
        "The beams, weights and packet lengths of strict_race_fuzz512 with 12 packets "
        "loaded in every DRR queue and arrivals 0 to 40 cycles apart for 15,000 cycles, "
        "which the input port can only just carry. Beams often run out of known "
        "packets, so that a decision can meet a beam whose last pop is not answered "
        "yet and leave it out of its first look. The copies leave in the exact weighted "
        "DRR order.")
    return case


def fuzz_builder(seed):
    def builder():
        return strict_race_fuzz(seed)
    builder.__name__ = "strict_race_fuzz%d" % seed
    return builder


BUILDERS = [strict_race_64, strict_race_mixed, strict_race_classes, strict_race_single,
            strict_race_single_2] + [fuzz_builder(seed) for seed in FUZZ_SEEDS] + [
                strict_race_full_input]


def main():
    return gen_shape.scenario_main("gen_strict_race", "Write the strict class race scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
