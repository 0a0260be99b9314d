#!/usr/bin/env python3
# DRR boundary scenarios within one beam

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_shape import ShapeCase, mask_of, quanta, queue_of, memory, model  # noqa: E402

IND_DATA0 = 0x088
DRR_CLASSES = range(2, model.CLASSES)


class EdgeCase(ShapeCase):
    TOOL = "gen_drr_edge.py"


def held_case(name, title, seed, beam, values, slow_memory=False):
    """One beam with its DRR quanta committed and held by XOFF while its backlog is queued"""
    case = EdgeCase(name, title, seed)
    if slow_memory:
        memory(case)
    quanta(case, beam, values)
    case.commit()
    case.xoff(mask_of([beam]))
    case.start()
    return case


def queue_all(case, beam, flows):
    """Packets of (class, lengths) flows, one flow after the other"""
    for cls, lengths in flows:
        for length in lengths:
            case.packet(queue_of(beam, cls), length, idle=0)


def read_deficits(case, beam, expected):
    for cls, value in expected.items():
        case.ind("READ", "SCHED_QUEUE", "DEFICIT", queue_of(beam, cls), expected=value)


def drain(case, beam, classes):
    """Drain, read every listed deficit as 0 and end the run"""
    case.cmd("drain")
    read_deficits(case, beam, dict((cls, 0) for cls in classes))
    case.rd(gen_shape.FREE_BUFFERS, model.BUFFERS)
    case.cmd("end")


def finish(case, beam, classes):
    drain(case, beam, classes)
    case.check("static", beam)
    return case


def refill(case, beam):
    """Hold the beam again once the backlog before has left, and queue the next one later"""
    begin = case.settled() + 20000
    case.pause(begin)
    case.at(begin - 1000)
    case.xoff(mask_of([beam]))


def blocked_read(case, beam, flows, expected):
    """A second backlog after the first has left, released with the sink stopped so that
    the 9,216-byte rule holds the beam at a known point, where the deficits are read"""
    refill(case, beam)
    queue_all(case, beam, flows)
    case.cmd("tready", beam, 0)
    case.release()
    case.cmd("wait", 3000)
    read_deficits(case, beam, expected)
    case.cmd("tready", beam, 100)


# Next packet exactly equal to the deficit left

def drr_edge_equal():
    beam = 9
    case = held_case("drr_edge_equal", "Beam 9 holds three DRR queues. Class 2 (quantum 500) "
                     "sends 200 then 300 bytes in its first turn, 500 at a deficit of 0 in its "
                     "second, and the customer's 200 then 750 bytes (deficit 300, then 800), "
                     "after which a 50-byte packet equal to the deficit left goes in the same "
                     "turn. It ends with 499 and 1 byte, which empty it exactly. Class 3 "
                     "(quantum 500) sends five 100-byte packets a turn, and class 4 (quantum "
                     "1,000) 333 and 667, 1,000, then 999 and 1. A second backlog with the sink "
                     "stopped sends 200 and 300 bytes from class 2 alone, which leaves 0. The "
                     "queue then fails 17 turns against its 9,000-byte head, and the 18th, "
                     "which the 9,216-byte rule holds, meets it exactly. A turn under way reads "
                     "what the last decision left, so the queue reads 8,500.", 901, beam, {2: 500, 3: 500, 4: 1000})
    queue_all(case, beam, [(2, [200, 300, 500, 200, 750, 50, 499, 1]), (3, [100] * 30),
                           (4, [333, 667, 1000, 999, 1])])
    case.release()
    blocked_read(case, beam, [(2, [200, 300, 9000, 64])], {2: 8500, 3: 0, 4: 0})
    return finish(case, beam, (2, 3, 4))


# Next packet one byte above the deficit left

def drr_edge_over():
    beam = 10
    case = held_case("drr_edge_over", "Beam 10 holds three DRR queues. Class 2 (quantum 500) "
                     "sends 200 bytes, and its 301-byte packet, one byte above the 300 left, "
                     "waits for the next turn (800). Its 500 and 501-byte packets are each one "
                     "byte above what is left, it fails a whole turn at 998 against 1,000 bytes "
                     "and ends with 1 byte. Class 4 (quantum 700) sends 701 bytes in its second "
                     "turn, 700 against 699 in its third and 1,401 in its fifth. Class 3 "
                     "(quantum 500) sends 100-byte packets. A second backlog with the sink "
                     "stopped sends 200 bytes from class 2 alone, then 301 at 800, which "
                     "leaves 499. The queue then gains quanta up to 8,999, one byte short of its "
                     "9,000-byte head, and reads 8,999 while the 9,216-byte rule holds the turn "
                     "that sends it.", 902, beam, {2: 500, 3: 500, 4: 700})
    queue_all(case, beam, [(2, [200, 301, 500, 501, 1000, 1]), (3, [100] * 40),
                           (4, [701, 700, 1401])])
    case.release()
    blocked_read(case, beam, [(2, [200, 301, 9000, 64])], {2: 8999, 3: 0, 4: 0})
    return finish(case, beam, (2, 3, 4))


# Packets equal to the quantum at a deficit of 0

QUANTUM_PACKETS = {2: 64, 3: 500, 4: 1500, 5: 9216, 6: 4097, 7: 1}


def drr_edge_quantum():
    beam = 11
    case = held_case("drr_edge_quantum", "Beam 11 holds six DRR queues with quanta of 64, "
                     "500, 1,500, 9,216, 4,097 and 1 byte. Each queue's first packet equals its "
                     "quantum and must leave in its first turn, as must the next one of the same "
                     "length in the turn after. A packet one byte longer then waits for a second "
                     "turn, and one that equals the deficit left follows it in that turn. The "
                     "9,216-byte queue sends three packets of its quantum, one a turn.", 903,
                     beam, QUANTUM_PACKETS)
    flows = []
    for cls, quantum in QUANTUM_PACKETS.items():
        if quantum == model.MAX_PACKET:
            flows.append((cls, [quantum] * 3))
        else:
            flows.append((cls, [quantum, quantum, quantum + 1, quantum - 1 or 1]))
    queue_all(case, beam, flows)
    case.release()
    return finish(case, beam, QUANTUM_PACKETS)


# Lengths drawn at the fit boundary of every turn

FIT_QUANTA = (64, 100, 500, 640, 777, 1500, 2048, 3001)


def boundary_lengths(rng, quantum, count):
    """Lengths that meet the deficit of a queue's turn exactly, miss it by one byte, equal
    the quantum at a deficit of 0, or fall either side of it, the last one emptying the
    queue exactly at the end of a turn"""
    lengths = []
    deficit = quantum
    for number in range(count):
        last = number == count - 1
        kind = "equal" if last else rng.choice(("equal", "equal", "over", "over", "below",
                                                 "above"))
        if deficit == 0 and not last:
            kind = rng.choice(("quantum", "quantum", "over", "above"))
        if kind == "equal" and deficit >= 1:
            length = deficit
        elif kind == "quantum" or (kind == "equal" and deficit == 0):
            length = quantum
        elif kind == "over":
            length = deficit + 1
        elif kind == "below" and deficit >= 2:
            length = rng.randint(1, deficit - 1)
        else:
            length = rng.randint(deficit + 1, deficit + 2 * quantum)
        length = min(length, model.MAX_PACKET)

        # Empty the queue exactly even where the deficit is above the longest packet
        while last and deficit > model.MAX_PACKET:
            lengths.append(model.MAX_PACKET)
            deficit -= model.MAX_PACKET
            length = deficit
        lengths.append(length)

        # Follow the queue's own turns, which no other queue changes
        while length > deficit:
            deficit += quantum
        deficit -= length
    return lengths


def fit(name, seed, beam):
    case = EdgeCase(name, "Beam %d holds six DRR queues with quanta drawn among 64, 100, 500, "
                    "640, 777, 1,500, 2,048 and 3,001 bytes. Each queue gets 40 packets whose "
                    "lengths follow its own deficit: exactly the deficit left, one byte above "
                    "it, the quantum at a deficit of 0, or a length drawn below or above, and "
                    "the last packet empties the queue exactly at the end of a turn. The "
                    "copies must leave in the exact order of the DRR rule." % beam, seed)
    values = dict((cls, case.rng.choice(FIT_QUANTA)) for cls in DRR_CLASSES)
    quanta(case, beam, values)
    case.commit()
    case.xoff(mask_of([beam]))
    case.start()
    pending = []
    for cls, quantum in values.items():
        pending.append([(cls, length) for length in boundary_lengths(case.rng, quantum, 40)])

    # Interleave the queues at random, each in its own order
    while any(pending):
        flow = case.rng.choice([flow for flow in pending if flow])
        cls, length = flow.pop(0)
        case.packet(queue_of(beam, cls), length, idle=0)
    case.release()
    return finish(case, beam, values)


def drr_edge_fit():
    return fit("drr_edge_fit", 904, 12)


def drr_edge_fit_2():
    return fit("drr_edge_fit_2", 914, 13)


# Queues that empty exactly at the end of a quantum

def drr_edge_empty():
    beam = 14
    values = {2: 600, 3: 1000, 4: 500, 5: 777, 6: 640}
    case = held_case("drr_edge_empty", "Beam 14 holds five DRR queues that empty exactly at the "
                     "end of a quantum: class 2 (quantum 600) with 100, 200 and 300 bytes in one "
                     "turn, class 3 (quantum 1,000) with one packet of 1,000 bytes, class 4 "
                     "(quantum 500) with 250 and 250, then 500 and 500 in two more turns, and "
                     "class 5 (quantum 777) with 700, 854 and 777, which meet the deficit "
                     "exactly in their second and third turns. Class 6 (quantum 640) sends ten "
                     "64-byte packets a turn throughout. Once all has left, the queues are "
                     "filled again in another order and must take their turns in that order, "
                     "each from a deficit of 0.", 905, beam, values)
    emptying = {2: [100, 200, 300], 3: [1000], 4: [250, 250, 500, 500], 5: [700, 854, 777]}
    queue_all(case, beam, [(6, [64] * 120)] + list(emptying.items()))
    case.release()

    # Refill after the beam has gone empty, in reverse order, behind XOFF
    refill(case, beam)
    queue_all(case, beam, [(cls, emptying[cls]) for cls in (5, 4, 3, 2)] + [(6, [64] * 60)])
    case.release()
    return finish(case, beam, values)


# A queue alone on the list, then a second queue joining

def lone(name, seed, beam):
    lone_class, joining_class = 2, 3
    case = EdgeCase(name, "Class 2 of beam %d (quantum drawn from 300 to 500 bytes) is alone on "
                    "the beam's DRR list and sends about 300 packets shorter than its quantum "
                    "with the sink ready. The sink then stops, the 9,216-byte rule holds the "
                    "beam, and class 3 (quantum drawn from 450 to 750 bytes) joins with "
                    "packets of 64 to 1,500 bytes. Class 2 must read a deficit below its "
                    "longest packet plus its quantum, and class 3 reads 0. Once the "
                    "sink runs again, the byte shares of the two queues must be within 1%% of "
                    "their quanta." % beam, seed)
    memory(case)
    lone_quantum = case.rng.randint(300, 500)
    joining_quantum = case.rng.randint(450, 750)
    quanta(case, beam, {lone_class: lone_quantum, joining_class: joining_quantum})
    case.commit()
    case.xoff(mask_of([beam]))
    case.start()

    # Queue the lone queue's whole backlog, enough for the shared phase too
    lone_bytes = 0
    longest = 64
    while lone_bytes < 250000:
        length = case.rng.randint(64, lone_quantum - 1)
        longest = max(longest, length)
        lone_bytes += length
        case.packet(queue_of(beam, lone_class), length, idle=0)
    begin = case.settled()
    case.at(begin)
    case.xoff(0)

    # Stop the sink after the queue has sent alone for a while
    case.at(begin + 5000)
    case.cmd("tready", beam, 0)
    case.pause(begin + 5500)
    joining_bytes = 0
    while joining_bytes < lone_bytes * joining_quantum / lone_quantum * 0.8:
        length = case.rng.randint(64, 1500)
        joining_bytes += length
        case.packet(queue_of(beam, joining_class), length, idle=0)

    # Read both deficits while the beam is held, then run the sink again
    case.at(case.settled())
    case.ind("READ", "SCHED_QUEUE", "DEFICIT", queue_of(beam, lone_class))
    case.cmd("atmost", "%03x" % IND_DATA0, lone_quantum + longest - 1)
    case.ind("READ", "SCHED_QUEUE", "DEFICIT", queue_of(beam, joining_class), expected=0)
    joined = case.mark()
    case.cmd("tready", beam, 100)
    drain(case, beam, (lone_class, joining_class))

    # Leave out the copies chosen before the sink stopped, 9,216 bytes at most
    case.check("shares", beam, "1.0", "from", joined, 2000)
    return case


def drr_edge_lone():
    return lone("drr_edge_lone", 906, 20)


def drr_edge_lone_2():
    return lone("drr_edge_lone_2", 916, 21)


def held_deficit(quantum, lengths):
    """Deficit that a queue alone on its list reads once the 9,216-byte rule holds it with
    the sink stopped, and the number of its packets chosen before that. A turn under way
    reads what the last decision left, without its own quantum."""
    deficit = 0
    unfinished = 0
    for number, length in enumerate(lengths):
        turns = 0
        while length > deficit + turns * quantum:
            turns += 1
        if unfinished + length > model.MAX_PACKET:
            return deficit + max(0, turns - 1) * quantum, number
        deficit += turns * quantum - length
        unfinished += length
    raise ValueError("the backlog never meets the 9,216-byte rule")


def lone_read(name, seed, beam):
    lone_class, joining_class = 2, 3
    lone_quantum, joining_quantum = 1000, 1700
    case = EdgeCase(name, "Class 2 of beam %d (quantum 1,000 bytes) is alone on the beam's DRR "
                    "list with packets of 300 to 999 bytes and is released with the sink "
                    "stopped, so that it sends about a dozen packets in some 8 turns until the "
                    "9,216-byte rule holds it. It must read the deficit that the rule gives "
                    "after its last decision, and class 3 (quantum 1,700 bytes), which joins "
                    "then, must read 0 while class 2 keeps its deficit." % beam, seed)
    quanta(case, beam, {lone_class: lone_quantum, joining_class: joining_quantum})
    case.commit()
    case.xoff(mask_of([beam]))
    case.start()
    lengths = [case.rng.randint(300, lone_quantum - 1) for _ in range(40)]
    expected, chosen = held_deficit(lone_quantum, lengths)

    # Keep the held backlog well below 30 packets, because with the sink stopped the block
    # stopped deciding after about 30 short packets, short of the 9,216-byte rule, which
    # the specification allows
    if chosen > 20:
        raise ValueError("%s: %d packets before the 9,216-byte rule holds" % (name, chosen))
    queue_all(case, beam, [(lone_class, lengths)])
    case.cmd("tready", beam, 0)
    begin = case.settled()
    case.at(begin)
    case.xoff(0)
    case.at(begin + 3000)
    read_deficits(case, beam, {lone_class: expected, joining_class: 0})

    # Let the second queue join while the beam is held
    case.pause(begin + 4000)
    queue_all(case, beam, [(joining_class, [case.rng.randint(64, 1500) for _ in range(40)])])
    case.at(case.settled())
    read_deficits(case, beam, {lone_class: expected, joining_class: 0})
    case.cmd("tready", beam, 100)
    drain(case, beam, (lone_class, joining_class))
    return case


def drr_edge_lone_read():
    return lone_read("drr_edge_lone_read", 910, 22)


def drr_edge_lone_read_2():
    return lone_read("drr_edge_lone_read_2", 920, 23)


# 64-byte packets at full rate

def mpps(name, title, seed, beam, values):
    case = held_case(name, title, seed, beam, values, slow_memory=True)
    total = sum(values.values())
    counts = dict((cls, 4800 * quantum // total) for cls, quantum in values.items())

    # Interleave the classes so that each holds its share of the backlog at any point
    sent = dict((cls, 0) for cls in values)
    for number in range(sum(counts.values())):
        cls = min(values, key=lambda cls: (sent[cls] + 1) / counts[cls])
        sent[cls] += 1
        case.packet(queue_of(beam, cls), 64, idle=0)
    case.release()
    finish(case, beam, values)
    case.check("rate", 16, "Mpps", "beam", beam)
    return case


def drr_edge_mpps_exact():
    return mpps("drr_edge_mpps_exact", "Beam 15 holds 64-byte packets in its six DRR classes, "
                "queued at 16 Mpps behind XOFF, with quanta of 64, 128, 192, 640, 1,280 and "
                "1,472 bytes, multiples of 64, so that every turn ends on an exact fit. After "
                "the release the copies must leave at 16 Mpps in the exact DRR order, with "
                "the memory answering after 1 us and stalling 10% of beats.", 907, 15,
                {2: 64, 3: 128, 4: 192, 5: 640, 6: 1280, 7: 1472})


def drr_edge_mpps_odd():
    return mpps("drr_edge_mpps_odd", "Beam 16 holds 64-byte packets in its six DRR classes, "
                "queued at 16 Mpps behind XOFF, with quanta of 65, 100, 127, 500, 1,000 and "
                "1,500 bytes, none a multiple of 64, so that every turn leaves a remainder. "
                "After the release the copies must leave at 16 Mpps in the exact DRR order, "
                "with the memory answering after 1 us and stalling 10% of beats.", 908, 16,
                {2: 65, 3: 100, 4: 127, 5: 500, 6: 1000, 7: 1500})


# The 9,216-byte packet behind a 500-byte quantum

def drr_edge_jumbo():
    beam = 17
    case = held_case("drr_edge_jumbo", "Beam 17 holds a 9,216-byte packet in class 2 "
                     "(quantum 500), sent in its 19th turn with 284 bytes left, which a 284-byte "
                     "packet then meets exactly, and a second 9,216-byte packet followed by 285 "
                     "bytes, one above the deficit left. Class 3 (quantum 512) sends 9,216 bytes "
                     "in its 18th turn with nothing left, then 512 in the next. Class 4 "
                     "(quantum 1,500) sends 1,000-byte packets. A second backlog with the sink "
                     "stopped sends a 9,216-byte packet from class 2 alone, which then reads "
                     "284 while the 9,216-byte rule holds its 64-byte head.", 909, beam,
                     {2: 500, 3: 512, 4: 1500})
    queue_all(case, beam, [(2, [9216, 284, 9216, 285]), (3, [9216, 512]), (4, [1000] * 40)])
    case.release()
    blocked_read(case, beam, [(2, [9216, 64])], {2: 284, 3: 0, 4: 0})
    return finish(case, beam, (2, 3, 4))


BUILDERS = [drr_edge_equal, drr_edge_over, drr_edge_quantum, drr_edge_fit, drr_edge_fit_2,
            drr_edge_empty, drr_edge_lone, drr_edge_lone_2, drr_edge_lone_read,
            drr_edge_lone_read_2, drr_edge_mpps_exact,
            drr_edge_mpps_odd, drr_edge_jumbo]


def main():
    return gen_shape.scenario_main("gen_drr_edge", "Write the DRR boundary scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
