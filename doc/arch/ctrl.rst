Host registers
==============

The control unit (``mtm_ctrl``) is the AXI4-Lite slave. It holds the
configuration registers and the global counters, runs indirect commands against
the table owners, keeps the arrival time base and sequences the soft reset. It has
no RAM, so it answers from the first cycle after ``rst_n``.

Bus interface
-------------

AW and W are taken into their own holding registers in either order, and the write
is made in the cycle after both are in. B is then raised, and neither AW nor W is
accepted again until B has been taken, so one write is outstanding at a time. A
read takes the address in one cycle and registers the data in the next, and ARREADY
stays low until R has been taken. Every response is OKAY. The byte offset of an
address is ignored, and WSTRB selects the bytes written. AWREADY, WREADY, ARREADY,
BVALID and RVALID are gated with ``rst_n``, because the registers behind them clear
only at the edge that samples the reset. No handshake is therefore accepted or
answered in any cycle in which ``rst_n`` is low, and AW, W and AR are accepted from
the first cycle after it.

The register map and reset values are those of the block's interface
specification. Two points are particular to this unit:

* ``ADMIT_CFG`` reads back as written, but ``cfg_alpha`` is clamped to 9 before it
  leaves for admit.
* ``CTRL.SOFT_RESET`` reads as 1 for as long as ``STATUS.RESETTING`` is set.
* ``VERSION`` reads the localparam ``VERSION_VALUE``, 0x0000_0009 (0.9) until
  release 1.0 is declared, when it becomes 0x0000_0100. Its offset, 0x02C, is the
  localparam ``REG_VERSION``.

Counters
--------

Every counter event is registered once on entry, so the adders see flops only.
Drops arrive from four units, each with a reason, and all four can land in one
cycle. The number of matching sources (0 to 4) for each reason is registered a
second time and then added to the counter, which saturates at 2^32 - 1.
``META_ERRORS`` saturates the same way. The 64-bit counters wrap. An event shows in
its counter two cycles after its pulse, and a drop three cycles after.

The counters live in ``mtm_ctrl_counters`` and are built from 16-bit pieces. Only
the lowest piece has an adder. Its carry is registered and applied in the next
cycle, when each upper piece that it reaches loads a copy of itself plus one. The
value that you read applies a pending carry through multiplexers, so it is exact in
every cycle. This works because no step reaches half a piece, so the lowest piece
never carries twice within two cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Counter
     - Source
     - Step
   * - ``SENT_PKTS``
     - SENT events of deq
     - 1
   * - ``SENT_BYTES``
     - SENT events of deq
     - ``ev_length``
   * - ``ENQ_PKTS``
     - ENQ and ENQ_MARKED events of qman
     - 1
   * - ``META_ERRORS``
     - ``meta_error`` (intake)
     - 1
   * - ``DROP[r]``
     - DROP events of deq, intake, enq and admit (``drop_valid_vec``,
       ``drop_reason_vec``)
     - Sources with reason ``r``

A read of a low word copies the high word into a latch in the same cycle as the low
word is sampled, and the high word's address returns the latch. You must read the
low word first to get a consistent 64-bit value.

Indirect commands
-----------------

A write to ``IND_CMD`` starts a command when none is pending. The unit copies the
operation, table, field, ``IND_INDEX`` and both data words into the request
registers, so you can rewrite the data registers while the command runs. The table
picks the owner:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Table
     - Owner
     - Vector index
   * - ``ADMIT_QUEUE``, ``BEAM_CAP``, ``GROUP``, ``WRED``
     - admit
     - 0
   * - ``SCHED_QUEUE``, ``SCHED_BEAM``
     - sched
     - 1
   * - ``QUEUE_STATE``
     - qman
     - 2
   * - ``SHAPE_BEAM``, ``SHAPE_QUEUE``, ``SHAPE_LINK``
     - shape
     - 3
   * - ``POLICER``
     - intake
     - 4
   * - ``STATS_QUEUE``, ``STATS_BEAM``
     - stats
     - 5

The owner's ``host_req_valid`` stays high until its ready, and the command is
pending until the owner's one-cycle response. The response is registered before it
is used, so ``IND_RC`` and the data registers change one cycle after it. A command
to table 0, 14 or 15 ends at once with BAD_TABLE, and any command ends at once with BUSY while
``STATUS.INIT_DONE`` is low (before initialization, and through a soft reset).
The response code goes to ``IND_RC``, and an OK response to a READ loads
``IND_DATA0`` and ``IND_DATA1``. Every finished command sets ``IRQ_STATUS`` bit 5.

Interrupts and time
-------------------

The unit raises five sources itself: a rising ``STATUS.INIT_DONE``, a
``meta_error`` pulse, a rising ``STATUS.FATAL``, a finished command and a finished
commit. Every other source arrives as a one-cycle pulse on its bit of
``irq_event`` from the unit that sees the event. ``irq_event`` is registered once,
and the registered bits are ORed into the set vector. A write of 1 to
``IRQ_STATUS`` clears a bit in the cycle after both AW and W are in, and a set in
that same cycle wins over the clear, so no event is lost. ``meta_error`` is
registered once before it sets bit 1, so a pulse in cycle t meets a clear whose
later handshake is in cycle t, two cycles after the first beat on ``s_axis``.
``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Source
     - Raised by
   * - 0
     - ``INIT_DONE``
     - ctrl, rising ``STATUS.INIT_DONE``
   * - 1
     - ``META_ERROR``
     - ctrl, ``meta_error`` from intake
   * - 2
     - ``FATAL``
     - ctrl, rising OR of ``fatal_vec``
   * - 3, 4
     - ``ECC_SINGLE``, ``ECC_DOUBLE``
     - ``irq_event`` from integ
   * - 5
     - ``CMD_DONE``
     - ctrl, a command returns
   * - 6, 7, 8
     - ``ERRLOG``, ``ERRLOG_OVERFLOW``, ``AUDIT``
     - ``irq_event`` from integ
   * - 9
     - ``QUARANTINE``
     - ``irq_event`` from sched
   * - 10
     - ``SNAPSHOT``
     - ``irq_event`` from stats
   * - 11
     - ``COMMIT``
     - ctrl, the commit ends

``time_now`` advances once every ``TIME_TICK`` cycles, or every cycle when
``TIME_TICK`` is 0 or 1. Lowering ``TIME_TICK`` takes effect at once, because the
tick counter is compared with the new value.

Soft reset
----------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - State
     - Outputs
     - Leaves when
   * - Stop
     - ``dp_stop``
     - Both units in ``idle_vec`` are idle and no indirect command to an owner
       other than qman is pending
   * - Pulse
     - ``dp_stop``, ``dp_rst``
     - After one cycle
   * - Settle
     - ``dp_stop``
     - After four cycles, so that the owners have lowered ``init_done``
   * - Init
     - ``dp_stop``
     - Every bit of ``init_done_vec`` is high

``STATUS.RESETTING`` is set from the write of ``CTRL.SOFT_RESET`` until the Init
state ends. The reset waits for a pending indirect command because an owner could
otherwise lose a request in the middle of its own reset. Registers, counters,
``IND_*`` and ``time_now`` keep their values.

A command to qman is the exception. A FLUSH waits for the scheduler to acknowledge
its block, and the scheduler waits for the queue's pops to be answered. Once
``dp_stop`` is high the reader takes no more copies, so a pop that found the copy
output full is never answered, and waiting for the FLUSH would hang the reset. The
Stop state therefore ignores a pending qman command. qman answers whatever command
it holds with BUSY in the cycle after ``dp_rst`` and takes no request in the cycle
of ``dp_rst``. The answer passes through the usual response register, and ``IND_RC``
reads BUSY three cycles after ``dp_rst``, long before the Init state ends.

The other owners never wait for the datapath, so their commands still return before
the pulse. This also keeps a command away from their reset paths, which do not all
answer one that ``dp_rst`` cuts off (the scheduler drops a read that it issues in the
cycle of ``dp_rst``). Because only qman can hold a command at the pulse, and it
answers at once, no answer can reach the unit after the soft reset has ended. The
checker asserts both rules: a pulse meets no command other than a qman one, and no
command is pending when ``STATUS.RESETTING`` clears. It also asserts that
``STATUS.RESETTING`` clears less than 33,000 cycles after the pulse. The
specification counts the same bound from the last event that the Stop state waits
for, a few cycles before the pulse.

Shadow bank commit
------------------

A write to ``COMMIT`` with bit 0 set, while no commit is pending, raises
``commit_pulse`` for one cycle, flips the active bank bit and sets the pending bit.
The shaper and the scheduler flip their own bank selects on the pulse and raise
their bits of ``shadow_busy`` from the next cycle until each has copied the new
active bank into its shadow bank. ``shadow_busy`` is registered here, so the unit
ignores it for four cycles after the write and then ends the commit in the first
cycle that it reads low. The end clears the pending bit and sets ``IRQ_STATUS``
bit 11. A write to ``COMMIT`` while a commit is pending is ignored. The active bank
bit is reset by ``rst_n`` only, like the owners' bank selects.

Integrity registers
-------------------

``INTEG_CFG`` drives ``cfg_scrub_en`` and ``cfg_audit_en``. ``ECC_INJECT`` drives
``inject_ram``, ``inject_double`` and ``inject_arm``, and ``inject_done`` from the
owner that used the injection clears the armed bit unless a write to ``ECC_INJECT``
lands in the same cycle. ``ERRLOG_STATUS``, ``ERRLOG_DATA``, ``SCRUB_*`` and
``AUDIT_*`` read the inputs from integ through the read multiplexer. A read of
``ERRLOG_DATA`` samples ``errlog_head`` and pulses ``errlog_pop`` in the same cycle,
so integ moves to the next entry after the one that the host has.

A write to ``LFSR_SEED`` stores the seed on ``cfg_lfsr_seed`` and pulses
``lfsr_load`` in the next cycle, when the new seed is already on the output.
