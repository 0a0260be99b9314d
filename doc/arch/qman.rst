Queue manager
=============

The queue manager (``mtm_qman``) holds the 256 queues as linked lists of entries.
It owns the queue state RAM, one word per queue, and the entry RAM, one word per
entry, with the entry free list threaded through the entry RAM. Enqueues, pops,
host commands and flush removal share one command pipeline, which serves both RAMs.

Queue state
-----------

A queue's word holds its first two entries with their records and lengths, so a pop
is answered from one queue-state read, and the entry read that it needs only fetches
the entry that becomes the new second.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - first entry
     - Entry at the head
   * - 27:14
     - first record
     - Record of the head copy
   * - 41:28
     - first length
     - Length of the head copy
   * - 55:42
     - second entry
     - Entry behind the head
   * - 69:56
     - second record
     - Record of the second copy
   * - 83:70
     - second length
     - Length of the second copy
   * - 97:84
     - tail
     - Last entry of the list
   * - 112:98
     - packets
     - Copies in the queue
   * - 140:113
     - bytes
     - Bytes of those copies
   * - 141
     - flush
     - Flush flag
   * - 142
     - quarantine
     - Quarantine flag

The word is 143 bits at full size, and every field follows ``ENT_W`` and ``REC_W``
at smaller sizes. The first and second fields are valid when ``packets`` is at
least 1 and 2.

Entry word
----------

The layout is the one of ``mtm_defs.vh``: next entry in 13:0, its length in 27:14
and its record in 41:28, with 7 SECDED check bits in 48:42. An entry word describes
the entry that follows it in its queue. A free entry holds its free-list link in
the next field and zeros elsewhere.

Command pipeline
----------------

A command issues on every other cycle at most. The issue slot is shared round robin
among ``eq_*``, ``pop_*``, the host sequencer and flush removal, and ``eq_ready``
and ``pop_ready`` are the issue itself. A command reads its queue's state when it
issues and writes it back five cycles later, so reads fall on even cycles and writes
on odd ones.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Queue-state read, free entry taken for an enqueue
   * - 1
     - Raw state registered
   * - 2
     - Newest state merged in, command applied, entry write or entry read
   * - 3
     - Entry word registered, byte count updated
   * - 4
     - Entry decoded into the new second, outputs pushed, pulses registered
   * - 5
     - Queue-state write

An enqueue to a queue with 0 or 1 copies fills the first or second fields and sends
``APPEND``. With 2 or more copies it writes the old tail's entry word, which is the
only entry access an enqueue needs. A pop sends the first copy on ``pc_*``, returns
its entry, promotes the second and, when a third copy exists, reads the second's
entry word to learn it. Its ``POP_DONE`` carries that third length. A pop of an
empty, flushed or quarantined queue gets ``POP_MISS``. Pops are answered in the
order they were taken.

All outputs of a command are pushed in stage 4, so ``qe_*`` events leave in command
order. Each output FIFO holds four transfers, and a command that can push into a
FIFO issues only while that FIFO holds at most one, which leaves room for every
command in flight.

Same-queue hazards
------------------

A command reads its state before the two commands ahead of it have written theirs.
In stage 2 it therefore takes the state of the command in stage 4 when that command
has the same queue, else the state written last when it belongs to the same queue,
else the RAM word. The stage 4 state already holds the decoded new second, so a pop
may follow a pop of the same queue two cycles later. This path runs from the
registered entry word through the decoder into the next entry address. The byte
count is added in stage 3, so that no adder follows the merge.

Enqueues write an entry two cycles before any later command reads one, and the
free list only uses the entry RAM in cycles without a stage 2 command.

Engine accesses per 64-byte packet
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - RAM
     - Accesses
   * - Queue state
     - 4 (read and write for the enqueue and for the pop)
   * - Entry
     - 2 (tail write, pop read), and none for the free list in steady state

A popped entry goes back through a four-entry FIFO into the free list, which puts a
single entry straight into its 8-entry prefetch when there is room. With enqueues
and pops offered back to back, each is served every 4 cycles.

Flush and resume
----------------

A host FLUSH waits until the removal of any other flushed queue has finished, sends
``fq_block`` and waits for ``fq_ack``. It then issues a command that sets the flush
flag, reports it on ``qf_*`` and returns OK. From then on the removal engine issues
a remove command for the queue in its turn of the issue slot. Each one takes the
head like a pop, but sends it on ``qd_*`` as a flush drop with an ``entry_free``
pulse and no event. An arrival to a queue whose flush or quarantine flag is set is
dropped the same way with its own record, and its new entry goes back to the free
list.

A RESUME issues alone: no command issues after it until it has finished. It returns
BUSY while the queue still holds copies and OK with no other effect when the flag is
not set. Otherwise it clears the flag, reports it on ``qf_*``, waits until every
earlier event has left ``qe_*``, sends ``fq_resume`` and then returns OK. The
scheduler thus clears its list of the queue before it sees any later arrival.

Host table
----------

``QUEUE_STATE`` is indexed by queue and answers READ of ``PACKETS``, ``BYTES`` and
``FLAGS`` from the merged state in stage 2. WRITE returns BAD_FIELD because every
field is read-only. FLUSH and RESUME take any field. A datapath reset answers a
command in progress with BUSY.

Pulses
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pulse
     - Sent for
   * - ``count_valid``
     - Every copy linked into a queue
   * - ``drop_valid``
     - Every arrival dropped (reason flush or error) and every copy removed by a
       flush (reason flush)
   * - ``entry_free``
     - Every popped or removed entry and every dropped arrival
   * - ``qf_valid``
     - Every change of a flush or quarantine flag

Errors
------

A single-bit error in an entry word is corrected. An uncorrectable word met by a
pop sets the queue's quarantine flag and reports it on ``qf_*``. The pop still sends
its copy, its event carries no length, and later pops of the queue get
``POP_MISS``. An uncorrectable word in the free list raises ``fatal``.

Reset and initialization
------------------------

After ``rst_n`` or ``dp_rst`` every queue word is cleared, which takes 256 cycles,
and the free list threads all 16,384 entries, which takes as many cycles.
``init_done`` rises when both are done, and the host table answers BUSY until then.
The datapath is held in reset one cycle past ``dp_rst``, which the simulator's
checkers need.

Checks
------

The bound checker asserts handshake stability on every port, no output FIFO
overflow, issue only on free slots and port-conflict-free RAM use, packet and byte
counts within their bounds, no arrival linked to a flagged queue, the two-entry
event rule, ``fq_resume`` only after the last earlier event, and one host response
per request.

The unit test checks every copy on ``pc_*`` and ``qd_*`` against a reference of the
queues in arrival order, and every pop's length against the length that a model of
the scheduler committed for it from the events. It runs random interleavings over
1, 4 and 64 queues with random back-pressure, flushes under traffic with a pop in
flight and an arrival during the handshake, RESUME while copies remain, pops of
empty queues, the host return codes and a datapath reset in traffic, at 16,384 and
at 32 entries. At the end of each case the free list must hold every entry again.

Not built yet
-------------

The scrub of the entry RAM, the counting of corrected errors and the quarantine
source other than a pop's entry read come with the integrity unit.
