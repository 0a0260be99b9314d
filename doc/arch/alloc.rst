Buffer allocator
================

The allocator (``mtm_alloc``) owns the link RAM, which holds one word for each of
the 32,768 buffers of 256 bytes. A word names the next buffer of a chain. Free
buffers are threaded through the same words, so the free list needs no memory of
its own. One engine serves the RAM and grants its single port to one requester
per cycle in a fixed order.

Link word
---------

Every word is protected by SECDED. Reads are corrected on the way out, but a
corrected word is not written back.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 14:0
     - next
     - Next buffer of the chain, or of the free list
   * - 20:15
     - check
     - SECDED check bits over bits 14:0

With a smaller ``BUF_W`` the word shrinks to ``BUF_W`` data bits and the check
bits that the code needs for them.

Free list
---------

The free list is the shared ``mtm_freelist`` engine. After ``rst_n`` or
``dp_rst`` it writes ``link[i] = i + 1`` for every buffer, one word per cycle, and
then takes its head, which reads ``link[0]``. It raises ``init_done`` when that read
returns, about 32,775 cycles after the reset at full size, so that a broken first
word is fatal before any buffer is handed out. Until then ``ab_valid`` is low and
every request port is held off.

Buffers leave through a 16-entry prefetch FIFO and then a two-entry handout
queue on ``ab_*``, so that ``ab_ready`` only reaches the handout queue. A pop of
the list reads the link of the head, so the list refills the prefetch at one
buffer every four cycles while the RAM has a free slot. A returned chain of one buffer goes
straight back into the prefetch when it has room, which costs no RAM access.
Longer chains wait in an 8-entry return FIFO and are spliced onto the tail of the
list with one link write.

``free_count`` counts the buffers on the list, in the prefetch, in the handout
queue, in the return FIFO and in a chain that is queued, offered or walked. It is
what the host reads as ``FREE_BUFFERS`` and what the leak audit compares against
the buffers that records hold. A returned chain enters the count one cycle after
``cr_*`` takes it, and a buffer taken on ``ab_*`` or a chain dropped by the walk
leaves it one cycle late. The count can therefore read high for one cycle, but
never above the number of buffers.

Slot order
----------

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Order
     - Requester
     - Access
   * - 1
     - Next-buffer read (``nb_*``)
     - One read for deq
   * - 2
     - Free list
     - Initialization write, pop read or splice write
   * - 3
     - Link write (``lw_*``)
     - ``link[lw_buffer] = lw_next``
   * - 4
     - Tail walk
     - One read per link of a chain returned without its tail

The free list's requests wait in a two-entry queue, so that the grant logic never
reaches into the list. A link write waits while a request is queued there, because
a pop hands its buffer out before its link read has been granted. A scrub read
will take the slot after the tail walk. ``nb_req_ready`` and ``lw_ready`` are the
grants themselves.

Access pipeline
---------------

The link RAM spans 16 macros, so the granted access is registered before it
reaches them. A request granted in cycle T accesses the RAM in T+1, and a write
is visible to every access granted after it. The RAM is built with its read data
staged (``OUT_REG = 1``): each macro output goes straight into a register of its
bank in T+2, with no mux in front of it. In T+3 the bank of the read is picked
with a one-hot AND-OR and the word is decoded, and the free list and the tail walk
use it. A next-buffer answer is registered once more and appears on ``nb_rsp_*``
in T+4, in request order. ``nb_rsp_error`` is set for an uncorrectable word, and
``nb_rsp_next`` is then undefined.

Chain returns
-------------

A chain on ``cr_*`` first enters a two-entry queue, so that no port drives the
free list in the same cycle. From there it goes to the return FIFO when
``cr_tail_valid`` was set or when ``cr_count`` is 1, in which case the head is
also the tail. Every chain reaches the free list through a one-chain offer
register, so that the list and the free count see only registered values. Any other chain goes to the walker, which holds one chain at a
time and reads ``cr_count - 1`` links, one every four cycles, to find the tail.
A chain waiting for the walker holds up the chains behind it in the queue. A walk
of a 9,216-byte chain takes about 140 cycles.

When the walk meets an uncorrectable word it stops and drops the chain. The
buffers are then neither free nor held, ``free_count`` falls by the chain length,
and the leak audit reports them until the next reset.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Where
     - Effect
   * - Single-bit error in any read
     - Corrected, no report
   * - Uncorrectable next-buffer read
     - ``nb_rsp_error`` with the answer
   * - Uncorrectable word in a tail walk
     - Walk stops, chain left for the audit, not fatal
   * - Uncorrectable word popped from the free list
     - ``fatal`` rises and stays up until a reset. The list gives up every buffer
       that it still held, which leaves ``free_count``, and starts a new list from
       the chains returned after it, so that packets in flight can finish and a
       soft reset can complete. The prefetch keeps what it held.

RAM use per packet
------------------

A 64-byte packet takes one buffer, writes no link and returns a chain of one
buffer, so in steady state it costs at most the pop that refills the prefetch,
one slot in six cycles. A packet of ``n`` buffers costs ``n - 1`` link writes,
``n - 1`` next-buffer reads, ``n`` pops and one splice, which is far inside the 16
cycles that each buffer takes on the write stream.

Timing
------

Synthesis of the unit alone at the slow corner gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst setup slack at 96 MHz
     - 0.90 ns, and 0.26 ns by the estimate with wires and clock tree (bank
       register through the decoder to the tail walk)
   * - Macro output to its bank register
     - 1.04 ns by the estimate
   * - Flip-flops
     - 1,176, of which 184 hold the staged read data
   * - Link RAM
     - 8 macros of 4,096 x 16 and 8 of 4,096 x 8, 3.23 mm\ :sup:`2`

Tests
-----

The testbench in ``dv/unit/alloc`` drives every port with random gaps and keeps
its own model of who holds each buffer and of every link. It is run at 64 and at
32,768 buffers.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Check
   * - Random take, link, return and read
     - No buffer handed out twice, every next-buffer answer equals the model,
       ``free_count`` equals the model when the ports are quiet
   * - Single buffers returned at full rate
     - Recycling keeps the count exact
   * - Every free buffer taken
     - Each is handed out once, ``ab_valid`` stays low, one returned chain brings
       the list back
   * - Single-bit upset in a link
     - Walk and next-buffer read see the corrected word
   * - Double-bit upset in a chain
     - Next-buffer read flags it, the walk stops, the chain is left out of the
       count, and ``fatal`` stays low
   * - Double-bit upset in a free-list word
     - ``fatal`` rises, the bad link is never followed, at most the prefetch's
       buffers come out of the broken list, and returned chains come out again
   * - ``dp_rst`` and ``rst_n`` in mid-traffic
     - The list is threaded again and every buffer is free once

Run them with ``python3 dv/run_tests.py --only alloc_small --only alloc_full``.

Integrity
---------

The scrub read, the write-back of corrected words and the audit that reads
``free_count`` are driven by the integrity unit (see its design notes) through the
allocator's scrub port.
