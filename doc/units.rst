Unit interfaces
===============

Every unit connects to the others only through the nets of ``mtm_top``, with the
port names used there. Widths come from the top's parameters and from
``mtm_defs.vh``. A ``*_valid``/``*_ready`` pair is a handshake: a transfer takes
place in a cycle where both are high, and the payload must stay stable while valid
is high and ready is low. A signal without ready is a one-cycle pulse that the
receiver must take in that cycle.

All units take ``rst_n`` (synchronous, active low, whole block) and ``dp_rst``
(synchronous, active high, one cycle long, from the datapath soft reset). ``dp_rst``
clears datapath state and starts the unit's initialization again, but keeps the
configuration fields of its tables. A unit that owns a RAM holds ``init_done`` low
from either reset until its RAM has been initialized.

Header path (intake to admit)
-----------------------------

``hdr_*`` carries one packet header per transfer, in packet order. It leaves intake
when the first beat of the packet has been checked, so the header of packet n+1 can
be decided while the beats of packet n are still draining. Metadata errors never
produce a header and never put beats into the input buffer. ``hdr_policed`` is set
for a red packet of a policer set to drop red, and ``hdr_color`` is then the
policer's result color.
``hdr_ip_version`` and ``hdr_ecn`` are taken from byte 0 (version nibble) and byte 1
of the packet (bits 1:0 for IPv4, bits 5:4 for IPv6). A multicast header carries
``hdr_mcast`` and ``hdr_group``, and only bits 2:0 of its ``hdr_queue`` (the class)
have a meaning; intake does not compare its beam with its queue.

``ib_*`` carries every beat of every packet that produced a header, in order.
``ib_len_error`` is valid with ``ib_last`` and is set when the byte count at TLAST
differs from the TUSER length.

Admitted packets (admit to enq)
-------------------------------

Admit joins each header decision to the beats of its packet. A dropped packet's beats
are consumed and discarded in admit. An admitted packet's beats go out on ``pk_*``
with ``pk_first`` on the first beat, and the descriptor fields (``pk_class``,
``pk_copy_mask``, ``pk_copies``, ``pk_owner``, ``pk_length``, ``pk_color``) are valid
on every beat of the packet. Each set bit ``b`` of ``pk_copy_mask`` is one admitted
copy for queue ``{b, pk_class}``; a unicast packet has exactly one bit set.
``pk_copies`` is the number of set bits. ``pk_owner`` is the queue whose chain
charge the packet carries (the first admitted copy, lowest beam first).
``pk_marked`` is set on every beat of a packet that WRED marked for any of its
copies. Its first beat already carries the CE codepoint and, for IPv4, the updated
checksum, so enq counts each linked copy of it as ``ENQ_MARKED``.

Admit has reserved, for every packet it passes on, one record, one entry per copy
and ``ceil(pk_length / 256)`` buffers, so enq never finds a free list empty for
long.

Releases to admit
-----------------

``rl_*`` comes from the record engine in enq. One transfer can carry several
releases at once:

* ``rl_copy``: one copy of a ``rl_length`` byte packet in queue ``rl_queue`` has ended
  (sent, dropped for age or error, flushed, or abandoned before it was enqueued).
  Admit subtracts the packet's buffers from the queue's and the beam's usage.
* ``rl_entry``: an entry reservation returns without the entry having been used
  (a copy abandoned in enq).
* ``rl_free``: the packet's record and chain are free (the reference count reached
  zero, or the packet was abandoned). Admit subtracts ``ceil(rl_length/256)`` from
  the charged count of ``rl_owner``, adds the buffers back to the free count and
  returns the record reservation.

``entry_free`` is a pulse from qman for every entry reservation that returns: an
entry released by a pop or a flush, and an enqueue command that qman drops because
its queue is flushing or quarantined.

``qf_*`` tells admit the flush and quarantine flags of a queue whenever qman changes
them. Admit drops arrivals to a queue with either flag set (reason flush or error).

Buffers (alloc)
---------------

``ab_*`` hands out free buffers in order. ``lw_*`` writes ``link[lw_buffer] =
lw_next``; enq writes one link for every buffer of a packet after the first.
``cr_*`` returns a whole chain of ``cr_count`` buffers starting at ``cr_head``. When
``cr_tail_valid`` is low, alloc finds the tail by walking the links and stops at an
uncorrectable link word, leaving the chain for the leak audit. ``nb_*`` reads the
link of a buffer for deq; ``nb_rsp_error`` flags an uncorrectable word. Requests and
responses on ``nb_*`` are in order.

Enqueue (enq to qman)
---------------------

After the last write response of a packet has returned OKAY, enq writes its record
(reference count = ``pk_copies``) and then sends one ``eq_*`` command per copy, in
increasing beam order, with the record index and the packet length.

Record engine (in enq)
----------------------

``rr_*`` reads a record for deq; responses are in request order.
``rr_rsp_error`` is set when the record word is uncorrectable or poisoned.

``dd_*`` (from deq) and ``qd_*`` (from qman) decrement a record's reference count by
one, atomically. ``dd_queue``/``qd_queue`` is the copy's queue and
``dd_length``/``qd_length`` its length, for the usage release, which is sent for
every decrement, also when the record word is uncorrectable. ``dd_tail`` is the last buffer of the chain when deq read the whole chain
(``dd_tail_valid``). ``dd_poison`` marks the record poisoned: no decrement frees a
poisoned record or its chain. The decrement that reaches zero frees the record (the
record index returns to the record free list), returns the chain on ``cr_*`` and
sends ``rl_free``.

Pops and queue events (sched and qman)
--------------------------------------

``pop_*`` asks qman to remove the head copy of a queue. qman answers every pop with
one ``qe_*`` event of kind POP_DONE (and one ``pc_*`` transfer to deq), or POP_MISS
when the queue was empty.

qman keeps the first two entries of every queue in queue state. The scheduler keeps
its own copy of those lengths, less the copies it has popped and qman has not yet
processed. Every ``qe_*`` event with ``qe_length_valid`` appends ``qe_length`` to the
scheduler's list of the queue:

* APPEND: an enqueue made the queue's first or second entry (the queue held 0 or 1
  entries before it).
* POP_DONE: a pop was processed. If the queue still holds a third entry, that
  entry is now the second, and its length is appended (``qe_length_valid`` set).
* POP_MISS: the pop found the queue empty; the scheduler releases what it committed
  for the pop.

Flush handshake: on a host FLUSH of queue q, qman sends ``fq_block`` for q. The
scheduler stops popping q, waits until every pop it issued for q has been answered,
and then sends ``fq_ack``. Only then does qman set the flush flag, drop arrivals to q
and remove its entries (each through ``qd_*`` and counted as a flush drop). On a host
RESUME, once q is empty, qman clears the flag and sends ``fq_resume``; the scheduler
clears its list for q and unblocks it.

qman answers pops in the order it took them, and it sends ``fq_resume`` only after
every earlier ``qe_*`` event has been taken, because the scheduler matches answers
to its outstanding pops by order alone.

Popped copies (qman to deq)
---------------------------

``pc_*`` carries each popped copy in pop order: queue, record and length.

Output and read ports (deq)
---------------------------

Every m_axis output of deq, TDATA included, and every m_axi read output comes from a
flop. The staging RAM is read one beat ahead. The word at the read pointer is read as
soon as its write has passed and waits on the RAM output, and a send moves it into
the output register while the next word is read. With TREADY high, deq sends one beat
a cycle. A beat that arrives into an empty staging buffer leaves m_axis one cycle
later than it would from the RAM port, which no latency of the interface
specification rules out. The send decision and the soft reset cut of the interface
specification (Resets) are not moved.

RREADY is registered beside the oldest entry of the burst tracker. deq keeps the
staging end of every aborted copy in a FIFO of 4 entries until the output skips
that copy, and it lowers RREADY while 3 of them wait. You will see this stall only
after read errors of several copies in a row. From ``dp_stop`` on, RREADY does not
wait for this FIFO.

Beam accounting (deq to sched)
------------------------------

``ob_*`` is a pulse for every beat that leaves m_axis, with its beam and byte count;
the scheduler lowers the beam's unfinished bytes by it. ``sc_*`` is a pulse when a
popped copy closes (its last beat has left, it was dropped for age, or it was
aborted), with the beam, the full length that the scheduler committed and the bytes
that left m_axis (``sc_sent``). The scheduler lowers committed bytes by
``sc_length`` and unfinished bytes by ``sc_length - sc_sent``. The shaper takes the same pulses (see below).

Decisions and eligibility (sched and shape)
-------------------------------------------

The scheduler sends one ``dc_valid`` pulse per decision, with ``dc_queue`` and
``dc_length``, at most one every 6 cycles. The beam is the queue's upper
``BEAM_W`` bits. The shaper charges the queue's bucket with ``dc_length`` and adds it
to the committed bytes of the beam and of the link. On each ``sc_valid`` pulse from
deq it charges the beam's CIR and PIR buckets and the link bucket with ``sc_sent``
and removes ``sc_length`` from the committed bytes. A close with ``sc_sent`` of 0 is
a release without a charge. Closes with bytes sent may come in any cycle, and the
charge slots below bound how many can wait.

Charge slots (shape and deq)
----------------------------

The shaper keeps each close that charges bytes (``sc_valid`` with a nonzero
``sc_sent``) in one of ``MTM_CHARGE_SLOTS`` (8) charge slots until its beam engine
has applied it, and deq never lets a close find every slot taken. deq holds a count
of free slots, set to ``MTM_CHARGE_SLOTS`` by ``rst_n`` and by ``dp_rst``. It presents
the first beat of a copy on m_axis only while the count is above zero, and takes one
slot in the cycle that it first raises TVALID for that beat. A copy whose first beat
never left takes no slot, and its close carries an ``sc_sent`` of 0.

The shaper returns slots on ``ch_free_count`` (``MTM_CHARGE_FREE_W`` bits, from a
flop), the number of slots freed in the previous cycle: one for a close that merged
into a waiting charge of its beam, and one for each charge that left the FIFO. A
close with ``sc_sent`` of 0 takes no slot and returns none. ``dp_rst`` empties the
slots, and ``ch_free_count`` is 0 in the cycle after it, so both counts start again
together.

The shaper drives ``sh_queue_ok``, ``sh_cir_ok``, ``sh_pir_ok`` and ``sh_link_ok``
from flops. Each bit counts every decision whose ``dc_valid`` came two or more cycles
earlier, so the scheduler must not sample a queue's or a beam's bits sooner than two
cycles after its own decision for that queue or beam. A bit can be late to rise
but never early. Every popped copy must close on ``sc_*`` exactly once, including
a pop that finds its queue empty, or the beam keeps its committed bytes until a
soft reset.

Quarantine (qman to sched)
--------------------------

The top drives ``qq_valid`` with qman's quarantine event (``qf_valid`` with
``qf_quarantine``) and ``qq_queue`` with ``qf_queue``. From the cycle after the pulse
the scheduler never chooses the queue again until ``dp_rst``, also after a RESUME of
the queue, and pops already issued for it are answered as usual.

Host table access (ctrl to owners)
----------------------------------

ctrl drives ``host_req_table/op/field/index/data`` to every owner and raises the
``host_req_valid`` of the owner of the table. The owner takes the request with
``host_req_ready`` and later answers with a one-cycle ``host_rsp_valid`` with a return
code and read data. An owner answers BUSY while it is initializing.

The request and response vectors are ``MTM_OWNERS`` (6) wide, one bit per owner:
0 admit (``ADMIT_QUEUE``, ``BEAM_CAP``, ``GROUP``, ``WRED``), 1 sched
(``SCHED_QUEUE``, ``SCHED_BEAM``), 2 qman (``QUEUE_STATE``), 3 shape
(``SHAPE_BEAM``, ``SHAPE_QUEUE``, ``SHAPE_LINK``), 4 intake (``POLICER``) and 5
stats (``STATS_QUEUE``, ``STATS_BEAM``). ctrl answers BAD_TABLE itself for a table
id with no owner. Until an owner's unit is wired, the top answers its bit with
BAD_TABLE from a one-register responder, which the owner's unit replaces.

Shadow banks (ctrl to shape and sched)
--------------------------------------

ctrl pulses ``commit_pulse`` for one cycle when ``COMMIT`` is written with bit 0 set
and no commit is pending. shape and sched each keep a bank select, reset to 0 by
``rst_n`` and flipped by the pulse, and each raises its bit of ``shadow_busy``
(bit 0 shape, bit 1 sched) from the cycle after the pulse until its sweep has copied
the new active bank into the shadow bank. ctrl ends the commit at the first low
``shadow_busy`` from the fourth cycle after the write. While busy, an owner answers
a write to a shadow field with BUSY.

Integrity (ctrl and integ)
--------------------------

ctrl drives ``cfg_scrub_en``, ``cfg_audit_en`` (``INTEG_CFG``) and ``inject_ram``,
``inject_double``, ``inject_arm`` (``ECC_INJECT``). The owner of the RAM that takes
the injection pulses ``inject_done``, which clears the armed bit. integ drives
``errlog_head`` (in the ``ERRLOG_DATA`` format), ``errlog_count``,
``errlog_overflow``, ``scrub_corrected``, ``scrub_uncorrectable``,
``audit_status`` and ``audit_held`` from flops, and ctrl pulses ``errlog_pop`` in
the cycle that it samples ``errlog_head`` for a read of ``ERRLOG_DATA``.

Scrub and error reports (owners and integ)
------------------------------------------

Each of alloc, enq and qman takes ``sc_req_valid``/``sc_req_ready``/``sc_req_index``
from integ and answers every granted request, in order, with one ``sc_rsp_valid``
pulse that carries ``sc_rsp_single`` and ``sc_rsp_double``. integ has one request of
each RAM in flight at a time. The owner writes a corrected (or, for a record, aged)
word back before it grants the next request.

deq pulses ``read_error_valid`` with ``read_error_ram``, ``read_error_index`` and
``read_error_queue`` for an uncorrectable record or link word that a copy met. enq
pulses ``dec_error_valid`` with the record and the copy's queue for a decrement that
found its record uncorrectable. qman pulses ``entry_error_valid`` with the entry
index when an entry read is uncorrectable, and takes quarantine commands from integ on
``qr_valid``/``qr_ready``/``qr_queue``, in a slot that no other requester wants. alloc
pulses ``walk_error_valid`` with the buffer where a tail walk stopped. enq keeps
``held_count``, the buffers allocated to packets and not yet returned, for the audit.

Interrupt events (units to ctrl)
--------------------------------

``irq_event[MTM_IRQ_W-1:0]`` takes a one-cycle pulse from a flop on the bit of each
source that ctrl does not raise itself: ``ECC_SINGLE``, ``ECC_DOUBLE``, ``ERRLOG``,
``ERRLOG_OVERFLOW`` and ``AUDIT`` from integ, ``QUARANTINE`` from qman's flag event
(``qf_valid`` with ``qf_quarantine``) and
``SNAPSHOT`` from stats. ctrl ORs the bit into ``IRQ_STATUS`` two cycles after the
pulse. The top drives each bit on a line of its own.

WRED seed (ctrl to admit)
-------------------------

``cfg_lfsr_seed`` holds ``LFSR_SEED``, and ``lfsr_load`` pulses in the cycle after
a write of ``LFSR_SEED``, with the new seed already on ``cfg_lfsr_seed``.

Drop events of admit (admit to stats)
-------------------------------------

Admit raises ``ev_valid`` with ``ev_kind`` DROP for every copy it drops, except for
policed packets, which intake reports, at most once per 6 cycles and one cycle after
its ``drop_valid``. ``ev_reason`` is WRED, threshold, exhausted, flush or error,
``ev_queue`` is the copy's queue (the TUSER queue for a multicast packet to an empty
group), and ``ev_color`` and ``ev_length`` are the packet's. The top names these nets
``admit_ev_*``.
Statistics events (units to stats)
----------------------------------

Each source has one event bus with no ready: ``ev_valid``, ``ev_kind`` (ENQ,
ENQ_MARKED, SENT, DROP), ``ev_reason`` (for DROP), ``ev_queue``, ``ev_color`` and
``ev_length``, at most one event per cycle. stats keeps one FIFO for each source, and
no event may find its FIFO full. intake and admit stay below their FIFO depth by
their decision rate alone. The other three wait for room:

* enq and deq each count 16 event slots, kept through ``dp_rst``. A source takes a
  slot for every event it sends and starts an event only with a free slot (deq
  presents a copy's first beat only then). stats pulses ``enq_ev_free`` or
  ``deq_ev_free`` (from a flop) once for every event of that source that leaves its
  FIFO.
* qman's events follow enq's enqueue commands, so enq presents a new command only
  while ``qman_ev_room`` is high. stats drives it from a flop, high while qman's FIFO
  holds 12 events or fewer. This relies on qman taking a command at most every other
  cycle and giving its event no later than 5 cycles after it. Every copy gives exactly one event where
it is linked and one where it leaves, and every packet dropped before it has copies
gives one.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Source
     - Events
   * - intake
     - DROP policed, per packet
   * - admit
     - DROP per copy for WRED, threshold, exhausted, flush and error
   * - enq
     - DROP error per copy of an abandoned packet, and DROP with the reason that
       ``qd_reason`` carries (flush or error) for each copy that qman dropped, sent
       when its decrement writes the record, whose color it then has
   * - qman
     - ENQ or ENQ_MARKED per copy linked
   * - deq
     - SENT per copy sent, DROP age and error

qman knows whether a copy is linked but not the color of a copy that it removes or
refuses, which only the record holds, so its drops reach stats through enq. The
``qd_*`` bus from qman to enq carries ``qd_reason`` for this.

Counter events
--------------

ctrl counts the global packet, byte and drop counters from the same event buses:
qman's ``ev_valid`` (one per copy linked), deq's SENT events with their length, and
the DROP events of intake, admit, enq and deq with their reasons. ``meta_error`` is a
pulse from intake for every packet dropped for its metadata.
