Queue manager
=============

The queue manager (``mtm_qman``) holds the 256 queues as linked lists of entries.
It owns the queue state RAM, one word per queue, and the entry RAM, one word per
entry, with the entry free list threaded through the entry RAM. Enqueues, pops,
host commands and flush removal share one command pipeline, which serves both RAMs.

The unit is split into four modules, one per file.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mtm_qman``
     - Ports, issue arbitration, the output FIFOs and the event register
   * - ``mtm_qman_engine``
     - Command pipeline, queue state RAM and its initialization, counter pulses
   * - ``mtm_qman_entries``
     - Entry RAM, its SECDED decoders, the entry free list and its return FIFO
   * - ``mtm_qman_flush``
     - Host sequencer, flush handshake, background removal and the resume hold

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

Both RAMs are built with the staged read of the RAM wrapper, which registers every
macro output before the bank mux. The entry macros give their data about 9 ns after
the clock at the slow corner, so no logic may follow them in the same cycle.

Command pipeline
----------------

A command issues on every other cycle at most. ``eq_ready`` and ``pop_ready`` are
the issue itself. A command reads its queue's state when it issues and writes it
back five cycles later, so reads fall on even cycles and writes on odd ones.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Issue, queue-state read, free entry taken for an enqueue
   * - 1
     - State word registered in the RAM wrapper, queue compared with the commands
       in stages 3 and 4, tail link of an enqueue encoded
   * - 2
     - Newest state merged in, command applied, entry write or entry read
   * - 3
     - Entry word registered in the RAM wrapper, packets and the low 14 bits of
       bytes updated
   * - 4
     - Carry added to the high bits of bytes, entry decoded into the new second,
       outputs pushed
   * - 5
     - Queue-state write, counter pulses

An enqueue to a queue with 0 or 1 copies fills the first or second fields and sends
``APPEND``. With 2 or more copies it writes the old tail's entry word, which is the
only entry access an enqueue needs. A pop sends the first copy on ``pc_*``, returns
its entry, promotes the second and, when a third copy exists, reads the second's
entry word to learn it. Its ``POP_DONE`` carries that third length. A pop of an
empty, flushed or quarantined queue gets ``POP_MISS``. Pops are answered in the
order they were taken.

All outputs of a command are pushed in stage 4, except a ``qe_*`` event that needs no
entry read (an ``APPEND``, a ``POP_MISS`` and a ``POP_DONE`` without a length), which
is pushed in stage 3. Commands issue at least two cycles apart, so the two stages never
push in the same cycle and the events leave in command order. Each output holds at
least four transfers. ``qe_*`` is driven from a register
with a six-entry FIFO behind it, and an event goes straight into the register when
the FIFO is empty, so it leaves one cycle after its push as from a plain FIFO.

Issue
-----

A pop takes the issue slot ahead of every other request, and ``eq_*``, the host
sequencer and flush removal share the rest round robin. Their turn goes in that
order and starts above the last of the three to issue, or at ``eq_*`` after a reset,
and a pop leaves it where it was. The scheduler needs the
answer to a pop within 8 cycles of its decision to keep a beam's next length known,
and a pop that finds room in the outputs issues in the first slot after
``pop_valid``. Pops come at most once per 6 cycles, so the other requesters keep two
slots of every three. A command that can push into an output issues only while that
output holds at most one transfer, or three on ``qe_*``, which leaves room for every
command in flight. The deeper event output keeps pops and arrivals issuing while the
scheduler's engine is busy for a few cycles, so that the scheduler learns of an
arrival before the decision that needs it.
This room is worked out one cycle ahead from the fill, the push and the take of
that cycle, and kept in a register per requester. The arbiter compares every
request with the requests ahead of it in turn, so a ready depends on the other
valid inputs through a few gates only.

Same-queue hazards
------------------

A command reads its state before the two commands ahead of it have written theirs.
In stage 2 it therefore takes the state of the command in stage 4 when that command
has the same queue, else the state written last when it belongs to the same queue,
else the RAM word. The queue compares are made in stage 1 and registered, so only
the state mux lies between the RAM word and the command. The stage 4 state already
holds the decoded new second and the whole byte count, so a pop may follow a pop of
the same queue two cycles later. The longest path through the unit's own logic runs
from the entry word's bank registers through the decoder and the merge into stage 3
and into the next entry address.

Packets and bytes are counted after the merge. Stage 3 adds or subtracts one packet
and the copy's length in the low half of the byte count, and stage 4 takes the carry
into the high half. No carry chain is then longer than a copy length.

Enqueues write an entry two cycles before any later command reads one, and the
free list only uses the entry RAM in cycles without a stage 2 command. The RAM
enable in stage 2 depends on the command and the packet count alone, not on the
queue's flags. An arrival dropped from a flagged queue therefore still writes the
tail's word, and a refused pop still reads the second's word. Both are harmless,
because a tail's word is only read after a later arrival has written it again,
and the refused pop never uses its data.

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
single entry straight into its 8-entry prefetch when there is room. A free-list
link read reaches the list three cycles after it was granted. With enqueues and
pops offered back to back, each is served every 4 cycles.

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

You read ``QUEUE_STATE`` by queue with the fields ``PACKETS``, ``BYTES`` and
``FLAGS``, and the answer comes from the merged state in stage 2. WRITE returns
BAD_FIELD because every field is read-only. FLUSH and RESUME take any field.

A datapath reset answers a command in progress with BUSY in the cycle after
``dp_rst``, whatever state the host sequencer is in, and the sequencer takes no
request in the cycle of ``dp_rst``, which would otherwise be lost. The soft reset
relies on this, because it does not wait for a pending command to this table. A
FLUSH can otherwise wait for ever: the scheduler acknowledges the block only when
the queue's pops are answered, and a pop waits for room in the copy output, which
the stopped reader no longer drains.

Pulses
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pulse
     - Sent for
   * - ``ev_valid``
     - Every copy linked into a queue (ENQ or ENQ_MARKED)
   * - ``qd_valid``
     - Every arrival dropped (reason flush or error) and every copy removed by a
       flush (reason flush), as a decrement for enq, which counts the drop
   * - ``entry_free``
     - Every popped or removed entry and every dropped arrival
   * - ``qf_valid``
     - Every change of a flush or quarantine flag

Errors
------

A single-bit error in an entry word is corrected. An uncorrectable word met by a
pop sets the queue's quarantine flag and reports it on ``qf_*``. The pop still sends
its copy, its event carries no length, and later pops of the queue get
``POP_MISS``. An uncorrectable word in the free list raises ``fatal``. The list then
gives up the entries it held and goes on with the entries returned after it (see the
allocator's design notes, which share the free-list engine).

Reset and initialization
------------------------

After ``rst_n`` or ``dp_rst`` every queue word is cleared, which takes 256 cycles,
and the free list threads all 16,384 entries, which takes as many cycles.
``init_done`` rises when both are done, and the host table answers BUSY until then.
The datapath is held in reset one cycle past ``dp_rst``, which the simulator's
checkers need.

Timing
------

Synthesis of the unit alone at the slow corner gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst setup slack at 96 MHz
     - 0.62 ns, from an 8,192 x 32 entry macro to its bank register
   * - Worst slack of a path through the unit's own logic
     - 1.27 ns, from the entry word's bank registers through the decoder and the
       merge into stage 3
   * - Flip-flops
     - 1,959
   * - Macros
     - 3 of 256 x 48 for queue state, and 4 of 4,096 x 8, 4 of 4,096 x 16 and 2 of
       8,192 x 32 for the entries

Checks
------

The bound checkers assert handshake stability on every port, no output overflow,
issue only on free slots and port-conflict-free RAM use, packet and byte counts
within their bounds, no arrival linked to a flagged queue, the two-entry event rule,
``fq_resume`` only after the last earlier event, and one host response per request.
They also check that the stage 1 compares pick the same state as compares made in
stage 2, and that stages 3 and 4 together change packets by one and bytes by the
copy's length. At a datapath reset they check that no host request is taken and
that an open one is answered BUSY in the next cycle.

The unit test checks every copy on ``pc_*`` and ``qd_*`` against a reference of the
queues in arrival order, and every pop's length against the length that a model of
the scheduler committed for it from the events. It runs random interleavings over
1, 4 and 64 queues with random back-pressure, flushes under traffic with a pop in
flight and an arrival during the handshake, RESUME while copies remain, pops of
empty queues, the host return codes and a datapath reset in traffic, at 16,384 and
at 32 entries. Three cases reset the datapath under a pending host command: a FLUSH
whose acknowledge waits for a pop that the full copy output holds back, a RESUME
whose events the scheduler does not take, and a READ offered from three cycles
before to two cycles after ``dp_rst``. Each command must get exactly one answer
(BUSY in the cycle after ``dp_rst`` for the first two), and initialization must
finish with every entry free. At the end of each case the free list must hold every
entry again. The rate cases require an enqueue and a pop at least every 5 cycles.

Not built yet
-------------

The scrub of the entry RAM, the counting of corrected errors and the quarantine
source other than a pop's entry read come with the integrity unit.
