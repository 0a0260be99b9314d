Malaga-TM interface specification
=================================
Malaga-TM takes IP packets on a 128-bit AXI4-Stream slave, stores them in 256-byte
buffers in external DRAM through an AXI4 master, queues them in 256 class queues
and sends them on a 128-bit AXI4-Stream master to 32 beams. You configure it and
read its counters through a 32-bit AXI4-Lite slave. This document says what you see
at the ports and registers. Where it gives a number or a rule, the reference model
and the tests use exactly that number or rule.

The constants named here (register offsets, field positions, codes) are defined once
in ``rtl/include/mtm_defs.vh`` for the RTL and in ``sw/mtm_regs.h`` for software.

Ports
-----

Everything runs on ``clk`` (96 MHz in the reference flow). ``rst_n`` is a
synchronous active-low reset.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - Packet input handshake
   * - ``s_axis_tdata``
     - in
     - 128
     - Packet bytes, byte 0 of the packet in bits 7:0 of the first beat
   * - ``s_axis_tkeep``
     - in
     - 16
     - Byte enables, contiguous from lane 0
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``s_axis_tuser``
     - in
     - 48
     - Packet metadata, sampled on the first beat (table below)
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - Packet output handshake
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``
     - out
     - 128, 16, 1
     - As on the input
   * - ``m_axis_tdest``
     - out
     - 5
     - Beam of the packet
   * - ``m_axis_tuser``
     - out
     - 11
     - Error flag, color and queue (table below)
   * - ``xoff``
     - in
     - 32
     - One bit per beam, level, synchronous to ``clk``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: ID 4, address 32, data 128, INCR bursts
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels: ID 4, address 32, data 128, INCR bursts
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave: address 12, data 32, WSTRB 4, no PROT signals
   * - ``irq``
     - out
     - 1
     - Level, active high

Sizes
~~~~~

This specification describes the default sizes of ``mtm_top``. Its parameters set
smaller sizes for the proofs and some tests, and at another size queue ``q`` belongs
to beam ``q >> (QUEUE_W - BEAM_W)``. Figures that follow from the sizes, such as the
order of the error log entries in the FATAL example under Free lists and FATAL, are
those of the default sizes.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``QUEUE_W``
     - 8
     - Queue index bits (256 queues)
   * - ``BEAM_W``
     - 5
     - Beam index bits (32 beams)
   * - ``BUF_W``
     - 15
     - Buffer index bits (32,768 buffers)
   * - ``REC_W``
     - 14
     - Record index bits (16,384 records)
   * - ``ENT_W``
     - 14
     - Queue entry index bits (16,384 entries)
   * - ``POLICER_W``
     - 9
     - Policer index bits (512 policers)
   * - ``GROUP_W``
     - 8
     - Multicast group index bits (256 groups)

Input TUSER
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - queue
     - Destination queue of a unicast packet. For multicast, bits 2:0 give the class
       of every copy.
   * - 12:8
     - beam
     - Beam of a unicast packet. It must equal queue[7:3].
   * - 21:13
     - policer
     - Policer index
   * - 22
     - police enable
     - Apply the policer
   * - 23
     - multicast
     - The packet goes to the beams of its group
   * - 31:24
     - group
     - Multicast group
   * - 33:32
     - color
     - Color from the forwarding pipeline: 0 green, 1 yellow, 2 red, 3 invalid
   * - 47:34
     - length
     - Packet length in bytes, 1 to 9,216

Output TUSER
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - error
     - The packet was cut short by a read error or a soft reset. The sink must
       discard it.
   * - 2:1
     - color
     - Color of the packet as admitted
   * - 10:3
     - queue
     - Queue the copy was sent from

Packet input
------------

A packet is 1 to 9,216 bytes of a bare IPv4 or IPv6 packet starting at the version
nibble. Every beat except the last carries 16 bytes. The last beat carries 1 to 16
bytes in lanes 0 upward. At most one packet may start in any 6 cycles:
``s_axis_tready`` is held low on a first beat that comes earlier, so 64-byte packets
enter at up to 16 Mpps.

Admission makes one copy decision per 6 cycles. A multicast packet whose group
has ``k`` beams takes ``k`` decisions, and a policed packet or a multicast packet
to an empty group takes one. Packets therefore enter at up to one per ``6 * k``
cycles on average: a stream of 64-byte packets to a 32-beam group enters at 0.5
Mpps and carries 16 Mpps of copies. The intake buffer of 64 beats absorbs the
difference, and ``s_axis_tready`` falls when it is full.

Metadata errors
~~~~~~~~~~~~~~~

The first beat's TUSER and TKEEP are checked before anything of the packet is
stored. A packet that fails any of these checks is dropped whole, counted once in
``META_ERRORS`` and raises ``IRQ_STATUS.META_ERROR``. It is not counted against any
queue.

* The length is 0 or more than 9,216.
* The color is 3.
* A unicast packet whose queue bits 7:3 differ from its beam. The beam and queue
  bits 7:3 of a multicast packet are not checked.
* The police enable is set and the policer index is beyond the policer table. This
  happens only in builds with fewer than 512 policers.
* The first beat's TKEEP is zero or not contiguous from lane 0, or the first beat is
  not the last beat and its TKEEP is not all ones.

A later beat is a TKEEP fault when its TKEEP is zero or not contiguous from lane 0,
or when it is not the last beat and its TKEEP is not all ones. Such a fault is found
after the packet has started to be stored, and it is then handled like a length
mismatch.

Length mismatch
~~~~~~~~~~~~~~~

When the bytes received up to TLAST differ from the TUSER length, the packet is
written as far as its buffers allow and then abandoned. It is counted once per copy
as a drop with reason error. When the packet is short, the open burst is completed
with WSTRB zero. When it is long, the beats past the TUSER length are discarded.

Policers
--------

The block holds 512 two-rate three-color policers (RFC 2698). Policer ``p`` has a
committed bucket ``Tc`` of depth ``CBS`` that fills at ``CIR``, and a peak bucket
``Tp`` of depth ``PBS`` that fills at ``PIR``. A packet whose TUSER police enable is
set is policed by the policer that its TUSER policer field names, with its TUSER
length, before anything of it is stored. The result color replaces the TUSER color
for admission, for WRED and in the output TUSER. A packet whose police enable is
clear keeps its TUSER color.

Rates are bytes per clock in unsigned 4.20 fixed point and depths are bytes, 24 bits
each. Buckets hold bytes with 20 fraction bits and never go below zero or above
their depth. All arithmetic below is exact, in units of 2^-20 bytes.

Let ``t`` be the cycle in which a packet's first beat is accepted on ``s_axis``,
``L`` its TUSER length and ``B = L * 2^20``. The packets of one policer are policed
in the order of ``t``. For each packet, with ``t0`` the later of the ``t`` of the
policer's previous packet and the cycle ``h`` of the last READ or WRITE of the
policer (see below), or the end of reset when there is neither:

1. Refill: ``Tc = min(CBS * 2^20, Tc + (t - t0) * CIR)`` and
   ``Tp = min(PBS * 2^20, Tp + (t - t0) * PIR)``.
2. Take the input color: the TUSER color when ``MODE`` bit 0 (color-aware) is set,
   green when it is clear.
3. If the input color is red or ``Tp < B``, the result is red and neither bucket
   changes. Otherwise, if the input color is yellow or ``Tc < B``, the result is
   yellow and ``Tp`` falls by ``B``. Otherwise the result is green and both buckets
   fall by ``B``.
4. When the result is red and ``MODE`` bit 1 (drop red) is set, the packet is
   dropped whole before admission. It is counted once in ``DROP[0]`` (policed) with
   color red, against its TUSER queue and that queue's beam, and never reaches the
   admission checks. Otherwise it goes on with its result color.

Because the refill is capped only at the depth, its result does not depend on how
often the block brings a bucket up to date between packets. A policer that has been
idle for any length of time is refilled for the whole of it (DR-7).

When ``rst_n`` ends, every policer has the reset values of the ``POLICER`` table and
full buckets, and from then on its buckets refill at its rates, also before its
first packet. A write that raises a depth therefore lets the bucket grow to the new
depth while the policer is idle. A soft reset keeps the whole table, buckets included. Whether a packet cut
off by a soft reset was charged to its policer is free.

A READ or WRITE of policer ``p`` through the ``POLICER`` table acts at one cycle
``h``. The buckets are refilled with the old values up to ``h``, exactly as for a
packet arriving at ``h``, and a written value applies from ``h`` on, so the next
refill uses it for the time after ``h``. A packet with ``t >= h`` sees the new value
and a packet with ``t < h`` the old one. ``h`` lies after the cycle in which the
``IND_CMD`` write is accepted and no later than the cycle in which ``IND_RC`` bit 31
clears. ``TC`` and ``TP`` read the buckets as refilled to ``h``. A write takes the
low 24 bits of ``IND_DATA0`` for ``CIR``, ``PIR``, ``CBS`` and ``PBS``, and the low
2 bits for ``MODE``.

Admission
---------

Admission decides each copy of a packet when the packet's header reaches the front
of the admission pipeline. A unicast packet has one copy, to its TUSER queue. A
multicast packet has one copy per beam of its group (see Multicast groups), and its
copies are decided one after the other in increasing beam order. A packet with the
policed flag is dropped whole before any copy is decided, and counts one drop with
reason policed. For every other copy, the checks below run in order and the first
that fails gives the drop reason of that copy.

1. The queue is being flushed (reason flush) or quarantined (reason error).
2. Resources (reason exhausted). The block must have a free packet record (16,384
   in all), a free queue entry per copy (16,384 in all) and ``n = ceil(length/256)``
   free buffers (32,768 in all). A copy decided after another copy of its packet
   was admitted needs only the queue entry.
3. Shared buffer threshold (reason threshold), as described next.
4. WRED (reason WRED), as described under WRED and ECN marking.

Each copy is counted once in ``DROP[r]`` when it is dropped. A packet with no
admitted copy writes nothing to the memory.

Buffer accounting
~~~~~~~~~~~~~~~~~

Each queue has a usage count, the buffers of every copy that is in the queue or
being sent, and a charged count, the buffers of every packet that the queue owns.
The owner of a packet is the queue of its first admitted copy. Each queue also has
a reserved minimum ``R`` and each beam has a cap and a usage count. ``free`` is the
number of buffers that are neither held by an admitted packet nor reserved by one.

``shared_free`` is ``free`` less the unused part of every reservation, where the
unused part of queue q is ``max(0, R_q - charged_q)``. Let ``unused`` be the unused
part of the owner. A copy for queue q on beam b passes the buffer check when
``n <= unused``, or else when all of these hold:

* ``usage_q + n <= R_q + alpha * max(0, shared_free)``
* ``beam_usage_b + n <= cap_b``
* ``shared_free >= n - unused``

``alpha`` is ``2^(k-6)`` where ``k`` is ``ADMIT_CFG[3:0]`` (1/64 to 8; values 10 to
15 act as 9). The product is truncated to whole buffers.

When a copy is admitted, ``usage_q`` and ``beam_usage_b`` grow by ``n``. When the
packet is admitted, ``charged`` of its owner grows by ``n`` and ``free`` falls by
``n``. When a copy ends (sent, dropped for age, aborted, flushed, abandoned, or
refused by a flushed or quarantined queue after it was admitted), ``usage`` and
``beam_usage`` fall by the ``n`` of the copy's own packet. When the last copy of a
packet has ended and its record is freed, ``charged`` of the owner falls by ``n``
and ``free`` grows by ``n``. A write to ``R`` or to a cap applies to later
decisions, and a value above 32,768 is stored as 32,768.

Admissions and releases never take ``shared_free`` below zero. A write that raises
``R`` can, because the new reservation is taken from buffers that other queues may
hold. While ``shared_free`` is negative, copies are admitted only within their
owner's reservation, and it rises again as packets are freed.

The rules above apply to the first admitted copy of a packet, which makes its
queue the owner. A copy decided after another copy of the same packet was admitted
takes no new buffers. It passes the buffer check, for queue q on beam b, when both
of these hold:

* ``usage_q + n <= R_q + alpha * max(0, shared_free)``
* ``beam_usage_b + n <= cap_b``

When it is admitted, ``usage_q`` and ``beam_usage_b`` grow by ``n``, and
``charged``, ``free`` and ``shared_free`` do not change. A multicast packet is thus
charged once, to its owner, however many copies it has.

Multicast groups
~~~~~~~~~~~~~~~~

Table ``GROUP`` holds a 32-bit beam mask for each of the 256 groups. A multicast
packet of group g has a copy on every beam b whose bit b is set in the mask of g,
and that copy goes to queue ``8 * b + c``, where c is TUSER queue bits 2:0. The mask
is read when admission takes the packet's header from the input buffer. A packet
whose first beat is taken on ``s_axis`` after a write to ``GROUP`` returns uses the
new mask. A packet that entered earlier may use either, because it can still wait in
the input buffer. A multicast packet whose mask is 0 is
dropped as one copy with reason error on its TUSER queue.

The packet is stored once. Its record holds a reference count equal to its
admitted copies, and each admitted copy is linked to its queue, one after the other
in increasing beam order. Each copy is counted in ``ENQ_PKTS``.

Write and enqueue
-----------------

An admitted packet is written to DRAM one 256-byte buffer at a time. Buffer ``b``
lives at ``BUFFER_BASE + 256*b``. Each buffer is written with one INCR burst of
``min(16, beats left)`` beats, AWID 0 and AWSIZE 4, and WSTRB equals TKEEP. Up to
32 write bursts are outstanding. The memory must return write responses in order.

A packet becomes visible to the scheduler only when the write response of its last
burst has returned. Its record then takes the arrival time ``time_now`` and each of
its copies is linked to the tail of its queue, and ``ENQ_PKTS`` counts each copy.
A response other than OKAY abandons the packet once all of its responses are back.
It is counted once per copy as a drop with reason error.

Scheduling
----------

Queue ``q`` belongs to beam ``q / 8`` as class ``q % 8``. Within a beam, class 0 is
served first, then class 1, and both before the DRR classes 2 to 7.

The DRR classes follow the deficit round robin rule of the reference document
("Thiết kế và thực thi lõi IP phân luồng dữ liệu trên FPGA", section 2.6,
Deficit Round-Robin). Every beam has an ActiveList of its backlogged DRR queues.

* A queue that becomes backlogged joins the tail of its beam's list with a deficit
  of 0, unless it is still on the list.
* When a queue's turn starts, its deficit grows by its quantum.
* The queue sends its head packet while the head length is at most the deficit, and
  the deficit shrinks by each length sent.
* A queue that empties leaves the list and its deficit returns to 0.
* A queue whose head is longer than its deficit goes to the tail of the list and
  keeps its deficit.
* A queue leaves the list only when it reaches the head, so a queue that emptied
  while others were served keeps its place until then.

With a quantum of 500 and a 200-byte packet followed by a 750-byte packet, the
deficit is 300 after the first turn and 800 at the start of the second, when the
750-byte packet is sent.

The order of service is that of the rule, but DRR state does not change only at
decisions. A queue whose head does not fit at the start of its turn takes its failed
turns between decisions, and a queue alone on its list gains its quanta between
decisions, one evaluation at a time. The ``SCHED_QUEUE.DEFICIT`` of such a queue
already includes those quanta. The queue whose turn is under way reads what the last
decision left (300 between the two turns of the example). With a second queue B on
the list whose head is 9,216 bytes, B reads 500 after the decision that sends the
200-byte packet, 1,000 after the next, and then one quantum more per evaluation while
it waits alone until its head fits (9,000 at one read). While a beam's ``xoff`` bit
is set, its DRR queues neither gain quantum nor change places.

A queue can send only while its maximum-rate bucket (table ``SHAPE_QUEUE``) is not
negative. A class 0 or class 1 queue with a negative bucket is passed over, and the
beam serves the next class that has a packet. A DRR queue whose turn it is and
whose bucket is negative keeps its place at the head of the list and its deficit,
and the DRR classes of its beam wait for it. It does not gain quantum while it
waits. A queue that is being flushed, and a quarantined queue, is never chosen. A
quarantined queue stays out of scheduling until a datapath reset.

With these rules every beam has at most one candidate, the packet that its classes
would send next.

Scheduling across beams
~~~~~~~~~~~~~~~~~~~~~~~

A beam is eligible when all of these hold:

* it has a candidate,
* its ``xoff`` bit is clear,
* the link bucket covers the link's committed bytes (table ``SHAPE_LINK``),
* its unfinished bytes plus the candidate's length are at most 9,216.

A beam's unfinished bytes are the bytes of its chosen packets that have not yet
left ``m_axis``. They rise by the packet length when the packet is chosen and fall
as each beat leaves. A beam's committed bytes are defined in the shaping section.

Each decision serves one of two tiers. The CIR tier holds the eligible beams whose
CIR bucket covers their committed bytes. When it is not empty, the decision takes
the first of them in beam order after the beam that the CIR tier chose last (round
robin). Otherwise the PIR tier, the eligible beams whose PIR bucket covers their
committed bytes, is served by weighted deficit round robin. An eligible beam in
neither tier waits.

In the PIR tier every beam has a weight ``W`` in bytes (``SCHED_BEAM.WEIGHT``), a
deficit ``D`` and a turn flag, and the tier has a current beam ``P``, the beam that
it chose last (beam 0 after reset). The beams take their turns in the ring order of
their numbers, which never changes.

A beam is on the beam ActiveList while it is backlogged, that is from the arrival
that gives one of its queues a packet until the queue manager's answers show every
one of its queues empty, flushed or quarantined. A pop that is not answered yet
keeps its beam backlogged. A beam joins with ``D = 0`` and no turn, and leaving
clears ``D`` and its turn flag.

A decision of the PIR tier looks at each beam of the tier once, in the order ``P``,
``P+1`` and so on up to ``P-1`` (beam numbers modulo 32), and stops at the first
beam that it chooses. ``L`` is the length of the beam's candidate.

* A beam whose turn has started is chosen if ``L <= D``. Otherwise its turn ends and
  it keeps ``D``.
* A beam whose turn has not started gets ``W`` added to ``D`` and its turn starts.
  It is chosen if ``L <= D``. Otherwise its turn ends at once and it keeps ``D``.
* The chosen beam becomes ``P`` and ``D`` falls by ``L``.
* When no beam is chosen and ``P`` had a started turn that ended in this look, ``P``
  is looked at once more as a beam whose turn has not started. A ``P`` whose turn had
  not started before the look gets no second look.
* When still no beam is chosen, the decision sends nothing and keeps the turns and
  deficits that it changed, and ``P`` stays. This happens only when no beam's
  deficit plus weight covers its candidate's length.

A backlogged beam that is not in the PIR tier at a decision (held by ``xoff``, by a
bucket or by the 9,216-byte rule) is not looked at, keeps ``D`` and its turn flag,
and keeps its place in the ring. When it is ``P``, the decision goes on to the beams
after it, and the beam finishes its started turn with the ``D`` that it kept when the
ring comes back to it. Decisions of the CIR tier leave ``P``, ``D`` and the turn flags
alone.

A queue whose known packets have all been chosen counts as empty while one pop is
waiting for its answer, a class 0 or class 1 queue included, because the answer to
the pop of its last known packet never carries a length. Its beam's candidate is then
the packet of the class that should send next. A beam whose candidate is not known
yet, because the queue that should send has two pops waiting for their answers and
no known length, is not passed over. When the look reaches it before any beam that it
chooses, the PIR decision waits until the older answer brings the length or shows the
queue empty, and then looks again. The answer to a pop reaches the scheduler 5 cycles
after its decision at the earliest and the beam's next queue is loaded 2 cycles
later, so such a wait lasts a few cycles. A later answer delays every PIR decision by
the cycles it is late, while the CIR tier goes on. A beam none of whose queues
has a known length or a second pop in flight is not looked at, because the answers
to its last pops carry no length. It keeps ``D`` and its turn flag like a held beam,
and leaves the ActiveList at its last answer unless a packet arrives first. A packet
that arrives at such a beam, or at a beam that is not backlogged, takes part in the
looks only once the block has loaded it as the beam's candidate. Until then the beam
is still not looked at and keeps ``D`` and its turn flag. The load comes a few cycles
after the arrival reaches the block (1 to 8 cycles in the runs that were probed), and
later while the parameter banks are copied. A PIR decision also waits while the block
moves a beam to its next queue or adds the quantum of a DRR queue
alone on its list, one quantum at a time, so a queue whose quantum is far below its
packet length slows the PIR tier. It also waits a few cycles for a beam whose ``xoff``
bit has just fallen, and for a beam whose weight or current quantum the bank copy
after a ``COMMIT`` has just changed. The PIR tier serves the backlogged beams that
nothing else holds in exactly the order of the rules above, which you can replay
from the decisions alone.

``D`` never goes negative and stays below ``W + 9,216``, and every queue deficit stays
below its quantum plus 9,216 bytes. Both bounds take the weight or quantum that the
turn in progress started with. While the banks are copied after a ``COMMIT`` the
bound is the larger of the old and the new value. ``SCHED_BEAM.DEFICIT`` reads ``D``
as the last decision left it.

The block makes at most one decision per 6 cycles, and a decision takes 3 cycles from
its grant to its pop. It follows the arrivals that reached the scheduler before the
grant. An arrival at a higher strict class of the chosen beam that reaches the
scheduler in the cycle before the grant cancels the decision, which is then made
again. One that reaches it in the grant cycle or the cycle after leaves the decision
standing, and its class takes the beam at the beam's next decision. No other arrival
at another queue of the chosen beam cancels a decision. ``xoff`` is registered once at
the input, and no packet of a beam is chosen from the second cycle after its
``xoff`` bit rises, so a beam sends at most 9,216 bytes in the cycles after the first
cycle in which its ``xoff`` bit is high (the packets already chosen). The shaper's
view of a decision is at most 2 cycles old when the next decision for the same beam
is made, so every decision sees the buckets charged by all earlier decisions.

Service bound
~~~~~~~~~~~~~

A class 0 queue ``q`` of beam ``b`` is served within a bound when its beam is
served in the CIR tier. If, in every cycle from cycle ``t`` on,

* ``q`` holds a packet and is neither flushed nor quarantined,
* ``b``'s ``xoff`` bit is clear,
* ``q``'s bucket is not negative, the link bucket covers the link's committed
  bytes and ``b``'s CIR bucket covers its committed bytes,
* ``b``'s unfinished bytes plus ``q``'s head length are at most 9,216,
* the queue manager takes every pop at once and answers it within 16 cycles,

then a packet of ``q`` is chosen no later than cycle ``t + 6 * (B + 1) + 16``, where
``B`` is the number of beams (32). No bound is given for a beam in the PIR tier,
which waits as long as the CIR tier is busy and then for the turns of the beams
ahead of it.

A queue with a quantum of 0, and a beam with a weight of 0, takes turns without
ever sending in the PIR tier. Do not configure either.

Parameter banks
~~~~~~~~~~~~~~~

Quanta (``SCHED_QUEUE.QUANTUM``) and beam weights (``SCHED_BEAM.WEIGHT``) are kept
in two banks like the shaper's rates. A host WRITE goes to the shadow bank, and a
READ of either field returns the shadow bank. Writing 1 to bit 0 of ``COMMIT`` makes
the shadow bank active in the commit cycle (see Rate changes). The scheduler then
copies the new active bank into the new shadow bank, and a WRITE to either field
returns BUSY until the copy is done. The copy takes about 1,030 cycles when the
scheduler has no other work, and about 1,650 cycles when it makes a decision every 6
cycles. Decisions go on at their
usual rate while the banks are copied. A new quantum or weight applies to every turn
that starts after the copy is done. For a turn that starts between the ``COMMIT``
write and the end of the copy, either the old or the new value applies.

Output
------

Packets leave on ``m_axis`` whole and never interleaved. ``m_axis_tdest`` is the
beam, ``m_axis_tuser`` carries the queue and color, and TKEEP is all ones except on
the last beat, where it covers ``length mod 16`` lanes from lane 0 (all ones when
that is 0). Packets follow each other with no idle cycle while their data is in the
block.

The reader issues one INCR read burst per buffer, ARID 0, ARSIZE 4, with up to 32
bursts outstanding. The memory must return read data in order.

Age limit
~~~~~~~~~

``time_now`` is a 10-bit counter that advances once every ``TIME_TICK`` cycles (every
cycle when ``TIME_TICK`` is 0 or 1). When a copy reaches the reader and
``AGE_LIMIT`` is not 0, the copy is dropped with reason age if its record is marked
aged or ``(time_now - arrival time) mod 1024 >= AGE_LIMIT``. It sends nothing and
its buffers are released as for a sent copy. While ``AGE_LIMIT`` is 0 no copy is
dropped for age, even when its record is marked aged.

The scrub marks records aged (see Integrity), which keeps a packet held for whole
wraps of ``time_now`` from looking fresh, provided that
``TIME_TICK * (1023 - AGE_LIMIT) >= 131,072`` (DR-7). With the reset ``TIME_TICK``
of 96 no age limit meets that rule, so raise ``TIME_TICK`` to at least 129 before
you set ``AGE_LIMIT`` (for example 256 cycles with a limit of up to 511 ticks).

Read errors
~~~~~~~~~~~

A read beat with any response other than OKAY (SLVERR or DECERR) aborts its copy. If
no beat of the copy has left ``m_axis`` yet, the copy sends nothing. Otherwise the
next beat of the copy on ``m_axis`` carries TLAST and TUSER error, with TKEEP all
ones and undefined data. The rest of the copy's read data is discarded as it
arrives, and whether the reader still issues the copy's remaining bursts is free. An
aborted copy counts as a drop with reason error and not as sent. Its buffers are
released once every read of the copy has returned.

Multicast references
~~~~~~~~~~~~~~~~~~~~

Every copy of a packet holds a reference on the packet's record and buffers. A
packet's buffers return to the free list exactly once, after its last copy has been
sent, dropped or flushed, and after every read of them has returned.

Each copy ends on its own (sent, dropped for age, aborted by a read error, flushed,
refused by a flushed or quarantined queue, or abandoned) and lowers ``usage`` of its
queue and ``beam_usage`` of its beam as it ends. The copy that ends last frees the
record, and only then does ``charged`` of the owner fall and ``free`` rise, as for a
unicast packet. A copy flushed while another copy of the same packet is being read
only drops its own reference. A read error aborts only the copy that met it. A
packet abandoned after a length mismatch or a write error is counted once per
admitted copy as a drop with reason error.

Integrity
---------

The link, record and entry RAMs hold each word with SECDED check bits. Every read
corrects a single-bit error in what it returns, and finds a word with two or more
bad bits uncorrectable.

Scrub
~~~~~

While ``INTEG_CFG`` bit 0 is set, the block reads every word of the three RAMs in
turn, from word 0 to the last and around again, each RAM on its own and one word at
a time, in cycles that the datapath does not use. A word with a single-bit error is
written back corrected before the next word of that RAM is read, unless the datapath
has written the word since the scrub read it, in which case the new word stands. Each
corrected word counts once in ``SCRUB_CORRECTED``, writes an error log entry of kind
0 and raises ``ECC_SINGLE``. A word corrected by a datapath read is not written back
and is not counted until the scrub reaches it.

In an idle block a pass takes about 5 cycles a word: 163,840 cycles over the link RAM
and 81,920 over the record and entry RAMs. Traffic stretches a pass by the share of
cycles that it takes from the RAM. The rule under Age limit allows 131,072 cycles
for a pass over the record RAM. Clearing bit 0 stops the scrub after the word in
hand. Setting it again goes on from the next word. A soft reset starts every pass
again at word 0.

The record pass also marks aged every record in use (reference count above 0) for
which ``AGE_LIMIT`` is not 0 and ``(time_now - arrival time) mod 1024 >= AGE_LIMIT``.
The mark is written like a correction, and a decrement of the record between the
scrub's read and its write leaves the mark to the next pass.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

An uncorrectable word counts in ``SCRUB_UNCORRECTABLE``, writes an error log entry
of kind 1 and raises ``ECC_DOUBLE``. The block remembers the last four uncorrectable
words it reported and does not report them again until a soft reset, so a word is
reported once while at most four distinct uncorrectable words stay in the RAMs. With
five or more, each scrub pass can report them again. The words met in one cycle are
checked against the four remembered before that cycle and against each other. What else happens depends on where the word is met.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Met by
     - Outcome
   * - The reader, in a copy's record or in a link word of its chain
     - The copy is aborted as for a read error (TUSER error if a beat has left,
       otherwise nothing is sent) and counted as a drop with reason error. The record
       is poisoned and the queue of the copy is quarantined.
   * - The queue manager, in an entry of a queue
     - The queue is quarantined once. Nothing is taken from the entry. Its copy
       and every copy behind it stay in the queue until a soft reset, and no drop,
       release or reference decrement reaches a record through the entry.
   * - A decrement of a record's reference count
     - The copy's usage is released as usual. The record is left as it is, and the
       queue of the copy is quarantined.
   * - The walk to a chain's tail when a record is freed
     - The walk stops and the rest of the chain is left in place (DR-6).
   * - A free list, when it takes its head
     - Fatal, as described under Free lists and FATAL
   * - The scrub
     - Logged and counted only. The queue is quarantined when the datapath meets
       the word.

A quarantined queue is never chosen by the scheduler again and a flush removes none
of its copies. Every later arrival to it is dropped with reason error, or flush
while its flush flag is also set, and ``QUEUE_STATE.FLAGS`` bit 1 shows it. Every
word met by the reader or by a decrement quarantines its queue, however many queues
meet uncorrectable words at once and in whatever cycles. Requests for one queue are
merged. The queue manager takes a quarantine in an issue slot that no pop, enqueue
or host command wants, which takes up to 4 cycles for each queue still waiting for
its flag while those leave slots free. Under full traffic, and while the copies of a
multicast packet are enqueued, the flag can wait longer (about 100 cycles behind the
32 copies of one packet). Copies of the queue that the scheduler chose before then
are sent as usual, like copies chosen before a flush. Its copies and their buffers
stay where they are until a soft reset, and no decrement frees a poisoned record or
its chain. ``QUARANTINE`` is raised when a queue is quarantined.

Free lists and FATAL
~~~~~~~~~~~~~~~~~~~~

The free buffers, records and entries are each kept on a list threaded through the
words of their own RAM (link, record and entry). When a list takes its head, it reads
the head's word to learn the next index. A single-bit error in that word is corrected.
An uncorrectable word leaves the list without a next index, which is fatal. The
block then:

* sets ``STATUS.FATAL``, raises ``FATAL`` and writes an error log entry of kind 2
  whose RAM names the list (word index 0),
* gives up the indexes that the list still held. They count as neither free nor
  held, so ``FREE_BUFFERS`` falls by them for the buffer list, and the next leak
  audit reports a mismatch,
* takes indexes returned after that into a new list and hands them out as before.

The port outcomes are these.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - After ``STATUS.FATAL`` is set
   * - ``s_axis``
     - No packet starts. ``s_axis_tready`` is low on every first beat until a soft
       reset or ``rst_n``. A packet whose first beat was taken is taken to its end
       and then handled as usual.
   * - ``m_axis``
     - Copies already queued are scheduled and sent as usual.
   * - Memory master
     - Every transaction of the packets above runs and completes as usual.
   * - AXI4-Lite
     - Every register and table can be read and written as usual.

A soft reset always recovers the block. It threads every list again and clears
``STATUS.FATAL``, and a later fatal word raises ``FATAL`` again. A packet taken before
``FATAL`` can need more indexes than are returned after it. It waits for them, and a
pending soft reset ends the wait:

* A packet that waits 16 cycles for a buffer while the soft reset is pending is
  abandoned. The rest of its beats are taken and discarded, its buffers are returned,
  and it is counted once per copy as a drop with reason error, as after a length
  mismatch.
* A packet whose writes have all been answered and that waits 16 cycles for a record
  while the soft reset is pending is abandoned in the same way.
* When an enqueue command waits 256 cycles for a queue entry while the soft reset is
  pending, its packet and the packets behind it are lost in step 4 without being
  counted, like queued packets.

Every AXI4 write that was issued for these packets completes and its response is
accepted before step 4. The scrub reports an uncorrectable word of a free list like any
other word (kind 1), and the list finds it only when the word reaches its head.

To break the buffer list in a test, write ``ECC_INJECT`` with RAM 0, bit 4 and bit
8 set while the block is idle, and then write ``CTRL.SOFT_RESET``. The threading of
the list counts as a datapath write, and its first word is ``link[0]``, the head of
the new list. The list takes the head before ``STATUS.INIT_DONE`` is set, so
``STATUS.FATAL`` is set no later than ``STATUS.INIT_DONE`` and no packet is taken.
``FREE_BUFFERS`` then reads 1, the head that the list had already handed on. The
error log holds the entry of kind 2 for RAM 0, then the audit mismatch (the block was
quiet through the initialization, so the audit runs as soon as it ends), and then an
entry of kind 1 for word 0 of RAM 0 once the scrub has read it. A second soft reset
brings the block back with every buffer free.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries in the ``ERRLOG_DATA`` format: RAM (0 link,
1 record, 2 entry, 3 audit), kind (0 corrected, 1 uncorrectable, 2 fatal, 3 audit
mismatch) and word index (0 for fatal and audit entries). ``ERRLOG`` is raised for
every entry written. Every event gets its own entry, apart from the repeats of an
uncorrectable word described above, and an entry is lost only when it finds the log
full. It then sets the overflow flag and raises
``ERRLOG_OVERFLOW``. Events of one cycle are logged in this order: fatal, audit,
reader, queue manager, decrement, walk, then the scrub of the link, record and entry
RAMs. When the log has room for only some of them, the first ones are kept.

Error injection
~~~~~~~~~~~~~~~

Write ``ECC_INJECT`` with bit 8 set to arm it. The next datapath write to the RAM that
bits 1:0 name (a write of a packet's chain, a record, an entry or a free list, and
the writes that thread a free list after a reset) stores its word with data bit 0
inverted, and bit 1 as well when bit 4
is set, and bit 8 then clears. The check bits are those of the true word, so a later
read finds a single-bit or an uncorrectable error. Scrub write-backs never take the
injection. A write to ``ECC_INJECT`` while it is armed replaces the setting. An
enqueue writes an entry word only when its queue already holds two or more copies,
and the word it writes is that of the queue's last copy before it.

Leak audit
~~~~~~~~~~

While ``INTEG_CFG`` bit 1 is set, the block audits its buffers once in every quiet
window: when no packet has been received, written, returned or read for 256 cycles.
Copies held in queues do not prevent a quiet window. The audit takes the free count
that ``FREE_BUFFERS`` shows and, counted on its own, the buffers held by records in
use and by packets still being written. ``AUDIT_STATUS`` bits 15:0 then hold the free
count, bit 31 is set, and bit 30 is set when the free count plus ``AUDIT_HELD``
differs from 32,768. A mismatch writes an error log entry of RAM 3 and kind 3 and
raises ``AUDIT``. The buffers of a quarantined queue's copies and of a poisoned
record count as held, and a chain left in place by a stopped walk counts as neither,
so it shows as a mismatch.
The next audit waits for the next quiet window. A soft reset clears ``AUDIT_STATUS``
and ``AUDIT_HELD``.

Flush
-----

The ``FLUSH`` operation on table ``QUEUE_STATE`` empties a queue and keeps it empty.

1. The scheduler stops choosing the queue and waits until every copy it has already
   chosen from the queue has been handed to the reader. Those copies are sent
   normally, because a copy already chosen is never flushed.
2. The queue's flush flag is set and the command returns OK.
3. Every copy in the queue is removed and counted as a drop with reason flush, and
   every later arrival to the queue is dropped with reason flush, until the flag is
   cleared.

The ``RESUME`` operation clears the flag, and arrivals after it are queued normally.
``QUEUE_STATE.FLAGS`` bit 0 shows the flag.

.. list-table::
   :header-rows: 1
   :widths: 12 30 10 48

   * - Operation
     - Queue
     - Returns
     - Effect
   * - FLUSH
     - Not quarantined (flushed or not)
     - OK
     - Steps 1 to 3
   * - FLUSH
     - Quarantined
     - OK
     - Steps 1 and 2. No copy is removed, and the copies stay until a soft reset.
   * - RESUME
     - Holds copies and not quarantined
     - BUSY
     - None
   * - RESUME
     - Empty
     - OK
     - Clears the flag if it is set
   * - RESUME
     - Quarantined
     - OK
     - Clears the flag if it is set. The queue stays quarantined.

Admission takes every change of a queue's flush or quarantine flag in the order the
queue manager makes them, however many queues change at once and with host FLUSH and
RESUME among them. The queue manager holds back an operation that would change a flag
while admission has no room for the change.

Shaping
-------

Every beam has a CIR bucket and a PIR bucket, every queue a maximum-rate bucket, and
the block one link bucket. A rate is in bytes per clock, unsigned 4.20 fixed point,
so one step is 2^-20 byte per cycle (733 b/s at 96 MHz) and 0xFFFFFF is just under
16 bytes per cycle. A bucket holds signed bytes with 20 fraction bits. Every bucket
starts full, at its reset depth of 16,384 bytes, after ``rst_n``.

Refill and charges
~~~~~~~~~~~~~~~~~~

A bucket gains its rate once per cycle and never rises above its depth. The shaper
computes this lazily, as elapsed cycles times rate, and the result is the same as a
refill in every cycle.

* A queue bucket is charged with the copy's length when the scheduler chooses the
  copy. A copy that is later released without being sent is not refunded.
* When a copy closes (its last beat has left ``m_axis``, or it was dropped or
  aborted), its beam's CIR and PIR buckets and the link bucket are charged with the
  bytes that left ``m_axis``, at most the copy's length. A copy that sent nothing
  charges nothing.
* A charge that would take a CIR bucket below -9,216 bytes sets it to -9,216
  bytes. PIR, queue and link buckets are charged in full.
* A beam's committed bytes are the lengths of its chosen copies that have not yet
  closed. The link's committed bytes are the sum over all beams.

A beam's charges reach its buckets in the order of the closes, and a queue's charges
in the order of the decisions. A charge is applied to the bucket refilled to the
cycle in which the shaper applies it, a few cycles after the close or decision. No
charge is ever lost, whatever the rate of closes, because the output starts a copy
only when one of the shaper's eight charge slots is free for its close.

Eligibility
~~~~~~~~~~~

The scheduler sees four conditions:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Condition
     - Holds when
   * - Queue under its rate
     - Its rate is not 0 and its bucket is 0 or more
   * - Beam under CIR
     - Its CIR is not 0 and its CIR bucket covers its committed bytes
   * - Beam under PIR
     - Its PIR is not 0 and its PIR bucket covers its committed bytes
   * - Link open
     - The link rate is not 0 and the link bucket covers the link's committed bytes

A rate of 0 stops the bucket's owner even while the bucket holds tokens. A beam with
a CIR of 0 is never in the CIR tier.

The conditions are never granted early, except for the parameters of a commit as
described under Rate changes. A condition seen by the scheduler holds for every
decision made two or more cycles before, every close so far and every refill. A
condition that becomes true is granted late by at most these times:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Condition
     - Late by at most
     - Measured by ``make test`` (``shape_unit``)
   * - Link open
     - 3 cycles
     - not measured
   * - Beam under CIR or PIR
     - 96 cycles (1 us) while charges leave every other cycle free
     - 69 cycles
   * - Queue under its rate
     - 1.5 cycles per queue that waits for tokens but at least 16 cycles, which is
       384 cycles with all 256 waiting
     - 13 cycles with one queue waiting, 81 cycles with 64 waiting during a full
       pass, 92 cycles with 64 waiting in the passes after commits
       (``shape_unit_commit_late``), 256 cycles with all 256

A queue waits for tokens when its bucket is negative, or its rate is 0, or it has
been chosen since its last check with less than 9,216 bytes in its bucket. With up
to 64 such queues the queue condition is late by 1 us at most. These bounds also
hold while the shaper makes its full pass over every queue, once every 16,384
cycles.

A late grant never lets an owner send more, so the lateness cannot break a burst
bound. It costs no rate either, because the tokens accumulate while the grant is
late, unless the bucket reaches its depth in that time. A queue therefore keeps its
rate within 0.5% with all 256 queues waiting when its depth holds 384 cycles of its
rate, which is 6,144 bytes at the largest rate and 5,000 bytes at 10 Gb/s. A beam
needs 96 cycles of its rate (1,536 bytes at most).

A beam's output in any window of W cycles stays within its PIR times W plus its PBS
plus 9,216 bytes, and the same holds for the link, even when ``m_axis_tready`` stalls
in the middle of a packet.

Rate changes
~~~~~~~~~~~~

Rates and depths of the shaper, and the beam weights of the scheduler, live in two
banks. Host writes go to the shadow bank and a write of 1 to ``COMMIT`` bit 0 makes
the shadow bank active at one cycle, the commit cycle, which is the second cycle
after the later handshake of the ``COMMIT`` write. Every bucket then refills
with the old rate up to the commit cycle and with the new rate after it, and is
capped at the new depth from the commit cycle on. A commit never resets a bucket.

After the commit the shaper copies the new active bank into the shadow bank and
brings every bucket to the new bank, which takes at most 10,250 cycles, and about
8,000 cycles while queues wait for tokens under full traffic (at most 7,982 cycles
in the runs of ``make test``, ``shape_unit``). Until then ``COMMIT`` bit 0
reads 1. When it is done the ``COMMIT`` interrupt is raised.

The eligibility follows the new bank well before that:

* A beam whose CBS or PBS was written, or whose CIR or PIR was written 0, since the
  previous commit is not eligible from the cycle after the commit until a check with
  the new bank sets its bits again. For N such beams that takes at most 4N + 12
  cycles (28 for four beams, 140 for all 32), and at most 103 cycles in the runs of
  ``make test`` (``shape_unit`` and its seeds 2 and 5). Its burst bound therefore
  holds with the new depth from the commit cycle on.
* Every other beam keeps its bits, a beam given a new non-zero CIR or PIR included.
  Its buckets at the commit are those that the bits were set on, and a refill at any
  rate only adds to them, so a bit that was true stays true.
* Every queue can be chosen at most once more on the bit it held at the commit,
  before a check with the new bank. So a queue whose rate was set to 0 can send one
  more packet before its own charge or the synchronizing pass checks it.

The bytes chosen before the commit stay committed, so a depth set below a beam's
committed bytes holds for the copies chosen after the commit.

Table access
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Result
   * - WRITE of a rate or depth
     - The value, or 2^24-1 if larger, goes to the shadow bank. Returns BUSY, and
       changes nothing, from the commit cycle until the banks are synchronized.
   * - READ of a rate or depth
     - The shadow bank's value. Returns BUSY while the banks are being synchronized.
   * - READ of ``CIR_TOKENS``, ``PIR_TOKENS`` or a queue's ``TOKENS``
     - The bucket as last written, not refilled to the read cycle, sign-extended to
       64 bits
   * - READ of the link's ``TOKENS``
     - The link bucket in the cycle the command is taken, sign-extended to 64 bits
   * - Any command before initialization is done
     - BUSY

A command is checked in this order: BUSY before initialization, BAD_OP for an
operation other than READ and WRITE, BAD_FIELD for an unknown field or a write to a
``TOKENS`` field, and BAD_INDEX for a beam above 31, a queue above 255 or a link
index other than 0.

A WRITE that meets a commit is written to the shadow bank when the shaper performs
it before the commit cycle, and then becomes active with the commit. From the
commit cycle on it returns BUSY. A WRITE never meets the copy of the banks on the
same entry, because the copy runs only while writes return BUSY. A READ of a bucket
that meets a charge of the same bucket returns the value before or after the charge,
and which one is free.

Soft reset
~~~~~~~~~~

``CTRL.SOFT_RESET`` clears the committed bytes of every beam and of the link and
drops the charges that were still waiting, and keeps every bucket, rate and depth.

WRED and ECN marking
--------------------

Every queue has a profile set (``ADMIT_QUEUE.PROFILE``, 0 to 15) and an average
queue size ``avg`` (``ADMIT_QUEUE.AVERAGE``) in units of 1/256 buffer. Each of the 16
sets in table ``WRED`` holds a profile for each color (``MIN``, ``MAX``, ``SLOPE`` and
``ECN``) and an EWMA shift ``w``. A copy uses the profile of its packet's color in
the set of its queue.

The average is updated at every copy decision for the queue, whatever its outcome
(admitted, or dropped for any reason after the policed check), as

``avg = avg + ((256 * u - avg) >> w)``

where ``u`` is ``usage_q`` before the copy and ``>>`` shifts the signed difference
right with rounding toward minus infinity. ``u`` counts every earlier copy decision;
a copy release that ends within a few cycles of the decision may or may not be in
it. A policed packet and a multicast packet to an empty group change no average.

WRED is checked last, only for a copy that passed checks 1 to 3, on
``a = floor(avg / 256)`` taken before the copy's own update:

* When ``a >= MAX``, the copy is selected.
* Otherwise, when ``a >= MIN``, the copy draws. The draw ``d`` is the 16-bit state of
  the WRED LFSR, which then takes one step. The copy is selected when
  ``d < (a - MIN) * SLOPE``, with the product taken exactly (it can exceed 2^16).
* Otherwise the copy is not selected and draws nothing.

The LFSR is a 16-bit Galois register for x^16 + x^14 + x^13 + x^11 + 1. A step
shifts the state right by one bit and, when the bit shifted out was 1, XORs 0xB400
into the result. The state is 1 after ``rst_n``, and a write of ``LFSR_SEED`` loads
its value (0 loads 1). A soft reset does not change it. The state changes only
through these, and by exactly one step per draw, so the draws of a run can be
replayed in decision order from the seed. Copies decided while a write of
``LFSR_SEED`` is in progress may draw from either sequence.

A selected copy is dropped with reason WRED, unless its profile has ``ECN`` set and
the packet is ECN-capable, in which case it is admitted and its decision is a mark.
A packet is ECN-capable when its ECN field is 01 (ECT(1)), 10 (ECT(0)) or 11 (CE),
and it is IPv4 (version nibble 4) of at least 20 bytes or IPv6 (version nibble 6) of
at least 40 bytes. The ECN field is IPv4 byte 1 bits 1:0 and IPv6 byte 1 bits 5:4.
Other versions are never ECN-capable.

A packet is marked when the decision of any of its admitted copies is a mark,
because its copies share one stored packet. A marked packet's ECN field is set to
11 on its way into the memory, so every copy leaves with it. For IPv4, the header
checksum ``HC`` (bytes 10 and 11) becomes

``HC' = ~(~HC + ~m + m')``

in 16-bit one's complement arithmetic with end-around carry (RFC 1624, equation 3),
where ``m`` and ``m'`` are the 16-bit word of bytes 0 and 1 before and after the
change, byte 0 being the upper byte. A packet whose field is already 11 is stored
unchanged and is still marked. Every linked copy of a marked packet counts as
marked in the statistics. A write to ``PROFILE`` or to ``WRED`` applies in the same
way as a write to ``GROUP``: to every packet whose first beat is taken after the
command returns, and to an earlier packet or not.


Statistics
----------

Every queue and every beam has 26 counters of 64 bits. An event of a copy for queue
``q`` counts in queue ``q`` and in beam ``q / 8``, so the counters of a beam are the
sums of those of its eight queues until a snapshot clears one of them. The counters
count the same events as the global counters, which are never cleared. Metadata
errors have no trustworthy queue and are counted only in ``META_ERRORS``. Every
counter wraps at 2^64, which no test reaches.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Field
     - Counter
     - Counts
   * - 0
     - ``ENQ_PKTS``
     - Copies linked into the queue, when the global ``ENQ_PKTS`` counts them
   * - 1
     - ``ENQ_BYTES``
     - The packet length of each of those copies
   * - 2
     - ``SENT_PKTS``
     - Copies whose last beat left ``m_axis`` without the TUSER error flag
   * - 3
     - ``SENT_BYTES``
     - The packet length of each of those copies
   * - 4
     - ``MARKED``
     - Copies linked into the queue whose packet WRED selected for marking,
       including a CE packet forwarded unchanged. Each is also in ``ENQ_PKTS``.
   * - 5 + 3r + c
     - ``DROP[r][c]``
     - Copies dropped with reason ``r`` (the numbering of the ``DROP`` registers)
       whose packet has color ``c`` (0 green, 1 yellow, 2 red)

The color of a drop is the packet's color after policing, so a policed drop is red.
A copy that a flush removes, or that a flushed or quarantined queue refuses after
admission, counts as red when its record is uncorrectable. A copy that the reader
drops because its record is uncorrectable counts in the color bits of the record as
read, so its color is free.
A packet dropped by its policer has no copies yet and counts once, in the queue of
its TUSER queue field. Every other drop counts once per copy, in the queue of that
copy, for the reasons of the ``DROP`` registers: WRED, threshold, exhausted and an
arrival to a flushed or quarantined queue at admission, error for each copy of an
abandoned packet, age and error at the output, and flush for each copy removed from
a flushed queue.

Snapshots
~~~~~~~~~

You read the counters through a snapshot. The ``SNAPSHOT`` operation on
``STATS_QUEUE`` with index ``q`` copies the 26 counters of queue ``q`` into the
queue snapshot buffer, and ``SNAPSHOT_CLEAR`` also sets those counters to 0. Both
copy and clear happen at one instant between the command's start and its return,
and the command returns OK once the buffer holds the copy. Every event of the
queue counts either before that instant, in the copy, or after it, in the counters
that stay, and never in both, so the sum of the copies taken with
``SNAPSHOT_CLEAR`` and the counters left over is the total. ``STATS_BEAM`` works the
same way for a beam and has its own buffer.

A ``READ`` of field ``f`` returns counter ``f`` of the last snapshot of that table in
``IND_DATA0`` (bits 31:0) and ``IND_DATA1`` (bits 63:32), whatever the index. The
buffers read 0 until the first snapshot. A completed snapshot sets ``IRQ_STATUS``
bit 10 as well as bit 5.

An event is counted at most 256 cycles after it happens at the ports (the packet
linked, its last beat on ``m_axis``, its drop). A snapshot started later than that
after the block has gone idle therefore holds every event.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Return code
   * - ``READ`` with field 0 to 25
     - OK
   * - ``READ`` with field 26 or more, any ``WRITE``
     - BAD_FIELD
   * - ``SNAPSHOT``, ``SNAPSHOT_CLEAR`` with an index of 256 or more
       (``STATS_QUEUE``) or 32 or more (``STATS_BEAM``)
     - BAD_INDEX
   * - ``FLUSH``, ``RESUME`` or an operation above 5
     - BAD_OP

Soft reset and the counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters and both buffers are 0 after ``rst_n``. A soft reset keeps them, and the
block counts every event of a copy whose outcome was settled before the queues are
cleared (step 4 under Soft reset), even when the unit that reports the event is
cleared before the count is made. A copy whose outcome was not settled by then is
lost without a further count. The table gives the count of each copy by where it is
when you write ``CTRL.SOFT_RESET``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Copy at the write
     - Counted
   * - Sent, dropped by its policer or at admission, or dropped for age or a read
       error at the output
     - As usual. The count may be made during the soft reset.
   * - Linked and still in its queue, or chosen by the scheduler and not yet started
       on ``m_axis``
     - ``ENQ_PKTS`` when it was linked, and nothing more. The output starts no copy
       and drops none after the write.
   * - Being sent on ``m_axis`` and cut short in step 2
     - Nothing more, unless a read error had already aborted it, in which case it
       counts as an error drop as usual
   * - Removed by a flush, or refused on arrival at a flushed or quarantined queue
     - A drop with reason flush or error, also when the soft reset follows at once
   * - In a packet whose first beat the writer has taken
     - The packet is written in full. Each copy is linked and counts in
       ``ENQ_PKTS``, or is dropped and counts as a drop, as in normal operation.
   * - In a packet still in the input buffer
     - Only the drops that its policer or admission had already decided. Which
       packets are decided by then is free.

A flush that is still removing copies stops when ``RESETTING`` is set, as described
under Reset and initialization. The copies it has removed count as flush drops and
the others are lost with the queue, so how many of its copies count is free. A flush
whose queue was already empty when you write ``CTRL.SOFT_RESET``
(``QUEUE_STATE.PACKETS`` reads 0) counts in full.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Enqueue and pop on one queue
     - Served in the queue manager's order. A pop never takes a copy linked after
       the pop was answered, and copies leave a queue in the order they were linked.
   * - Pop and FLUSH on one queue
     - Every pop chosen before the FLUSH is answered and sent. No pop is chosen after
       it until RESUME.
   * - Enqueue and FLUSH on one queue
     - A copy linked before the flush flag is set counts in ``ENQ_PKTS`` and is
       then removed by the flush. A copy arriving after it is dropped without being
       linked. Either way it counts as a flush drop and releases its buffers as
       under Buffer accounting. Which of the two a copy that arrives during the
       handshake meets is free, so its count in ``ENQ_PKTS`` is free too. Once the
       FLUSH and a RESUME have returned, ``ADMIT_QUEUE.USAGE``,
       ``ADMIT_QUEUE.CHARGED``, ``BEAM_CAP.USAGE`` and ``FREE_BUFFERS`` read as
       they did before the copy arrived.
   * - Host write and datapath use of one table entry
     - The owner of the table serves them one at a time. A write of ``R`` or a cap
       applies to every decision made after the command returns. Which of
       the two comes first for a decision made while the command is pending is free.
       A quantum or weight goes to the shadow bank and applies only after ``COMMIT``.
   * - Host WRITE of a quantum or weight and ``COMMIT``
     - A WRITE that returns OK before the ``COMMIT`` write is in the bank that the
       commit makes active. A WRITE taken while the banks are being copied returns
       BUSY and changes nothing. A WRITE and a copy never meet on one entry.
   * - Host read of a counting field while traffic runs
     - Returns the value at one instant between the command's start and its return.
   * - Host READ or WRITE and packets of one policer
     - The command acts at one cycle ``h`` as described under Policers. Packets
       accepted up to the cycle of the ``IND_CMD`` write see the old values, and
       packets accepted after ``IND_RC`` bit 31 clears see the new ones.
   * - Snapshot of a queue or beam while its events arrive
     - Each event counts once, before or after the snapshot's instant, as set out
       under Statistics.
   * - Last copy finish and flush of another copy of one packet
     - Each decrements the reference count once, atomically. Whichever comes last
       frees the record and the buffers, exactly once.

Registers
---------

All registers are 32 bits wide. Reads of unmapped addresses return 0 and writes to
them, or to read-only registers, are ignored. Every access gets an OKAY response.
AW and W may come in either order.

A write takes effect at the end of the cycle after the later of its AW and W
handshakes, so the register holds the new value from the second cycle after that
handshake. A read returns what the register holds in the cycle after its AR
handshake. A write changes only the bytes whose WSTRB bit is set, so a write with
WSTRB 0 changes no register. Such a write to ``IND_CMD`` still starts a command,
and one to ``LFSR_SEED`` still loads the LFSR.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x4D544D01
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 1 ``SOFT_RESET``: write 1 to reset the datapath. Reads as 1 until the
       reset sequence is done.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``INIT_DONE``, bit 1 ``RESETTING``, bit 2 ``FATAL``
   * - 0x00C
     - ``BUFFER_BASE``
     - RW
     - Bits 31:23 of the packet buffer's base address. Bits 22:0 read 0. Reset 0.
       A write moves every burst to the new base at once, also for packets stored
       earlier. Do not write it while any packet is stored, being written or being
       read.
   * - 0x010
     - ``AGE_LIMIT``
     - RW
     - Bits 9:0, in ticks of ``time_now``. 0 disables every age drop, including
       that of a record marked aged. Reset 0.
   * - 0x014
     - ``TIME_TICK``
     - RW
     - Bits 15:0, cycles per tick of ``time_now``. Reset 96 (1 us at 96 MHz).
   * - 0x018
     - ``ADMIT_CFG``
     - RW
     - Bits 3:0, the alpha exponent ``k``. Reset 6 (alpha 1).
   * - 0x01C
     - ``LFSR_SEED``
     - RW
     - Bits 15:0, seed of the WRED draw. A write also loads the LFSR. Reset 1.
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - One bit per source, listed under Interrupts
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - Same bits. ``irq`` is high in the cycle after a cycle in which an enabled
       status bit is set. Reset 0.
   * - 0x028
     - ``FREE_BUFFERS``
     - RO
     - Buffers on the free list, in its prefetch and in its return path
   * - 0x02C
     - ``VERSION``
     - RO
     - Release of the block: bits 15:8 major, bits 7:0 minor. Release 1.0 reads
       0x00000100. A build made before release 1.0 is declared reads 0x00000009
       (0.9).
   * - 0x030, 0x034
     - ``SENT_PKTS``
     - RO
     - 64-bit count of copies sent without error. Reading the low word latches the
       high word.
   * - 0x038, 0x03C
     - ``SENT_BYTES``
     - RO
     - 64-bit count of their bytes, read the same way
   * - 0x040, 0x044
     - ``ENQ_PKTS``
     - RO
     - 64-bit count of copies linked into a queue, read the same way
   * - 0x048
     - ``META_ERRORS``
     - RO
     - Packets dropped for metadata errors, saturating at 2^32-1
   * - 0x050 + 4r
     - ``DROP[r]``
     - RO
     - Copies dropped with reason r, saturating. r is 0 policed, 1 WRED, 2
       threshold, 3 exhausted, 4 age, 5 error, 6 flush.
   * - 0x080
     - ``IND_CMD``
     - RW
     - Bits 3:0 operation, 11:8 table, 23:16 field. A write starts the command
       whatever its WSTRB, with the bytes not written taken from the last command.
   * - 0x084
     - ``IND_INDEX``
     - RW
     - Bits 15:0, table index
   * - 0x088
     - ``IND_DATA0``
     - RW
     - Bits 31:0 of the data. A READ that returns OK leaves its result here.
   * - 0x08C
     - ``IND_DATA1``
     - RW
     - Bits 63:32 of the data
   * - 0x090
     - ``IND_RC``
     - RO
     - Bit 31 pending, bits 3:0 return code of the last command
   * - 0x094
     - ``COMMIT``
     - RW
     - Write 1 to bit 0 to make the shadow bank of the shaper and scheduler
       parameters active. Bit 0 reads 1 until the banks are synchronized again,
       bit 1 is the active bank. A write of 1 while bit 0 reads 1 is ignored.
   * - 0x0A0
     - ``ERRLOG_STATUS``
     - RO
     - Bits 4:0 entries in the error log, bit 8 overflow (cleared by reading
       ``ERRLOG_DATA`` when the log is empty)
   * - 0x0A4
     - ``ERRLOG_DATA``
     - RO
     - Oldest error log entry, removed by the read. Bit 31 valid, bits 29:28 RAM,
       bits 25:24 kind, bits 15:0 word index
   * - 0x0A8
     - ``SCRUB_CORRECTED``
     - RO
     - Single-bit errors corrected, saturating
   * - 0x0AC
     - ``SCRUB_UNCORRECTABLE``
     - RO
     - Uncorrectable words found, saturating
   * - 0x0B0
     - ``AUDIT_STATUS``
     - RO
     - Bits 15:0 free buffers counted at the last audit, bit 30 mismatch at the
       last audit, bit 31 an audit has completed
   * - 0x0B4
     - ``AUDIT_HELD``
     - RO
     - Buffers held at the last audit
   * - 0x0B8
     - ``INTEG_CFG``
     - RW
     - Bit 0 scrub enable, bit 1 audit enable. Reset 3.
   * - 0x0BC
     - ``ECC_INJECT``
     - RW
     - Bits 1:0 RAM (0 link, 1 record, 2 entry), bit 4 two bits instead of one,
       bit 8 armed. The next datapath write to that RAM stores its word with data
       bit 0 (and bit 1) inverted, and bit 8 then clears.

Indirect table access
~~~~~~~~~~~~~~~~~~~~~

Write ``IND_INDEX`` and, for a write, ``IND_DATA0`` and ``IND_DATA1``, then write
``IND_CMD``. ``IND_RC`` bit 31 is set until the command is done, and then bits 3:0
hold its return code and ``IRQ_STATUS`` bit 5 is set. A write to ``IND_CMD`` while a
command is pending is ignored. Every command returns BUSY until ``STATUS.INIT_DONE``
is set. A command takes ``IND_INDEX``, ``IND_DATA0`` and ``IND_DATA1`` as they are
when its ``IND_CMD`` write takes effect. Writes to them while it is pending do not
change it, and a READ that returns OK still puts its result in ``IND_DATA0`` and
``IND_DATA1``, over any such write.

A soft reset does not wait for a pending command to ``QUEUE_STATE`` (READ, FLUSH or
RESUME), because a FLUSH waits until the copies already chosen from its queue have
been handed to the reader (see Flush), and the stopped reader takes no more. Unless
it has already returned, such a command returns BUSY in step 4 of the soft reset,
before ``RESETTING`` clears. The reset empties every queue and clears its flush flag,
so after it the queue is empty and not flushed, whatever the command had done. A
pending command to any other table never waits for the datapath, and it returns as
usual before step 4.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Done
   * - 1
     - BUSY
     - Not done because the block is initializing, a RESUME found copies in a queue
       that is not quarantined, or a soft reset ended a command to
       ``QUEUE_STATE``. Try again.
   * - 2
     - BAD_TABLE
     - No such table
   * - 3
     - BAD_INDEX
     - Index beyond the table
   * - 4
     - BAD_OP
     - Operation not defined for the table
   * - 5
     - BAD_FIELD
     - No such field, or a write to a read-only field

Operations are 0 READ, 1 WRITE, 2 FLUSH, 3 RESUME, 4 SNAPSHOT and 5
SNAPSHOT_CLEAR. A READ or WRITE acts on one
field of one entry.

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 8 8 40

   * - Table
     - Id
     - Field
     - Id
     - Access
     - Meaning
   * - ``ADMIT_QUEUE``
     - 1
     - ``RESERVED``
     - 0
     - RW
     - Reserved minimum ``R`` in buffers (0 to 32,768). Reset 0.
   * - 
     - 
     - ``USAGE``
     - 1
     - RO
     - Usage in buffers
   * - 
     - 
     - ``CHARGED``
     - 2
     - RO
     - Charged buffers
   * - ``ADMIT_QUEUE``
     - 1
     - ``PROFILE``
     - 3
     - RW
     - WRED profile set (bits 3:0). Reset 0.
   * - 
     - 
     - ``AVERAGE``
     - 4
     - RO
     - WRED average in buffers, 8 fraction bits (bits 23:0)
   * - ``BEAM_CAP``
     - 2
     - ``CAP``
     - 0
     - RW
     - Beam cap in buffers (0 to 32,768). Reset 32,768.
   * - 
     - 
     - ``USAGE``
     - 1
     - RO
     - Beam usage in buffers
   * - ``SCHED_QUEUE``
     - 3
     - ``QUANTUM``
     - 0
     - RW, shadow
     - DRR quantum in bytes (0 to 65,535). Reset 1,500.
   * - 
     - 
     - ``DEFICIT``
     - 1
     - RO
     - DRR deficit in bytes
   * - ``QUEUE_STATE``
     - 4
     - ``PACKETS``
     - 0
     - RO
     - Copies in the queue
   * - 
     - 
     - ``BYTES``
     - 1
     - RO
     - Bytes of those copies
   * - 
     - 
     - ``FLAGS``
     - 2
     - RO
     - Bit 0 flush, bit 1 quarantine. RESUME clears bit 0 only, and bit 1 stays
       set until a soft reset.
   * - ``SCHED_BEAM``
     - 5
     - ``WEIGHT``
     - 0
     - RW, shadow
     - Beam WDRR weight in bytes (0 to 65,535). Reset 1,500.
   * - 
     - 
     - ``DEFICIT``
     - 1
     - RO
     - Beam WDRR deficit in bytes
   * - ``SHAPE_BEAM``
     - 6
     - ``CIR``
     - 0
     - RW, shadow
     - CIR in bytes per clock, 4.20 fixed point. Reset 0.
   * - 
     - 
     - ``PIR``
     - 1
     - RW, shadow
     - PIR, the same way. Reset 0xFFFFFF.
   * - 
     - 
     - ``CBS``
     - 2
     - RW, shadow
     - CIR bucket depth in bytes (up to 2^24-1). Reset 16,384.
   * - 
     - 
     - ``PBS``
     - 3
     - RW, shadow
     - PIR bucket depth in bytes. Reset 16,384.
   * - 
     - 
     - ``CIR_TOKENS``
     - 4
     - RO
     - CIR bucket, signed bytes with 20 fraction bits
   * - 
     - 
     - ``PIR_TOKENS``
     - 5
     - RO
     - PIR bucket, the same way
   * - ``SHAPE_QUEUE``
     - 7
     - ``RATE``
     - 0
     - RW, shadow
     - Queue maximum rate, 4.20 bytes per clock. Reset 0xFFFFFF.
   * - 
     - 
     - ``DEPTH``
     - 1
     - RW, shadow
     - Queue bucket depth in bytes. Reset 16,384.
   * - 
     - 
     - ``TOKENS``
     - 2
     - RO
     - Queue bucket, signed bytes with 20 fraction bits
   * - ``SHAPE_LINK``
     - 8
     - ``RATE``
     - 0
     - RW, shadow
     - Link rate, 4.20 bytes per clock. Reset 0xFFFFFF.
   * - 
     - 
     - ``DEPTH``
     - 1
     - RW, shadow
     - Link bucket depth in bytes. Reset 16,384.
   * - 
     - 
     - ``TOKENS``
     - 2
     - RO
     - Link bucket, signed bytes with 20 fraction bits
   * - ``GROUP``
     - 9
     - ``MASK``
     - 0
     - RW
     - Beam mask of a multicast group, bit b for beam b. Reset 0.
   * - ``WRED``
     - 10
     - ``MIN``, ``MAX``, ``SLOPE``, ``ECN``
     - 4c + 0 to 3
     - RW
     - Profile of color c (0 green, 1 yellow, 2 red) in one profile set. ``MIN``
       and ``MAX`` in buffers (0 to 32,768, values above 32,768 are stored as
       32,768), ``SLOPE`` in units of 2^-16 per buffer (bits 15:0), ``ECN`` bit 0.
       Reset: MIN and MAX 32,768, SLOPE 0, ECN 0.
   * - 
     - 
     - ``SHIFT``
     - 12
     - RW
     - EWMA shift ``w`` of the set (0 to 15). Reset 0.
   * - ``POLICER``
     - 11
     - ``CIR``, ``PIR``
     - 0, 1
     - RW
     - Rates in bytes per clock, 4.20 fixed point. Reset 0xFFFFFF.
   * - 
     - 
     - ``CBS``, ``PBS``
     - 2, 3
     - RW
     - Bucket depths in bytes. Reset 16,384.
   * - 
     - 
     - ``MODE``
     - 4
     - RW
     - Bit 0 color-aware, bit 1 drop red. Reset 0.
   * - 
     - 
     - ``TC``, ``TP``
     - 5, 6
     - RO
     - Committed and peak buckets in bytes with 20 fraction bits
   * - ``STATS_QUEUE``
     - 12
     - counter ``f``
     - 0 to 25
     - RO
     - Counter ``f`` of the last snapshot. SNAPSHOT and SNAPSHOT_CLEAR take the index of the queue.
   * - ``STATS_BEAM``
     - 13
     - counter ``f``
     - 0 to 25
     - RO
     - The same for a beam

``QUEUE_STATE`` also takes FLUSH and RESUME, with any field. The index of
``ADMIT_QUEUE``, ``SCHED_QUEUE`` and ``QUEUE_STATE`` is the queue, and the index of
``BEAM_CAP`` is the beam. The index of ``GROUP`` is the group (0 to 255), and the
index of ``WRED`` is the profile set (0 to 15).

Reset and initialization
------------------------

The block has two resets: ``rst_n``, which resets everything, and the soft reset of
``CTRL.SOFT_RESET``, which resets the datapath alone. Both are synchronous to
``clk``. A status bit is set or clear in a cycle when the register holds that value
in the cycle (see Registers for when a read sees it). In the tables below, cycle 0
is the first cycle in which ``rst_n`` is high again, or the first cycle in which
``STATUS.RESETTING`` is clear after a soft reset.

Hard reset
~~~~~~~~~~

``rst_n`` low resets every register, table and list, and one cycle is enough (a
single clock edge that samples it low). After it rises, the block threads its free
lists and clears its queue state, which takes about 32,800 cycles, and then sets
``STATUS.INIT_DONE`` and ``IRQ_STATUS`` bit 0. Registers and table fields return to
their reset values. The memory sees only this one reset, so reset the memory
controller and the packet source and sink with the block.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Port
     - Transfer in progress when ``rst_n`` falls
     - While ``rst_n`` is low
     - From cycle 0
   * - AXI4-Lite
     - Lost without a response. A write may or may not have taken effect before
       the reset.
     - AWREADY, WREADY, ARREADY, BVALID and RVALID are low in every cycle.
     - AW, W and AR are accepted from cycle 0. A register write takes effect at
       once, also before initialization is done, and a register not written reads
       its reset value. ``STATUS`` reads 0 until initialization is done. Indirect
       commands return BUSY until then.
   * - ``s_axis``
     - Cut. The block takes the next beat after the reset as a first beat.
     - ``s_axis_tready`` is low in every cycle.
     - ``s_axis_tready`` is low until initialization is done, and can rise one
       cycle before ``STATUS.INIT_DONE`` is set.
   * - ``m_axis``
     - Cut without TLAST. The sink must drop the partial packet.
     - ``m_axis_tvalid`` is low from the first clock edge that samples ``rst_n``
       low.
     - ``m_axis_tvalid`` is low until a packet has been received and queued.
   * - Memory master
     - Abandoned. The memory must be reset with the block.
     - AWVALID, WVALID and ARVALID are low from the first clock edge that samples
       ``rst_n`` low. BREADY and RREADY are low from that edge on.
     - Every valid is low until a packet has been received. BREADY rises in the
       same cycle as ``s_axis_tready``, one cycle before ``STATUS.INIT_DONE`` is
       set. RREADY is low while no read burst is presented on AR or outstanding.

Soft reset
~~~~~~~~~~

Writing 1 to ``CTRL.SOFT_RESET`` resets the datapath alone. ``STATUS.RESETTING`` is
held from the second cycle after the later handshake of the write, as for every
register write, and ``STATUS.INIT_DONE`` reads 0 from then on. A flush that is still
removing copies stops in the cycle ``RESETTING`` is set. Then:

1. The input stops taking packets at the next packet boundary. The reset waits for a
   packet being received to end, so the source must finish it.
2. A packet being sent on ``m_axis`` ends on its next beat with TLAST and TUSER
   error.
3. The block waits until every outstanding AXI4 transaction has completed and its
   response has been accepted, and until a pending indirect command to a table
   other than ``QUEUE_STATE`` has returned.
4. Queues, free lists and packets in flight are cleared, and the free lists are
   threaded again, which takes about 32,800 cycles. A command to ``QUEUE_STATE``
   that is still pending returns BUSY (see Indirect table access).

With the write's later handshake in cycle h, ``s_axis`` can take a first beat up to
cycle h + 1. ``m_axis`` offers normal beats up to cycle h + 2, and the beat offered
in h + 2 can be the first beat of a new copy. The beat that follows it carries TLAST
and TUSER error when its copy has not ended (step 2).

When step 4 is done, ``RESETTING`` clears, ``SOFT_RESET`` reads 0,
``STATUS.INIT_DONE`` reads 1 and ``IRQ_STATUS`` bit 0 is set again. A write of 1 to
``SOFT_RESET`` while ``RESETTING`` is set is ignored.

A soft reset always completes. ``RESETTING`` clears no more than 33,000 cycles
after the last of these events, whatever a flush had left to remove:

* the write of 1 to ``SOFT_RESET`` is made,
* the last beat of the packet being received is taken on ``s_axis``,
* the beat that ends the packet being sent (step 2) is taken on ``m_axis``,
* the memory gives its last response (B or the last R beat),
* a pending command to a table other than ``QUEUE_STATE`` returns.

After ``STATUS.FATAL`` is set, the waits that end a packet's wait for indexes (see
Free lists and FATAL) come on top of this bound.

Registers, configuration fields of the tables (``RESERVED``, ``CAP``, ``QUANTUM``,
``PROFILE``, ``GROUP`` and ``WRED``), the WRED LFSR, the global counters,
``IRQ_STATUS``, the error log with its overflow flag, and the scrub counters keep
their values. ``AVERAGE`` returns to 0. ``STATUS.FATAL`` clears in step 4, and
``AUDIT_STATUS`` and ``AUDIT_HELD`` read 0 after it. Packets that were queued, and
the copy cut short on ``m_axis`` in step 2, are lost without being counted as sent or
as drops. What the per-queue and per-beam counters count across a soft reset is set
out under Statistics.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Port
     - While ``RESETTING`` is set
     - From cycle 0
   * - AXI4-Lite
     - Never reset. The write that sets ``SOFT_RESET`` gets its response as usual,
       and every access is answered. Indirect commands return BUSY, apart from one
       already pending, which returns as usual before step 4, or BUSY in step 4
       for ``QUEUE_STATE``.
     - Indirect commands are taken as usual.
   * - ``s_axis``
     - ``s_axis_tready`` is low on every first beat. The beats of the packet being
       received are taken, and the packet is stored and then lost in step 4. After
       ``FATAL`` it can be abandoned instead, as described under Free lists and FATAL.
     - A first beat that is waiting is accepted in cycle 0.
   * - ``m_axis``
     - The packet being sent ends as in step 2, and no beat starts after it.
     - ``m_axis_tvalid`` is low until a packet taken after the reset is queued.
   * - Memory master
     - Transactions already started complete. None starts after step 3.
     - Every valid is low until a packet taken after the reset is written.

Interrupts
----------

``irq`` is a register. It is high in the cycle after a cycle in which
``IRQ_STATUS & IRQ_ENABLE`` is not zero. Status bits are set by their events
and cleared by writing 1. When a clear and a new event of the same bit fall in one
cycle, the bit stays set, so the event is not lost.

A write to ``IRQ_STATUS`` takes effect as every register write does (see Registers),
so the register holds the cleared bits from the second cycle after the later of its
AW and W handshakes. ``META_ERROR`` is held from cycle h + 4 when the first beat of
the packet that fails the metadata checks is taken on ``s_axis`` in cycle h, so a
read whose AR handshake is in cycle h + 2 returns it clear and one in cycle h + 3
returns it set. A write of 0x2 whose later handshake is in cycle h + 2 therefore
meets that event and leaves bit 1 set, and one in cycle h + 3 clears it.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Source
     - Set when
   * - 0
     - ``INIT_DONE``
     - Initialization finishes
   * - 1
     - ``META_ERROR``
     - A packet is dropped for a metadata error
   * - 2
     - ``FATAL``
     - An uncorrectable word is met in a free list
   * - 3
     - ``ECC_SINGLE``
     - A single-bit error is corrected
   * - 4
     - ``ECC_DOUBLE``
     - An uncorrectable word is met
   * - 5
     - ``CMD_DONE``
     - An indirect command returns
   * - 6
     - ``ERRLOG``
     - An entry is written to the error log
   * - 7
     - ``ERRLOG_OVERFLOW``
     - An entry is lost because the log is full
   * - 8
     - ``AUDIT``
     - The leak audit finds a mismatch
   * - 9
     - ``QUARANTINE``
     - A queue is quarantined
   * - 10
     - ``SNAPSHOT``
     - A counter snapshot is complete
   * - 11
     - ``COMMIT``
     - The shadow banks are synchronized after a commit

Performance
-----------

With the memory answering reads 1 us after AR and stalling 10% of beats at random,
the block carries 10 Gb/s of packets of 128 to 9,216 bytes and 9.8 Mpps of 64-byte
packets to one queue. When the input offers a 64-byte packet every 6 cycles, copies
leave at 16 Mpps whether the packets go:

* to the six DRR classes of one beam in turn,
* to 64 queues chosen at random among the 256,
* to a multicast group of all 32 beams, or
* to one queue of each beam in turn while new beam rates are committed.
