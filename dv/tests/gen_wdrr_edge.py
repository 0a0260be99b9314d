#!/usr/bin/env python3
# Exact fits of the beam weighted DRR

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, mask_of, quanta, queue_of, memory  # noqa: E402


# A link bucket this shallow at the reset rate keeps every beam's unfinished bytes below
# 4,096 plus one packet, so the 9,216-byte rule never holds a beam when packets longer
# than 96 bytes make the output lag the decisions
LINK_DEPTH = 4096


class EdgeCase(ShapeCase):
    TOOL = "gen_wdrr_edge.py"


def edge_case(name, title, seed, weights, classes=1, shallow=False):
    """PIR beams with their weights, held by XOFF while the backlog is queued. With more
    than one class, every DRR queue of a beam gets a quantum of the beam's weight."""
    case = EdgeCase(name, title, seed)
    memory(case)
    if shallow:
        case.link(depth=LINK_DEPTH)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        if classes > 1:
            quanta(case, beam, dict((2 + cls, weight) for cls in range(classes)))
    case.commit()
    case.xoff(mask_of(weights))
    case.start()
    return case


def interleave(case, flows, classes=1):
    """Back-to-back packets of (beam, lengths) flows, each spread evenly over the run.
    Packet n of a beam goes to its DRR class 2 + n % classes."""
    order = []
    for beam, lengths in flows:
        order += [(position / len(lengths), beam, position, length)
                  for position, length in enumerate(lengths)]
    for _, beam, position, length in sorted(order):
        case.packet(queue_of(beam, 2 + position % classes), length, idle=0)


def rounds(lengths, weight, count):
    """The first lengths that carry the beam's bytes of count turns"""
    taken = []
    total = 0
    for length in lengths:
        if total >= weight * count:
            break
        taken.append(length)
        total += length
    return taken


# Queue at least 4,800 cycles of decisions behind XOFF before the feed starts. The model
# takes a packet as visible up to 3,000 cycles after its last beat, so with a shorter
# backlog the replay must also take each beam as emptied and rejoined, and its
# explanations multiply past the check's time limit.

def release_and_feed(case):
    """Clear XOFF once the backlog is queued, and go on feeding from that cycle"""
    begin = case.release()
    case.pause(begin)
    return begin


def fit_lengths(rng, weight, count, low, high):
    """Lengths in [low, high] that mostly fit a beam's deficit exactly. The beam's own
    deficit depends only on its weight and lengths, so it is followed here: a head of
    exactly the deficit left in the turn, of the deficit plus the weight (the next turn's
    exact fit), or one byte above the deficit (a turn that ends by one byte)."""
    deficit = 0
    started = False
    lengths = []
    for _ in range(count):
        options = [deficit + weight, deficit + 1]
        if started and deficit > 0:
            options += [deficit, deficit]
        options = [length for length in options if low <= length <= high]
        if options and rng.random() < 0.85:
            length = rng.choice(options)
        else:
            length = rng.randint(low, high)
        lengths.append(length)

        # Follow the turns of the rule until the head is sent
        while True:
            if not started:
                deficit += weight
                started = True
                if length <= deficit:
                    break
                started = False
            elif length <= deficit:
                break
            else:
                started = False
        deficit -= length
    return lengths


def shares_and_order(case, weights):
    case.finish()
    case.check("wdrr", *weights)
    case.check("beamshares", "1.0", *weights)


def fixed_case(name, title, seed, weights, length, first, later, classes=1):
    """Fixed-length packets a beam, the bytes of first turns queued behind XOFF and those
    of later turns fed at the input's full rate"""
    case = edge_case(name, title, seed, weights, classes=classes, shallow=length > 96)
    interleave(case, [(beam, rounds([length] * 2000, weight, first))
                      for beam, weight in weights.items()], classes)
    release_and_feed(case)
    interleave(case, [(beam, rounds([length] * 2000, weight, later))
                      for beam, weight in weights.items()], classes)
    shares_and_order(case, weights)
    return case


def drawn_feed(case, weights, drawn, first, total):
    """Queue the drawn lengths of each beam's first turns behind XOFF and feed those of
    the turns up to total at the input's full rate"""
    flows = [(beam, rounds(lengths, weights[beam], total)) for beam, lengths in drawn.items()]
    split = dict((beam, len(rounds(lengths, weights[beam], first)))
                 for beam, lengths in drawn.items())
    interleave(case, [(beam, lengths[:split[beam]]) for beam, lengths in flows])
    release_and_feed(case)
    interleave(case, [(beam, lengths[split[beam]:]) for beam, lengths in flows])
    shares_and_order(case, weights)
    return case


# Weights equal to the packet length

def wdrr_edge_two_64():
    return fixed_case("wdrr_edge_two_64", "Beams 31 and 0, across the end of the ring, with "
                      "weights of 64 bytes and one queue of 64-byte packets each. Every turn "
                      "starts with a deficit of 0 and fits its head exactly, so the beams "
                      "alternate. 400 packets a beam are queued behind XOFF and 400 more a "
                      "beam follow a packet every 6 cycles, so that the next head of the beam "
                      "just chosen is loaded right before the decision that looks at it.", 401,
                      {31: 64, 0: 64}, 64, 400, 400)


def wdrr_edge_two_128():
    return fixed_case("wdrr_edge_two_128", "Beams 6 and 7 with weights of 128 bytes and one "
                      "queue of 128-byte packets each, 300 a beam queued behind XOFF and 300 "
                      "more a beam fed at the input's full rate. Every turn fits its head "
                      "exactly. A link bucket of 4,096 bytes keeps the 9,216-byte rule from "
                      "holding a beam while the output lags the decisions.", 402,
                      {6: 128, 7: 128}, 128, 300, 300)


def wdrr_edge_three_128():
    return fixed_case("wdrr_edge_three_128", "Beams 9 to 11 with weights of 128 bytes and "
                      "one queue of 128-byte packets each, 200 a beam queued behind XOFF and "
                      "200 more a beam fed at the input's full rate. Every turn fits its head "
                      "exactly. A link bucket of 4,096 bytes keeps the 9,216-byte rule from "
                      "holding a beam while the output lags the decisions.", 403,
                      {9: 128, 10: 128, 11: 128}, 128, 200, 200)


def wdrr_edge_eight_64():
    return fixed_case("wdrr_edge_eight_64", "Beams 16 to 23 with weights of 64 bytes, each "
                      "with three DRR queues of quantum 64 bytes, so that a beam always has a "
                      "head and decisions come every 6 cycles. 64-byte packets, 100 a beam "
                      "queued behind XOFF and 250 more a beam fed a packet every 6 cycles. "
                      "Every beam turn and every queue turn fits its head exactly.", 404,
                      dict((beam, 64) for beam in range(16, 24)), 64, 100, 250, classes=3)


def wdrr_edge_eight_mixed():
    beams = [28, 29, 30, 31, 0, 1, 2, 3]
    draw = random.Random(405)
    weights = dict((beam, draw.randint(40, 96)) for beam in beams)
    drawn = dict((beam, fit_lengths(draw, weight, 1000, 40, 96))
                 for beam, weight in weights.items())
    case = edge_case("wdrr_edge_eight_mixed", "Beams 28 to 31 and 0 to 3, across the end of "
                     "the ring, with weights of 40 to 96 bytes drawn at random (%s) and one "
                     "queue each. Packet lengths of 40 to 96 bytes are drawn so that most "
                     "heads fit the beam's deficit exactly, either the deficit left in the "
                     "turn or the renewed deficit, or miss it by one byte. The bytes of 160 "
                     "turns a beam are queued behind XOFF, and those of 320 more follow a "
                     "packet every 6 cycles." % ", ".join("%d" % weights[beam] for beam in beams),
                     405, weights)
    return drawn_feed(case, weights, drawn, 160, 480)


# Weights one byte off the packet length


def wdrr_edge_off_64():
    return fixed_case("wdrr_edge_off_64", "Beams 4 to 6 with weights of 63, 64 and 65 bytes and "
                      "one queue of 64-byte packets each. Beam 4 misses its first turn by one "
                      "byte and then fits with one byte less each time, beam 6 keeps one byte "
                      "more each turn and sends two packets in every 64th turn. The bytes of 300 "
                      "turns a beam are queued behind XOFF and those of 350 more follow a packet "
                      "every 6 cycles.", 406, {4: 63, 5: 64, 6: 65}, 64, 300, 350)


def wdrr_edge_off_128():
    return fixed_case("wdrr_edge_off_128", "Beams 13 to 15 with weights of 127, 128 and 129 "
                      "bytes and one queue of 128-byte packets each. The bytes of 200 turns a "
                      "beam are queued behind XOFF and those of 250 more follow at the input's "
                      "full rate. A link bucket of 4,096 bytes keeps the 9,216-byte rule from "
                      "holding a beam while the output lags the decisions.", 407,
                      {13: 127, 14: 128, 15: 129}, 128, 200, 250)


# Heads that change length

def wdrr_edge_heads():
    weights = {12: 200, 13: 100, 14: 150}
    draw = random.Random(408)
    drawn = {12: [136, 64] * 1000, 13: [64, 136] * 1000,
             14: fit_lengths(draw, weights[14], 1000, 40, 200)}
    case = edge_case("wdrr_edge_heads", "Beams 12 to 14 with weights of 200, 100 and 150 "
                     "bytes and one queue each, whose heads change length. Beam 12 "
                     "alternates 136 and 64 bytes, so the pop of its 136-byte packet shows a "
                     "64-byte head that fits the 64 bytes left in the turn exactly. Beam 13 "
                     "alternates 64 and 136 bytes, so its 136-byte head misses the 36 bytes "
                     "left and fits the renewed deficit of 136 exactly. Beam 14 has lengths "
                     "of 40 to 200 bytes drawn so that most heads fit exactly. The bytes of "
                     "200 turns a beam are queued behind XOFF and those of 250 more follow at "
                     "the input's full rate, on a link bucket of 4,096 bytes that keeps the "
                     "9,216-byte rule from holding a beam.", 408, weights, shallow=True)
    return drawn_feed(case, weights, drawn, 200, 450)


# XOFF on another beam

def wdrr_edge_xoff():
    weights = {24: 64, 25: 100, 26: 64}
    held = 26
    case = edge_case("wdrr_edge_xoff", "Beam 24 (weight 64 bytes, 64-byte packets) and beam "
                     "25 (weight 100 bytes, packets of 64 and 136 bytes in turn) fit their "
                     "heads exactly while the XOFF of beam 26 (weight 64 bytes, 64-byte "
                     "packets) rises and falls. The sink raises it on a packet start of beam "
                     "26 eight times and the host clears it 400 cycles later, and four more "
                     "times the host raises and clears it itself. The held beam keeps its "
                     "place in the ring. The whole backlog of 900 packets a beam is queued "
                     "behind XOFF first.", 409, weights)
    interleave(case, [(24, [64] * 900), (25, [64, 136] * 450), (26, [64] * 900)])
    begin = release_and_feed(case)
    for episode in range(8):
        rise = begin + 600 + 1200 * episode
        case.xoff_on_beat(rise, held)
        case.at(rise + 400)
        case.xoff(0)
    for episode in range(4):
        rise = begin + 10500 + 900 * episode
        case.at(rise)
        case.xoff(1 << held)
        case.at(rise + 333 + 7 * episode)
        case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    case.check("beamshares", "1.0", 24, 25)
    case.check("headroom", held, 8)
    return case


# New weights by COMMIT

def commit_case(name, title, seed, held):
    weights = {20: 64, 21: 64, 22: 128}
    renewed = {20: 128, 21: 128, 22: 127}
    lengths = {20: 64, 21: 128, 22: 128}
    case = edge_case(name, title, seed, weights, shallow=True)
    interleave(case, [(beam, rounds([lengths[beam]] * 2000, weights[beam] + renewed[beam], 250))
                      for beam in weights])
    begin = release_and_feed(case)
    case.at(begin + 2500)
    if held:
        case.xoff(mask_of(weights))
    for beam, weight in renewed.items():
        case.beam(beam, weight=weight)
    case.commit()
    if held:
        case.xoff(0)
    case.finish()
    case.check("wdrr", *weights, "newweight", 20, 5, "newweight", 21, 5, "newweight", 22, 5)
    return case


def wdrr_edge_commit():
    return commit_case("wdrr_edge_commit", "Beam 20 (64-byte packets) with a weight of 64 "
                       "bytes, beam 21 (128-byte packets) with 64, whose head fits the "
                       "renewed deficit of every second turn exactly, and beam 22 (128-byte "
                       "packets) with 128, all queued behind XOFF first on a link bucket of "
                       "4,096 bytes. While they stay "
                       "backlogged a COMMIT sets the weights to 128, 128 and 127, so that "
                       "beam 20 fits two heads a turn exactly, beam 21 one, and beam 22 misses "
                       "by one byte. Turns that start after the copy of the banks take the "
                       "new weights.", 410, False)


def wdrr_edge_commit_held():
    return commit_case("wdrr_edge_commit_held", "The weights of wdrr_edge_commit change from "
                       "64, 64 and 128 bytes to 128, 128 and 127 by a COMMIT while every beam "
                       "is held by XOFF, so the turns started before it keep their deficits "
                       "and every turn after it takes a new weight.", 411, True)


BUILDERS = [wdrr_edge_two_64, wdrr_edge_two_128, wdrr_edge_three_128, wdrr_edge_eight_64,
            wdrr_edge_eight_mixed, wdrr_edge_off_64, wdrr_edge_off_128, wdrr_edge_heads,
            wdrr_edge_xoff, wdrr_edge_commit, wdrr_edge_commit_held]


def main():
    return gen_shape.scenario_main("gen_wdrr_edge", "Write the exact fit beam order scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
