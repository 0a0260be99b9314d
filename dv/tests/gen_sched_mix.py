#!/usr/bin/env python3
# Mixed beam scheduling scenarios

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, mask_of, quanta, queue_of, memory, model  # noqa: E402


class MixCase(ShapeCase):
    TOOL = "gen_sched_mix.py"


def interleave(case, flows):
    """Back-to-back packets of (queue, count, (low, high)) flows, mixed at random"""
    pending = []
    for queue, count, (low, high) in flows:
        pending += [(queue, low, high)] * count
    case.rng.shuffle(pending)
    for queue, low, high in pending:
        case.packet(queue, case.rng.randint(low, high), idle=0)


# Both tiers at once

def sched_mix_tiers():
    weights = {3: 1500, 4: 3000, 6: 4500}
    rates = {2: 1e9, 5: 5e8}
    case = MixCase("sched_mix_tiers", "Beams 2 and 5 with a CIR of 1 Gb/s and 0.5 Gb/s and a "
                   "PIR of 0 are served by the CIR tier alone, between the weighted DRR "
                   "decisions of beams 3, 4 and 6 with weights 1,500, 3,000 and 4,500 bytes. "
                   "Each PIR beam has three DRR queues with quanta of 300, 700 and 1,100 "
                   "bytes. The decisions of the CIR tier leave the PIR tier's turns alone, and "
                   "the CIR beams keep their rates.", 301)
    memory(case)
    for beam, rate in rates.items():
        case.beam(beam, cir=rate, pir=0)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        quanta(case, beam, {2: 300, 3: 700, 4: 1100})
    case.commit()
    case.xoff(mask_of(list(weights) + list(rates)))
    case.start()

    # Hold about 60 turns of the PIR beams and enough CIR traffic to outlast them
    flows = [(queue_of(beam, 2 + cls), 60 * weight // 3 // 288, (64, 512))
             for beam, weight in weights.items() for cls in range(3)]
    flows += [(queue_of(beam), 200 if rate > 6e8 else 100, (64, 512))
              for beam, rate in rates.items()]
    interleave(case, flows)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights, "cir", *rates)
    for beam in rates:
        case.check("beamrate", beam, "CIR", "1.0")
    for beam in weights:
        case.check("shares", beam, "3")
    return case


# Strict and DRR classes in the same beams

def sched_mix_classes():
    lengths = {8: 128, 9: 200, 10: 320}
    weights = {8: 2000, 9: 3500, 10: 6000}
    case = MixCase("sched_mix_classes", "Beams 8, 9 and 10 with weights 2,000, 3,500 and "
                   "6,000 bytes each carry classes 0 and 1 and three DRR queues with quanta "
                   "of 256, 512 and 1,024 bytes, every packet of a beam the same length. "
                   "After the backlog is released, bursts of class 0 and class 1 packets "
                   "arrive while the DRR queues are still backlogged. A strict packet that "
                   "leaves ahead of the waiting DRR packets keeps its beam on the list, so "
                   "the beam keeps its deficit and its turn.", 302)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        quanta(case, beam, {2: 256, 3: 512, 4: 1024})
    case.commit()
    case.xoff(mask_of(weights))
    case.start()

    flows = []
    for beam, length in lengths.items():
        count = 60 * weights[beam] // length // 5
        flows += [(queue_of(beam, cls), count, (length, length)) for cls in (2, 3, 4)]
        flows += [(queue_of(beam, cls), count // 4, (length, length)) for cls in (0, 1)]
    interleave(case, flows)
    begin = case.settled()
    case.at(begin)
    case.xoff(0)

    # Strict bursts into the running backlog
    for burst in range(12):
        case.pause(begin + 400 + 700 * burst)
        beam = list(lengths)[burst % 3]
        for _ in range(case.rng.randint(2, 4)):
            case.packet(queue_of(beam, burst // 3 % 2), lengths[beam], idle=0)
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights)
    for beam in weights:
        case.check("shares", beam, "3")
    return case


# XOFF on several beams while they are backlogged

def sched_mix_xoff():
    weights = {16: 1000, 17: 2500, 18: 4000, 19: 6000}
    case = MixCase("sched_mix_xoff", "Beams 16 to 19 with weights 1,000, 2,500, 4,000 and "
                   "6,000 bytes stay backlogged while the host sets a new XOFF mask over "
                   "them every 300 to 1,200 cycles, holding none, one or several beams at "
                   "once. A held beam keeps its place, deficit and started turn, and at "
                   "most 9,216 bytes of it leave after each rise.", 303)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.commit()
    case.xoff(mask_of(weights))
    case.start()
    case.preload([(queue_of(beam), 36 * weight, (64, 384)) for beam, weight in weights.items()])
    begin = case.settled()
    case.at(begin)
    case.xoff(0)

    # Random masks, with every beam free again at the end so that the backlog drains
    clock = begin
    for _ in range(64):
        clock += case.rng.randint(300, 1200)
        case.at(clock)
        case.xoff(mask_of(beam for beam in weights if case.rng.random() < 0.4))
    case.at(clock + 800)
    case.xoff(0)
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights, "resumed", 19, 3, "resumed", 18, 3)
    for beam in weights:
        case.check("headroom", beam)
    return case


# Weights and quanta committed under backlog

def sched_mix_commit():
    weights = {20: 1500, 21: 2500, 22: 3500, 23: 4500}
    case = MixCase("sched_mix_commit", "Beams 20 to 23 with weights 1,500 to 4,500 bytes and "
                   "three DRR queues each stay backlogged while one COMMIT raises beam 21's "
                   "weight to 6,000, lowers beam 23's to 1,000 and changes the quanta of "
                   "beam 20. Turns that start after the copy of the banks take the new "
                   "weights, and a turn in between the old or the new one.", 304)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        quanta(case, beam, {2: 400, 3: 800, 4: 1200})
    case.commit()
    case.xoff(mask_of(weights))
    case.start()
    flows = []
    for beam, weight in weights.items():
        total = 40 * (6000 if beam == 21 else weight)
        flows += [(queue_of(beam, cls), total // 3 // 224, (64, 384)) for cls in (2, 3, 4)]
    interleave(case, flows)
    begin = case.settled()
    case.at(begin)
    case.xoff(0)
    case.at(begin + 9000)
    case.beam(21, weight=6000)
    case.beam(23, weight=1000)
    quanta(case, 20, {2: 1200, 3: 800, 4: 400})
    case.commit()
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights, "newweight", 21, 5,
               "newweight", 23, 5)
    return case


# Small and large packets against small weights

def sched_mix_sizes():
    weights = {12: 1000, 13: 2000, 14: 3000, 15: 5000}
    case = MixCase("sched_mix_sizes", "Beams 12 to 15 with weights of 1,000, 2,000, 3,000 and "
                   "5,000 bytes, each with a DRR queue of 64-byte packets and one of "
                   "1,500-byte packets at quanta of 1,500 bytes. A beam whose weight is below "
                   "its 1,500-byte candidate ends its turn at once and keeps its deficit, and "
                   "the copies leave in the exact order of the rule.", 306)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        quanta(case, beam, {2: 1500, 3: 1500})
    case.commit()
    case.xoff(mask_of(weights))
    case.start()
    flows = []
    for beam, weight in weights.items():
        flows += [(queue_of(beam, 2), 40 * weight // 2 // 64, (64, 64)),
                  (queue_of(beam, 3), 40 * weight // 2 // 1500, (1500, 1500))]
    interleave(case, flows)
    case.at(case.settled())
    case.xoff(0)
    case.finish()
    # Check no byte shares, because a deficit of up to a weight plus 1,500 bytes moves
    # beam 12's share by more than 1% over 40 turns even in the order of the rule
    case.check("wdrr", *weights, "unfinished", *weights)
    return case


# 16 Mpps with beams that keep running empty

def sched_mix_mpps():
    weights = {24: 300, 25: 600, 26: 900, 27: 1200}
    case = MixCase("sched_mix_mpps", "64-byte packets at 16 Mpps in bursts of one to four "
                   "to beams 24 to 27 drawn at random, with weights of 300 to 1,200 bytes "
                   "and a class 0 and a DRR queue in each beam, so that every beam runs "
                   "empty after most bursts and joins the beam list again. Memory reads "
                   "after 1 us and 10% of beats stalled. The output must keep 16 Mpps, in "
                   "the weighted DRR order.", 305)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.commit()
    case.start()
    beams = list(weights)
    sent = 0
    while sent < 2400:
        beam = case.rng.choice(beams)
        for _ in range(case.rng.randint(1, 4)):
            cls = 0 if case.rng.random() < 0.25 else 2
            case.packet(queue_of(beam, cls), 64, idle=0)
            sent += 1
    case.finish()
    case.check("rate", 16, "Mpps")
    case.check("wdrr", *weights)
    return case


BUILDERS = [sched_mix_tiers, sched_mix_classes, sched_mix_xoff, sched_mix_commit,
            sched_mix_sizes, sched_mix_mpps]


def main():
    return gen_shape.scenario_main("gen_sched_mix", "Write the mixed beam scheduling scenarios.", BUILDERS)

if __name__ == "__main__":
    sys.exit(main())
