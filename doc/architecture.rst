Malaga-TM architecture
======================

Malaga-TM is built from one unit per table owner. Every piece of per-queue, per-record
and pointer state lives in a single-port SRAM, and each RAM is served by one engine in
the unit that owns it. Other units reach a table only through its owner, by the
handshakes described in :doc:`units`.

::

                 hdr                   pk (beats + descriptor)        AW/W/B
   s_axis --> intake ---> admit ------------------------> enq ---------------> DRAM
                |   ib (beats)  ^ rl, entry_free, qf       | ^  \ eq           model
                +---------------+                          | |   v
                                                 ab, lw, cr| |  qman <--pop-- sched <-- xoff
                                                           v |   | pc   qe, fq ^
                                                          alloc  v             | ob, sc
                                                           ^ nb deq -----------+
                                                           +----+  |  AR/R
                                                                   +---------> DRAM model
                                                                   v
                                                                 m_axis (TDEST = beam)

   s_axil <--> ctrl: registers, indirect tables, global counters, soft reset, irq

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Owns
     - Role
   * - mtm_intake
     - input buffer (64 x 128 bits, two-port)
     - Checks TUSER and TKEEP at the first beat, stores every beat of a good packet
       and sends its header ahead, limits packet starts to one per 6 cycles
   * - mtm_admit
     - admit queue RAM, beam usage and caps
     - Reserves records, entries and buffers, applies the dynamic threshold, the
       reserved minimum and the beam cap, and joins each decision to its packet's
       beats
   * - mtm_alloc
     - link RAM (SECDED)
     - Buffer free list threaded through the link RAM, prefetch and return FIFOs,
       next-buffer reads for the reader
   * - mtm_enq
     - record RAM (SECDED)
     - Writes packets to DRAM one buffer per burst, makes them visible after the last
       write response, owns the record free list and the reference counts
   * - mtm_qman
     - queue state RAM, entry RAM (SECDED)
     - Queue lists, enqueue, pop, host access and flush
   * - mtm_sched
     - scheduler queue RAM
     - Strict priority and DRR per beam, beams round robin, XOFF and the unfinished
       bytes rule
   * - mtm_deq
     - staging RAM (256 x 128 bits, two-port)
     - Record read, age drop, read bursts with next-buffer prefetch, output, abort
   * - mtm_stats
     - queue and beam counter RAMs
     - Per-queue and per-beam counters, snapshots and clear-on-read
   * - mtm_ctrl
     - registers
     - AXI4-Lite, indirect tables, global counters, interrupts, soft reset, time base

Memories
--------

The RAM wrappers map every array over 4,096 bits onto IHP SG13G2 SRAM macros and
keep smaller arrays in flops. Word layouts of the tables that cross unit boundaries
are fixed in ``mtm_defs.vh``:

.. list-table::
   :header-rows: 1

   * - Table
     - Owner
     - Words
     - Bits
     - Layout
   * - record
     - enq
     - 16,384
     - 57 + 7 check
     - head buffer 14:0, length 28:15, reference count 34:29, owner queue 42:35,
       arrival time 52:43, aged 53, poison 54, color 56:55. A free record holds
       its free-list link in 13:0.
   * - entry
     - qman
     - 16,384
     - 42 + 7 check
     - next entry 13:0, length of the next entry 27:14, record of the next entry
       41:28
   * - link
     - alloc
     - 32,768
     - 15 + 6 check
     - next buffer

An entry word describes the entry that follows it, so an enqueue writes one entry
word (the old tail's) and a pop reads one (the new second entry's). The record holds
no tail pointer, because it must fit 64 bits with its check bits. When a chain is
freed without a known tail, alloc walks it.

The unit sections below give every other layout and each engine's slot use.

Packet life
-----------

1. Intake checks TUSER at the first beat and drops a metadata error whole before
   anything is stored.
2. Admit decides every copy and reserves one record, one entry per copy and
   ``ceil(length/256)`` buffers, so enq never waits long on a free list.
3. Enq takes buffers in order and issues an AW for each at its first beat. W data
   flows from the input buffer with WSTRB equal to TKEEP.
4. A packet becomes visible only after the last write response of the packet has
   returned OKAY. Its record is written and its copies are enqueued. This is the
   only way data reaches a reader, so a read never overtakes the write of the same
   buffer.
5. An abandoned packet returns its chain only after every write response of the
   packet has returned, so a buffer is never reallocated while a write to it is
   outstanding.
6. The reference count of a record equals its copies that are queued or being read.
   It falls by one, atomically in the record engine, when the reader finishes a
   copy, when a copy is dropped for age or error, and when a copy is flushed. The
   decrement that reaches zero frees the record and returns the chain. A poisoned
   record is never freed.
7. The reader finishes a copy when the last read beat of its last burst has arrived,
   so buffers are never reallocated while a read of them is outstanding.
8. Entries of one queue leave in the order they were linked. A copy already popped
   is never flushed.

Throughput
----------

The raw width is 128 bits at 96 MHz, 12.288 Gb/s. With the memory stalling 10% of
beats for one cycle, a channel moves a beat every 1.1 cycles on average, or
11.17 Gb/s. A 129-byte packet takes 9 beats, which leaves 10.007 Gb/s, so the input,
write, read and output paths must carry back-to-back packets with no idle cycle
between them. A 64-byte packet at 16 Mpps leaves 6 cycles per packet, and every
engine must fit its accesses for one packet into those 6 cycles.

.. list-table:: Engine accesses per unicast 64-byte packet
   :header-rows: 1

   * - RAM
     - Accesses in 6 cycles
   * - admit queue
     - 2 to 4 (arrival, release)
   * - link
     - 2 (pop of the free list; next-buffer read)
   * - record
     - 5 (write, read, decrement read and write with one modify cycle)
   * - entry
     - 2 (tail write, pop read)
   * - queue state
     - 4 (read and write per enqueue and per pop)
   * - scheduler queue
     - up to 3

The reader holds up to 32 bursts in flight, because 16 bursts of 64 bytes cover
only 1 us and would cap 64-byte traffic at about 15 Mpps against a 1 us memory. The
4 KB staging buffer bounds read data in flight to 16 full bursts, or 3.3 us at line
rate.

Unit details
------------

.. include:: arch/intake.rst
.. include:: arch/admit.rst
.. include:: arch/alloc.rst
.. include:: arch/enq.rst
.. include:: arch/qman.rst
.. include:: arch/sched.rst
.. include:: arch/shape.rst
.. include:: arch/deq.rst
.. include:: arch/stats.rst
.. include:: arch/ctrl.rst
.. include:: arch/integ.rst
