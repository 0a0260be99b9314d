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
       select and commit cycle, host decode and answer register, the link bucket
       and its parameters
   * - ``mtm_shape_beams``
     - Beam engine: charge FIFO of eight charge slots, which merges a close into
       the newest charge of the same beam, the slot return, retry register,
       committed bytes, CIR and PIR bits with their spare figures, recheck requests, the
       beams written since the last commit, sweep and bank copy, beam RAMs
   * - ``mtm_shape_queues``
     - Queue engine: four-place decision buffer, queue bits with their margins, a
       spare figure for one queue of each beam, the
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
     - Choice of the elapsed cycles, each of their two bytes times each of the three
       bytes of the rate, and the test of the elapsed cycles for 2^15 or more
   * - 3
     - Bucket plus the six products minus charge, reduced to two terms by carry-save adders,
       with the fraction bits added, and room under the cap less the charge
   * - 4
     - Whole bytes of the sum, and in parallel their compares with the cap and
       the CIR floor, then the choice of the result
   * - 5
     - Bucket write, when needed, and the eligibility bits of the entry

A bucket is written back by every charge, by the first touch after a commit and by
any operation that finds 2^15 or more cycles since the bucket's refill cycle. In the
queue engine a check of the sweep leaves a first touch after a commit to the full
pass when the queue's beam had no queue written before the commit (see Commit and
epochs). The last test is made in stage 2 on the registered elapsed cycles,
because the RAM's read data arrives about 5.2 ns into stage 1 at the slow corner.
For the same reason stage 1 subtracts the refill cycle in two bytes, from the
current cycle and from the commit cycle alike, and gives the high byte for both
carries out of the low byte. Stage 2 chooses by the registered carry and the
epoch check. A subtraction of the full 16 bits behind the epoch check missed the
clock by 0.35 ns with ideal wires at 5af790a. The refill cycle is a 16-bit count, and every bucket is visited at least once every
2^14 cycles plus a pass (see Sweep), so the count never wraps. Nothing issues in a
cycle in which stage 5 writes the bucket RAM or stage 1 writes the parameter RAM.

Two operations on one entry are never in flight together, so a read never misses an
earlier write. The order of issue is:

1. In the beam engine, a check of a beam written before the last commit (see
   Commit and epochs), then a charge from the retry register, then a charge from
   the FIFO. In the queue engine, the oldest waiting decision whose queue has no
   operation in flight.
2. The host.
3. In the beam engine, a recheck of a beam decided since its last check.
4. The sweep. In the queue engine, the sweep and a full pass share this place
   (see Sweep).

Checks and the sweep wait while a charge can issue, because their writes would keep
the charges out of the RAM. They still issue while every waiting charge is held by
its own beam or queue in stages 2 to 5, and their writes then come after the charge
can issue. Without this, a queue or beam decided every 6 cycles with one charge
behind would keep every check out for as long as the decisions last, and after a
commit, when many charges wait for a crossing write, the sweep of the waiting
queues would stop for hundreds of cycles. An operation in stage 1 on the beam or
queue of a waiting charge closes the cycle, because a check issued then would write
in the first cycle in which that charge can issue. In the queue engine the charge in
stage 1 itself leaves the buffer in that cycle, so it opens the cycle unless
another decision of its queue waits. A refresh pass leaves these slots to the sweep
in the first half of the refresh period, because its writes there made a waiting
queue's grant up to 3 cycles later in ``shape_unit_rates``.

At 16 Mpps the beam engine uses two bucket RAM slots of every six for the charge and
one for a recheck, and the queue engine two for the charge. The rest goes to the
host and the sweep.

In the beam engine the fields that follow an operation from stage 2 to stage 5
travel as one stage word.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Contents
   * - Beam
     - The beam of the operation
   * - Last
     - The operation is the last beam of a synchronizing pass
   * - Write
     - Stage 5 writes the bucket RAM
   * - Cross
     - The bucket was of the old epoch, so the write takes the commit cycle as its
       refill cycle
   * - Epoch
     - The epoch written with the bucket
   * - CIR rate, PIR rate
     - The active CIR and PIR are not 0
   * - Charge
     - The bytes charged, 0 for a check

Whether the charge still owes its bytes to the committed bytes is kept beside the
word up to stage 5, because a soft reset clears it and nothing else of the word.

Eligibility bits
----------------

Each queue has an eligibility bit and a margin bit. A check in stage 5 sets the
bit when the condition of the interface specification holds, and the margin when it
would still hold after one more packet of 9,216 bytes. A decision cannot wait for a
check, because the next decision may sample the bits two cycles later. So a decision
copies the queue's margin into its bit and clears the margin, and the next check
restores both.

Each beam bucket has an eligibility bit and a spare figure, the whole bytes by
which the bucket exceeded the committed bytes at the last check. The figure is
kept in units of 1,024 bytes, rounded down, and saturates at 15 units (15,360
bytes). It is 0 whenever the bit is clear. A decision on the beam keeps the bit
only while the figure covers the decided length, rounded up to whole units, and
takes that length off the figure. The bit is therefore correct in the cycle after
the decision, and the scheduler finds it set for the beam's next decision six
cycles later whenever the figure of the last check covered both packets, each
rounded up. The coarse unit keeps the figures within the flip-flop budget. Note
that it costs a 64-byte packet a whole unit, so a full bucket covers 15 such
decisions between two checks of the beam, which come about every eight cycles. A single
margin of 9,216 bytes was used before, which a beam with a PBS below that figure
never reached, so its bits fell after every decision and rose only with the
recheck about eight cycles later, after the scheduler had passed the beam over.

The figure can only be low. Refills and the unsent part of a close raise the true
figure, and a charge lowers the bucket and the committed bytes together. The
CIR floor only lowers a charge. The commit, which can lower a bucket to a new
depth, clears the bits and figures of the beams whose depth was written, or a rate
written 0, since the last commit. The figures of the other beams still hold, because
their buckets are those that the figures were taken from and a refill at any rate,
new or old, only raises them.
The queue engine does the same for the queues. A commit clears the margins and the
spare figure of every queue of a beam with a queue written since the last commit,
and leaves the others, so a beam whose queues were not written keeps its place in
the weighted DRR order while the banks are copied.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Contents
   * - ``cir_ok_reg``, ``pir_ok_reg``
     - One bit per beam, driven on ``sh_cir_ok`` and ``sh_pir_ok``
   * - ``cir_spare_reg``, ``pir_spare_reg``
     - 4 bits per beam, the spare figure in units of 1,024 bytes

The beam engine compares its buckets with the committed bytes of the beam in stage
4, with a decision on the beam in that cycle and less the charge of the operation
itself. A decision on the beam in stage 5 is not in that figure, so stage 5 takes
the decided length off the new spare figure, as a decision does. The decision of
stage 4 is counted because a beam decided every six cycles could otherwise settle
into a phase in which every check meets a decision in stage 4.
The committed bytes of a beam fall by the unsent part of a copy when it closes and
by the sent part when its charge is written, so that the bucket and the committed
bytes always change together.

Every change of the committed bytes (a decision, the unsent part of a close, the
charge of stage 5) is first registered with its beam split into two one-hot parts,
4 bits for the upper two bits of the beam number and 8 bits for the lower three,
and the committed bytes of each beam take it a cycle later. Each beam then finds
its changes with one AND gate in front of its sum. A full decode into one bit per
beam costs 32 flip-flops a change, and an encoded beam leaves the decode and the
sum too long for one cycle. With the beam encoded and decoded in front of the sum,
the full design missed the clock by 2.2 ns with ideal wires at 27547d8. So that the check sees the
same figure as before, stage 4 adds the decision and the close that still wait for
its beam. A waiting charge is never of the beam in stage 4, because the two
operations would have been in flight together.

A check of a queue takes off its bucket the decisions on the queue made since its
word was read. Their charges still wait in the decision buffer, because no other
operation on the queue issues meanwhile. Stage 4 adds up their lengths in units of
64 bytes, each rounded up, with a decision in that cycle, and stage 5 subtracts the
sum and a decision in stage 5 from the bucket through one carry-save stage. The bit,
the margin and the spare figure of a check therefore count every decision so far,
whether or not one waits.

A queue decided every six cycles often meets its next decision before its last
charge is checked, with its margin still clear from the decision before. A spare
figure covers that decision. One per queue would cost 2,048 flip-flops, so the
queue engine keeps one for a single queue of each beam, named by a tag of the
queue's class. A check moves the tag to its queue, unless one of the rules below
keeps it, and sets the figure from the bucket less the waiting decisions. A decision on the tagged queue takes its length
off the figure as in the beam engine, and the queue keeps its bit while the figure
covers the length or the margin is set. The queue figure keeps units of 64 bytes,
because a queue of a depth below 9,216 bytes never has its margin set and lives
on its figure. In units of 256 bytes, a queue of 8,000 bytes cleared its bit at 69
of 100 decisions of 64 bytes in the unit testbench.

The scheduler serves the queues of a beam in runs, and three rules keep the tag on
the queue being served:

* A check of a full pass leaves the tag and the figure alone. It would otherwise
  move the tag to an idle queue of the same beam, and the served queue's bit would
  fall at its second decision between two checks.
* A decision on a queue that is not tagged takes the tag when the queue's margin
  is set. The margin covers 9,216 bytes after every earlier charge, so the figure
  becomes 144 units less the decided length in units. A decision on the tagged
  queue with its margin set keeps the larger of that figure and the old figure
  less the length.
* While a decision of the tagged queue waits in the buffer or its charge is in
  stages 1 to 4, no check and no decision of another queue of the beam takes the
  tag. Otherwise a single long copy of another class would take the tag between
  two decisions of the queue being served, and that queue's bit would fall until
  its charge is checked. A decision that takes the tag goes ahead of a check of
  another queue of the beam in the same cycle. A check of the decided queue
  itself goes first, because its figure already counts the decision.

A queue that spends its margin on a decision while the tag is held by a busy
queue of its beam gets a second figure, which the engine keeps for one queue in
all. The figure is set to 144 units less the decided length, every later
decision on that queue takes its length off it, and a commit drops it. It covers
the next decision of the queue before its charge is checked, as the tag does for
the queue being served.

With these rules a queue keeps its bit while its bucket holds 9,216 bytes or more
after its decisions, unless it is decided three times between two checks, its
two decisions between checks exceed 9,216 bytes together, each rounded up to 64
bytes, or it has no tag and another queue took the second figure after its
decision. At a depth of 16,384 bytes or less, two such decisions leave the queue
below 9,216 bytes anyway.
``shape_unit`` checks the bits in every cycle, for two queues of one beam served
in runs of one 1,500-byte copy and 23 copies of 64 bytes and then for three
queues of one beam in random order, a decision every 6 to 9 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Contents
   * - ``ok_reg``, ``margin_reg``
     - One bit per queue, the bit driven on ``sh_queue_ok`` and its margin
   * - ``tag_reg``
     - The class of the tagged queue of each beam
   * - ``spare_reg``
     - 8 bits per beam, the tagged queue's spare figure in units of 64 bytes
   * - ``extra_valid_reg``, ``extra_queue_reg``, ``extra_spare_reg``
     - The second figure in units of 64 bytes, its queue and whether it holds

Charge slots
------------

Each entry of the beam engine's charge FIFO is one of the ``MTM_CHARGE_SLOTS`` (8)
charge slots of the handshake with deq (see the charge slot section of
:doc:`units`). A close that charges bytes either adds to the newest entry, when it
is of the same beam and not being taken in stage 1, or takes a new entry. The FIFO
never overflows, because deq starts a copy only while it counts a free slot.

``ch_free_count`` is a flop that counts the slots freed in the previous cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event in a cycle
     - Slots returned in the next cycle
   * - A close with bytes merges into the newest entry
     - 1
   * - An entry leaves the FIFO in stage 1, to the bucket or to the retry register
     - 1
   * - A close with an ``sc_sent`` of 0
     - 0
   * - ``dp_rst``
     - 0, and the FIFO and retry register are emptied

At most one merge and one departure happen in a cycle, so the count fits in
``MTM_CHARGE_FREE_W`` (2) bits. The retry register holds a charge outside the
slots, and an entry leaves for it only while it is empty. The assertion
``charge_fifo_room`` in the shaper's checker fails if a close with bytes finds the
FIFO full, which the handshake rules out.

Sweep
-----

The beam sweep checks every beam in turn. A decision also asks for a prompt
recheck of its beam, ahead of the sweep. Any check or charge of the sweep's beam
counts as the sweep's visit, and after a commit it copies the parameter word as
the sweep's own check does. A beam decided every 6 cycles has an operation in
flight in nearly every cycle, and would otherwise hold the sweep and the bank copy
for thousands of cycles.

The queue sweep checks only the queues whose bit or margin is clear, in turn from
the last one checked, because a set margin cannot be lost without a decision, and
the decision's own charge rechecks the queue.

A full pass checks every queue, from queue 0 up, with an index of its own. It runs
after every commit and every 2^14 cycles, and the sweep goes on while it runs.
The pass takes every check slot that the sweep leaves, because the sweep's queue is
busy or it has none. When the pass reaches the sweep's own queue, it checks the
queue for both, and the sweep moves on. Otherwise the pass goes ahead of the sweep
only once it has gone without a visit for 31 cycles, so it takes at most one check
slot in 32 cycles from a waiting sweep. This holds in every check slot, also in the
slots of charges held by their queues, and for the pass after a commit as for the
refresh pass. A visit of the commit pass takes two cycles of the bucket RAM, the
check and the write of the new epoch, and three when it copies the parameter word,
so a visit every 8 cycles would leave the sweep too few slots for 1.5 cycles per
waiting queue even without traffic.

The register ``full_wait_reg`` counts the cycles since the pass's last visit, and
the checker assertion ``pass_yields_to_sweep`` holds the pass to this share. The
sweep's round over the queues that wait therefore grows by at most one check in 32
during a pass, and by the bucket write-backs of the pass, however many queues and
charges wait. With 64 queues waiting, ``shape_unit`` measures the latest grant at 76
to 81 cycles in a refresh pass and 74 to 77 outside (seeds 1, 2 and 5).
``shape_unit_commit_late`` decides every 12 cycles, half of them on six queues that
never wait, and commits again after each synchronization, and measures 92 cycles in
the commit passes and 83 outside.

A refresh pass ends within its period also in the worst case, at 16 Mpps with the
sweep never short of a queue. A decision every 6 cycles takes two cycles of the
bucket RAM for its charge, the issue and the write, which leaves four for checks.
Once the pass is due, it waits for the next such cycle in which its queue is not in
flight, which is at most 8 cycles with a charge, a write-back and a check of the
queue ahead of it. Every visit therefore comes within 40 cycles of the one before,
and the 256 visits within 10,240 cycles, against the 16,384 of the period. Host
requests are not counted, because the host has one request open at a time. With
every queue waiting the pass is quicker still, because the sweep reaches the pass's
queue within one round of 384 cycles and the two then go on together. A commit
pass ends within the same 10,240 cycles. In ``shape_unit`` the refresh passes with
64 queues waiting took 6,900 cycles at most. The synchronization after a commit
took up to 7,982 cycles under random traffic at up to 16 Mpps, because the sweep
then always has a queue whose margin a decision has cleared. With no queue waiting the
synchronization after a commit took 516 cycles.

The deadline keeps the 16-bit refill cycle of every bucket from wrapping. A bucket
is written back by any operation that finds 2^15 or more cycles since its refill
cycle, so every bucket must be visited at least once every 2^15 cycles. A pass that
ends within its period visits each queue at most 2^14 plus the pass's length
apart, which is within that limit.

A charge of the queue at the pass's index also counts as the pass's visit of that
queue, and the index moves on. The charge reads and writes back the bucket and
reads the parameter word, as a check does, and a commit pass copies the parameter
word from it in stage 1. This is needed for a queue decided every 6 cycles,
because its charge is then in stages 1 to 4 in every slot free for a check, and
a check of the queue could not issue while the decisions last. With this rule a
refresh pass took 1,530 cycles in ``shape_unit`` with one queue decided every 6
cycles. The checker assertion ``full_pass_within_period`` requires every pass to
end within 2^14 cycles, and ``shape_unit`` requires a refresh pass to end within
10,240 cycles (half the period and 2,048 cycles) while one queue is decided every
6 cycles.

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

The queue engine treats a queue of a beam with no queue written before the pulse
(``changed_reg``) differently, because both banks then hold the same rate and
depth. An operation that finds an old epoch refills such a bucket up to the current
cycle, as it would with the new epoch, and a charge is applied at once. A check of
the sweep does not write the bucket, and leaves the new epoch to the pass, so the
sweep's first round after a commit costs no more than any other. Only a bucket of a
written beam needs the second operation, because its first touch stops at the
commit cycle.

After the pulse the sweeps of both engines run a pass over every entry, which also
copies the active bank of the parameter word into the shadow bank in stage 1. The
queue engine copies only the words of beams with a queue written before the pulse,
because the two banks of every other queue already hold the same rate and depth. The
engine's part of ``shadow_busy`` stays high until the last entry of the pass has
left stage 5. The link's shadow parameters are copied into the active ones at the
pulse itself.

The queue engine's pass ends within 10,240 cycles and its last write five cycles
later, because it waits behind the charges and yields to the sweep (see Sweep). So
that the eligibility does not wait for it, the pulse also does this:

* It clears every margin of both engines and every spare figure of the queue
  engine. An operation that read the parameter word before the pulse reaches
  stage 5 up to four cycles after it, and sets none of them.
* It clears both bits and both spare figures of every beam whose CBS or PBS was
  written, or whose CIR or PIR was written 0, since the previous pulse, as a 32-bit
  register of written beams records them. A new non-zero rate is not recorded. For four cycles no check
  changes the bits of those beams, so they stay clear until a check of the new bank.
* It asks for a recheck of every beam, and rechecks go ahead of the sweep.

From the pulse cycle on, the beam engine checks the written beams before anything
else, the lowest beam first. In the pulse cycle it takes them from the register of
written beams, because a check issued then reads the new bank in stage 1 and
reaches stage 5 just after the four cycles. A check of a written beam also goes
ahead of a waiting charge, but the next free cycle after it belongs to the
charges. They keep every other issue, so the charge FIFO cannot fill while all 32
beams are checked, and no charge is lost. Any operation on a written beam that
reaches stage 5 after the four cycles sets its bits, so a charge of the beam
counts as its check.

Each of these checks finds a bucket of the old epoch and writes it back, so it
takes two cycles of the bucket RAM, and so does each charge let in after one. The
bits of N written beams are therefore back at most 4N + 12 cycles after the pulse:
two cycles for each check and each charge between them, up to six cycles of
write-backs already in flight at the pulse, and six cycles through stage 5 to the
bits. The hold lasts at most 28 cycles with 4 written beams and 140 cycles with
all 32. ``shape_unit`` checks this bound at every commit, and the checker asserts
the 32-beam figure.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Longest hold after a commit
     - ``shape_unit``
     - ``shape_unit_seed2``
     - ``shape_unit_seed5``
   * - 4 written beams, copies closing
     - 16 cycles
     - 9 cycles
     - 9 cycles
   * - 32 written beams, copies closing
     - 103 cycles
     - 92 cycles
     - 90 cycles

The hold costs throughput when the input runs at exactly 16 Mpps. A decision slot
in which the only ready packet belongs to a held beam is lost, and such an input
never gives it back. With four written beams the bits of the first are clear for
about 5 cycles and those of the last for about 15, so a commit of new depths loses
a slot whenever one of those beams receives a packet in that window. A commit of
new non-zero rates, which is how a beam follows its modulation, holds no beam.

A beam that was not written keeps its bits and spare figures, which its buckets
still justify. A queue can be chosen once
more on its old bit, after which its own charge, or the pass, checks it with the
new bank.

Bounds
------

The specification allows a grant to be late but never early, and the mission's
bounds are a beam's bytes in any window within its depth plus 9,216 bytes above
its rate times the window, and every rate within 0.5%. The lateness of the bits
is worked out against both here.

A queue's bit is late by up to 1.5 cycles per queue that waits for tokens, 384
cycles with all 256 waiting, because the sweep checks those queues in turn and
reaches one about every 1.5 cycles under full traffic. A full pass, after a commit
as well, takes at most one check slot in 32 cycles from the sweep, with a possible
write-back. At 16 Mpps, with 21.3 check slots in 32 cycles, the figure therefore
grows to 1.66 cycles per waiting queue during a pass (32 / 19.3). In
``top_late_flood_commits``, with 64 queues waiting, decisions at 16 Mpps and a
commit after every synchronization, the widest spread of a copy's departure is 130
cycles against the 143 allowed. A late bit lets no queue
send more, so no burst bound is touched. The queue's tokens keep accumulating while
its bit is late, so the rate is kept unless the bucket reaches its depth first. At
the largest rate (16 bytes a cycle) 384 cycles are 6,144 bytes, and at 10 Gb/s
5,000 bytes, both below the reset depth of 16,384 bytes. The specification states
the depth that a queue needs, and the sweep was not shortened.

A single waiting queue is checked every 6 cycles, as soon as its previous check
has left stage 5, so its bit rises at most 10 to 12 cycles after the bucket
reaches 0 in ``shape_unit``, or 15 cycles with 8 queues (``shape_unit_small``).
During a refresh pass the figure grows by a few cycles, from the write-backs of
the pass and the checks that the pass takes in the slots of waiting charges (13
cycles against 10 outside in ``shape_unit_rates`` under the coverage build).
``shape_unit`` checks both against the specification's bound of 16 cycles with one
queue waiting across two passes.

A commit used to reach the bits only when the synchronizing pass arrived, up to
2,035 cycles after the pulse in ``shape_unit``. A beam whose depth fell could meanwhile
be chosen on bits computed against the old depth, and with its margin twice, so up
to 2 x 9,216 bytes more than the new depth allowed, which breaks the burst bound by
9,216 bytes. A rate set to 0 let a beam or a queue be chosen until the pass. With
the clearing at the pulse above, a beam whose depth was written or whose rate was
set to 0 is never chosen on its old bits after the pulse, and the others only on
bits that still hold. So the burst bound holds with the new depth from the pulse on. The rate
accuracy does not suffer, because a late grant loses no tokens while the depth
holds 140 cycles of the rate.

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
which a host write of the depth has prepared. The cap test and the commit pulse
both arrive late in the cycle, so every combination of the two is summed in
parallel and they only select the result. The next fraction is registered for
both the active and the shadow rate, and the cycle after a pulse takes the one for
the shadow rate. Synthesis would otherwise share the two sums and steer the rate
operand with the pulse, which the SDC gives 0.3 of the period before the edge. A read
of the link's ``TOKENS`` rebuilds the bucket from the depth, the room and the
fraction.

The link bit compares the bucket before the cycle's refill and charge with the
committed bytes before the cycle's close, plus the cycle's decision. A close takes
at most its length off the committed bytes and its sent bytes off the bucket, so
the bit is never early and is late by one cycle at most.

Host access
-----------

A request for an engine is held until the engine issues it. A parameter write goes
straight to the parameter RAM with the mask of its field in the shadow bank, and is
refused with BUSY when ``shadow_busy`` or the pulse is high in the issue cycle. A
read of tokens reads the bucket RAM in stage 1. Every answer leaves from one
register, so no RAM output reaches a port. Errors and the link are answered in the
next cycle, and the engines in the cycle after they issue. No request is taken
while an engine's answer waits for the register.

Budgets and timing
------------------

At cbf491e ``make signoff-units`` laid the shaper out again after the queue
engine's full-pass changes: 4,244 flip-flops, +1.67 ns in the synthesis estimate
and +0.50 ns with ideal wires, 49,345 cells after layout, setup +0.87 ns at the
slow corner (from the ``host_req_data`` input to ``link_change_low_reg``), hold
+0.12 ns at the fast corner, 0 of 49,934 nets unrouted, no DRC error, no antenna
net, and the routed netlist proved equal in 23 s.

The figures below were measured on the RTL of 9d97b64, the layout with
``NUM_CORES=2`` in 422 s. The synthesized netlist was last proved equal at 9c69a5b,
and the routed netlist of 9d97b64 was proved equal from reset in 257 s. At 42d8537 the same synthesis gave 4,269 flip-flops with
+1.59 ns in the estimate and +0.84 ns with ideal wires, and the split one-hot
changes of the committed bytes saved 103 of them.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Figure
     - Value
     - Measured by
   * - Flip-flops
     - 4,166
     - ``make synth TOP=mtm_shape``
   * - SRAM macros
     - 8
     - the same
   * - Setup slack, synthesis estimate with wires and clock tree
     - +1.60 ns
     - the same
   * - Setup slack, ideal clock and fan-out wires
     - +0.59 ns
     - the same
   * - Cells after layout
     - 48,980
     - ``make pnr TOP=mtm_shape``
   * - Setup slack after layout, slow corner
     - +1.08 ns, from the ``host_req_data`` input to ``link_change_high_reg``
     - the same
   * - Hold slack after layout, fast corner
     - +0.16 ns
     - the same
   * - Nets not routed, router DRC errors
     - 0 of 49,553, 0
     - the same
   * - Synthesized netlist equal to the RTL
     - proved at 9c69a5b
     - ``make equiv TOP=mtm_shape``
   * - Routed netlist equal to the RTL
     - proved
     - ``make equiv-routed TOP=mtm_shape``

With ideal wires the worst path runs from the fraction carry of the PIR refill's
stage C to its result register (``d_tokens_reg``). The check of stage 5, which now subtracts
a decision in the same cycle, was at -0.31 ns while the decision was taken off the
spare figure after the subtraction, and met the clock once the decision became a
third operand of the subtraction.

The sum of the waiting decisions (10 flip-flops), the charge marks of stages 2 to 4
(3) and the second queue figure (17) take 30 flip-flops. ``make synth
TOP=mtm_shape`` counts 4,274 with them against 4,244 without, with +1.58 ns
instead of +1.67 ns in the estimate and +0.82 ns instead of +0.50 ns with ideal
wires, the worst path still in the link. The layout figures in the table above
were measured without them.

The full pass's own index, its wait count and the full-pass marks of stages 1 to 5
take 18 flip-flops. With the 5-bit wait count in place of a single turn bit, ``make
synth TOP=mtm_shape`` counts 4,278 flip-flops instead of 4,274, with +1.62 ns
instead of +1.58 ns in the estimate and +0.73 ns instead of +0.82 ns with ideal
wires.

The check slots of held charges, the share of the pass after a commit, the first
touch of unwritten beams and the visits of the beam sweep add no flip-flop. ``make
synth TOP=mtm_shape`` counts 4,279 flip-flops with +1.59 ns instead of +1.61 ns in
the estimate and +0.46 ns instead of +0.61 ns with ideal wires. The worst path with
ideal wires still ends at the link's shadow fraction, in logic that did not change,
and no path of the issue or the sweeps is among the ten worst. With the beam
sweep's visit compared after the choice of the issue, the sweep's own register
was the worst endpoint at +0.88 ns.

The turn of the charges after a check of a written beam takes one flip-flop. With
it and the earlier checks of the written beams, ``make synth TOP=mtm_shape``
counts 4,279 flip-flops instead of 4,278, with +1.65 ns instead of +1.62 ns in the
estimate and +0.88 ns instead of +0.73 ns with ideal wires. The new path nearest
the clock in the estimate runs from ``commit_pulse`` through the choice of the
written beams to the enable of the parameter RAM (+1.66 ns).

The spare figures added 800 flip-flops at 9c69a5b: 512 for the beam figures in
place of 64 margins and 352 for the tags and figures of the queue engine. The full
top then counted 30,085. At a4bdfd5 the beam figures take 4 bits instead of 8,
which saves 256, and the full top counts 29,829 flip-flops with +1.31 ns in the
layout estimate and -1.36 ns with ideal wires (``make synth``).

At 27547d8 the flip-flops went to the bits and margins (645), the committed bytes
of the beams (512), the three refill pipelines (1,149), the link (194), the charge
FIFO and decision buffer (269), the stage registers (240) and the host request and
answer (87). The timing work since then added 368, for the bytewise elapsed cycles
and products of the refill pipelines, the decoded changes of the committed bytes
and the link's shadow fraction and waiting change. That is well over twice the
unit's rough allotment of 1,500. Only the bits are read by the scheduler every
cycle. The committed bytes of a beam would fit in the 21 unused bits of its bucket
word, which the two 64-bit macros of the bucket RAM already hold, and a charge
could update them together with the bucket. A decision and the unsent part of a
close would then each need a read and a write of the RAM that the charges and
checks share, and a check would have to count the decisions not yet written, as
the queue engine does. This was not done, so the committed bytes stay in flops.

In the full-top ``make synth`` at 7af84a3 (28,355 flip-flops, layout estimate
+0.05 ns) the ten worst paths with ideal wires are all outside the shaper. A timing
query of the same netlist for the shaper's endpoints still finds misses with ideal
wires, which synthesis of the shaper alone does not show.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Path in the full top, ideal wires
     - Slack
   * - Queue engine, registered epoch check through the choice of the elapsed
       cycles to the products of stage 2
     - -0.77 ns
   * - Link, register of the pulse through the choice of the fraction to the
       shadow fraction
     - -0.58 ns
   * - Link, register of the pulse to the host answer register
     - -0.34 ns
   * - Queue bucket RAM through the epoch check to the capped depth
     - -0.17 ns

At 27547d8 the worst path of the shaper in the full top missed by 2.20 ns, from
the beam of stage 5 through the decode of every beam to its committed bytes.
