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
| `make mutants` | Every row of the mutation table, each a deliberate test bug on a copy of the RTL against its test, and the proof of every row marked equivalent; fails on any survivor that is not proved or waived |
| `make formal` | The bounded proofs of `dv/formal` at the formal size |
| `make coverage` | Line, branch and cover-point coverage of the passing tests under Verilator |
| `make model` | The Murphi protocol models (needs the Debian package rumur) |
| `make synth` | Full-size synthesis with flop count and timing |
| `make pnr` | Place and route under OpenROAD-flow-scripts; for the full top, its own layout and then every unit alone as `make signoff-units` does, failing when any of them fails (not in CI) |
| `make equiv` | Equivalence of the synthesized netlist against the RTL (not in CI) |
| `make equiv-units` | The same for every unit of the top, each synthesized alone (not in CI) |
| `make equiv-routed` | Equivalence of the routed netlist of `make pnr` against the RTL (not in CI) |
| `make signoff-units` | `make synth`, `make pnr` and `make equiv-routed` of each of the eleven units alone (not in CI) |
| `make gatesim` | One top-level scenario on the synthesized netlist from unknown state (not in CI) |
| `make longrun` | The long shaping runs of `dv/tests_long.list`, generated into `build/` (not in CI) |

`make test TESTS='<name> ...'` runs some of the tests, and `JOBS=<n>` sets how many
run at once (every core by default). The tests run longest first, ranked by their
times in the last `build/test/results.json`.

`.ci/run` installs what it needs and runs lint, elab, test, mutants, formal and
coverage side by side. The targets share one job slot per core, and the proofs
start first. Each target logs to `build/ci_<target>.log`, the summary gives each
target's result and time, and the log ends with the `N passed, N failed` line of
`make test`. Verification, section Continuous integration, describes the lanes and
the measured times. The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured with the memory model answering reads 96 cycles
(1 us) after AR and stalling one beat in ten on every channel. The rate checks take a
least-squares fit of the first beats of the middle 80% of the packets. The 10 Gb/s,
16 Mpps and queue lateness figures were measured by the `.ci/run` of 54dfe7f, the
other `make test` figures by that of de78d53 (their tests passed again at 54dfe7f),
and the `make longrun` figures on earlier RTL as their rows say.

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
| 64-byte packets in DRR classes of one beam, with traffic flowing | 16 Mpps | 16.00 Mpps, also under the coverage build | `make test` (`top_mpps_drr_classes`), `make coverage` |
| 64-byte packets to one queue | 9.8 Mpps | 16.00 Mpps | `make test` (`top_dr2_one_queue`) |
| Copies of 64-byte packets to a 32-beam group | 16 Mpps | 16.00 Mpps | `make test` (`top_mc_rate_32`) |
| 64-byte packets offered every 6 cycles while the block sends, to the six DRR classes of one beam in turn | 16 Mpps | 16.00 Mpps at both seeds | `make test` (`top_mpps_drr_classes`, `_seed2`) |
| The same to 64 random queues of the 256 | 16 Mpps | 15.981 and 15.982 Mpps, and 15.988 and 15.984 Mpps for two other draws (missed) | `make test` (`top_mpps_random_queues`, `_seed2`, `_b`, `_c`) |
| The same to 64 random queues sent to in turn, four draws | 16 Mpps | 16.00 Mpps in three draws, 15.986 Mpps in the fourth (missed) | `make test` (`top_mpps_queues_in_turn_a` to `_d`) |
| The same in bursts of one to four packets to the class 0 and class 2 queues of four weighted beams | 16 Mpps | 15.90 and 15.88 Mpps (missed) | `make test` (`top_mpps_strict_bursts`, `_seed2`) |
| The same as copies to a group of all 32 beams | 16 Mpps | 15.998 Mpps at both seeds (missed by 0.002%) | `make test` (`top_mpps_group`, `_seed2`) |
| The same to one queue of each beam in turn with a rate commit | 16 Mpps | 16.00 Mpps at both seeds, also in the 1,000 cycles after the `COMMIT` write | `make test` (`top_mpps_commit`, `_seed2`) |
| The same with commits through the whole span | 16 Mpps | 16.00 Mpps at both seeds, and 16.00 Mpps without the commits | `make test` (`top_mpps_commit_rounds`, `top_mpps_beams` and their `_seed2` runs) |
| The same with the PIR of four random beams committed in rounds through the input, every beam's queue in one class | 16 Mpps | 16.00 Mpps in class 0 and in each of classes 2 to 7, classes 0 and 2 at both seeds | `make test` (`top_mpps_commit_class0` to `top_mpps_commit_class7`) |
| 64-byte packets to one queue while it sends | 9.8 Mpps | 16.00 Mpps (a DRR queue and a class 0 queue) | `make test` (`top_mpps_queue_drr`, `top_mpps_queue_strict`) |
| DRR byte shares against quantum ratio | within 1% | within 0.15% | `make test` (`top_drr_shares`) |
| Bytes sent on a beam after its XOFF rises | at most 9,216 | at most 9,216 (rise at a fixed cycle, and 24 rises on an observed beat of the beam) | `make test` (`top_xoff_headroom`, `top_shape_xoff`) |
| Beam rates from 20 Mb/s to 5 Gb/s | within 0.5% | within 0.025% (5, 2, 1 Gb/s) and 0.002% (500 to 20 Mb/s) | `make test` (`top_shape_rates_fast`, `top_shape_rates_slow`) |
| Beam rates from 20 Mb/s to 5 Gb/s together, 108,964 packets over 50 ms | within 0.5% | within 0.001% at 46906dd | `make longrun` (`top_shape_rates_long`) |
| One beam at 5 Gb/s, 9,216-byte packets | within 0.5% | within 0.002% (72 packets), within 0.001% (2,101 packets at 46906dd) | `make test` (`top_shape_dr9`), `make longrun` (`top_shape_dr9_long`) |
| Bytes of a beam in any window above rate times window | at most depth + 9,216 (27,648) | 24,749 | `make test` (`top_shape_burst`, `top_shape_burst_seed2`) |
| CIR of a beam after an excess phase, from one refill on | at least 1 Gb/s (0.5%) | 0.9988 Gb/s (-0.12%) | `make test` (`top_shape_cir_debt`) |
| WDRR byte shares against beam weights | within 1% | within 0.15% with one queue a beam, 0.31% with several, 50.25/49.75 against 50/50 with a PIR depth below 9,216 bytes, each at both seeds, in the exact order that the model replays | `make test` (`top_shape_wdrr`, `top_shape_mpps`, `top_shape_wdrr_pbs` and their `_seed2` runs) |
| DRR byte shares in a beam shaped to 3 Gb/s | within 1% | within 0.21% | `make test` (`top_shape_drr_shaped`) |
| 64-byte packets across beams under beam WDRR | 16 Mpps | 16.00 Mpps at both seeds | `make test` (`top_shape_mpps`, `top_shape_mpps_seed2`) |
| 64-byte packets across beams during a rate commit | 16 Mpps | 15.997 Mpps (seed 1) and 15.998 Mpps (seed 2), within the check's resolution of 0.045%, and both pass under the coverage build | `make test` (`top_shape_commit_mpps`, `top_shape_commit_mpps_seed2`), `make coverage` |
| Mixed unicast and multicast, 128 to 1,500 bytes | 10 Gb/s | 11.16 Gb/s | `make test` (`top_mc_mixed_rate`) |
| One-beat copies of alternating beams released at full speed after a long stall | rates within 0.5%, burst at most depth + 9,216 | within 0.048%, 98 bytes above rate times window (limit 10,240) | `make test` (`top_shape_charges`, `top_shape_charges_seed2`) |
| A queue's maximum rate while all 256 queues wait for tokens | within 0.5% | -0.005% | `make test` (`top_shape_queue_wait`) |
| A queue's maximum rate with a depth of 143 cycles of its rate, across the shaper's full passes | within 0.5% | -0.002% | `make test` (`top_queue_grant_fast`) |
| Grant of one queue waiting for tokens, from the return of its tokens to its first beat, across the shaper's full passes | the specification's lateness bound (Eligibility) | 13 to 19 cycles for 366 copies against the check's limit of 21 | `make test` (`top_queue_grant_class0`, `top_queue_grant_class1`) |
| Copies of 64 queues waiting for tokens, across the shaper's full passes: spread of their departures from a steady grant | the specification's lateness bound for 64 waiting queues (96 cycles) with the output's allowance, 110 cycles with no other copy ahead | 66, 69 and 69 cycles in three draws | `make test` (`top_late_queues_a` to `_c`) |
| The same at unit level, grant after the bucket reaches 0 | 96 cycles | 76 to 81 cycles during refresh passes and 74 to 77 outside (seeds 1, 2 and 5) | `make test` (`shape_unit`, `_seed2`, `_seed5`) |
| The same through back-to-back commits, one decision every 12 cycles | 96 cycles | 92 cycles in the passes after the commits, 83 outside | `make test` (`shape_unit_commit_late`) |
| Copies of 64 queues waiting for tokens while a flood beam takes every other decision at 16 Mpps and 20 commits change its PIR | the specification's lateness bound with the output's allowance (143 cycles) | 130 cycles | `make test` (`top_late_flood_commits`) |
| Hold of the beams whose depth a commit changed, unit level | at most 4N + 12 cycles for N beams (the specification's) | 13 cycles for 4 beams, 95 cycles for 32 | `make test` (`shape_unit`, `_seed2`, `_seed5`) |
| Bytes of a beam above rate times window after a commit lowers its depth | at most the new depth + 9,216 (13,312) | 5,151 | `make test` (`top_shape_depth_cut`) |
| Counters after 8,250 copies of 1 to 16 bytes released at full speed after a stall, 3,252 closing a cycle after another beam's copy | no event lost | all 7,488 per-queue and per-beam counters equal the model's | `make test` (`top_stats_flood`, `top_stats_softrst`) |
| Policer green bytes against its CIR (1.536 Gb/s) under 16 Mpps of 64-byte packets | none stated (RFC 2698 bound: CBS plus 9,216 bytes) | -0.055% (44 of 79,980 bytes) | `make test` (`top_police_rate`) |
| The same over 150,000 packets | none stated | +0.001% (12 of 1,439,988 bytes) at 897bcdd | `make longrun` (`top_police_rate_long`) |
| Flip-flops | below 30,000 | 29,697 at 8ff151e, 29,698 at d78dd5a, 29,860 at 54dfe7f, 27,671 at 46906dd | `make synth` |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | +1.36 ns at 8ff151e, +1.35 ns at d78dd5a, +1.29 ns at 54dfe7f | `make synth` |
| Setup slack at 96 MHz with ideal clock and fan-out wires | 0 or more | -1.71 ns at 8ff151e, -1.06 ns at d78dd5a (missed); alone, the scheduler -0.085 ns at 8ff151e (missed), the shaper +0.46 ns at cb02c7f, admission +0.89 ns at ac4dcab, reader +1.65 ns at cbf491e, the queue manager -0.12 ns at f61f26a (missed) | `make synth`, `make synth TOP=<unit>` |
| Setup slack after layout, slow corner | 0 or more | every unit laid out alone met: scheduler +0.012 ns and shaper +1.165 ns at 8ff151e; queue manager +0.72 at f61f26a; admission +0.86 at ac4dcab; reader +0.78 at cbf491e; enq +0.34 at d78dd5a; intake +0.97, alloc +0.88, stats +0.88, integ +1.63, ctrl +2.44 at e2472bb. No full-top layout at 96 MHz: -0.084 ns at 8ff151e (total -0.12 ns), -0.35 ns at d78dd5a, -0.83 ns at d78dd5a with the earlier config | `make signoff-units`, `make pnr TOP=<unit>`, `make pnr` |
| Hold slack after layout, fast corner | 0 or more | scheduler +0.156 ns and shaper +0.146 ns at 8ff151e, queue manager +0.16, admission +0.15, reader +0.18, the six others between +0.07 ns (enq) and +0.19 ns; +0.025 ns for the full top at 8ff151e | the same |
| Router DRC errors | 0 | 0 in every layout above | the same |
| Nets with antenna violations | 0 | 0 in the full-top layouts at 8ff151e and d78dd5a and in the layouts of the scheduler, shaper, queue manager, admission, reader and enq; not read for the five layouts at e2472bb, whose summary did not count them | the same |
| Nets not routed | 0 | 0 in every layout above (326,618 nets for the full top at 8ff151e) | the same |
| Routed netlist of each unit equal to its RTL | proved | the scheduler in 37 s and the shaper in 30 s at 8ff151e; the other nine at the commits of their layouts | `make equiv-routed TOP=<unit>` |
| Units whose synthesized netlist equals their RTL | all | 32 of 32 at 46906dd | `make equiv-units` |
| Full-top synthesized netlist equal to the RTL | proved | proved at 54dfe7f (78 s with `EQUIV_THREADS=2`) | `make equiv` |
| Top-level scenario on the synthesized netlist from unknown state | passes, control outputs known after reset | passed (`drr_example`, 58,485 cycles) at 8ff151e, every control output known after reset | `make gatesim` |
| Mutation table of one-line RTL faults | 30 rows or more, each killed by its test or proved equivalent, at most two waived | 64 rows: 58 killed, 4 proved equivalent, 1 waived (M023), 1 known (M012), at ec95b8d | `make mutants` |
| Line and branch coverage of the RTL by the passing tests | 90% each, every cover point hit | 100.0% of 1,007 lines, 99.7% of 1,952 branches, every cover point hit, at ec95b8d | `make coverage` |
| CI (`.ci/run`) on the 8-core machine | about half an hour | 2,367 s (39 minutes) at ec95b8d, with the layouts of the scheduler and shaper and the netlist test sharing the machine for its first minutes: coverage 2,359 s, test 1,381 s, mutants 955 s, formal 206 s, lint 48 s and elab 10 s, side by side | `.ci/run` |
| Flip-flops of the shaper alone | about 1,500 | 4,279 at 12c966a | `make synth TOP=mtm_shape` |
| Flip-flops of the scheduler alone | about 4,000 | 6,680 at 8ff151e | `make synth TOP=mtm_sched` |
| Setup slack of the shaper alone at 96 MHz, synthesis layout estimate | 0 or more | +1.59 ns (+0.46 ns with ideal clock and fan-out wires) at cb02c7f | `make synth TOP=mtm_shape` |
| Beam rate against its PIR, unit level, 2 to 5 bytes a cycle | within 0.5% | within 0.149% | `make test` (`shape_unit_rates`) |

The commit of each figure in the synthesis, layout and equivalence rows is that of
the tree measured. 8ff151e holds the RTL of this tree. The reader, the intake and
the enqueue writer changed after their unit layouts, and the reader and intake were
not laid out alone again, so their unit rows above are of their older RTL. The units laid out alone ran under
`make signoff-units` with the config and SDC of syn/. 46906dd is the first complete
block. These targets run outside CI, and syn/README.rst says how the unit-by-unit
layout is run.

The flip-flops of each unit below are counted by instance name in the netlist of the
full-top `make synth`.

| Unit | Full top at 54dfe7f | Full top at d751b7e | Full top at 46906dd |
|---|---|---|---|
| mtm_intake | 2,266 | 2,266 | 1,474 |
| mtm_admit | 2,926 | 2,926 | 2,792 |
| mtm_alloc | 1,233 | 1,233 | 1,232 |
| mtm_enq | 2,288 | 2,288 | 2,263 |
| mtm_qman | 2,158 | 2,158 | 2,130 |
| mtm_sched | 6,653 | 6,570 | 6,893 |
| mtm_shape | 4,265 | 4,260 | 3,275 |
| mtm_deq | 3,087 | 3,085 | 3,076 |
| mtm_stats | 2,470 | 2,470 | 2,458 |
| mtm_integ | 1,143 | 1,143 | 707 |
| mtm_ctrl | 1,371 | 1,371 | 1,371 |
| Total | 29,860 | 29,770 | 27,671 |

## Known issues

Every feature of the first release is built and wired into the top. Release 1.0 is
not declared, so `VERSION` reads 0.9. What is missing for it: the beam order fault
listed under Known faults, 16 Mpps in two 64-byte patterns, the queue lateness bound
at 16 Mpps of decisions, synthesis of the full top misses 96 MHz with ideal wires,
and the full top has no layout at 96 MHz. The list below holds those faults, the
targets that are missed, the tests and proofs that fail (status `known` in
`dv/tests.list`, or a `# known:` line in the proof's `.sby` file, neither of which
fails the run) and the weaknesses found by tests, reviews or reading.

Known faults of this tree. Each is shown by the `known` tests named with it.

- During the shaper's full pass after a `COMMIT`, a beam's PIR bit can stay clear for
  more than 15 cycles after a decision of the beam when its bucket is within about
  1,024 bytes of its committed bytes, because the shaper's spare figure of a beam
  counts in 1,024-byte units. The PIR tier then treats the beam as held by its bucket
  and passes over it, so the order differs from the replay, which sees the bucket
  (`top_sched_reduced_commit_small`, out.txt line 360, at seed 1; seed 2 keeps the
  order). The bit comes back within the 96 cycles that the specification allows for a
  late grant. A finer figure would take about 256 flip-flops.

Missed targets:

- 64-byte packets offered every 6 cycles leave at 16 Mpps to the six DRR classes of
  one beam, across beams, across beams while beam rates are committed, and to three
  of four draws of 64 queues sent to in turn (`top_mpps_queues_in_turn_a` to `_c`),
  but not in these patterns of the specification's Performance section: 15.981 and
  15.982 Mpps to 64 random queues (`top_mpps_random_queues`, seeds 1 and 2), 15.988,
  15.984 and 15.986 Mpps for three other draws (`_b`, `_c`, `top_mpps_queues_in_turn_d`),
  15.998 Mpps of copies to a 32-beam group (`top_mpps_group`), and 15.90 and
  15.88 Mpps for bursts of one to four packets to the class 0 and class 2 queues of
  four weighted beams (`top_mpps_strict_bursts`, seeds 1 and 2; `top_sched_mix_mpps`
  gives 15.90). With the input at exactly 16 Mpps every decision slot lost is lost
  for good. An arrival after the grant no longer cancels a decision. What remains is
  a strict arrival above the beam's current class that reaches the scheduler in the
  cycle before a grant (it cancels the decision, 2 cycles) or 2 cycles before it (the
  PIR tier waits about 3 cycles while the beam is marked, evaluated and moved to the
  strict class), and strict classes with two pops in flight and no known length. A
  probe counted 26 such waits and 3 cancels in a run of the random queues at seed 1,
  and 87 waits and 6 cancels in the bursts. Moving the beam to the strict class at
  the arrival event itself, which carries the head length, is the mend that is left.
  In the group, the delay from decision to output drifts by 2 to 3 cycles over the
  measured span while every decision and every copy release keeps its 6-cycle frame;
  the drift is not traced.
- Queue lateness at 16 Mpps of decisions: with 64 queues that always wait for tokens
  and one decision every 6 cycles, the shaper's sweep gets about 1.66 cycles per
  waiting queue, inside and outside its full passes, above the 1.5 cycles of the
  specification's bound (Eligibility). A 16 Mpps variant of the unit bench's commit
  phase saw grants 100 to 141 cycles after the bucket reached 0 outside the passes
  and 147 in the passes after commits, against 96. At 8 Mpps the bound holds in every
  pass (`shape_unit_commit_late`: 92 cycles in commit passes, 83 outside), and the
  top-level flood through 20 commits stays within its allowance
  (`top_late_flood_commits`: 130 cycles against 143). The commit pass now shares the
  check slots with the sweep, so the bank copy after a `COMMIT` takes up to about
  8,000 cycles while queues wait (the specification's Rate changes).
- `make synth` of the full top meets 96 MHz in its layout estimate (+1.36 ns at
  8ff151e) but misses it with ideal clock and fan-out wires, by 1.71 ns at 8ff151e,
  whose worst path was not read, and by 1.17 ns at 54dfe7f, on the scheduler's PIR
  search (from the current PIR beam to the register of the beams
  passed over). The figure moves by about 1 ns between runs of nearly the same logic,
  because synthesis trims every path down to its estimate: d751b7e gave -0.79 ns on
  the scheduler's update of a beam's unfinished bytes, ef05e76 -1.72 ns through the
  PIR search. The scheduler laid out alone meets with +0.003 ns at 54dfe7f, the
  least margin of any unit. Synthesized alone, the queue manager misses by
  0.12 ns at f61f26a and meets by +0.72 ns after its layout; the scheduler, admission,
  reader and shaper meet alone.
- Layout: the full top has no layout at 96 MHz, so `make pnr` fails, by 0.084 ns.
  With the config of this tree (for the full top alone a core utilization of 55%, a
  placement density of 0.85, free cell sizing and setup repair 0.6 ns past zero),
  `make pnr` of the RTL of this tree (8ff151e) routed every net with no router DRC
  error and no antenna violation, met hold at the fast corner (+0.025 ns) and missed
  setup at the slow corner by 0.084 ns (total -0.12 ns), worst from the input
  `m_axi_rresp[0]` to the reader's staging write register. This is the best figure.
  At d78dd5a the same config gave -0.35 ns (21 endpoints, all in the scheduler) and
  the earlier config -0.83 ns. A single layout moves by up to about 0.6 ns with small
  changes (the trials of syn/README.rst). An equivalent restructure of the
  scheduler's event decode and write priority was proved equal to the RTL and laid
  out, but gave -1.12 ns and -0.89 ns for the full top in two variants and made the
  scheduler alone miss, so it is not in this tree. A registered release of `rst_n`
  was not built. The units keep their own settings, and the scheduler and the shaper
  laid out alone meet at 8ff151e (+0.012 ns and +1.165 ns). The other nine units
  were not laid out again, and the reader and intake units were not laid out alone
  after their changes.
- Flip-flops of the scheduler and the shaper: 10,918 together in `make synth` at
  54dfe7f against the 7,500 aimed at (the block has 29,860 of its 30,000). The active
  beam weights and the current DRR quanta stay in flops (1,024), because every
  decision reads them side by side: a PIR search adds the weight of every beam it
  passes over in one slot.
- Proofs: the deficit bounds, the service bound, multicast release once and per-queue
  order remain bounded proofs (depths 24 to 45); `abc pdr` did not close them within
  30 minutes, and their strengthening invariants are not written. The reach cover
  `sched_deficit_reach` (known) shows that depth 26 reaches full ActiveLists of both
  beams but not a finished turn of both, which first appears at step 31. The 16-buffer
  reach covers `alloc_reach`, `enq_records_reach` and `mcast_reach` stay known.
  `alloc_small`, `mcast_small` (4 buffers) and `enq_records_small` (2 records) reach
  a full free list, a full record table and the return of a two-copy packet within
  their depths. Buffer conservation is proved unbounded for the free list only
  (`freelist_induction`).
- CI missed its half-hour aim: 2,367 s at ec95b8d, 371 tests passing, with the
  coverage lane, which reruns every passing test under Verilator, the longest.

Failing tests (status `known`), besides those of the known faults above:

- `top_wdrr_strict_random`, `top_wdrr_drr_random` and their `_seed2` runs: two beams
  of weights 9,000 and 5,500 bytes with one queue each and random bursts. The copies
  leave in the rule's exact order, but the byte shares miss the weights by 7.3% to
  11.3%, because with the output as the bottleneck the 9,216-byte rule holds the beam
  of weight 9,000, which the specification allows. No requirement gives a share
  figure across beams, and these scenarios check one within 1%. Replaying the rule
  on the same packets without the holds gives shares within 0.4% of the weights.
- `shape_unit_small_seed9`: at the 8-queue size, a queue waiting for tokens is
  granted 20 cycles after its tokens return, against the floor of 16 cycles in the
  specification's lateness table (Eligibility). Under the coverage build, `shape_unit_small`
  (seed 3) meets the same fault at 20 cycles while it passes in `make test`, so
  `make coverage` leaves it out (dv/coverage/skip.txt). The 256-queue
  runs stay within it. In these runs the queue's bucket sits 26 bytes below the
  bench's model after a commit that lowers its rate while the bucket is negative, as
  if the old rate stopped about 2 cycles before the model's commit cycle. Whether the
  RTL or the bench has the cycle right was not settled; if the RTL, a commit that
  raises a rate grants a few bytes early.
- `top_sched_reduced_join_pass`: the copies leave in the rule's order, but the
  reference model's replay cannot explain a beam that joins between two decisions
  that send nothing (see the replay's weakness below).

Weaknesses:

- The reference model places each read error that a scenario arms among the copies
  that can still be sent, and counts every beat of an aborted copy as read, while the
  specification leaves free whether the reader skips the rest of an aborted copy. The
  output tests (`top_out_abort`) arm several errors latest first and put each in its
  copy's last burst to stay within what the model predicts.
- Mutant M012 (the length field of the reader's abort marker) is `known`: its
  equivalence proof no longer closes, because the tracker FIFO holds 31 entries
  since the head register was added, and the induction starts from any pair of equal
  states, in which a read at pointer 31 (past the end) gives the two designs
  different values. The mutant was not killed by `deq_function` and not proved
  equivalent (`make mutants MUTANTS=M012`). The other 16 rows on the reader, intake
  and enqueue writer were run after these changes: 14 killed, M014 and M022 proved
  equivalent.
- The input-side tests (`top_in_valid_gaps`, `top_in_bresp`, `top_in_axi_stall` and
  their second seeds) cannot drop TVALID in the middle of a packet, answer a write
  with DECERR, draw each write response's delay on its own, or hold AWREADY and
  WREADY for more than one cycle a beat, because the testbench and its memory model
  have no such stimulus.
- The post check of `top_sched_fuzz_strict_arrivals` takes about 600 s on an idle
  core (the replay follows up to 30,000 explanations), and it ran past its earlier
  900 s limit in CI with every core busy. Its limit is 2,400 s. The replay was not
  made faster.
- A checker assertion that fails in every cycle (for example on every beam) writes
  a line each time, and the test runner does not limit a log's size, so such a run
  can fill the disk before its wall-clock limit ends it.
- The shaper keeps the bit of a queue that does not wait for tokens through up to two
  decisions between its checks. A third decision before a check, two decisions of
  more than 9,216 bytes together (possible only at depths above 18,432 bytes), or two
  untagged queues needing the one spare figure at the same time can still clear the
  bit for a few cycles, and the PIR tier then passes over the beam as held. No test
  reaches these cases. A beam's CIR or PIR bit can likewise clear for about 8 cycles
  after a decision when its bucket is within 1,024 bytes of its committed bytes (181
  times for the CIR-only beams of `top_sched_mix_tiers`, where the order is the
  rule's because those beams are outside the PIR tier).
- With the sink stopped, the block stops choosing a beam's packets after about 30
  short ones (about 5.3 KB unfinished), before the 9,216-byte rule would hold the beam
  (seen in the `drr_edge_lone` scenarios). The specification says when a beam may be
  chosen but gives no such limit, and the cause was not traced.
- The weighted DRR replay of the reference model has no bound on how early a
  decision can be taken before its first beat, so it can explain a real pass-over as
  a hold by the 9,216-byte rule; in one variant of `sched_mix_tiers` the first
  deviation was 18 copies before the line at which the replay failed. The model does
  not check the order inside a beam when a `COMMIT` falls in the service. The replay
  gives no verdict (which fails the test) when more than 200,000 explanations stay
  open. In `make longrun` at 3bd2807 (RTL of 2b8f31a), 57 of the 60 random scenarios
  of `gen_sched_fuzz.py --long` passed, six of them known before. The replays of
  seeds 1000 and 1021 outlast the 600 s limit of their test lines (run to the end they
  pass, after 675 s and 4,742 s with at most 102,600 and 181,830 explanations). Seed
  1032 fails in the replay although its order is the rule's: the replay keeps the
  beams of a decision that sends nothing for the decisions after it, so a beam that
  joins between two such decisions cannot get the weight of the second, as
  `top_sched_reduced_join_pass` (known) shows in a reduced form. The random scenarios cap the offered load at 11 bytes a cycle and stop
  arrivals around each commit's table writes, because the model's arrival windows
  grow beyond that.
- Every full pass of the shaper, the refresh pass and the pass after a commit, takes
  at most one check slot in 32 from a sweep that is ready, and the sweep also checks
  while the waiting charges are held. At exactly 16 Mpps of decisions the sweep has
  about four check slots in six cycles, so the worked-out figure is 1.66 cycles per
  waiting queue (see Missed targets).
- When 64 queues start waiting together, `shape_unit` sees grants up to 216 cycles
  after the bucket reaches 0 in the first 2,000 cycles, outside any full pass, above
  the 96 cycles of the bound; the bench prints these cycles without judging them.
  The sweep waits on each queue while its charge is in the pipeline; a trial that let
  it skip such a queue gave 104 to 132 cycles and was not kept. The top-level
  lateness check likewise judges the first copies after the release only loosely,
  and it measures each copy against the earliest departure of its queue, so a delay
  of every copy of a queue alike would not show.
- The 16 Mpps commit scenarios check each beam's order and the counters, but not the
  weighted DRR order across the 32 beams, which the replay cannot follow in a free
  stream of 32 beams (it gives up at 524,288 explanations). The beam order replay
  leaves a just chosen beam out of the next decision's first look only when that look
  sends nothing. The strict-priority check takes a packet's earliest decision at its
  visibility, so a class 0 packet sent a few decisions late is caught only when lower
  class copies that arrived after it leave first, or in the mixed-length strict race
  scenarios.
- `top_rate_129` passes with 0.07% to spare (10.007 Gb/s), limited by the writes of 9
  beats a packet with 10% stalls. The 9.8 Mpps tests to one queue carry 16.00 Mpps and
  do not show where the limit lies.
- The rate check's resolution is finer than the output jitter of a run at exactly 16
  Mpps with memory stalls, which is why `top_mpps_group` misses by 0.002%.
- `rtl/mtm_admit.v` (945 lines of logic) and `rtl/mtm_shape_queues.v` (712) are past
  the split at about 600 lines that the RTL rules ask for. Splitting them would
  change two units that are laid out, and was left for a later layout.
- A miss answer of the queue manager can overtake the copy of an earlier pop of the
  same queue on its way to the reader, which the scheduler allows because it matches
  answers by order.
- DR-17: a queue set to rate 0 by a commit while a charge of it that read the old bank
  is in the shaper's pipeline can send two packets after the commit instead of one.
- DR-20: the hold of the beams whose depth a commit changed is bounded at 4N + 12
  cycles for N beams by reasoning (two cycles of the bucket RAM for each check and
  for each charge let in between), which `shape_unit` checks at every commit and the
  checker asserts for 32 beams. It is not proved. A write of CBS or PBS holds the beam
  even when the value is unchanged or larger, and a write to any queue's shaping
  parameters clears the spare figures of every queue of its beam at the commit.
- DR-28: a PIR decision waits while a beam's candidate is settling, which the
  specification states: a beam moving to its next queue or class, a strict class with
  two pops in flight and no known length, and a DRR queue whose quantum is far below
  its packet length, which gains one quantum per engine evaluation and slows the PIR
  tier. A beam that had nothing left to choose takes part from the load of its
  arrival, 1 to 8 cycles after the arrival in the runs probed; that figure was
  measured, not bounded, and is longer while the banks are copied. The reference model's replay was not changed for
  the stated wait; the beam scenarios pass with it.
- The covering tests of DR-24 and DR-28 are the beam weighted DRR scenarios, which pass,
  but it was not shown that any of them fails on the RTL before the fix.
- DR-18, DR-19: a quarantine waits for a free issue slot of the queue manager, about
  100 cycles behind the 32 copies of a multicast packet. With five or more
  uncorrectable words left in the RAMs, each scrub pass reports them again. The
  specification states both.
- After `FATAL` a soft reset abandons a packet that waits 16 cycles for a buffer or a
  record and counts it as an error drop. An enqueue command that waits 256 cycles for
  an entry is cleared uncounted, and a copy that qman refuses in the 2 cycles before
  `dp_rst` can lose its drop count.
- enq's room check on qman's statistics FIFO assumes that qman takes an enqueue command
  at most every other cycle and answers it within 5 cycles. A flush still removing
  copies when `dp_rst` comes can lose the count of its last removals, which the
  specification allows.
- While one queue is decided every 6 cycles with a further decision waiting behind
  it, a charge waits in every cycle and the shaper's queue engine makes no check for
  its search, and none for a refresh pass in the first half of the refresh period. The
  rate bits of other queues waiting for tokens can then come up to about 8,192 cycles
  late, beyond the specification's lateness bound. This was found with a unit-level
  probe and by reading; no top-level test reaches it.
- One queue waiting for tokens gets its rate bit 10 cycles after its bucket reaches 0
  outside the shaper's full passes and up to 13 cycles during them (`shape_unit_rates`
  under the coverage build), 15 cycles at the 8-queue size, because each check takes
  the 5-stage pipeline. The specification gives 1.5 cycles per waiting queue but at
  least 16 cycles, not 1.5 cycles for a single queue.
- A queue's eligibility is late by up to 384 cycles with all 256 queues waiting for
  tokens. It keeps its rate when its depth holds 384 cycles of its rate (6,144 bytes
  at the largest rate), which the specification states; `top_shape_queue_wait`
  measures it.
- The ports cannot place two integrity events in given cycles. The quarantine and
  error log scenarios bring reads, decrements and scrub events within a few cycles of
  each other and find no lost entry or quarantine, but cannot show that two fell in
  consecutive cycles.
- Aged marking keeps a held packet from looking fresh only when `TIME_TICK` and
  `AGE_LIMIT` meet the rule of the specification, which no age limit meets at the
  reset tick of 96 cycles.
- Counter saturation of the integrity unit's split scrub counters is checked only with
  values loaded by the unit testbench, not by a proof.
- Coverage runs of the soft reset scenarios take about five times as long under
  Verilator as in the simulator, because the free list's formal checker reads its
  whole held-buffer arrays in concurrent assertions.
- The shaping, multicast, integrity and reset checks rest on readings of the
  specification where it is silent, which the verification guide lists with each
  scenario.
- The scheduler's bank copy takes the RAM cycles that decisions leave free, and a step
  that has waited 15 cycles takes the engine. That fallback runs only a few times in
  the top-level tests and no test forces it; under sustained overload a copy could
  take about 4,900 cycles, a figure worked out and not measured. A copy read of a
  beam whose weight or quanta were written since the previous commit keeps the beam
  settling while it is in flight, which delays a PIR decision that reaches the beam
  first.
- The soft reset bound has a small margin. `RESETTING` cleared 32,843 to 32,847
  cycles after the `CTRL` write over 18 soft resets at the default memory latency
  (`top_probe_softrst_storm`), and 33,187 to 33,191 cycles after it with reads
  answered after 400 cycles. The specification counts the 33,000 cycles from the
  memory's last response, which the testbench does not record, so the second case
  is not judged.
- The reference model cannot judge a read SLVERR at any time after a FLUSH, memory
  errors among other traffic, or a `TIME_TICK` change while copies are held, so the
  scenarios keep these apart.
- Two statements of the specification rest on reading the RTL and have no test: an
  arrival at a queue both flushed and quarantined is dropped with reason flush, and a
  copy that the reader drops for an uncorrectable record counts in the color bits of
  the record as read. BREADY rising one cycle before `INIT_DONE` holds at the default
  sizes, where statistics initialization ends before the free list's.
