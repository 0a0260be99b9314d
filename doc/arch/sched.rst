Scheduler
=========

The scheduler (``mtm_sched``) decides which queue gives up its head copy next and
sends that choice to the queue manager as a pop. Within a beam, class 0 is served
before class 1, and both before the DRR classes 2 to 7, which share the beam by
deficit round robin over an ActiveList. Beams with something to send take turns
round robin. The scheduler owns the scheduler queue RAM and serves it with one
engine.

Lengths and the current queue
-----------------------------

The scheduler never reads the queue manager's state. It keeps, for every queue, a
list of at most two packet lengths, built from the ``qe_*`` events as the interface
chapter describes, and a count of pops still waiting for their answer. Both counts
are 2-bit flops, and their sum never exceeds 2.

Each beam has one current queue. Its head length, next length, ActiveList link and,
for a DRR queue, its deficit and quantum are held in flops, so that a decision reads
and writes flops only. Every other queue keeps these fields in its RAM word. When the beam
moves to another queue, the engine writes the old current queue back and loads the
new one. An event for a current queue updates the flops, and an event for any other
queue writes its RAM word.

Decisions
---------

A beam is eligible when all of these hold:

* its current queue has a known head length and is not blocked by a flush,
* no engine operation for the beam is pending or in flight,
* its registered ``xoff`` bit is clear,
* its unfinished bytes plus the head length are at most 9,216,
* its shaper bit is set (tied high until the shaper exists).

A round-robin arbiter over the eligible beams, registered one cycle earlier, grants
one beam, and the decision commits in the next cycle if the beam is still eligible.
The 9,216-byte test is registered too, and a beam whose head length has just been
written waits one cycle for it. A commit pushes the pop
into a two-entry FIFO toward ``pop_*``, records the queue and length in an
eight-entry FIFO of pops awaiting their answer, adds the length to the beam's
committed and unfinished bytes, and shifts the current list. The next grant comes
no earlier than five cycles after a commit, so decisions are at least 6 cycles
apart. The engine starts no operation in a commit cycle.

A DRR queue's quantum joins its deficit at the first pop of its turn, so the deficit
that the host reads is always the one that decisions have left. For a DRR queue the
commit takes the length from the deficit and compares the next length, when it is
known, with what is left. If it does not fit, the commit
marks the beam for the engine, which ends the turn. The queue manager answers pops
in pop order, so every ``POP_DONE`` and ``POP_MISS`` is matched against the head of
the waiting FIFO. A ``POP_MISS`` returns that pop's length to the beam's committed
and unfinished bytes and clears the queue's list.

A strict class or a DRR turn keeps the beam while it has a known length or a pop
in flight. When its list is empty and a pop is still unanswered, the beam waits
for the answer rather than serve a lower class, because the answer may carry the
next length.

Engine
------

The engine takes one operation a cycle, round robin among four requesters:
``qe_*`` events, the flush handshake, evaluation of a marked beam, and host
commands. An operation uses the RAM at most once, except that a join or a turn end
adds a link write in the following cycle, in which no other operation starts. A
load reads the RAM, registers the raw word in the next cycle and applies it one
cycle later, and the beam stays ineligible and closed to other operations until
then.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Operation
     - RAM access
     - Effect
   * - Event with a length
     - None for the current queue, else one masked write
     - Appends the length. A DRR queue not on its list joins the tail with deficit 0.
   * - Join behind a tail
     - One link write, next cycle
     - ``link[tail] = queue``
   * - Event without a length
     - None
     - Answers a pop. A drained queue marks its beam.
   * - Evaluation, switch
     - One write (save) or one read (load)
     - Moves the beam to the class that should send
   * - Evaluation, remove
     - One read (load of the next head)
     - Takes an emptied or blocked head off the list
   * - Evaluation, turn end
     - Two writes (state, then link)
     - Moves the head to the tail keeping its deficit
   * - Evaluation, restart
     - None
     - Spends the quantum and starts the next turn when the head is alone on the list
   * - Host command
     - One read or one write
     - ``SCHED_QUEUE`` access

Evaluation marks stay set until the beam needs no further step, so a beam whose
head does not fit its deficit goes through its failed turns in engine operations
and never in decision slots. For a beam served by one queue of 64-byte packets, the
continuing turn needs no engine operation at all.

Engine accesses per 64-byte packet
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - RAM accesses
   * - Deep queue, turn continues
     - 0 for the current queue, 1 (append of the new next length) for another
   * - Queue that empties every packet
     - Up to 3 (append, join link, load of the next head)
   * - Turn ends at every packet
     - 3 to 4 (append, two turn-end writes, load)

Scheduler queue word
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - quantum
     - DRR quantum in bytes, reset 1,500
   * - 32:16
     - deficit
     - Saved deficit of a DRR queue that is not current
   * - 46:33
     - head
     - Head length of a queue that is not current
   * - 60:47
     - next
     - Next length of a queue that is not current
   * - 63:61
     - link
     - Class of the next queue on the beam's ActiveList

The word is 61 + ``CLASS_W`` bits wide, so the link field shrinks at small sizes.
The deficit of a queue off the list is stale in RAM, and the host reads 0 for it.

State in flops
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Per queue
     - List count, pops in flight, on-list bit, blocked bit
   * - Per beam
     - Current queue (valid, class, head, next, link, deficit, quantum), turn started,
       list head and tail, evaluation mark, held mark, registered ``xoff``,
       unfinished and committed bytes

The on-list bit is kept apart from the list count, so a queue that empties or is
blocked stays linked until it reaches the head, and an arrival to a queue still on
the list only appends its length.

DRR rule
--------

The rule is the one of the interface chapter, and the DRR state of a beam changes
only as its decisions would change it. A queue's turn starts at its first pop. A
queue preempted by a strict class is saved with its deficit and resumes the same
turn. A turn ends when the head length exceeds the deficit, either at the commit
that left too little or when the next length arrives, and the queue then moves to
the tail. An emptied queue leaves the list from the head with a deficit of 0, which
the RAM word takes when the queue joins again.

While a beam's ``xoff`` bit is set, a head that fails at the start of its turn and
a flushed head stay where they are, because only a later decision would take those
steps. A turn ended by a pop and a queue emptied by its last pop are settled at
once, as part of that pop.

Flush handshake
---------------

``fq_block`` sets the queue's blocked bit and marks its beam. From then on no
decision chooses the queue, and ``fq_ack`` is sent once the queue has no pop in
flight. One handshake is open at a time. ``fq_resume`` clears the blocked bit and
the queue's list, and drops the queue from its beam's current slot.

Beam bytes
----------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Event
     - Committed bytes
     - Unfinished bytes
   * - Commit of length L
     - + L
     - + L
   * - ``POP_MISS`` for a pop of length L
     - - L
     - - L
   * - ``ob_*`` beat
     -
     - - ``ob_bytes``
   * - ``sc_*`` close
     - - ``sc_length``
     - - (``sc_length`` - ``sc_sent``)

Host table
----------

``SCHED_QUEUE`` is indexed by queue. A read of ``DEFICIT`` returns the deficit that
the last decision left for a DRR queue on its list, and 0 otherwise. A new quantum
applies from the queue's next turn. Writes to ``DEFICIT`` and to
unknown fields return BAD_FIELD, operations other than READ and WRITE return
BAD_OP, and every command returns BUSY during initialization.

Reset and initialization
------------------------

After ``rst_n`` the engine writes all 256 words with a quantum of 1,500 and raises
``init_done`` 256 cycles later. After ``dp_rst`` it writes every field except the
quantum, and all flops and FIFOs of the datapath are cleared. The FIFOs are held
in reset one cycle past ``dp_rst``, which the simulator's checkers need.

Checks
------

The bound checker asserts handshake stability on every port, no overflow or
underflow of the two FIFOs, answers in pop order, at most two lengths and pops per
queue, deficits within [0, quantum + 9,216) at every commit and turn start, beam
byte counts that never go negative, and, every cycle, that walking each ActiveList
from its head reaches every queue marked on it exactly once and ends at the tail.

The unit test drives ``qe_*`` from a model of the queue manager, answers pops after
a delay, and drains copies through a model of the reader. Its results at seed 1:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Result
   * - Worked example, quantum 500, 200 then 750 bytes
     - Deficit 300 after the first turn, the 750 bytes sent in the second
   * - Preloaded beams, strict and DRR classes, 1 to 9,216 bytes
     - Send order equals an independent DRR model
   * - Quanta 1,500, 3,000 and 4,500, 64 to 1,500 bytes
     - Byte shares within 0.2% of the quantum ratios
   * - 9,216 bytes behind a quantum of 500, beside 120 packets of 100 bytes
     - Sent after 18 failed turns and 90 other packets, 8.3 cycles a decision
   * - Turn ending at every pop
     - 8.9 cycles a decision for the beam
   * - One class 0 queue, 64 bytes
     - 6.0 cycles a pop
   * - One DRR queue, 64 bytes, quantum 1,500
     - 6.0 cycles a pop
   * - 48 queues over 16 beams, 64 bytes
     - 6.0 cycles a pop

Strict priority, ``xoff``, the 9,216-byte rule and blocked queues are checked at
every decision against what the scheduler had been told by then.

Not built yet
-------------

The shaper's per-beam eligibility joins the decision at ``shaper_ok``, which is
tied high. Beam-level weighted DRR, quarantine skipping (a quarantined queue is
now answered with ``POP_MISS``) and the queue rate buckets come with the shaper.
The scheduler holds about 5,000 flops, above its rough allotment of 4,000, mostly
in the per-beam current queue.
