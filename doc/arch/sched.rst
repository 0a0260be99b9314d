Scheduler
=========

The scheduler (``mtm_sched``) decides which queue gives up its head copy next and
sends that choice to the queue manager as a pop and to the shaper as a decision
(``dc_*``). Within a beam, class 0 is served before class 1, and both before the DRR
classes 2 to 7, which share the beam by deficit round robin over an ActiveList.
Across beams, the beams under their CIR are served round robin first, and then the
beams under their PIR share the rest by weighted DRR. The scheduler owns the
scheduler queue RAM and serves it with one engine.

The unit is split into six modules, one per file.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mtm_sched``
     - Ports, the pop and outstanding FIFOs, the FIFO reset hold
   * - ``mtm_sched_beam``
     - Eligibility, the CIR and PIR tiers, the beam deficits and weights, the
       three-stage decision, the decision gap, ``xoff`` and the unfinished bytes
   * - ``mtm_sched_engine``
     - Request arbitration, the evaluation pick, the operation decode, the flush
       acknowledge, the host decode and the committed quantum change of a current
       queue
   * - ``mtm_sched_state``
     - Per-queue and per-beam registers, and the decode of an event for every queue
       and beam
   * - ``mtm_sched_store``
     - Scheduler queue RAM, its initialization, the queued write-back, link and bank
       copy writes, the read pipeline, the load, the bank select and its copy sweep,
       and the host response
   * - ``mtm_sched_arb``
     - Round-robin arbiter that keeps the number of the next requester in turn and
       marks the requests above the winner in log steps

Lengths and the current queue
-----------------------------

The scheduler never reads the queue manager's state. It keeps, for every queue, a
list of at most two packet lengths, built from the ``qe_*`` events as the interface
chapter describes, and a count of pops still waiting for their answer. Their sum
never exceeds 2, so both are kept in one 3-bit tally per queue. The tally holds the
length count and the low bit of the pop count, and a length count of 3 stands for two
pops with no length.

Each beam has one current queue. Its head length, next length, ActiveList link and,
for a DRR queue, its spendable amount and quantum are held in flops, so that a
decision reads and writes flops only. The spendable amount is the deficit plus the
quantum of a turn that has not popped yet. Every other queue keeps these fields in
its RAM word, with the plain deficit. When the beam moves to another queue, the
engine loads the new one and writes the old one back. An event for a current queue
updates the flops, and an event for any other queue writes its RAM word.

Decisions
---------

A beam is eligible when all of these hold:

* its current queue has a known head length, is not blocked by a flush or a
  quarantine, and its ``sh_queue_ok`` bit is set,
* it is not marked for the engine, is not waiting for a class change
  (``misplaced``) and has no read in flight,
* its registered ``xoff`` bit is clear and ``sh_link_ok`` is set,
* its unfinished bytes plus the head length are at most 9,216.

The eligibility vector is registered. A decision then takes three cycles, which keeps the wide beam multiplexers out of the paths that end in the
commit.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - Grant
     - The CIR tier (eligible beams with ``sh_cir_ok``) is granted round robin. When
       it is empty, the PIR tier (eligible beams with ``sh_pir_ok``) is searched
       from the current PIR beam upward for a beam whose head fits its beam deficit,
       with the weight added when its turn has not started, and waits when it meets
       a settling beam that cannot send first. When none fits and the current beam's started turn
       ended in that search, the current beam is taken with a new turn if its head
       fits then. The beam, the tier and the beams passed over are registered, and
       these registers hold until the commit.
   * - Capture
     - The granted beam's class, head, next length, list counts, spendable amount
       and beam deficit are registered, with the head already taken off both
       deficits. The capture goes on only if the beam's eligibility registered in
       the grant cycle holds and, for a PIR decision, the head still fits the beam
       deficit.
   * - Commit
     - The pop is made if the eligibility registered in the capture cycle holds, the
       ``xoff`` bit is still clear and no engine operation touched the beam in the
       capture cycle. An answer that only brings the current queue's next length
       does not count as a touch, and is patched into the captured counts. Neither
       does an event at another queue of the beam, an arrival at a higher strict
       class included, unless it is a ``POP_MISS`` or an answer that empties a
       strict class. A queue that joins the list in the capture cycle clears the
       captured test of a queue alone on its list.

An event at another queue of the granted beam in the grant cycle is let through as
well. When it marks the beam or makes it misplaced, as an arrival at a higher strict
class does, the eligibility that the capture cycle registers for the granted beam
leaves out the mark and the class test, and the evaluation that the arrival forces
waits through the capture cycle, so the decision commits before the beam moves. The
grant was a valid strict-priority decision for its cycle, and the arriving class
takes the beam at its next decision. An arrival at a higher strict class taken in the
cycle before the grant is not covered, because the forced evaluation then runs in the
grant cycle. The capture finds the beam ineligible, and the grant is made again two
cycles later.

A commit pushes the pop into a two-entry FIFO toward ``pop_*``, records the length in
a four-entry FIFO of pops awaiting their answer, drives ``dc_*`` in the
same cycle, adds the length to the beam's unfinished bytes, takes it from the
spendable amount of a DRR queue and, for a PIR decision, from the beam deficit, and
shifts the current list. The next grant comes no earlier than the fourth cycle after
a commit, so decisions are at least 6 cycles apart. In a commit cycle the engine
takes only a ``qe_*`` event of another beam, and none while the banks are copied. A
PIR search that finds no beam that fits takes a decision slot too:
it ends the turns of the beams it passed over and adds their weights, and sends
nothing.

A load registers the eligibility of the beam it applies twice: in its second cycle
from the queue it reads and the head on the RAM's output, without the head's tests
against 9,216 bytes and the deficit, so that the beam can be granted in the cycle that
the load applies, and again in its third cycle from the loaded word with every test,
which the capture checks.

The queue manager answers pops in pop order, so every ``POP_DONE`` and ``POP_MISS``
answers the pop at the head of the outstanding FIFO, and the answer's own queue is
the queue of that pop. A ``POP_MISS`` returns the length at the head of the FIFO to
the unfinished bytes of the answer's beam and clears the queue's list. Four entries
cover answers up to 18 cycles after their decisions, two more than the service
bound allows. When the FIFO is full, grants wait.

A strict class keeps the beam while it has a known length or two pops in flight. With
an empty list and two pops unanswered, the beam waits for the older answer rather than
serve a lower class, because that answer may carry the next length. With one pop
unanswered the class counts as empty, because the answer to the pop of its last known
packet never carries a length. The commit of that packet therefore marks the beam and
forces its evaluation, which moves it to the class that should send in time for the
next grant, and an arrival at the strict class later takes the beam back. A DRR queue
that starts the list of a beam on a strict class leaves the beam unmarked, because
the strict class keeps its packet and a strict class that is empty makes the beam
misplaced, so the PIR tier does not wait for an evaluation that changes nothing. A
strict class whose ``sh_queue_ok`` bit is clear is passed over. Each beam compares the class
that should send with its current class every cycle, and a beam whose class is wrong
(``misplaced``) is ineligible and asks the engine for an evaluation, which is how a
strict class that gains or loses its tokens takes or leaves the beam.

Beam weighted DRR
-----------------

Each beam keeps a 17-bit deficit and a turn flag, and the tier keeps the number of
the current beam (``pir_beam_reg``), set from the beam of every PIR commit and
decoded into the mask of the beams from it upward.
The hardware follows the rule of the interface chapter as written. A search reads
the registered eligibility with the shaper's tier bits, so a beam held by ``xoff``, a
bucket or the 9,216-byte rule is never looked at, and its deficit, its turn flag and
the mask stay as they were.

A beam is backlogged while one of its queues has a pop in flight, or is neither
blocked nor quarantined and has a known length. Only a beam that is not backlogged
drops its deficit and turn, so a beam whose last known packet has just been popped
keeps its deficit until the answer shows the queue empty. This holds for a queue that
a flush has just blocked as well.

A backlogged beam is settling when nothing outside the scheduler holds it and its
candidate is not final. That is the case while its current queue has two pops in
flight and no known length, because the older answer can bring the next length, and
while its current DRR queue has one pop in flight and no length, because the answer
moves the beam to its next queue. A strict class in the second case has moved the
beam at its commit already. It is also the
case while the beam is marked for the engine, while it is parked and its hold has
lifted (the cycles after its ``xoff`` bit falls, until its evaluation), while a strict
class is about to change, and while a read is in flight for the beam, a bank copy
read of a written beam included (see Parameter banks). A host or bank copy read counts
as done in its last cycle, because the registered eligibility is read only after it.
A beam none of whose queues has a known length or two pops in flight never
settles, because the answers to the pops of its last known packets carry no length.
Such a beam leaves the ring at its last answer unless a packet arrives first, so it is
treated like a beam held outside the tier and keeps its deficit and turn flag. An event
at such a beam, or at a beam that is not backlogged, sets the beam's arrival bit
(``arriving_reg``). While the bit is set and the beam is marked, misplaced or has a read
in flight, the beam does not settle, so the PIR tier passes over it during the
evaluation and the read rather than waiting for its candidate. The beam settles again
from the cycle of the store's early read, because the candidate registered there can be
an interim queue of a DRR walk, which must make the grant wait rather than be passed
over. The bit clears when the load of the beam applies, when the engine has settled the
beam without a load, and when the event leaves the beam with no known length. The
engine's restart of a DRR queue alone on
its list adds one quantum per evaluation, so a queue whose quantum is far below its
head (1,500 against 4,000 bytes, for example) needs several evaluations before its
head fits, and in the rule the queue has that head as its candidate all the while.
The settling vector is registered beside the eligibility, and the search
stops at the first beam from the mask upward that can send or is settling. A settling
beam at that place makes the grant wait unless its registered candidate can send, so
the beams behind it are not passed over and the order is the one a replay gives. That
candidate can be an interim queue of a DRR walk, registered from the store's early
read, and the capture cancels the grant when the load marks the beam again. A load
that registers the beam eligible clears its settling bit in the same cycle, so a final
candidate that does not fit is passed over without a wait. A changed weight leaves the
registered fit of a new turn a cycle old, and a quantum change of the bank copy marks
the beam only as the grants resume, so both make the beam settle at once. A decision
whose passed-over beam gets a changed weight between the search and the commit is
cancelled and made again, because the commit would add the new weight to a turn that
the search tested with the old one. So is a decision whose search passed over a beam
that an arrival at a higher strict class marked in the cycle before the grant or in
the grant cycle, when the arriving packet fits the test that the search made, because
the registers that the search read did not show the arrival yet. The CIR tier never
waits.

A PIR search that chooses no beam ends the turns it passed over, adds the weights of
the turns it started, and sends nothing. The current beam's failed second look is a
turn that started, so its weight is added as well. When the current beam's started turn ended
in that search, the current beam is taken with a new turn in the same search if its
head fits then, so a beam alone in the tier never loses a slot at the end of its
turn.

Waits are rare at full rate because the queue manager answers pops first. With the
commit in cycle 0, an answer taken in cycle 8 updates the tally in cycle 9, which the
grant of cycle 10 reads through the registered eligibility, and that grant is the
earliest that can need the length (two decisions after the commit, with one length
already known). In ``top_shape_mpps`` 2,969 of 2,999 answers are taken in cycle 7 and
23 in cycle 10. When the copy output of the queue manager is full, the answers come
later, but then the output sets the pace and a wait costs no bandwidth.

The grant tests each head against the beam deficit plus a weight registered one cycle
earlier, and the capture adds the weight of its own cycle. When the bank copy cuts
the weight in between, the capture finds the head longer than the new sum, and it
then cancels the decision like a failed eligibility, and the grant is made again with
the new weight. Without that test the 17-bit deficit would wrap. Grants are not held
around weight writes, because the copy writes every beam's weight and the holds
would cost the 16 Mpps rate during the copy.

The 9,216-byte test is made on the head and the unfinished bytes in the same cycle as
the rest of the eligibility, so a head that an answer has just written costs no cycle. A DRR queue alone on its list whose turn ends at a commit or
at the answer that brings its next length starts its next turn at once when that
length fits the new quantum, as the engine's restart evaluation would, so the beam
keeps its next slot. A load applies three cycles after the commit that caused it, in
time for the next grant.

DRR turns
---------

The rule is the one of the interface chapter, and the DRR state of a beam changes
only as its decisions would change it. A queue's turn starts at its first pop. A
queue preempted by a strict class is saved with its deficit and resumes the same
turn.

A turn ends in the slot that sends its last packet, and the next slot already sends
from the next queue. The length that follows the packet sent is compared with what
is left of the spendable amount as soon as it is known:

* at the commit, when the queue's list holds two lengths,
* at the event that brings it, when the answer to an earlier pop arrives later.

An emptied queue is removed at the same points. A DRR queue counts as empty when its
list holds no length and at most one pop is unanswered, because the answer to the pop
of the last known packet never carries a length. A later arrival then joins the tail
with a deficit of 0.

At the event, the state and the engine settle the turn in the same cycle: the engine
reads the next queue's word, writes the old queue back in the next cycle, and links it
behind the old tail in the cycle after. At the commit, the commit forces an
evaluation of the beam in the next free engine cycle, which does the same. In both
cases the load applies three cycles after the commit, in time for the beam's next
decision slot. A load that meets the link write of its own queue takes the new link.

A queue whose head does not fit its spendable amount at the start of its turn goes
through its failed turns in engine operations and never in decision slots. While a
beam's ``xoff`` bit is set, or its current DRR queue has no rate tokens, a head that
fails at the start of its turn and a flushed head stay where they are, because only a
later decision would take those steps. A
turn ended by a pop and a queue emptied by its last pop are settled at once.

Engine
------

The engine takes one operation a cycle. A forced evaluation goes first, and the
others take turns round robin among five requesters: ``qe_*`` events, the flush
handshake, evaluation of a marked or misplaced beam, host commands and the bank copy
sweep. The sweep asks only in cycles that decisions leave free (see Parameter banks),
or once a step has waited 15 cycles. A granted request whose
beam has a read in flight loses its turn. The engine waits while the write-back or
the link write of an earlier operation holds the RAM and while a quantum change is
being applied, and in a commit cycle it takes only an event of another beam. In the
capture cycle it holds an event at the granted beam's current queue, other than one
that only brings the next length or a ``POP_MISS``, until the decision has committed,
because the event would cancel the decision and changes nothing that it reads. It
holds a forced evaluation of the granted beam there too when an arrival at another
of its queues forced it in the grant cycle, and it then takes no other operation.

Besides a commit that ends a turn or empties a queue, a strict class included, an
arrival at a beam with no current queue or at a strict class above the current one,
and the older of two answers that leaves a beam's current strict class with no length
force an evaluation of the beam in the next free
engine cycle. The beam's next queue is then
loaded without waiting for the pick. An event forces nothing while another forced
evaluation is pending or the banks are copied, and its beam then waits for the pick.

Every queue and every beam works out what the current event would do to it from its
own registers, and the engine takes the decisions of the event's beam from these
vectors. The evaluation pick is registered, and the arbiter sees the marks of the
previous cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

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
     - Answers a pop
   * - Turn end or removal at an event
     - One read, then for a turn end a write-back and a link write
     - Loads the next queue of the list
   * - Evaluation, switch
     - One read, then a write-back of the current queue
     - Moves the beam to the class that should send
   * - Evaluation, remove
     - One read
     - Takes an emptied or blocked head off the list and loads the next one
   * - Evaluation, turn end
     - One read, a write-back and a link write
     - Moves the head to the tail keeping its deficit, and loads the next one
   * - Evaluation, restart
     - None
     - Spends the quantum and starts the next turn when the head is alone on the list
   * - Host command
     - One read or one write, none for a beam deficit
     - ``SCHED_QUEUE`` and ``SCHED_BEAM`` access
   * - Sweep step
     - One read, then a masked write of the shadow fields
     - Copies the active bank of one word into its shadow bank

An event for a current queue reads the next queue's word whether or not it ends the
turn, which keeps the length test off the RAM pins. Only a load enters the read
pipeline. A load reads the RAM, registers the raw word in the next cycle and applies
it one cycle later, and the beam stays ineligible and closed to other operations
until then.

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
     - Up to 4 (append, load, write-back, link)

Scheduler queue word
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - quantum 0
     - DRR quantum of bank 0 in bytes, reset 1,500
   * - 31:16
     - quantum 1
     - DRR quantum of bank 1 in bytes, reset 1,500
   * - 48:32
     - deficit
     - Saved deficit of a DRR queue that is not current. In the word of class 0 it
       holds bank 0 of the beam weight, and in the word of class 1 bank 1 (reset
       1,500), because strict classes have no deficit.
   * - 62:49
     - head
     - Head length of a queue that is not current
   * - 76:63
     - next
     - Next length of a queue that is not current
   * - 79:77
     - link
     - Class of the next queue on the beam's ActiveList

The word is 77 + ``CLASS_W`` bits wide, so the link field shrinks at small sizes.
The deficit of a queue off the list is stale in RAM, and the host reads 0 for it.

State in flops
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Per queue
     - Tally of the list count and the pops in flight, on-list bit, blocked bit,
       quarantined bit
   * - Per beam
     - Current queue (valid, class, head, next, link, spendable amount, quantum),
       turn started, list head and tail, evaluation mark, held mark, registered
       ``xoff``, ``sh_cir_ok`` and ``sh_pir_ok``, unfinished bytes, active weight,
       beam deficit and beam turn flag, registered eligibility, settling bit and
       deficit tests, written bit of the parameter banks

The on-list bit is kept apart from the list count, so a queue that is blocked stays
linked until it reaches the head, and an arrival to a queue still on the list only
appends its length.

Both banks of the weights and the quanta live in the scheduler queue RAM, and the
active weight of every beam and the quantum of every current DRR queue are copied
into flops. Neither copy can move into the RAM. A PIR search that passes over
several beams adds each one's weight in the same decision slot and registers the
fit of every beam's head against its deficit plus weight in every cycle. The
quantum is added at a commit or an answer that restarts a queue alone on its list,
in the cycle that the restart is decided, and a read of the RAM there would cost
the beam its next slot.

Flush handshake and quarantine
------------------------------

``fq_block`` sets the queue's blocked bit and marks its beam. From then on no
decision chooses the queue, and ``fq_ack`` is sent once the queue has no pop in
flight. One handshake is open at a time. ``fq_resume`` clears the blocked bit and
the queue's list, and drops the queue from its beam's current slot.

``qq_valid`` sets the queue's quarantined and blocked bits and marks its beam, in any
cycle and alongside any other update. A RESUME leaves the blocked bit of a
quarantined queue set, so the queue is never chosen again until ``dp_rst``.

Unfinished bytes
----------------

Each change is registered with its beam number, which is decoded at the adders. The
count is 14 bits wide, because it never exceeds 9,216. The committed bytes of each beam
are kept by the shaper.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Unfinished bytes
   * - Commit of length L
     - + L
   * - ``POP_MISS`` for a pop of length L
     - - L
   * - ``ob_*`` beat
     - - ``ob_bytes``
   * - ``sc_*`` close
     - - (``sc_length`` - ``sc_sent``)

Parameter banks
---------------

The store keeps the bank select. ``commit_pulse`` flips it when no copy is running,
and from the next cycle ``shadow_busy`` is high until the sweep has visited every
word: it reads the word, and writes the active quantum into the shadow quantum field
and, in the class word of the shadow weight bank, the active weight that it read one
step earlier from the class word of the active bank. The sweep visits the two class
words of a beam in that order. Loads read the quantum of the active bank from the
moment of the flip.

The store also keeps a written bit per beam, which a host WRITE of the beam's
``WEIGHT`` or of the ``QUANTUM`` of one of its queues sets. A WRITE taken in the
commit cycle goes to the bank that the commit makes active and sets its bit as well,
and from the next cycle writes return BUSY, so the bits that a commit finds are those
of its copy. They are cleared as the copy ends. The two banks of a beam whose bit is
clear have been equal since the copy before, so the flip leaves its weight and quanta
as they were. Its copy reads refresh no register and leave its ``busy`` bit low, so
they neither make the beam settle nor keep the engine off it, and only the write-back
of the words remains.

The copy reads of a written beam refresh its registers. The read of a current DRR
queue whose active quantum differs from the beam's quantum register refreshes that
register and, when the queue's turn has not popped, changes its spendable amount by
the difference of the two quanta through the three staged cycles of the engine, which
hold the grants and mark the beam. The store takes the register's value in stage B of
the read and compares it in stage C, so a quantum written with its old value costs no
cycle. The read of the active weight word refreshes the beam's weight register, and
only a changed weight makes the beam settle or cancels a decision.

A sweep read goes in the commit cycle of a decision, for any beam but the committing
one (compared a cycle early, from a register), or in a cycle in which no other
request waits, for a beam with nothing to send. It never goes in a capture cycle or
while a forced evaluation is pending. A sweep write goes in any cycle in which the
RAM is free. A step that has waited 15 cycles takes the engine and the port as any
requester does, which bounds the copy. A copy read of a written beam closes the beam
for two cycles, so no decision sees it half copied. The copy takes about 1,030 cycles
with no traffic and about 1,650 with a decision every 6 cycles.

Host table
----------

``SCHED_QUEUE`` is indexed by queue and ``SCHED_BEAM`` by beam. A WRITE of
``QUANTUM`` or ``WEIGHT`` writes the shadow bank, and returns BUSY without writing
while the sweep runs. A READ of either returns the shadow bank. A read of
``SCHED_QUEUE.DEFICIT`` returns the deficit that the last decision left for a DRR
queue on its list, and 0 otherwise. A read of ``SCHED_BEAM.DEFICIT`` is answered from
the beam's register in the cycle after the command. Writes to either ``DEFICIT`` and
to unknown fields return BAD_FIELD, operations other than READ and WRITE return
BAD_OP, and every command returns BUSY during initialization.

Reset and initialization
------------------------

After ``rst_n`` the engine writes all 256 words with both quanta and, in the words of
classes 0 and 1, both weights at 1,500, and raises ``init_done`` 256 cycles later.
After ``dp_rst`` it writes every field except the quanta and weights, and all flops
and FIFOs of the datapath are cleared. The bank select, the sweep and the weight
registers are kept. The FIFOs are held in reset one cycle past ``dp_rst``, which the
simulator's checkers need.

Timing
------

Synthesis of the unit alone (``make synth TOP=mtm_sched``, at 04e5c0a) at the slow
corner gives these figures. The ideal-wire slack uses an ideal clock and wires estimated by
fan-out, and the unit's inputs arrive 0.3 of the period late.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst slack, ideal clock and fan-out wires
     - +0.81 ns, from a beam's ``quantum_reg`` through the restart at an answer to its
       ``spendable_reg``
   * - Worst slack of the layout estimate
     - +1.38 ns
   * - Flip-flops
     - 6,578
   * - Macros
     - 2 for the scheduler queue RAM

The same synthesis at 42d8537 counted 6,829 flip-flops, with +0.64 ns and +1.35 ns.
The 251 flip-flops saved at 04e5c0a come from the outstanding FIFO, which keeps
only the lengths and four entries instead of eight, from the grant registers, which
now hold the beams passed over and serve the commit without a copy in the capture
cycle, and from the two round-robin arbiters and the current PIR beam, which keep a
beam number in place of a 32-bit mask.

With the beam fixes, the same synthesis at ac2ae4b counts 6,514 flip-flops, with
+0.69 ns with ideal wires and +1.45 ns in the layout estimate. The worst ideal-wire
path now runs from ``pir_beam_reg`` through the PIR search to ``grant_skipped_reg``.
The 64 flip-flops fewer are the on-list bits of the class 0 and class 1 queues, which
are never set and which synthesis now removes.

The full top synthesized at 9d97b64 (``make synth``, 29,384 flip-flops, +1.27 ns in
the layout estimate) misses with ideal wires by 1.11 ns, and its worst paths are in
the scheduler, although the unit alone meets the clock.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Path in the full top, ideal wires
     - Slack
   * - ``pir_beam_reg`` through the decode of the current-beam mask and the PIR
       search to ``grant_beam_reg``
     - -1.11 ns
   * - ``beat_beam_reg`` through the decode of the beam to ``unfinished_reg``
     - -1.05 ns
   * - The evaluation arbiter's pointer through its mask to ``eval_beam_reg``
     - -1.02 ns

The synthesis of the full top at 89499d5, whose scheduler and shaper differ from
9d97b64 in a comment only, gives the same 29,384 flip-flops and +1.31 ns in the
layout estimate, and misses with ideal wires by 1.40 ns from ``pir_beam_reg``
through the decode and the search to ``grant_skipped_reg``. The first and third
paths of the table and this one start at a beam number that is decoded into a mask
in front of the search or the arbiter. The registered mask that the number replaced
kept the decode off the path, at a cost of 27 more flip-flops each.

The unit laid out alone from that synthesis (``make pnr TOP=mtm_sched`` with
``NUM_CORES=2`` and ``SETUP_SLACK_MARGIN=0.4``, at 04e5c0a, in 780 s) meets both
corners.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells after layout
     - 102,948
   * - Setup slack, slow corner
     - +0.32 ns, from the ``qe_queue`` input to ``u_beam.patch_valid_reg``
   * - Hold slack, fast corner
     - +0.16 ns
   * - Nets not routed
     - 0 of 103,353
   * - Router DRC errors
     - 0
   * - Routed netlist equal to the RTL
     - proved from reset in 616 s (``make equiv-routed TOP=mtm_sched``)

With the config's setup margin of 0.2 ns the same netlist missed setup by 0.09 ns
on the same path (hold +0.15 ns, 0 of 103,802 nets unrouted, no DRC error, 928 s).
That path starts at an input that is timed 0.3 of the period late, and the hold
repair put 1.8 ns of delay cells in front of the register for the 0.1 ns minimum
input delay. With the margin of 0.4 ns the path meets by 0.32 ns. In the full top
the same input comes from the queue manager's event FIFO.

At b4bcc8d, with the bank copy in free RAM cycles and the settling rules of the
beam order, ``make signoff-units`` laid the unit out with the config's margin of
0.2 ns. Synthesis alone gives 6,583 flip-flops, +0.52 ns with ideal wires and
+1.28 ns in the layout estimate. The layout has 104,915 cells, meets setup by
0.26 ns at the slow corner (from ``u_state.cur_class_reg`` to
``u_beam.eligible_reg``) and hold by 0.12 ns at the fast corner, routes all
105,384 nets with no DRC error and no antenna net, and its routed netlist was
proved equal from reset in 44 s.

At 8ff151e, with the decisions that arrivals at other queues of the granted beam
leave standing, synthesis alone gives 6,680 flip-flops, +1.03 ns in the layout
estimate and -0.09 ns with ideal wires, from ``pir_beam_reg`` through the decode and
the PIR search to ``grant_skipped_reg``. The event-side terms of the beam level select
by the event's own beam rather than the engine's operation beam, so the path from the
event decode to ``mark_last_reg`` no longer runs through the engine arbitration.

The decision path that missed the clock before (the granted beam through the 32-beam
multiplexers into the next evaluation) now ends in the capture registers. The PIR
search reads the registered eligibility and tier bits and marks the first stop in
log steps. The beams it passed over are those from the current beam up to the
first stop, so the grant takes them from the marks of the search itself. They were
worked out again in the capture cycle before, from the registered stop, and the full
top synthesis at 42d8537 built that second pass as a ripple chain that missed the
clock by 1.12 ns with ideal wires.

Checks
------

The bound checker asserts handshake stability on every port, no overflow or
underflow of the two FIFOs, answers in pop order, at most two lengths and pops per
queue, deficits within [0, quantum + 9,216) at every commit and load, a beam deficit
that only grows to less than its weight plus 9,216 and stays below that bound at every
capture and commit, no decision of a quarantined
queue, a ``dc_*`` pulse exactly at each commit, unfinished bytes within 9,216,
decisions at least 6 cycles apart, no engine access while a queued RAM write is
pending and none in a commit cycle but an event of another beam outside a bank copy,
no commit after an evaluation of its beam in the capture cycle, beam deficits and turn
flags that change only in a decision slot or when the beam leaves the beam ActiveList, a PIR search that passes
over beams of the tier only and never a settling beam, a second look only for the
current beam with a started turn, and, every cycle, that walking each ActiveList from its
head reaches every queue marked on it exactly once and ends at the tail. A second
checker follows the lengths that the scheduler knows and asserts the service bound of
the interface specification for every class 0 queue in the CIR tier.

The deficit bounds take the quantum or weight that the turn in progress started
with, and the larger of that and the current value, because a turn keeps what it
started with when a commit cuts it. The checker samples the value while the turn has
not started and holds it for the rest of the turn.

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
     - Sent after 18 failed turns and 90 other packets, 7.1 cycles a decision
   * - Turn ending at every pop
     - 6.0 cycles a decision for the beam
   * - Three queues, quantum 1,500, 64 bytes, answers after 2 and 5 cycles
     - 6.0 cycles a decision across the turn changes
   * - One class 0 queue, 64 bytes
     - 6.0 cycles a pop
   * - One DRR queue, 64 bytes, quantum 1,500
     - 6.0 cycles a pop
   * - 48 queues over 16 beams, 64 bytes
     - 6.0 cycles a pop
   * - Quantum raised from 500 to 1,000 before the turn pops, two 400-byte packets
     - Both sent in one turn, before the other queue
   * - Quantum cut from 1,500 to 500 before the turn pops, a 1,000-byte head
     - The turn fails, the other queue sends first
   * - Commit with a class 2 turn waiting at every beam, first with every quantum as
       it is, then with one quantum changed
     - Grants held 0 cycles in the first copy and 3 in the second
   * - One 64-byte packet every 6 cycles to each beam in turn, a commit with nothing
       written
     - No decision more than 6 cycles after the one before it in the copy, and none
       later after its arrival than before the commit (8 cycles)
   * - Weight 64 at every beam with a backlog of 64-byte packets, one weight raised
       to 192 and committed
     - Three packets of the raised beam in each round after the copy
   * - Four beams with a backlog of 64-byte packets in class 2, round robin, and a
       class 0 packet at the first beam taken in its grant or capture cycle, 70 times
     - No decision cancelled, none more than 6 cycles after the one before
   * - Eight beams with a backlog of 64-byte packets in class 0 in the PIR tier, and
       a class 2 packet that starts each beam's DRR list after one of its decisions
     - No decision more than 6 cycles after the one before
   * - Weight 64 at four beams, three with a backlog of 64-byte packets, the fourth
       sent its next packet as its emptied queue leaves the list
       (``sched_unit_emptied``)
     - 149 decisions, none more than 6 cycles after the one before
   * - ``SCHED_BEAM`` reads and writes, a write during the bank copy
     - Shadow values read back, BUSY during the copy, the weight active after it
   * - One beam in the CIR tier and two in the PIR tier, 64 bytes
     - 4 PIR decisions before the CIR beam drains, all in its loading slots
   * - Beam weights 1,500, 3,000 and 4,500, one queue each, 64 bytes, answers after
       5 cycles
     - Byte shares within 0.28% of the weight ratios, 6.0 cycles a decision, 7,174
       decisions in the order of an independent replay of the rule
   * - The same with answers after 14 cycles
     - 1,161 decisions in the order of the replay, 9.95 cycles a decision
   * - Weight 1,000 cut to 500 by a commit, beam 20 with a 1,000-byte head let
       into the PIR tier 0 to 5 cycles after the copy reads its weight word
     - First grant 10 to 16 cycles after the weight write, beam deficit at most 500
   * - One 64-byte packet each in class 0 and class 1 of a beam ahead of four in class
       2, beside a second beam, weights 1,500
     - 6.0 cycles a decision, the first beam's six copies in one run
   * - A beam's only queue blocked by a flush while its last pop waits 60 cycles for
       its answer
     - Beam deficit 1,300 and turn flag kept until the answer, both cleared after it
   * - Class 0 without rate tokens, then with them, and no link tokens
     - No decision without link tokens, class 1 and 2 served, class 0 back at once
   * - A queue quarantined in mid-backlog, then RESUME and new arrivals
     - Never chosen again, the other queues of the beam drained

Strict priority, ``xoff``, rate tokens, the 9,216-byte rule, blocked and quarantined
queues are checked at every decision against what the scheduler had been told by
then. The longest wait of a class 0 queue counted by the service checker is 95 cycles
at seed 1, against the bound of 214.
