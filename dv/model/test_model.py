#!/usr/bin/env python3
# Reference model self-test

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mtm_model as model  # noqa: E402
import policer as policing  # noqa: E402
import wred  # noqa: E402


def scheduler(quanta=None, beam=5):
    return model.BeamScheduler(beam, dict(((beam << 3) | cls, value)
                                          for cls, value in (quanta or {}).items()))


# DRR

def test_drr_worked_example():
    beam = scheduler({2: 500})
    beam.enqueue(2, "first", 200)
    beam.enqueue(2, "second", 750)
    beam.enqueue(2, "third", 100)
    assert beam.decide() == (2, "first", 200)
    assert beam.deficit[2] == 300
    assert beam.decide() == (2, "second", 750)
    assert beam.deficit[2] == 800 - 750
    assert beam.decide() == (2, "third", 100)
    assert beam.deficit[2] == 0
    assert beam.decide() is None


def test_drr_example_blocked_by_unfinished_bytes():
    beam = scheduler({2: 500, 3: 9000})
    for cls, key, length in ((2, "a200", 200), (3, "b9000", 9000), (2, "a750", 750),
                             (3, "b9000x", 9000), (2, "a100", 100)):
        beam.enqueue(cls, key, length)
    unfinished = 0
    sent = []
    while True:
        candidate = beam.peek()
        if candidate is None or unfinished + candidate[2] > model.UNFINISHED_LIMIT:
            break
        sent.append(beam.decide()[1])
        unfinished += candidate[2]
    assert sent == ["a200", "b9000"]
    assert (beam.deficit[2], beam.deficit[3]) == (300, 0)
    assert [key for _, key, _ in beam.drain()] == ["a750", "b9000x", "a100"]


def test_jumbo_behind_small_quantum():
    beam = scheduler({2: 500, 3: 500})
    beam.enqueue(2, "jumbo", 9216)
    for number in range(100):
        beam.enqueue(3, number, 100)
    order = [key for _, key, _ in beam.drain()]
    assert order.index("jumbo") == 18 * 5
    assert order.count("jumbo") == 1


def test_strict_priority_before_drr():
    beam = scheduler()
    beam.enqueue(4, "drr", 64)
    beam.enqueue(1, "class1", 64)
    beam.enqueue(0, "class0", 64)
    assert [key for _, key, _ in beam.drain()] == ["class0", "class1", "drr"]


def test_flushed_queue_keeps_its_place():
    beam = scheduler({2: 1000, 3: 1000, 4: 1000, 5: 1000})
    for cls in (2, 3, 4, 5):
        beam.enqueue(cls, "old%d" % cls, 600)
    beam.flush(3)
    beam.enqueue(3, "new3", 600)
    order = [key for _, key, _ in beam.drain()]
    assert order == ["old2", "new3", "old4", "old5"]


def test_share_ratio():
    quanta = {2: 1000, 3: 3000}
    beam = scheduler(quanta)
    for number in range(3000):
        beam.enqueue(2 + number % 2, number, 100)
    sent = {2: 0, 3: 0}
    for cls, _, length in beam.drain()[:1000]:
        sent[cls] += length
    assert abs(sent[3] / sent[2] - 3.0) < 0.03


# Admission arithmetic

def test_alpha():
    assert model.alpha_times(0, 640) == 10
    assert model.alpha_times(5, 3) == 1
    assert model.alpha_times(6, 100) == 100
    assert model.alpha_times(9, 100) == 800
    assert model.alpha_times(15, 100) == 800
    assert model.alpha_times(6, -5) == 0


def admit_many(state, queue, buffers, count):
    admitted = 0
    for _ in range(count):
        if state.decide(queue, buffers) is None:
            state.admit(queue, buffers)
            admitted += 1
    return admitted


def test_alpha_one_sixty_fourth():
    # m admitted while m + 1 <= (32768 - m) >> 6, which holds up to m = 503
    state = model.AdmitState()
    state.exponent = 0
    assert admit_many(state, 10, 1, 600) == 504
    assert state.decide(10, 1) == "THRESHOLD"


def test_reserved_minimum_and_cap():
    state = model.AdmitState()
    state.exponent = 0
    state.set_reserved(18, 100)
    state.cap[2] = 120
    assert state.shared_free() == model.BUFFERS - 100
    assert admit_many(state, 18, 1, 150) == 120
    assert state.shared_free() == model.BUFFERS - 120
    assert (state.usage[18], state.charged[18], state.beam_usage[2]) == (120, 120, 120)


def test_shared_pool_condition():
    state = model.AdmitState()
    state.exponent = 9
    state.set_reserved(1, model.BUFFERS - 3)
    state.set_reserved(2, 2)
    assert state.shared_free() == 1
    assert state.decide(2, 3) is None
    assert state.decide(2, 4) == "THRESHOLD"
    state.admit(2, 3)
    assert state.shared_free() == 0


def test_check_order():
    state = model.AdmitState()
    assert state.decide(0, 1, flushing=True) == "FLUSH"
    assert state.decide(0, 1, quarantined=True) == "ERROR"
    state.records = 0
    assert state.decide(0, 1) == "EXHAUSTED"
    state.records = 1
    state.free = 2
    assert state.decide(0, 3) == "EXHAUSTED"


def test_release_restores_state():
    state = model.AdmitState()
    state.set_reserved(3, 10)
    state.admit(3, 4)
    assert state.shared_free() == model.BUFFERS - 10
    state.release_entry()
    state.release_copy(3, 4)
    state.release_record(3, 4)
    assert (state.free, state.usage[3], state.charged[3]) == (model.BUFFERS, 0, 0)
    assert state.shared_free() == model.BUFFERS - 10


# Intake checks

def packet(queue, length, sent=None, **fields):
    tuser = (queue | (fields.get("beam", queue >> 3) << 8) | fields.get("multicast", 0) << 23
             | fields.get("color", 0) << 32 | length << 34)
    return model.Packet(0, bytes(sent if sent is not None else length), tuser, 0,
                        fields.get("keep_error"))


def test_metadata_errors():
    assert model.metadata_error(packet(8, 64)) is None
    assert model.metadata_error(packet(8, 0, 64)) is not None
    assert model.metadata_error(packet(8, 9217, 64)) is not None
    assert model.metadata_error(packet(8, 64, color=3)) is not None
    assert model.metadata_error(packet(8, 64, beam=2)) is not None
    assert model.metadata_error(packet(8, 64, multicast=1)) is None
    assert model.metadata_error(packet(8, 64, beam=2, multicast=1)) is None
    assert model.metadata_error(packet(8, 64, keep_error=0)) is not None
    assert model.metadata_error(packet(8, 9216)) is None


def test_length_errors():
    assert not model.length_error(packet(8, 300))
    assert model.length_error(packet(8, 300, 100))
    assert model.length_error(packet(8, 100, 104))
    assert model.length_error(packet(8, 100, keep_error=2))
    assert not model.length_error(packet(8, 100, keep_error=9))
    assert model.write_bursts(packet(8, 300, 100)) == 1
    assert model.write_bursts(packet(8, 300, 600)) == 2
    assert model.write_bursts(packet(8, 9216)) == 36


# Shaping measurements

def shaping_parameters(lines):
    import types
    import shaping
    events = []
    for number, (start, end, text) in enumerate(lines, 1):
        events.append(model.HostEvent(number, text.split(), start, end))
    evaluation = types.SimpleNamespace(scenario=types.SimpleNamespace(host=events))
    return shaping, shaping.Parameters(evaluation)


def test_shaping_commit_makes_the_shadow_active():
    shaping, parameters = shaping_parameters([
        (0, 10, "ind WRITE SHAPE_BEAM PIR 3 0000000000000d55 OK"),
        (20, 30, "wr 094 00000001"),
        (40, 50, "ind WRITE SHAPE_BEAM PIR 3 0000000000001aab OK"),
        (100, 120, "wr 094 00000001")])
    assert parameters.value("PIR", 3, 5) == (0xFFFFFF, True)
    assert parameters.value("PIR", 3, 25) == (0xFFFFFF, False)
    assert parameters.value("PIR", 3, 60) == (0xD55, True)
    assert parameters.value("PIR", 3, 200) == (0x1AAB, True)
    assert parameters.value("PIR", 4, 200) == (0xFFFFFF, True)
    assert parameters.value("PBS", 3, 200) == (16384, True)
    assert parameters.commit_window(1) == (100, 120)


def test_shaping_burst_window():
    shaping, parameters = shaping_parameters([
        (0, 0, "ind WRITE SHAPE_BEAM PIR 1 0000000000100000 OK"),
        (0, 0, "wr 094 00000001")])
    allowance = shaping.Allowance(parameters, "PIR", 1)
    assert allowance.at(1001) - allowance.at(1) == 1000

    # 20,000 bytes at 16 bytes a cycle against 1 byte a cycle: 18,750 above the rate
    excess, start, end = shaping.worst_window([(1, 1250, 20000)], allowance)
    assert (excess, start, end) == (18750, 1, 1250)

    # A stall splits the burst, and the window still spans both halves
    excess, start, end = shaping.worst_window([(1, 625, 10000), (5626, 6250, 10000)],
                                              allowance)
    assert (excess, start, end) == (20000 - 6250, 1, 6250)
    excess, _, _ = shaping.worst_window([(1, 625, 10000), (5626, 6250, 10000)], allowance,
                                        low=1000)
    assert excess == 10000 - 625


def test_shaping_late_allowance_counts_the_copies_ahead():
    import shaping

    def copy(first, last, queue):
        return model.OutLine(0, first, last, queue >> 3, queue << 3, 16 * (last - first + 1),
                             b"")

    # Alone on the output, a copy gets the base
    measured = copy(1000, 1009, 8)
    lines = [copy(100, 115, 16), measured]
    starts = [line.first for line in lines]
    assert shaping.late_allowance(lines, starts, measured, 8, 110) == (110, [])

    # A 256-byte copy just ahead adds its beats and a decision with its pop answer
    ahead = copy(980, 995, 16)
    lines = [ahead, measured]
    starts = [line.first for line in lines]
    span, others = shaping.late_allowance(lines, starts, measured, 8, 110)
    assert (span, others) == (110 + 16 + shaping.OTHER_DECISION_CYCLES, [ahead])

    # The span that one copy opens reaches a second one further back
    before = copy(870, 885, 24)
    lines = [before, ahead, measured]
    starts = [line.first for line in lines]
    span, others = shaping.late_allowance(lines, starts, measured, 8, 110)
    assert others == [before, ahead]
    assert span == 110 + 2 * (16 + shaping.OTHER_DECISION_CYCLES)


def test_shaping_late_allowance_takes_one_decision_of_the_beside_queues():
    import shaping

    def copy(first, last, queue):
        return model.OutLine(0, first, last, queue >> 3, queue << 3, 16 * (last - first + 1),
                             b"")

    # One-beat copies of a flood queue every 12 cycles add their beats and one decision
    measured = copy(1000, 1009, 8)
    flood = [copy(cycle, cycle, 34) for cycle in range(880, 1000, 12)]
    lines = flood + [measured]
    starts = [line.first for line in lines]
    span, others = shaping.late_allowance(lines, starts, measured, 8, 110, (34,))
    assert span == 110 + len(others) + shaping.OTHER_DECISION_CYCLES
    assert others == [line for line in flood if line.first >= 1000 - span]

    # Counted as listed queues, each of them adds a decision and the span runs away
    wide, counted = shaping.late_allowance(lines, starts, measured, 8, 110)
    assert wide > span and len(counted) == len(flood)


def test_shaping_allowance_takes_the_higher_rate_while_a_commit_is_unsure():
    shaping, parameters = shaping_parameters([
        (0, 0, "ind WRITE SHAPE_BEAM PIR 2 0000000000100000 OK"),
        (0, 0, "wr 094 00000001"),
        (0, 0, "ind WRITE SHAPE_BEAM PIR 2 0000000000200000 OK"),
        (100, 110, "wr 094 00000001")])
    allowance = shaping.Allowance(parameters, "PIR", 2)
    assert allowance.at(100) - allowance.at(1) == 99
    assert allowance.at(111) - allowance.at(100) == 22
    assert allowance.at(121) - allowance.at(111) == 20


def test_shaping_beam_wdrr():
    import shaping
    weights = dict((beam, 1500) for beam in range(32))
    weights.update({28: 300, 29: 100})
    replay = shaping.BeamWdrr(weights)

    # 300 bytes take four 64-byte packets with 44 bytes left for the next turn
    order = [replay.decide({28: 64, 29: 64}) for _ in range(8)]
    assert order == [28, 28, 28, 28, 29, 28, 28, 28]
    assert replay.deficit[28] == 300 - 256 + 300 - 192
    assert replay.deficit[29] == 36

    # Weights below every candidate send nothing
    stuck = shaping.BeamWdrr(dict((beam, 100) for beam in range(32)))
    assert stuck.decide({3: 1500}) is None


def test_shaping_beam_wdrr_second_look():
    import shaping
    weights = dict((beam, 100) for beam in range(32))

    # A turn that started in this look gets no second look, so the weight goes in once
    fresh = shaping.BeamWdrr(weights)
    fresh.current = 3
    assert fresh.decide({3: 150}) is None
    assert (fresh.deficit[3], fresh.turn[3], fresh.current) == (100, False, 3)
    assert fresh.decide({3: 150}) == 3
    assert fresh.deficit[3] == 50

    # A started turn of the current beam that ends gets one more look as a new turn
    started = shaping.BeamWdrr(weights)
    started.current, started.deficit[3], started.turn[3] = 3, 40, True
    assert started.decide({3: 64}) == 3
    assert started.deficit[3] == 76

    # Another beam that fits comes before the second look
    started = shaping.BeamWdrr(weights)
    started.current, started.deficit[3], started.turn[3] = 3, 40, True
    assert started.decide({3: 64, 9: 64}) == 9
    assert (started.deficit[3], started.turn[3]) == (40, False)


def test_shaping_wdrr_check_replays_empty_decisions():
    # Weights of 100 against 250-byte packets: beam 1 fits in its third turn, so the
    # block makes two decisions that send nothing before its first packet, and two
    # more before its second
    host = [(0, 0, "ind WRITE SCHED_BEAM WEIGHT 1 0000000000000064 OK"),
            (0, 0, "ind WRITE SCHED_BEAM WEIGHT 2 0000000000000064 OK"),
            (0, 0, "wr 094 00000001")]
    packets = [(100 + 20 * number, 115 + 20 * number, beam, 250, 0)
               for number, beam in enumerate([1, 2, 2, 1, 1, 2])]
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert passed, text
    evaluation.lines[0], evaluation.lines[1] = evaluation.lines[1], evaluation.lines[0]
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert not passed, text


def test_shaping_beam_wdrr_held_beam_keeps_its_turn():
    import shaping
    weights = dict((beam, 100) for beam in range(32))
    replay = shaping.BeamWdrr(weights)
    replay.current, replay.deficit[3], replay.turn[3] = 3, 80, True

    # The held current beam is passed, and later finishes its turn without a new weight
    assert replay.decide({5: 64}) == 5
    assert (replay.deficit[3], replay.turn[3]) == (80, True)
    assert replay.decide({3: 64, 5: 64}) == 3
    assert replay.deficit[3] == 16
    assert (replay.deficit[5], replay.turn[5]) == (36, False)


def test_shaping_wdrr_replay_holds_a_beam_by_xoff():
    # Weights of 300 against 100-byte packets: beam 1 sends three, beam 2 three, and so
    # on. XOFF holds beam 1 after its first packet of the second round, so beam 2 takes
    # a turn, and beam 1 then finishes its started turn with two packets.
    host = [(0, 0, "ind WRITE SCHED_BEAM WEIGHT 1 000000000000012c OK"),
            (0, 0, "ind WRITE SCHED_BEAM WEIGHT 2 000000000000012c OK"),
            (0, 0, "wr 094 00000001"),
            (0, 10, "poll 094 1 0")]
    beams = [1, 1, 1, 2, 2, 2, 1, 2, 2, 2, 1, 1, 2, 2, 2, 1, 1, 1, 2, 2, 2]
    packets = [(1000 + 200 * number, 1006 + 200 * number, beam, 100, 0)
               for number, beam in enumerate(beams)]
    shaping, evaluation = shaping_run(host, packets)
    evaluation.xoff = model.XoffHistory([(2250, 1 << 1), (2850, 0)])
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2", "resumed", "1", "1"])
    assert passed, text

    # A replay that clears the held beam's turn gives it three packets on its return
    assert "leaves the order" in text, text
    beams[11] = 2
    shaping, evaluation = shaping_run(host, [(1000 + 200 * number, 1006 + 200 * number,
                                              beam, 100, 0)
                                             for number, beam in enumerate(beams)])
    evaluation.xoff = model.XoffHistory([(2250, 1 << 1), (2850, 0)])
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert not passed, text


def test_shaping_wdrr_beam_stays_while_any_packet_waits():
    # Weights of 300 against 100-byte packets. Beam 1's second packet arrives late and
    # leaves first, a strict packet ahead of one that was waiting, so the beam never runs
    # empty and ends its turn after three packets.
    host = [(0, 0, "ind WRITE SCHED_BEAM WEIGHT 1 000000000000012c OK"),
            (0, 0, "ind WRITE SCHED_BEAM WEIGHT 2 000000000000012c OK"),
            (0, 0, "wr 094 00000001")]
    packets = []
    for number, beam in enumerate([1, 1, 1, 2, 2, 2, 1, 1, 1, 2, 2, 2]):
        packets.append((1000 + 200 * number, 1006 + 200 * number, beam, 100,
                        1100 if number == 1 else 0))
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert passed, text

    # A fourth packet of beam 1 in its turn needs a deficit that the rule does not give
    packets[3] = packets[3][:2] + (1,) + packets[3][3:]
    packets[6] = packets[6][:2] + (2,) + packets[6][3:]
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert not passed, text


def test_shaping_wdrr_cir_decisions_leave_the_turns_alone():
    # Beam 3 has a CIR and a PIR of 0, so its packets are CIR decisions between the
    # turns of beams 1 and 2, and beam 1 finishes its turn of three packets around them
    host = [(0, 0, "ind WRITE SCHED_BEAM WEIGHT 1 000000000000012c OK"),
            (0, 0, "ind WRITE SCHED_BEAM WEIGHT 2 000000000000012c OK"),
            (0, 0, "ind WRITE SHAPE_BEAM CIR 3 0000000000010000 OK"),
            (0, 0, "ind WRITE SHAPE_BEAM PIR 3 0000000000000000 OK"),
            (0, 0, "wr 094 00000001")]
    beams = [1, 3, 1, 3, 1, 2, 3, 2, 2, 1, 1, 1]
    packets = [(1000 + 200 * number, 1006 + 200 * number, beam, 100, 0)
               for number, beam in enumerate(beams)]
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2", "cir", "3"])
    assert passed, text

    # Without the CIR beam named, its packets are outside the list
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2"])
    assert not passed, text

    # A CIR decision that ended beam 1's turn would give beam 2 the next packet
    beams[4] = 2
    beams[5] = 1
    shaping, evaluation = shaping_run(host, [(1000 + 200 * number, 1006 + 200 * number,
                                              beam, 100, 0)
                                             for number, beam in enumerate(beams)])
    passed, text = shaping.run_check(evaluation, ["wdrr", "1", "2", "cir", "3"])
    assert not passed, text


def test_shaping_wdrr_moved_weight_change():
    import shaping
    replay = shaping.WdrrReplay.__new__(shaping.WdrrReplay)
    replay.weight_steps = {3: [(10, 20, 1500, 1000), (100, 200, 1000, 4000)]}
    assert replay.moved_step(3, False)[3] == [(10, 20, 1500, 1000)]
    assert replay.moved_step(3, True)[3] == [(10, 20, 1500, 4000)]
    replay.weight_steps = {3: [(100, 200, 1500, 4000)]}
    assert replay.moved_step(3, True)[3] == [(-1, -1, 1500, 4000)]


def shaping_run(host_lines, packets):
    """A stand-in evaluation: packets are (first, last, beam, bytes, visible by)"""
    import types
    import shaping
    events = [model.HostEvent(number, text.split(), start, end)
              for number, (start, end, text) in enumerate(host_lines, 1)]
    lines = []
    lives = []
    for index, (first, last, beam, count, visible) in enumerate(packets):
        packet = types.SimpleNamespace(index=index)
        lives.append(types.SimpleNamespace(packet=packet, last_vis=visible))
        lines.append(model.OutLine(index + 1, first, last, beam, (beam << 3 | 2) << 3, count,
                                   bytes(count)))
        lines[-1].packet = packet
    evaluation = types.SimpleNamespace(scenario=types.SimpleNamespace(host=events),
                                       lines=lines, lives=lives,
                                       logs=types.SimpleNamespace(xoff=[], runs=None))
    return shaping, evaluation


def test_shaping_rate_skips_the_full_bucket():
    # 1 byte a cycle with a 65,536-byte bucket: 1,000-byte packets, the first 69 at
    # once, then one every 1,000 cycles, every packet visible from cycle 0
    host = [(0, 0, "ind WRITE SHAPE_BEAM PIR 3 0000000000100000 OK"),
            (0, 0, "ind WRITE SHAPE_BEAM PBS 3 0000000000010000 OK"),
            (0, 0, "wr 094 00000001")]
    packets = [(100 + 63 * number, 162 + 63 * number, 3, 1000, 0) for number in range(69)]
    packets += [(5000 + 1000 * number, 5062 + 1000 * number, 3, 1000, 0)
                for number in range(200)]
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["beamrate", "3", "PIR", "0.5"])
    assert passed, text
    assert "+0.000%" in text or "-0.000%" in text, text

    # Without the skip the burst would count, and a beam that runs dry is refused
    passed, text = shaping.run_check(evaluation, ["beamrate", "3", "PIR", "0.5", "steady"])
    assert not passed, text
    packets[150] = packets[150][:4] + (10 ** 9,)
    shaping, evaluation = shaping_run(host, packets)
    passed, text = shaping.run_check(evaluation, ["beamrate", "3", "PIR", "0.5"])
    assert not passed and "run empty" in text, text


def test_shaping_burst_uses_the_depth_in_force_from_the_start():
    # 1 byte a cycle, PBS cut from 65,536 to 4,096 by the second commit at cycle 100
    host = [(0, 0, "ind WRITE SHAPE_BEAM PIR 4 0000000000100000 OK"),
            (0, 0, "ind WRITE SHAPE_BEAM PBS 4 0000000000010000 OK"),
            (0, 0, "wr 094 00000001"),
            (50, 50, "ind WRITE SHAPE_BEAM PBS 4 0000000000001000 OK"),
            (100, 100, "wr 094 00000001")]
    shaping, evaluation = shaping_run(host, [])
    evaluation.logs.runs = [(1000, 1999, 4, 16000 + 1000)]
    passed, text = shaping.run_check(evaluation, ["burst", "4"])
    assert passed and "limit PBS + 9,216 = 74752" in text, text

    # From the cut on, 15,000 bytes above the rate exceed 4,096 plus 9,216
    passed, text = shaping.run_check(evaluation, ["burst", "4", "from", "commit1"])
    assert not passed and "limit PBS + 9,216 = 13312" in text, text
    evaluation.logs.runs = [(1000, 1999, 4, 13312 + 1000)]
    passed, text = shaping.run_check(evaluation, ["burst", "4", "from", "commit1"])
    assert passed, text


def test_shaping_stopped_beam():
    # PIR 0 committed at cycle 1,000, restored at 20,000. Packet 2 was visible at 500.
    host = [(1000, 1000, "ind WRITE SHAPE_BEAM PIR 6 0000000000000000 OK"),
            (1000, 1000, "wr 094 00000001"),
            (20000, 20000, "ind WRITE SHAPE_BEAM PIR 6 0000000000100000 OK"),
            (20000, 20000, "wr 094 00000001")]
    packets = [(3000, 3100, 6, 1600, 0), (4000, 4100, 6, 1600, 0), (20100, 20200, 6, 1600, 500)]
    shaping, evaluation = shaping_run(host, packets)
    evaluation.logs.runs = [(3000, 3099, 6, 1600), (4000, 4099, 6, 1600),
                            (20100, 20199, 6, 1600)]
    words = ["stopped", "6", "from", "commit0", "1000", "to", "commit1"]
    passed, text = shaping.run_check(evaluation, words)
    assert passed and "3200 bytes left" in text, text

    # Beats past 9,216 bytes fail, and so does a phase with nothing held back
    evaluation.logs.runs[1] = (4000, 4599, 6, 9600)
    passed, text = shaping.run_check(evaluation, words)
    assert not passed, text
    evaluation.lives[2].last_vis = 19000
    passed, text = shaping.run_check(evaluation, words)
    assert not passed and "no packet" in text, text


def test_xoff_lines_of_the_sink_join_the_history_only(tmp_path=None):
    import tempfile
    folder = tmp_path or tempfile.mkdtemp()
    path = os.path.join(str(folder), "xoff.txt")
    with open(path, "w") as handle:
        handle.write("# xoff\n100 00000000\n250 00000800 beat\n400 00000000\n")
    changes = model.read_xoff(path)
    assert changes == [(100, 0, False), (250, 0x800, True), (400, 0, False)]
    history = model.XoffHistory([(cycle, mask) for cycle, mask, _ in changes])
    assert history.rises(11) == [(250, 400)]


def test_headroom_needs_bytes_after_every_rise_on_a_beat():
    import types
    import check
    lines = [model.OutLine(1, 240, 260, 11, (11 << 3 | 2) << 3, 330, bytes(330)),
             model.OutLine(2, 750, 760, 11, (11 << 3 | 2) << 3, 170, bytes(170))]
    beats = [(250, 0x800), (500, 0x800)]
    history = model.XoffHistory([(250, 0x800), (300, 0), (500, 0x800), (700, 0)])
    evaluation = types.SimpleNamespace(lines=lines, xoff=history,
                                       logs=types.SimpleNamespace(xoff_beats=beats))

    # The second rise finds nothing sent before its fall
    passed, text = check.measure_beat_rises(evaluation, ["headroom", "11", "2"])
    assert not passed and "cycle 500 has nothing" in text, text
    history = model.XoffHistory([(250, 0x800), (300, 0), (500, 0x800), (800, 0)])
    evaluation.xoff = history
    passed, text = check.measure_beat_rises(evaluation, ["headroom", "11", "2"])
    assert passed, text
    passed, text = check.measure_beat_rises(evaluation, ["headroom", "11", "3"])
    assert not passed, text


def test_shaping_rate_field():
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests"))
    import shaping
    assert round(shaping.gbps(0x682AAB), 4) == 5.0
    assert round(shaping.gbps(27307) * 1000, 2) == 20.0
# Multicast admission

def test_multicast_charged_once():
    state = model.AdmitState()
    a, b, c, hog = 130, 138, 146, 154
    for queue, reserve in ((a, 100), (b, 100), (hog, model.BUFFERS - 200)):
        state.set_reserved(queue, reserve)
    assert state.decide(a, 36) is None
    state.admit(a, 36)
    assert state.decide(b, 36, owner=a) is None
    state.admit(b, 36, owner=False)
    assert (state.charged[a], state.charged[b], state.usage[b]) == (36, 0, 36)
    assert state.shared_free() == 0
    assert state.decide(c, 4) == "THRESHOLD"
    assert state.decide(b, 4) is None
    state.release_copy(a, 36)
    state.release_copy(b, 36)
    state.release_record(a, 36)
    assert state.shared_free() == 0 and state.charged[a] == 0


def test_multicast_later_copy_needs_an_entry_only():
    state = model.AdmitState()
    state.entries = 1
    assert state.decide(8, 4) is None
    state.admit(8, 4)
    assert state.decide(16, 4, owner=8) == "EXHAUSTED"
    state.records = 0
    state.entries = 1
    assert state.decide(16, 4, owner=8) is None


# WRED and ECN

def test_lfsr_period_and_seed_zero():
    lfsr = wred.Lfsr()
    seen = set()
    for _ in range(65535):
        seen.add(lfsr.draw())
    assert len(seen) == 65535 and 0 not in seen and lfsr.state == 1
    lfsr.load(0)
    assert lfsr.draw() == 1 and lfsr.state == 0xB400


def test_wred_uses_the_average_before_the_copy():
    state = wred.WredState(8)
    state.sets[0][0].minimum, state.sets[0][0].maximum = 2, 4
    state.sets[0][0].slope = 0x8000
    state.lfsr.load(0x7FFF)
    assert state.decide(0, 3, 0, False) == wred.PASS
    assert state.average[0] == 3 * 256 and state.lfsr.draws == 0
    assert state.decide(0, 3, 0, False) == wred.DROP
    assert state.lfsr.draws == 1
    state.lfsr.load(0x8000)
    assert state.decide(0, 3, 0, True) == wred.PASS
    state.average[0] = 4 * 256
    state.sets[0][0].ecn = 1
    assert state.decide(0, 9, 0, True) == wred.MARK
    assert state.decide(0, 9, 0, False) == wred.DROP


def test_ewma_shift():
    state = wred.WredState(8)
    state.shift[0] = 2
    for usage, average in ((4, 256), (4, 448), (0, 336), (0, 252)):
        assert state.update_average(0, usage) == average
    state.average[0] = 5
    assert state.update_average(0, 0) == 3


def ipv4(tos):
    header = bytearray([0x45, tos, 0, 40, 0x12, 0x34, 0, 0, 64, 17, 0, 0,
                        10, 1, 2, 3, 10, 2, 0, 9])
    total = sum(header[i] << 8 | header[i + 1] for i in range(0, 20, 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    header[10:12] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(header) + bytes(20)


def test_mark_updates_the_ipv4_checksum():
    for tos in (0x01, 0x02, 0xB9, 0xFE):
        assert wred.mark(ipv4(tos)) == ipv4(tos | 3)
    assert wred.mark(ipv4(0x03)) == ipv4(0x03)
    assert not wred.capable(ipv4(0x00)) and wred.capable(ipv4(0x03))
    assert not wred.capable(ipv4(0x02)[:19])
    six = bytes([0x60, 0x20]) + bytes(38)
    assert wred.capable(six) and wred.mark(six)[:2] == bytes([0x60, 0x30])
    assert not wred.capable(bytes([0x50, 0x03]) + bytes(62))


# Policers

def test_policer_color_blind_and_aware():
    bucket = policing.Policer()
    bucket.cir = bucket.pir = 0
    bucket.cbs, bucket.pbs = 1000, 2000
    bucket.refill(0)
    colors = []
    for _ in range(4):
        color, _ = bucket.color(600, policing.GREEN)
        bucket.charge(600, color)
        colors.append(color)
    assert colors == [policing.GREEN, policing.YELLOW, policing.YELLOW, policing.RED]
    bucket.mode = policing.MODE_AWARE
    bucket.tc, bucket.tp = 1000 << 20, 2000 << 20
    assert bucket.color(100, policing.YELLOW)[0] == policing.YELLOW
    assert bucket.color(100, policing.RED)[0] == policing.RED
    bucket.cir = 1 << 20
    bucket.refill(500)
    assert bucket.tc == 1000 << 20
    bucket.tc = 0
    bucket.refill(700)
    assert bucket.tc == 200 << 20


if __name__ == "__main__":
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print("test_model: %-45s ok" % name)
        except AssertionError as error:
            failed += 1
            print("test_model: %-45s FAILED %s" % (name, error))
    print("%d passed, %d failed" % (len(tests) - failed, failed))
    sys.exit(1 if failed else 0)
