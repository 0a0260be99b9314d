Enqueue unit
============

The enqueue unit (``mtm_enq``) writes each admitted packet to DRAM, waits for its
write responses, and then makes it visible. It has two parts. The writer
(``mtm_enq_writer``) splits the packet stream into bursts and tracks the
responses. The record engine (``mtm_enq_records``) owns the record RAM and its free
list, writes the record of each visible packet, sends the enqueue commands, and
serves record reads and reference count decrements for deq and qman. Both parts
restart on ``rst_n`` and on ``dp_rst``.

Writer
------

Beats arrive on ``pk_*`` at up to one per cycle. The first beat of every
256-byte piece of a packet takes a buffer from ``ab_*`` and issues one AW for it,
with ``AWLEN`` from the beats that the TUSER length leaves for that buffer (16 at
most). Every buffer after the first also writes the link from the previous buffer
on ``lw_*``. W carries the stream with ``WSTRB = TKEEP`` and ``WLAST`` on the last
beat of each burst. AW and link writes each leave through a two-entry queue, and W
leaves from an output register with one skid entry behind it, so the next packet
follows the last beat of the previous one with no idle W cycle.

A beat that starts a buffer moves only when a buffer is offered, fewer than 32
writes are outstanding and all three queues have room. A first beat also waits
while ``dp_stop`` is high. AWID is 0, AWSIZE is 4 (16 bytes) and AWBURST is INCR,
and the address is ``BUFFER_BASE + 256 * buffer``.

The beat count is kept as the number of beats still to come after the offered
one, which the first beat takes straight from ``pk_length - 1``. Whether a first
beat is also the last one, or opens more than one buffer, is found by comparing
``pk_length`` with 16 and 256 directly, which keeps the subtraction off those
flags.

Packet tracking
~~~~~~~~~~~~~~~

At its last beat each packet is staged for one cycle and then enters a 32-entry
packet queue with its head, tail, buffer count, length fault and descriptor. Write
responses return in order, and a counter collects the responses of the oldest
packet. When that counter reaches the packet's buffer count, BREADY drops until the
packet has been handed to the record engine, so a response is never counted
against the wrong packet. BREADY is also low while the queue is empty and a packet
waits in the stage. A packet is handed on only when the record engine has taken the
previous one, and only once every link write queued before it has been accepted,
which makes its links readable before anyone can see the packet.

A packet is good when all its responses are OKAY and no length fault was seen.
Otherwise it is abandoned.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - TLAST before the TUSER length
     - The open burst is completed with beats of WSTRB zero. No further AW.
       Abandoned.
   * - TLAST after the TUSER length
     - Beats past the length are taken and dropped. Abandoned.
   * - ``pk_len_error`` at the last beat
     - Written normally. Abandoned.
   * - A response other than OKAY
     - Abandoned once all responses of the packet are back.
   * - No buffer for 16 cycles while ``dp_stop`` is high
     - Beats from the waiting one on are taken and dropped. Abandoned.

Record word
-----------

The record RAM holds 16,384 words of 57 data bits and 7 SECDED check bits. A free
record uses bits 13:0 as the link of the record free list, and every other data
bit is zero. Every write is a whole word, so the RAM is built without bit masks
(``PARTIAL_WRITES = 0``) from four macros of 8,192 x 32, which take 3.76 mm\ :sup:`2`
against 3.93 mm\ :sup:`2` for the eight masked macros of 2,048 x 64.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 14:0
     - head
     - First buffer of the chain
   * - 28:15
     - length
     - Packet length in bytes
   * - 34:29
     - count
     - Copies that are queued or being read
   * - 42:35
     - owner
     - Queue charged with the chain
   * - 52:43
     - time
     - ``time_now`` when the record was written
   * - 53
     - aged
     - Written 0, set later by the scrub
   * - 54
     - poison
     - Never freed once set
   * - 56:55
     - color
     - Packet color
   * - 63:57
     - check
     - SECDED check bits over bits 56:0

Record engine
-------------

The engine grants the single RAM port to one requester per cycle in this order.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Order
     - Requester
     - Access
   * - 1
     - Record read (``rr_*``)
     - One read for deq
   * - 2
     - Decrement (``dd_*``, then ``qd_*``)
     - Read, then write four cycles later
   * - 3
     - Free list
     - Initialization write, pop read or splice write
   * - 4
     - New record
     - One write when a good packet becomes visible

The write of a decrement takes its slot ahead of every requester. The free list's
requests wait in a two-entry queue, so that the grant logic never reaches into the
list, and a new record is not written while a request waits there. A scrub access
will take the slot after the new record. During initialization the free list writes
every word once, which takes 16,384 cycles, and ``init_done`` stays low until it
has finished.

A request granted in cycle T is registered with its encoded word, so every macro
input comes from a register, and it accesses the RAM in T+1. The RAM is built with
its read data staged (``OUT_REG = 1``): each macro output goes straight into a
register of its bank in T+2. In T+3 the bank of the read is picked with a one-hot
AND-OR and the word is decoded. A record read answers on ``rr_rsp_*`` in T+4, in
request order, and a free-list read answers the list in T+4 as well.
``rr_rsp_error`` is set when the word is uncorrectable or poisoned.

Decrement rule
~~~~~~~~~~~~~~

A decrement is granted its read in T and its write in T+4. Only one decrement is
in flight, so the next one can be granted from T+5 and reads the new word. Record
reads, free-list requests and new records may use the slots from T+1 to T+3.

In T+3 the word is decoded, the count falls by one and the poison bit is set when
``dd_poison`` asks for it, and the new word is registered. In T+4 its write is
granted and the release for the copy's queue is queued. The decrement that takes the count
from 1 to 0 of a record that is not poisoned also frees the record, returns the
chain on ``cr_*`` with ``ceil(length / 256)`` buffers and ``dd_tail`` when it was
valid, and sets ``rl_free``. A decrement is only granted while the release, chain
and freed-record queues (four entries each) have room and no abandoned packet is
being released, and an abandoned packet waits while a decrement is in flight, so
the decrement can always finish.

A record read that is granted between a decrement's read and its write of the same
record reads the old word. The poison bit is the only field that a decrement changes
and a record read returns, so a read of a record whose decrement sets it reports
``rr_rsp_error`` as if it had come after the write.

Visibility
~~~~~~~~~~

A good packet takes a record and writes it in one engine slot, with the count set
to the number of copies. The enqueue commands follow from the second cycle after
the grant, when the word is in the RAM, one per copy in increasing beam order, on
the queue ``{beam, class}``. The next good packet can be written once the last
command of the previous one has been taken.

Each command that qman links gives an ENQ event in the statistics unit's qman FIFO.
enq presents a new command only while ``qman_ev_room`` is high, which the
statistics unit raises while that FIFO holds 12 events or fewer. A command that is
already presented stays up until qman takes it. qman takes a command at most every
other cycle and gives its event 5 cycles after taking it, so at most three commands
inside qman and the one presented can still add events after the level was seen,
and the FIFO of 16 never overflows.

An abandoned packet never takes a record. It sends one release per copy, with
``rl_copy`` and ``rl_entry`` set, ``rl_free`` on the last, and a drop event with
reason error. The chain goes back on ``cr_*`` with its tail, which is only done
once every write response of the packet has returned.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 36

   * - Event
     - ``rl_copy``
     - ``rl_entry``
     - ``rl_free``
     - Chain return
   * - Decrement, count stays above 0
     - 1
     - 0
     - 0
     - None
   * - Decrement to 0, not poisoned
     - 1
     - 0
     - 1
     - Head, buffers from the length, ``dd_tail``
   * - Decrement of a poisoned record
     - 1
     - 0
     - 0
     - None
   * - Abandoned packet, each copy
     - 1
     - 1
     - last copy
     - Head, buffers written, tail

Free list and recycling
~~~~~~~~~~~~~~~~~~~~~~~

Records come from the shared ``mtm_freelist`` engine. A freed record first goes
into a four-entry queue in the record engine, and the next new record is taken
from that queue before the free list. While the queue holds two records or more,
one is returned to the free list each cycle that the list takes it, and a new
record written in that cycle comes from the free list instead. In steady state
every packet reuses a record freed by an earlier one, and the free list costs no
RAM access.

Engine use per packet
~~~~~~~~~~~~~~~~~~~~~

A unicast 64-byte packet needs one record write, one record read and the two
slots of a decrement. That is 4 of the 6 cycles that the packet takes at 16 Mpps,
and decrements can follow each other every 5 cycles. A packet with ``k`` copies
needs ``1 + 3k`` slots and ``5k`` cycles of decrements, which the one-per-``6k``
cycle rate of multicast packets covers.

Hazards
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Hazard
     - How it is handled
   * - Decrement of a record that a decrement is changing
     - One decrement in flight, the next one is granted after the write
   * - Read of a record that a decrement is changing
     - The read returns the old word with the decrement's poison bit
   * - Link read of a popped record overtaken by its new-record write
     - No new record is written while a free-list request is queued
   * - Enqueue command ahead of its record
     - Commands start once the record is in the RAM, and later reads queue
       behind it in the engine
   * - Link read ahead of its link write
     - A packet waits until every earlier link write has been accepted
   * - Buffer reused while a write to it is outstanding
     - An abandoned chain returns only after the last response of the packet
   * - Record freed twice
     - Only the decrement from 1 to 0 frees, and never for a poisoned record

Stop and reset
--------------

While ``dp_stop`` is high the writer takes no first beat and finishes the packet
it has started. ``idle`` is high when no packet is being written, no write is
outstanding, and no finished packet still waits for its record, its enqueue
commands, its releases or its chain return. Decrements are
still served while ``dp_stop`` is high, and ``idle`` also stays low while
``qd_valid`` is high and for 7 cycles after the last enqueue command was taken. qman
answers a refused command on ``qd_*`` within that time, so every copy that qman
refused, or removed in a flush that has finished, has its drop counted before
``dp_rst``.

After a fatal word in one of the free lists, an index that a packet waits for may
never come back, and deq takes no copy while ``dp_stop`` is high. Each wait is
therefore bounded while ``dp_stop`` is high, so that ``idle`` always rises.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Wait
     - Limit
     - Action
   * - Writer, for a buffer at the start of a 256-byte piece
     - 16 cycles
     - The packet is abandoned as a long packet is. The beats from the waiting one
       on are taken and dropped, and the chain written so far is returned.
   * - Record engine, for a record for a good packet
     - 16 cycles
     - The writer clears ``done_ok`` of the packet it holds, so the engine abandons
       it with its releases, drops and chain.
   * - Record engine, for qman to take an enqueue command
     - 256 cycles
     - The writer drops finished packets without handing them on, so that the
       responses behind them are still taken. ``idle`` rises once no write or link
       write is on its way and no release, chain or decrement is left.

The counts restart whenever the wait ends or ``dp_stop`` falls. When an enqueue
command is let through, its remaining copies and the packets dropped by the writer
are cleared by ``dp_rst`` without a drop event, like queued copies. If qman takes
the command in the two cycles between ``idle`` and ``dp_rst``, a refused copy of it
can lose its drop.

The packet queue is counted in ``busy`` by its fill, because a packet written to its
RAM shows on its output two cycles later. Without that, ``idle`` could rise for two
cycles after the last beat of a long packet whose responses had all returned.

Event slots
-----------

enq sends its drop events (each copy of an abandoned packet, and each decrement from
``qd_*``) to a 16-entry FIFO in the statistics unit that cannot refuse one. enq keeps
a count of free slots in that FIFO, set to 16 by ``rst_n`` alone because the FIFO
keeps its events through a soft reset. A slot leaves the count when its event is
sent, and each ``ev_free`` pulse gives one back. An abandoned copy and a ``qd_*``
decrement are started only while the count is above the slots already promised to
events that have started and are not yet sent (at most two). ``dp_rst`` clears the
promises, because the controller can pulse it two cycles after it saw ``idle``, and
a decrement that qman hands over in between is then cleared without its event. A
``dd_*`` decrement raises no event and needs no slot.

Errors
------

A single-bit error is corrected on every read and is not written back. A record
read of an uncorrectable word sets ``rr_rsp_error``. A decrement that reads an
uncorrectable word writes nothing back and sends no release, because the length
and owner cannot be trusted, so the record and its chain stay in place for the
leak audit. An uncorrectable word popped from the record free list raises
``fatal``.

Timing
------

Every record RAM input comes from a register, and every macro output goes into
one. The decode of a word and the encode of the next one sit in different cycles,
and each source of write data has an encoder of its own, so that the selects of
the write data only reach the last mux. The next beam of an enqueue command or an
abandoned copy is found a cycle ahead with a tree of pairs.

Synthesis of the unit alone at the slow corner gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst setup slack at 96 MHz
     - 0.15 ns by the estimate with wires and clock tree, and -0.18 ns with an
       ideal clock and fan-out wires (a record word's decode through the scrub's
       check for an overwritten word)
   * - Flip-flops
     - 2,326

Tests
-----

The testbench in ``dv/unit/enq`` drives the unit with its own models of admit,
the allocator, an AXI4 write slave with random AWREADY, WREADY and response
latency, qman and deq. It checks every burst, address, strobe and data beat, each
link write, record contents through ``rr_*``, enqueue commands and their order,
releases, drops and chain returns, and that every buffer comes back exactly once.
Its model of the statistics unit takes events at a random rate of at most one every
other cycle, keeps them through ``dp_rst``, fails the run on an overflow, and
lowers ``qman_ev_room`` at random.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Result
   * - Lengths 1 to 9,216, including 64, 128, 129, 256, 257 and 9,216
     - Bursts, records and commands as expected
   * - Short, long and wrong-byte packets, error responses
     - Abandoned with one release and one drop per copy and one chain
   * - 64 records with decrements held back
     - The free list runs dry and recovers
   * - 32 writes outstanding with 300 and 1,000 cycle responses
     - The window fills and never exceeds 32
   * - 1,000 unicast 64-byte packets, one every 6 cycles, each read and decremented
     - Taken in 5,999 cycles, no stall
   * - 300 back-to-back 129-byte packets
     - No idle W cycle
   * - ``dp_stop``, ``dp_rst`` and ``rst_n`` in mid-traffic
     - No packet taken while stopped, ``idle`` rises, traffic resumes after the
       reset
   * - Buffer supply stops after 3 buffers of a 9,216-byte packet, then ``dp_stop``
     - No beat taken without a buffer, ``idle`` within 1,000 cycles of ``dp_stop``,
       one chain of 3 buffers with its tail, one release and one drop per copy
   * - Every record in use with decrements held back, then ``dp_stop`` (64 and 8
       records)
     - Every packet waiting for a record abandoned, ``idle`` within 1,000 cycles
   * - qman takes no enqueue command, then ``dp_stop``
     - ``idle`` low for the first 256 cycles and high within 1,000, traffic resumes
       after ``dp_rst``
   * - Single-bit and double-bit upsets in record words
     - Corrected, or reported on ``rr_*`` with the record and chain left alone
   * - Record read after a poisoning decrement
     - ``rr_rsp_error`` set, record never freed
   * - Double-bit upset in a record free-list word (64 records)
     - ``fatal`` rises and no record behind the bad word is used
   * - Two beams and eight records
     - Same checks at the small build

Run them with ``python3 dv/run_tests.py --only enq_full --only enq_small_records
--only enq_small_size``.

Integrity
---------

The scrub access, which also sets the aged bit, the write-back of corrected words
and the quarantine of a queue whose record is uncorrectable are driven by the
integrity unit (see its design notes) through the record engine's scrub port.
