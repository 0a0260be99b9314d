#!/usr/bin/env python3
# Decision rate, beam order and queue grant scenarios

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, queue_of, memory, model  # noqa: E402

GROUP = 1

# A grant may come 16 cycles late with one queue waiting (the specification's
# Eligibility table), and its decision then waits for the next 6-cycle slot
GRANT_LIMIT = 16 + 6


class RateCase(ShapeCase):
    TOOL = "gen_rate.py"


def queue_rate_field(bytes_per_cycle):
    return int(round(bytes_per_cycle * (1 << 20)))


# Beam order while a strict class waits for its answer

def wdrr_strict_wait():
    weights = {0: 9000, 1: 9000}
    case = RateCase("wdrr_strict_wait", "Beams 0 and 1 with weight 9,000 bytes and no CIR, "
                    "held by XOFF while beam 0 gets two 100-byte copies in class 0 and three "
                    "in class 1 and beam 1 three in class 0. Beam 0's turn still holds 8,800 "
                    "bytes when its class 0 queue empties, so the copies leave from beams "
                    "0 0 0 0 0 1 1 1.", 201)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.commit()
    case.xoff(0x3)
    case.start()
    for cls, count in ((0, 2), (1, 3)):
        for _ in range(count):
            case.packet(queue_of(0, cls), 100)
    for _ in range(3):
        case.packet(queue_of(1, 0), 100)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("beamorder", 0, 0, 0, 0, 0, 1, 1, 1)
    case.check("wdrr", *weights)
    return case


def wdrr_random(name, title, seed, classes):
    weights = {0: 9000, 1: 5500}
    case = RateCase(name, title, seed)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.commit()
    case.xoff(0x3)
    case.start()

    # Queue bytes in proportion to the weights, so that both beams stay backlogged
    queued = dict((beam, 0) for beam in weights)
    while min(queued[beam] / weight for beam, weight in weights.items()) < 30:
        for beam in weights:
            for _ in range(case.rng.randint(2, 6)):
                length = case.rng.randint(64, 1000)
                case.packet(queue_of(beam, classes[beam]), length, idle=0)
                queued[beam] += length
    case.at(case.settled())
    case.xoff(0)
    case.finish()

    # The output is the bottleneck, so the 9,216-byte rule may hold either beam
    case.check("wdrr", *weights, "unfinished", *weights)
    case.check("beamshares", "1.0", *weights)
    return case


def wdrr_strict_random():
    return wdrr_random("wdrr_strict_random", "Beam 0 (weight 9,000 bytes, class 0) and beam 1 "
                       "(weight 5,500 bytes, class 1), one strict queue each and no CIR. "
                       "Bursts of 2 to 6 copies of 64 to 1,000 bytes alternate between the "
                       "beams behind XOFF. The copies leave in the exact weighted DRR order, "
                       "and the byte shares are within 1% of the weights.", 202, (0, 1))


def wdrr_drr_random():
    return wdrr_random("wdrr_drr_random", "Beam 0 (weight 9,000 bytes) and beam 1 (weight "
                       "5,500 bytes), one DRR queue each in class 2 and no CIR. Bursts of 2 "
                       "to 6 copies of 64 to 1,000 bytes alternate between the beams behind "
                       "XOFF. The copies leave in the exact weighted DRR order, and the byte "
                       "shares are within 1% of the weights.", 210, (2, 2))


# 16 Mpps of 64-byte packets with the input at 16 Mpps

def mpps_case(name, title, seed):
    case = RateCase(name, title, seed)
    memory(case)
    return case


def mpps_finish(case):
    case.finish()
    case.check("rate", 16, "Mpps")
    return case


def mpps_drr_classes():
    beam = 6
    case = mpps_case("mpps_drr_classes", "4,000 packets of 64 bytes at 16 Mpps to the six DRR "
                     "classes of beam 6 in turn, so that each queue holds 0 or 1 copy, with "
                     "memory reads after 1 us and 10% of beats stalled. The output must keep "
                     "16 Mpps.", 203)
    case.start()
    for number in range(4000):
        case.packet(queue_of(beam, 2 + number % 6), 64, idle=0)
    return mpps_finish(case)


def random_queues(name, title, seed, in_turn=False):
    case = mpps_case(name, title, seed)
    queues = case.rng.sample(range(model.QUEUES), 64)
    case.start()
    for number in range(4000):
        queue = queues[number % len(queues)] if in_turn else case.rng.choice(queues)
        case.packet(queue, 64, idle=0)
    return mpps_finish(case)


def mpps_random_queues():
    return random_queues("mpps_random_queues", "4,000 packets of 64 bytes at 16 Mpps, each to "
                         "one of 64 queues drawn at random among the 256, with memory reads "
                         "after 1 us and 10% of beats stalled. The output must keep 16 Mpps.",
                         204)


def mpps_random_queues_b():
    return random_queues("mpps_random_queues_b", "mpps_random_queues with another draw of the "
                         "64 queues and of the packets' order. The output must keep 16 Mpps.",
                         215)


def mpps_random_queues_c():
    return random_queues("mpps_random_queues_c", "mpps_random_queues with a third draw of the "
                         "64 queues and of the packets' order. The output must keep 16 Mpps.",
                         216)


def queues_in_turn(name, seed):
    return random_queues(name, "4,000 packets of 64 bytes at 16 Mpps to 64 queues drawn at "
                         "random among the 256, in turn, with memory reads after 1 us and "
                         "10% of beats stalled. The output must keep 16 Mpps.", seed,
                         in_turn=True)


# Seeds picked among 48 draws as those whose rate shows a lost decision slot. Most
# draws keep 16 Mpps even when slots are lost.
def mpps_queues_in_turn_a():
    return queues_in_turn("mpps_queues_in_turn_a", 234)


def mpps_queues_in_turn_b():
    return queues_in_turn("mpps_queues_in_turn_b", 250)


def mpps_queues_in_turn_c():
    return queues_in_turn("mpps_queues_in_turn_c", 258)


def mpps_queues_in_turn_d():
    return queues_in_turn("mpps_queues_in_turn_d", 269)


# Bursts to one beam at a time, with strict arrivals among DRR ones

STRICT_BURST_WEIGHTS = (300, 600, 900, 1200)


def mpps_strict_bursts():
    case = mpps_case("mpps_strict_bursts", "Four beams drawn at random with weights of 300, "
                     "600, 900 and 1,200 bytes. 2,400 packets of 64 bytes at 16 Mpps come in "
                     "bursts of one to four to a beam drawn at random among them, each to the "
                     "beam's class 0 queue with probability 1/4 and to its class 2 queue "
                     "otherwise, with memory reads after 1 us and 10% of beats stalled. The "
                     "output must keep 16 Mpps.", 221)
    beams = case.rng.sample(range(model.BEAMS), len(STRICT_BURST_WEIGHTS))
    for beam, weight in zip(beams, STRICT_BURST_WEIGHTS):
        case.beam(beam, weight=weight)
    case.commit()
    case.start()
    sent = 0
    while sent < 2400:
        beam = case.rng.choice(beams)
        for _ in range(min(case.rng.randint(1, 4), 2400 - sent)):
            cls = 0 if case.rng.random() < 0.25 else 2
            case.packet(queue_of(beam, cls), 64, idle=0)
            sent += 1
    return mpps_finish(case)


def mpps_group():
    case = mpps_case("mpps_group", "150 multicast packets of 64 bytes to a group of all 32 "
                     "beams, every copy in class 2, with memory reads after 1 us and 10% of "
                     "beats stalled. The copies must leave at 16 Mpps.", 205)
    case.ind("WRITE", "GROUP", "MASK", GROUP, (1 << model.BEAMS) - 1)
    case.start()
    for _ in range(150):
        case.packet(2, 64, idle=0, multicast=1, group=GROUP)
    return mpps_finish(case)


def mpps_commit():
    shaped = [0, 9, 18, 27]
    case = mpps_case("mpps_commit", "3,000 packets of 64 bytes at 16 Mpps to class 2 of each "
                     "beam in turn, with the PIR of beams 0, 9, 18 and 27 written to 8 Gb/s "
                     "and COMMIT written 6,000 cycles in, while the scheduler copies its banks. "
                     "The output must keep 16 Mpps through the copy.", 206)
    for beam in shaped:
        case.beam(beam, pir=8e9)
    case.start()
    begin = case.clock
    for number in range(3000):
        case.packet(queue_of(number % model.BEAMS), 64, idle=0)
    case.at(begin + 6000)
    commit, _, _ = case.commit()
    case.finish()
    case.check("rate", 16, "Mpps")
    case.check("pktrate", 16)

    # Check the copy of the banks on its own, since the whole run dilutes it
    case.check("pktrate", 16, "from", commit, 200, "to", commit, 1200)
    return case


def mpps_beams():
    case = mpps_case("mpps_beams", "The packets of mpps_commit_rounds, 4,000 of 64 bytes at 16 "
                     "Mpps to class 2 of each beam in turn, with no rate written or "
                     "committed. The output must keep 16 Mpps.", 211)
    case.start()
    for number in range(4000):
        case.packet(queue_of(number % model.BEAMS), 64, idle=0)
    case.finish()
    case.check("rate", 16, "Mpps")
    return case


def mpps_commit_rounds():
    shaped = [0, 9, 18, 27]
    case = mpps_case("mpps_commit_rounds", "4,000 packets of 64 bytes at 16 Mpps to class 2 of "
                     "each beam in turn, while the PIR of beams 0, 9, 18 and 27 is written to "
                     "4 or 8 Gb/s and committed over and over, each COMMIT as soon as the copy "
                     "of the banks before it is done. The output must keep 16 Mpps through "
                     "every copy.", 211)
    case.start()
    for number in range(4000):
        case.packet(queue_of(number % model.BEAMS), 64, idle=0)

    # Keep a bank copy running through the whole measured span
    for round_number in range(12):
        for beam in shaped:
            case.beam(beam, pir=(4e9, 8e9)[round_number % 2])
        case.commit()
    case.finish()
    case.check("rate", 16, "Mpps")
    return case


# Beam rate commits through the whole input, one class for every beam

COMMIT_PACKETS = 4000
COMMIT_LEAD = 1000

# A round lasts at least the bank copy of an idle block (about 1,030 cycles), so this
# many rounds outlast the input whatever the copy takes under traffic
IDLE_COPY_CYCLES = 1030
COMMIT_ROUNDS = -(-(6 * COMMIT_PACKETS - COMMIT_LEAD) // IDLE_COPY_CYCLES) + 1


def commit_rounds(name, cls):
    case = mpps_case(name, "4,000 packets of 64 bytes at 16 Mpps to class %d of each beam in "
                     "turn, with memory reads after 1 us and 10%% of beats stalled. From "
                     "1,000 cycles after the first packet, each round writes the PIR of four "
                     "beams drawn at random, 8 and 9 Gb/s in alternate rounds, writes COMMIT "
                     "and polls until COMMIT bit 0 reads 0. The rounds run through the last "
                     "arrival. The output must keep 16 Mpps." % cls, 214)
    case.start()
    for number in range(COMMIT_PACKETS):
        case.packet(queue_of(number % model.BEAMS, cls), 64, idle=0)

    # Start each round as soon as the banks agree again. The rounds left over after
    # the last arrival fall after every measured copy.
    case.at(case.started + COMMIT_LEAD)
    for round_number in range(COMMIT_ROUNDS):
        for beam in case.rng.sample(range(model.BEAMS), 4):
            case.beam(beam, pir=(8e9, 9e9)[round_number % 2])
        case.wr(gen_shape.COMMIT, 1)
        case.cmd("poll", "%03x" % gen_shape.COMMIT, "1", "0")
    last_poll = len(case.host) + 1
    case.finish()
    case.check("rate", 16, "Mpps")

    # Fail when the rounds ended before the input did, so the span was not covered
    case.check("last_before", last_poll, COMMIT_PACKETS - 1, COMMIT_PACKETS - 1, 1000000)
    return case


def mpps_commit_class0():
    return commit_rounds("mpps_commit_class0", 0)


def mpps_commit_class2():
    return commit_rounds("mpps_commit_class2", 2)


def mpps_commit_class3():
    return commit_rounds("mpps_commit_class3", 3)


def mpps_commit_class4():
    return commit_rounds("mpps_commit_class4", 4)


def mpps_commit_class5():
    return commit_rounds("mpps_commit_class5", 5)


def mpps_commit_class6():
    return commit_rounds("mpps_commit_class6", 6)


def mpps_commit_class7():
    return commit_rounds("mpps_commit_class7", 7)


# 9.8 Mpps of 64-byte packets to one queue, with the input at 16 Mpps

def mpps_one_queue(name, title, seed, queue):
    case = mpps_case(name, title, seed)
    case.start()
    for _ in range(3000):
        case.packet(queue, 64, idle=0)
    case.finish()
    case.check("rate", 9.8, "Mpps", "queue", queue)
    return case


def mpps_queue_drr():
    return mpps_one_queue("mpps_queue_drr", "3,000 packets of 64 bytes at 16 Mpps to queue 98 "
                          "(class 2 of beam 12) while it sends, with memory reads after 1 us "
                          "and 10% of beats stalled. The queue must carry 9.8 Mpps.", 212,
                          queue_of(12, 2))


def mpps_queue_strict():
    return mpps_one_queue("mpps_queue_strict", "3,000 packets of 64 bytes at 16 Mpps to queue "
                          "160 (class 0 of beam 20) while it sends, with memory reads after "
                          "1 us and 10% of beats stalled. The queue must carry 9.8 Mpps.", 213,
                          queue_of(20, 0))


# One queue under its rate across the shaper's full passes

def queue_grant(name, title, seed, queue, rate, backlog_cycles, tail_cycles=0):
    case = RateCase(name, title, seed)
    beam = model.beam_of(queue)
    case.ind("WRITE", "SHAPE_QUEUE", "RATE", queue, queue_rate_field(rate))
    case.ind("WRITE", "SHAPE_QUEUE", "DEPTH", queue, 1600)
    case.commit()
    case.xoff(1 << beam)
    case.start()

    # Queue the backlog behind XOFF, then keep feeding 5% above the rate
    case.preload([(queue, int(rate * backlog_cycles), (64, 1500))])
    case.at(case.settled())
    release = case.xoff(0)
    if tail_cycles:
        case.paced([(queue, rate * 8 * gen_shape.CLOCK_HZ, (64, 1500))], case.clock,
                   case.clock + tail_cycles)
    case.finish()
    return case, release


def queue_grant_waiting(name, beam, cls, rate, seed):
    queue = queue_of(beam, cls)
    case, release = queue_grant(
        name, "Queue %d (class %d of beam %d) with RATE %g bytes a cycle and DEPTH 1,600, "
        "every other queue at the reset rate, and 100,000 cycles of 64 to 1,500-byte packets "
        "queued behind XOFF and then released. Every copy that waits for tokens is granted at "
        "most 16 cycles late, across the shaper's full passes." % (queue, cls, beam, rate),
        seed, queue, rate, 100000)
    case.check("queuegrant", queue, GRANT_LIMIT, "from", release)
    case.check("queuerate", queue, "0.5", "from", release)
    return case


def queue_grant_class0():
    return queue_grant_waiting("queue_grant_class0", 3, 0, 3.0, 207)


def queue_grant_class1():
    return queue_grant_waiting("queue_grant_class1", 5, 1, 2.25, 208)


def queue_grant_fast():
    rate = 11.16
    case, release = queue_grant(
        "queue_grant_fast", "Queue 24 (class 0 of beam 3) with RATE 11.16 bytes a cycle and "
        "DEPTH 1,600, 143 cycles of its rate, fed 5% above its rate from a backlog of 10,000 "
        "cycles for 50,000 cycles more. Its rate holds within 0.5%.",
        209, queue_of(3, 0), rate, 10000, 50000)
    case.check("queuerate", queue_of(3, 0), "0.5", "from", release)
    return case


BUILDERS = [wdrr_strict_wait, wdrr_strict_random, wdrr_drr_random, mpps_drr_classes, mpps_random_queues,
            mpps_random_queues_b, mpps_random_queues_c, mpps_queues_in_turn_a,
            mpps_queues_in_turn_b, mpps_queues_in_turn_c, mpps_queues_in_turn_d,
            mpps_strict_bursts, mpps_group, mpps_commit, mpps_beams,
            mpps_commit_rounds, mpps_commit_class0, mpps_commit_class2, mpps_commit_class3,
            mpps_commit_class4, mpps_commit_class5, mpps_commit_class6, mpps_commit_class7,
            mpps_queue_drr, mpps_queue_strict, queue_grant_class0,
            queue_grant_class1, queue_grant_fast]


def main():
    parser = argparse.ArgumentParser(description="Write the decision rate scenarios.")
    parser.add_argument("--out", default=os.path.join(HERE, "cases"))
    parser.add_argument("names", nargs="*", help="scenarios to write (default: all)")
    options = parser.parse_args()
    return gen_shape.write_scenarios("gen_rate", BUILDERS, options.out, options.names)

if __name__ == "__main__":
    sys.exit(main())
