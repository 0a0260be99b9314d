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
   * - Header on ``hdr_*`` at the earliest, police enable clear
     - t + 2
   * - Header on ``hdr_*`` at the earliest, police enable set
     - t + 10 to t + 12, by the phase of the policer slot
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

Header queue
------------

A header that passed its checks is pushed into a 4-entry header queue
(``mtm_intake_policer``) with a 14-bit arrival stamp from a free-running cycle
counter. Each entry has a valid, an issued and a done bit. A header whose police
enable is clear is done at once. Any other header is done when the policer has
decided its color, which replaces the TUSER color in the entry, and whether it is to
be dropped. ``hdr_*`` shows the oldest entry once it is done, so headers leave in
arrival order. A policer pointer walks the queue in order, skips entries that are
already done and issues the others to the policer engine. In a full queue of held
headers the pointer comes round to an entry that is issued but not yet done, and it
waits there until that entry is done. Issuing it again would charge the packet twice,
and could refill its policer from a stamp older than a sweep that ran in between.
``hdr_policed`` marks a red packet of a policer set to drop red, and admit drops it
with reason policed. A multicast header carries its group on to admission, which
reads the group's beams, and its beam field is not compared with its queue.
Intake raises the statistics event of the drop (``ev_*``) one cycle after such a
header leaves.

Policer engine
--------------

The 512 policers sit in one single-port RAM of 200-bit words, which the wrapper maps
onto three 512x64 macros and one 512x8 macro.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 43:0
     - tc
     - Committed bucket, bytes with 20 fraction bits
   * - 87:44
     - tp
     - Peak bucket
   * - 101:88
     - time
     - Stamp of the last update
   * - 125:102, 149:126
     - cir, pir
     - Rates, 4.20 bytes per clock
   * - 173:150, 197:174
     - cbs, pbs
     - Depths in bytes
   * - 199:198
     - mode
     - Bit 0 color-aware, bit 1 drop red

The engine runs slots of 3 cycles and starts at most one operation per slot. An
operation reads its word in the slot's first cycle and writes the buckets and the time
back (and, for a host write, the one field) in the third cycle of the slot after next.
The RAM sees a read and a write in every slot, and three operations are in flight at
once.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - c
     - Read the word
   * - c + 1
     - Register the word as the RAM gives it
   * - c + 2
     - Subtract the time of the last update from the operation stamp, and take the
       buckets to refill
   * - c + 3
     - Multiply the elapsed time by each rate in eight parts, each of 7 time bits by
       6 rate bits
   * - c + 4
     - Add the parts into the 20 fraction bits of the product with their carries, its
       whole part, and its whole part less the packet length. Subtract the packet
       length from each depth.
   * - c + 5
     - Add the product to each bucket, the fraction and the whole part apart
   * - c + 6
     - Add the carry of the fraction to the whole part and to its difference with the
       length, and compare the whole part with the depth
   * - c + 7
     - Cap at the depth, choose the color and charge, and mark the header done
   * - c + 8
     - Write the buckets and the time

Every step holds at most one carry chain of about 25 bits, because the synthesis of
the full top gives longer chains too little time. The depth and the length have no
fraction bits, so the caps and the tests use the whole part of a bucket alone.

The next two operations read their words before this one writes. An operation on the
same policer as one of the two before it therefore takes that operation's time at
c + 2 instead of the time in its word. It takes the buckets of the operation two
slots earlier from the result registers at c + 2, and those of the operation just
before straight from that operation's decision at c + 4. A host write that is still
in flight on the same policer replaces its field as the word is registered. This
bypass is what lets back-to-back packets to one policer see each other's charges. An
operation three slots later reads the written word.

Slots go to a waiting packet first. When no header is waiting for the policer, a
slot goes to the host or to the idle sweep, which take turns when both want it. The
sweep refreshes policer after policer with the current time. An operation other than
a packet is never started while a header waits for the policer, so its time is never
later than the stamp of a packet still to come, and the elapsed time of every
operation is zero or more. Packets start at most once in 6 cycles on ``s_axis``, so
at least every fourth slot goes to the sweep, which therefore visits every policer
within 512 x 12 = 6,144 cycles. The 14-bit time field wraps after 16,384 cycles, so
no elapsed time ever wraps, and the checker asserts that it stays below 8,192. The
refill arithmetic is exact, so the sweep never changes a color.

Host requests are decoded when taken, run as an operation of their own and are
answered in the write cycle. ``TC`` and ``TP`` read the buckets as that operation
refilled them. Before the engine has initialized every word (512 cycles after
``rst_n``), requests are answered with BUSY and packet starts wait. ``dp_rst``
clears the header queue, and an operation already started for a packet then
finishes as a refresh, without charging.

``make synth TOP=mtm_intake`` counts 2,322 flip-flops for the whole intake. The
policer holds about 1,400 of them, mostly the word as read (200), the eight parts of
each product (208), the later refill stages and the result buckets (88). The layout
estimate meets 96 MHz with 1.61 ns to spare, and with ideal wires the intake meets it
with 1.42 ns.
