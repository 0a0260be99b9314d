#!/usr/bin/env python3
# Random beam order scenarios

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, mask_of, queue_of, memory, model, CLOCK_HZ  # noqa: E402

TOOL = "gen_sched_fuzz"
DRR_CLASSES = list(range(2, model.CLASSES))
FULL_LINK = 15.0

# Keep the offered load below what the writes to memory carry with 10% of beats
# stalled, so that the model can place every packet's arrival within a few cycles
INPUT_LIMIT = 11.0
SMALL_PACKET = 64

# A commit holds the host for its writes and the copy of the banks, so no XOFF change
# is placed in the cycles after one
COMMIT_CYCLES = 5000
COMMIT_LEAD = 500

# The source falls behind the generator's count of beats while the memory stalls its
# writes, by up to about 900 cycles after a loaded backlog
SOURCE_LAG = 2000
WRITE_CYCLES = 50


class FuzzCase(ShapeCase):
    TOOL = "gen_sched_fuzz.py"


def link_bits(bytes_per_cycle):
    return bytes_per_cycle * 8 * CLOCK_HZ


class Plan:
    """Every draw of one random scenario, made before a packet is written, so that a
    reduced scenario keeps the draws of the one it comes from. Cycles of the traffic
    and of the host commands count from the release of the loaded backlog."""

    def __init__(self, seed):
        rng = random.Random(seed)
        self.seed = seed
        self.beams = sorted(rng.sample(range(model.BEAMS), rng.randint(2, 8)))
        free = [beam for beam in range(model.BEAMS) if beam not in self.beams]
        self.cir = {}
        if rng.random() < 0.35:
            for beam in rng.sample(free, rng.randint(1, 2)):
                self.cir[beam] = rng.choice((3e8, 5e8, 8e8, 1.2e9))

        # Weights, classes and quanta, some quanta far below the packets
        self.weights = {}
        self.classes = {}
        self.quanta = {}
        self.fixed = {}
        for beam in self.beams:
            self.weights[beam] = self.draw_weight(rng)
            drr = sorted(rng.sample(DRR_CLASSES, rng.randint(1, 4)))
            strict = [cls for cls in (0, 1) if rng.random() < 0.4]
            self.classes[beam] = strict + drr
            for cls in drr:
                if rng.random() < 0.2:
                    self.quanta[queue_of(beam, cls)] = rng.randint(40, 200)
                elif rng.random() < 0.7:
                    self.quanta[queue_of(beam, cls)] = rng.randint(200, 3000)

            # Strict packets that arrive under service change their beam's candidate,
            # which the replay takes from the output, so such a beam keeps one length
            if strict and rng.random() < 0.5:
                self.fixed[beam] = rng.choice((64, 128, rng.randint(65, 1500)))
        jumbo = rng.choice((0.0, 0.0, 0.02, 0.05))

        # Link fast, at 9 Gb/s, or slow enough for one decision at a time
        mode = rng.random()
        if mode < 0.3:
            self.link = (rng.choice((0.5, 1.0, 2.0, 3.0)), rng.choice((64, 256, 1024, 2048)))
        elif mode < 0.5:
            self.link = (11.7, rng.choice((4096, 16384)))
        else:
            self.link = None
        capacity = self.link[0] if self.link else FULL_LINK

        self.tready = {}
        if rng.random() < 0.5:
            for beam in rng.sample(self.beams, rng.randint(1, min(2, len(self.beams)))):
                self.tready[beam] = rng.randint(85, 99)

        # Backlog loaded behind XOFF, or none
        self.preload = []
        if rng.random() < 0.7:
            for beam in self.beams:
                for _ in range(rng.randint(3, 30)):
                    cls = rng.choice(self.classes[beam])
                    self.preload.append((queue_of(beam, cls), self.length(rng, beam, jumbo)))
            rng.shuffle(self.preload)

        # Arrivals under service, some beams in bursts that let them run empty
        offered = min(capacity * rng.uniform(0.8, 1.4), INPUT_LIMIT)
        total = rng.randint(60000, 250000) if capacity > 5 else rng.randint(40000, 90000)
        self.span = int(total / offered)
        self.arrivals = []
        for beam, rate in self.cir.items():
            clock = 0.0
            step = rate / 8 / CLOCK_HZ * 1.1
            while clock < self.span:
                length = rng.randint(SMALL_PACKET, 1500)
                self.arrivals.append((int(clock), queue_of(beam, rng.choice((0, 2))), length))
                clock += length / step
        shares = dict((beam, rng.uniform(0.3, 1.0)) for beam in self.beams)
        pir_rate = max(0.2, offered - sum(self.cir.values()) / 8 / CLOCK_HZ)
        for beam in self.beams:
            rate = pir_rate * shares[beam] / sum(shares.values())
            burst = rng.randint(1, 5) if rng.random() < 0.3 else 1
            clock = rng.uniform(0, 200)
            while clock < self.span:
                sent = 0
                for _ in range(burst):
                    cls = rng.choice(self.classes[beam])
                    if beam not in self.fixed:
                        cls = rng.choice([cls for cls in self.classes[beam] if cls >= 2])
                    length = self.length(rng, beam, jumbo)
                    self.arrivals.append((int(clock), queue_of(beam, cls), length))
                    sent += length
                clock += sent / rate * rng.uniform(0.5, 1.5)
        self.arrivals.sort()

        # XOFF masks over the PIR beams while traffic flows
        self.xoff = []
        if rng.random() < 0.7:
            clock = rng.randint(100, 1500)
            while clock < self.span:
                if rng.random() < 0.3:
                    mask = mask_of([rng.choice(self.beams)])
                    hold = rng.randint(10, 300)
                else:
                    mask = mask_of(beam for beam in self.beams if rng.random() < 0.35)
                    hold = rng.randint(100, 1500)
                self.xoff.append((clock, mask))
                clock += hold
                if rng.random() < 0.5:
                    self.xoff.append((clock, 0))
                    clock += rng.randint(100, 1500)
            self.xoff.append((self.span + 500, 0))

        # New weights and quanta committed under traffic
        self.commits = []
        if rng.random() < 0.35:
            for _ in range(rng.randint(1, 2)):
                clock = rng.randint(500, max(600, self.span - 1000))
                weights = dict((beam, self.draw_weight(rng))
                               for beam in rng.sample(self.beams, rng.randint(1, 3)
                                                      if len(self.beams) > 2 else 1))
                queues = [queue_of(beam, cls) for beam in self.beams
                          for cls in self.classes[beam] if cls >= 2]
                quanta = dict((queue, rng.randint(100, 3000))
                              for queue in rng.sample(queues, min(len(queues),
                                                                  rng.randint(0, 4))))
                self.commits.append((clock, weights, quanta))
            self.commits.sort(key=lambda commit: commit[0])
            self.commits = [commit for number, commit in enumerate(self.commits)
                            if not number or commit[0] >= self.commits[0][0] + COMMIT_CYCLES]
        self.keep_xoff_clear()

    @staticmethod
    def draw_weight(rng):
        return rng.choice((rng.randint(200, 1000), rng.randint(1000, 4000),
                           rng.randint(4000, 9000)))

    def length(self, rng, beam, jumbo):
        if beam in self.fixed:
            return self.fixed[beam]
        if rng.random() < jumbo:
            return rng.randint(1501, model.MAX_PACKET)
        return rng.randint(SMALL_PACKET, 1500)

    def keep_xoff_clear(self):
        """Drop the XOFF changes that would fall inside a commit, and clear XOFF after
        the last commit"""
        if not self.xoff:
            return
        self.xoff = [(clock, mask) for clock, mask in self.xoff
                     if not any(start <= clock < start + COMMIT_CYCLES
                                for start, _, _ in self.commits)]
        end = max([self.span + 500] + [start + COMMIT_CYCLES for start, _, _ in self.commits])
        self.xoff.append((end, 0))

    def quiet_windows(self, release):
        """Cycles around each commit's writes in which no packet may start, because the
        model takes any table write as one that admission may read, up to 400 cycles
        after a first beat"""
        windows = []
        for clock, weights, quanta in self.commits:
            start = release + clock - COMMIT_LEAD - SOURCE_LAG
            windows.append((start, release + clock + WRITE_CYCLES
                            * (len(weights) + len(quanta) + 1) + COMMIT_LEAD))
        return windows

    def drain_quiet(self):
        """Quiet cycles of the drain, long enough for the slowest refill of a charge"""
        longest = max([length for _, length in self.preload]
                      + [length for _, _, length in self.arrivals] + [0])
        rates = [rate / 8 / CLOCK_HZ for rate in self.cir.values()]
        if self.link:
            rates.append(self.link[0])
        return max([gen_shape.DRAIN_QUIET] + [int(longest / rate) + 3000 for rate in rates])

    # Reductions

    def only(self, beams, cir=None):
        """Keep the listed PIR beams, and the CIR beams unless told otherwise"""
        kept = set(beams) | set(self.cir if cir is None else cir)
        self.beams = [beam for beam in self.beams if beam in kept]
        self.cir = dict((beam, rate) for beam, rate in self.cir.items() if beam in kept)
        for table in (self.weights, self.classes, self.fixed, self.tready):
            for beam in list(table):
                if beam not in kept:
                    del table[beam]
        self.quanta = dict((queue, value) for queue, value in self.quanta.items()
                           if model.beam_of(queue) in kept)
        self.preload = [(queue, length) for queue, length in self.preload
                        if model.beam_of(queue) in kept]
        self.arrivals = [(clock, queue, length) for clock, queue, length in self.arrivals
                         if model.beam_of(queue) in kept]
        mask = mask_of(self.beams)
        self.xoff = [(clock, value & mask) for clock, value in self.xoff]
        self.commits = [(clock, dict((beam, weight) for beam, weight in weights.items()
                                     if beam in kept),
                         dict((queue, value) for queue, value in quanta.items()
                              if model.beam_of(queue) in kept))
                        for clock, weights, quanta in self.commits]
        self.commits = [commit for commit in self.commits if commit[1] or commit[2]]
        return self

    def until(self, cycle):
        """End the traffic and the host events at the cycle"""
        self.span = min(self.span, cycle)
        self.arrivals = [arrival for arrival in self.arrivals if arrival[0] < cycle]
        self.commits = [commit for commit in self.commits if commit[0] < cycle]
        self.xoff = [event for event in self.xoff if event[0] < cycle]
        self.keep_xoff_clear()
        return self

    def without(self, *parts):
        """Drop whole parts: xoff, commits, preload, tready, arrivals"""
        for part in parts:
            setattr(self, part, {} if part == "tready" else [])
        return self

    def loaded(self, count):
        """Keep the first packets of the loaded backlog"""
        self.preload = self.preload[:count]
        return self

    # Scenario

    def describe(self):
        parts = ["Beams %s in the PIR tier with weights %s bytes" % (
            ", ".join(str(beam) for beam in self.beams),
            ", ".join("{:,}".format(self.weights[beam]) for beam in self.beams))]
        if self.cir:
            parts.append("beams %s in the CIR tier alone" % ", ".join(
                str(beam) for beam in sorted(self.cir)))
        if self.link:
            parts.append("a link of %g bytes a cycle with a %d-byte bucket" % self.link)
        parts.append("%d packets loaded behind XOFF and %d arriving over %d cycles" % (
            len(self.preload), len(self.arrivals), self.span))
        if self.xoff:
            parts.append("%d XOFF changes" % len(self.xoff))
        if self.commits:
            parts.append("%d COMMITs of new weights and quanta" % len(self.commits))
        return "Random beam order (seed %d): %s. The PIR tier must keep the order of the " \
            "beam weighted DRR rule." % (self.seed, ", ".join(parts))

    def case(self, name, title=None):
        case = FuzzCase(name, title or self.describe(), self.seed)
        memory(case)
        for beam in self.beams:
            case.beam(beam, weight=self.weights[beam])
        for queue, quantum in sorted(self.quanta.items()):
            case.ind("WRITE", "SCHED_QUEUE", "QUANTUM", queue, quantum)
        for beam, rate in sorted(self.cir.items()):
            case.beam(beam, cir=rate, pir=0)
        if self.link:
            case.link(rate=link_bits(self.link[0]), depth=self.link[1])
        case.commit()
        for beam, percent in sorted(self.tready.items()):
            case.cmd("tready", beam, percent)

        # Load the backlog behind XOFF and release it
        if self.preload:
            case.xoff(mask_of(self.beams))
            case.start()
            for queue, length in self.preload:
                case.packet(queue, length, idle=0)
            release = case.settled()
            case.at(release)
            case.xoff(0)
        else:
            case.start()
            release = case.clock

        # Host events in time order
        events = [(clock, 0, mask) for clock, mask in self.xoff]
        events += [(clock, 1, (weights, quanta)) for clock, weights, quanta in self.commits]
        for clock, kind, data in sorted(events, key=lambda event: event[:2]):
            case.at(release + clock)
            if kind == 0:
                case.xoff(data)
                continue
            weights, quanta = data
            for beam, weight in sorted(weights.items()):
                case.beam(beam, weight=weight)
            for queue, quantum in sorted(quanta.items()):
                case.ind("WRITE", "SCHED_QUEUE", "QUANTUM", queue, quantum)
            case.commit()

        # Traffic under service, held back from the writes of each commit
        windows = self.quiet_windows(release)
        for clock, queue, length in self.arrivals:
            idle = max(0, release + clock - case.clock - 1)
            start = max(case.clock + 1 + idle, case.last_start + 6)
            for low, high in windows:
                if low <= start <= high:
                    idle = high - case.clock
            case.packet(queue, length, idle=idle)
        case.finish(self.drain_quiet())
        longer = [beam for beam in self.beams
                  if max([length for queue, length in self.preload + [
                      (queue, length) for _, queue, length in self.arrivals]
                          if model.beam_of(queue) == beam] or [0]) > SMALL_PACKET]
        words = ["wdrr"] + self.beams
        if longer:
            words += ["unfinished"] + longer
        if self.cir:
            words += ["cir"] + sorted(self.cir)
        case.check(*words)
        return case


# Reduced scenarios of fixed seeds

def sched_fuzz_strict_empty():
    plan = Plan(1036).only([2, 4], cir=[]).without("xoff", "commits", "arrivals", "tready")
    return plan.loaded(30).case(
        "sched_fuzz_strict_empty", "Beams 2 and 4 in the PIR tier with weights 5,074 and "
        "1,738 bytes and 30 packets of 91 to 5,070 bytes loaded behind XOFF, then "
        "released. Beam 2 sends its class 0 packets first, and its DRR queues then have a "
        "quantum of 308 bytes against a 2,634-byte head (class 7) and of 1,500 bytes "
        "against a 1,439-byte head (class 2), so its DRR walk passes one queue before its "
        "candidate is known. The PIR tier must keep the order of the beam weighted DRR "
        "rule, which sends the 1,439-byte copy from what is left of beam 2's turn.")


def sched_fuzz_drr_walk():
    plan = Plan(1031).only([1, 25, 28, 30], cir=[]).without("xoff", "commits", "arrivals",
                                                            "tready")
    return plan.case(
        "sched_fuzz_drr_walk", "Beams 1, 25, 28 and 30 in the PIR tier with weights "
        "2,130, 2,003, 247 and 2,393 bytes and 62 packets loaded behind XOFF, then "
        "released. Beam 30's four DRR queues have quanta of 46 to 1,267 bytes, far below "
        "some of their packets, so its DRR walk takes several failed queue turns between "
        "its decisions. The PIR tier must keep the order of the beam weighted DRR rule.")


def sched_fuzz_xoff_pulse():
    plan = Plan(1003).without("commits", "tready").until(4500)
    return plan.case(
        "sched_fuzz_xoff_pulse", "Beams 14, 23, 25, 28 and 29 in the PIR tier with weights "
        "403 to 8,762 bytes beside beams 2 and 16 in the CIR tier alone, 66 packets loaded "
        "behind XOFF and 63 more arriving under service, some up to 8,585 bytes. The host "
        "sets 7 XOFF masks over the PIR beams, one of them held for 13 cycles. The PIR "
        "tier must keep the order of the beam weighted DRR rule.")


# Fixed seeds that cover the other events

def sched_fuzz_xoff_toggle():
    return Plan(1059).case(
        "sched_fuzz_xoff_toggle", "Beams 6 and 15 with weights of 207 and 604 bytes, far "
        "below their packets of 66 to 8,214 bytes, one DRR queue each, their sinks taking "
        "87% and 91% of beats. The host sets 41 XOFF masks while packets keep arriving. "
        "Each held beam keeps its place and deficit, and the PIR tier must keep the order "
        "of the beam weighted DRR rule.")


def sched_fuzz_strict_arrivals():
    return Plan(1047).case(
        "sched_fuzz_strict_arrivals", "Beams 16 and 24 in the PIR tier with weights of 355 "
        "and 8,435 bytes beside beams 5 and 15 in the CIR tier alone. Beam 24 takes "
        "64-byte packets in class 1 and three DRR classes, and its class 1 packets keep "
        "arriving while its DRR queues are backlogged. The PIR tier must keep the order "
        "of the beam weighted DRR rule between the decisions of the CIR tier.")


def sched_fuzz_slow_link():
    return Plan(1005).case(
        "sched_fuzz_slow_link", "Five beams in the PIR tier with weights of 297 to 2,716 "
        "bytes behind a link of 2 bytes a cycle with a 64-byte bucket, so that decisions "
        "come one at a time as the link bucket refills. Strict and DRR classes, packets of "
        "97 to 5,949 bytes and 32 XOFF masks. The PIR tier must keep the order of the beam "
        "weighted DRR rule.")


def sched_fuzz_rejoin():
    return Plan(1055).case(
        "sched_fuzz_rejoin", "Beams 6 and 22 with weights of 1,850 and 7,122 bytes on a 9 "
        "Gb/s link, with no loaded backlog, so that each beam runs empty and joins the "
        "beam list again as its packets of 68 to 9,086 bytes arrive. Beam 6 has both strict "
        "classes and four DRR queues with quanta of 75 to 1,500 bytes. The PIR tier must keep the order of the "
        "beam weighted DRR rule.")


def sched_fuzz_commit():
    return Plan(1011).case(
        "sched_fuzz_commit", "Beams 1, 11, 16 and 26 in the PIR tier with weights of 881 "
        "to 7,626 bytes, packets of 64 to 6,759 bytes arriving under service and 12 XOFF "
        "masks. One COMMIT changes the weights of beams 1, 11 and 26 and a quantum of beam "
        "1 while the beams are backlogged, and no packet arrives during its writes. A turn "
        "that starts during the copy of the banks takes the old or the new weight, and the "
        "PIR tier must keep the order of the beam weighted DRR rule.")


BUILDERS = [sched_fuzz_strict_empty, sched_fuzz_drr_walk, sched_fuzz_xoff_pulse,
            sched_fuzz_xoff_toggle, sched_fuzz_strict_arrivals, sched_fuzz_slow_link,
            sched_fuzz_rejoin, sched_fuzz_commit]
RANDOM_PREFIX = "sched_fuzz_seed"
LONG_SEEDS = range(1000, 1060)


def random_builder(seed):
    def builder():
        return Plan(seed).case("%s%d" % (RANDOM_PREFIX, seed))
    builder.__name__ = "%s%d" % (RANDOM_PREFIX, seed)
    return builder


def main():
    parser = argparse.ArgumentParser(description="Write the random beam order scenarios.")
    parser.add_argument("--out", default=os.path.join(HERE, "cases"))
    parser.add_argument("--long", action="store_true",
                        help="write the random scenarios of the long runs instead (into "
                             "build/, never committed)")
    parser.add_argument("--random", type=int, default=0,
                        help="write this many random scenarios instead, from --first-seed on")
    parser.add_argument("--first-seed", type=int, default=LONG_SEEDS[-1] + 1)
    parser.add_argument("names", nargs="*", help="scenarios to write (default: all)")
    options = parser.parse_args()
    seeds = LONG_SEEDS if options.long else \
        range(options.first_seed, options.first_seed + options.random)
    if seeds:
        builders = [random_builder(seed) for seed in seeds]
        return gen_shape.write_scenarios(TOOL, builders, options.out, options.names, None)
    return gen_shape.write_scenarios(TOOL, BUILDERS, options.out, options.names)


if __name__ == "__main__":
    sys.exit(main())
