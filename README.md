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
  to 7, beams round robin, XOFF at the next decision, at most 9,216 bytes per beam in
  flight.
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

Not built yet: the shaper and the beam-level weighted DRR and register shadows. The
known-issues list
below carries each of them.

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
| Mixed unicast and multicast, 128 to 1,500 bytes | 10 Gb/s | 11.16 Gb/s | `make test` (`top_mc_mixed_rate`) |
| Policer green bytes against its CIR (1.536 Gb/s) under 16 Mpps of 64-byte packets | none stated (RFC 2698 bound: CBS plus 9,216 bytes) | +0.026% (20 of 77,100 bytes) | `make test` (`top_police_rate`) |
| The same over 150,000 packets | none stated | -0.001% (20 of 1,451,988 bytes) | `make longrun` (`top_police_rate_long`) |
| Flip-flops | below 30,000 | 26,083 | `make synth` at 1f2f7ff |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | 0.00 ns (-2.67 ns with ideal clock and fan-out wires) | `make synth` at 1f2f7ff |
| Setup slack after layout, slow corner | 0 or more | -0.16 ns (-0.27 ns and -0.13 ns on earlier RTL) | `make pnr` at 1f2f7ff |
| Hold slack after layout, fast corner | 0 or more | +0.06 ns | `make pnr` at 1f2f7ff |
| Router DRC errors | 0 | 0 | `make pnr` at 1f2f7ff |
| Nets not routed | 0 | 0 of 242,707 | `make pnr` at 1f2f7ff |
| Units whose synthesized netlist equals their RTL | all | 27 of 27 | `make equiv-units` at 1f2f7ff |
| Full-top synthesized netlist equal to the RTL | proved | proved in about a minute | `make equiv` at 1f2f7ff |
| Top-level scenario on the synthesized netlist from unknown state | passes, control outputs known after reset | passed (`drr_example`), every control output known from the first cycle after reset | `make gatesim` at 1f2f7ff |

Beam rates within 0.5% and the burst bound in every window need the shaper, which is
not built, so they are not measured yet. `make pnr` and `make equiv` run outside CI;
the last `make pnr` run routed every net of the full top with no router DRC error and
met hold at both corners, but missed setup at the slow corner (see the known issues).

The flip-flops of each unit below are counted by instance name in the netlist of the
full-top `make synth` at 1f2f7ff, and beside them in the netlist of the unit
synthesized alone by `make equiv-units` (`make synth TOP=<unit>`), which keeps the
flops that the top's constants and unused outputs remove. One flop sits in the top
itself.

| Unit | Flip-flops in the full top | Flip-flops alone |
|---|---|---|
| mtm_intake | 1,488 | 1,530 |
| mtm_admit | 2,792 | 2,808 |
| mtm_alloc | 1,232 | 1,233 |
| mtm_enq | 5,342 | 5,478 |
| mtm_qman | 2,131 | 2,133 |
| mtm_sched | 5,480 | 5,482 |
| mtm_deq | 3,074 | 3,077 |
| mtm_stats | 2,467 | 2,662 |
| mtm_integ | 707 | 728 |
| mtm_ctrl | 1,369 | 1,389 |

## Known issues

Features not built yet:

- The shaper (CIR, PIR, queue and link buckets, lazy refill, rate commit), the
  beam-level weighted DRR and the rules of DR-8, DR-10 and DR-12. Beams are served
  round robin with no rate limit.
- Register shadows. `COMMIT` and its pulse exist in the control unit, but the shaper
  and the scheduler keep no shadow banks yet, so a commit ends at once.
- The scheduler does not skip a quarantined queue yet. Its pops of such a queue miss
  in the queue manager, so no copy is sent, but they take decision slots.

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
  are the worst paths of the block, although the layout estimate meets the clock in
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
  wires, although its layout estimate meets the clock with no margin.
- The formal proofs run with `make formal` and are not in CI yet. Their depths and
  results are in the verification guide.
- Mutant M037 (the reset value of the admit other slot's write flag) survives
  `admit_small`. It is equivalent by the reasoning in its row but not proved.
- Mutants M012 and M031 survive their tests (their rows in `dv/mutants/mutants.tsv`
  give the reasons). M012 is equivalent by the read-ready rule but not proved, and M031
  only adds scheduler evaluations, which no test loads enough to see.
- The specification does not say in which phase of its 6-cycle frame admission
  decides, so the soft reset sweeps take the phase from the last first beat before
  each reset, and no register shows records or entries, so only `top_mc_exhaust`
  shows that they all come back.
- Line and branch coverage is not measured yet.
- The simulation checker of class 0 service in the scheduler test allows 6 cycles per
  beam plus 16, but round robin can pass a beam whose XOFF is set at its turn, so the
  wait can span two rounds. It passes on the seeds in the suite, which is not a
  guarantee on others.
- The scheduler (about 5,400 flops against an allotment of 4,000) and enq (about
  5,300 against 2,500) are over their rough allotments, though the block is well
  under its 30,000 flop target.
- A whole-top equivalence check does not finish within 15 minutes, so `make
  equiv-units` proves each unit instead.
