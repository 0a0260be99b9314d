# Malaga-TM

Malaga-TM is a 10 Gb/s hierarchical egress traffic manager in Verilog-2005. It takes IP
packets on a 128-bit AXI4-Stream slave, keeps them in 256-byte buffers in external DRAM
behind a 128-bit AXI4 master, queues them in 256 class queues under 32 beams and sends
them on a 128-bit AXI4-Stream master whose TDEST names the beam. A 32-bit AXI4-Lite
slave holds the registers and the indirect table access. All per-queue, per-record and
pointer state lives in single-port SRAM, each RAM served by one engine in the unit that
owns it. The reference flow targets IHP SG13G2 at 96 MHz.

```
                hdr                 pk (beats + descriptor)          AW/W/B
  s_axis -> intake ---> admit ------------------------> enq ------------------> DRAM
          (policers)  (groups,  ^ releases, entry returns |  ^   \ enqueue
               |       WRED)    |                         |  |    v
               +--beats---------+         buffers, links  |  |   qman <--pop-- sched <-- xoff
                                                          v  |    | copies  events ^  ^
                                                         alloc    v                |  | eligibility
                                                           ^ next deq -------------+  |
                                                           +------+  |  AR/R   closes +-- shape
                                                                     +----------> DRAM  (buckets)
                                                                     v
                                                                   m_axis (TDEST = beam)

  s_axil <-> ctrl: registers, indirect tables, shadows, global counters, soft reset, irq
  stats: per-queue and per-beam counters from the units' events
  integ: scrub, error log, quarantine and leak audit over the link, record and entry RAMs
```

## Features

What works now, at the ports:

- Packet input of 1 to 9,216 bytes with TUSER and TKEEP checks, metadata errors dropped
  whole, length mismatches abandoned after their writes, one packet start per 6 cycles.
- Admission with a reserved minimum per queue, a dynamic threshold of a power-of-two
  alpha times the shared free buffers, a per-beam cap, and record, entry and buffer
  exhaustion.
- Multicast by reference: 256 groups of up to 32 beams, one decision per copy in beam
  order, one stored packet charged to the queue of its first admitted copy, and one
  copy decision and one copy release per 6 cycles, so copies leave at 16 Mpps.
- WRED per queue with 16 profile sets of three colors, an EWMA average with a shift per
  set, draws of a 16-bit Galois LFSR from `LFSR_SEED`, and ECN marking of IPv4 (with
  the RFC 1624 checksum update) and IPv6 packets, CE counted as ECN-capable.
- 32,768 buffers of 256 bytes with the free list threaded through a SECDED link RAM,
  16-entry prefetch and batched chain returns.
- Write bursts of up to 16 beats with 32 outstanding, visibility after the last write
  response, 16,384 packet records with a 6-bit reference count in a SECDED record RAM.
- Queue lists in SRAM with SECDED entries, enqueue, pop, host access and flush.
- Per beam, strict priority for classes 0 and 1 and deficit round robin among classes 2
  to 7, queues gated by their rate buckets and skipped once quarantined. Across beams a
  CIR tier served round robin, then a PIR tier shared by weighted DRR with beam
  weights, XOFF at the next decision, at most 9,216 bytes per beam in flight. Quanta
  and beam weights in two banks made active by `COMMIT`.
- Shaping: CIR and PIR buckets per beam, a maximum-rate bucket per queue and a link
  bucket, with rates in 4.20 bytes per clock, lazy refill from elapsed cycles, beam and
  link buckets charged with the bytes sent at each copy's last beat, the CIR bucket
  floored at -9,216 bytes, and rates and depths in two banks that `COMMIT` makes active
  without resetting a bucket. A beam whose parameters a commit changed is not chosen on
  the old ones.
- No lost charge or counter event: the output starts a copy only with a free charge
  slot in the shaper and a free event slot in the statistics unit, and enq presents an
  enqueue command only while the queue manager's event FIFO has room.
- Read bursts with next-buffer prefetch and 32 outstanding through a 4 KB staging
  buffer, age drop, SLVERR abort with the TUSER error flag.
- AXI4-Lite registers, indirect tables, 64-bit global packet and byte counters, drop
  counters by reason, interrupts, a `VERSION` register, and the datapath soft reset,
  which completes within a stated bound in every case, also with a queue state command
  pending and after `FATAL`.
- Per-queue and per-beam statistics: 26 counters of 64 bits for each of 256 queues and
  32 beams in SRAM, with snapshot and clear-on-read.
- 512 two-rate three-color policers (RFC 2698), color-blind or color-aware, with red
  dropped or passed per policer, refilled exactly from the arrival cycles and swept so
  that no refill time wraps (DR-7).
- Integrity: a scrub of the link, record and entry RAMs with write-back of corrected
  words, aged marking of records (DR-7), a 16-entry error log with overflow, error
  injection through `ECC_INJECT`, quarantine of the queue of an uncorrectable word with
  a poisoned record and kept buffers (DR-6), never dropping a quarantine or a log entry
  while the log has room, `FATAL` on a broken free list with recovery by soft reset,
  and a leak audit in quiet windows.

The known-issues list below carries what is still missing or failing.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, registers, tables and behaviour, the
  specification that the tests are written from.
- [doc/architecture.rst](doc/architecture.rst): units, RAM layouts, budgets and the
  design notes of each unit.
- [doc/units.rst](doc/units.rst): the handshakes between units.
- [doc/verification.rst](doc/verification.rst): testbench, reference model, test plan,
  protocol models and mutation testing.
- [doc/design_review.rst](doc/design_review.rst): faults found in the plan and the tests
  that cover them.
- [sw/mtm_regs.h](sw/mtm_regs.h): the register header for software.

## Building and testing

The test command is `make test`. It runs every test in `dv/tests.list` in the simulator
and ends with a line `N passed, N failed`. The other targets are:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the formal-size build |
| `make elab` | The synthesis tool's design checks: no latch, loop, undriven or multiply driven net |
| `make test` | Unit and top-level tests, with the reference model's checks |
| `make mutants` | The mutation table's faults, each on a copy of the RTL against its test |
| `make formal` | The bounded proofs of `dv/formal` at the formal size |
| `make coverage` | Line, branch and cover-point coverage of the passing tests under Verilator |
| `make model` | The Murphi protocol models (needs the Debian package rumur) |
| `make synth` | Full-size synthesis with flop count and timing |
| `make pnr` | Place and route under OpenROAD-flow-scripts (not in CI) |
| `make equiv` | Equivalence of the synthesized netlist against the RTL (not in CI) |
| `make equiv-units` | The same for every unit of the top, each synthesized alone (not in CI) |
| `make equiv-routed` | Equivalence of the routed netlist of `make pnr` against the RTL (not in CI) |
| `make signoff-units` | `make synth`, `make pnr` and `make equiv-routed` of each of the eleven units alone (not in CI) |
| `make gatesim` | One top-level scenario on the synthesized netlist from unknown state (not in CI) |
| `make longrun` | The long shaping runs of `dv/tests_long.list`, generated into `build/` (not in CI) |

`.ci/run` installs what it needs and runs lint, elab, test, mutants, formal and
coverage. The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured with the memory model answering reads 96 cycles
(1 us) after AR and stalling one beat in ten on every channel. The rate checks take a
least-squares fit of the first beats of the middle 80% of the packets.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Sustained rate, 128-byte packets | 10 Gb/s | 11.17 Gb/s | `make test` (`top_rate_128`) |
| Sustained rate, 129-byte packets | 10 Gb/s | 10.007 Gb/s | `make test` (`top_rate_129`) |
| Sustained rate, 256-byte packets | 10 Gb/s | 11.17 Gb/s | `make test` (`top_rate_256`) |
| Sustained rate, 1,500-byte packets | 10 Gb/s | 11.14 Gb/s | `make test` (`top_rate_1500`) |
| Sustained rate, 9,216-byte packets | 10 Gb/s | 11.17 Gb/s | `make test` (`top_rate_9216`) |
| Sustained rate, mix of 128 to 9,216 bytes | 10 Gb/s | 11.14 Gb/s | `make test` (`top_rate_mix`) |
| 64-byte packets across queues | 16 Mpps | 16.00 Mpps | `make test` (`top_rate_64`) |
| 64-byte packets in DRR classes of one beam | 16 Mpps | 16.00 Mpps | `make test` (`top_drr_rate`) |
| 64-byte packets to one queue | 9.8 Mpps | 15.97 Mpps | `make test` (`top_dr2_one_queue`) |
| Copies of 64-byte packets to a 32-beam group | 16 Mpps | 16.00 Mpps | `make test` (`top_mc_rate_32`) |
| DRR byte shares against quantum ratio | within 1% | within 0.15% | `make test` (`top_drr_shares`) |
| Bytes sent on a beam after its XOFF rises | at most 9,216 | 8,720 | `make test` (`top_xoff_headroom`) |
| Beam rates from 20 Mb/s to 5 Gb/s | within 0.5% | within 0.021% (5, 2, 1 Gb/s) and 0.002% (500 to 20 Mb/s) | `make test` (`top_shape_rates_fast`, `top_shape_rates_slow`) |
| Beam rates from 20 Mb/s to 5 Gb/s together, 108,964 packets over 50 ms | within 0.5% | within 0.001% | `make longrun` (`top_shape_rates_long`) |
| One beam at 5 Gb/s, 9,216-byte packets | within 0.5% | within 0.001% (90 and 2,101 packets) | `make test` (`top_shape_dr9`), `make longrun` (`top_shape_dr9_long`) |
| Bytes of a beam in any window above rate times window | at most depth + 9,216 (27,648) | 24,749 | `make test` (`top_shape_burst`, `top_shape_burst_seed2`) |
| CIR of a beam after an excess phase, from one refill on | at least 1 Gb/s (0.5%) | 0.998 Gb/s | `make test` (`top_shape_cir_debt`) |
| WDRR byte shares against beam weights | within 1% | within 0.77% with three queues a beam, 19% off with one | `make test` (`top_shape_mpps`, `top_shape_wdrr`) |
| DRR byte shares in a beam shaped to 3 Gb/s | within 1% | within 0.03% | `make test` (`top_shape_drr_shaped`) |
| 64-byte packets across beams under beam WDRR | 16 Mpps | 16.00 Mpps | `make test` (`top_shape_mpps`) |
| 64-byte packets across beams during a rate commit | 16 Mpps | 16.00 Mpps (seed 1), 15.98 Mpps (seed 2) | `make test` (`top_shape_commit_mpps`, `top_shape_commit_mpps_seed2`) |
| Mixed unicast and multicast, 128 to 1,500 bytes | 10 Gb/s | 11.16 Gb/s | `make test` (`top_mc_mixed_rate`) |
| Policer green bytes against its CIR (1.536 Gb/s) under 16 Mpps of 64-byte packets | none stated (RFC 2698 bound: CBS plus 9,216 bytes) | +0.026% (20 of 77,100 bytes) | `make test` (`top_police_rate`) |
| The same over 150,000 packets | none stated | -0.001% (20 of 1,451,988 bytes) | `make longrun` (`top_police_rate_long`) |
| Flip-flops | below 30,000 | 27,671 at 46906dd, 30,659 at ff55c30 (missed), 26,083 at 1f2f7ff before the shaper and the beam level | `make synth` |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | +0.07 ns at 46906dd (-2.03 ns with ideal clock and fan-out wires), -6.50 ns at ff55c30 (-10.68 ns), 0.00 ns at 1f2f7ff (-2.67 ns) | `make synth` |
| Setup slack after layout, slow corner | 0 or more | -1.13 ns for the full top at 46906dd, -0.16 ns at 1f2f7ff (-0.27 ns and -0.13 ns on earlier RTL), -0.45 ns for mtm_sched and -1.00 ns for mtm_shape at ff55c30 | `make pnr`, `make pnr TOP=mtm_sched`, `make pnr TOP=mtm_shape` |
| Hold slack after layout, fast corner | 0 or more | +0.10 ns for the full top at 46906dd, +0.06 ns at 1f2f7ff, +0.19 ns for mtm_sched and +0.14 ns for mtm_shape at ff55c30 | the same |
| Router DRC errors | 0 | 0 in each of the four layouts | the same |
| Nets not routed | 0 | 0 of 287,802 for the full top at 46906dd, 0 of 242,707 at 1f2f7ff, 0 of 99,203 for mtm_sched and 0 of 41,543 for mtm_shape at ff55c30 | the same |
| Units whose synthesized netlist equals their RTL | all | 32 of 32 at 46906dd and at ff55c30, 27 of 27 at 1f2f7ff | `make equiv-units` |
| Full-top synthesized netlist equal to the RTL | proved | proved at 46906dd, ff55c30 and 1f2f7ff (one to three minutes each) | `make equiv` |
| Full-top routed netlist equal to the RTL | proved | not proved: no answer for the full top at 1f2f7ff (stopped after 36 minutes) | `make equiv-routed` |
| Top-level scenario on the synthesized netlist from unknown state | passes, control outputs known after reset | passed (`drr_example`) at 46906dd, ff55c30 and 1f2f7ff, every control output known from the first cycle after reset | `make gatesim` |
| Line and branch coverage of the RTL by the passing tests | 90% each, every cover point hit | 100.0% of 904 lines, 99.6% of 1,814 branches, every cover point hit | `make coverage` |
| Flip-flops of the shaper alone | about 1,500 | 3,289 | `make synth TOP=mtm_shape` |
| Flip-flops of the scheduler alone | about 4,000 | 6,890 | `make synth TOP=mtm_sched` |
| Setup slack of the scheduler alone at 96 MHz, synthesis layout estimate | 0 or more | +0.02 ns (+0.27 ns with ideal clock and fan-out wires) | `make synth TOP=mtm_sched` |
| Setup slack of the shaper alone at 96 MHz, synthesis layout estimate | 0 or more | +0.02 ns (-0.15 ns with ideal clock and fan-out wires) | `make synth TOP=mtm_shape` |
| Beam rate against its PIR, unit level, 2 to 5 bytes a cycle | within 0.5% | within 0.25% | `make test` (`shape_unit_rates`) |

The commit of each figure in the synthesis, layout and equivalence rows is that of
the RTL measured. 46906dd holds the complete block. ff55c30 has the shaper and the
beam level before the shaper's two-level queue search and the writer's queue in RAM,
and 1f2f7ff has neither. These targets run outside CI.

The flip-flops of each unit below are counted by instance name in the netlist of the
full-top `make synth`, and beside them in the netlist of the unit synthesized alone
by `make equiv-units` (`make synth TOP=<unit>`), which keeps the flops that the top's
constants and unused outputs remove. At 1f2f7ff one flop sat in the top itself.

| Unit | Full top at 46906dd | Alone at 46906dd | Full top at ff55c30 | Full top at 1f2f7ff |
|---|---|---|---|---|
| mtm_intake | 1,474 | 1,530 | 1,474 | 1,488 |
| mtm_admit | 2,792 | 2,808 | 2,792 | 2,792 |
| mtm_alloc | 1,232 | 1,233 | 1,232 | 1,232 |
| mtm_enq | 2,263 | 2,300 | 5,342 | 5,342 |
| mtm_qman | 2,130 | 2,133 | 2,130 | 2,131 |
| mtm_sched | 6,893 | 6,890 | 6,892 | 5,480 |
| mtm_shape | 3,275 | 3,289 | 3,178 | none |
| mtm_deq | 3,076 | 3,077 | 3,074 | 3,074 |
| mtm_stats | 2,458 | 2,662 | 2,467 | 2,467 |
| mtm_integ | 707 | 728 | 707 | 707 |
| mtm_ctrl | 1,371 | 1,389 | 1,371 | 1,369 |
| Total | 27,671 |  | 30,659 | 26,083 |

## Known issues

Every feature of the first release is built and wired into the top. The list below
holds the targets that are missed, the tests that fail (status `known` in
`dv/tests.list`, which never fails the run) and the weaknesses found by tests, probes
or reading.

Missed targets:

- `make pnr` of the full top at 46906dd misses setup at the slow corner by 1.13 ns
  (963 endpoints, -275 ns in all), worst from `u_qman.event_data_reg` to
  `u_sched.u_store.b_class_reg`. It routed every net with no DRC error and met hold
  at the fast corner (+0.10 ns). The best layout so far is the full top at 1f2f7ff,
  which missed by 0.16 ns before the shaper and the beam level. Laid out alone at
  ff55c30, the scheduler missed by 0.45 ns and the shaper by 1.00 ns.
- The full top misses 96 MHz with ideal clock and fan-out wires by 2.03 ns in
  `make synth`, on the policer's refill and compare (`u_intake.u_policer`), after two
  attempts at that path (carry-save refill, then a parallel-prefix adder). The layout
  estimate of the same run meets the clock with +0.07 ns. `make synth TOP=mtm_intake`
  misses by 0.30 ns with ideal wires.
- Units over their rough flop allotments, although the block is under its 30,000:
  the scheduler (6,890 in `make synth TOP=mtm_sched`, allotment 4,000) and the shaper
  (3,289 in `make synth TOP=mtm_shape`, allotment 1,500) hold about 10,180 together
  against the 7,500 they were aimed at. The scheduler's beam level keeps a weight and a
  deficit register per beam (about 1,100), because every beam's test of its head
  against its deficit plus weight is registered each cycle. The shaper keeps its
  eligibility and margin bits (642), the committed bytes of the beams (512) and three
  refill pipelines (about 880) in flops. mtm_admit has 2,808 (allotment 2,000),
  mtm_stats 2,662 (2,500) and intake 1,530 (1,500).
- Beam weighted DRR with one queue per beam: a beam whose only queue waits for the
  queue manager's answer leaves the PIR tier for a few cycles, so `top_shape_wdrr`
  measures shares up to 19% off their weights (limit 1%). A rule that lets the tier
  wait for such a beam brought the shares within 0.15% but cost decision slots
  (15.96 Mpps in `top_shape_commit_mpps`, which must carry 16), so it was not taken.

Failing tests:

- `top_shape_wdrr`: as above.
- `top_shape_mpps`: after 299 packets a beam whose turn has ended sends again ahead of
  the beam whose turn has started. The shares hold within 0.77% and the rate is
  16.00 Mpps.
- `top_shape_commit_mpps_seed2` loses three decision slots at the rate commit and
  measures 15.98 Mpps against 16. Seed 1 loses none.
- `top_shape_xoff`: since the shaper's link bit moved a cycle later, none of the run's
  XOFF rises finds beam 11 sending, so its headroom check has nothing to measure. The
  9,216-byte bound holds on every beam at every rise.
- `top_softrst_phase_seed2`: the run's soft resets land in five of the six phases of
  the admit frame (phase 2 is missed, with 24 and with 36 resets) since the shaper and
  the beam level changed the run's timing. Seed 1 meets all six.

Weaknesses:

- A queue's eligibility is late by up to 1.5 cycles per queue waiting for tokens, so
  more than 64 waiting queues make it later than the 1 us of the plan (384 cycles with
  all 256 waiting). A beam's is late by at most 1 us only while charges leave every
  other cycle of the beam engine free.
- The shaper charges one close every 2 cycles and holds eight waiting, merging a close
  into the newest waiting charge of its beam. Closes of alternating beams at more than
  W/2 + 8 in W cycles (copies of one beat) would overflow its charge FIFO and lose a
  charge; while the banks synchronize after a commit the limit is W/4 + 8. An
  assertion flags the overflow, and no test reaches it.
- After a commit, a rate of 0 or a smaller depth shows in the eligibility bits only
  when the synchronizing pass reaches the entry, about 2,000 cycles later under full
  traffic.
- The event FIFOs of mtm_stats are sized for each source's peak and 2 events in 5
  cycles overall, with bursts of 8. A long run of copies of 16 bytes or less closing
  at one per cycle after the output was stalled is not covered, and the bound checker
  would fail on the overflow. A copy that qman removed or refused is counted when enq
  takes its record decrement, so a soft reset between the two loses that count.
- An error log source that raises a second event while its first still waits for the
  log loses it (the overflow flag is set), and a fifth quarantine request while four
  wait for the queue manager is lost. Neither happened in the tests.
- Aged marking keeps a held packet from looking fresh only when `TIME_TICK` and
  `AGE_LIMIT` meet the rule of the specification, which no age limit meets at the
  reset tick of 96 cycles. The 131,072-cycle record scrub pass that the rule allows is
  not measured under full traffic.
- No test raises `FATAL`, because the specification does not say how to place an
  uncorrectable word in a free list. The double-bit scenarios check no fixed
  `AUDIT_HELD`, which depends on which copies behind the bad word were chosen before
  the quarantine. The clear sweep of `top_irq_basic` cannot tell a clear that wins over
  a same-cycle event from an event one cycle later. No top-level test checks the
  per-queue statistics of policed drops.
- The shaping, multicast and integrity checks rest on readings of the specification
  where it is silent (the initial bucket, a CIR of 0, the bucket that bounds a beam's
  bursts, the phase of admission's frame, record and entry counts that no register
  shows), which the verification guide lists with each scenario.
- Mutants survive with reasons in their rows of `dv/mutants/mutants.tsv`: M012, M037
  and M040 are equivalent by reasoning but not proved, M031 only adds scheduler
  evaluations, and M051 only grants a beam early in the first pass after
  initialization, which the specification allows.
- The routed netlist is not proved equal to the RTL. `make equiv-routed` on the full
  top at 1f2f7ff was stopped undecided after 36 minutes, and the same check without
  the reset ended with no answer after 23 minutes, with 1,415 registers unpaired. It
  was not run at the later commits. The synthesized netlist of the full top is proved
  equal by `make equiv` at every commit measured.
