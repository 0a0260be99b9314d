Admission
=========

The admission unit (``mtm_admit``) decides every packet header from intake, keeps
the buffer accounting of every queue and beam, and joins each decision to the beats
of its packet. Per-queue state lives in the admit queue RAM, a single-port
``mtm_ram_sp`` of one word per queue. Beam usage and caps, the free counts of
records, entries and buffers, and the shared pool sum are kept in flops.

``mtm_admit`` runs the frame, the RAM, the host protocol and the beat path. The
counts, the checks and the decision are in ``mtm_admit_accounts``, which works only
on registered fields of the frame.

Engine frame
------------

One engine serves the admit queue RAM in a fixed frame of 6 cycles, which is the
time budget of one 64-byte packet. Each frame has an arrival slot and one other
slot, and each slot is one read and one write of the RAM.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - RAM access
     - Work
   * - 0
     - Read arrival queue
     - A header is taken (``hdr_ready`` is high only in this cycle)
   * - 1
     - Read other queue
     - The other slot is granted, the arrival word is registered, and the pool,
       beam and free counts that the check reads are registered
   * - 2
     - 
     - The sums of the buffer check are formed from the word
   * - 3
     - 
     - The compares are registered, and the other slot works out its new word both
       with and without the arrival
   * - 4
     - Write arrival queue
     - The arrival is decided and its counts are committed, and the other slot
       picks its new word
   * - 5
     - Write other queue
     - The other slot commits its counts and answers the host

The other slot goes to the first of these that is waiting: a queue flag change
from qman (``qf_*``), a host request, a release (``rl_*``). A unicast 64-byte packet
therefore costs 4 accesses, its arrival and its release, and there is a spare slot
of the same size in every frame that has no release.

Admit queue word
----------------

The widths below are for ``BUF_W`` = 15, where a count takes 16 bits. In general a
count takes ``BUF_W + 1`` bits and the fields are packed in the same order.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - usage
     - Buffers of every copy in the queue
   * - 31:16
     - charged
     - Buffers of every packet that the queue owns
   * - 47:32
     - reserved
     - Reserved minimum ``R``, host-set
   * - 48
     - flush
     - Flush flag, from qman
   * - 49
     - quarantine
     - Quarantine flag, from qman

Every write uses the RAM bit mask and writes only the fields it owns: the arrival
writes usage and charged, a release writes usage or charged, a flag change writes
the flags and a host write writes reserved. The WRED average and profile will be
added above bit 49.

Decision
--------

The checks run in the order of the interface specification and the first failure
names the drop reason. ``hdr_policed`` comes first and drops with reason policed.
The buffer check takes three cycles, so that no cycle holds more than one carry
chain.

1. In cycle 1 the unit registers ``alpha * max(0, shared_free)`` (alpha applied as
   a shift, and the product clamped where it can no longer fail the check), the
   beam's usage and cap, and whether a record, an entry and ``n`` buffers are
   free.
2. In cycle 2 it registers ``R - charged``, ``usage + n``, ``charged + n``, ``R``
   plus the scaled pool and ``beam_usage + n``.
3. In cycle 3 it registers the compares. A copy beyond its reservation takes
   ``n - unused`` from the pool, which is below ``n``, so the pool compare and the
   pool update have an operand no wider than ``n``.
4. In cycle 4 the decision is a few gates on these registers, and the arrival
   commits its counts in the same cycle.

The alpha exponent is registered in the unit, so a write to ``ADMIT_CFG`` applies
to decisions whose cycle 1 comes two cycles later. A WRED stage will join here,
between the buffer check and the decision FIFO.

``drop_valid`` pulses 5 cycles after the header was taken, once for each dropped
packet. An admitted packet goes into a 4-entry decision FIFO.

Shared pool
-----------

``shared_free`` is one signed running sum. Each change is computed from the owner
word of the slot that makes it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Change of ``shared_free``
   * - Admission of n buffers
     - ``-max(0, n - unused)``
   * - Record free of n buffers
     - ``+min(n, max(0, charged - R))``, the buffers charged beyond the reservation
   * - Host write of ``R``
     - ``-(max(0, R_new - charged) - max(0, R_old - charged))``

Admissions and releases never take the sum below zero. A host write that raises a
reservation while other queues hold the pool can, and the sum then stays negative
until enough records are freed. While it is negative, the unit admits only within
reservation. The checker asserts that only a reservation write takes the sum below
zero.

The sum is wide enough for every reservation to be unused, so a change is added to
its low ``BUF_W + 2`` bits only, and the carry or borrow reaches the high bits in
the next cycle. The arrival changes the sum in cycle 4 and the other slot in cycle
5, and the sum is next read in cycle 1 of the next frame. The value that
``dp_rst`` restores, the total buffers less every reservation, is kept in a second
register in the same way.

The free records and buffers change once per frame, in cycle 5. Their net change
is registered in cycle 4 from the arrival and the release of the frame. The free
entries add a registered net change every cycle, so an ``entry_free`` pulse counts
two cycles after it arrives.

Hazards
-------

Within a frame the arrival comes first. The other slot reads its word in cycle 1,
before the arrival has written, so when both slots name the same queue the other
slot takes usage and charged from the arrival result instead of the RAM word. Both
versions of its new word, of its pool change and of the release beam's usage are
registered in cycle 3, and the decision picks one in cycle 4. Frames never overlap,
so a read always sees the writes of earlier frames. A release taken in the same
frame as an arrival is counted after that arrival's decision.

A release transfer is held until its words are updated, and ``rl_ready`` stays low
meanwhile, so the unit takes at most one release transfer per frame. When the copy
and the record free of one transfer name different queues, the copy uses one frame
and the record free the next. Enq should therefore send the copy end and the record
free of a unicast packet in one transfer.

Joining decisions to beats
--------------------------

The head of the decision FIFO takes the beats on ``ib_*`` up to ``ib_last``. The
beats of a dropped packet are consumed at one per cycle. The beats of an admitted
packet are registered onto ``pk_*`` with the descriptor: ``pk_class`` and
``pk_owner`` from the queue, ``pk_copy_mask`` with the bit of the queue's beam,
``pk_copies`` of 1, the TUSER length and the color.

Host access
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 58

   * - Table
     - Field
     - Access
     - Source
   * - ``ADMIT_QUEUE``
     - ``RESERVED``
     - RW
     - Word field, values above 32,768 are stored as 32,768
   * - ``ADMIT_QUEUE``
     - ``USAGE``
     - RO
     - Word field
   * - ``ADMIT_QUEUE``
     - ``CHARGED``
     - RO
     - Word field
   * - ``BEAM_CAP``
     - ``CAP``
     - RW
     - Flops, values above 32,768 are stored as 32,768
   * - ``BEAM_CAP``
     - ``USAGE``
     - RO
     - Flops

Every request takes the other slot of one frame and is answered in cycle 5, after
that frame's arrival. The return code is chosen in this order: BAD_TABLE, BAD_OP
(neither READ nor WRITE), BAD_FIELD (no such field, or a write to a read-only field),
BAD_INDEX, OK. A request taken while the unit initializes, or one in progress at
``dp_rst``, is answered BUSY.

Initialization
--------------

After ``rst_n`` the unit writes every word to zero, one word per cycle (256 cycles
at full size), sets the caps to 32,768, the free counts to their totals and
``shared_free`` to the total buffers, and then raises ``init_done``. After
``dp_rst`` it clears usage, charged and the flags but keeps the reserved minimums
and the caps. ``shared_free`` then starts from the total buffers less the sum of
the reservations, which the unit keeps in a register for this purpose. No ready is
high until ``init_done``.

Not built yet
-------------

Multicast expansion, the group RAM, WRED with its profiles and LFSR, and ECN marking
come later. Until then ``hdr_mcast``, ``hdr_group``, ``hdr_ip_version`` and
``hdr_ecn`` are not used, every admitted packet has one copy, and ``pk_copy_mask``
has one bit set.
