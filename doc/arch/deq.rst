Reader
======

The reader (``mtm_deq``) turns popped copies into packets on ``m_axis``. It reads
each copy's record, reads the copy's buffers from the packet memory in bursts of up
to 16 beats, parks the data in a 4 KB staging RAM and sends it out. Everything
moves in pop order: record reads, read bursts, read data, output packets, copy
closes and record decrements. A copy is held in a 32-slot copy ring from the moment
its record arrives until both its output and its record decrement are done.

``mtm_deq`` holds the record reads, the copy ring, the burst tracker, the read data
side and the staging RAM. Two sub-modules do the rest. ``mtm_deq_reader`` walks the
chain of the current copy, issues the AR and link reads and keeps the staging room.
``mtm_deq_output`` sends the copy at the output pointer and raises the copy events.

Pipeline
--------

A popped copy passes these stages:

1. ``pc_*`` is taken into a register that issues the record read on ``rr_*``, and
   the copy waits in a 4-entry FIFO for its record. It enters the FIFO one cycle
   after it was taken, with its length less one, so that no later stage subtracts.
   At most one copy is taken every two cycles.
2. The record response is registered, the age check is made on it, and the result
   (head buffer, color and kind) goes into a second 4-entry FIFO. Both FIFOs hold at
   most four copies between them, so a response always finds room.
3. The chain walker takes the next copy into a free ring slot. It issues one AR per
   buffer and fetches the next buffer's link on ``nb_*`` as soon as the current
   buffer is known, one link ahead. A burst is issued only when the staging RAM has
   room reserved for all its beats and the burst tracker has a free entry.
4. The burst tracker (32 entries) holds every issued burst until its last beat
   arrives. R beats are written into the staging RAM in arrival order.
5. The output engine reads the staging RAM one beat per cycle and sends the copy at
   the ring's output pointer. The staging read data drives ``m_axis_tdata``
   directly, and TKEEP, TLAST, TDEST and TUSER come from a register loaded in the
   same cycle as the read.
6. The record decrement (``dd_*``) of a copy is sent once its last read beat has
   arrived, in ring order.

While ``AGE_LIMIT`` is not zero, a copy is dropped for age when its aged bit is set
or ``(time_now - arrival_time) mod 1024 >= AGE_LIMIT``. An ``AGE_LIMIT`` of zero
turns both tests off, so a record that the scrub marked aged earlier is sent.
Such a copy and a copy whose record read failed (``rr_rsp_error``) issue no burst.
They take a ring slot and a marker entry in the tracker so that their close and
decrement keep their place in the order.

Copy ring
---------

Each slot holds the fields below. The walker fills a slot when it takes a copy, and
the read side and the walker set the status bits later. Three pointers run behind
the write pointer: the read pointer (copies whose read beats have all arrived), the
decrement pointer and the output pointer. A slot is reused only after the output
and decrement pointers have both passed it.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - record
     - 14
     - Record index, for the decrement
   * - queue
     - 8
     - Queue of the copy. The beam is ``queue[7:3]``.
   * - color
     - 2
     - Color for TUSER
   * - length - 1
     - 14
     - Bits 13:4 give the last beat index, bits 3:0 the last beat's lanes
   * - kind
     - 2
     - 0 send, 1 age drop, 2 record error
   * - tail
     - 15
     - Last buffer read
   * - tail valid
     - 1
     - Set when the walker issued the burst of the last buffer, or the copy has a
       single buffer
   * - poison
     - 1
     - Set for a record error or a link error
   * - aborted
     - 1
     - Set by the read side on a read error or a link error
   * - stage end
     - 9
     - Staging write pointer when the copy was aborted

Tracker entry
-------------

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 6
     - marker
     - No burst. The entry only ends the copy on the read side.
   * - 5
     - abort
     - The walker stopped at a bad link. Set with the marker.
   * - 4:1
     - beats - 1
     - Length of the burst
   * - 0
     - last
     - Last entry of the copy

Staging RAM
-----------

The staging RAM is ``mtm_ram_2p`` with 256 words of 128 bits, so synthesis maps it
onto four 256 x 32 two-port macros. A word is one beat of packet data, with byte 0
in bits 7:0. The write and read pointers are 9 bits wide, the top bit telling a
full RAM from an empty one. Room is counted in free beats. A burst reserves its
beats when its AR is loaded, which needs only a compare of the free count with the
burst length. A beat returns its room one cycle after the output reads or skips it,
or after the read side discards it, because the returns are registered first.

Engine use per copy
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Resource
     - Use per copy of ``n`` buffers and ``b`` beats
   * - Record engine
     - One read and one decrement
   * - Link RAM (through alloc)
     - ``n - 1`` reads
   * - AR channel
     - ``n`` bursts
   * - Staging RAM
     - ``b`` writes and ``b`` reads, one port each
   * - Ring and tracker
     - One slot, ``n`` entries (one marker for a copy without bursts)

A 64-byte copy needs one take cycle and one AR cycle, so the walker keeps up with a
copy every two cycles.

Errors and stop
---------------

A read beat with any response other than OKAY aborts its copy. The beat and every
later beat of the copy are discarded as they arrive, and the staging write pointer
at that moment is kept as the copy's stage end. When the output reaches an aborted
copy that has already sent a beat, it skips to the stage end and sends one more
beat with TLAST, TUSER error set and TKEEP all ones (TDATA is undefined). If the
copy has sent nothing, it sends nothing. Either way the copy closes on ``sc_*`` with
a drop event of reason error. Its decrement still waits for the last read beat, and
carries ``dd_poison`` low.

An ``nb_rsp_error`` stops the walker for that copy. Bursts already issued still
complete, a marker with the abort bit closes the copy on the read side, and the
decrement carries ``dd_poison`` high and no tail. An ``rr_rsp_error`` gives the
same decrement without any burst.

While ``dp_stop`` is high the reader takes no copy, issues no AR and no link read,
and starts no packet. A packet already on ``m_axis`` ends with one error beat, and
that copy is counted neither as sent nor as dropped. R beats are still accepted.
``idle`` rises once nothing is outstanding on AR, R, ``rr_*`` and ``nb_*`` and
``m_axis`` is quiet.

Copy events
-----------

``ob_*`` fires for every beat that leaves ``m_axis``. Its byte count is 16, or the
lanes of the last beat. The error beat of an aborted copy counts the bytes of the
beat it stands in for, so ``sc_sent`` is the sum of the copy's ``ob_bytes`` and
never exceeds ``sc_length``. Closes come in pop order, one per cycle at most, with
the statistics event on ``ev_*`` in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Copy
     - ``sc_sent``
     - Counted as
     - ``dd_poison``
   * - Sent whole
     - length
     - sent
     - 0
   * - Dropped for age
     - 0
     - drop age
     - 0
   * - Record error
     - 0
     - drop error
     - 1
   * - Read error (SLVERR)
     - bytes sent
     - drop error
     - 0
   * - Link error
     - bytes sent
     - drop error
     - 1
   * - Cut by ``dp_stop``
     - bytes sent
     - neither
     - 0

Charge and event slots
----------------------

The shaper keeps each close with bytes in one of its 8 charge slots, and the
statistics unit keeps each event of the reader in a 16-entry FIFO. Neither can
refuse an entry, so the output engine reserves both before it starts.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Count
     - Starts at
     - Changes
   * - Free charge slots
     - 8 after ``rst_n`` and ``dp_rst``
     - Less one at the first beat of a copy, plus ``ch_free_count`` every cycle
   * - Free event slots
     - 16 after ``rst_n`` only
     - Less one at the first beat of a copy and at a close without a beat, plus one
       for each ``ev_free`` pulse and for a copy cut by ``dp_stop``

The first beat of a copy is sent only while both counts are above zero, and a copy
that closes without a beat (age, record error, or a read error before its first
beat) waits for an event slot. A copy that has started always finishes, because it
needs no further slot. A copy cut by ``dp_stop`` raises no event, so it gives its
event slot back at the cut. The statistics unit keeps its FIFOs through a soft
reset, which is why ``dp_rst`` leaves the event count alone. ``idle`` is high only
with no copy started, so no slot is held at ``dp_rst``.

At 64 bytes the reader needs an event slot every 6 cycles, and a slot comes back
within about 8 cycles of its event, so the counts never limit the line rate. After
a long output stall, copies of one beat leave at the rate at which the statistics
unit takes their events. ``deq_event_burst`` holds the output for 4,000 cycles
behind 400 copies of 1 to 16 bytes and then releases it, with the event FIFO and
the charge slots drained slowly, and checks that neither overflows.

Hazards
-------

The staging RAM returns X in simulation for a read of the word being written. The
output reads only words below the write pointer, and the room count stops the
write pointer a full RAM ahead of the read pointer, so the two never meet.

A response on ``rr_*`` or ``nb_*`` is taken only while the reader has a request
outstanding, so a late answer after ``dp_rst`` is dropped. ``idle`` waits for both
to be answered, so in a soft reset none is late.

The two record FIFOs are popped during ``dp_rst`` as well as cleared, so that the
FIFO checker sees entries leave instead of vanishing under a stalled output.

Measured rate
-------------

With the memory answering 96 cycles after AR, one stalled beat in every ten and
TREADY high, the unit test gives the rates below. The limit is the memory at 1.1
cycles per beat. At 64 bytes every one of the 32 tracker entries is in use.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Packet size
     - Gb/s
     - Mpps
     - Bursts in flight
   * - 64
     - 11.17
     - 21.8
     - 32
   * - 128
     - 11.17
     - 10.9
     - 32
   * - 129
     - 10.01
     - 9.70
     - 29
   * - 9,216
     - 11.17
     - 0.15
     - 16
