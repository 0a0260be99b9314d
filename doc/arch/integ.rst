Integrity unit
==============

The integrity unit (``mtm_integ``) drives the scrub of the link, record and entry
RAMs, keeps the error log and its counters, collects the uncorrectable words that the
datapath meets, asks the queue manager to quarantine their queues and runs the leak
audit. It owns no RAM. Each RAM owner carries an ``mtm_scrub_port``, the shared block
that reads a word for the scrub and writes it back.

Scrub
-----

The unit holds one word index per RAM and asks each owner for one word at a time
(``*_sc_req_*``). The owner grants the request in a cycle that every other requester
of its RAM leaves idle, which is its lowest priority, and tags the read through its
read pipeline. When the word comes out of the decoder, the scrub port answers
(``*_sc_rsp_*``) with the single and double error flags and, when the word needs it,
keeps the corrected data, encodes it again and writes it back in the next idle cycle.
The port takes no new request while a write back waits.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - RAM
     - Owner and slot
     - Read return
   * - link
     - ``mtm_alloc``, after next-buffer reads, free-list accesses, link writes and
       tail walks
     - 3 cycles after the grant, from the shared decoder
   * - record
     - ``mtm_enq_records``, after record reads, decrements, free-list accesses and
       new records, and never in a decrement's write cycle
     - 3 cycles after the grant, from the shared decoder
   * - entry
     - ``mtm_qman_entries``, when the engine's stage 2 and the free list leave the
       RAM idle
     - 3 cycles after the grant, through the free list's raw register and decoder

A datapath write to the word between the scrub's grant and its write back makes the
write back stale, so the port compares the address of every datapath write with the
word it holds and drops the write back on a match. This keeps the rule that no
datapath write is lost between the read and the write without holding the RAM for
the 4 to 5 cycles of the read pipeline.

The record port also sets the aged bit. At the decode, a record whose reference
count is not zero, whose aged bit is clear and whose age reaches ``AGE_LIMIT`` is
written back with the bit set. A decrement in flight on the same record writes its
own word, which is built from the word it read before the scrub's write, so the mark
can be lost once and is made again in the next pass.

Error log
---------

Every event of a cycle is registered in a stage slot of its source. In the next
cycle the kept entries are lined up in the order fatal, audit, reader, queue manager,
decrement, walk, then the three scrub channels, and registered again with their
number. In the cycle after that they are placed in the log at once, each in the slot
after the one before it, so an entry is lost only when it finds the log full and the
first ones of a cycle are kept. An uncorrectable word is dropped when it matches a
list of the last four reported words (RAM and index), as the list stands at the start
of the cycle in which the word is staged, or an earlier uncorrectable word of the
same cycle. A bad word stays bad and would otherwise be logged on every pass and by
every copy that meets it. New words enter the list in log order.

The compare is made a cycle ahead, on the incoming events, against the list as it
will stand once they are staged, and each stage slot is registered with a keep flag.
The integrity checker recomputes the flags from the staged words and the list and
compares them in every cycle. A chain of shifts through the sources then gives each
kept entry its rank among the kept entries of the cycle, one-hot, and the entries are
lined up by rank. Both the early compare and the second register are kept, because
with either alone some runs of the full top missed 96 MHz with ideal wires, on the
ordering and the slot select in one cycle or on the compare and the ordering in one
cycle.

The log is a ring of 16 entries of 20 bits in flops, with a write pointer that moves
by the number of entries placed and a read pointer that moves by one for each read
of ``ERRLOG_DATA``. Each slot takes the ordered entry at its distance from the write
pointer, which is a 9-way choice on registered values. The room of the log is
compared with the number of ordered entries in the cycle of the write, so a read in
the cycle before it still makes room. ``SCRUB_CORRECTED`` and
``SCRUB_UNCORRECTABLE`` count every kept word, also one lost to a full log, and take
up to three and seven steps a cycle. The steps are registered, so the counters
change in the same cycle as the log. The interrupt pulses go out once a cycle for any
entry of their kind, and ``ERRLOG`` and ``ERRLOG_OVERFLOW`` follow the write of the
log.

Each counter is kept in two 16-bit pieces, because synthesis of the full top builds
a 32-bit sum as a ripple carry that misses 96 MHz with ideal wires. The carry out of
the low piece is registered, and in the next cycle the high piece takes its value
plus one, which it keeps in a register of its own. The counter that is read applies
a pending carry through a multiplexer, so it is exact in every cycle. A step of at
most 9 cannot make the low piece carry in two cycles in a row. A counter that passes
2^32 - 1 is held at all ones. The unit testbench loads the pieces just below a carry
and just below saturation, because scrubbing alone would take hours to reach them.

The log, the ordered entries and the counters keep their values over a soft reset,
so events staged before it still reach the log. The word indexes, the stage slots,
the list of reported words and the audit start again.

Quarantine
----------

The reader reports an uncorrectable record word (a record read that returned the
error flag) and an uncorrectable link word (a next-buffer read during a chain walk)
with the copy's queue. The record engine reports a decrement whose read found the
record uncorrectable. Each report sets the queue's bit in a vector of one request bit
per queue, so a report is never dropped and reports for one queue merge. Each cycle
in which the ``qr_*`` output register is free, the lowest set bit is moved into it
and cleared, found in two steps (first the group of 16 queues, then the queue). Each
step gives a one-hot vector, and the bit cleared is the product of the two, because a
decoder of the queue number on the path back to the request bits missed 96 MHz with
ideal wires in the full top. The queue manager issues a quarantine command in an
issue slot that no other requester wants. The command sets the queue's quarantine
flag and sends the flag event that admit already uses to drop arrivals and that
raises ``QUARANTINE``. The queue manager quarantines a queue on its own when an entry
read is uncorrectable, and reports the entry index for the log.

A decrement request now carries the copy's length (``dd_length`` from the reader,
``qd_length`` from the flush), so the record engine sends the copy's release even
when the record word is uncorrectable. The chain of such a record is never freed.

Leak audit
----------

``mtm_enq`` counts the buffers that it holds, from each allocation to the return of
the chain, apart from the allocator's free count. The top calls the datapath quiet
while enq is idle and no header, input beat, output beat, read request or read beat
is in flight. After 256 quiet cycles the unit compares the free count with the held
count once, and waits for the next quiet window before it audits again. A chain
dropped by a stopped tail walk leaves both counts, so it shows as a mismatch.

Error injection
---------------

Each owner spoils one datapath write when ``inject_arm`` is set for its RAM. The flip
is applied to the data bits after the encoder, on the registered write word in the
allocator and the record engine and on the write data of the entry RAM, so it adds
one XOR gate to the write data and no logic to any read path. The owner remembers
that it used the arm until the controller clears it after ``inject_done``.

Size and timing
---------------

The unit is timed on its own with ``make synth TOP=mtm_integ`` and within the top
with ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Flip-flops
     - Slack, layout estimate
     - Slack, ideal wires
   * - ``make synth TOP=mtm_integ``
     - 1168
     - 1.57 ns
     - 0.99 ns

The error log takes 320 flip-flops and the quarantine request vector 256. The ordered
entries hold 9 entries of 20 bits and their count, less the bits that are constant.
The keep flags add 9, and the high pieces of the counters with their carries 34. On
its own, the worst path with ideal wires runs from the ``held_count`` port through
the audit compare to ``audit_mismatch_reg``. The scrub ports add about 135 flip-flops
to their owners, mostly the word that waits for its write back.
