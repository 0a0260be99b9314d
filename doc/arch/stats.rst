Statistics
==========

The statistics unit (``mtm_stats``) keeps the 26 counters of every queue and every
beam in single-port SRAM. It takes one event bus from each of intake, admit, enq,
qman and deq, turns each event into an update of one row of counters, and applies
the update to the queue's row and to the beam's row in two pipelines that run in
step. Snapshots and buffer reads come from the host through the indirect tables
``STATS_QUEUE`` and ``STATS_BEAM``.

Counter rows
------------

Each entry (queue or beam) has nine rows of three 64-bit counters, so that an event
changes exactly one row and costs one read-modify-write.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Row
     - Lanes 0, 1, 2
     - Events
   * - 0
     - ``ENQ_PKTS``, ``ENQ_BYTES``, ``MARKED``
     - ENQ and ENQ_MARKED
   * - 1
     - ``SENT_PKTS``, ``SENT_BYTES``, unused
     - SENT
   * - 2 + r
     - ``DROP[r]`` green, yellow, red
     - DROP with reason ``r`` (0 to 6)

Rows 0 to 7 of an entry sit in one RAM at address ``{row, entry}`` and row 8 (flush
drops) in a second RAM at address ``entry``, because 9 rows per entry would
otherwise round every column up to the next macro depth. The beam pipeline's second
RAM also holds the two snapshot buffers, 16 rows each from address 32. Writes are
always whole rows, so the wrapper may use macros without bit masks.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - RAM
     - Words
     - Macros (``make synth TOP=mtm_stats``)
   * - Queue rows 0 to 7
     - 2,048 × 192
     - 3 × RM_IHPSG13_1P_2048x64
   * - Queue row 8
     - 256 × 192
     - 3 × RM_IHPSG13_1P_256x64
   * - Beam rows 0 to 7
     - 256 × 192
     - 3 × RM_IHPSG13_1P_256x64
   * - Beam row 8 and buffers
     - 64 × 192
     - 3 × RM_IHPSG13_1P_64x64

The counters and both buffers are cleared after ``rst_n``, one word of every RAM per
cycle, which takes 2,048 cycles. ``init_done`` joins ``STATUS.INIT_DONE``. A soft
reset does not touch the unit.

Event path
----------

Each source has its own FIFO. An event is turned into its row and a value (the
length, or the color of a drop) on entry, and sources that send only drops store no
length.

.. list-table::
   :header-rows: 1
   :widths: 14 36 16 14 20

   * - Source
     - Events
     - Peak rate
     - Depth
     - Bits per entry
   * - intake
     - policed drops
     - 1 in 6 cycles
     - 8
     - 14
   * - admit
     - WRED, threshold, exhausted, flush and error drops
     - 1 in 6 cycles
     - 8
     - 14
   * - enq
     - flush and error drops of copies that qman dropped, error drops of
       abandoned copies
     - 1 in 2 cycles
     - 16
     - 14
   * - qman
     - ENQ and ENQ_MARKED of each copy linked
     - 1 in 2 cycles
     - 16
     - 27
   * - deq
     - SENT, age and error drops
     - 1 in 2 cycles
     - 16
     - 27

An event is issued to both pipelines in every other cycle, so each RAM sees its
reads in even cycles and its writes in odd cycles. intake and admit are served
first, because the packet start rule keeps them together to one event in 6 cycles,
and enq, qman and deq share the remaining slots round robin.

Over the long run the block makes at most one entry-side event per copy admitted
(one in 6 cycles) and one exit-side event per record decrement (one in 5 cycles), or
0.37 events per cycle against the 0.5 that the pipelines take. The FIFOs hold the
bursts above that rate and the stall of a snapshot. The unit testbench drives every
source at its peak rate within a budget of 2 events per 5 cycles with bursts of 8,
takes snapshots with clear throughout, and the fullest FIFO reached 9 of 16 (seeds 1 and 4). The
bound checker asserts that no source ever finds its FIFO full.

A source that breaks these rates for long, for example deq closing a burst of
copies of 16 bytes or less at one per cycle after the output has been stalled, can
fill its FIFO. The checker then fails the run.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - t
     - Issue: read the row in both RAMs. Note whether the op two cycles ahead, which
       has not written yet, has the same row and entry.
   * - t + 1
     - Register the word read. Find the step of each lane from the row and value.
   * - t + 2
     - Add the step to the low 16 bits of each lane, and find each upper 16-bit piece
       plus one and whether it is all ones. A same-row op takes the previous op's sum
       instead of the word read, which merges the two updates.
   * - t + 3
     - Pick each upper piece by the carry that reaches it and write the row.

No carry runs further than 16 bits in one cycle. ``make synth TOP=mtm_stats``
gives 2,662 flops and a worst slack of 0.11 ns with ideal wires and 0.21 ns in the
layout estimate.

Snapshots and reads
-------------------

A SNAPSHOT or SNAPSHOT_CLEAR command waits until every event FIFO holds at most one
event, which bounds the backlog left behind. It then stops issuing events, waits for
the pipelines to empty, and steps through the nine rows of its entry in two cycles
each: read the row, clear it (SNAPSHOT_CLEAR only), and write the word read into the
table's buffer two cycles after the read. Row 8 goes first, because it shares the
beam pipeline's second RAM with the buffers. The command then answers OK and pulses
``snapshot_done``, which sets ``IRQ_STATUS`` bit 10. Events stop for at most 24
cycles.

The instant of the snapshot is the cycle when issue stops. Events issued before it
are in the copy, events still in the FIFOs count afterwards, and a clear writes 0 to
rows that no later event has touched yet, so no event is lost or counted twice.

A READ takes one issue slot to read the buffer row of its field. It takes a slot
that no event wants, or any slot after it has waited 31 cycles, so that host reads
cannot eat into the event rate.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Port
     - Meaning
   * - ``*_ev_valid``, ``_kind``, ``_reason``, ``_queue``, ``_color``, ``_length``
     - Event buses of intake, admit, enq, qman and deq, with no ready
   * - ``host_req_*``, ``host_rsp_*``
     - Indirect table access from ctrl (owner bit 5)
   * - ``snapshot_done``
     - One cycle when a snapshot is complete, to ``irq_event``
   * - ``init_done``
     - The counters have been cleared after ``rst_n``
