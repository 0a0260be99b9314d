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
  copy decision and one copy release per 6 cycles, the budget of 16 Mpps of copies.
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

Not built yet: policers, the shaper and the
beam-level weighted DRR, register shadows, and the
integrity unit (scrub, leak audit, error log, quarantine). The known-issues list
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
| DRR byte shares against quantum ratio | within 1% | within 0.15% | `make test` (`top_drr_shares`) |
| Bytes sent on a beam after its XOFF rises | at most 9,216 | 8,720 | `make test` (`top_xoff_headroom`) |
| Flip-flops | below 30,000 | 20,787 | `make synth` |
| Flip-flops of the shaper alone | about 1,500 | 3,192 | `make synth TOP=mtm_shape` |
| Setup slack of the shaper alone at 96 MHz, synthesis layout estimate | 0 or more | +0.01 ns (-1.29 ns with ideal clock and fan-out wires, -0.85 ns on an earlier RTL) | `make synth TOP=mtm_shape` |
| Beam rate against its PIR, unit level, 2 to 5 bytes a cycle | within 0.5% | within 0.25% | `make test` (`shape_unit_rates`) |
| Setup slack at 96 MHz, slow corner, synthesis layout estimate | 0 or more | +0.02 ns (-1.22 ns with ideal clock and fan-out wires) | `make synth` |
| Setup slack after layout, slow corner | 0 or more | -0.27 ns (-0.13 ns on an earlier RTL) | `make pnr` |
| Hold slack after layout, fast corner | 0 or more | +0.08 ns | `make pnr` |
| Router DRC errors | 0 | 0 | `make pnr` |

Beam rates within 0.5% and the burst bound in every window are measured at the
shaper's unit level only, because the shaper is not wired into the top yet. `make pnr` and `make equiv` run outside CI;
the last `make pnr` run routed every net of the full top with no router DRC error and
met hold at both corners, but missed setup at the slow corner (see the known issues).

## Known issues

Features not built yet:

- Policers: `hdr_policed` is always 0 and the idle-policer sweep of DR-7 does not exist.
- The shaper (`mtm_shape`: CIR, PIR, queue and link buckets, lazy refill, rate
  commit with its shadow banks) is built and passes its unit tests, but is not wired
  into the top yet, and neither is the beam-level weighted DRR. Beams are served
  round robin with no rate limit, and DR-8, DR-10 and DR-12 are covered at unit level
  only.
- Statistics events of intake and admit (policed, WRED, threshold, exhausted, and
  flush and error drops at admission) do not reach the statistics unit yet, and ENQ_MARKED
  is never sent, because the marked bit does not reach qman yet. `top_stats_mixed`
  shows only those differences.
- Register shadows. `COMMIT` and its pulse exist in the control unit, but the
  scheduler keeps no shadow banks yet, and the shaper, which has them, is not wired
  into the top, so a commit ends at once.
- The integrity unit: scrub, the aged bit, the leak audit, the error log and
  quarantine (DR-6, DR-7). An uncorrectable entry word sets the queue's quarantine
  flag, but the scheduler does not skip a quarantined queue yet.

Known faults and weaknesses:

- Top-level scenarios of multicast, WRED and ECN (the multicast form of DR-4, DR-14,
  the flush of one copy while another is read, the 32-beam rate, EWMA convergence)
  are written from the specification separately and are not in the suite yet. The
  admit unit test, the bounded multicast proof and the release checkers that run in
  every top test cover them at the unit level.
- mtm_admit has 2,808 flops in `make synth TOP=mtm_admit` against an allotment of
  about 2,000 (2,078 before multicast and WRED). The 4-entry decision FIFO holds 264
  of them.

- `top_stats_mixed`, `top_stats_b2b`, `top_irq_sources`, `top_integ_single`,
- `top_stats_mixed`, `top_stats_b2b`, `top_integ_single`,
  `top_integ_double_link`, `top_integ_double_record`, `top_integ_double_entry`,
  `top_dr7_age_wrap`, `top_reset_integ` and `top_errlog_overflow` fail until the
  admission events and the integrity unit are in the block (`top_dr7_age_wrap`
  sends packets held for three wraps of the arrival time).
- The double-bit scenarios accept any `AUDIT_HELD` and mismatch bit for the buffers
  of a quarantined queue, and no test raises `FATAL`, because the specification does
  not say what to expect. The clear sweep of `top_irq_basic` cannot tell a clear that
  wins over a same-cycle event from an event that comes one cycle later.

- The arrival time is 10 bits of 1 us ticks by default, so a packet held for more than
  1,024 ticks can look fresh to the age check until the scrub sets the aged bit (DR-7).
- An uncorrectable record word met by a decrement sends no release, because its length
  cannot be trusted, so that queue's usage stays high until a soft reset. Carrying the
  length on the decrement request would fix it.
- `make pnr` misses setup at the slow corner after two attempts: -0.13 ns on the first
  run (a link RAM read into alloc, since registered) and -0.27 ns on the second (the
  scheduler's turn state, `u_sched.u_state.turn_reg`). Both routed with no DRC error
  and met hold. The full-top synthesis still reports scheduler paths of about -1.2 ns
  with ideal wires, although its layout estimate meets the clock.
- The formal proofs run with `make formal` and are not in CI yet. Their depths and
  results are in the verification guide.
- Mutant M037 (the reset value of the admit other slot's write flag) survives
  `admit_small`. It is equivalent by the reasoning in its row but not proved.
- Mutants M012, M031 and M045 survive their tests (their rows in `dv/mutants/mutants.tsv`
  give the reasons). M012 is equivalent by the read-ready rule but not proved, and M031
  only adds scheduler evaluations, which no test loads enough to see. M045 sets the
  shaper's PIR margins at reset to the value that the first check computes anyway, so
  it only grants a beam decided in the first pass after initialization early, which
  the specification allows.
- A datapath soft reset in every phase of the admit decision frame, with an access in
  the first cycle after it, is covered by the admit unit test (`admit_small`); its
  top-level scenario is not in the suite yet.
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
