#!/usr/bin/env python3
# Reduced beam order scenarios

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, queue_of, memory  # noqa: E402


class ReducedCase(ShapeCase):
    TOOL = "gen_sched_reduced.py"


def held_case(name, title, seed, weights, quanta):
    """Beams with their weights and DRR quanta, held by XOFF until the backlog is queued"""
    case = ReducedCase(name, title, seed)
    memory(case)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
        for cls, quantum in quanta.get(beam, {}).items():
            case.ind("WRITE", "SCHED_QUEUE", "QUANTUM", queue_of(beam, cls), quantum)
    case.commit()
    case.xoff(sum(1 << beam for beam in weights))
    case.start()
    return case


def queue_lengths(case, flows):
    """Packets of (queue, lengths) flows, one queue after the other"""
    for queue, lengths in flows:
        for length in lengths:
            case.packet(queue, length, idle=0)


def random_lengths(case, count, low, high):
    return [case.rng.randint(low, high) for _ in range(count)]


# A long copy, then short copies from the beam's other DRR queue

def sched_reduced_sizes():
    weights = {12: 1000, 15: 5000}
    case = held_case("sched_reduced_sizes", "Beam 12 (weight 1,000 bytes) holds twenty 64-byte "
                     "packets in class 2. Beam 15 (weight 5,000 bytes) holds two 1,500-byte "
                     "packets in class 3, queued first, and 28 packets of 64 bytes in class 2, "
                     "at quanta of 1,500 bytes. Two copies after its second 1,500-byte copy, beam "
                     "15's turn still holds 400 bytes, so its next 64-byte copy goes before "
                     "beam 12.",
                     306, weights, dict((beam, {2: 1500, 3: 1500}) for beam in weights))
    queue_lengths(case, [(queue_of(12, 2), [64] * 20), (queue_of(15, 3), [1500] * 2),
                         (queue_of(15, 2), [64] * 28)])
    case.release()
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights)
    return case


# DRR queues that fail their turns between two decisions of a beam

def sched_reduced_walk():
    weights = {4: 3000, 6: 4500}
    case = held_case("sched_reduced_walk", "Beam 4 (weight 3,000 bytes) holds 40 packets of 100 "
                     "bytes in class 5 (quantum 700) and three 1,000-byte packets in each of "
                     "classes 2 to 4 (quantum 300). Beam 6 (weight 4,500 bytes) holds 40 "
                     "packets of 200 bytes. The first three times that class 5 ends its turn, "
                     "classes 2 to 4 fail theirs before class 5 sends again, and beam 4's turn "
                     "of 3,000 bytes still covers that copy.", 301, weights,
                     {4: {2: 300, 3: 300, 4: 300, 5: 700}, 6: {2: 1100}})
    queue_lengths(case, [(queue_of(4, 5), [100] * 40), (queue_of(4, 2), [1000] * 3),
                         (queue_of(4, 3), [1000] * 3), (queue_of(4, 4), [1000] * 3),
                         (queue_of(6, 2), [200] * 40)])
    case.release()
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights)
    return case


def sched_reduced_walk_mixed():
    weights = {4: 3000, 6: 4500}
    case = held_case("sched_reduced_walk_mixed", "Beam 4 (weight 3,000 bytes) holds twenty "
                     "1,000-byte packets in class 2 (quantum 300) and 200 packets of 100 bytes "
                     "in class 3 (quantum 700), and beam 6 (weight 4,500 bytes) 200 packets of "
                     "200 bytes, all arriving in a random order. Class 2 fails two or three "
                     "turns between its copies, and each beam sends while its turn covers its "
                     "copy.", 301, weights, {4: {2: 300, 3: 700}, 6: {2: 1100}})
    pending = [(queue_of(4, 2), 1000)] * 20 + [(queue_of(4, 3), 100)] * 200 + \
        [(queue_of(6, 2), 200)] * 200
    case.rng.shuffle(pending)
    for queue, length in pending:
        case.packet(queue, length, idle=0)
    case.release()
    case.finish()
    case.check("wdrr", *weights, "unfinished", *weights)
    return case


# A COMMIT that changes no parameter, under backlog

def sched_reduced_commit_copy():
    weights = {20: 1500, 21: 2500}
    case = held_case("sched_reduced_commit_copy", "Beams 20 and 21 with weights 1,500 and "
                     "2,500 bytes and three DRR queues each (quanta 400, 800 and 1,200 bytes) "
                     "stay backlogged while a COMMIT that changes no quantum and no weight "
                     "starts the copy of the banks. Decisions during the copy keep the order "
                     "of the rule.", 126, weights,
                     dict((beam, {2: 400, 3: 800, 4: 1200}) for beam in weights))
    pending = []
    for beam, weight in weights.items():
        for cls in (2, 3, 4):
            pending += [(queue_of(beam, cls), length) for length in
                        random_lengths(case, 20 * weight // 3 // 224, 64, 384)]
    case.rng.shuffle(pending)
    for queue, length in pending:
        case.packet(queue, length, idle=0)
    begin = case.release()
    case.at(begin + 2000)
    case.commit()
    case.finish()
    case.check("wdrr", *weights)
    return case


def sched_reduced_commit_end():
    weights = {28: 2000, 29: 3000}
    case = held_case("sched_reduced_commit_end", "Beams 28 and 29 with weights 2,000 and 3,000 "
                     "bytes and one queue each stay backlogged while a COMMIT that changes no "
                     "parameter copies the banks. The decisions around the end of the copy "
                     "keep the order of the rule.", 126, weights, {})
    case.preload([(queue_of(28), 15000, (64, 256)), (queue_of(29), 20000, (64, 256))])
    begin = case.release()
    case.at(begin + 1000)
    case.commit()
    case.finish()
    case.check("wdrr", *weights)
    return case


def sched_reduced_commit_small():
    weights = {28: 2000, 29: 3000}
    case = held_case("sched_reduced_commit_small", "Beams 28 and 29 with weights 2,000 and "
                     "3,000 bytes and one queue each of 64-byte packets stay backlogged while a "
                     "COMMIT that changes no parameter copies the banks. The decisions during "
                     "the copy keep the order of the rule.", 126, weights, {})
    case.preload([(queue_of(28), 30000, (64, 64)), (queue_of(29), 40000, (64, 64))])
    begin = case.release()
    case.at(begin + 2000)
    case.commit()
    case.finish()
    case.check("wdrr", *weights)
    return case


# A beam that joins between two decisions that send nothing

def sched_reduced_join_pass():
    weights = {4: 100, 6: 1000}
    leads = list(range(164, 129, -2))
    case = ReducedCase("sched_reduced_join_pass", "Beam 4 (weight 100 bytes) holds a "
                       "1,500-byte and a 64-byte packet behind XOFF, and beam 6 (weight 1,000 "
                       "bytes) gets a 1,500-byte packet %d to %d cycles before the release. "
                       "Beam 4 needs 15 decisions that send nothing before its first copy, and "
                       "in some of the %d episodes beam 6 joins during them, one decision "
                       "before beam 4's copy. Beam 6 then goes ahead of the 64-byte copy with "
                       "the weight of that one decision." % (leads[0], leads[-1], len(leads)),
                       301)
    # Keep the memory free of stalls, so that beam 6 joins in a known decision slot
    case.cmd("mem_latency", 96, 96)
    for beam, weight in weights.items():
        case.beam(beam, weight=weight)
    case.commit()
    case.xoff(1 << 4)
    case.start()

    # Release beam 4 well after the model's visibility bound of its packets
    for number, lead in enumerate(leads):
        base = 4000 + number * 6000
        if number:
            case.at(base)
            case.xoff(1 << 4)
        case.pause(base + 100)
        case.packet(queue_of(4, 0), 1500, idle=0)
        case.packet(queue_of(4, 0), 64, idle=0)
        case.pause(base + 3500 - lead)
        case.packet(queue_of(6, 0), 1500, idle=0)
        case.at(base + 3500)
        case.xoff(0)
    case.finish()
    case.check("wdrr", *weights)
    return case


BUILDERS = [sched_reduced_sizes, sched_reduced_walk, sched_reduced_walk_mixed,
            sched_reduced_commit_copy, sched_reduced_commit_end, sched_reduced_commit_small,
            sched_reduced_join_pass]


def main():
    return gen_shape.scenario_main("gen_sched_reduced", "Write the reduced beam order scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
