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
               |  beats   ^ releases, entry returns       |  ^   \ enqueue
               +----------+                               |  |    v
                                          buffers, links  |  |   qman <--pop-- sched <-- xoff
                                                          v  |    | copies  events ^
                                                         alloc    v                | beats, closes
                                                           ^ next deq -------------+
                                                           +------+  |  AR/R
                                                                     +----------> DRAM
                                                                     v
                                                                   m_axis (TDEST = beam)

  s_axil <-> ctrl: registers, indirect tables, global counters, soft reset, irq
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
- Read bursts with next-buffer prefetch and 32 outstanding through a 4 KB staging
  buffer, age drop, SLVERR abort with the TUSER error flag.
- AXI4-Lite registers, indirect tables, 64-bit global packet and byte counters, drop
  counters by reason, interrupts and the datapath soft reset.
- Per-queue and per-beam statistics: 26 counters of 64 bits for each of 256 queues and
  32 beams in SRAM, with snapshot and clear-on-read.
- 512 two-rate three-color policers (RFC 2698), color-blind or color-aware, with red
  dropped or passed per policer, refilled exactly from the arrival cycles and swept so
  that no refill time wraps (DR-7).
- Integrity: a scrub of the link, record and entry RAMs with write-back of corrected
  words, aged marking of records (DR-7), a 16-entry error log with overflow, error
  injection through `ECC_INJECT`, quarantine of the queue of an uncorrectable word with
  a poisoned record and kept buffers (DR-6), a stop on a broken free list, and a leak
  audit in quiet windows.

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
| `make model` | The Murphi protocol models (needs the Debian package rumur) |
| `make synth` | Full-size synthesis with flop count and timing |
| `make pnr` | Place and route under OpenROAD-flow-scripts (not in CI) |
| `make equiv` | Equivalence of the synthesized netlist against the RTL (not in CI) |
| `make equiv-units` | The same for every unit of the top, each synthesized alone (not in CI) |
| `make equiv-routed` | Equivalence of the routed netlist of `make pnr` against the RTL (not in CI) |
| `make gatesim` | One top-level scenario on the synthesized netlist from unknown state (not in CI) |
| `make longrun` | The long shaping runs of `dv/tests_long.list`, generated into `build/` (not in CI) |

`.ci/run` installs what it needs and runs lint, elab, test and mutants. The tools that
run each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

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
| Flip-flops | below 30,000 | 30,659 at ff55c30 (missed), 26,083 at 1f2f7ff before the shaper and the beam level | `make synth` |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | -6.50 ns at ff55c30 (-10.68 ns with ideal clock and fan-out wires), 0.00 ns at 1f2f7ff (-2.67 ns) | `make synth` |
| Setup slack after layout, slow corner | 0 or more | -0.16 ns for the full top at 1f2f7ff (-0.27 ns and -0.13 ns on earlier RTL), -0.45 ns for mtm_sched and -1.00 ns for mtm_shape at ff55c30 | `make pnr`, `make pnr TOP=mtm_sched`, `make pnr TOP=mtm_shape` |
| Hold slack after layout, fast corner | 0 or more | +0.06 ns for the full top at 1f2f7ff, +0.19 ns for mtm_sched and +0.14 ns for mtm_shape at ff55c30 | the same |
| Router DRC errors | 0 | 0 in each of the three layouts | the same |
| Nets not routed | 0 | 0 of 242,707 for the full top at 1f2f7ff, 0 of 99,203 for mtm_sched and 0 of 41,543 for mtm_shape at ff55c30 | the same |
| Units whose synthesized netlist equals their RTL | all | 32 of 32 at ff55c30, 27 of 27 at 1f2f7ff | `make equiv-units` |
| Full-top synthesized netlist equal to the RTL | proved | proved at ff55c30 (about 3 minutes) and at 1f2f7ff (about a minute) | `make equiv` |
| Full-top routed netlist equal to the RTL | proved | ROUTED_RESULT | `make equiv-routed` |
| Top-level scenario on the synthesized netlist from unknown state | passes, control outputs known after reset | passed (`drr_example`) at ff55c30 and at 1f2f7ff, every control output known from the first cycle after reset | `make gatesim` |
| Flip-flops of the shaper alone | about 1,500 | 3,192 | `make synth TOP=mtm_shape` |
| Flip-flops of the scheduler alone | about 4,000 | 6,890 | `make synth TOP=mtm_sched` |
| Setup slack of the scheduler alone at 96 MHz, synthesis layout estimate | 0 or more | +0.02 ns (+0.27 ns with ideal clock and fan-out wires) | `make synth TOP=mtm_sched` |
| Setup slack of the shaper alone at 96 MHz, synthesis layout estimate | 0 or more | +0.01 ns (-1.29 ns with ideal clock and fan-out wires, -0.85 ns on an earlier RTL) | `make synth TOP=mtm_shape` |
| Beam rate against its PIR, unit level, 2 to 5 bytes a cycle | within 0.5% | within 0.25% | `make test` (`shape_unit_rates`) |

Beam rates within 0.5% and the burst bound in every window are measured at the
shaper's unit level and by the shaping scenarios listed below. `make pnr` and `make equiv` run outside CI;
the last `make pnr` run routed every net of the full top with no router DRC error and
met hold at both corners, but missed setup at the slow corner (see the known issues).

The flip-flops of each unit below are counted by instance name in the netlist of the
full-top `make synth`, and beside them in the netlist of the unit synthesized alone
by `make equiv-units` (`make synth TOP=<unit>`), which keeps the flops that the top's
constants and unused outputs remove. At 1f2f7ff one flop sat in the top itself.

| Unit | Full top at ff55c30 | Alone at ff55c30 | Full top at 1f2f7ff | Alone at 1f2f7ff |
|---|---|---|---|---|
| mtm_intake | 1,474 | 1,530 | 1,488 | 1,530 |
| mtm_admit | 2,792 | 2,808 | 2,792 | 2,808 |
| mtm_alloc | 1,232 | 1,233 | 1,232 | 1,233 |
| mtm_enq | 5,342 | 5,478 | 5,342 | 5,478 |
| mtm_qman | 2,130 | 2,133 | 2,131 | 2,133 |
| mtm_sched | 6,892 | 6,890 | 5,480 | 5,482 |
| mtm_shape | 3,178 | 3,192 | none | none |
| mtm_deq | 3,074 | 3,077 | 3,074 | 3,077 |
| mtm_stats | 2,467 | 2,662 | 2,467 | 2,662 |
| mtm_integ | 707 | 728 | 707 | 728 |
| mtm_ctrl | 1,371 | 1,389 | 1,369 | 1,389 |
| Total | 30,659 | | 26,083 | |

## Known issues

Features not built yet:


Known faults and weaknesses:

- The event FIFOs of mtm_stats are sized for the rates in its design notes: each source
  within its own peak and all of them together within 2 events in 5 cycles, with bursts
  of 8. A long run of copies of 16 bytes or less closing at one per cycle after the
  output was stalled is not covered, and the bound checker would fail on the overflow.
  mtm_stats has 2,662 flops in `make synth TOP=mtm_stats` against an allotment of about
  2,500.
- A copy that qman removed or refused is counted as a drop when enq takes its record
  decrement. A soft reset that falls between the two loses that count.
- Mutant M040 of mtm_stats survives and is marked equivalent by reasoning, not by a
  proof.
- mtm_admit has 2,808 flops in `make synth TOP=mtm_admit` against an allotment of about 2,000 (2,078 before
  multicast and WRED). The 4-entry decision FIFO holds 264 of them.
- No top-level test checks the per-queue statistics of policed drops. `top_stats_mixed`
  covers sent copies and drops for threshold, exhausted, age, error and flush.
- `top_shape_wdrr` fails: four beams with one queue each share a 9 Gb/s link up to
  19% off their weights (beam 20 0.114 against 0.096).
- `top_shape_mpps` fails its exact order: after 299 packets a beam whose turn has
  ended sends again ahead of the beam whose turn has started. Its shares hold within
  0.77% and it carries 16 Mpps.
- `top_shape_commit_mpps_seed2` loses three decision slots at the rate commit and
  measures 15.98 Mpps against 16. Seed 1 loses none.
- The shaping checks rest on a few readings of the specification (the initial bucket,
  a CIR of 0, the bucket that bounds a beam's bursts, a beam whose next length is not
  yet known), which the verification guide lists under Shaping.
- No test raises `FATAL`, because the specification does not say how to place an
  uncorrectable word in a free list. The double-bit scenarios give no fixed
  `AUDIT_HELD`, because it depends on which copies behind the bad one were chosen
  before the quarantine. The clear sweep of `top_irq_basic` cannot tell a clear that
  wins over a same-cycle event from an event that comes one cycle later.

- Aged marking keeps a held packet from looking fresh only when `TIME_TICK` and
  `AGE_LIMIT` meet the rule of the specification, which no age limit meets at the
  reset tick of 96 cycles. The 131,072-cycle record pass that the rule allows is the
  idle pass time doubled, and is not measured under full traffic.
- The policer's decision and refill paths miss 96 MHz with ideal wires: by 0.30 ns in
  `make synth TOP=mtm_intake` and by 2.67 ns in the full-top `make synth` at 1f2f7ff, where they
  were the worst paths of the block before the shaper, although the layout estimate met the clock in
  both. Intake counts 1,530 flops against its allotment of about 1,500.
- An error log source that raises a second event while its first still waits for the
  log loses it (the overflow flag is set), and a fifth quarantine request while four
  wait for the queue manager is lost. Neither happened in the tests.
- `make pnr` misses setup at the slow corner after three runs: -0.13 ns on the first
  run (a link RAM read into alloc, since registered), -0.27 ns on the second (the
  scheduler's turn state, `u_sched.u_state.turn_reg`) and -0.16 ns at 1f2f7ff (45
  endpoints, -2.02 ns in all, worst from `u_sched.u_beam.grant_beam_reg` to
  `u_sched.u_state.pending_reg`). All three routed with no DRC error and met hold. The
  full-top synthesis at 1f2f7ff reports scheduler paths of about -1.7 ns with ideal
  wires, although its layout estimate meets the clock with no margin. The scheduler
  alone meets the clock with ideal wires since its three-stage decision (+0.27 ns in
  `make synth TOP=mtm_sched`), but laid out alone at ff55c30 it misses setup by
  0.45 ns (9 endpoints, from `u_store.b_beam_reg` to `u_beam.eligible_reg`). The
  shaper laid out alone at ff55c30 misses by 1.00 ns (67 endpoints), from its queue
  parameter RAM to the `host_rsp_data` port and by 0.48 ns between registers, from
  `u_queues.full_reg` to `u_queues.sweep_reg`. Both routed every net with no DRC
  error and met hold. The full top was not laid out at ff55c30, because its
  synthesis misses the clock by 6.50 ns.
- The full top misses the flip-flop target at ff55c30: 30,659 in `make synth`
  against fewer than 30,000. It had 26,083 at 1f2f7ff, before the shaper (3,178 in
  the full top) and the beam level of the scheduler (1,412 more) were merged.
- The full-top `make synth` at ff55c30 misses 96 MHz by 6.50 ns by the layout
  estimate and by 10.68 ns with ideal wires, on the shaper's queue sweep (a chain
  through the 256 bits of `u_shape.u_queues.ok_reg` into `sweep_reg`) and its link
  bucket (`u_shape.link_rate_reg` to `link_ok_reg`). The shaper synthesized alone
  meets the estimate (+0.01 ns). Because one path misses by far, synthesis relaxes
  the whole clock, so other paths of the full top may miss as well.
- The formal proofs run with `make formal` and are not in CI yet. Their depths and
  results are in the verification guide.
- Mutant M037 (the reset value of the admit other slot's write flag) survives
  `admit_small`. It is equivalent by the reasoning in its row but not proved.
- Mutants M012, M031 and M051 survive their tests (their rows in `dv/mutants/mutants.tsv`
  give the reasons). M012 is equivalent by the read-ready rule but not proved, and M031
  only adds scheduler evaluations, which no test loads enough to see. M051 sets the
  shaper's PIR margins at reset to the value that the first check computes anyway, so
  it only grants a beam decided in the first pass after initialization early, which
  the specification allows.
- The specification does not say in which phase of its 6-cycle frame admission
  decides, so the soft reset sweeps take the phase from the last first beat before
  each reset, and no register shows records or entries, so only `top_mc_exhaust`
  shows that they all come back.
- Line and branch coverage is not measured yet.
- The scheduler (6,890 flops in `make synth TOP=mtm_sched`, against an allotment
  of 4,000) and enq (about 5,300 against 2,500) are over their rough allotments. With
  the shaper's 3,192 the two units hold about 10,080 flops against the 7,500
  they were aimed at. The scheduler's beam level added the beam deficits and weights
  (about 1,100), the quarantine bits (256) and the three-stage decision (about 250),
  and only the committed bytes (512), which the shaper keeps, were taken out.
- A beam whose only queue waits for the queue manager's answers, or whose shaper bits
  fall for a cycle after a decision while its buckets are full, leaves the PIR tier
  for a few cycles. The tier holds the current beam for up to 6 cycles, but with one
  queue per beam at 64 bytes the beam shares of `top_shape_mpps` and `top_shape_wdrr`
  (known) still miss their 1% limit by up to 40% and 19%. `sched_unit`, whose bits
  stay set, meets it within 0.3%.
- The beam weighted DRR keeps a weight register per beam (512 flops) because every
  beam's test of its head against its deficit plus weight is registered each cycle.
- `top_softrst_phase_seed2` (known) no longer places its soft resets in all six phases
  of the admit frame (phase 2 is missed) since the shaper and the beam level changed
  the timing of the run. Seed 1 still covers all six.
- `top_shape_jumbo` (known) ends with 15 packets of beam 25 queued: the beam's
  `sh_pir_ok` bit stays low through 2,000 idle cycles with nothing committed, so the
  PIR tier never takes the beam again.
- The routed netlist is not proved equal to the RTL. ROUTED_ISSUE The synthesized
  netlist of the full top is proved equal by `make equiv` at both commits.
- The shaper has 3,192 flops against its allotment of 1,500: the eligibility bits and
  their margins (642), the committed bytes of the beams (512) and three refill
  pipelines (about 830). Its ideal-wire slack is -1.29 ns after two attempts (-0.85
  ns on an earlier RTL), on the 46-bit sum of the refill, where the synthesis turns
  the carry-select adder back into a ripple chain, and on the link bucket's one-cycle
  refill and compare.
- A queue's eligibility is late by up to 1.5 cycles per queue waiting for tokens, so
  more than 64 waiting queues make it later than the 1 us of the plan (384 cycles with
  all 256 waiting). A beam's is late by at most 1 us only while charges leave every
  other cycle of the beam engine free.
- The shaper charges one close with bytes sent every 2 cycles and holds eight waiting,
  merging a close into the newest waiting charge of its beam. Closes of alternating
  beams at more than W/2 + 8 in W cycles (copies of one beat) would overflow its
  charge FIFO and lose a charge. While the banks synchronize after a commit the
  limit is W/4 + 8, which copies of 48 bytes or less on alternating beams at line
  rate can exceed. An assertion flags the overflow; the unit test keeps to the
  limits, so no test reaches it.
- After a commit, a rate of 0 or a smaller depth shows in the eligibility bits only
  when the synchronizing pass reaches the entry, about 2,000 cycles later under full
  traffic.
