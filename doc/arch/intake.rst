Packet intake
=============

The intake (``mtm_intake``) takes packets from ``s_axis``, checks their metadata
at the first beat and writes every beat of a good packet into a 64-beat input
buffer. The header of the packet leaves on ``hdr_*`` as soon as the first beat has
been checked, so admit can decide packet n+1 while the beats of packet n are still
draining. Beats leave in order on ``ib_*`` at one per cycle.

Pipeline
--------

An accepted beat is first registered with the TUSER fields it needs. In the next
cycle the checks run on the registered beat, and the beat is written to the buffer
unless its packet is being dropped. A read pointer drains the buffer into a
three-entry output FIFO, which drives ``ib_*``. A read is issued only when the FIFO
has room for it counting the read already in flight, so the buffer output never
needs a stall and ``ib_ready`` reaches no RAM pin.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Cycle
   * - First beat accepted on ``s_axis``
     - t
   * - ``meta_error`` pulse for a bad packet
     - t + 2
   * - Header on ``hdr_*`` at the earliest
     - t + 3
   * - Beat on ``ib_*`` at the earliest
     - t + 4

``ib_valid`` stays high while any beat accepted four or more cycles earlier is
still buffered, so the only gaps on ``ib_*`` are gaps in the input. The testbench
checks that rule on every cycle.

Input buffer word
-----------------

The buffer is one ``mtm_ram_2p`` of 64 words of 146 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 127:0
     - data
     - TDATA of the beat
   * - 143:128
     - keep
     - TKEEP of the beat, as received
   * - 144
     - last
     - TLAST
   * - 145
     - len_error
     - Set on the last beat of a packet whose length or TKEEP failed (see below)

Flow control
------------

``s_axis_tready`` depends only on registers and on ``accept_enable``, never on
``s_axis_tvalid``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Beat
     - ``s_axis_tready`` is high when
   * - First beat of a packet
     - ``accept_enable`` is high, the buffer has a free slot, the header FIFO has
       room and at least 6 cycles have passed since the last packet start
   * - Later beat
     - The buffer has a free slot
   * - Later beat of a packet cut by ``dp_rst``
     - ``accept_enable`` is high (the beat is dropped)

A slot is reserved when the beat is accepted and freed when it is read or dropped,
so the registered beat can always be written. Every packet start counts against the
6-cycle spacing, including packets that fail their checks.

Because ``accept_enable`` gates only packet starts, a packet that has started is
taken to its end while a soft reset waits, which is what makes intake stop at a
packet boundary.

Length and TKEEP faults
-----------------------

A metadata error found at the first beat drops the packet whole: no header, no
buffer write and one ``meta_error`` pulse. Faults found later cannot undo the beats
already written. Intake then counts down the TUSER length by 16 bytes a beat and
compares the remainder with the TKEEP count of the last beat. ``ib_len_error`` is set
on the last beat when the two differ, or when any later beat had a TKEEP that was
not contiguous from lane 0 or not all ones before the last beat. Such a packet
still produces its header and all of its beats, and enq abandons it.

Both TKEEP checks are made without an adder. A contiguous TKEEP has no lane set
above a clear lane, and its count matches the remainder exactly when it equals the
mask of the lanes below the remainder. A TKEEP that is not contiguous is already an
error, so the mask compare only has to be right for contiguous ones.

Soft reset
----------

``dp_rst`` empties the buffer, the output FIFO and the header path. If the source
is inside a packet at that moment, the rest of that packet is accepted and dropped
up to its TLAST, so that its later beats are never taken for a new packet. Those
beats wait for ``accept_enable`` like a packet start, so nothing is accepted while
the datapath initializes.

Not built yet
-------------

The header path has a pass-through register where the RFC 2698 policer will sit.
It takes one header at a time from a 4-entry header FIFO, which is the stage that
will hold a header for its 6-cycle policer slot without touching the beat path.
Until the policer exists, ``hdr_policed`` is 0 and ``hdr_color`` is the TUSER color.
The policer index and police enable are carried but not used. A multicast header
carries its group on to admission, which reads the group's beams, and its beam field
is not compared with its queue.
