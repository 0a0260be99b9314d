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
cycle, which takes 2,048 cycles. ``init_done`` joins ``STATUS.INIT_DONE``.

Event path
----------

Each source has its own FIFO. An event is turned into its row and a value (the
length, or the color of a drop) on entry, and sources that send only drops store no
length. No FIFO can refuse an event, so each is sized by a bound that the design
enforces, or its source waits for a slot before it starts the event.

.. list-table::
   :header-rows: 1
   :widths: 12 30 10 12 36

   * - Source
     - Events
     - Depth
     - Bits per entry
     - Bound
   * - intake
     - policed drops
     - 8
     - 14
     - At most one event in 6 cycles, shared with admit (packet start rule)
   * - admit
     - WRED, threshold, exhausted, flush and error drops
     - 8
     - 14
     - At most one event in 6 cycles, shared with intake (one copy decision per 6
       cycles)
   * - enq
     - flush and error drops of copies that qman dropped, error drops of
       abandoned copies
     - 16
     - 14
     - enq counts 16 slots and starts an event only with a free one
       (``enq_ev_free``)
   * - qman
     - ENQ and ENQ_MARKED of each copy linked
     - 16
     - 27
     - enq presents a new enqueue command only at 12 events or fewer
       (``qman_ev_room``). qman takes a command at most every other cycle and
       gives its event 5 cycles later, so at most 4 more events follow the level.
   * - deq
     - SENT, age and error drops
     - 16
     - 27
     - deq counts 16 slots and starts an event only with a free one
       (``deq_ev_free``)

An event is issued to both pipelines in every other cycle, so each RAM sees its
reads in even cycles and its writes in odd cycles. intake and admit are served
first, and enq, qman and deq share the remaining slots round robin.

The bound of intake and admit holds as follows. Issue stops only for a snapshot,
which starts when the intake and admit FIFOs hold at most one event each and stops
issue for at most 24 cycles, and for a buffer read, which takes a single slot. In 24 cycles intake and
admit add at most 5 events, so together they hold at most 7. Afterwards they are
served at one event in 2 cycles against at most one arrival in 6, so the backlog
only falls.

The other three sources share at least two issue slots in every 6 cycles round
robin, so each is served at least once in 9 cycles, and an event waits at most 16
turns behind the others of its FIFO. With a snapshot's stop of 24 cycles that is
below 170 cycles, inside the 256 cycles that the specification allows between an
event and its count.

A slot returns to enq or deq one cycle after its event leaves the FIFO, on a pulse
from a flop. ``qman_ev_room`` is also a flop, set from the FIFO count of the cycle
before. enq and deq keep their counts through a soft reset, as the FIFOs do, so an
event in a FIFO at ``dp_rst`` still holds its slot until it is counted.

The bound checker asserts that no source ever finds its FIFO full. The deq unit
test ``deq_event_burst`` releases 400 copies of one beat at once after a long output
stall with the event FIFO drained slowly, and the unit testbenches of enq and deq
fail the run if their model of the FIFO would overflow. The statistics unit test
drives enq and deq at one event per cycle within their slots and qman's commands
through a model that takes them late, and checks every counter.

Soft reset
----------

A soft reset does not touch the unit, so the counters, the buffers and the events
in the FIFOs are kept. The specification counts every event of a copy whose outcome
was settled before the queues are cleared. The sources meet it as follows:

* deq raises no event for the copy cut short by ``dp_stop`` and starts no copy and
  drops none while ``dp_stop`` is high. Its ``idle`` rises only after the last close
  has raised its event.
* enq keeps ``idle`` low while a decrement from qman waits on ``qd_*`` or is in its
  pipeline, and for 7 cycles after its last enqueue command, which covers qman's
  answer to a refused command. The controller pulses ``dp_rst`` only with ``idle``
  high, so every copy that qman removed or refused by then has its drop in the enq
  FIFO.
* qman's ENQ events are raised as the copy is linked, and every command is linked
  or refused before enq raises ``idle``.

Only a flush still removing copies when ``dp_rst`` comes loses the removals that
qman makes in the last cycles before it, and the specification leaves that split
free. enq then drops the slot it had promised to such a decrement, so no slot is
lost.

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

A SNAPSHOT or SNAPSHOT_CLEAR command waits until the intake and admit FIFOs hold at
most one event each, which keeps them within their depth while issue stops. It does
not wait for the other FIFOs, whose sources can keep them full for as long as their
traffic lasts and which cannot overflow. It then stops issuing events, waits for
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
   * - ``enq_ev_free``, ``deq_ev_free``
     - One cycle for each event taken from the enq or deq FIFO, which frees a slot
   * - ``qman_ev_room``
     - High while the qman FIFO holds 12 events or fewer
   * - ``host_req_*``, ``host_rsp_*``
     - Indirect table access from ctrl (owner bit 5)
   * - ``snapshot_done``
     - One cycle when a snapshot is complete, to ``irq_event``
   * - ``init_done``
     - The counters have been cleared after ``rst_n``
