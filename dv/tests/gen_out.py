#!/usr/bin/env python3
# Output backpressure and read abort scenarios

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_shape  # noqa: E402
from gen_cases import FREE_BUFFERS, drop_register, model  # noqa: E402
from gen_shape import ShapeCase, mask_of, queue_of  # noqa: E402

EDGE_SIZES = (1, 2, 15, 16, 17, 31, 32, 33, 255, 256, 257, 1500, 4097, 9215, 9216)


class OutCase(ShapeCase):
    TOOL = "gen_out.py"

    def __init__(self, name, title, seed):
        super().__init__(name, title, seed)
        self.copies = 0
        self.quiet = 0


def mixed_length(case):
    """Edge sizes one time in three, otherwise up to 2,048 bytes, and 9,216 now and then"""
    rng = case.rng
    draw = rng.random()
    if draw < 0.33:
        return rng.choice(EDGE_SIZES)
    if draw < 0.38:
        return rng.randint(2049, model.MAX_PACKET)
    return rng.randint(1, 2048)


def mixed_traffic(case, count, beams, group=None, group_beams=(), load=0.2):
    """Unicast to every class of the beams, and multicast to the group one time in six,
    with idle cycles that keep the output beats near the given share of cycles"""
    rng = case.rng
    for number in range(count):
        length = mixed_length(case)
        beats = model.ceil_div(length, model.BEAT_BYTES)
        if group is not None and number % 6 == 5:
            copies = len(group_beams)
            case.copies += copies
            case.packet(rng.randrange(model.CLASSES), length, multicast=1, group=group,
                        color=rng.randrange(3), idle=int(beats * copies / load) - beats)
            case.clock += 6 * (copies - 1)
        else:
            queue = queue_of(rng.choice(beams), rng.randrange(model.CLASSES))
            case.copies += 1
            case.packet(queue, length, color=rng.randrange(3),
                        idle=rng.randint(0, int(2 * beats / load) - beats))


def finish(case):
    case.cmd("drain")
    case.rd(FREE_BUFFERS, model.BUFFERS)
    case.cmd("end")
    return case


# TREADY pulses

def out_pulse():
    case = OutCase("out_pulse", "Packets of 1 to 9,216 bytes to six beams, one in six "
                   "multicast to four of them, while m_axis_tready rises for one cycle at a "
                   "time. It falls for exactly one cycle between pulses, then for 1 to 3 "
                   "cycles, then for 1 to 8, so that every beat waits in the output register "
                   "and the beats of one packet leave in separate cycles.", 1101)
    beams = (3, 4, 11, 19, 26, 31)
    group, group_beams = 9, (4, 11, 26, 31)
    case.ind("WRITE", "GROUP", "MASK", group, mask_of(group_beams))
    case.cmd("tready", "pattern", 1, 1, 1, 1)
    case.start()
    for low_max, count in ((1, 120), (3, 120), (8, 80)):
        if low_max > 1:
            case.at(case.clock)
            case.cmd("tready", "pattern", 1, 1, 1, low_max)
        mixed_traffic(case, count, beams, group, group_beams, load=0.5 / (1 + low_max))
    case.check("least", "tb_tready_pulses", 20000)
    return finish(case)


def out_pulse_burst():
    case = OutCase("out_pulse_burst", "A backlog of 200 packets of 1 to 9,216 bytes on four "
                   "beams, one in five multicast to all four, queued behind XOFF and then "
                   "sent while m_axis_tready is high for 1 or 2 cycles and low for 1 to 4, "
                   "so that the reader keeps every read in flight while the output crawls.",
                   1102)
    beams = (0, 7, 16, 24)
    group = 200
    case.ind("WRITE", "GROUP", "MASK", group, mask_of(beams))
    case.xoff(mask_of(beams))
    case.start()
    for number in range(200):
        length = mixed_length(case)
        if number % 5 == 4:
            case.packet(case.rng.randrange(model.CLASSES), length, multicast=1, group=group)
            case.clock += 6 * (len(beams) - 1)
        else:
            case.packet(queue_of(case.rng.choice(beams), case.rng.randrange(model.CLASSES)),
                        length, color=case.rng.randrange(3))
    case.at(case.settled())
    case.cmd("tready", "pattern", 1, 2, 1, 4)
    case.xoff(0)
    case.check("least", "tb_tready_pulses", 10000)
    return finish(case)


# TREADY low at packet edges

def out_edges():
    case = OutCase("out_edges", "Packets of 1 to 9,216 bytes to five beams, one in six "
                   "multicast to three of them. m_axis_tready is held low for exactly one "
                   "cycle whenever a first or a last beat is offered, then for 3 at a first "
                   "beat and 5 at a last beat, then for 2 and 2 with one-cycle pulses in "
                   "between, and last for long stalls of 200 to 2,000 cycles.", 1103)
    beams = (1, 6, 12, 20, 29)
    group, group_beams = 33, (6, 20, 29)
    case.ind("WRITE", "GROUP", "MASK", group, mask_of(group_beams))
    case.start()
    phases = (((1, 1), None, 120, 0.3),
              ((3, 5), None, 120, 0.25),
              ((2, 2), (1, 1, 1, 2), 100, 0.12),
              ((1, 1), (20, 400, 200, 2000), 80, 0.1))
    for edges, pattern, count, load in phases:
        case.at(case.clock)
        case.cmd("tready", "edges", *edges)
        if pattern is None:
            case.cmd("tready", "pattern", "off")
        else:
            case.cmd("tready", "pattern", *pattern)
        mixed_traffic(case, count, beams, group, group_beams, load=load)

    # Hold one beam's single-beat and two-beat packets back to back behind XOFF
    held = 12
    hold = case.settled()
    case.at(hold)
    case.cmd("tready", "pattern", "off")
    case.cmd("tready", "edges", 1, 2)
    case.xoff(mask_of([held]))
    case.pause(hold + 100)
    for number in range(60):
        case.packet(queue_of(held, number % model.CLASSES), case.rng.choice((1, 16, 17, 32)))
    case.at(case.settled())
    case.xoff(0)
    case.copies += 60
    case.check("least", "tb_first_holds", case.copies)
    case.check("least", "tb_last_holds", case.copies)
    return finish(case)


# Aborted copies

def abort_round(case, beam, copies, stall=1000, pattern=(1, 1, 1, 3), command="mem_slverr"):
    """Queue copies of one queue behind XOFF with a read error armed on the chosen beat of
    each that has one, release the beam with its sink stopped for stall cycles, then let
    the sink take beats in the pattern. Each copy is (length, error beat or None).
    Returns the number of aborted copies."""
    queue = queue_of(beam, 2)
    start = max(case.settled(), case.quiet)
    case.at(start)
    case.xoff(mask_of([beam]))
    case.cmd("tready", "pattern", "off")
    case.cmd("tready", beam, 0)

    # Find the read beats to fail, counted from the release
    beat = 0
    armed = []
    for length, error in copies:
        beats = model.ceil_div(length, model.BEAT_BYTES)
        if error is not None:
            assert error < beats and error // 16 == (beats - 1) // 16, \
                "an error beat must lie in the copy's last burst"
            armed.append(beat + error)
        beat += beats

    # Arm the latest beat first. The model places each error among the copies that can
    # still be sent, so an earlier abort placed first would shift the later beats.
    for number in reversed(armed):
        case.cmd(command, number)
    aborted = len(armed)
    case.pause(start + 100)
    for length, _ in copies:
        case.packet(queue, length)

    # Release with the output stopped, then take beats in the pattern
    release = case.settled()
    case.at(release)
    case.xoff(0)
    case.cmd("wait", stall)
    case.cmd("tready", "pattern", *pattern)
    case.cmd("tready", beam, 100)
    case.quiet = release + stall + 20 * beat + 20000
    return aborted


def out_abort():
    case = OutCase("out_abort", "Seven rounds of one queue each, with read SLVERR or DECERR "
                   "on three to six copies in a row, released with m_axis stopped behind an "
                   "unfinished copy so that the aborted copies wait together, or without a "
                   "stall, then sent in one-cycle TREADY pulses or long stalls. Aborts on the "
                   "first beat send nothing, aborts later in a copy end it with TLAST and the "
                   "error flag, and DROP_ERROR counts each aborted copy once. No buffer "
                   "leaks.", 1104)
    case.start()
    aborted = 0
    aborted += abort_round(case, 8, [(1500, None), (64, 0), (64, 0), (64, 0), (64, 0),
                                     (300, None), (64, None)])
    aborted += abort_round(case, 9, [(9216, None), (200, 0), (17, 0), (1, 0), (256, 15),
                                     (1500, None)], pattern=(1, 1, 1, 1))
    aborted += abort_round(case, 10, [(600, 35), (300, 17), (64, 3), (64, None),
                                      (1500, None)], stall=0, pattern=(1, 1, 1, 2))
    aborted += abort_round(case, 11, [(1500, None), (16, 0), (16, 0), (16, 0), (16, 0),
                                      (16, 0), (16, 0), (64, None), (16, 0), (64, None)],
                           pattern=(20, 200, 300, 1500))
    aborted += abort_round(case, 12, [(4096, None), (48, 0), (48, 2), (96, 5), (64, None)],
                           stall=3000, command="mem_decerr")
    aborted += abort_round(case, 13, [(64, 0), (64, 0), (64, 0), (9216, 575), (64, 0),
                                      (1, None)], pattern=(1, 1, 2, 6))
    aborted += abort_round(case, 14, [(1500, None), (16, 0), (16, 0), (16, 0), (16, 0),
                                      (64, None), (16, 0), (16, None)], stall=0)
    case.cmd("drain")
    case.rd(FREE_BUFFERS, model.BUFFERS)
    case.rd(drop_register("ERROR"), aborted)
    case.cmd("end")
    case.check("least", "tb_read_errors", aborted)
    return case


BUILDERS = [out_pulse, out_pulse_burst, out_edges, out_abort]


def main():
    return gen_shape.scenario_main("gen_out", "Write the output backpressure and read abort "
                                   "scenarios.", BUILDERS)


if __name__ == "__main__":
    sys.exit(main())
