Admission
=========

The admission unit (``mtm_admit``) turns every packet header from intake into one
decision per copy, keeps the buffer accounting of every queue and beam, runs WRED with
its queue averages, and joins each packet's decisions to its beats, marking them for
ECN on the way. Per-queue state lives in the admit queue RAM, a single-port
``mtm_ram_sp`` of one word per queue. The multicast groups and the WRED profiles share
a second single-port RAM, the group RAM. Beam usage and caps, the free counts of
records, entries and buffers, and the shared pool sum are kept in flops.

The unit has three modules.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mtm_admit``
     - Frame, admit queue RAM, other slot, free slot, host protocol, packet
       accumulator, decision FIFO and beat path with the ECN rewrite
   * - ``mtm_admit_copies``
     - Header fan-out into copies, group RAM and its host access, WRED profile
       lookup, probability and LFSR draw, one frame ahead of the decision
   * - ``mtm_admit_accounts``
     - Counts, buffer checks, EWMA, the decision, the pool and free counts

Engine frame
------------

One engine serves the admit queue RAM in a fixed frame of 6 cycles, which is the
time budget of one 64-byte packet and of one copy. Every cycle of the frame has one
access of that RAM.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - Queue RAM access
     - Work
   * - 0
     - Read arrival queue
     - The copy looked up in the previous frame becomes the arrival
   * - 1
     - Read other queue
     - The other slot is granted, the arrival word is registered, and the pool,
       beam and free counts are registered. A header is taken into the fan-out
       (``hdr_ready`` is high only in this cycle) and its group is read.
   * - 2
     - Read the next copy's queue
     - The buffer sums and the EWMA step are formed
   * - 3
     - Free slot, read or write
     - The compares are registered, the new average is formed, and the other slot
       works out its new word both with and without the arrival
   * - 4
     - Write arrival queue
     - The copy is decided, its counts and average are written, and the other slot
       picks its new word
   * - 5
     - Write other queue
     - The other slot commits its counts and answers the host

The other slot goes to the first of these that is waiting: a queue flag change
from qman (``qf_*``), a host request, a release (``rl_*``). A release whose copy and
record free name the same queue takes one other slot. A release whose record free
names another queue (the last copy of a multicast packet, or a copy that ends after
another) sends the free part to a two-entry queue, and the free slot serves it. A
64-byte packet therefore costs one frame for each copy, and the release side keeps up
with one copy per frame.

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
   * - 53:50
     - profile
     - WRED profile set, host-set
   * - 77:54
     - average
     - WRED average in 1/256 buffers

Every write uses the RAM bit mask and writes only the fields it owns: the arrival
writes the average, and usage and charged when it admits; a release writes usage or
charged; the free slot writes charged; a flag change writes the flags; and a host
write writes reserved or profile.

Copies
------

``mtm_admit_copies`` holds one header at a time in its fan-out register. A unicast
header becomes one copy to its queue. A multicast header reads its group's mask from
the group RAM in cycle 1 and becomes one copy per set beam, lowest beam first, on the
queue ``{beam, class}``. A policed header, and a multicast header whose mask is 0,
become one copy on the TUSER queue that only carries a drop (reason policed or error)
and writes nothing. The next header is taken in the frame in which the last copy
leaves the fan-out. The lowest beam of the mask, the mask without it and whether it
was the last are registered in the cycle after the mask changes. A group's mask is
taken from the RAM even when it is empty, because the copy that then stands for the
packet never reads it. The mask changes only
in cycles 1 and 2, so these registers are current when the next copy moves in cycle 1,
and ``hdr_ready`` depends on no carry chain.

A copy moves into the lookup stage in cycle 1 and reads its queue's profile and
average in cycle 2. The arrival of the same frame writes its average in cycle 4, so
when it names the same queue its new average is taken instead. The two queues are
compared in cycle 5, so that the choice of level does not delay the subtraction of
``MIN`` in cycle 0. The lookup then reads
three words of the group RAM and forms the WRED result, which the decision of the
next frame uses.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Lookup step
   * - 4
     - Read the ``MIN``/``MAX`` word of the copy's color
   * - 5
     - Register ``MIN`` and ``MAX``, read the ``SLOPE``/``ECN`` word
   * - 0
     - Compare the level with ``MIN`` and ``MAX``, register the excess ``a - MIN``
       and ``SLOPE``, read the shift word
   * - 1
     - Pick the factors of the product, register the shift
   * - 2
     - Form the product as two 16 x 4 halves
   * - 3
     - Compare the LFSR state with the sum of the halves

The group RAM macro (512 x 32) gives its data about 6.4 ns after the clock at the slow
corner, so its words pass through at most a mux before a register. When both the
excess ``a - MIN`` and ``SLOPE`` reach 256 the product is at least 65,536 and every
draw selects, so only a 16 x 8 product is formed. Each step of the lookup holds at
most one carry chain, because two in one cycle miss the clock at the size of the full
top.

Group RAM
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Address
     - Word
   * - ``g``, 0 to 255
     - Beam mask of group ``g``
   * - ``256 + 8s + 2c``
     - ``MAX`` in bits 31:16 and ``MIN`` in bits 15:0 of color ``c`` in set ``s``
   * - ``256 + 8s + 2c + 1``
     - ``ECN`` in bit 16 and ``SLOPE`` in bits 15:0
   * - ``256 + 8s + 6``
     - Shift ``w`` of set ``s`` in bits 3:0

The RAM is initialized after ``rst_n`` only, in 512 cycles, to masks of 0, ``MIN`` and
``MAX`` of 32,768 and every other field 0. One access per cycle of the frame: the
group read in cycle 1, the host access in cycle 2 and the three profile reads in
cycles 4, 5 and 0.

Decision
--------

The checks run in the order of the interface specification and the first failure
names the drop reason: policed (the whole packet), flush, quarantine (error),
resources (exhausted), buffer threshold, WRED. The buffer check takes three cycles,
so that no cycle holds more than one carry chain.

1. In cycle 1 the unit registers ``alpha * max(0, shared_free)`` (alpha applied as
   a shift, and the product clamped where it can no longer fail the check), the
   beam's usage and cap, and whether a record, an entry and ``n`` buffers are
   free. A copy after the packet's first admitted copy needs only the entry.
2. In cycle 2 it registers ``R - charged``, ``usage + n``, ``charged + n``, ``R``
   plus the scaled pool and ``beam_usage + n``, and the parts of the EWMA step:
   ``(256 * usage) >> w`` and ``average >> w``, and whether the bits that the shift
   drops from the usage are below those of the average.
3. In cycle 3 it registers the compares and the new average, which is the average
   plus the first part, less the second part and less one if those dropped bits
   are below. This is the step ``(256 * usage - average) >> w`` rounded toward minus
   infinity, without a subtraction and an add in one cycle. A copy beyond its
   reservation takes ``n - unused`` from the pool, which is below ``n``, so the
   pool compare and the pool update have an operand no wider than ``n``. A later
   copy of a packet never passes by reservation and takes nothing from the pool.
4. In cycle 4 the decision is a few gates on these registers and on the WRED result
   of the lookup, and the arrival commits its counts in the same cycle.

WRED selects a copy that reaches it when the level is at or above ``MAX``, or when it
lies in ``[MIN, MAX)`` and the LFSR state is below the product. Only a copy in that
range steps the LFSR, in cycle 4. A selected copy is a mark when its profile has
``ECN`` set and the packet is ECN-capable, and is dropped otherwise.

The alpha exponent is registered in the unit, so a write to ``ADMIT_CFG`` applies
to decisions whose cycle 1 comes two cycles later. ``drop_valid`` and the statistics
event ``ev_*`` pulse the cycle after each dropped copy, ``ev_*`` for every reason but
policed, which intake reports.

The decisions of a packet's copies are gathered into its owner (the first admitted
copy), copy mask, copy count and mark. The last copy's decision puts the packet into
a 4-entry decision FIFO, and a copy is taken into a frame only while that FIFO has
room.

Shared pool
-----------

``shared_free`` is one signed running sum. Each change is computed from the owner
word of the slot that makes it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Change of ``shared_free``
   * - First admitted copy of n buffers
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
the next cycle. The free slot changes the sum in cycle 3, the arrival in cycle 4 and
the other slot in cycle 5, and the sum is next read in cycle 1 of the next frame. The
value that ``dp_rst`` restores, the total buffers less every reservation, is kept in
a second register in the same way.

The free records and buffers change in cycle 5 by the net change of the arrival and
the other slot, and in cycle 3 by the free slot. The free entries add a registered net
change every cycle, so an ``entry_free`` pulse counts two cycles after it arrives.

Hazards
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Hazard
     - How it is handled
   * - Other slot reads a word that the arrival of its frame writes later
     - Both versions of its new word, pool change and beam usage are registered in
       cycle 3, and the decision picks one in cycle 4
   * - Lookup reads an average that the arrival of its frame writes later
     - The arrival's new average is taken when the queues match
   * - Free slot reads charged in cycle 3 and writes it a frame later
     - The arrival of the read frame forwards its charged count into the free, and
       the arrival of the next frame takes the new count from the free slot. The
       free slot does not start on a word whose charged count or reservation the
       frame's other slot changes. While the free slot holds a word, the other slot
       takes no host request and no release that frees a record on it. A copy end
       alone writes only the usage count, so it goes ahead on that word.
   * - Release taken in the frame of an arrival
     - Counted after that arrival's decision
   * - Host write of a group, profile or WRED field
     - Applies to packets whose header is taken after the command returns

A release transfer is held until its words are updated, and ``rl_ready`` stays low
meanwhile, so the unit takes at most one release transfer per frame.

Joining decisions to beats
--------------------------

The head of the decision FIFO takes the beats on ``ib_*`` up to ``ib_last``. The
beats of a dropped packet are consumed at one per cycle. The beats of an admitted
packet are registered onto ``pk_*`` with the descriptor: ``pk_class`` and
``pk_owner`` from the owner, ``pk_copy_mask`` and ``pk_copies`` from the admitted
copies, ``pk_marked``, the TUSER length and the color.

The first beat of a marked packet is rewritten as it is registered. For IPv4 the two
ECN bits of byte 1 rise from ``e`` to 11, so ``m' - m = 3 - e`` and the RFC 1624
update reduces to ``HC' = ~(~HC + (3 - e))`` with one end-around carry, which gives
the same bits as the full equation for ``e`` of 01 and 10. For IPv6 bits 5:4 of
byte 1 are set. A packet whose field is already 11 is not rewritten.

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
     - ``USAGE``, ``CHARGED``
     - RO
     - Word field
   * - ``ADMIT_QUEUE``
     - ``PROFILE``
     - RW
     - Word field, bits 3:0
   * - ``ADMIT_QUEUE``
     - ``AVERAGE``
     - RO
     - Word field, with the new average of the frame's arrival
   * - ``BEAM_CAP``
     - ``CAP``
     - RW
     - Flops, values above 32,768 are stored as 32,768
   * - ``BEAM_CAP``
     - ``USAGE``
     - RO
     - Flops
   * - ``GROUP``
     - ``MASK``
     - RW
     - Group RAM
   * - ``WRED``
     - 0 to 12
     - RW
     - Group RAM, one masked write per field

Every request takes the other slot of one frame and is answered in cycle 5, after
that frame's arrival. The return code is chosen in this order: BAD_TABLE, BAD_OP
(neither READ nor WRITE), BAD_FIELD (no such field, or a write to a read-only field),
BAD_INDEX, OK. A request taken while the unit initializes, or one in progress at
``dp_rst``, is answered BUSY.

Initialization
--------------

After ``rst_n`` the unit writes every queue word to zero, one word per cycle, sets the
caps to 32,768, the free counts to their totals and ``shared_free`` to the total
buffers, and initializes the group RAM in 512 cycles. Then it raises ``init_done``.
After ``dp_rst`` it clears usage, charged, the average and the flags but keeps the
reserved minimums, the profiles, the caps, the group RAM and the LFSR.
``shared_free`` then starts from the total buffers less the sum of the reservations,
which the unit keeps in a register for this purpose. No ready is high until
``init_done``.

Timing and size
---------------

``make synth TOP=mtm_admit`` at the slow corner gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst setup slack at 96 MHz, ideal wires
     - 0.09 ns, through the new EWMA average
   * - Worst setup slack, layout estimate
     - 0.06 ns, from the ``dp_rst`` port through its fan-out to the fan-out
       register
   * - Flip-flops
     - 2,918 (2,078 before multicast and WRED), against about 2,000 allotted. The
       decision FIFO holds 264 of them and the beam usage and caps 1,024.
   * - Macros
     - 256 x 64 and 256 x 16 for the queue words, 512 x 32 for the group RAM

Tests
-----

The testbench in ``dv/unit/admit`` drives headers, beats, releases, entry returns,
flag changes and host commands with random gaps, and judges every copy decision
against every order in which the releases and host writes near it could have been
counted. Its phases cover the host return codes of every table, random traffic with
releases and host writes, every alpha, the beam cap boundary, two queues within
reservation near exhaustion, exhausted records and entries, line rate with no idle
``pk_*`` cycle, ``dp_rst`` and ``rst_n`` under traffic, multicast groups of 0, 1, 2
and all beams mixed with unicast, WRED and ECN on three profile sets with shifts of
0, 2 and 4 (every average, profile and the LFSR state compared with a replay), and a
``dp_rst`` in each of the 6 cycles of the frame followed by a host access. It checks
the descriptor, the mark and the first beat of every admitted packet, recomputing the
IPv4 checksum with the whole RFC 1624 equation.

Run it with ``python3 dv/run_tests.py --only admit_small --only admit_small_2 --only
admit_full --only admit_formal``.
