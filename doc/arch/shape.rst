Shaper
======

The shaper (``mtm_shape``) keeps the token buckets of the beams, the queues and the
link, and gives the scheduler one eligibility bit per queue, two per beam and one for
the link. Beam and queue state sits in four single-port RAMs. The beam engine serves
the beam bucket and beam parameter RAMs, and the queue engine the queue bucket and
queue parameter RAMs, so that each RAM has exactly one engine. The link bucket is
refilled every cycle in flops.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mtm_shape``
     - Ports, input registers of the decision and close buses, cycle counter, bank
       select and commit cycle, host decode and answer, the link bucket and its
       parameters
   * - ``mtm_shape_beams``
     - Beam engine: charge FIFO, which merges a close into the newest charge of the
       same beam, and retry register, committed bytes, CIR and PIR bits with their
       margins, recheck requests, sweep and bank copy, beam RAMs
   * - ``mtm_shape_queues``
     - Queue engine: four-place decision buffer, queue bits with their margins, the
       sweep of the queues that wait, full passes, queue RAMs
   * - ``mtm_shape_refill``
     - Four-stage bucket arithmetic: refill, charge, cap and CIR floor
   * - ``mtm_shape_add``
     - Carry-select adder for the wide sums

RAM layouts
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - RAM
     - Words x bits
     - Word
   * - Beam buckets
     - 64 x 107
     - CIR tokens [44:0], PIR tokens [89:45], refill cycle [105:90], epoch [106].
       Only the first 32 words are used. The array is declared 64 words deep, the
       depth of the smallest macro, because 32 x 107 bits would become flops.
   * - Beam parameters
     - 32 x 192
     - Bank 0 in [95:0] and bank 1 in [191:96], each CIR [23:0], PIR [47:24], CBS
       [71:48] and PBS [95:72]
   * - Queue buckets
     - 256 x 62
     - Tokens [44:0], refill cycle [60:45], epoch [61]
   * - Queue parameters
     - 256 x 96
     - Bank 0 in [47:0] and bank 1 in [95:48], each rate [23:0] and depth [47:24]

Holding both banks in one parameter word lets every operation read the old and the
new parameters at once, which the first touch after a commit needs, and a host write
or a bank copy changes one bank with the bit mask. The engines write each RAM with
reset values for 256 cycles after ``rst_n`` and then raise ``init_done``.

Operations
----------

Each engine issues at most one operation a cycle and runs it through five stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Issue: read the bucket word and the parameter word
   * - 1
     - Elapsed cycles, epoch check, choice of the bank, first stage of the arithmetic.
       A bank copy writes the parameter word in this cycle.
   * - 2
     - Elapsed cycles times the three bytes of the rate
   * - 3
     - Bucket plus refill minus charge, reduced to two terms by carry-save adders,
       with the fraction bits added, and room under the cap less the charge
   * - 4
     - Whole bytes of the sum, and in parallel their compares with the cap and
       the CIR floor, then the choice of the result
   * - 5
     - Bucket write, when needed, and the eligibility bits of the entry

A bucket is written back by every charge, by the first touch after a commit and by
any operation that finds 2^15 or more cycles since the bucket's refill cycle. The
refill cycle is a 16-bit count, and every bucket is visited at least once every
2^14 cycles plus a pass (see Sweep), so the count never wraps. Nothing issues in a
cycle in which stage 5 writes the bucket RAM or stage 1 writes the parameter RAM.

Two operations on one entry are never in flight together, so a read never misses an
earlier write. The order of issue is:

1. In the beam engine, a charge from the retry register, then a charge from the
   FIFO. In the queue engine, the oldest waiting decision whose queue has no
   operation in flight.
2. The host.
3. In the beam engine, a recheck of a beam decided since its last check.
4. The sweep.

Checks and the sweep wait while any charge waits, because their writes would keep
the charges out of the RAM.

At 16 Mpps the beam engine uses two bucket RAM slots of every six for the charge and
one for a recheck, and the queue engine two for the charge. The rest goes to the
host and the sweep.

Eligibility bits
----------------

Each queue and each beam bucket has an eligibility bit and a margin bit. A check in
stage 5 sets the bit when the condition of the interface specification holds, and
the margin when it would still hold after one more packet of 9,216 bytes. A decision
cannot wait for a check, because the next decision may sample the bits two cycles
later. So a decision copies each margin into its bit and clears the margin, and the
next check restores both.

The beam engine compares its buckets with the committed bytes of the beam in stage
4, less the charge of the operation itself. A decision on the beam in stage 4 or 5
is not in that figure, so its check takes the margin as the bit, as a decision
does. The committed bytes of a beam fall by the unsent part of a copy when it
closes and by the sent part when its charge is written, so that the bucket and the
committed bytes always change together.

The queue engine counts the decisions on the queue made since its word was read.
Their charges still wait in the decision buffer, because no other operation on the
queue issues meanwhile. One later decision is covered by the margin, and two clear
the bit until the next check.

Sweep
-----

The beam sweep checks every beam in turn. A decision also asks for a prompt
recheck of its beam, ahead of the sweep.

The queue sweep checks only the queues whose bit or margin is clear, in turn from
the last one checked, because a set margin cannot be lost without a decision, and
the decision's own charge rechecks the queue. A full pass checks every queue. It
runs after every commit and every 2^14 cycles.

The next queue is found in two levels. Every group of 16 queues gives its first
wanted queue, and the search then takes the sweep's own group above the sweep, the
first later group, or the first group of all. The sweep's own queue is kept apart,
so the issue of the cycle only chooses between the results at the end.

Commit and epochs
-----------------

The bank select flips and the commit cycle is recorded at ``commit_pulse``. Every
bucket carries the epoch, the bank select at its last write. An operation that finds
an old epoch refills the bucket with the old bank's rate up to the commit cycle,
caps it at the smaller of the two depths, and writes it with the new epoch and the
commit cycle as its refill cycle. A charge that finds an old epoch is applied by a
second operation after that write. In the beam engine the charge moves to the retry
register, so the charges behind it go on. In the queue engine a later waiting
decision of another queue may go ahead.

After the pulse the sweeps of both engines run a pass over every entry, which also
copies the active bank of the parameter word into the shadow bank in stage 1. The
engine's part of ``shadow_busy`` stays high until the last entry of the pass has
left stage 5. The link's shadow parameters are copied into the active ones at the
pulse itself.

Link bucket
-----------

The link bucket is kept in flops as its whole bytes below the depth (the room) and
the fraction that the next refill will leave, with that refill's carry. The charge
and the depth have no fraction bits, so the fraction only adds the rate each cycle
and its carry is ready at the clock edge. The room is held as a 14-bit low part, a
high part and the carry between them, which is added to the high part a cycle
later, so that no carry chain runs the full 26 bits in one cycle. The bucket is
capped when the room is below the refill's whole bytes plus the carry, or equal
with a fraction left, which only the low part and a test of the high part and its
carry for zero and sign decide. A commit adds the change of depth to the room,
which a host write of the depth has prepared. A read of the link's ``TOKENS``
rebuilds the bucket from the depth, the room and the fraction.

The link bit compares the bucket before the cycle's refill and charge with the
committed bytes before the cycle's close, plus the cycle's decision. A close takes
at most its length off the committed bytes and its sent bytes off the bucket, so
the bit is never early and is late by one cycle at most.

Host access
-----------

A request for an engine is held until the engine issues it. A parameter write goes
straight to the parameter RAM with the mask of its field in the shadow bank, and is
refused with BUSY when ``shadow_busy`` or the pulse is high in the issue cycle. A
read of tokens reads the bucket RAM, and the answer leaves from stage 1. Errors and
the link are answered in the next cycle.

Budgets and timing
------------------

``make synth TOP=mtm_shape`` gives 3,289 flip-flops and 8 SRAM macros. The slack
at 96 MHz is +0.02 ns in the estimate with wires and clock tree and -0.15 ns with an
ideal clock and fan-out wires, on the committed bytes of the link and of a beam. In
the full-top ``make synth`` no path of the shaper is among the ten worst with ideal
wires, and with the layout estimate the top's worst path (+0.05 ns) runs from the
beam bucket RAM through the elapsed time to the write flag of stage 1. The flops
go mostly to the bits and margins (642), the committed bytes of the beams (512), the
three refill pipelines (about 880), the link (about 200) and the charge FIFO and
decision buffer (about 250).
