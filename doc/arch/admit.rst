Admission
=========

The admission unit (``mtm_admit``) decides every packet header from intake, keeps
the buffer accounting of every queue and beam, and joins each decision to the beats
of its packet. Per-queue state lives in the admit queue RAM, a single-port
``mtm_ram_sp`` of one word per queue. Beam usage and caps, the free counts of
records, entries and buffers, and the shared pool sum are kept in flops.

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
     - The other slot is granted, the arrival word is registered
   * - 2
     - 
     - The buffer check is prepared from the word and the flops
   * - 3
     - 
     - The arrival is decided
   * - 4
     - Write arrival queue
     - The arrival counts are committed, the other slot computes its new word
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
The buffer check is split over two cycles. In cycle 2 the unit registers the unused
part of the reservation, ``usage + n``, ``R + alpha * max(0, shared_free)``,
``beam_usage + n``, the cap and ``shared_free - n``, with alpha applied as a shift.
In cycle 3 it makes the compares and the decision, and the counts follow in cycle 4,
when nothing else reads them. The alpha exponent is registered in the unit, so a
write to ``ADMIT_CFG`` applies to decisions made two cycles later. A WRED stage will join here,
between the buffer check and the decision FIFO.

``drop_valid`` pulses 4 cycles after the header was taken, once for each dropped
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

The other slot computes its new word and its change of ``shared_free`` in cycle 4
and applies them in cycle 5, so the sum itself needs only one adder in that cycle.

Hazards
-------

Within a frame the arrival comes first. The other slot reads its word in cycle 1,
before the arrival has written, so when both slots name the same queue the other
slot takes usage and charged from the arrival result instead of the RAM word.
Frames never overlap, so a read always sees the writes of earlier frames. A release
taken in the same frame as an arrival is counted after that arrival's decision.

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
