#!/usr/bin/env python3
# Beam order scenarios around candidates that are not final

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, mask_of, quanta, queue_of, memory, model  # noqa: E402

# A link bucket this shallow at the reset rate keeps every beam's unfinished bytes
# below 4,096 plus one packet, so the 9,216-byte rule never holds a beam
LINK_DEPTH = 4096

# Half a byte a cycle in 4.20 fixed point
HALF_BYTE_RATE = 1 << 19

DRR_CLASSES = range(2, model.CLASSES)

# Quanta of at least the longest packet, so that every DRR turn sends at its start and
# a DRR walk takes no failed turns
WHOLE_QUANTA = (1500, 3000)


class OrderCase(ShapeCase):
    TOOL = "gen_sched_order.py"


def drawn_quanta(case, low, high):
    return dict((cls, case.rng.randint(low, high)) for cls in DRR_CLASSES)


def order_case(name, title, seed, weights, quantum_range=(300, 3000), slow_memory=False):
    """PIR beams with drawn DRR quanta on a shallow link bucket, not committed yet"""
    case = OrderCase(name, title, seed)
    if slow_memory:
        memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        quanta(case, beam, drawn_quanta(case, *quantum_range))
    case.link(depth=LINK_DEPTH)
    return case


def hold(case, beams):
    """Commit the tables and hold the beams by XOFF while the backlog is queued"""
    case.commit()
    case.xoff(mask_of(beams))
    case.start()


# DRR walks seen half way

WALK_WEIGHTS = {3: 627, 9: 2210, 16: 1557, 17: 3904, 18: 5635, 29: 2868}


def walk(name, seed):
    weights = WALK_WEIGHTS
    case = order_case(name, "Six beams in the PIR tier with weights of 627 to 5,635 bytes "
                      "and DRR quanta of 300 to 3,000 bytes drawn at random, on a link "
                      "bucket of 4,096 bytes at the reset rate, so that no beam meets the "
                      "9,216-byte rule. About 300 packets of 1 to 1,500 bytes to every "
                      "class of these beams are queued behind XOFF and released with "
                      "every sink ready. A beam whose DRR walk is under way is not passed "
                      "over, so the copies leave in the exact weighted DRR order.",
                      seed, weights)
    hold(case, weights)
    beams = list(weights)
    for _ in range(300):
        queue = queue_of(case.rng.choice(beams), case.rng.randrange(model.CLASSES))
        case.packet(queue, case.rng.randint(1, 1500), idle=0)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


def sched_order_walk():
    return walk("sched_order_walk", 424)


def sched_order_walk_2():
    return walk("sched_order_walk_2", 439)


def sched_order_walk_heads():
    weights = WALK_WEIGHTS
    case = order_case("sched_order_walk_heads", "The beams, weights and link bucket of "
                      "sched_order_walk with about 300 packets drawn at random, except beam "
                      "16 (weight 1,557 bytes). Its class 1 queue holds copies of 118 and 86 "
                      "bytes, and its DRR queues heads of 1,149 bytes in class 3 (quantum "
                      "300), 1,480 in class 5 (quantum 400) and 940 in class 7 (quantum "
                      "1,000). The 86-byte copy leaves 1,353 bytes in its turn, and its DRR "
                      "walk passes classes 3 and 5 to the 940-byte copy, which must leave "
                      "next.", 413, weights)
    quanta(case, 16, {2: 1500, 3: 300, 4: 1500, 5: 400, 6: 1500, 7: 1000})
    hold(case, weights)
    for cls, length in ((1, 118), (1, 86), (3, 1149), (5, 1480), (7, 940)):
        case.packet(queue_of(16, cls), length, idle=0)
    beams = [beam for beam in weights if beam != 16]
    for _ in range(283):
        queue = queue_of(case.rng.choice(beams), case.rng.randrange(model.CLASSES))
        case.packet(queue, case.rng.randint(1, 1500), idle=0)
    for _ in range(12):
        queue = queue_of(16, case.rng.choice((3, 5, 7)))
        case.packet(queue, case.rng.randint(1, 1500), idle=0)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


# Both beams released in one cycle from reset

def sched_order_release():
    weights = {16: 3290, 21: 2506}
    case = OrderCase("sched_order_release", "After reset, beams 16 and 21 in the PIR tier "
                     "with weights of 3,290 and 2,506 bytes and a link bucket of 64 bytes "
                     "refilled at half a byte a cycle, so that decisions come one at a time. "
                     "24 copies of 600 to 1,200 bytes are queued behind XOFF, beam 16's in "
                     "its DRR classes with heads of 874 bytes in class 3, 1,020 in class "
                     "7, 786 in class 2, 655 in class 6 and 681 in class 4, joining in "
                     "that order, and beam 21's in classes 0 to 7. Both XOFF bits fall in "
                     "the same cycle. The look starts at beam 0 and reaches beam 16 first, "
                     "whose new turn of 3,290 bytes covers the 786-byte copy that its DRR "
                     "walk gives, so that copy leaves first.", 403)
    case.beam(16, weight=3290)
    case.beam(21, weight=2506)
    quanta(case, 16, {2: 1650, 3: 679, 4: 1402, 5: 362, 6: 302, 7: 237})
    quanta(case, 21, {2: 1724, 3: 211, 4: 822, 5: 1115, 6: 915, 7: 1526})
    case.ind("WRITE", "SHAPE_LINK", "RATE", 0, HALF_BYTE_RATE)
    case.link(depth=64)
    case.commit()
    case.xoff(mask_of(weights))
    case.start()

    # Queue beam 16's heads in the order in which its queues join, then beam 21's
    # copies and more copies behind beam 16's heads
    heads = [(3, 874), (7, 1020), (2, 786), (6, 655), (4, 681)]
    copies = [(16, cls, length) for cls, length in heads]
    copies += [(21, 0, 1064)]
    copies += [(21, cls, case.rng.randint(600, 1200)) for cls in range(1, model.CLASSES)]
    copies += [(16, cls, case.rng.randint(600, 1200)) for cls, _ in heads]
    copies += [(16, 3, case.rng.randint(600, 1200)), (16, 2, case.rng.randint(600, 1200))]
    copies += [(21, cls, case.rng.randint(600, 1200)) for cls in (0, 2, 5, 7)]
    for beam, cls, length in copies:
        case.packet(queue_of(beam, cls), length, idle=0)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


# XOFF releases while other beams flow

def xoff_flow(name, seed, quantum_range, walks):
    weights = {8: 1300, 9: 2400, 10: 3100, 11: 4700}
    case = order_case(name, "Beams 8 to 11 in the PIR tier with weights of 1,300 to 4,700 "
                      "bytes and DRR quanta of %s send packets of 64 to 1,500 bytes on a "
                      "link bucket of 4,096 bytes. While the backlog drains, the host holds "
                      "one or two beams by XOFF for 150 to 500 cycles and releases them, 30 "
                      "times, while the other beams keep sending. A released beam whose "
                      "candidate is not known yet is not passed over." % walks,
                      seed, weights, quantum_range, slow_memory=True)
    hold(case, weights)
    beams = list(weights)
    case.preload([(queue_of(beam, cls), 6 * weight, (64, 1500))
                  for beam, weight in weights.items() for cls in DRR_CLASSES])
    begin = case.settled()
    case.at(begin)
    case.xoff(0)

    # Hold episodes within the first two thirds of the drain, so that every beam is
    # still backlogged when it is released
    clock = begin
    for _ in range(30):
        clock += case.rng.randint(150, 400)
        case.at(clock)
        case.xoff(mask_of(case.rng.sample(beams, case.rng.randint(1, 2))))
        clock += case.rng.randint(150, 500)
        case.at(clock)
        case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


def sched_order_xoff_flow():
    return xoff_flow("sched_order_xoff_flow", 404, WHOLE_QUANTA,
                     "1,500 to 3,000 bytes, so that a DRR walk takes no failed turns,")


def sched_order_xoff_walk():
    return xoff_flow("sched_order_xoff_walk", 409, (200, 900),
                     "200 to 900 bytes, so that a released beam's DRR walk takes failed "
                     "turns,")


# Strict arrivals into a DRR turn under way

def sched_order_strict_arrival():
    sizes = {4: (64, 1200), 5: (64, 1500), 6: (64, 1000)}
    weights = {4: 6000, 5: 8000, 6: 5000}
    case = order_case("sched_order_strict_arrival", "Beams 4, 5 and 6 in the PIR tier with "
                      "weights of 6,000, 8,000 and 5,000 bytes send DRR packets of 64 bytes "
                      "up to 1,200, 1,500 and 1,000 bytes from queues with quanta of 1,500 "
                      "to 3,000 bytes. After the release, bursts of one to three class 0 or "
                      "class 1 packets of the beam's longest length arrive every 100 to 250 "
                      "cycles while the DRR queues are backlogged. A beam whose strict class "
                      "takes over from a DRR turn under way is not passed over while it "
                      "settles.", 405, weights, WHOLE_QUANTA, slow_memory=True)
    hold(case, weights)
    case.preload([(queue_of(beam, cls), 3 * weights[beam], size)
                  for beam, size in sizes.items() for cls in DRR_CLASSES])
    begin = case.settled()
    case.at(begin)
    case.xoff(0)

    # Give every strict packet the beam's longest length. The replay takes a beam's next
    # copy as its candidate at every decision, and a strict copy that arrives later
    # than a decision that passed over the beam then stands in for a shorter DRR copy,
    # which gives the same outcome only when it is at least as long.
    clock = begin
    for _ in range(80):
        clock += case.rng.randint(100, 250)
        case.pause(clock)
        beam = case.rng.choice(list(sizes))
        cls = case.rng.randrange(2)
        for _ in range(case.rng.randint(1, 3)):
            case.packet(queue_of(beam, cls), sizes[beam][1], idle=0)
    case.finish()
    case.check("wdrr", *weights)
    return case


# A strict class whose bucket turns negative

def sched_order_strict_bucket():
    lengths = {12: 600, 13: 900, 14: 380}
    weights = {12: 2000, 13: 2900, 14: 1400}
    case = order_case("sched_order_strict_bucket", "Beams 12, 13 and 14 in the PIR tier with "
                      "weights of 2,000, 2,900 and 1,400 bytes send packets of 600, 900 and "
                      "380 bytes (one length a beam). The class 0 queue of each beam is "
                      "limited to 1 Gb/s with a 1,024-byte bucket, which turns negative "
                      "after a packet or two, so that the beam moves on to class 1 and its "
                      "DRR queues (quanta of 200 to 800 bytes) until the tokens return. "
                      "A beam moving to its next class is not passed over.", 406, weights,
                      (200, 800), slow_memory=True)
    for beam in lengths:
        case.ind("WRITE", "SHAPE_QUEUE", "RATE", queue_of(beam, 0), gen_shape.rate_field(1e9))
        case.ind("WRITE", "SHAPE_QUEUE", "DEPTH", queue_of(beam, 0), 1024)
    hold(case, weights)

    # Keep class 1 and the DRR queues backlogged past the last class 0 packet, so that
    # the beam always has a candidate
    flows = []
    for beam, length in lengths.items():
        flows.append((queue_of(beam, 0), 3 * weights[beam], (length, length)))
        flows.append((queue_of(beam, 1), 2 * weights[beam], (length, length)))
        flows += [(queue_of(beam, cls), 4 * weights[beam], (length, length))
                  for cls in DRR_CLASSES]
    case.preload(flows)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


# A COMMIT of weights and quanta under backlog

def commit(name, seed, quantum_range, walks):
    weights = {20: 1500, 21: 2500, 22: 3500, 23: 4500}
    case = order_case(name, "Beams 20 to 23 in the PIR tier with weights of 1,500 to 4,500 "
                      "bytes and DRR quanta of %s send packets of 64 to 1,500 bytes on a "
                      "link bucket of 4,096 bytes. While they are backlogged, one COMMIT "
                      "raises beam 21's weight to 6,000, lowers beam 23's to 1,000 and draws "
                      "new quanta for beams 20 and 22, and a second COMMIT later restores "
                      "the weights. Every decision during the bank copies keeps the rule's "
                      "order." % walks, seed, weights, quantum_range, slow_memory=True)
    hold(case, weights)
    case.preload([(queue_of(beam, cls), 5 * weight, (64, 1500))
                  for beam, weight in weights.items() for cls in DRR_CLASSES])
    begin = case.settled()
    case.at(begin)
    case.xoff(0)
    case.at(begin + 6000)
    case.beam(21, weight=6000)
    case.beam(23, weight=1000)
    for beam in (20, 22):
        quanta(case, beam, drawn_quanta(case, *quantum_range))
    case.commit()
    case.at(begin + 16000)
    case.beam(21, weight=weights[21])
    case.beam(23, weight=weights[23])
    case.commit()
    case.finish()
    case.check("wdrr", *weights)
    return case


def sched_order_commit():
    return commit("sched_order_commit", 407, WHOLE_QUANTA,
                  "1,500 to 3,000 bytes, so that a DRR walk takes no failed turns,")


def sched_order_commit_walk():
    return commit("sched_order_commit_walk", 410, (200, 900),
                  "200 to 900 bytes, so that DRR walks take failed turns,")


# A DRR queue alone on its list gaining quanta

LONE_WEIGHTS = {24: 4000, 25: 1700, 26: 2300}


def lone_case(name, title, seed):
    case = order_case(name, title, seed, LONE_WEIGHTS, WHOLE_QUANTA, slow_memory=True)
    quanta(case, 24, {2: 100})
    return case


def sched_order_lone():
    case = lone_case("sched_order_lone", "Beam 24 with a weight of 4,000 bytes has one DRR "
                     "queue with a quantum of 100 bytes and packets of 1,000 to 1,500 bytes, "
                     "so that the queue alone on its list gains quanta one evaluation at a "
                     "time before each packet, while beams 25 and 26 with weights of 1,700 "
                     "and 2,300 bytes and DRR quanta of 1,500 to 3,000 bytes wait with "
                     "packets of 64 to 1,500 bytes. All three are queued behind XOFF and "
                     "released together. Beam 24 is not passed over while its queue gains "
                     "quanta.", 408)
    hold(case, LONE_WEIGHTS)
    flows = [(queue_of(24, 2), 60000, (1000, 1500))]
    flows += [(queue_of(beam, cls), 4 * LONE_WEIGHTS[beam], (64, 1500))
              for beam in (25, 26) for cls in DRR_CLASSES]
    case.preload(flows)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *LONE_WEIGHTS)
    return case


def sched_order_lone_join():
    case = lone_case("sched_order_lone_join", "Beams 25 and 26 with weights of 1,700 and "
                     "2,300 bytes and DRR quanta of 1,500 to 3,000 bytes are queued behind "
                     "XOFF and released. While they send, packets of 1,000 to 1,500 bytes "
                     "arrive back to back at beam 24 (weight 4,000 bytes), whose one DRR "
                     "queue has a quantum of 100 bytes, so that the queue alone on its list "
                     "gains quanta one evaluation at a time before each packet. Beam 24 is "
                     "not passed over while its queue gains quanta.", 411)
    hold(case, (25, 26))
    case.preload([(queue_of(beam, cls), 5 * LONE_WEIGHTS[beam], (64, 1500))
                  for beam in (25, 26) for cls in DRR_CLASSES])
    case.at(case.settled())
    case.xoff(0)
    case.pause(case.settled() + 300)
    case.preload([(queue_of(24, 2), 50000, (1000, 1500))])
    case.finish()
    case.check("wdrr", *LONE_WEIGHTS)
    return case


def sched_order_xoff_lone():
    weights = {8: 8000, 9: 1500, 10: 2500}
    held = 8
    case = order_case("sched_order_xoff_lone", "Beam 8 with a weight of 8,000 bytes has one "
                      "DRR queue with a quantum of 200 bytes and packets of 1,000 to 1,500 "
                      "bytes, beside beams 9 and 10 with weights of 1,500 and 2,500 bytes and "
                      "DRR quanta of 1,500 to 3,000 bytes, which are queued behind XOFF and "
                      "released before beam 8's packets arrive. Twelve times the sink raises beam "
                      "8's XOFF on one of its packet starts, before its queue has gained the "
                      "quanta for the next packet, and the host clears it 600 cycles later "
                      "while the other beams send. The released beam finishes its started "
                      "turn and is not passed over while its queue gains quanta.", 412,
                      weights, WHOLE_QUANTA, slow_memory=True)
    quanta(case, held, {2: 200})

    # Let beam 8 join while the others send, so that no release from reset meets its
    # queue gaining quanta
    hold(case, (9, 10))
    case.preload([(queue_of(beam, cls), 8 * weights[beam], (64, 1500))
                  for beam in (9, 10) for cls in DRR_CLASSES])
    begin = case.settled()
    case.at(begin)
    case.xoff(0)
    case.pause(begin + 300)
    case.preload([(queue_of(held, 2), 100000, (1000, 1500))])
    for episode in range(12):
        rise = begin + 2000 + 1500 * episode
        case.xoff_on_beat(rise, held)
        case.at(rise + 600)
        case.xoff(0)
    case.finish()
    case.check("wdrr", *weights, "resumed", held, 3)
    case.check("headroom", held, 12)
    return case


BUILDERS = [sched_order_walk, sched_order_walk_2, sched_order_walk_heads, sched_order_release,
            sched_order_xoff_flow, sched_order_xoff_walk, sched_order_strict_arrival,
            sched_order_strict_bucket, sched_order_commit, sched_order_commit_walk,
            sched_order_lone, sched_order_lone_join, sched_order_xoff_lone]


def main():
    return gen_shape.scenario_main("gen_sched_order", "Write the beam order scenarios.", BUILDERS)

if __name__ == "__main__":
    sys.exit(main())
