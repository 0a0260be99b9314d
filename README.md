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
least-squares fit of the first beats of the middle 80% of the packets. The `make test`
figures were measured on the RTL of bb2905f, and `make longrun` figures on earlier RTL
as their rows say.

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
| 64-byte packets to one queue | 9.8 Mpps | 15.37 Mpps | `make test` (`top_dr2_one_queue`) |
| Copies of 64-byte packets to a 32-beam group | 16 Mpps | 16.00 Mpps | `make test` (`top_mc_rate_32`) |
| DRR byte shares against quantum ratio | within 1% | within 0.15% | `make test` (`top_drr_shares`) |
| Bytes sent on a beam after its XOFF rises | at most 9,216 | 6,844 (rise at a fixed cycle), at most 9,216 (24 rises on an observed beat of the beam) | `make test` (`top_xoff_headroom`, `top_shape_xoff`) |
| Beam rates from 20 Mb/s to 5 Gb/s | within 0.5% | within 0.020% (5, 2, 1 Gb/s) and 0.003% (500 to 20 Mb/s) | `make test` (`top_shape_rates_fast`, `top_shape_rates_slow`) |
| Beam rates from 20 Mb/s to 5 Gb/s together, 108,964 packets over 50 ms | within 0.5% | within 0.001% at 46906dd | `make longrun` (`top_shape_rates_long`) |
| One beam at 5 Gb/s, 9,216-byte packets | within 0.5% | within 0.001% (72 packets, and 2,101 at 46906dd) | `make test` (`top_shape_dr9`), `make longrun` (`top_shape_dr9_long`) |
| Bytes of a beam in any window above rate times window | at most depth + 9,216 (27,648) | 24,749 | `make test` (`top_shape_burst`, `top_shape_burst_seed2`) |
| CIR of a beam after an excess phase, from one refill on | at least 1 Gb/s (0.5%) | 0.9988 Gb/s (-0.12%) | `make test` (`top_shape_cir_debt`) |
| WDRR byte shares against beam weights | within 1% | within 0.92% with three queues a beam (order missed), 18.65% off with one queue a beam, 96.0/4.0 against 50/50 with a PIR depth below 9,216 bytes (missed) | `make test` (`top_shape_mpps`, `top_shape_wdrr`, `top_shape_wdrr_pbs`) |
| DRR byte shares in a beam shaped to 3 Gb/s | within 1% | within 0.21% | `make test` (`top_shape_drr_shaped`) |
| 64-byte packets across beams under beam WDRR | 16 Mpps | 16.00 Mpps | `make test` (`top_shape_mpps`) |
| 64-byte packets across beams during a rate commit | 16 Mpps | 15.993 Mpps (seed 1, 15.987 under the coverage build), 15.979 Mpps (seed 2), missed | `make test` (`top_shape_commit_mpps`, `top_shape_commit_mpps_seed2`) |
| Mixed unicast and multicast, 128 to 1,500 bytes | 10 Gb/s | 11.16 Gb/s | `make test` (`top_mc_mixed_rate`) |
| One-beat copies of alternating beams released at full speed after a long stall | rates within 0.5%, burst at most depth + 9,216 | within 0.041%, 97 bytes above rate times window (limit 10,240) | `make test` (`top_shape_charges`, `top_shape_charges_seed2`) |
| A queue's maximum rate while all 256 queues wait for tokens | within 0.5% | -0.005% | `make test` (`top_shape_queue_wait`) |
| Bytes of a beam above rate times window after a commit lowers its depth | at most the new depth + 9,216 (13,312) | 5,151 | `make test` (`top_shape_depth_cut`) |
| Counters after 8,250 copies of 1 to 16 bytes released at full speed after a stall | no event lost | all 7,488 per-queue and per-beam counters equal the model's | `make test` (`top_stats_flood`, `top_stats_softrst`) |
| Policer green bytes against its CIR (1.536 Gb/s) under 16 Mpps of 64-byte packets | none stated (RFC 2698 bound: CBS plus 9,216 bytes) | +0.016% (12 of 76,788 bytes) | `make test` (`top_police_rate`) |
| The same over 150,000 packets | none stated | +0.001% (12 of 1,439,988 bytes) at 897bcdd | `make longrun` (`top_police_rate_long`) |
| Flip-flops | below 30,000 | 29,286 at bb2905f, 27,671 at 46906dd | `make synth` |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | +1.25 ns at bb2905f, +0.07 ns at 46906dd | `make synth` |
| Setup slack at 96 MHz with ideal clock and fan-out wires | 0 or more | -0.53 ns at bb2905f (missed), -2.03 ns at 46906dd | `make synth` |
| Setup slack after layout, slow corner | 0 or more | every unit laid out alone met at b0488d9: intake +1.06 ns, admit +0.83, alloc +0.56, enq +0.45, qman +0.42, sched +0.40, shape +0.19, deq +0.89, stats +0.50, integ +2.08, ctrl +4.31; the shaper at 7af84a3 +0.75 ns. No full-top layout at 96 MHz: -1.13 ns at 46906dd | `make signoff-units`, `make pnr TOP=<unit>`, `make pnr` |
| Hold slack after layout, fast corner | 0 or more | between +0.04 ns (enq) and +0.19 ns for every unit at b0488d9, +0.11 ns for the shaper at 7af84a3, +0.10 ns for the full top at 46906dd | the same |
| Router DRC errors | 0 | 0 in every layout above | the same |
| Nets not routed | 0 | 0 in every layout above (44,404 nets for the shaper at 7af84a3, 103,528 for the scheduler) | the same |
| Routed netlist of each unit equal to its RTL | proved | 11 of 11 units at b0488d9, from 1 s (integ) to 1,300 s (sched) | `make equiv-routed TOP=<unit>` |
| Units whose synthesized netlist equals their RTL | all | 32 of 32 at 46906dd | `make equiv-units` |
| Full-top synthesized netlist equal to the RTL | proved | proved at b0488d9 (781 s) and 46906dd | `make equiv` |
| Top-level scenario on the synthesized netlist from unknown state | passes, control outputs known after reset | passed (`drr_example`, 58,490 cycles) at b0488d9 and 46906dd, every control output known from the first cycle after reset | `make gatesim` |
| Line and branch coverage of the RTL by the passing tests | 90% each, every cover point hit | 100.0% of 961 lines, 99.5% of 1,844 branches at bb2905f; one cover point (a full error log) was not hit as written and was corrected after the run | `make coverage` |
| Flip-flops of the shaper alone | about 1,500 | 3,725 at 7af84a3 | `make synth TOP=mtm_shape` |
| Flip-flops of the scheduler alone | about 4,000 | 6,890 at b0488d9 | `make synth TOP=mtm_sched` |
| Setup slack of the shaper alone at 96 MHz, synthesis layout estimate | 0 or more | +0.18 ns (+0.35 ns with ideal clock and fan-out wires) at 7af84a3 | `make synth TOP=mtm_shape` |
| Beam rate against its PIR, unit level, 2 to 5 bytes a cycle | within 0.5% | within 0.149% | `make test` (`shape_unit_rates`) |

The commit of each figure in the synthesis, layout and equivalence rows is that of
the RTL measured. bb2905f is the RTL of this tree. b0488d9 is the RTL before this
release's changes to the units, and 46906dd the first complete block. The layouts of
b0488d9 ran the units alone under `make signoff-units`, intake, admit, alloc, enq,
qman, deq and stats with the layout config before its setup margin and density
change. These targets run outside CI, and syn/README.rst says how the unit-by-unit
layout is run.

The flip-flops of each unit below are counted by instance name in the netlist of the
full-top `make synth`.

| Unit | Full top at bb2905f | Full top at 46906dd |
|---|---|---|
| mtm_intake | 2,266 | 1,474 |
| mtm_admit | 2,902 | 2,792 |
| mtm_alloc | 1,235 | 1,232 |
| mtm_enq | 2,288 | 2,263 |
| mtm_qman | 2,132 | 2,130 |
| mtm_sched | 6,884 | 6,893 |
| mtm_shape | 3,714 | 3,275 |
| mtm_deq | 3,087 | 3,076 |
| mtm_stats | 2,470 | 2,458 |
| mtm_integ | 937 | 707 |
| mtm_ctrl | 1,371 | 1,371 |
| Total | 29,286 | 27,671 |

## Known issues

Every feature of the first release is built and wired into the top. Release 1.0 is
not declared: the beam level misses the weighted DRR shares with one queue per beam
and 16 Mpps during a rate commit, the full top has no layout that meets 96 MHz, and synthesis of the full top misses
96 MHz with ideal wires, so `VERSION` reads 0.9. The list below holds the targets that
are missed, the tests and proofs that fail (status `known` in `dv/tests.list`, or a
`# known:` line in the proof's `.sby` file, neither of which fails the run) and the
weaknesses found by tests, reviews or reading. None of them is a known data
corruption or hang.

Missed targets:

- Beam weighted DRR: the beam level keeps the current beam for up to 6 cycles while it
  waits for a pop answer or a shaper bit, and it passes over a beam whose PIR or queue
  bit fell after its own decision until the shaper's recheck about 8 cycles later.
  It does not follow the exact rule of the specification (Scheduling across beams).
  `top_shape_wdrr` measures shares 18.65% off their weights with one queue per beam,
  `top_shape_wdrr_pbs` (a beam with a PIR depth below 9,216 bytes, DR-16) 96.0/4.0
  instead of 50/50, and `top_shape_mpps` leaves the exact order after 299 packets with
  shares within 0.92% at 16.00 Mpps (`make test`). A scheduler that follows the exact
  rule, with pops answered ahead of other queue manager requests, and a shaper that
  keeps a spare figure of each beam and of one queue of each beam, lowered by every
  decision, were built and measured. With both, all four tests passed (shares within
  0.31%, 16.00 Mpps), and `top_beam_rotation` too, but `top_reset_ports` failed on a
  race of its soft-reset poll with the 5 cycles longer reset, and `top_stats_flood`
  found 92 closes a cycle after another beam's copy against its floor of 1,000. With
  the spare figures alone (29,829 flip-flops in `make synth`), `top_shape_mpps` and
  `top_shape_wdrr_pbs` passed, but `top_stats_flood` found 667 such closes (958 with
  twice its packets). Neither change was taken, because each left a passing test
  failing.
- 64-byte packets during a rate commit: `top_shape_commit_mpps_seed2` measures 15.979
  Mpps against 16 (`make test`), and `top_shape_commit_mpps` 15.993 Mpps, which its
  check's resolution accepts, but 15.987 Mpps under the coverage build, so both are
  `known`. It was 16.00 before the shaper began clearing the bits of the beams that a
  commit changes.
- Layout: the full top has no layout at 96 MHz. A `make pnr` of the full top with the
  current config was stopped in global routing after 64 minutes on a loaded machine.
  The last full-top layout, at 46906dd, missed setup by 1.13 ns at the slow corner.
- Units laid out alone (`make signoff-units`): at b0488d9 all eleven units met setup
  at the slow corner and hold at the fast corner with every net routed and no router
  DRC error, mtm_sched (+0.40 ns), mtm_shape (+0.19 ns), mtm_integ and mtm_ctrl with the
  current config and the other seven with the config before its setup margin and
  density change. The shaper at 7af84a3 met with +0.75 ns. The units changed since
  (intake, admit, enq, deq, stats, integ, ctrl, qman, shape) were not laid out again at
  the final RTL, and no routed equivalence check ran on them.
- `make synth` of the full top meets 96 MHz in its layout estimate but misses with
  ideal clock and fan-out wires, by 0.53 ns at bb2905f, worst on the error log's slot write in mtm_integ
  (`known_words_reg` to `log_slot_reg`). A staged log write cleared that path but the
  worst path then moved into the scheduler's beam fit at -0.88 ns, so it was not
  taken. Synthesis aims at 85% of the period (tools/README.rst gives the
  figures without that aim). The figure varies by up to 1.5 ns between runs of the
  same logic because synthesis trims every path down to its estimate.
- Flip-flops per unit against their rough allotments (the block is below its 30,000):
  the scheduler and the shaper hold 10,598 together in `make synth` against the 7,500
  aimed at.
  Beam weights and quanta are still in flops.
- Proofs: buffer conservation and exclusive ownership are proved unbounded only for
  the free list (`freelist_induction`, 8 indexes in `make formal`; 16 indexes proved
  in 761 s outside the CI limit). Multicast release once, per-queue order, the deficit
  bounds and the service bound remain bounded proofs (depths 26 to 45). The reach
  covers `alloc_reach`, `enq_records_reach` and `mcast_reach` (known) show that those
  depths do not reach a full free list, a full record table or the return of a
  two-copy packet since the free lists wait for their first head read.
- Mutants M012, M031, M037, M040 and M051 survive as `known` in
  `dv/mutants/mutants.tsv` with reasons (M031 only adds scheduler evaluations). Rows
  M004, M043 and M046 left the table because this release's changes removed their
  lines. eqy proves sections between matched registers and cannot show a
  reset-value or unread-field fault equivalent, and an attempt on M037 was stopped
  after 25 minutes. No rows were drawn for this release's changes.

Failing tests (status `known`):

- `top_shape_wdrr`, `top_shape_mpps`, `top_shape_wdrr_pbs`, `top_shape_commit_mpps`,
  `top_shape_commit_mpps_seed2`: as above.
- `intake_policers_small`: as below.

Weaknesses:

- The policer's assertion that no refill time passes half its range
  (`elapsed_in_range`) fires in `intake_policers_small` (4 policers) under the coverage
  build, after the policed headers are held back until the header queue fills, and it
  fired once in `top_police_rate` on a tree with the scheduler that was later taken
  back. The simulator's runs of both pass (largest elapsed time 3,072 cycles against
  8,192 in `top_police_rate`). The cause is not known: a refill time past half its
  range still refills exactly up to the full range, but the idle sweep's bound
  (DR-7) is then not shown. `intake_policers_small` is `known`.
- DR-17: a queue set to rate 0 by a commit while a charge of it that read the old bank
  is in the shaper's pipeline can send two packets after the commit instead of one.
- DR-20: a commit while the 8 charge slots stay busy (alternating one-beat copies of
  two beams) keeps the written beams ineligible for about 800 cycles, and the shaper's
  lateness bound after a commit is measured (202 cycles in `shape_unit_seed5`), not
  derived.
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
- A queue's eligibility is late by up to 384 cycles with all 256 queues waiting for
  tokens. It keeps its rate when its depth holds 384 cycles of its rate (6,144 bytes
  at the largest rate), which the specification states; `top_shape_queue_wait`
  measures -0.005%.
- The ports cannot place two integrity events in given cycles. The quarantine and
  error log scenarios bring reads, decrements and scrub events within a few cycles of
  each other and find no lost entry or quarantine, but cannot show that two fell in
  consecutive cycles. No test reads `IRQ_STATUS` at a given offset from an event
  (DR-22).
- Aged marking keeps a held packet from looking fresh only when `TIME_TICK` and
  `AGE_LIMIT` meet the rule of the specification, which no age limit meets at the
  reset tick of 96 cycles.
- The shaping, multicast, integrity and reset checks rest on readings of the
  specification where it is silent, which the verification guide lists with each
  scenario.
- CI is above its half-hour aim. A `.ci/run` of bb2905f on a machine loaded by other
  runs took 3,409 s: `make test` 843 s, `make mutants` 160 s, `make formal` 836 s
  (three bounded proofs ran past the 600 s limit there, which is now 900 s) and
  `make coverage` 1,506 s.
