Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who
had only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan added DR-10 to
DR-14. A third review covered the changes of the release: the charge and event slots,
the soft reset of the statistics, lossless quarantine and error log, FATAL and its
recovery, the outcome of each reset at every port, the shaper's commit clearing and
the exact beam weighted DRR rule. It added DR-15 to DR-22. Each fault below was fixed in the plan and the specification, or is
scheduled with the unit that it concerns, and each names the test that covers it.
"Not yet written" means that the covering test does not exist yet. The known-issues
list in the README carries every case whose test is missing or failing.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - Back-to-back 64-byte or 129-byte packets. The first beat of a packet waited
       for policing and admission, so the write channel idled for 6 to 12 cycles on
       every packet (12 Mpps, 7 Gb/s).
     - Target missed
     - A 64-beat input buffer in intake. The header goes ahead while the previous
       packet drains, and the decision joins the first beat as it leaves.
     - ``top_rate_64``, ``top_rate_128``, ``top_rate_129`` (rate and idle W cycles), ``intake_random`` (no idle beat between packets)
   * - DR-2
     - One beam with class 0 and class 2 backlogged at 64 bytes. While a pop of
       class 0 was in flight the next decision served class 2, which broke strict
       priority and held one queue to about 8 Mpps.
     - Wrong order, target missed
     - Queue state keeps the first two entries of each queue. The scheduler keeps
       head and next lengths and pops a queue again with a pop in flight.
     - ``top_dr2_one_queue``, ``top_strict_priority``, ``sched_unit``
   * - DR-3
     - A beam held by XOFF past the age limit. The aged head copies were dropped
       without releasing their committed and unfinished bytes, and the beam stopped
       for good.
     - Hang
     - Every popped copy closes with one event that removes its committed bytes
       and the unfinished bytes that never left. Idle assertions check both counts.
     - ``top_age_xoff`` with the idle-zero assertions of ``mtm_sched_sva``
   * - DR-4
     - A multicast packet admitted under two reservations raised the shared free
       count with no buffer freed, so queues later lost packets within their
       reserved minimum.
     - Lost packets
     - Each chain is charged to one owner queue kept in its record. Reservations
       use the charged count, and the shared free sum is signed and asserted
       non-negative.
     - ``admit_small``, ``admit_full`` (two queues within reservation near exhaustion), ``top_pool_abort``. The multicast form: ``admit_small``, ``admit_formal`` (phase 9, copies after the owner charge nothing), the ``mcast`` proof and ``top_mc_pool_abort``.
   * - DR-5
     - A flush emptied a queue in the middle of an ActiveList. Unlinking it, or
       leaving it linked and appending it again, cut the list or made a loop.
     - Hang
     - An on-list bit apart from the backlog bit. A queue leaves the list only at
       its head.
     - ``top_flush_hold``, ``sched_unit``
   * - DR-6
     - A double-bit upset in a link word of a queued packet. Freeing the chain
       walked through the bad pointer and freed another packet's buffers.
     - Data corruption
     - An uncorrectable error poisons the record, no decrement frees a poisoned
       record, and the tail walk stops at an uncorrectable word.
     - ``alloc_small`` (the walk stops at an uncorrectable word), ``enq_full`` (poisoned records are never freed, and their copies still release their usage), ``integ_unit`` (log, quarantine requests, audit). ``top_integ_double_link``, ``top_integ_double_record`` and ``top_integ_double_entry`` (quarantine, kept buffers, log, interrupts, audit). ``top_integ_double_walk`` (a flushed chain whose walk stops at a bad link word, shown as an audit mismatch until a soft reset).
   * - DR-7
     - An idle policer's refill time wrapped, and a packet held for a whole number
       of arrival-time wraps looked fresh.
     - Lost packets, age limit missed
     - Intake sweeps idle policers. The scrub pass sets an aged bit, and the tick
       makes the time field wrap only after the age limit plus one scrub pass.
     - Age half: ``top_dr7_age_wrap`` (three and a half wraps under XOFF, dropped for age). Policer half: ``top_police_idle`` and ``intake_random`` (an idle policer across four wraps of its time field, then a conforming burst colored green).
   * - DR-8
     - 16 Mpps across beams while the host changed a beam rate. The beam bucket RAM
       had no slot left for the host or the commit.
     - Target missed or host hang
     - Beam parameters in their own RAM. The sweep writes a bucket back only on an
       epoch change or before its elapsed time could wrap.
     - At unit level, ``shape_unit`` (commits and host writes among decisions and
       closes at full rate, BUSY while synchronizing) and ``shape_unit_rates`` (rates
       within 0.5% before and after a commit in mid-backlog, no bucket reset). At the
       top level, ``top_shape_commit_mpps`` (rate raised by COMMIT at 16 Mpps, both
       rates, no reset) and ``top_shape_change``.
   * - DR-9
     - One beam with packets over 4,608 bytes. Unfinished bytes fell only at packet
       end, so read latency showed as a gap.
     - Minor
     - Unfinished bytes fall as each beat leaves.
     - ``sched_unit`` (unfinished bytes fall per beat), ``top_xoff_headroom``, ``top_shape_dr9`` and the long run ``top_shape_dr9_long`` (one beam at 5 Gb/s of 9,216-byte packets)
   * - DR-10
     - Beam A with CIR 1 Gb/s and PIR 5 Gb/s sends alone at 5 Gb/s for 100 ms. Its
       CIR bucket ends about 50 MB in debt, so when other beams become busy it waits
       about 400 ms before its guaranteed rate returns.
     - Guarantee lost
     - The CIR bucket saturates at minus one maximum packet (9,216 bytes) when it is
       charged. PIR and link buckets are unchanged.
     - At unit level, ``shape_unit`` (the CIR bit against a model that floors the
       bucket, which fails on a missing floor by granting late). At the top level,
       ``top_shape_cir_debt`` (CIR back within one refill after an excess phase).
   * - DR-11
     - Queue q holds one 9,000-byte packet and a 64-byte packet for q waits for its
       write response. The scheduler pops q, then the queue manager's round robin
       serves a flush, the enqueue and then the pop, which returns the 64-byte
       packet. 8,936 bytes stay committed for good and the beam refuses every
       packet over 280 bytes.
     - Hang
     - Before a flush starts, the scheduler stops popping the queue and every pop
       already issued is answered. The queue stays blocked until RESUME, which
       clears the scheduler's lengths.
     - ``qman_unit`` (a pop in flight and an arrival during the handshake), ``top_flush_traffic``
   * - DR-12
     - A 9,216-byte packet is charged at its first beat. TREADY then stays low for
       75 us, the bucket refills, and the rest of the packet leaves uncharged, so a
       window after the stall holds about 36,800 bytes against a bound of about
       31,150.
     - Burst bound exceeded
     - A packet stays committed until its last beat leaves, and the beam and link
       buckets are charged then with the bytes that left.
     - At unit level, ``shape_unit`` (charges of the bytes sent at the close, partial
       and zero) and ``shape_unit_rates`` (bytes closed in every window within PIR
       times the window plus PBS plus 9,216). At the top level,
       ``top_shape_burst`` and ``top_shape_burst_seed2`` (burst bound in every window
       with TREADY stalls inside packets).
   * - DR-13
     - Backlogged DRR queues of 64-byte packets with a quantum of 1,500. Every 24th
       decision slot found 28 bytes of deficit and sent nothing, which gives about
       15.3 Mpps.
     - Target missed
     - In the slot that sends a packet, the next length is compared with the
       remaining deficit and the turn ends there if it does not fit. An emptied
       queue is removed in the same slot.
     - ``top_drr_rate``, ``top_beam_rotation`` (16 Mpps over four beams under beam
       weighted DRR), ``sched_unit`` (6.0 cycles a decision across queue and beam
       turns), and at beam level ``top_shape_mpps`` and ``top_shape_mpps_seed2`` (16 Mpps
       under weighted DRR in the exact beam order)
   * - DR-14
     - A CE-marked packet arrives at a queue whose WRED profile selects it for
       marking. Only ECT(0) and ECT(1) were marked and everything else dropped, so
       a packet marked by an earlier hop was dropped.
     - Lost packets
     - ECN field 11 counts as ECN-capable. A CE packet selected by WRED is forwarded
       unchanged and counted as marked.
     - ``admit_small``, ``admit_full`` (phase 10, CE packets marked and passed unchanged), ``top_ecn_dr14`` (CE, ECT and non-ECT IPv4 and IPv6 copies with scapy checksums) and ``top_ecn_counted`` (CE copies counted as marked in the per-queue and per-beam MARKED counters).
   * - DR-15
     - The sink holds TREADY low until a pop for queue q is unanswered, the host
       writes FLUSH q and then ``CTRL.SOFT_RESET``. deq takes no copy during the
       reset, so the pop and the flush handshake never finish, ctrl waits for the
       FLUSH to answer, and ``STATUS.RESETTING`` never clears.
     - Hang
     - The soft reset no longer waits for a pending ``QUEUE_STATE`` command. qman
       answers it BUSY in the cycle after ``dp_rst``, and the specification bounds the
       reset at 33,000 cycles after the last transfer that it waits for.
     - ``ctrl_registers`` and ``qman_unit`` (a command pending at the reset ends BUSY),
       ``top_reset_flush_stall`` and ``top_reset_flush_stall_seed2`` (BUSY answer, reset bound)
   * - DR-16
     - Two beams of weight 1,500 at 16 Mpps of 64-byte packets, one of them with a
       PIR depth of 8,000 bytes. A decision clears that beam's PIR bit until a
       recheck about 8 cycles later, so it is passed over at its next slot and gets
       3.9% of the bytes instead of 50%.
     - Wrong order, target missed
     - The shaper keeps a spare figure per beam, and for one queue of each beam,
       that a decision lowers by its length, so the bits hold through back-to-back
       decisions. The case measures 50.25/49.75.
     - ``top_shape_wdrr_pbs`` and ``top_shape_wdrr_pbs_seed2`` (shares and the beam order
       apart from beam 13's bucket holds)
   * - DR-17
     - A queue's rate is set to 0 and committed while a charge of the queue that
       read the old bank is in the shaper's pipeline. The charge restores the
       queue's bit after a decision that the commit allowed, so the queue sends two
       packets after the commit instead of one.
     - Bound exceeded (one packet)
     - Not fixed in this release. The known-issues list carries it.
     - Not yet written (a shaper unit test with a charge in flight at the commit)
   * - DR-18
     - An uncorrectable word is met while the 32 copies of a multicast packet are
       enqueued at full traffic. The quarantine waits for a free issue slot of the
       queue manager for about 100 cycles, against the 4 cycles a queue that the
       specification stated.
     - Bound exceeded
     - The specification states the wait under full traffic. Quarantine still takes
       only free slots.
     - ``top_integ_quarantine_mc`` and ``top_integ_quarantine_mc_seed2`` (QUARANTINE 44 cycles after the release, bound 192)
   * - DR-19
     - Five uncorrectable link words stay in chains of quarantined queues. The block
       remembers four reported words, so every scrub pass reports all five again and
       the error log overflows.
     - Lost event, wrong count
     - The specification states the four-word memory and that more words are
       reported again on each pass. The known-issues list carries the repeat.
     - ``top_scrub_four_links`` and ``top_scrub_four_links_seed2`` (each word reported once), ``top_scrub_five_links`` (the log names exactly the five words)
   * - DR-20
     - 400 one-beat copies of two beams close alternately, so the 8 charge slots stay
       in use for about 800 cycles. A commit in that window keeps the written beams
       ineligible for about 800 cycles, and the lateness bound is not derived.
     - Target missed (rate), bound not stated
     - From the commit cycle on, the beam engine checks the beams whose depth was
       written, or a rate written 0, ahead of waiting charges, with every other
       issue left to the charges, so the hold lasts at most 4N + 12 cycles for N
       such beams, as the specification now states. A new non-zero rate holds no
       beam.
     - ``shape_unit``, ``shape_unit_seed2`` and ``shape_unit_seed5`` check every
       commit against 4N + 12 cycles with copies closing (4 and 32 written beams),
       and the shaper's checker asserts the 32-beam figure. The case of 400
       alternating one-beat copies itself is not written.
   * - DR-21
     - After FATAL an idle block writes a 9,216-byte packet whose buffers the broken
       list can no longer give. The writer stalls mid-packet and the soft reset waits
       for it for good.
     - Hang
     - During a soft reset a wait for a buffer or a record longer than 16 cycles
       abandons the packet as a length mismatch, and an enqueue command that waits
       256 cycles for an entry is cleared.
     - ``enq_full``, ``enq_small_records``, ``enq_small_size`` (buffer supply stopped
       mid-packet, records exhausted, qman taking no command), ``top_fatal_jumbo`` and ``top_fatal_jumbo_seed2`` (the packet waiting at FATAL is dropped and the reset completes)
   * - DR-22
     - A read of ``IRQ_STATUS`` one cycle before an event. Two rules of the
       specification gave different cycles for what a read returns.
     - Minor
     - One rule is kept: a read returns what the register holds in the cycle after
       its AR handshake.
     - ``top_irq_read`` (reads swept across META_ERROR, first set read with its AR
       handshake 3 cycles after the first beat)
   * - DR-23
     - A ``COMMIT`` cuts beam b's weight from 1,500 to 500, and the bank copy writes
       the new weight in the cycle of a PIR grant of b, or the cycle before, while b
       has no started turn, a deficit of 0 and a 1,000-byte head. The grant tests the
       head against the old weight and the capture takes it from the new sum, so the
       17-bit deficit wraps to 130,572 and b holds the PIR tier for about 130 KB.
     - Bound exceeded
     - The copy's read of the beam's weight word marks the beam busy, which already
       keeps its grant out of those two cycles. The capture now also tests the head
       against the sum that it takes it from and cancels the decision when it does
       not fit, so the bound no longer rests on that timing. The checker asserts the
       beam deficit bound at every capture and commit.
     - ``sched_unit`` (weight cut at a grant, the beam let into the PIR tier 0 to 5
       cycles after the copy reads its weight word, deficit at most 500)
   * - DR-24
     - The current beam has a started turn, no beam fits, and its head is longer than
       its deficit plus its weight. The second look of the rule adds the weight and
       ends the turn, while the hardware kept the deficit and only ended the turn. With
       a weight of 16 and 64-byte packets the beam sent in every 5th slot instead of
       every 4th.
     - Wrong order, target missed
     - A pass that sends nothing adds the weight of the current beam as well.
     - ``top_stats_flood``, ``top_shape_wdrr`` and the other beam weighted DRR
       scenarios
   * - DR-25
     - Beams 27 to 29 are backlogged with weights of 1,000, 2,000 and 3,000 bytes, and
       a ``COMMIT`` raises beam 27's weight. During the bank copy the turns of beams 28
       and 29 end early. The shaper clears the margin and spare figure of every queue
       at a commit and keeps them clear until the copy is done, so after each decision
       the queue's ``sh_queue_ok`` bit drops for about 7 cycles, and the PIR look
       passes over the beam as one held by a bucket.
     - Wrong order
     - The shaper clears at a commit only the margins and spare figures of the
       queues of beams with a queue written since the last commit, as it does for
       the beams. The scenario then keeps the replayed order through the bank copy,
       but still leaves it about 200 cycles after the copy ends (line 803 of 2,894),
       for a cause not yet found. The known-issues list carries it.
     - ``top_shape_wdrr_weight_traffic`` (known)
   * - DR-26
     - A flush blocks a beam's only backlogged queue while its last pop is still
       unanswered. The beam counted as not backlogged and lost its deficit and turn
       flag, although the rule keeps a beam backlogged while a pop is unanswered.
     - Wrong order
     - An unanswered pop keeps its beam backlogged whether or not the queue is
       blocked.
     - ``sched_unit`` (flush with a pop in flight, deficit 1,300 and turn flag kept
       for 56 cycles until the answer)
   * - DR-27
     - A ``COMMIT`` cuts queue 194's quantum from 30,000 to 500 during its turn. The
       turn keeps what it started with, but the deficit bounds were stated against the
       current quantum or weight, and the checker failed 12 times in
       ``top_shape_drr_shaped``.
     - Bound not stated
     - The specification states both bounds against the quantum or weight that the
       turn started with, and the larger of the old and new value during the bank
       copy. The checker keeps the value that each turn started with.
     - ``top_shape_drr_shaped``, ``sched_unit``
   * - DR-28
     - The specification passed over a beam whose candidate was not known yet, while
       the hardware made the PIR decision wait for a settling beam.
     - Specification and design disagree
     - The wait is kept, because it keeps the replayed order, and it costs no slot
       while the queue manager answers within 8 cycles. The specification states the
       wait and that a later answer delays every PIR decision by the cycles it is late.
       The model's replay must not pass over such a beam.
     - ``top_shape_wdrr_unfinished``, ``top_shape_mpps``
   * - DR-29
     - Beam 12 (weight 30,000) sends 4,000-byte packets from one queue at the reset
       quantum of 1,500 beside two beams of 64-byte packets. The queue rule passes
       every turn that cannot send in the same decision, so beam 12 always has a
       candidate and should send two packets a pass. The hardware adds one quantum per
       engine evaluation, so the beam is marked for the engine during two further
       evaluations, and the PIR look passes over it after one packet.
     - Wrong order
     - A beam marked for the engine counts as settling, so the PIR decision waits for
       its evaluations instead of passing over it. The specification states the wait.
     - ``top_shape_wdrr_jumbo_turn``
   * - DR-30
     - The shaper's description said the commit clears every spare figure, and a
       comment gave the figure in 64-byte units up to 16,320 bytes.
     - Minor
     - The description says that the commit clears the figures of the beams written
       since the last commit, and the comment gives 1,024-byte units up to 15,360 bytes.
     - None (text only)
