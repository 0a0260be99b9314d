Verification
============

The block has one transaction-level reference model, written in Python from
:doc:`interface` alone. The top-level tests run scenarios through a SystemVerilog
testbench in the simulator, and the model turns the same scenario into the expected
per-beam output, drops and counters. The hardest units (alloc, enq, sched, shape) also have
testbenches of their own, and the shared blocks each have a short test. Expected
values come from the model or from a model inside a unit testbench, never from the
design.

``make test`` runs every test listed in ``dv/tests.list``. A test whose status is
``known`` runs and is reported but does not fail the run. Every such test is in the
known-issues list of the README.

Testbench
---------

The top-level testbench is ``tb_top`` in ``dv/tb/``. Its file list ``dv/tb/mtm_tb.f``
reads ``rtl/mtm_top.f`` and adds the testbench, the port checker and the bound
checker of every unit, so every top-level test runs with all concurrent assertions of
the design on. It runs in the simulator and, for the coverage run, under Verilator 5
with ``--timing``. It reads the pcap file in SystemVerilog and needs no DPI-C.

You run one scenario with ``python3 dv/run_tests.py --only <test>``. The test line
names the scenario folder and the seed as plusargs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Meaning
   * - ``+case=<folder>``
     - Scenario folder (``dv/tests/cases/smoke`` when absent)
   * - ``+out=<folder>``
     - Folder for the result files. The runner's ``+outdir`` is used when ``+out`` is
       absent. The folder must exist.
   * - ``+seed=<n>``
     - Seed of every random draw in the testbench (1 when absent). The runner's seed
       sets the random start state of the design.

A run holds ``rst_n`` low for 16 cycles, reads ``ID`` in the first cycle after reset
and polls ``STATUS`` every 16 cycles until ``INIT_DONE`` reads 1. The next cycle is
cycle 0, and every cycle number in the result files counts from it. The testbench
then writes ``BUFFER_BASE`` = 0x8000_0000 unless ``host.txt`` writes that register
somewhere, executes ``host.txt``, reads the counters and prints ``TEST PASSED`` or
``TEST FAILED``. Progress lines name the cycle and every host command as it starts.

Models
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Model
     - Behavior
     - Checks
   * - Stream source (``mtm_tb_source``)
     - Sends the packets of ``packets.pcap`` in order after ``start``, with the TUSER
       and idle cycles of ``meta.txt``. Lanes outside TKEEP carry random bytes.
     - None of its own (the port checker covers the handshake)
   * - Modulator sinks (``mtm_tb_sink``)
     - Drive TREADY from a per-beam probability drawn every cycle for the beam on
       offer, and drive ``xoff``. A scenario can also have the sink raise a beam's
       ``xoff`` bit itself, on a packet start of that beam (see ``xoff_beats.txt``).
       On request, TREADY also follows a pattern of high and low runs, or is held
       low for a set number of cycles at every first or last beat offered.
     - TKEEP all ones on every beat but the last, and contiguous from lane 0 on the
       last. TDEST equal to queue / 8. TDEST and TUSER (error flag aside) constant
       within a packet. The error flag only with TLAST and TKEEP all ones. Color
       never 3. At most 9,216 bytes of a beam leave from the cycle its ``xoff`` bit
       rises until it falls.
   * - AXI4 memory (``mtm_tb_axi_mem``)
     - 8 MB at ``BUFFER_BASE``, random initial contents, responses in order. The
       first read beat comes 96 cycles after AR and a write response 32 cycles after
       the last W beat, by default. With a stall percentage p set, one beat in
       every block of 100/p beats on every channel, at a random place in the
       block, waits one extra cycle, so every window sees the stated share. SLVERR
       or DECERR on chosen read beats, SLVERR on chosen write responses.
     - ID 0, 16-byte INCR bursts of at most 16 beats, aligned to 16 bytes, within one
       256-byte buffer and within the 8 MB window. WLAST on the last beat only. No
       read of a 16-byte word whose write has not had its response.
   * - Host master (``mtm_tb_host``)
     - AXI4-Lite, one access at a time, except that ``wrrd`` runs a write and a read
       together. AW and W go together or in either order, and BREADY and RREADY come
       0 to 2 cycles late, all drawn at random. WSTRB is all ones unless ``wrs`` gives
       it.
     - OKAY on every access
   * - Port checker (``mtm_ports_sva``, bound into ``mtm_top``)
     - Concurrent assertions on the ports
     - Every valid held with its payload stable until ready. Handshake outputs never
       unknown out of reset. ``s_axis_tready``, ``m_axis_tvalid``, AW, W and AR valid,
       BREADY and RREADY low in reset, in the first cycle after it and before
       ``INIT_DONE``. The burst rules above. TKEEP of ``m_axis``. OKAY register
       responses.

A failed check prints ``ERROR`` with the cycle and the port. A run stops with ``TEST
FAILED`` after 20 errors, when no port has moved for 200,000 cycles while the source
offers a beat or a burst is open, or when it passes its cycle limit (5,000,000 cycles
unless ``host.txt`` sets one with ``limit``).

Throughput counters
~~~~~~~~~~~~~~~~~~~

The testbench counts at the ports and writes these raw counts to ``counters.txt``.
``check.py`` computes the rates from them and from ``out.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Name
     - Count
   * - ``tb_cycles``
     - Cycle number at the last counter read
   * - ``tb_s_axis_beats``, ``tb_s_axis_packets``
     - Beats and whole packets taken on ``s_axis``
   * - ``tb_m_axis_beats``, ``tb_m_axis_packets``, ``tb_m_axis_bytes``
     - Beats, packets and bytes (lanes with TKEEP set) sent on ``m_axis``
   * - ``tb_m_axis_error_packets``
     - Packets that ended with the TUSER error flag
   * - ``tb_aw_bursts``, ``tb_w_beats``, ``tb_ar_bursts``, ``tb_r_beats``
     - Transfers on the AXI4 channels
   * - ``tb_w_idle_cycles``
     - Cycles with WVALID low while more beats have entered ``s_axis`` than have left
       on W. It measures gaps in the write stream only in runs without drops.
   * - ``tb_read_errors``, ``tb_write_errors``
     - SLVERR read beats and write responses that the memory returned
   * - ``tb_ar_stalls``, ``tb_aw_stalls``, ``tb_w_stalls``, ``tb_b_stalls``,
       ``tb_r_stalls``
     - Beats that the memory held back one cycle on each channel. Divide by the beat
       count to get the stall share that a run really had.
   * - ``tb_xoff_bytes_max``
     - Most bytes any beam sent while its ``xoff`` bit was set
   * - ``tb_cut_packets``
     - Output packets cut by a hardware reset
   * - ``tb_tready_pulses``
     - High runs of the ``tready pattern``
   * - ``tb_first_holds``, ``tb_last_holds``
     - First and last beats offered on ``m_axis`` that ``tready edges`` held low. A
       one-beat packet counts in both.
   * - ``tb_reset_open_bursts``, ``tb_reset_input_cuts``, ``tb_reset_lite_lost``
     - Hardware resets that found a memory burst open or requested, that cut a packet
       on ``s_axis``, and register accesses that ``rst wr`` or ``rst rd`` cut
   * - ``tb_soft_first_beats``
     - First beats that waited through a ``softrst tight ports`` and were taken in its
       window
   * - ``tb_soft_quiet_checks``
     - Soft resets with ``ports`` after which the quiet ports were checked, because no
       first beat came after the last ``STATUS`` read that saw ``RESETTING`` set

Scenario files
--------------

Each scenario is a folder under ``dv/tests/cases/`` with three input files and an
optional fourth. Lines of ``meta.txt``, ``host.txt`` and ``xoff_beats.txt`` may carry
a comment after ``#``.

``packets.pcap`` is a little-endian pcap file with link type 101 (raw IP). Each record
holds the bytes sent on ``s_axis`` for one packet. The source drives the same TUSER on
every beat of a packet. A record of 0 bytes is sent as one beat with TKEEP zero.

``meta.txt`` has one line per record, ``<tuser> <idle> [keep_error_beat=<n> |
keep_beat=<n>:<keep>]``. The TUSER is 12 hex digits and may claim another length than
the record has. ``idle`` is the number of cycles with TVALID low before the first
beat. With ``keep_error_beat=n``, beat n (from 0) carries a TKEEP with a gap: lane 1 is
cleared when the beat has three lanes or more, otherwise TKEEP is 0x0005. With
``keep_beat=n:keep``, beat n carries the given TKEEP (4 hex digits) instead of its
own. The model drops the packet as a TKEEP fault when that TKEEP is not all ones on a
beat before the last, or on the last beat when it is not contiguous from lane 0 or
covers another number of bytes than the record has left.

``xoff_beats.txt`` lists XOFF rises that the sink raises on an observed beat, one
``<cycle> <beam>`` a line, taken in order. From that cycle on, the first beat of the
next packet of the beam that is not also its last beat sets the beam's bit in the
``xoff`` vector from the following cycle, and the other bits keep their values. The
next ``xoff`` command of ``host.txt`` sets the whole vector again, so it ends the
episode. A rise that has found no such beat by the next ``xoff`` command or by the
end of the run fails the test, because it would leave its headroom check with
nothing to measure.

``host.txt`` is executed line by line. Cycle numbers count from cycle 0 defined under
Testbench and never restart, not even after ``rst``.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Command
     - Action
   * - ``at <cycle>``
     - Waits until that cycle. The next command acts in it. A cycle already passed
       prints a warning and the script goes on.
   * - ``wait <cycles>``
     - Waits that many cycles
   * - ``wr <addr> <data>``
     - Writes a register (hex)
   * - ``rd <addr> <expected>``
     - Reads a register and checks it, unless the expected value is ``-``
   * - ``ind <op> <table> <field> <index> <data> <rc> [<expected>]``
     - Writes ``IND_INDEX``, ``IND_DATA0``, ``IND_DATA1`` and ``IND_CMD``, polls
       ``IND_RC`` until the command is done and checks the return code and, unless it
       is absent or ``-``, the 64-bit result. Operation, table, field and return code
       are names from :doc:`interface` or decimal numbers, the index is decimal and
       the data are hex. A BUSY answer is retried every 100 cycles, up to 1,000 times,
       unless BUSY is the expected code.
   * - ``ind ... nowait``
     - Writes the command as ``ind`` does and goes on without waiting for its answer
   * - ``ind ... sop <n>``
     - Writes ``IND_INDEX`` and the data, waits until the source is 16 cycles before
       its next first beat and writes ``IND_CMD`` with AW and W together, so that the
       write is taken exactly n cycles after that first beat. It fails when the write
       lands in any other cycle, and the source must be idle for more than 16 cycles
       before that packet.
   * - ``indrc <code | any> [<cycles>]``
     - Polls ``IND_RC`` until the pending command has answered and checks its code,
       unless ``any`` is given. It fails when the command is still pending after that
       many cycles (200,000 unless given).
   * - ``xoff <mask>``
     - Sets the ``xoff`` vector (hex) from the next cycle
   * - ``tready <beam or *> <percent>``
     - Sets the chance that a sink takes a beat of that beam in a cycle
   * - ``tready pattern <high min> <high max> <low min> <low max>``
     - From the next cycle on, TREADY of every beam is high for a number of cycles
       drawn from the first range, then low for a number drawn from the second, and
       so on. The per-beam chance still applies in the high cycles. ``1 1 1 1``
       gives one-cycle pulses every other cycle. ``tready pattern off`` ends it.
   * - ``tready edges <first> <last>``
     - Holds TREADY low for that many cycles from the first cycle that a first beat
       is offered, and likewise for a last beat. A one-beat packet waits the larger
       count. ``tready edges 0 0`` ends it.
   * - ``start``
     - The source begins sending
   * - ``drain [<cycles>]``
     - Waits until the source has sent every packet, then for 2,000 cycles (or the
       number given) in a row, counted from the command, without a transfer on
       ``s_axis``, ``m_axis`` or AXI4 and with no burst open. Then it reads the
       counters and writes the result files. A beam shaped below about 50 Mb/s needs
       more than 2,000 cycles between packets.
   * - ``rst``
     - Holds ``rst_n`` low for 16 cycles and resets the memory. The next command acts
       in the first cycle after reset. A packet that the source was sending is sent
       again whole.
   * - ``rst ports``
     - The same, and checks every port while ``rst_n`` is low: AWREADY, WREADY,
       ARREADY, BVALID and RVALID in every cycle, and ``s_axis_tready``,
       ``m_axis_tvalid`` and the memory master's valids and readies from the second
       cycle on
   * - ``rst cycles <n> [...]``
     - Holds ``rst_n`` low for n cycles instead of 16. With 1, exactly one clock edge
       samples it low.
   * - ``rst wr <addr> <data>``, ``rst rd <addr>``
     - Starts that register access and lowers ``rst_n`` in the cycle after its address
       handshake, then checks the ports as ``rst ports`` does and that the access
       ends without a response
   * - ``init``
     - Polls ``STATUS`` until ``INIT_DONE`` reads 1 and writes the default
       ``BUFFER_BASE`` as at the start
   * - ``softrst``
     - Writes ``CTRL.SOFT_RESET``, checks that ``STATUS.RESETTING`` and
       ``CTRL.SOFT_RESET`` read 1, and polls until ``RESETTING`` clears
   * - ``softrst tight``
     - The same, polling ``STATUS`` back to back instead of every 16 cycles, so that
       the next command starts within a register read of the reset's end
   * - ``softrst tight ports``
     - A tight soft reset that also checks the ports. While ``RESETTING`` is set, an
       indirect READ returns BUSY. A first beat that waited through the reset is
       taken after the last read of ``RESETTING`` set and no later than the cycle
       that the first read of it clear returned. Until the next first beat, no
       ``m_axis`` beat and no memory request is offered.
   * - ``softrst ... release <percent>``
     - Sets every sink's TREADY chance to the percentage right after the ``CTRL``
       write has been seen to set ``RESETTING``, so that an output held until then is
       released inside the reset
   * - ``softrst ... within <cycles>``
     - Fails when ``RESETTING`` is still set that many cycles after the write
       (200,000 unless given)
   * - ``softrst ... bound <cycles>``
     - Fails when ``RESETTING`` may have been set later than that many cycles after
       the cycle in which the ``CTRL`` write was taken. The clear lies after the last
       read of ``RESETTING`` set and no later than the first read of it clear, and the
       testbench prints that window. Use it with ``tight``, which makes the window a
       few cycles wide.
   * - ``softrst ... lead <n>``
     - Waits until the source is 16 cycles before its next first beat and takes the
       ``CTRL`` write, with AW and W together, exactly n cycles (1 to 16) before
       that beat is offered
   * - ``softrst ... edges``
     - Checks ``m_axis`` and ``s_axis`` around the ``CTRL`` write, taken in cycle h,
       with the sinks' TREADY at 100%. A packet must be open or a beat taken in h + 1.
       The beats of h + 1 and h + 2 are normal ones, and the beat of h + 2 may be the
       first beat of a new copy. The copy still open after h + 2 ends on its next
       beat with TLAST and the error flag. No other beat
       follows within 64 cycles, and no first beat is taken on ``s_axis`` from h + 2
       on. With ``lead``, the first beat must be offered in h + n. Each write adds a
       line to ``edges.txt``.
   * - ``softrst ... aim [<offset> <resetting>]``
     - Notes the cycle, counted from the ``CTRL`` write, in which the first beat
       that waited through the reset is taken. With an offset, one poll of
       ``STATUS`` is placed with its AR handshake that many cycles from the cycle
       noted by the previous aimed soft reset, and ``RESETTING`` must read as given.
       It fails when the first beat comes in another cycle this time. Use it with
       ``tight ports`` and ``lead``.
   * - ``softrst [tight] sop <n>``
     - Waits for the next first beat taken on ``s_axis`` and starts the ``CTRL``
       write n cycles after the testbench sees it, with AW and W together. The write
       is then taken a fixed number of cycles after that first beat, whatever the
       host's random draws.
   * - ``mem_slverr <n>``
     - Read beat n from now (0 is the next beat the memory offers) returns SLVERR
   * - ``mem_decerr <n>``
     - Read beat n from now returns DECERR, counted as ``mem_slverr`` counts its beats
   * - ``mem_bresp_err <n>``
     - Write response n from now returns SLVERR
   * - ``mem_latency <read> <write>``
     - Cycles from AR to the first read beat and from the last W beat to the
       response, for later bursts
   * - ``mem_stall <percent>``
     - Share of beats on every AXI4 channel that wait one cycle
   * - ``mem_strict <0|1>``
     - With 1, a read burst that covers a word never written since the start of the
       run fails the test
   * - ``counts <queue> <usage> <charged> <beam usage> <free>``
     - Reads ``ADMIT_QUEUE.USAGE`` and ``ADMIT_QUEUE.CHARGED`` of the queue,
       ``BEAM_CAP.USAGE`` of its beam and ``FREE_BUFFERS``, prints them on one line
       and checks each value (decimal) unless it is ``-``
   * - ``atmost <addr> <value>``
     - Reads a register and fails when it is above the value (decimal)
   * - ``limit <cycles>``
     - Cycle limit of the run
   * - ``stats <all | queue q | beam b> [clear]``
     - Takes a ``SNAPSHOT`` (``SNAPSHOT_CLEAR`` with ``clear``) of each entry, reads
       its 26 counters and writes them to ``stats.txt``
   * - ``poll <addr> <mask> <value> [<cycles>]``
     - Reads a register every 16 cycles until its bits under the mask equal the value
       (hex), and fails after the limit (200,000 cycles unless given)
   * - ``errlog <ram> <kind> ... | none``
     - Reads ``ERRLOG_DATA`` until it returns no valid entry, writes the entries to
       ``errlog.txt`` and checks that one entry of each RAM and kind pair was read, or
       none. The count must equal ``ERRLOG_STATUS`` unless that shows an overflow.
   * - ``audit <free | => [<held>] [<mismatch>]``
     - Polls ``AUDIT_STATUS`` until an audit has completed with that free count (``=``
       takes ``FREE_BUFFERS`` as read now), then checks ``AUDIT_HELD`` and the
       mismatch bit unless given as ``-``. A mismatch must have set IRQ_STATUS.AUDIT.
   * - ``irq <0|1>``
     - Checks the ``irq`` output two cycles later
   * - ``unwritten <0|1>``
     - Checks whether beats taken on ``s_axis`` are still waiting to be written on
       W (1) or not (0), and prints their number
   * - ``irqrise <cycles>``
     - Fails unless ``irq`` is high within that many cycles of the end of the
       previous command, and prints the count
   * - ``irq_read <bit> <delay>``
     - Clears the bit, waits until the source is 16 cycles before its next first beat,
       waits the delay and reads ``IRQ_STATUS``. Each trial is a line of
       ``irq_read.txt``.
   * - ``irq_race <bit> <delay>``
     - Clears the bit, waits until the source is 16 cycles before its next first
       beat, waits the delay, clears the bit again and reads it 64 cycles after that
       first beat. Each trial is a line of ``irq_race.txt``.
   * - ``wrs <addr> <data> <wstrb>``
     - Writes a register with the given WSTRB (hex)
   * - ``wrrd <waddr> <data> <raddr> <offset> <mask> <expected>``
     - Writes ``waddr`` with AW and W together and reads ``raddr`` with its AR
       handshake offset cycles after the write's (before it when negative). Fails when
       either handshake misses its cycle, or when the read under the mask differs from
       the expected value (all hex but the offset).
   * - ``wrirq <addr> <data> <n>``
     - Writes a register with AW and W together in cycle h and checks that ``irq``
       keeps its value of cycle h through h + n - 1 and holds the other value from
       h + n to h + n + 3
   * - ``rstwatch [<offset> <init done>]``
     - A hardware reset as ``rst`` that finds the cycle, counted from cycle 0, in
       which ``s_axis_tready`` and BREADY first read 1, and fails unless both rise in
       one cycle within 40,000 cycles, or if RREADY rises before 1,000 cycles after
       that (the scenario stores no packet, so no read burst is presented on AR or outstanding). With an offset, a ``STATUS`` read
       is placed with its AR handshake that many cycles after the rise cycle of the
       previous ``rstwatch``, and ``INIT_DONE`` must read as given. It fails when this
       reset's rise comes in another cycle. It ends as ``init`` does.
   * - ``end``
     - Reads the counters and ends the run. The end of the file does the same.

The testbench writes its results to the run folder.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Content
   * - ``out.txt``
     - One line per packet that left ``m_axis`` with TLAST, ``<first cycle> <last
       cycle> <tdest> <tuser> <bytes> <payload>``. TUSER (3 hex digits) is that of the
       last beat, so it holds the error flag. Bytes counts the lanes with TKEEP set, and
       the payload gives them in hex, byte 0 first. The last beat of an error packet
       carries undefined data. A packet cut by ``rst`` is left out.
   * - ``counters.txt``
     - ``<name> <value>`` in decimal: ``SENT_PKTS``, ``SENT_BYTES``, ``ENQ_PKTS``,
       ``META_ERRORS``, ``DROP_POLICED``, ``DROP_WRED``, ``DROP_THRESHOLD``,
       ``DROP_EXHAUSTED``, ``DROP_AGE``, ``DROP_ERROR``, ``DROP_FLUSH`` and
       ``FREE_BUFFERS``, read after every ``drain`` and at the end, then the
       testbench's own ``tb_`` counts. The last read wins. A run stopped by the
       watchdog has only the ``tb_`` counts.
   * - ``arrivals.txt``
     - The cycle of each packet's first beat, one line per packet in pcap order, up to
       the last packet sent. For a packet sent again after ``rst``, the second time.
   * - ``xoff.txt``
     - ``<cycle> <mask>`` for every ``xoff`` command, with the first cycle that the new
       mask is driven and the mask in 8 hex digits. A rise from ``xoff_beats.txt``
       adds a line ``<cycle> <mask> beat``. Only the lines of ``xoff`` commands
       place the host commands and count as ``xoff<n>`` anchors.
   * - ``resets.txt``
     - ``<first cycle> <last cycle> hard`` for every ``rst`` (the cycles with
       ``rst_n`` low) and ``<write cycle> <done cycle> soft`` for every ``softrst``
   * - ``host_log.txt``
     - ``<line> <command> <first cycle> <last cycle>`` for every command of
       ``host.txt``. For ``wr`` both cycles are the cycle of the later of its AW and W
       handshakes, for ``ind`` and ``softrst`` the first cycle is that of the
       ``IND_CMD`` or ``CTRL`` write, and the last cycle is when the command ended.
   * - ``stats.txt``
     - ``<start> <done> <queue|beam> <index> <clear> <counter 0> ... <counter 25>``
       for every snapshot of a ``stats`` command
   * - ``runs.txt``
     - ``<first cycle> <last cycle> <tdest> <bytes>`` for every run of beats of one
       beam on ``m_axis`` in consecutive cycles, so that a TREADY stall or a change of
       beam starts a new line. It gives the bytes that left in every window exactly.
   * - ``edges.txt``
     - ``<write cycle> <lead> <end> <first beat taken> <trace>`` for every soft reset
       with ``edges``. The end is the offset from the write of the beat that ended the
       open packet, and the first beat taken is the offset of a first beat taken on
       ``s_axis`` after the write (-1 for none). The trace gives ``m_axis`` in h to
       h + 4 as ``offset:flags``, where B is a beat taken, v a beat offered but not
       taken, L is TLAST and E the error flag.
   * - ``errlog.txt``, ``irq_race.txt``, ``irq_read.txt``
     - The error log entries read by ``errlog`` (cycle and hex word), ``<delay>
       <first beat> <clear> <irq rise> <bit>`` for every ``irq_race`` trial, where the
       clear is the cycle of the later of its AW and W handshakes, and ``<delay> <first
       beat> <AR handshake> <bit>`` for every ``irq_read`` trial


``dv/tests/gen_cases.py`` writes every scenario folder except ``smoke``. Besides the
three input files, each folder holds ``checks.txt``, the measurements that the model
must make on the run (table under Reference model), and a ``README`` that names the
scenario and says that its files are generated. Every text file starts with a
comment line. To change a scenario, edit the generator and run it again, which needs
scapy (``python3 -m pip install scapy``):

.. code-block:: sh

   python3 dv/tests/gen_cases.py                 # every scenario
   python3 dv/tests/gen_cases.py drr_example     # one scenario

``dv/tests/gen_shape.py`` writes the ``shape_*`` scenarios the same way, with the
same classes. Each of its scenarios stays below 1 MB, and it refuses to write one
that does not. Its scenarios configure the shadow tables and then write ``COMMIT``,
poll until bit 0 reads 0, wait for COMMIT in ``IRQ_STATUS`` and clear it. Every
commit sits between two ``xoff`` commands with an unchanged mask, so that the checks
can place it. ``dv/tests/gen_out.py`` writes the ``out_*`` scenarios with the same
classes.

The output is the same byte for byte on every run. scapy builds IPv4 and IPv6 UDP
packets with every ECN codepoint, and a packet shorter than its headers is cut to
its length. The IP identification or flow label and the first payload bytes carry
the packet's number, so that every packet of a queue can be told apart at the
output.

The generator places host commands between phases of traffic at cycles that it
estimates from the packets' beats, with a wide margin. It issues ``xoff`` again with
an unchanged mask around a command whose cycle matters, because every ``xoff``
command leaves its cycle in ``xoff.txt``. The model checks these assumptions on every
run and fails the test when a packet could meet a host command that changes its
outcome.

Reference model
---------------

The reference model is ``dv/model/mtm_model.py``. It is written from :doc:`interface`
alone and never reads the RTL. ``dv/model/check.py`` runs it on a scenario and a run
folder and compares its result with the testbench's files:

.. code-block:: sh

   python3 dv/model/check.py dv/tests/cases/<scenario> <run folder>

It prints the counters it expects beside the values read, each measurement that
``checks.txt`` asks for and the first 20 differences, and ends with ``TEST PASSED``
(exit status 0) or ``TEST FAILED`` (exit status 1). A missing or unparsable file is a
failure. The runner calls it as the post command of every top-level test.

The model follows each packet through the block. It applies the intake checks and
the length rules, then admits or drops the packet in arrival order with the
arithmetic of the Admission section and the host writes in force at that time. It
finds the packets hit by ``mem_bresp_err`` and ``mem_slverr`` by counting write
responses and read beats from the command, decides visibility, flush, age and the
resets, and orders every beam by strict priority and DRR.

Timing
~~~~~~

The ports show when a packet arrived and when it left, but not when it was admitted,
became visible or was chosen. The model therefore works with windows. It takes first
beats from ``arrivals.txt``, the cycle of every ``xoff`` command and reset from
``xoff.txt`` and ``resets.txt``, and output cycles from ``out.txt``. A host command
between two commands with known cycles lies between them. These bounds are not
given by the specification. They are wide on purpose, and the scenarios keep their
phases further apart.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Bound used by the model
   * - Admission of a packet
     - Within 400 cycles after its first beat
   * - Packet becomes visible
     - From 2 cycles after its last beat to the write latency plus 3,000 cycles after
       it
   * - Last beat of the last packet of a run
     - Within 4 cycles per beat plus 5,000 cycles after its first beat
   * - Register access, indirect command
     - 2 to 40 cycles, 8 to 1,000 cycles
   * - Decision that chose a sent copy
     - No later than its first beat less the read latency, and no earlier than the
       copy became visible, its beam's XOFF bit was clear, and the copies chosen
       before it on the beam that had not started left room for it within 9,216 bytes
   * - Release of a copy's buffers and record
     - Between the first cycle its beam could be served (or its queue flushed) and its
       last beat

When an outcome depends on timing inside these windows, the model accepts each
outcome that the specification allows, follows the one seen at ``m_axis`` and widens
the range of the counters concerned. This happens only where the specification
leaves the order free, such as a packet that meets a flush handshake.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Payload
     - Every packet on ``m_axis`` equals its pcap record byte for byte and carries
       its beam, queue and color. A packet with the error flag matches up to its last
       beat.
   * - Outcome
     - Every packet is sent or dropped with the reason that the specification names.
       None is missing, none is sent twice.
   * - Order within a queue
     - Always. Copies of a queue leave in arrival order.
   * - Order within a beam
     - Exact where the specification fixes it: when every packet of the beam was
       visible before its XOFF bit cleared, when the beam had one queue, or after the
       beam had gone empty. The model replays strict priority and the DRR rule.
   * - Strict priority
     - Always. No copy is sent ahead of a copy of a higher class that was visible
       before the earliest decision that could have chosen it.
   * - Counters
     - Every counter in ``counters.txt`` equals the model's count, or lies in its
       range. ``FREE_BUFFERS`` is 32,768 once the block has drained.
   * - XOFF headroom
     - At most 9,216 bytes of a beam leave from the cycle its XOFF bit rises until it
       falls. A packet that spans the rise counts one beat per cycle, as an upper
       bound.
   * - Flush
     - A sent copy that was queued before a flush never follows a copy of its queue
       that the flush removed.
   * - Packet starts
     - First beats on ``s_axis`` are at least 6 cycles apart.
   * - Resets
     - A packet may be lost at a reset only if no later packet of its queue left
       before the reset. The counters after a hardware reset count from zero.

``checks.txt`` asks for measurements, one a line:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Measurement and pass rule
   * - ``rate <min> <Gbps|Mpps> [beam <b>] [queue <q>]``
     - Least-squares rate of the first beats of the middle 80% of the packets sent.
       It passes at 99.99% of the target or more, because a rate at exactly the
       design's limit (16 Mpps, which is also all that the input offers) reads a
       few parts per million either side of it.
   * - ``shares <beam> [<percent>] [from <anchor> [<offset>]] [to <anchor> [<offset>]]``
     - Bytes of each DRR queue of the beam, from the beam's first packet until the
       first of its queues runs out, against the queue's share of the quanta. The
       limit is 1% unless given. With ``from`` or ``to``, only the packets whose
       first beat lies in that phase count (anchors as for ``beamrate``).
   * - ``static <beam>``
     - The exact order of the beam must be known, so that a change of timing cannot
       turn the order check off.
   * - ``rotation <beam> ...``
     - While every listed beam still has packets, they are served in one fixed
       rotation.
   * - ``headroom <beam> [<n>]``
     - At least one XOFF episode of the beam saw traffic. With ``n``, the sink raised
       the beam's XOFF on a beat at least n times, and bytes of the beam left after
       every one of those rises.
   * - ``most <counter> <value>``
     - A count of ``counters.txt`` is at most the value (for example
       ``tb_w_idle_cycles``, which holds the gaps on W).
   * - ``closes <n>``
     - At least n copies closed in the cycle after the copy before them, on another
       beam
   * - ``least <counter> <value>``
     - A count of ``counters.txt`` is at least the value, so that a reset check had a
       cut packet, an open burst or a cut access to act on
   * - ``stats all``, ``stats queue <q> ...``, ``stats beam <b> ...``
     - Per entry, the sum of the clearing snapshots and of a last snapshot that did
       not clear lies in the model's range for every counter. With ``all``, each beam
       equals the sum of its queues, and the queues add up to ``ENQ_PKTS``,
       ``SENT_PKTS``, ``SENT_BYTES`` and every ``DROP`` register.
   * - ``quarantine <queue> <first> <may send> <release> <settled>``
     - The queue is quarantined by an uncorrectable word of packet ``first`` once its
       beam is released at cycle ``release``. That copy is dropped with reason error
       (or sent, when ``may send`` is 1), keeps its buffers and may carry the error
       flag. Later copies queued before the release stay in place or are sent,
       arrivals from ``settled`` on are dropped with reason error, and a soft reset
       ends it all.
   * - ``irq_race``
     - Ordered by the clear's offset from the first beat, the bits read back are ones
       then zeros, with both present, so that the sweep crossed the event and no
       clear after a miss set the bit again. Every trial shows a rise of ``irq``, the
       last one is the clear taken 2 cycles after the first beat, which meets the
       event, and the first zero is the clear taken a cycle later.
   * - ``irq_read``
     - Ordered by the AR handshake's offset from the first beat, every read before
       offset 3 returns the bit clear and every read from offset 3 on returns it set
       (DR-22). Reads at offsets 2 and 3 must both be present, so that the sweep
       crosses the event.
   * - ``fatal <n>``
     - Soft reset ``n`` broke the buffer list. From its end to the next soft reset no
       first beat is taken on ``s_axis``, a packet that waited is taken as soon as
       that reset ends, and the error log read back begins with the fatal entry of
       RAM 0, the audit mismatch and the scrub's uncorrectable word 0 of RAM 0, in
       this order.
   * - ``errlog_words <ram> <kind> <n> ...``
     - The error log read back holds entries of each RAM and kind for exactly ``n``
       distinct words, and no other entry
   * - ``fatal_traffic <line>``
     - The poll on that line of ``host.txt`` saw ``FATAL``. From then to the next soft
       reset no first beat is taken, every packet admitted before it leaves whole
       before that reset, and a packet that waited is taken as soon as the reset ends.
   * - ``audit_held <n>``
     - The ``n``-th audit report of the run shows ``AUDIT_HELD`` equal to the
       buffers kept by the quarantined copies in the model and by the packets of
       ``kept`` lines, and its free count plus ``AUDIT_HELD`` is 32,768. A run with
       no such copy fails.
   * - ``kept <packet>``
     - A decrement meets the packet's bad record, which keeps the packet's buffers
       until a soft reset (read by ``audit_held``)
   * - ``wred <queue> <color>``
     - Of the copies of that queue and color that drew, the share selected (dropped
       or marked) lies within four standard deviations plus one of the sum of their
       probabilities. The replay already fixes each copy's outcome.
   * - ``ecn <n>``
     - At least n marked IPv4 copies left, and scapy computes the same checksum for
       each
   * - ``phases <n>``
     - The ``CTRL`` writes of the soft resets fell in at least n phases of the frame
       after a first beat
   * - ``police <policer> ...``
     - Every listed policer colored packets, and every color matched the model
   * - ``police_rate <policer>``
     - Green bytes of the middle 80% of the packets against the CIR times their span.
       They must lie within the CBS plus 9,216 bytes of it, the bound of RFC 2698
       under overload.
   * - ``green_tail <n>``
     - The last n policed packets leave green, in the model and at the output

The model's own test checks the DRR worked example, the 9,216-byte packet behind a
500-byte quantum, the on-list rule, strict priority and the admission arithmetic on
hand-computed cases. Run it with ``python3 dv/model/test_model.py`` or with pytest.

The model covers the shaper by the measurements under Shaping below rather than by
a replay of every bucket. The deficit values of the worked example are checked by the
testbench, from the expected data of ``ind`` commands in ``host.txt``.

Multicast, WRED, ECN and policers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows every copy of a packet. A multicast packet has one copy per beam
of the group mask in force at its first beat, decided in beam order with the later
copy rule of the Admission section, and its chain returns to the free count when the
last of its copies has ended. ``dv/model/wred.py`` keeps the averages, the profile
sets and the LFSR of every admission replay and replays each draw in decision order.
A copy whose outcome the model cannot fix (because a release may fall on either side
of a decision) is followed as it came out, as for unicast admission. Each copy that
leaves must carry the bytes of its packet, marked CE where the model marks the
packet and unchanged otherwise. Independently of the model, ``check.py`` recomputes
with scapy the header checksum of every marked IPv4 copy that leaves and fails the
test on any difference or when scapy cannot be imported.

``dv/model/policer.py`` colors every policed packet at the cycle of its first beat
from ``arrivals.txt``, with the exact arithmetic of the Policers section. A host
command on a policer acts at one cycle between its ``IND_CMD`` write and its end,
taken from ``host_log.txt``, so a packet of that policer within that window, and the
first packet after it within the refill that the window spans, may take either color
and is followed as it came out. The buckets are then moved by the least amount that
explains that color.

``dv/tests/gen_admit.py`` writes these scenarios. With ``--long`` it writes
``police_rate_long`` instead, 150,000 packets to one policer that ``make longrun``
generates into ``build/cases_long`` and runs from ``dv/tests_long.list``, outside CI.
Where the specification leaves a point open, the scenarios assume this:

* The phase of admission's 6-cycle decision frame is not visible at the ports. The
  soft reset sweeps take the phase of each ``CTRL`` write from the last first beat
  before it, modulo 6, which is the frame's phase as long as packets arrive every 6
  cycles, and require all six phases.
* A soft reset may still take a packet whose first beat comes within 8 cycles after
  its ``CTRL`` write, and traffic may restart up to 60 cycles (a poll and a register
  read) before the testbench sees ``RESETTING`` clear.
* A first beat that waits through a soft reset is taken in cycle 0, the first cycle
  with ``RESETTING`` clear, because the specification lets it and the source offers
  it. The testbench brackets cycle 0 between the last ``STATUS`` read that saw
  ``RESETTING`` set and the first that saw it clear, and checks the quiet ``m_axis``
  and memory master only from the cycle it sees the reset end.
* Under a soft reset, a copy removed by a flush counts as a flush drop exactly when a
  ``QUEUE_STATE.PACKETS`` read of 0 lies between the flush's return and the ``CTRL``
  write. A copy refused at a flushed queue counts as one when its admission bound
  (400 cycles after its first beat) ends before the write. Other copies in flight
  may be lost or counted, as the specification leaves free. A flush that no RESUME
  has ended is ended by the next reset, which clears the queue state, so later
  arrivals to its queue are admitted. A packet whose first beat
  came before the write may be linked and counted in ``ENQ_PKTS``, because it is
  received in full.
* Buffer counts are checked through ``FREE_BUFFERS``, ``USAGE`` and ``CHARGED``. The
  specification gives no register for records or entries, so ``mc_exhaust`` shows
  that every entry came back by admitting the full load of entries a second time.
* The specification does not bound how long after ``FLUSH`` returns the removed
  copies give back their references, so ``mc_flush`` reads ``FREE_BUFFERS`` 1,000
  cycles after the command.
* Packets that meet a host write of their policer may take either value, each on its
  own. The model does not check that once one packet has seen the new value every
  later packet does.

Shaping
~~~~~~~

``dv/model/shaping.py`` follows the shadow tables and ``COMMIT`` through
``host.txt``. A WRITE of ``SCHED_BEAM``, ``SHAPE_BEAM``, ``SHAPE_QUEUE`` or
``SHAPE_LINK`` goes to the shadow bank, a write of 1 to ``COMMIT`` bit 0 makes the
whole shadow bank active at one cycle inside the write's window, and a hardware reset
returns both banks to the reset values. The checks then compare what left
``m_axis`` with the settings in force. A rate is a least-squares fit of cumulative
bytes against the first beats of a beam's packets. It leaves out the first 10% and
the last 10% of the packets of the phase, and at least the packets that a full bucket
could have paid for. For that the model replays the bucket from its depth at the
phase's first packet, refilled without a cap and charged at each last beat, and
starts the fit once the replay is down to the largest packet plus 192 cycles (2 us)
of refill, which is what a backlogged beam holds for its bytes in flight and a late
decision. The replay never holds less than the real bucket. A rate is measured only
while the beam is backlogged, so the check fails when the next packet of the beam
may not yet have been visible at a measured packet's first beat.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Measurement and pass rule
   * - ``beamrate <beam|*> <CIR|PIR|LINK> [<percent>] [min] [steady] [from <anchor>
       [<offset>]] [to <anchor> [<offset>]]``
     - The beam's rate (every beam's with ``*``) against the named setting, within
       the percentage (0.5 unless given) either side, or not below it with ``min``.
       ``steady`` skips no bucket, because the bucket was in use when the phase
       began. An anchor is ``start``, ``xoff<n>`` (the cycle of line n of
       ``xoff.txt``, from 0) or ``commit<n>`` (the cycle after the n-th ``COMMIT``
       write after ``from``, the cycle before it after ``to``). The setting must not change inside
       the phase.
   * - ``queuerate <queue> [<percent>] [min] [steady] [from ...] [to ...]``
     - The queue's rate against its maximum rate (``SHAPE_QUEUE.RATE``), measured as
       for ``beamrate``
   * - ``pktrate <Mpps> [from ...] [to ...]``
     - Packets of every beam per second in the phase, fitted as for ``rate``, at
       99.99% of the target or more, or short of it by no more than two decision
       slots (12 cycles) over the fitted span. Memory stalls let the output fall a
       slot behind the 6-cycle grid and catch up, which moves the slope of a short
       phase that much, while one failed slot in 24 (DR-13) is 4%.
   * - ``beamshares [<percent>] <beam> ...``
     - Bytes of each listed beam from the first packet until the first of them sends
       its last, against its share of the beam weights, within 1% unless given
   * - ``wdrr <beam> ... [held <beam> ...] [unfinished <beam> ...] [cir <beam> ...] [resumed|rejoined|newweight <beam> <n>] ...``
     - The exact order of the listed beams, by a replay of the PIR tier's weighted DRR
       from reset on the lengths that each beam sent, until the last of them has sent
       its last packet. The test fails at the first packet that no explanation of the
       decisions allows (see Beam scheduling replay). The beams must have no CIR and
       no other beam may send meanwhile, except a beam under ``cir``. Such a beam has
       a CIR and a PIR of 0 from the first packet on, so each of its packets is a
       decision of the CIR tier, which takes a decision slot and leaves the PIR
       tier's state alone. A beam under ``held`` may be out of the tier
       at any decision, and one under ``unfinished`` wherever the 9,216-byte rule may
       hold it. ``resumed`` needs n holds of the beam in a started turn that it then
       finished, ``rejoined`` n returns after the beam left the list, and
       ``newweight`` n turns started surely on the beam's last new weight, in every
       explanation. Each of them also needs the replay with that rule broken to leave
       the order: a held beam's turn and deficit cleared, a leaving beam's deficit
       kept, or the last weight change left out or moved to the change before it.
   * - ``burst <beam> [from <anchor> [<offset>]]``
     - In every window ``[s, e]`` of ``runs.txt``, the beam's bytes are at most the
       PIR integrated over the window plus the largest PBS plus 9,216 (DR-12). While a
       commit is in flight the higher of the two rates counts. With ``from``, only the
       windows that start at the anchor or later are taken, against the largest PBS
       in force from the anchor on, so a depth cut by a commit before the anchor
       counts at its new value.
   * - ``stopped <beam> from <anchor> [<offset>] to <anchor> [<offset>]``
     - The beam has a CIR and a PIR of 0 throughout the phase, and at most 9,216 bytes
       of it leave in the phase, the packets that were chosen before it began. A
       packet of the beam that was visible before the phase and left after it must
       show that the beam was backlogged.
   * - ``noreset <beam> <n>``
     - In every window that starts at or after the n-th ``COMMIT`` write, the beam's
       bytes are at most the PIR integrated over the window plus 9,216 bytes, twice
       the beam's largest packet and 1,000 cycles of the highest rate. That is what a
       backlogged beam can hold in its bucket (its committed bytes and a late
       decision's refill) plus one packet that overdraws it. The beam must be
       backlogged over its last 10 packets before the commit and the first after
       it. The scenarios set a depth far above this slack, so a bucket that a commit
       refilled to its depth fails the check.

The rules that the specification leaves open are taken as follows. Each is a
question to the specification until it says otherwise.

* A bucket starts full (at its depth) after reset, and a CIR of 0 keeps its beam out
  of the CIR tier for good, even while its bucket still holds tokens. The ``wdrr``
  check of ``shape_mpps`` depends on it.
* A beam's output is bounded by its PIR bucket, which holds when CIR is at most PIR
  and CBS at most PBS, as in every scenario. The specification bounds "a beam's
  output" by "its rate and its depth" without naming the bucket.
* Packets leave ``m_axis`` in the order in which they were chosen, across beams as
  well as within one.
* The exact order of a beam leaves out a class 0 or class 1 queue that has a maximum
  rate, and strict priority does not hold the other classes behind it, because the
  beam passes it over while its bucket is negative. The DRR classes keep their exact
  order, since they wait for a limited queue's tokens.
* The weighted DRR order is exact only for beams that nothing holds, and the ports
  do not show when a bucket holds a beam. ``shape_wdrr`` and ``shape_mpps`` keep the
  beams far from the buckets' limits: no CIR, the PIR at full scale and packets of
  at most 256 bytes. A beam that waits for a pop's answer is never passed over, so
  one queue per beam (``shape_wdrr``) and three (``shape_mpps``) have the same exact
  order.
* A queue waits for tokens while its bucket is negative, whether or not it holds a
  packet. ``shape_queue_wait`` relies on this, because its 255 overdrawn queues are
  empty after their one packet.
* "Not reset" is read as the bucket continuing across the commit. It is seen at the
  ports only as the absence of a burst after the commit, so the scenarios commit
  while the beam is backlogged and its bucket is nearly empty.
* The rate requirement "over 20,000 packets" counts the packets of the run. In
  ``shape_rates_long`` the beams send about 109,000 packets in all and the slowest
  beam about 2,000.

Beam scheduling replay
~~~~~~~~~~~~~~~~~~~~~~

The ``wdrr`` check replays the beam rule of :doc:`interface` (Scheduling across
beams) on the packets as they left ``m_axis``. Each packet is one decision, and the
decisions come in the order of the output. The ports do not show the cycle of a
decision, so the replay gives each one a window. It ends at the packet's first beat
less the read latency, and it starts at the later of the earliest cycle at which
the packet was visible, 6 cycles after the window start of the decision before, and
the cycle at which enough of the beam's earlier packets had left for the 9,216-byte
rule to let this one go.

Within that window the replay keeps every state of the rule that the windows
allow, and drops a state as soon as it would choose another beam than the one that
left. The test fails at the first packet that no state explains, and prints the
beams that the states would have chosen. A state holds the current beam, ``D`` and
the turn flag of every beam, the beams on the beam ActiveList, the earliest cycle of
its last decision, and how far each hold of a listed beam has gone. States that
agree on all of these are merged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - How the replay places it
   * - ``xoff`` rise at cycle R, fall at cycle F
     - The beam is held at decisions from R + 1 to F + 2, and free up to R + 1 and
       from F + 1. Each episode moves once from before to held to after, so a
       beam never comes back to a hold that it left. Beams whose bits rise and fall
       in the same cycles pass one register, so they stand in the same phase at
       every decision.
   * - PIR set to 0 by a commit, restored by a later one
     - Held from the cycle after the first commit's write starts, free up to the end
       of that write. Free from the cycle after the second commit's write starts, and
       held at most until 96 cycles after the poll that reads ``COMMIT`` bit 0 clear.
   * - 9,216-byte rule
     - The beam is out when the bytes of its earlier chosen packets that cannot have
       left by the end of the window, plus its candidate, pass 9,216. For a beam under
       ``unfinished`` it may also be out unless the bytes that can still be unfinished
       at the window start leave room.
   * - The beam's queue runs empty
     - The beam leaves the list, with ``D`` and the turn flag cleared, when none of
       its later packets can have been visible 8 cycles after the window's end. When
       one may have been, both outcomes are kept. A beam that left joins again with
       ``D`` = 0 at a decision at which one of its packets may be visible, and surely
       once one is. All of the beam's later packets count, not only the next one sent,
       because a strict packet that arrives late leaves ahead of packets that were
       already waiting.
   * - Weight change by ``COMMIT``
     - A turn that starts before the commit's write takes the old weight, a turn that
       starts after the poll that reads ``COMMIT`` bit 0 clear takes the new one, and
       a turn in between either of them.
   * - A decision that sends nothing
     - Replayed with the same beams until one is chosen, because it leaves no trace at
       the ports
   * - The chosen beam's next packet may come during its pop
     - Where the beam may either stay on the list or leave it, the next decision may
       also leave it out of its first look, as a beam none of whose queues has a known
       length, and look at it from the second on. The replay keeps this only when the
       first look sends nothing, to hold the explanations down. The beam keeps ``D``
       and its turn flag meanwhile. A decision of the CIR tier in between ends this,
       because the pop's answer is back by then.

Where the specification leaves a point open, the replay takes this reading:

* ``COMMIT`` bit 0 reads 1 until the banks of the shaper and of the scheduler are
  both synchronized, because the register describes them together. The scheduler's
  copy is therefore done by the end of the poll that reads it clear.
* A beam whose ``xoff`` bit falls may still be held at the decisions of the two
  cycles after the fall, because the bit is registered once and the decision takes a
  cycle. The specification states only the rise.
* A packet's decision is no later than its first beat less the read latency, and a
  beam's unfinished bytes fall no faster than 16 bytes a cycle, which gives the
  window start from the 9,216-byte rule.
* A beam's candidate at a decision is the next packet that the beam sent. A strict
  packet that arrives while its beam waits for its turn changes the candidate, so the
  scenarios that send such packets give every packet of a beam the same length, or
  give every strict packet at least the length of the beam's longest other packet.
  A turn that a shorter candidate ends then also ends with the strict one.
* A hold by a bucket that the ports cannot place (``held``) may fall on any
  decision. A check with ``held`` is therefore weaker, and the scenarios place their
  holds with ``xoff``, a PIR of 0 or the 9,216-byte rule instead.

The special cases of the rule are checked by the scenarios below, each against
the replay and against the replay with the rule broken. The memory stalls at random,
so each of them also runs with seed 2, apart from ``shape_wdrr_jumbo_turn`` and
``shape_wdrr_weight_traffic``.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Scenario
     - Stimulus
     - Measured
   * - ``shape_wdrr_hold``
     - Beam 8 with a weight of 20,000 bytes against beams 9 to 11 with 1,500 to
       3,500. The sink raises beam 8's ``xoff`` on one of its packet starts eight
       times, and the host clears it 1,500 cycles later.
     - ``resumed 8 3`` and ``headroom 8 8``
   * - ``shape_wdrr_unfinished``
     - Beam 12 sends 9,216-byte packets with a weight of 30,000 bytes beside beams 13
       and 14 with 64-byte packets and 20,000 bytes each, every queue quantum 30,000
       bytes and every bucket 1 MB deep. The 9,216-byte rule holds beam 12 after each
       packet, and its kept deficit covers two more packets and then ends the turn.
     - ``resumed 12 5`` with ``unfinished 12 13 14``
   * - ``shape_wdrr_jumbo_turn``
     - Beam 12 sends 4,000-byte packets with a weight of 30,000 bytes beside beams 13
       and 14 with 64-byte packets and 6,000 bytes each. Beam 12's one queue keeps the
       reset quantum of 1,500 bytes, so that a queue turn passes to the next turn of
       the same queue within a decision, and two packets fit in 9,216 bytes.
     - The exact order with ``unfinished 12``
   * - ``shape_wdrr_stop``
     - Beam 15 with a weight of 12,000 bytes beside beams 16 and 17 with 2,000. Four
       times a commit sets its PIR to 0 and a later one restores it, each while every
       beam is held by ``xoff``.
     - ``resumed 15 2``, and ``stopped`` between the first pair of commits
   * - ``shape_wdrr_rejoin``
     - Beams 25 and 26 backlogged, and beam 24 with bursts of six 200-byte packets
       1,500 cycles apart, so that its one queue runs empty after every burst
     - ``rejoined 24 8``
   * - ``shape_wdrr_weight``
     - Beams 27 to 29 with weights 1,000 to 3,000 bytes. A commit raises beam 28's
       weight to 6,000 while every beam is held by ``xoff``.
     - ``newweight 28 5``
   * - ``shape_wdrr_weight_traffic``
     - The same beams backlogged while a commit raises beam 27's weight to 2,500
     - ``newweight 27 5``

Long runs
~~~~~~~~~

``make longrun`` writes the long scenarios into ``build/cases_long`` with
``dv/tests/gen_shape.py --long`` and runs ``dv/tests_long.list``. They are kept out
of CI for their length. ``shape_rates_long`` runs every rate from 20 Mb/s to 5 Gb/s
at once for 4.8 million cycles (50 ms), and ``shape_dr9_long`` sends 2,000 packets
of 9,216 bytes on one beam at 5 Gb/s. The CI forms are ``shape_rates_fast``,
``shape_rates_slow`` and ``shape_dr9`` with the same beams and rates.

Statistics, interrupts and integrity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/stats.py`` derives the 26 counters of every queue and beam from the
outcome of each copy, as a range where the outcome is left open. A copy aborted by a
read error or by an uncorrectable word counts as a drop with reason error. The
``MARKED`` counter is 0 until the model has WRED. ``dv/model/integ.py`` gives the
copies of a quarantined queue their outcomes (the ``quarantine`` line of
``checks.txt``), counts the buffers that those copies keep, and checks the interrupt
clear sweep, the error log and the behaviour after ``FATAL``. The model also takes
every copy that waited for 1,024 ticks or more as aged, because the scrub marks a
record aged before its time field wraps.

``dv/tests/gen_integ.py`` writes these scenarios, in the format of the others. Any
test can end with a leak audit by adding ``+audit`` to its line in
``dv/tests.list``. After its script, the testbench then waits for an audit of 32,768
free buffers with nothing held and no mismatch. Most top-level tests marked pass
run with it. The shaping and scheduling scenarios (``top_shape_*``, ``top_sched_*``,
``top_drr_edge_*``, ``top_mpps_*``, ``top_queue_grant_*`` and
``top_wdrr_strict_wait``) and three register timing tests (``top_regs_host_timing``,
``top_regs_reset_ports`` and ``top_regs_poisoned_record``) end without it.

Where the specification leaves a point open, the scenarios assume this:

* An injected error lands in the first RAM write after the arming write, so the
  scenarios arm it in a quiet window right before the packets that should take it.
  For the entry RAM, that word may belong to the packet ahead, so the first copy of
  the queue may still be sent.
* The scrub needs at most 2,000,000 cycles to reach every word, and a word that it
  corrected is never counted again. A copy held in the block keeps its words, so the
  scrub, not the datapath, finds the single-bit errors of ``integ_single``.
* The buffers of a quarantined queue count as held, one record's worth (its length
  in 256-byte buffers) for every copy that was queued before the release and did not
  leave whole. The model learns from ``out.txt`` which copies behind the bad one were
  still sent, so the double-bit scenarios check ``AUDIT_HELD`` against that count.
* The ports do not show when the scheduler chose a copy, so the model cannot tell
  whether a copy queued behind the bad one was chosen before the quarantine flag was
  set. It accepts such a copy as sent or as kept, in queue order, and does not bound
  how many are sent.
* A flushed copy's record is freed without a read, so in ``integ_double_walk`` the
  walk to the chain's tail, not the reader, meets the bad link word. How many
  buffers the stopped walk leaves is not stated, so the scenario requires only a
  mismatch, with the free count that ``FREE_BUFFERS`` shows.
* An audit is not timed by the specification beyond one per quiet window, so
  ``reset_integ`` cannot show that its soft resets fall inside an audit. It places
  them 500 and 20,000 cycles after a 2,000-cycle drain, and its first access follows
  the ``softrst`` poll, up to 16 cycles after ``RESETTING`` clears. The integrity
  unit test makes the access in the first cycle.
* The ``irq`` output may follow ``IRQ_STATUS`` and ``IRQ_ENABLE`` two cycles late.
* The ports cannot place two uncorrectable words in given cycles, so
  ``integ_quarantine_six`` makes its reads and decrements meet their words as close
  together as the host can. The six reads follow one ``xoff`` write, one decision
  apart, and the flush commands behind it bring the decrements among them, under
  16 Mpps of other traffic that keeps the queue manager busy.
  ``integ_quarantine_sweep`` moves a flush in 2-cycle steps across the release of
  another beam instead, so that the read and the decrement meet their words at a
  range of offsets around each other. The ports do not show whether a trial puts
  them in consecutive cycles.
* A flushed queue whose bad record a decrement meets reads ``FLAGS`` 3 (flush and
  quarantine), and 2 after ``RESUME``. The flushed copy counts as a flush drop, and
  its record, left in place, keeps its buffers, which ``AUDIT_HELD`` counts.
* Joining a returned chain of two or more buffers to the buffer list writes the word
  of the list's tail, and that write takes an armed injection. Later chains are
  joined behind it, so the list reaches the bad word once it has handed out the
  buffers that were free ahead of it. ``fatal_traffic`` relies on both, and it fails
  when ``ECC_INJECT`` stays armed or ``FATAL`` is not seen. Records taken one after
  the other in a fresh block are read by the scrub a few words apart in
  ``errlog_close``, and the test passes, only less sharply, when they are not.
* An aborted copy's decrement may meet its bad record again, and the block reports
  a word again once four other words have been reported since. The log of
  ``integ_quarantine_six`` may therefore hold a word more than once, and the check
  counts distinct words.

Review cases
~~~~~~~~~~~~

Six scenarios repeat the failing cases of the design review at the ports.
``shape_wdrr_pbs`` is written by ``dv/tests/gen_shape.py`` and the others by
``dv/tests/gen_integ.py``. Each runs as ``top_<scenario>`` in its own section of
``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Scenario
     - Stimulus
     - Checks
   * - ``reset_flush_stall``
     - The sinks hold TREADY low while 400 packets of 64 bytes to queue 50 fill the
       output path. ``FLUSH`` of queue 50 is written with ``nowait``, ``IND_RC`` must
       still read pending 2,000 cycles later, and ``softrst release 100 within
       34000`` follows. Packets to queue 50 and other beams are sent after the reset.
     - The pending ``FLUSH`` has answered BUSY by the first ``IND_RC`` read after
       ``RESETTING`` clears, and ``RESETTING`` clears within 34,000 cycles of the
       write. ``QUEUE_STATE.FLAGS`` of queue 50 reads 0, and the later traffic passes
       the model's checks and the leak audit.
   * - ``fatal_jumbo``
     - The buffer list is broken as in ``fatal_traffic``. The second round holds
       single buffers up to 12 jumbo packets, less 17 buffers, short of the bad word
       and then sends 24 packets of 9,216 bytes to held queues, so that no buffer is
       returned. ``softrst within 34000`` is written 20,000 cycles after ``FATAL``.
     - ``unwritten 1`` shows beats of a packet still waiting to be written just
       before the soft reset. ``last_before`` places a jumbo packet's first beat
       less than 540 cycles before the poll that saw ``FATAL``, and ``abandoned``
       has the model count that packet as a drop with reason error instead of a
       linked packet. The soft reset completes, ``FATAL`` clears, every packet after
       it is sent, ``FREE_BUFFERS`` reads 32,768 and the audit finds nothing held.
   * - ``shape_wdrr_pbs``
     - Beams 12 and 13 with weight 1,500, CIR 0 and a PIR of 12 Gb/s. Beam 13 has a
       PBS of 8,000 bytes and beam 12 one of 16,384. 8,000 packets of 64 bytes
       alternate between the beams over three DRR queues each and are released
       together.
     - ``beamshares 1.0 12 13``: each beam within 1% of a 50% share, and ``wdrr 12 13
       held 13``, the exact order apart from the decisions at which beam 13's bucket
       may hold it. It runs again with seed 2.
   * - ``integ_quarantine_mc``
     - A bad record heads held queue 72. Six multicast packets to a group of all 32
       beams arrive amid 600 unicast packets at 16 Mpps on beam 1. About 500 cycles
       after the first multicast packet, one ``xoff`` write frees beam 9 and holds
       every other beam, so that queue 72 is the only candidate.
     - ``irqrise 192`` with only ``QUARANTINE`` enabled, ``FLAGS`` of queue 72 reads
       2, ``window`` places the release 400 to 1,152 cycles after the first
       multicast first beat, and ``quarantine`` and ``audit_held`` hold as in the
       other double-bit scenarios.
   * - ``scrub_four_links``, ``scrub_five_links``
     - Double-bit errors are injected into a link word of a 700-byte packet on each
       of four or five held queues, and the beams are released together. The scrub
       then runs for 540,672 cycles, 1.1 times three link passes of an idle block.
     - ``SCRUB_UNCORRECTABLE`` reads the number of words after the reader has met
       them. With four words it still does after the scrub and ``ERRLOG_STATUS``
       shows as many entries. With both, ``errlog_words`` finds entries for exactly
       that many distinct link words and no other entry.

These scenarios add three lines to ``checks.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Measurement and pass rule
   * - ``window <line> <packet> <low> <high>``
     - The command on that line of ``host.txt`` starts between ``low`` and ``high``
       cycles after the first beat of the packet, so that it met the traffic it was
       placed against
   * - ``last_before <line> <first> <last> <span>``
     - The last first beat taken before the command on that line ended belongs to one
       of packets ``first`` to ``last`` and lies at most ``span`` cycles before that
       end
   * - ``abandoned <line>``
     - The packet of that last first beat waits for buffers after ``FATAL``, so the
       next soft reset abandons it. The model counts each of its copies as a drop
       with reason error and none as linked.

Where the specification leaves a point open, these scenarios assume this:

* The quarantine latency is counted from the ``xoff`` write that frees the beam,
  because the ports do not show the cycle in which the reader meets the word. The
  bound allows 2 cycles for the registered ``xoff``, one 6-cycle decision slot, 16
  cycles for the pop's answer, 16 for the reader's record read and check, 4 for the
  one queue waiting for its flag, 128 for the "about 100 cycles" behind the copies
  of one multicast packet, and 2 for ``irq``, rounded up to 192.
* The soft reset bound of 33,000 cycles counts from the last event that the reset
  waits for. The testbench counts from the ``CTRL`` write, so ``within`` adds 1,000
  cycles for the sinks' release, the last output beat and the memory's last
  response.
* ``SCRUB_UNCORRECTABLE`` counts the reports of the reader as well as those of the
  scrub. With five words the specification lets each pass report them again, so
  ``scrub_five_links`` checks only which words the log names.
* The jumbo packet of ``fatal_jumbo`` is the packet that waits 16 cycles for a buffer
  while the soft reset is pending. Its beats after ``FATAL`` are still offered by
  the source, so it is abandoned rather than lost in step 4.
* The buffers that the block holds in hand when the list breaks are not visible at
  the ports. Without the 17 extra single buffers the list broke 19 buffers into a
  jumbo packet and the packet was still written whole, so ``unwritten 1`` guards
  against a change that moves the break out of reach.

Repair cases
~~~~~~~~~~~~

These scenarios cover flushes that meet arriving copies, uncorrectable entry and
record words met by pops and removals, many quarantines at once, ``AGE_LIMIT`` 0 after
the scrub has marked a record aged, a soft reset right after a long flush, and a
one-cycle ``rst_n`` pulse. ``dv/tests/gen_repairs.py`` writes them, and each runs as
``top_<scenario>`` in its own section of ``dv/tests.list``. Every one of them sets
``mem_strict 1`` and runs the end-of-test audit. The scenarios of the integrity
family check the values that :doc:`interface` gives directly in ``host.txt``, and the
others are also checked by the model.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Scenario
     - Stimulus
     - Checks
   * - ``repair_flush_arrival``
     - 22 packets of 64 bytes to idle queue 42, 3,000 cycles apart. ``FLUSH`` of the
       queue is placed with ``sop`` 0 to 19, 22 and 25 on each packet in turn, and
       ``RESUME`` follows 300 cycles later, once the copy has met the flag.
     - After each ``RESUME``, ``counts 42 0 0 0 32768`` and ``FLAGS`` 0. Every copy
       counts in ``DROP_FLUSH`` (22 at the end).
   * - ``repair_flush_arrival_held``
     - The same on queue 51, whose beam 6 is held by XOFF. Before each 64-byte packet a
       copy of 700 to 1,500 bytes is queued, so that the flush meets the arrival
       behind a longer head.
     - The same counts after each ``RESUME``, no underflow assertion, and 44 flush
       drops at the end.
   * - ``repair_entry_removal``
     - ``ECC_INJECT`` 0x112 (entry RAM, two bits). Three copies of 1 to 200 bytes to
       queue 84 of held beam 10, the third of which takes the injection, then a
       fourth, and copies to queue 85 of the same beam and to queue 26. ``FLUSH`` of
       queue 84 while XOFF still holds.
     - ``FLUSH`` returns OK, ``FLAGS`` reads 3, ``QUARANTINE`` is raised,
       ``SCRUB_UNCORRECTABLE`` and ``ERRLOG_STATUS`` read 1 (one entry of RAM 2,
       kind 1), at most 2 flush drops and no error drop. ``RESUME`` returns OK and
       leaves ``FLAGS`` at 2. Queues 85 and 26 empty after the release, a later
       arrival to queue 84 is the only error drop, the audit finds no mismatch and
       the log stays empty. After the soft reset every buffer is free.
   * - ``repair_entry_pop``
     - The same copies, but XOFF falls so that a pop meets the bad word. ``FLUSH`` of
       queue 84 once ``QUARANTINE`` is raised.
     - ``FLUSH`` returns OK, removes nothing (``DROP_FLUSH`` 0) and ``FLAGS`` reads
       3. The other checks are those of ``repair_entry_removal``.
   * - ``repair_mc_quarantine_8``, ``_16``, ``_32_flush``
     - ``ECC_INJECT`` 0x111 (record RAM, two bits). A multicast packet of 1 to 2,000
       bytes to group 11 (8, 16 or 32 beams spread evenly, class 2), held by XOFF,
       takes the injection. A second packet to the group and one to queue 5 of the
       last beam of the group follow, and then every beam is released. In the 32-beam
       case that queue is flushed and resumed twice while the quarantines are made.
     - Every queue of the group reads ``FLAGS`` 2, ``SCRUB_UNCORRECTABLE`` and
       ``ERRLOG_STATUS`` read 1, and every copy of the bad packet is one error drop.
       A later unicast packet to each queue of the group is refused with reason
       error, and later packets to the other queue are sent. One flush drop in the
       32-beam case.
   * - ``repair_age_zero_3``, ``_8``
     - ``TIME_TICK`` 140 and ``AGE_LIMIT`` 3 or 8. Three copies on held beam 12 wait
       110,000 cycles, which covers a whole record scrub pass after they passed the
       limit. ``AGE_LIMIT`` 0 is then written and XOFF released.
     - Every copy is sent and ``DROP_AGE`` reads 0.
   * - ``repair_softrst_flush_300``, ``_1200``
     - 300 or 1,200 copies of 64 bytes held in queue 58 by XOFF. ``FLUSH`` of the
       queue, and ``softrst tight bound 33000`` as soon as it returns OK. Traffic
       follows the reset.
     - ``RESETTING`` clears within 33,000 cycles of the ``CTRL`` write, the queue is
       empty and not flushed, its counts are 0, and the later traffic passes the
       model's checks.
   * - ``repair_reset_pulse``
     - ``TIME_TICK`` 1 and ``IRQ_ENABLE`` 0xFFF under traffic on random queues, then
       ``rst cycles 1`` while the traffic goes on. It runs with seeds 1 and 2.
     - No assertion fires, ``ID`` reads correctly in the first access,
       ``TIME_TICK`` reads 96 and ``irq`` is low after initialization, and the
       traffic after the reset passes the model's checks.

``RESUME`` is held back 300 cycles in the flush scenarios, so that the flag is still
set when the copy is decided and linked, about 28 cycles after its first beat. A
``RESUME`` right after ``FLUSH`` returns lets the copy in as a normal arrival, and the
scenario would then test nothing.

The integrity scenarios leave some outcomes open, so they check ranges or the state
that must hold whatever happened. Which of the copies ahead of the bad entry word a
removal takes is not given, so ``repair_entry_removal`` allows up to two flush
drops. Copies of the second multicast packet that the scheduler chose before their
queue was quarantined are sent, so the sent count of the multicast scenarios is not
checked.

The model applies the ``AGE_LIMIT`` that is in force when a copy can first reach the
reader, not the one at its enqueue, and a limit of 0 there passes the copy whatever
the scrub marked.

Decision rate and queue grants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_rate.py`` writes the scenarios below, which hold the beam order, the
16 Mpps target and the queue grant together. Each runs as ``top_<scenario>`` in its
own section of ``dv/tests.list``. The ``mpps`` scenarios send 64-byte packets with a
first beat every 6 cycles on ``s_axis`` while the block sends, the memory answers
reads 96 cycles after AR and stalls one transfer in ten on every channel, and
``m_axis_tready`` stays high. Each 16 Mpps scenario runs with seeds 1 and 2, apart
from the later draws of the random queues, the queues in turn and the commit rounds of
classes 3 to 7, which run with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Scenario
     - Stimulus
     - Checks
   * - ``wdrr_strict_wait``
     - Beams 0 and 1 with weight 9,000 bytes and no CIR, held by ``xoff`` while beam
       0 gets two 100-byte copies in class 0 and three in class 1 and beam 1 three in
       class 0, then released together
     - ``beamorder 0 0 0 0 0 1 1 1`` and ``wdrr 0 1``
   * - ``wdrr_strict_random``
     - Beam 0 (class 0, weight 9,000) and beam 1 (class 1, weight 5,500), one queue
       each. Bursts of 2 to 6 copies of 64 to 1,000 bytes alternate between the beams
       behind ``xoff``, about 30 weights of each. It runs with seeds 1 and 2.
     - ``wdrr 0 1`` and ``beamshares 1.0 0 1``
   * - ``wdrr_drr_random``
     - The same with one DRR queue in class 2 on each beam. It runs with seeds 1 and
       2.
     - ``wdrr 0 1`` and ``beamshares 1.0 0 1``
   * - ``mpps_drr_classes``
     - 4,000 packets to the six DRR classes of beam 6 in turn, so that each queue
       holds 0 or 1 copy
     - ``rate 16 Mpps``
   * - ``mpps_random_queues``
     - 4,000 packets, each to one of 64 queues drawn at random among the 256
     - ``rate 16 Mpps``
   * - ``mpps_random_queues_b``, ``mpps_random_queues_c``
     - The same with two other draws of the 64 queues and of the packets' order
     - ``rate 16 Mpps``
   * - ``mpps_queues_in_turn_a`` to ``mpps_queues_in_turn_d``
     - 4,000 packets to 64 queues drawn at random among the 256, in turn. The four
       draws were picked among 48 as those whose rate showed a lost decision slot,
       because most draws keep 16 Mpps even when slots are lost.
     - ``rate 16 Mpps``
   * - ``mpps_strict_bursts``
     - Four beams drawn at random get weights of 300, 600, 900 and 1,200 bytes and
       keep no CIR. 2,400 packets come in bursts of one to four to a beam drawn at
       random among them, each to its class 0 queue with probability 1/4 and to its
       class 2 queue otherwise, so that strict arrivals meet beams moving to their
       next queue.
     - ``rate 16 Mpps``
   * - ``mpps_group``
     - 150 multicast packets to a group of all 32 beams, every copy in class 2
     - ``rate 16 Mpps``
   * - ``mpps_commit``
     - 3,000 packets to class 2 of each beam in turn. The PIR of beams 0, 9, 18 and
       27 is written to 8 Gb/s before the run and ``COMMIT`` 6,000 cycles in, so
       that the scheduler copies its banks under traffic.
     - ``rate 16 Mpps`` and ``pktrate 16`` over the run, and ``pktrate 16`` over
       the first beats from 200 to 1,200 cycles after the ``COMMIT`` write
   * - ``mpps_commit_rounds``
     - 4,000 packets to class 2 of each beam in turn. The PIR of beams 0, 9, 18 and
       27 is written to 4 or 8 Gb/s and committed 12 times, each ``COMMIT`` as soon
       as the copy before it is done, so that a copy runs through the measured span
     - ``rate 16 Mpps``
   * - ``mpps_beams``
     - The packets of ``mpps_commit_rounds`` with no rate written or committed
     - ``rate 16 Mpps``
   * - ``mpps_commit_class<c>``, ``c`` 0 and 2 to 7
     - 4,000 packets to class ``c`` of each beam in turn. From 1,000 cycles after the
       first packet, each round writes the PIR of four beams drawn at random (8 Gb/s
       and 9 Gb/s in alternate rounds), writes ``COMMIT`` and polls until
       bit 0 reads 0, and the next round starts at once. The 24 rounds outlast the
       input even if every copy took only the 1,030 cycles of an idle block, so the
       last ones fall after every measured copy. Every class gets the same packets
       and the same draws, and class 0 is the control without DRR. Classes 0 and 2
       run with seeds 1 and 2.
     - ``rate 16 Mpps``, and ``last_before`` on the last poll, which fails when the
       rounds end before the last packet's first beat
   * - ``mpps_queue_drr``, ``mpps_queue_strict``
     - 3,000 packets to queue 98 (class 2 of beam 12) or queue 160 (class 0 of beam
       20)
     - ``rate 9.8 Mpps queue <queue>``
   * - ``queue_grant_class0``, ``queue_grant_class1``
     - Queue 24 (class 0) at 3 bytes a cycle or queue 41 (class 1) at 2.25 bytes a
       cycle, with a depth of 1,600 bytes. Every other queue keeps the reset rate,
       so no other queue waits for tokens. 100,000 cycles of the rate in packets of
       64 to 1,500 bytes are queued behind ``xoff`` and released, which takes the
       run across six full passes of the shaper.
     - ``queuegrant <queue> 22`` and ``queuerate <queue> 0.5``
   * - ``queue_grant_fast``
     - Queue 24 at 11.16 bytes a cycle with a depth of 1,600 bytes (143 cycles of
       its rate), a backlog of 10,000 cycles and then 50,000 cycles of input 5%
       above the rate
     - ``queuerate 24 0.5``

You print the rate figures of a run with ``python3 dv/tests/perf_table.py <run
folder>``. It reads the check log of every test of the Performance section (the
``rate_128`` to ``rate_mix`` scenarios for 10 Gb/s and the ``mpps`` scenarios above)
and prints one row per ``rate`` or ``pktrate`` line, with the figure, the target and
whether the check met it. A test whose figures cannot be read gets a row marked
``ERROR``, and the script then exits with 1. That is the case when a test has no check
log, when the log is older than the simulation log or ends without a verdict, or when
a rate line cannot be read.

These scenarios add two lines to ``checks.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Measurement and pass rule
   * - ``beamorder <beam> ...``
     - The beams of the copies that left ``m_axis``, in order, are exactly the list
   * - ``queuegrant <queue> <cycles> [from ...] [to ...]``
     - The queue's bucket is replayed on the first beats of its copies, full at the
       first copy of the phase and charged with each copy's length. No copy may
       leave before the tokens of the copy ahead of it have returned. Each copy that
       waited for tokens must leave within the given cycles of the earliest such
       copy, and the earliest no more than 24 cycles after its tokens returned. A
       copy is not judged when its first beat follows the last beat of the copy
       ahead, when its packet arrived during the phase, or when its tokens returned
       less than 24 cycles after the copy ahead, because the queue's own pop and
       charge then hold it. No other queue may send in the phase.

The ``queuegrant`` check rests on these readings of the ports:

* The cycles from a decision to its first beat are the same for every copy while
  the output is idle and the memory does not stall, so the first beats carry the
  spacing of the decisions. The ``queue_grant`` scenarios leave the memory at its
  fixed latency without stalls for that reason.
* The ports do not show the fixed cycles from a grant to the decision that uses it,
  so the check takes the earliest copy as that pipeline and bounds it by four
  decision slots (24 cycles). A grant that is late for every copy alike therefore
  still fails.
* With one queue waiting, a grant is late by at most 16 cycles (the Eligibility
  table of :doc:`interface`), and the decision then waits for the next 6-cycle slot.
  The scenarios allow 22 cycles above the earliest copy, which still fails the
  grants that a full pass of the shaper delayed by hundreds of cycles.
* At 11.16 bytes a cycle the output is often busy with the copy ahead, which hides
  the decision cycle, so ``queue_grant_fast`` checks the rate alone.

Queue lateness with many queues waiting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_late.py`` writes three draws of one scenario, ``late_queues_a`` to
``late_queues_c``, which run as ``top_late_queues_a`` to ``top_late_queues_c``, and the
two flood scenarios described at the end of this section. Each of the three draws
gives the 64 class 0 and 1 queues a rate drawn from 0.031 to 0.0625 bytes a cycle and
a depth of 356 bytes, so that every queue waits for tokens after each copy and the
queue condition may be granted 96 cycles late (1.5 cycles for each of the 64 waiting
queues). The beams and the link keep their reset values. 150,000 cycles of each rate
in packets of 64 to 256 bytes are queued behind ``xoff`` on every beam, in the order
of a steady grant at the rates, and then released. The run lasts about 155,000
cycles after the release, which spans several full passes of the shaper with bit 13
of the time both low and high. The memory answers reads 20 cycles after AR without
stalls, and ``m_axis_tready`` stays high.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Measurement and pass rule
   * - ``queuelate <queue> ... [beside <queue> ...] [from ...] [to ...]``
     - Each listed queue's bucket is replayed on the first beats of its copies, full
       at its first copy of the phase. For every copy that waited for tokens, the
       departure is its first beat less the queue's bytes sent before it divided by
       the rate. Each departure must lie within an allowance, given below, of the
       earliest departure of its queue. No queue outside the list and the
       ``beside`` queues may send in the phase.
   * - ``queuerate <queue> 0.5 steady from <release> 5000``
     - The queue's rate holds within 0.5% from 5,000 cycles after the release, by
       which every bucket has spent its depth

A copy that waited departs from a steady grant by the lateness of its grant and the
jitter of the output, because the fixed cycles from grant to first beat drop out of
the difference. The allowance of a copy is the sum of these terms:

* The lateness bound of the Eligibility table of :doc:`interface` for the number of
  listed queues, 96 cycles for 64.
* 6 cycles, because the decision waits for the next decision slot.
* 8 cycles for the pop answer, the window that the beam scheduling replay also takes.
* For every other copy whose beats on ``m_axis`` fall in the span that the allowance
  reaches back from the copy's first beat, 10 cycles and those beats. The other copy
  takes a decision, and with strict classes the next decision of the PIR tier can
  wait for its pop answer and the 2 cycles that load its beam's next queue. Its beats
  then hold the output. The span grows with each copy that it takes in, until no
  further copy is reached.

A copy with no other copy in its span is therefore allowed 110 cycles, and one behind
two 256-byte copies 162 cycles. The copies of the ``beside`` queues add their beats,
but only the first of them adds its 10 cycles. The check is meant for ``beside``
queues that never wait for tokens and whose beam is served only when no other beam
with a listed queue is eligible, so that at most one of their decisions falls between
a grant and the decision that uses it.

The ``late_queues`` scenarios have more copies per queue than 100,000 cycles of the
lowest rate would give, so that ``queuerate`` still fits 20 copies once the full
buckets of the release are spent.

The flood scenarios test the same bound while the shaper synchronizes its banks after
``COMMIT`` under load.

* ``late_flood_commits`` draws the 64 rates in the same way, and one beam at random
  as the flood beam. Every other beam gets a CIR and a PIR of 2^24-1 and a CBS and a
  PBS of 16,384 bytes, so that it is served in the CIR tier. 75,000 cycles of each
  rate, and at least 22 packets, are queued behind ``xoff`` and released. From the
  release, 16-byte packets to classes 2 to 7 of the flood beam in turn arrive one
  every 6 cycles for 80,000 cycles, so that decisions come at 16 Mpps. Meanwhile 40
  rounds write the flood beam's PIR to 15.0 and 15.5 bytes a cycle in turn, write
  ``COMMIT`` and poll until bit 0 reads 0. The memory answers reads 20 cycles after
  AR and writes 4 cycles after the last W beat, without stalls. Its check is
  ``queuelate`` on the 64 queues, with the flood beam's classes 2 to 7 ``beside``
  them, from the release.
* ``late_flood_steady`` is the same input without the rounds of commits, which shows
  that the allowance holds for the flood without them.

Their spans are shorter than those of the ``late_queues`` scenarios, to keep each
folder below 1 MB, and they check no rate.

Register and reset cases
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_regs.py`` writes the scenarios below, which place register accesses,
resets and read responses in exact cycles. Each runs as ``top_<scenario>`` in its own
section of ``dv/tests.list``. In the table, h is the cycle of the later of the AW and W
handshakes of the write concerned.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Scenario
     - Stimulus
     - Checks
   * - ``regs_host_timing``
     - Writes of ``IND_DATA0`` with the read's AR in h - 1 to h + 2. Writes with
       WSTRB 0, 0x2, 0x5 and 0xA. Clears of ``IRQ_STATUS`` read in h and h + 1.
       ``IRQ_ENABLE`` and ``IRQ_STATUS`` writes with ``CMD_DONE`` set. ``IND_CMD``
       written with WSTRB 0 and 0x1. ``IND_DATA0`` and ``IND_INDEX`` written while a
       WRITE and a READ of ``ADMIT_QUEUE.RESERVED`` are pending. Two ``COMMIT``
       writes, the second followed by a third while bit 0 reads 1. Writes in the
       first cycles after ``rst``.
     - ``wrrd``, ``wrirq`` and ``rd`` in the testbench (no model run)
   * - ``regs_reset_ports``
     - Three ``rstwatch`` resets, the second and third with a ``STATUS`` read one
       cycle before and in the cycle of the readies' rise
     - ``rstwatch``
   * - ``regs_softrst_edges``
     - Three rounds of 60 packets of 400 bytes to queue 28 with the sinks at 50%,
       then at 100%, and a ``softrst tight ports edges`` placed 1, 2 and 1 cycles
       before a first beat
     - ``edges`` and the model
   * - ``regs_softrst_zero``
     - Three soft resets of an idle block written 2 cycles before a first beat is
       offered. The second and third place ``aim -2 1`` and ``aim -1 0``.
     - The waiting first beat is taken in cycle 0, and the model
   * - ``regs_datapath_errors``
     - DECERR on the first read beat of a 300-byte copy and on beat 100 of a
       9,216-byte copy, behind ``xoff``. Ten packets with a ``keep_beat`` TKEEP,
       seven of them faults, between packets without one.
     - The model, ``DROP_ERROR`` and ``FREE_BUFFERS``
   * - ``regs_poisoned_record``
     - A green 1,000-byte packet held by ``xoff`` whose record takes a two-bit
       ``ECC_INJECT``, then released
     - Quarantine flag, ``DROP_ERROR``, ``audit = 4 0`` and ``FREE_BUFFERS`` after
       a soft reset (no model run). The color of the drop is free.

Where the specification leaves a choice, the scenarios take it as follows:

* A first beat offered in h + 1 of a ``CTRL`` write may be taken or not, and either
  is accepted. A packet taken then is lost in step 4 of the soft reset.
* ``COMMIT`` reads 0 after a hardware reset, so bit 1 starts at bank 0.
* The edges of a soft reset are checked with TREADY high, because a beat offered in
  h + 2 and not taken must stay stable and could not end the packet in h + 3.

Mixed beam scheduling
~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_sched_mix.py`` writes scenarios that mix what the scenarios above
take one at a time. Each runs as ``top_<scenario>``. The memory answers reads 96
cycles after AR and stalls one transfer in ten on every channel, and every weighted
DRR order is checked from reset by the replay, with ``unfinished`` on every PIR beam
whose packets are longer than 64 bytes.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Scenario
     - Stimulus
     - Checks
   * - ``sched_mix_tiers``
     - Beams 2 and 5 with a CIR of 1 and 0.5 Gb/s and a PIR of 0 beside beams 3, 4
       and 6 with weights of 1,500, 3,000 and 4,500 bytes, each with three DRR queues
       of quanta 300, 700 and 1,100 bytes. Packets of 64 to 512 bytes are queued
       behind ``xoff`` and released.
     - ``wdrr 3 4 6 ... cir 2 5``, ``beamrate`` CIR of beams 2 and 5 within 1%,
       ``shares`` of the PIR beams within 3%
   * - ``sched_mix_classes``
     - Beams 8 to 10 with weights of 2,000, 3,500 and 6,000 bytes, each with classes
       0 and 1 and three DRR queues of quanta 256, 512 and 1,024 bytes, and one
       packet length a beam (128, 200 and 320 bytes). Strict bursts arrive after the
       release while the DRR queues are backlogged.
     - ``wdrr 8 9 10``, ``shares`` within 3%
   * - ``sched_mix_xoff``
     - Beams 16 to 19 with weights of 1,000 to 6,000 bytes stay backlogged while the
       host sets a random ``xoff`` mask over them 64 times, 300 to 1,200 cycles
       apart. It runs with seeds 1 and 2.
     - ``wdrr`` with ``resumed 18 3`` and ``resumed 19 3``, ``headroom`` of every beam
   * - ``sched_mix_commit``
     - Beams 20 to 23 with weights of 1,500 to 4,500 bytes and three DRR queues each
       stay backlogged while one ``COMMIT`` raises beam 21's weight to 6,000, lowers
       beam 23's to 1,000 and changes the quanta of beam 20
     - ``wdrr`` with ``newweight 21 5`` and ``newweight 23 5``
   * - ``sched_mix_sizes``
     - Beams 12 to 15 with weights of 1,000 to 5,000 bytes, each with a DRR queue of
       64-byte packets and one of 1,500-byte packets at quanta of 1,500 bytes, so that
       a beam whose weight is below its candidate ends its turn at once. The rule
       itself moves beam 12's byte share by 1.1% over the 40 turns of the run, so no
       share is checked.
     - ``wdrr 12 13 14 15``
   * - ``sched_mix_mpps``
     - 2,400 packets of 64 bytes at 16 Mpps in bursts of one to four to beams 24 to
       27 drawn at random, a quarter of them in class 0 and the rest in class 2, with
       weights of 300 to 1,200 bytes, so that the beams run empty and join again
     - ``rate 16 Mpps`` and ``wdrr 24 25 26 27``

Beam order windows
~~~~~~~~~~~~~~~~~~

``dv/tests/gen_sched_order.py`` writes scenarios in which a backlogged beam that
nothing holds has no final candidate for a while: a DRR walk that takes failed
turns, the cycles after its ``xoff`` bit falls, a strict arrival or a negative strict
bucket that moves it to another class, the bank copy after a ``COMMIT``, and a DRR
queue alone on its list that gains its quantum one evaluation at a time. Each runs as
``top_<scenario>`` and is checked by ``wdrr`` on its beams from reset. Apart from
``sched_order_release``, the link bucket is 4,096 bytes deep at the reset rate, so
the 9,216-byte rule never holds a beam and no check needs ``unfinished``. The memory
stalls one transfer in ten in every scenario but the walks and the release.
``sched_order_xoff_flow``, ``sched_order_strict_arrival``, ``sched_order_commit``,
``sched_order_lone_join`` and ``sched_order_xoff_lone`` also run with seed 2.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Scenario
     - Stimulus
   * - ``sched_order_walk``, ``sched_order_walk_2``
     - Beams 3, 9, 16, 17, 18 and 29 with weights of 627 to 5,635 bytes and DRR
       quanta of 300 to 3,000 bytes. 300 packets of 1 to 1,500 bytes to every class
       are queued behind ``xoff`` and released. Two draws of the packets.
   * - ``sched_order_walk_heads``
     - The same beams, with beam 16's class 1 copies of 118 and 86 bytes and DRR heads
       of 1,149, 1,480 and 940 bytes in classes 3, 5 and 7 at quanta of 300, 400 and
       1,000 bytes. After the 86-byte copy its turn holds 1,353 bytes, and the
       940-byte copy must leave next.
   * - ``sched_order_release``
     - Beams 16 and 21 with weights of 3,290 and 2,506 bytes and a link bucket of 64
       bytes at half a byte a cycle. 24 copies behind ``xoff``, beam 16's DRR heads of
       874, 1,020, 786, 655 and 681 bytes joining in classes 3, 7, 2, 6 and 4, and beam
       21's in classes 0 to 7. Both bits fall in one cycle, and the first copy must be
       beam 16's 786-byte copy.
   * - ``sched_order_xoff_flow``, ``sched_order_xoff_walk``
     - Beams 8 to 11 stay backlogged while the host holds one or two of them by
       ``xoff`` for 150 to 500 cycles, 30 times. Quanta of 1,500 to 3,000 bytes, so
       that no DRR walk takes a failed turn, or of 200 to 900 bytes.
   * - ``sched_order_strict_arrival``
     - Beams 4, 5 and 6 with DRR packets of 64 bytes to 1,000, 1,200 or 1,500 bytes and
       quanta of 1,500 to 3,000 bytes. Bursts of class 0 or class 1 packets of the
       beam's longest length arrive while the DRR queues are backlogged.
   * - ``sched_order_strict_bucket``
     - Beams 12, 13 and 14 with one packet length each, a class 0 queue limited to
       1 Gb/s with a 1,024-byte bucket, and class 1 and DRR queues backlogged behind it
   * - ``sched_order_commit``, ``sched_order_commit_walk``
     - Beams 20 to 23 stay backlogged while one ``COMMIT`` changes two weights and the
       quanta of two beams and a second restores the weights. Quanta as in the
       ``xoff`` pair.
   * - ``sched_order_lone``, ``sched_order_lone_join``
     - Beam 24 with a weight of 4,000 bytes and one DRR queue of 1,000 to 1,500-byte
       packets at a quantum of 100 bytes, beside beams 25 and 26. Beam 24 is released
       from ``xoff`` with the others, or its packets arrive while the others send.
   * - ``sched_order_xoff_lone``
     - Beam 8 with a weight of 8,000 bytes and one DRR queue of 1,000 to 1,500-byte
       packets at a quantum of 200 bytes joins while beams 9 and 10 send. The sink
       raises its ``xoff`` on one of its packet starts twelve times, and the host
       clears it 600 cycles later. The check asks for ``resumed 8 3``.

Strict class races
~~~~~~~~~~~~~~~~~~

``dv/tests/gen_strict_race.py`` writes scenarios in which a strict class sends its
last known packet while another strict packet of the same beam arrives a few cycles
later, before or after the answer to the pop reaches the scheduler. Every beam is in
the PIR tier with a CIR of 0 and the link bucket is 4,096 bytes deep at the reset
rate. Each scenario runs as ``top_<scenario>`` and is checked by ``wdrr`` on all of
its beams, beside the model's strict priority and queue order checks. A strict packet
is never shorter than the other packets of its beam, and a class 0 packet never
shorter than a class 1 packet, as Beam scheduling replay requires. The decisions do
not show at the ports, so the offset of an arrival from the decision before it is
only estimated, from the shortest delay between a packet's visibility and its first
beat. ``strict_race_64``, ``strict_race_mixed`` and ``strict_race_classes`` also run
with seed 2.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Scenario
     - Stimulus
   * - ``strict_race_64``
     - Beams 5, 6, 9 and 14 with weights of 3,000, 300, 500 and 200 bytes, 64-byte
       packets offered every 6 cycles and the memory answering in 96 cycles without
       stalls. Beam 5 keeps class 1 and class 3 backlogged while 82 pairs of class 0
       packets arrive, the last beat of the second 6 to 46 cycles after that of the
       first, one cycle more at each pair. About 30 of the second packets become
       visible 0 to 20 cycles after the decision of the first.
   * - ``strict_race_mixed``
     - The same with weights of 6,000, 1,200, 2,000 and 800 bytes, DRR packets of 64 to
       1,500 bytes on beams 6, 9 and 14, and beam 5's class 0, class 1 and class 3
       packets of 97 to 256, 65 to 96 and 64 bytes, so that a wrong candidate length
       of beam 5 changes the beam order. The gaps are swept three times (114 pairs,
       about 13 within 20 cycles of the decision).
   * - ``strict_race_classes``
     - Beams 10 to 13. Beam 10's class 1 queue gets one packet at a time while class 0
       packets arrive at random, and beam 11's class 0 queue gets one packet at a time
       while its class 1 queue stays backlogged, both over backlogged DRR queues.
   * - ``strict_race_single``, ``strict_race_single_2``
     - Beams 16 to 19 with weights of 2,000, 700, 1,300 and 400 bytes and two
       backlogged DRR queues each. One strict class of every beam gets one packet every
       40 to 200 cycles, so that it runs empty and its pop is often unanswered when the
       next packet arrives. Two draws.
   * - ``strict_race_fuzz511``, ``strict_race_fuzz512``, ``strict_race_fuzz513``
     - Eight beams drawn at random with random weights and one to three DRR queues
       each, loaded with 40 packets each behind ``xoff``. Seven arrivals in ten go to
       class 0 or class 1 of a beam drawn at random, alone or in bursts of two or
       three, for 40,000 cycles at about 10 bytes a cycle.
   * - ``strict_race_full_input``
     - The beams of ``strict_race_fuzz512`` with 12 packets in each DRR queue and
       arrivals 0 to 40 cycles apart for 15,000 cycles, which the input port can only
       just carry. It needs the replay's late first look (Beam scheduling replay).

Reduced beam order scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_sched_reduced.py`` writes small scenarios cut down from longer ones
whose beam order once left the rule. Each loads its backlog behind ``xoff``,
releases it with ``m_axis_tready`` high and the memory stalling one transfer in ten,
and is checked by ``wdrr`` on its beams.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Scenario
     - Stimulus
   * - ``sched_reduced_sizes``
     - Beam 12 (weight 1,000) with 20 copies of 64 bytes, beam 15 (weight 5,000) with
       two 1,500-byte copies in class 3 queued first and 28 copies of 64 bytes in
       class 2, quanta of 1,500 bytes.
   * - ``sched_reduced_walk``, ``sched_reduced_walk_mixed``
     - Beam 4 with 40 copies of 100 bytes in class 5 (quantum 700) and three of 1,000
       bytes in each of classes 2 to 4 (quantum 300), beside beam 6 with 40 copies of
       200 bytes. The second draws the arrivals in a random order.
   * - ``sched_reduced_commit_copy``, ``sched_reduced_commit_end``,
       ``sched_reduced_commit_small``
     - A ``COMMIT`` that changes no parameter while two beams stay backlogged: beams
       20 and 21 (weights 1,500 and 2,500) with three DRR queues each, or beams 28 and
       29 (weights 2,000 and 3,000) with one queue each, whose decisions around the end
       of the bank copy are checked, the last with 64-byte copies.

Random beam order scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_sched_fuzz.py`` draws beam order scenarios from a seed: 2 to 8 beams
in the PIR tier with random weights and quanta (some of 40 to 200 bytes), strict
and DRR classes, copies of 64 to 1,500 bytes and some up to 9,216, fast, 9 Gb/s and
slow links, ``xoff`` masks with short pulses, arrivals while the block sends, up to
two commits and sinks at 85% to 99% on some beams. Every scenario is checked by
``wdrr`` with ``unfinished`` and ``cir``. Eight fixed seeds run in ``make test`` as
``top_sched_fuzz_<name>``; ``gen_sched_fuzz.py --long`` writes 60 more for
``make longrun``. The offered load stays below 11 bytes a cycle and arrivals stop
around each commit's table writes, because the model's arrival windows grow beyond
that.

DRR boundaries within a beam
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_drr_edge.py`` writes scenarios on the fit test of the DRR rule among
the DRR classes of one beam. Each runs as ``top_<scenario>`` and is checked by the
model. Where all packets are queued behind ``xoff`` the order of the beam is exact
(``static``). Deficits are read with the sink stopped, so that the 9,216-byte rule
holds the beam at a known decision, and every deficit reads 0 once the beam has
drained. The two 64-byte scenarios also run with seed 2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Scenario
     - Stimulus and checks
   * - ``drr_edge_equal``
     - Packets equal to the deficit left (300 after 200 at a quantum of 500, 50 after
       the customer's 200 and 750 bytes). Alone on its list, the queue then reads
       8,500 against a 9,000-byte head, the turn that sends it being under way.
   * - ``drr_edge_over``
     - Packets one byte above the deficit left (301 after 200, and 1,000 against 998
       in a failed turn). Alone, the queue reads 8,999 against a 9,000-byte head.
   * - ``drr_edge_quantum``
     - First packets equal to the quantum (1 to 9,216 bytes) at a deficit of 0, then
       one byte more, then the deficit left
   * - ``drr_edge_fit``, ``drr_edge_fit_2``
     - Six queues with quanta drawn among multiples of 64 and other values, 40
       packets each whose lengths follow the queue's own deficit (equal, one over,
       the quantum at 0, below or above), the last emptying the queue exactly. Two
       seeds.
   * - ``drr_edge_empty``
     - Queues that empty exactly at the end of a quantum, then refilled after the
       beam has drained in another order, which must then be their order of turns
   * - ``drr_edge_lone``, ``drr_edge_lone_2``
     - A queue alone on its list sends about 300 packets shorter than its quantum,
       the sink stops, and a second queue joins. The first reads at most its quantum
       plus its longest packet minus one, the second 0. ``shares ... from`` then
       counts the packets after the stop, within 1% of the quanta. Two seeds.
   * - ``drr_edge_lone_read``, ``drr_edge_lone_read_2``
     - A queue alone on its list (quantum 1,000) with packets of 300 to 999 bytes is
       released with the sink stopped and reads the deficit that the rule gives at the
       decision where the 9,216-byte rule holds it, before and after a second queue
       joins, which reads 0. With the sink stopped the block stops deciding after about
       30 short packets, so the held backlog stays near a dozen. Two seeds.
   * - ``drr_edge_mpps_exact``, ``drr_edge_mpps_odd``
     - 4,800 packets of 64 bytes in six classes behind ``xoff``, quanta of 64 to
       1,472 bytes that are multiples of 64, or of 65 to 1,500 bytes that are not,
       with the slow memory. ``rate 16 Mpps beam`` and the exact order.
   * - ``drr_edge_jumbo``
     - A 9,216-byte packet at a quantum of 500 sent in its 19th turn with 284 left,
       which a 284-byte packet then meets, and at a quantum of 512 in its 18th with 0
       left. Alone, the queue reads 284 with its 64-byte head held.

Exact fits of the beam weighted DRR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_wdrr_edge.py`` writes eleven scenarios on the fit test of the weighted
DRR among beams in the PIR tier, each run at seeds 1 and 2 as
``top_wdrr_edge_<name>`` and ``top_wdrr_edge_<name>_seed2`` with the leak audit at
the end. Every scenario uses the slow memory, queues a backlog of at least 4,800
cycles of decisions behind ``xoff``, releases it and keeps feeding each beam at its
own rate. The link bucket is 4,096 bytes deep, so the 9,216-byte rule never holds a
beam, and ``wdrr`` replays the beam rule with no allowance, which makes the order
exact. ``beamshares`` checks the byte shares within 1% where the weights stay fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Scenario
     - Stimulus
   * - ``two_64``, ``two_128``, ``three_128``
     - Two or three beams whose weight equals their packet length (64 or 128 bytes),
       so that every head fits its renewed deficit exactly. ``two_64`` takes beams 31
       and 0, across the end of the ring.
   * - ``eight_64``
     - Eight beams of weight 64, each with three DRR queues of quantum 64
   * - ``eight_mixed``
     - Eight beams with weights of 40 to 96 bytes and lengths drawn to meet the
       deficit left, the renewed deficit, or one byte more
   * - ``off_64``, ``off_128``
     - Weights one byte below, equal to and one byte above the packet length
   * - ``heads``
     - Heads whose next length makes an exact fit only once a pop shows it (136 then
       64 bytes at weight 200, 64 then 136 at weight 100), beside drawn lengths
   * - ``xoff``
     - Two beams with exact fits while a third beam's ``xoff`` is raised by its sink
       and by the host and cleared, with ``headroom`` on the third
   * - ``commit``, ``commit_held``
     - A COMMIT of new weights (64, 64, 128 to 128, 128, 127) under traffic, and while
       every beam is held by ``xoff``, checked by ``newweight``

Random flush, quarantine and soft reset cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/gen_probe.py`` writes six randomized scenarios, each run at seeds 1 and 2
as ``top_<scenario>`` and ``top_<scenario>_seed2`` with the leak audit at the end.
Every one ends with the flags, ``counts`` and the free buffer count that the
specification gives, and fails on any checker or on the cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Scenario
     - Stimulus
     - Checks
   * - ``probe_flush_storm``
     - Five beams of unicast and a four-beam group with slow sinks, stalls and
       random ``xoff``. Four phases of FLUSH and RESUME of five random queues in
       random order, one read SLVERR and four write SLVERRs.
     - The model, ``counts`` of every queue, ``errlog none``
   * - ``probe_softrst_storm``
     - Three rounds of a held backlog of up to 400 copies, FLUSH, then a soft reset
       0 to 3,000 cycles later with ``bound 33000``, twice with arrivals through the
       reset. Then age drops at ``TIME_TICK`` 256 and ``AGE_LIMIT`` 12, and copies
       held through a record scrub pass sent at ``AGE_LIMIT`` 0.
     - The model and the bound
   * - ``probe_record_storm``
     - An uncorrectable record of a six-beam multicast packet, three of its queues
       flushed while held and three beams released in random order. Then an
       uncorrectable link word in a chain flushed from four queues.
     - Flags, ``SCRUB_UNCORRECTABLE``, the error log, ``DROP_ERROR``, the audit
       with and without a mismatch, refused arrivals
   * - ``probe_quarantine_reset``
     - An uncorrectable multicast record to 12 to 20 beams released a beam at a time
       among FLUSH and RESUME of six other queues, ended by a soft reset, by a soft
       reset that lands with the quarantines, and by a one-cycle ``rst_n`` pulse
     - No flag and zero counts after each reset, later traffic to every queue sent
   * - ``probe_multi_quarantine``
     - Two uncorrectable entry words and two uncorrectable records in four queues,
       every beam released in one ``xoff`` write and two FLUSHes 0 to 40 cycles
       later
     - Four words counted and logged, ``IRQ_STATUS``, the audit, refused arrivals
   * - ``probe_flush_multicast``
     - FLUSH of a random queue of a four-beam group 0 to 25 cycles after a multicast
       first beat, half the time behind a held copy
     - One flush drop a trial and every count of the group back after RESUME

An injected entry word is taken by the next enqueue that writes the entry RAM, which
the specification does not place, so the scenarios arm it only while the queue
meant to take it holds two or more copies.

Unit tests
----------

Shaper
~~~~~~

``dv/unit/shape/mtm_shape_tb.sv`` drives ``mtm_shape`` at full size with a bucket
model of its own, written from the shaping section of :doc:`interface`. The model
refills every bucket in every cycle, charges the queues at the decision and the beams
and the link at the close, floors the CIR buckets and follows the two banks. The
decisions come 6 cycles apart or more on random queues with random lengths, and each
copy closes 3 to 300 cycles later with all, part or none of its bytes sent, with
bursts of closes in consecutive cycles. Random host writes and reads of every shadow
field and bucket run beside the traffic, with commits in the middle of it, and
rates of 0 and full scale.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Never early
     - A set bit holds in the model, counting the decisions of two cycles before and
       more, except in the 2,500 cycles after a commit while the banks are
       synchronized
   * - Late grants
     - A bit whose model condition has held with 2,048 bytes to spare for 200 cycles
       (beams), 700 cycles (queues) or 8 cycles (link) is set
   * - Host
     - A READ returns the shadow value written, BUSY only while the banks are
       synchronized or a commit met the command, a stored bucket is never above the
       model's bucket, and the error codes of the specification
   * - CIR floor
     - After 100,000 bytes of excess on a beam with a CIR of 1 byte a cycle, its CIR
       bit returns 9,216 cycles (within 256) after the traffic stops
   * - Back to back
     - One queue decided every 6 cycles with full buckets keeps its queue, PIR and
       link bits set two cycles after every decision
   * - Close burst
     - Twenty closes of one beam in consecutive cycles leave no committed bytes
   * - Idle
     - After a drain, no beam and not the link holds committed bytes
   * - Resets
     - A soft reset and a reset in traffic, a decision and a command in the first
       cycle after each, and the traffic after them under the same checks

``shape_unit_small`` runs the same test with 8 queues under 2 beams, where the
decisions meet on few buckets. With ``+mode=1`` (``shape_unit_rates``) four beams send whenever their PIR, queue
and link bits allow, and every copy closes 100 cycles plus its beats later. The
bytes closed after a warm-up of 30% of each phase must match the PIR within 0.5%,
before and after a commit that changes every rate in mid-backlog, and the bytes
closed in every window must stay within the PIR times the window plus the PBS plus
9,216.

The intake test (``intake_random``, ``intake_random_2``, ``intake_small`` and
``intake_policers_small`` with 4 policers, where the sweep and the bypass meet most
often) carries its own RFC 2698 model in the arithmetic of the specification. It
stamps each packet with its acceptance cycle and each host command with the cycle its
request is taken, applies them in time order and checks every color, every policed
drop and its statistics event, every ``TC`` and ``TP`` read, and the return codes.
Its policer phase runs one policer at line rate color-blind, color-aware with red
dropped, 64-byte packets back to back, 16 policers under header backpressure, host
writes and reads during traffic, and an idle policer across four wraps of its time
field. After a ``dp_rst`` the model no longer knows whether a cut packet was charged,
so it follows the block's colors until the next ``rst_n``.

The integrity test (``integ_unit``, ``integ_unit_seed2``, ``integ_small``) drives
``mtm_integ`` with three random owners that answer scrub reads with single and double
errors, and with datapath error reports, fatal flags and audit windows. It checks the
word order of each scrub channel, every log entry against a model of the log order and
the list of reported words, the counters and interrupt pulses, overflow and its clear,
the quarantine requests, the audit (once per quiet window), and a soft reset in
mid-scrub and mid-audit followed by a request in the first cycle after it.

The statistics test (``stats_unit``, ``stats_unit_seed4``) drives the five event
buses of ``mtm_stats``, each at its peak rate and all of them within 2 events in 5
cycles with bursts of 8, and keeps its own model of all 26 counters of every queue and
beam. It checks the return codes and the buffers before any snapshot, every counter
of every queue and beam after mixed traffic, back-to-back events on one queue, one
packet's enqueue and send every 6 cycles on one queue (16 Mpps), 100 snapshots with
clear under traffic whose sum plus the last snapshot equals the model, snapshots
without clear under traffic that lie between the model's values before and after the
command, and a counter that wraps at 2^64. It reports the highest level of each event
FIFO.

The control test (``ctrl_registers``, ``ctrl_registers_seed5``) checks every register
and its byte strobes, indirect commands to all six owners with random ready and answer
delays, the commit with the shadow busy bits, the integrity registers and the error
log pop, every interrupt source raised, masked, cleared and raised again with a clear
that meets a new event in the same cycle, the global counters with up to four drops
in one cycle, saturation and carries, the soft reset sequence and a hard reset in the
middle of a write.

Test plan
---------

Each top-level test runs one scenario and is named ``top_<scenario>``, and the
scenarios whose outcome depends on the testbench's random draws run again with seed 2
(``top_<scenario>_seed2``). Every one of them also makes the checks of the Reference
model section.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Scenario
     - What it checks
   * - ``single_packet``
     - One packet end to end, ID, STATUS and IRQ_STATUS after initialization, the
       64-bit counters
   * - ``sizes``
     - Sizes 1 to 9,216 bytes (64, 128, 129, 256, 257 and 9,216 among them), IPv4 and
       IPv6, every ECN codepoint
   * - ``back_to_back``
     - 500 packets back to back into one queue
   * - ``many_queues``
     - 1,500 packets over all 256 queues and 32 beams
   * - ``backpressure``
     - Sinks that take beats 25%, 50% and 75% of the time
   * - ``out_pulse``
     - 320 packets of 1 to 9,216 bytes to six beams, one in six multicast to four of
       them, while TREADY rises for one cycle at a time and falls for exactly 1, then
       1 to 3, then 1 to 8 cycles, so that no two beats leave in consecutive cycles.
   * - ``out_pulse_burst``
     - A backlog of 200 packets of 1 to 9,216 bytes on four beams, one in five
       multicast to all four, released behind XOFF while TREADY is high 1 or 2
       cycles and low 1 to 4
   * - ``out_edges``
     - 480 packets of 1 to 9,216 bytes to five beams with multicast, TREADY held low
       1 cycle at every first and last beat, then 3 and 5, then 2 and 2 between
       one-cycle pulses, then 1 and 1 among stalls of 200 to 2,000 cycles, and last
       one-beat and two-beat packets back to back. ``least`` checks that every copy
       was held at its first and its last beat.
   * - ``drr_example``
     - The DRR worked example: DEFICIT reads 300 after the first turn and 50 (800
       less 750) after the second, and the order
   * - ``drr_jumbo``
     - A 9,216-byte packet behind a 500-byte quantum is sent in its 19th turn
   * - ``drr_shares``
     - Byte shares of four backlogged DRR queues within 1% of the quantum ratio
   * - ``strict_priority``
     - Class 0, then class 1, then DRR on a held beam, and strict priority under
       64-byte traffic with pops in flight (DR-2)
   * - ``dr2_one_queue``
     - One queue of 64-byte packets carries 9.8 Mpps or more (DR-2, DR-13)
   * - ``drr_rate``
     - Three backlogged DRR queues of 64-byte packets on one beam carry 16 Mpps, so
       no decision slot is lost when a turn ends (DR-13)
   * - ``beam_rotation``
     - Four beams released together are served in a fixed rotation, at 16 Mpps
   * - ``xoff_headroom``
     - At most 9,216 bytes after XOFF rises, with packets up to 9,216 bytes
   * - ``read_error``
     - Read SLVERR on the first beat of a copy and on beat 100 of another, drop
       reason error, no buffer lost
   * - ``out_abort``
     - Seven rounds of one queue each, queued behind XOFF, with SLVERR or DECERR on
       three to six copies in a row, on their first beat or in their last burst.
       Each round is released with TREADY low for 1,000 or 3,000 cycles behind an
       unfinished copy, so that the aborted copies wait together, or with no stall,
       and then sent in one-cycle pulses, every other cycle or in long stalls. An
       abort on the first beat sends nothing, a later one ends the copy with TLAST
       and the error flag, ``DROP_ERROR`` counts each aborted copy once, no port
       stalls and the leak audit finds every buffer free.
   * - ``write_error``
     - Write SLVERR on the first and on the last burst of a packet, drop reason
       error, no buffer lost
   * - ``length_mismatch``
     - Packets short and long of their TUSER length, and TKEEP faults after the first
       beat
   * - ``metadata_errors``
     - Each metadata error, META_ERRORS and IRQ_STATUS bit 1 with its clear
   * - ``exhaust_records``
     - Records and entries run out at 16,384 packets, then new packets are admitted
       again
   * - ``exhaust_buffers``
     - Buffers run out within reservations, then the last record, then recovery
   * - ``threshold``
     - Threshold drops from alpha 1/64 and 8, a reserved minimum, beam caps and a
       shared pool cut down by a reservation
   * - ``pool_abort``
     - The shared pool reserved away while a read of a queue within its minimum
       aborts. Queues within their minimum are still admitted, the others are not.
   * - ``flush_hold``
     - Flush of the second queue of a four-queue ActiveList, arrivals while flushed
       and after RESUME (DR-5)
   * - ``flush_traffic``
     - Flush and RESUME of a queue under traffic with a slow sink
   * - ``age_xoff``
     - Age drops after a long XOFF, then full traffic on every beam (DR-3)
   * - ``reset_hard``
     - Hardware reset in mid-traffic, ID read in the first cycle after it, BUSY
       before initialization, counters from zero
   * - ``reset_soft``
     - Soft reset in mid-traffic, the cut packet, configuration and counters kept,
       first access after it
   * - ``reset_ports``
     - Both resets at every port. Hardware resets of the idle block that cut a register
       write and a read, with a write and a read in the first cycle after each and
       the register back at its reset value. A hardware reset that cuts a packet on
       ``s_axis`` and one on ``m_axis`` with bursts open, then ID, STATUS and a BUSY
       indirect command in the first cycles after it. A soft reset 40 cycles into a
       packet of 1,200 bytes or more while a slow beam sends, one between two packets
       so that the next first beat waits, and one of the idle block, each with a BUSY
       indirect command during it and a table read as soon as it ends. The packet
       being received at the write must be taken whole before the reset ends.
   * - ``stats_flood``
     - 3,000 packets of 1 to 16 bytes, one in four multicast to 8 beams, wait behind
       ``m_axis`` held at TREADY low on every beam. TREADY then rises, and falls for
       120 cycles in every 180 until the block drains, so that each release closes
       the copies that wait at the output one per cycle on alternating beams, at
       least 1,000 of them. Every counter of every queue and beam equals the model.
   * - ``stats_softrst``
     - A soft reset right after a flush of 1,500 one-beat copies has emptied its queue
       (``QUEUE_STATE.PACKETS`` reads 0), with copies of another queue of the beam
       still held, a second one 150 cycles after a burst of 300 packets refused at a
       flushed queue, and a third 10 cycles after TREADY rises on 600 waiting
       one-beat copies, while they close one per cycle. The flushed and refused
       copies count as flush drops, the sent ones as sent, the held and queued ones
       only in ``ENQ_PKTS``, and every counter of every queue and beam equals the
       model.
   * - ``rate_64``
     - 16 Mpps of 64-byte packets with 1 us reads and 10% stalls
   * - ``rate_128``, ``rate_129``, ``rate_256``, ``rate_1500``, ``rate_9216``, ``rate_mix``
     - 10 Gb/s sustained with 1 us reads and 10% stalls, and no gap on W between
       packets (DR-1)
   * - ``shape_rates_fast``, ``shape_rates_slow``
     - Beams at 5, 2 and 1 Gb/s, and at 500, 200, 100, 50 and 20 Mb/s, fed 5% above
       their rates, each within 0.5% of its PIR with 1 us reads and 10% stalls
   * - ``shape_burst``
     - Two beams at 1 Gb/s with 18,432-byte buckets. Each starts full with six
       9,216-byte packets queued and a sink that takes 1% of beats for 20,000 or
       30,000 cycles, so its bucket refills while the first packet is still
       committed. Mixed sizes with a sink at 30% and idle gaps that refill the
       buckets follow. The burst bound holds in every window (DR-12). It runs again
       with seed 2.
   * - ``shape_cir_debt``
     - A beam with CIR 1 Gb/s and PIR 5 Gb/s sends alone at 5 Gb/s for 260 us, then
       two beams with 3.5 Gb/s of CIR each fill an 8 Gb/s link. From one refill of
       9,216 bytes after that, the first beam gets at least its CIR (DR-10).
   * - ``shape_tiers``
     - A beam with CIR 3 Gb/s and weight 1,500 against one with no CIR and weight
       15,000 on a 6 Gb/s link. The first gets at least 3 Gb/s and the link runs at
       its rate.
   * - ``shape_wdrr``
     - Four beams with weights 1,200 to 5,100 bytes and one queue each on a 9 Gb/s
       link, byte shares within 1% of the weights, the exact weighted DRR order and
       the link rate within 0.5%. It runs again with seed 2.
   * - ``shape_drr_shaped``
     - Four DRR queues in a beam shaped to 3 Gb/s, byte shares within 1% of the
       quanta, the DRR order and the beam's rate
   * - ``shape_jumbo``
     - A 9,216-byte packet behind a 500-byte quantum in a beam shaped to 2 Gb/s, in
       DRR order, within the burst bound
   * - ``shape_change``
     - A backlogged beam's bucket deepened to 65,536 bytes, then its PIR raised from
       1 to 3 Gb/s by ``COMMIT``. Both rates within 0.5% and no burst after either
       commit.
   * - ``shape_commit_mpps``
     - 16 Mpps of 64-byte packets over four beams while one beam's bucket is deepened
       and its rate raised from 1 to 2 Gb/s by ``COMMIT`` (DR-8). Every command and
       commit completes and raises COMMIT in ``IRQ_STATUS``, both rates hold within
       0.5%, the bucket is not reset, and the block keeps 16 Mpps. It runs again with
       seed 2, as does ``shape_rates_fast``.
   * - ``shape_mpps``
     - 64-byte packets over four beams with weights 600 to 130 bytes and three DRR
       queues each, 16 Mpps with no failed slot (DR-13), the shares and the exact
       weighted DRR order. It runs again with seed 2.
   * - ``shape_wdrr_hold``, ``shape_wdrr_unfinished``, ``shape_wdrr_jumbo_turn``,
       ``shape_wdrr_stop``, ``shape_wdrr_rejoin``, ``shape_wdrr_weight``,
       ``shape_wdrr_weight_traffic``
     - The special cases of the beam rule (a beam held by ``xoff``, by the 9,216-byte
       rule and by a PIR of 0 finishes its started turn, a beam that runs empty
       rejoins with ``D`` = 0, and a new weight applies to the turns after the copy),
       as listed under Beam scheduling replay
   * - ``shape_xoff``
     - Four beams under weighted DRR on a 9 Gb/s link with packets up to 9,216 bytes.
       In 24 steps two beams are held and the sink raises the XOFF of a third on the
       first beat of one of its packets, six times per beam. Every rise measures
       bytes and at most 9,216 leave after each. It runs again with seed 2.
   * - ``shape_charges``
     - Copies of 1 to 16 bytes on beams 8 to 15, all in the CIR tier at 60 Mb/s, so
       that consecutive closes are of different beams. The sinks stall for 1,000
       cycles in every 4,000 while decisions go on, and the held copies then leave
       one beat a cycle, four times just after a ``COMMIT``. Every rate within 0.5%
       and the burst bound with the configured PBS show that no charge was lost. It
       runs again with seed 2.
   * - ``shape_queue_wait``
     - All 256 queues wait for tokens: 255 overdrawn once against a rate of one step,
       and queue 26 backlogged at 1 Gb/s with a 2,048-byte bucket, which holds 384
       cycles of its rate above its largest packet. Queue 26 within 0.5% of its rate.
   * - ``shape_depth_cut``
     - Beam 27 at 1 Gb/s fills a 65,536-byte bucket while held, a ``COMMIT`` cuts its
       PBS to 4,096, and the backlog is released. From the commit on, every window
       stays within the rate plus the new PBS plus 9,216, and the rate holds within
       0.5%. A PIR of 0 committed in mid-backlog stops the beam from the commit
       until a further commit restores the rate.
   * - ``shape_dr9``
     - One beam at 5 Gb/s of 9,216-byte packets within 0.5% (DR-9)
   * - ``shape_queue_rate``
     - A class 0 queue limited to 1 Gb/s and a DRR queue limited to 500 Mb/s each
       within 0.5% of its maximum rate, and the DRR classes waiting for the limited
       queue's tokens, so that the other DRR queue keeps its quantum share
   * - ``stats_mixed``
     - Every counter of every queue and beam after traffic of every color that is sent
       or dropped for threshold, exhausted, age, error and flush, against the model,
       the beam sums and the global registers
   * - ``stats_b2b``
     - 64-byte packets back to back into one queue at 16 Mpps while the queue and its
       beam are snapshot with clear-on-read 14 times. The snapshots add up to the
       model's totals.
   * - ``irq_basic``
     - INIT_DONE, META_ERROR and CMD_DONE raised, masked, cleared and raised again,
       and a clear of META_ERROR swept across the event in 88 trials with the source
       enabled in ``IRQ_ENABLE``. Because the host's handshake delays are random, the
       sweep passes the middle four times. A trial whose clear comes after the event
       still shows ``irq`` rise, and a clear that won in the event's own cycle would
       leave a trial with no rise, so the sweep tells that clear from an event a cycle
       later. A clear in the event's own cycle must leave the bit set. It runs with
       seeds 1 and 2, which draw different handshake delays.
   * - ``irq_read``
     - Reads of IRQ_STATUS swept in one-cycle steps across the cycle in which
       META_ERROR is set, in 74 trials (DR-22). A read returns what the register holds
       in the cycle after its AR handshake. The event and a clear in cycle c act at
       the end of that cycle, which is the reading under which a clear and an event
       can meet in one cycle, so the bit set in cycle h + 3 is first returned by a
       read whose AR handshake is in cycle h + 3. The AR handshake does not depend on
       the testbench's random draws, so the test runs with seed 1 only.
   * - ``irq_sources``
     - SNAPSHOT and COMMIT raised, masked, cleared and raised again
   * - ``integ_single``
     - A single-bit error in a held packet's link, record and entry word under
       traffic. ``SCRUB_CORRECTED`` reaches 3 and stays there for a further long
       wait, which shows the write back. The log holds one corrected entry per RAM,
       and the packets leave unchanged.
   * - ``integ_double_link``, ``integ_double_record``, ``integ_double_entry``
     - A double-bit error in a queued packet's word, twice, on two queues (DR-6). The
       queue is quarantined, its copies stay and its arrivals are dropped with reason
       error, the log, ECC_DOUBLE, ERRLOG and QUARANTINE are raised, and the audit
       counts the free buffers that FREE_BUFFERS shows, without a mismatch, and holds
       the buffers of the kept copies in ``AUDIT_HELD``. A copy
       that meets a bad link word after its first beat ends with the error flag.
       Other queues, one of them on the same beam, are unaffected, and a soft reset
       frees every buffer.
   * - ``integ_double_walk``
     - A double-bit error in a link word of a held queue's chain, which a flush frees
       without a read (DR-6). The walk stops, the word is logged once, the queue is not
       quarantined, and the audit shows a mismatch and raises AUDIT until a soft reset
       returns every buffer.
   * - ``integ_double_strict``
     - A double-bit error in the record of a class 0 packet quarantines the queue while
       copies are left in it. A class 1 backlog of 64-byte packets on the same beam
       then leaves at 9.8 Mpps or more, class 2 is served too, and the audit shows no
       mismatch and the kept copies' buffers in ``AUDIT_HELD``.
   * - ``integ_quarantine_six``
     - Double-bit errors in the records of nine held queues. Six beams are released
       in one write and the other three queues are flushed behind it, under 16 Mpps
       of other traffic. Every queue is quarantined, the log holds an entry for each
       of the nine words without an overflow, arrivals to the six are dropped with
       reason error, the audit shows no mismatch and the kept buffers in
       ``AUDIT_HELD``, and a soft reset ends it all.
   * - ``integ_quarantine_sweep``
     - Twelve trials, each with a bad record at the head of a held queue whose beam is
       released and of another held queue flushed 0 to 22 cycles later. Both queues
       of every trial are quarantined, the log holds all 24 words without an overflow,
       and ``AUDIT_HELD`` counts the kept buffers of both kinds. It runs with seeds 1
       and 2.
   * - ``fatal_free_list``
     - ``ECC_INJECT`` armed for two bits of the link RAM and then a soft reset, which
       breaks the buffer list at its head. ``STATUS.FATAL`` reads 1 with
       ``INIT_DONE``, FATAL is raised and drives ``irq``, ``FREE_BUFFERS`` reads 1,
       the audit reports 1 free, 0 held and a mismatch, and the log holds the fatal,
       audit and scrub entries in order. Packets offered meanwhile wait, a table
       write and read work, and a second soft reset clears ``FATAL``, after which
       the waiting packets are carried and every buffer is free.
   * - ``fatal_traffic``
     - A held chain of two buffers is returned with ``ECC_INJECT`` armed, so the word
       that joins it to the buffer list is bad. Two rounds of about 16,000 held
       packets of 1 and 300 bytes take the list to that word. ``FATAL`` then stops
       the input, the copies already queued are sent once their beams are released,
       the audit reports the lost list with nothing held, and a soft reset recovers.
   * - ``errlog_close``
     - Single-bit errors in the records of four packets in a row and in two links of
       one chain, in a fresh block, so the scrub meets them a few words apart. With
       room in the log, each word gets its own entry and no overflow shows.
   * - ``dr7_age_wrap``
     - Packets held by XOFF for three and a half wraps of the arrival time are
       dropped for age, and a packet held for less than the limit is sent (DR-7)
   * - ``reset_integ``
     - A soft reset while the scrub has a corrected word pending, and two soft resets
       in quiet windows while the audit runs, each followed by an access in the first
       cycle after it and a clean audit
   * - ``errlog_overflow``
     - Twice 40 corrected errors fill the error log, which holds 16 entries when the
       overflow flag is set. ERRLOG_OVERFLOW and the overflow flag are raised, masked
       and cleared, and reading the empty log clears the flag.
   * - ``mc_beams``
     - Multicast to 1, 2 and 32 beams mixed with unicast, then held 32-beam copies
       refused by a beam cap and by WRED. Usage and charged counts return to 0.
   * - ``mc_exhaust``
     - Held 32-beam multicast takes every queue entry, so the last copy of one packet
       and every copy of the next are refused as exhausted. After the beams drain the
       same load is admitted whole again.
   * - ``mc_flush``
     - The copy of a 9,216-byte packet on a held beam is flushed while another copy
       is read into a slow sink. The chain stays held until that read ends and
       returns once. Then the mirror case, the flush after the other copies left.
   * - ``mc_pool_abort``
     - The pool reserved down to two queues' minimums. A 36-buffer multicast to both
       is charged to its owner alone, so a third queue is still refused (DR-4). The
       owner's copy aborts on a read error, and both queues are admitted within their
       minimum afterwards.
   * - ``mc_mixed_rate``
     - Unicast and multicast to two to four beams at line rate carry 10 Gb/s out
   * - ``mc_rate_32``
     - 64-byte packets to a 32-beam group carry 16 Mpps of copies
   * - ``softrst_phase``, ``mc_softrst_phase``
     - 36 soft resets into 64-byte traffic, unicast or with 4-beam multicast, each
       followed at once by a table read and an ID read. Each write is placed one
       cycle later after a first beat than the one before, six rounds of 0 to 5
       cycles, so that every seed covers every phase of the 6-cycle frame. The test
       fails when a phase is missed.
   * - ``wred_colors``
     - Green, yellow and red copies of two held queues on their WRED slopes, one
       dropping and one marking, against the LFSR replay
   * - ``wred_ewma``
     - AVERAGE with shifts 2 and 6 under a rising usage, and after it converges to a
       usage held at a beam cap
   * - ``wred_softrst``
     - WRED draws on a held queue before and after a soft reset: AVERAGE reads 0
       after it, PROFILE and LFSR_SEED are kept, and the draws go on in the LFSR's
       sequence
   * - ``ecn_dr14``
     - CE, ECT(0), ECT(1) and non-ECT IPv4 and IPv6 copies, and version 5 packets,
       selected by an ECN-enabled profile. CE leaves unchanged, ECT leaves marked
       with the checksum that scapy computes, the others are dropped, and a multicast
       packet is marked on both beams (DR-14).
   * - ``ecn_counted``
     - A few CE, ECT and non-ECT copies selected for marking, with statistics
       snapshots of their queues and beam, so that CE copies count as marked (DR-14)
   * - ``police_blind``, ``police_aware``
     - One color-blind and one color-aware policer at line rate against the RFC 2698
       model
   * - ``police_drop_red``, ``police_many``
     - Traffic spread over eight color-aware policers that drop red, and over all 512
       color-blind policers
   * - ``police_rate``
     - 8,000 64-byte packets to one policer at 16 Mpps. Green bytes follow the CIR.
   * - ``police_idle``
     - A policer emptied by a burst and idle for 2^20 + 64 cycles colors a
       conforming burst green (DR-7)
   * - ``police_host_write``
     - Writes of MODE and CIR during traffic, with the packets around each write
       taking either outcome and the values read back
   * - ``police_mc``
     - Multicast through a policer that drops red: a red packet is one policed drop,
       and the policed color picks the WRED profile of each copy
   * - ``police_stats``
     - Green, yellow and red packets through a color-aware policer that passes red, a
       color-aware one and a color-blind one that drop red, with multicast and
       unpoliced packets among them. A WRED profile that drops red takes the red copies
       that pass. Every counter of every queue and beam equals the model, a policed
       multicast packet counts once in its TUSER queue, and the queues add up to the
       global registers.


Planned tests
~~~~~~~~~~~~~

Every planned test is now written. A test whose unit is not in the block yet runs
with status ``known`` in ``dv/tests.list``.

Cover points
------------

``make coverage`` builds every passing test of ``dv/tests.list`` under Verilator with
line, branch and cover-point coverage, runs them, merges the data and fails unless
90% of the RTL's lines and branches are hit, every cover point is hit and every test
passes. Tests that share sources, top and parameters share one build, so the
top-level testbench is compiled once for all its tests. That build is started first
on all ``JOBS`` slots, because it is the longest step of the run, and each build's
tests start as soon as it is ready, while the other builds take the free slots.
The tests of a build run longest first, ranked as ``make test`` ranks them. Each
build and run line gives its wall-clock and CPU time, and a line before the totals
gives the CPU time of all builds and of all runs. A run stops as a failure once
its CPU time reaches three times the test's ``timeout`` (the coverage build runs
slower than the simulator), or its wall-clock time four times that. The limit
counts CPU time, so a run slowed by a loaded machine is not cut short. The models are compiled at
``-O1`` instead of Verilator's ``-Os``, which took several times as long on the
coverage builds of the top-level and scheduler testbenches. ``COVERAGE_OPT_FAST``
overrides it. Where ``ccache`` is installed, the builds compile through it, with
the cache in ``build/ccache`` (``CCACHE_DIR`` overrides it). Every build compiles
the same Verilator runtime, which costs a small testbench about 19 s of CPU time
against 3 to 7 s for the rest of its build, so the cache saves most of the unit
builds.
Lines are counted once however many instances a module has. Tests left out
of the run are listed in ``dv/coverage/skip.txt`` and excluded lines in
``dv/coverage/exclusions.txt``, each with its reason; the only exclusions are the
constant functions that size the macro tiling and the SECDED masks, which run at
elaboration alone. CI runs it. The cover points include:

* every drop reason that exists (threshold, exhausted, age, error, flush) at least
  once, and every metadata error case;
* a write error on the first and on the last burst of a packet, and a read error
  before and after the first output beat;
* a FIFO of every unit full, and a push and a pop in the same cycle;
* the buffer, record and entry free lists empty and refilled by a splice and by
  recycling;
* a pop issued while another pop of the same queue is in flight;
* a DRR turn that ends because the next packet does not fit, and a queue removed at
  the list head after a flush;
* a beam held by XOFF, by its unfinished bytes, and released in the same cycle as a
  new arrival;
* a host command answered BUSY, and one that meets traffic on the same entry;
* the soft reset during an output packet and during a write burst.

Mutation testing
----------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the RTL
under ``build/mutants`` and runs the test that the row names against it. Every row is
a deliberate test bug. It is applied only to the copy, and no switch in the RTL turns
it on. ``dv/mutants/draw.py`` drew the lines with ``shuf`` from a fixed seed, half of
them in control logic, and picked each fault from a fixed list of operators. CI runs
every row of the table, and next to the rows the proof of every row whose status says
it is equivalent, in the same job slots.

Rows M058 and later cover the lines that this release changed. M058 to M067
were drawn at commit 42d8537 with ``--changed-since 22e8ef0``, which keeps only the
lines added or changed since that revision, with seed ``42d8537``. M067 left the
table when the integrity unit's error log was staged, and M068 was drawn as a new row
from the integrity unit's changed lines at commit 228a9f1, with seed ``228a9f1``.

You can run a few rows, with their proofs where they have one, with
``make mutants MUTANTS='M037 M062'``. Each check of a proof has
``MUTANT_PROOF_LIMIT`` seconds (900 by default).

Judging a run
~~~~~~~~~~~~~

The runner first runs each named test without a mutant, and the run fails if one of
these baseline tests fails. It then finds each row's line by its number, or by the
only line of the file that holds the row's old text, and gives each row one outcome:

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Outcome
     - Meaning
     - Fails the run
   * - killed
     - The test failed. The testbench's own cycle watchdog counts as a failure.
     - No
   * - survived
     - The test passed with the fault in place.
     - Only if the row's status is ``open``
   * - no build
     - The mutated copy does not compile. This is not a kill.
     - Yes
   * - line gone
     - The row's old text is not at its line and not on exactly one other line.
     - Yes
   * - time-out
     - The test ran past its wall-clock limit. This is not a kill.
     - Yes
   * - no test
     - The row names a test that is not in the test list.
     - Yes
   * - proof failed
     - The row's status says equivalent and its proof fails, gives no answer or runs
       past its limit, or its test kills it.
     - Yes

The status column says how a survivor is settled:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Status
     - Meaning
   * - ``open``
     - The row must be killed.
   * - ``equivalent: <how>``
     - A tool proved the mutated unit equal to the design, as described below.
   * - ``waived: <reason>``
     - Accepted without a kill or a proof. At most two rows of the table may carry
       it, and the run fails with more.
   * - ``known: <reason>``
     - A survivor that is not settled. The README lists it as a known issue until a
       test kills it or a proof settles it.

A survivor is settled only by a test that kills it or by a tool's proof, apart from
the two waivers. A reason written in the status is not a proof. The run prints a
``survivor:`` line for each survivor and a ``mutants: FAIL`` line for each row or
baseline test that fails it, and ends with one line of counts::

  mutants: 64 rows, 58 killed, 6 survived (5 equivalent proved, 1 waived, 0 known), 0 failed

CI takes the stage as passed only when that line ends with ``0 failed``.

History of the table
~~~~~~~~~~~~~~~~~~~~

The table was committed before its first run. A row may leave it only when it does
not build or its line is gone, and later draws only add rows. ``git log`` of the
table shows every change described here.

Up to M031 the rows were drawn on one line of history. The admission, statistics,
shaper and integrity units were then drawn on four branches at once, each from M032
up, and the scheduler's next draw on a fifth. The merges kept the rows already on
main and gave the incoming rows the next free numbers, without changing any fault.
The shaper's rows became M048 to M051, the statistics rows M038 to M041, the
integrity and intake rows M042 to M047, and the scheduler's M052 to M057. An id
between M032 and M047 may therefore name another fault in the history of a branch.

No row was drawn again under its own id, and no row had its fault text changed while
it stood in the table. The line column was brought up to date whenever the RTL moved
a row's text, and the test column changed once, for M015 (see below). Two faults of the integrity branch did not build and were replaced by
two new rows before the merge, and M068 replaced M067 as a new row.

The rows below left the table at some point. Each had status ``open`` when it left,
except M031, M051 and M066, which were survivors with status ``known``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rows
     - Why they left
   * - M007
     - The mutated line does not compile.
   * - M001, M004, M010, M011, M024
     - Their text moved and then matched more than one line, so the runner could not
       place them. Their lines still stood in the RTL, so these rows left against
       the rule above.
   * - M015, M043, M055
     - The RTL rewrote their lines. The logic that the faults changed still stood
       in another form.
   * - M030, M042, M046, M060
     - RTL changes removed their lines: the scheduler's beam tiers (M030), the
       integrity unit's split counters and its logging of every event of a cycle
       (M042, M046), and the scheduler's capture fit check (M060).
   * - M031
     - The scheduler's beam level put ``slot_deficit_reg`` in place of the
       ``commit_deficit`` alias in the test of a DRR turn's end. The row left when
       that change landed, came back when it was taken back, and left again when it
       landed again.
   * - M051
     - The shaper's spare figures replaced ``pir_margin_reg``. The row left, came
       back and left again with the same change.
   * - M066
     - The shaper's full pass received its own index, and the branch that restarted
       the sweep after a pass was removed.

Every row of that list whose line or logic still stands is back at the end of the
table as an extra row under its first id, with its first fault on the line that now
does the job of its first line. The old and new text differ from the first rows only
where the line's own text changed.

.. list-table::
   :header-rows: 1
   :widths: 10 44 22 24

   * - Row
     - Line that now does the job
     - Test
     - Outcome
   * - M001
     - The reset branch of ``forward_poison_reg`` in ``mtm_enq_records.v``
     - ``enq_small_records``
     - Killed
   * - M004
     - The reset of ``resume_valid_reg`` in ``mtm_qman_flush.v``
     - ``qman_unit``
     - Killed
   * - M010
     - The clear of ``dd_valid_reg`` in ``mtm_deq.v``
     - ``deq_function``
     - Killed
   * - M011
     - The reset of ``w_skid_valid_reg`` in ``mtm_enq_writer.v``
     - ``enq_small_records``
     - Killed
   * - M015
     - The first-beat check of ``mtm_intake.v``, where ``policer_range_bad`` now
       stands between ``beam_range_bad`` and ``beam_mismatch``, so the fault ANDs the
       two range checks
     - ``intake_small``
     - Killed
   * - M024
     - ``s2_return`` of a dropped arrival in ``mtm_qman_engine.v``
     - ``qman_unit``
     - Killed
   * - M030
     - The queue's deficit after its head at a grant (``slot_deficit_reg``) in
       ``mtm_sched_beam.v``
     - ``sched_unit``
     - Killed
   * - M031
     - The turn-end test of a commit in ``mtm_sched_beam.v``
     - ``sched_unit``
     - Killed
   * - M042
     - The reset of the low piece of each scrub counter in ``mtm_integ.v``, which now
       serves both counters, set to 1 as the first fault set the uncorrectable count
     - ``integ_unit``
     - Killed
   * - M043
     - The zero extension of ``entry_error_index`` in the integrity unit's entry RAM
       event
     - ``integ_unit``
     - Killed
   * - M051
     - The reset of the beams' PIR spare figures (``pir_spare_reg``) in
       ``mtm_shape_beams.v``
     - ``shape_unit``
     - Killed
   * - M055
     - The CIR request of ``mtm_sched_beam.v``, now a wire from the registered
       eligibility and CIR bits
     - ``sched_unit``
     - Killed
   * - M060
     - The beams that a grant passes over (``grant_skipped``), empty under a CIR
       grant, in ``mtm_sched_beam.v``
     - ``sched_unit``
     - Killed

M015 names ``intake_small`` in place of its first test, ``intake_random``. At the
full size the TUSER beam and policer fields are exactly as wide as the beam and
policer numbers, so both range checks are constant false and the fault changes
nothing there. ``intake_small`` has 2 beams under the 5-bit beam field and kills it.

Three rows stay out. M007 does not compile. M046 picked the entry of the first
source that reported in a cycle, and the integrity unit now logs every event of a
cycle in order, so no line picks one source. M066 set the shaper sweep's found flag
when a full pass ended, and the fault cleared it. Now the pass has its own index and
the sweep keeps searching while it runs (see Shaper, section Sweep), so nothing
restarts the sweep when a pass ends.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``python3 dv/mutants/prove.py <id>`` proves a row equivalent to its unit with
SymbiYosys. The script flattens the synthesis view of the unit and of the mutated
copy and places both in one miter, which gives them the same inputs. Undefined
values are set to 0 in both designs, and every register of each design is brought
out as a port. The RAM wrappers are cut out of both designs. Their read data is a
single miter input that feeds both, and the miter asserts that both designs drive
each RAM alike (see the table below). Two RAMs that are driven alike
from the same contents hold the same words, so the shared read data covers every
value that the real RAMs could return.

The miter starts both designs from the same state and asserts in every cycle that
the unit's outputs are equal and that each register is equal in both designs. The
relation file ``dv/mutants/proofs/<id>.rel`` names the registers that may differ
and gives, as a Verilog expression over the registers of both designs, the condition
under which they may. When the proof passes, these assertions are an inductive
invariant, so they hold in every reachable state. An induction of depth 1 is
enough, and ``--depth`` can raise it. A proof that ends without a pass, or that
runs past ``--timeout`` (3,600 s by default), is a failure. Note that ``eqy`` could
not settle these rows, because it proves each partition between registers matched
by name and a relaxed register breaks the match. The equivalence check of the
synthesis flow (``make equiv``) gave no answer on a netlist of M037 against the RTL
after 450 s, because ``x_write_reg`` differs in a state that no port shows. Yices
did not close the induction of M012 within 20 minutes.

A relation file that holds ``method synthesis`` in place of relaxed registers asks
for the synthesis flow's own equivalence check instead. The script synthesizes the
unit from the design's RTL (``make synth``) and checks that one netlist against the
design and against the mutated copy (``make equiv``), so both RTL versions are equal
to the same netlist. M022 is proved this way. The check was tried first on M014 and
M023 as well, and ``tools/`` keeps its output: it gave no answer on M014 after 461 s
and 491 s, as on M037, and found M023 different at ``eq_length``, which the waiver
below explains.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - RAM
     - Driven alike when
   * - ``mtm_ram_sp``
     - ``en`` is equal, ``we`` and ``addr`` are equal while ``en`` is asserted, and
       ``wmask`` and the masked ``wdata`` are equal in a write
   * - ``mtm_ram_2p``
     - ``wr_en`` and ``rd_en`` are equal, with ``wr_addr`` and ``wr_data`` equal in a
       write and ``rd_addr`` equal in a read

The rows settled after their first run are listed below. Each induction proof ran
with the default depth of 1 and Bitwuzla, and each time is that of the proof in
``make mutants`` (six jobs) at the tree of this table, flattening included. M012,
M037 and M040 were first proved at commit 314a573, in 228, 110 and 106 s, and were
proved again without a change to their relation files.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Row
     - Unit
     - Settlement
   * - M012
     - deq
     - Proved equivalent in 47 s. A tracker slot may differ in its length field
       while both copies of the slot hold a marker, because the length is compared
       only in a read beat, which a marker at the head never takes.
   * - M014
     - enq
     - Proved equivalent in 49 s (waived before). The writer's beat count
       ``after_reg`` may differ while the writer is idle, because the first beat of
       every packet loads it from the packet length before it is read.
   * - M022
     - deq
     - Proved equivalent in 25 s by the synthesis equivalence check. The wider zero
       truncates to the same reset value. The check leaves an unknown value of the
       design free, and finds one such constant in ``mtm_deq``.
   * - M023
     - enq
     - Waived, the only waiver of the table. ``eq_length`` resets to ones and is
       driven at the port while ``eq_valid`` is low, so the unit alone is not equal
       to the mutant, and the queue manager reads ``eq_length`` only with
       ``eq_valid``, which loads it. An attempt at a proof across both units, with
       features of the proof script that are not in the tree, gave no answer within
       900 s.
   * - M031
     - sched
     - Killed by ``sched_unit`` (back as an extra row, see above)
   * - M037
     - admit
     - Proved equivalent in 49 s. ``x_write_reg`` may differ while
       ``init_done_reg`` is clear, because both resets clear ``init_done_reg`` and
       the register is read only in the commit phase of a running frame.
   * - M040
     - stats
     - Proved equivalent in 48 s. ``job_row_reg`` may differ while the command
       engine is idle or answering, and each ``copy_row_reg`` stage may differ while
       its copy is not pending, because an unknown field is answered ``BAD_FIELD``
       and the next command loads the row again.
   * - M051
     - shape
     - Killed by ``shape_unit`` (back as an extra row, see above)
   * - M059
     - shape
     - Killed by ``shape_commit_others``, which commits a change of beam 0 and
       requires the bits of every other beam with a full bucket to stay set.
   * - M062
     - qman
     - Killed by ``qman_unit`` (status ``known`` before). The mutant moves the issue
       slot's turn in the cycles between slots instead of at each issue by enq, the
       host or removal, so an arrival that has just issued can win the next slot
       again over a host command that waited. The unit notes' round robin rules that
       out, so the earlier reason (an order that the specification leaves open) was
       wrong. The queue manager checker's ``turn_round_robin`` assertion and the
       bench's case of reads racing spaced arrivals, each READ answered after one
       arrival at most, both fail on it.
   * - M065
     - sched
     - Killed by ``sched_unit`` (status ``known`` before). An exact fit at a load
       reads as no fit for a cycle, and a look in that cycle passes the beam over,
       ends its turn and grants the next beam first, which breaks the beam WDRR
       order. The earlier reason (a grant moved by a cycle) was wrong. The bench's
       exact-fit case gives a beam a DRR head equal to its weight, raises the PIR
       bits 0 to 7 cycles after its arrival so that one look falls in the cycle
       after the load, and replays the rule over the grants.

Formal proofs
-------------

Each proof is a SymbiYosys task in a folder of ``dv/formal``, one folder per unit. A
harness module places the unit at a small size, drives its inputs from free
variables, keeps them legal with assumptions, models the units around it and states
the properties as immediate assertions. Yosys reads the sources with ``read_slang``,
which takes no concurrent SVA, so every property is also written as a concurrent
assertion in a checker under ``dv/sva`` that is bound into the unit and runs in the
unit's own tests. The harnesses watch the units at their ports only, so a unit can
be split into modules without touching its proof. The one exception is the
``freelist`` harness, whose induction invariants read the list state, the prefetch
FIFO and the return FIFO inside ``mtm_freelist`` by hierarchical names.

You run every proof with ``make formal``, or some of them with
``make formal PROOFS='qman sched_deficit'``. Each proof runs in
``build/formal/<proof>/`` within ``FORMAL_LIMIT`` seconds (900 by default). The
target prints one line per proof, writes the lines to ``build/formal/summary.txt``
and fails when a proof fails, stops with an error or ends undecided. A failure names
the assertion, the step and the trace, ``build/formal/<proof>/engine_0/trace.vcd``.
A proof whose ``.sby`` file begins with a ``# known: <reason>`` line reports its
outcome and does not fail the target, as a known test does, and the README's
known-issues list carries it.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Proof
     - Unit and size
     - Properties
   * - ``freelist``
     - ``mtm_freelist``, 16 indexes, prefetch 4, return FIFO 2
     - The free count plus the indexes that users hold is 16. No index is handed
       out while a user holds it. The list never writes the link of a held index.
   * - ``freelist_invariants``
     - ``mtm_freelist``, 8 indexes, prefetch 4, return FIFO 2
     - The properties of ``freelist`` and the invariants that its induction needs
       (see below)
   * - ``freelist_induction``
     - ``mtm_freelist``, 8 indexes, prefetch 4, return FIFO 2
     - The same, proved by induction
   * - ``alloc``
     - ``mtm_alloc``, 16 buffers
     - The free count plus the buffers that users held a cycle earlier is 16. No
       buffer is handed out while a user holds it. A read on ``nb_*`` returns the
       link that the user wrote.
   * - ``alloc_small``
     - ``mtm_alloc``, 4 buffers
     - The properties of ``alloc``, at a size where the depth reaches every buffer
       held
   * - ``qman``
     - ``mtm_qman``, 4 queues, 2 beams, 8 entries, 8 records
     - Two chosen records are sent in that order to one chosen queue. The first
       never leaves ``pc_*`` after the second. Each leaves ``pc_*`` or ``qd_*`` at
       most once, only after it was sent, and with its queue.
   * - ``sched_deficit``
     - ``mtm_sched``, 8 queues, 2 beams
     - Every ``DEFICIT`` that the host reads for a DRR queue is below the largest
       quantum that queue has had plus 9,216, and every beam ``DEFICIT`` is below the
       largest weight of the beam plus 9,216. Every pop names a queue with a known
       length, and no queue is given a third length. Beams enter and leave the PIR
       tier at will, and commits come at any time.
   * - ``sched_quantum``
     - As ``sched_deficit``
     - The same, with quantum writes at any time. It found a negative deficit when
       a write to the current queue came before the first pop of its turn, which
       the scheduler now avoids by staging the change.
   * - ``sched_service``
     - ``mtm_sched``, 4 queues, 2 beams
     - A class 0 queue whose conditions of the specification's service bound hold is
       popped within 34 cycles (6 x 3 + 16), every beam in the CIR tier
   * - ``enq_records``
     - ``mtm_enq_records``, 4 queues, 2 beams, 16 buffers, 8 records
     - No record goes to a new packet before the last decrement of its copies.
       Every chain comes back on ``cr_*`` once, after the last decrement of its
       record or for an abandoned packet. It comes back within 16 cycles of that
       decrement while ``cr_ready`` and ``rl_ready`` are high.
   * - ``enq_records_small``
     - ``mtm_enq_records``, 4 queues, 2 beams, 8 buffers, 2 records
     - The properties of ``enq_records``, at a size where the depth reaches every
       record live
   * - ``mcast``
     - ``mtm_enq_records`` and ``mtm_alloc`` together, 4 queues, 2 beams, 16
       buffers, 8 records
     - A packet's chain comes back once, after the last decrement of its copies
       (from the reader or from a flush, in either order or in one cycle) or for an
       abandoned packet, and it holds exactly the buffers of that packet. No buffer
       is handed out while held, and the free count plus the held buffers is 16.
   * - ``mcast_small``
     - As ``mcast``, with 4 buffers and 4 records
     - The properties of ``mcast``, at a size where the depth reaches every buffer
       held

A reach proof (``<proof>_reach``) runs the harness of a bounded proof at the same
size and depth in ``mode cover``, so it shows which states that depth reaches. It
fails when a cover statement is not reached. ``sched_deficit_reach`` also stands for
``sched_quantum``, which differs only in that it lets the host write a quantum at any
time, so every trace of the first is a trace of the second. The reach proofs write
their traces by simulating the witness (``vcd_sim on``), because reading every signal
of a trace back from the solver took several minutes a trace on a loaded machine.

The allocator registers a handout and a returned chain before it counts them, so
``free_count`` follows them one cycle later. Classes 0 and 1 are strict, so 4 queues and 2 beams have no DRR class. The deficit
proofs therefore use 8 queues, where classes 2 and 3 are DRR.

The harnesses assume these environments:

* ``freelist``: users take indexes at will, link any of the indexes they hold into
  a chain in a link RAM model and return the chain. The RAM grants requests at will
  and answers a read one or more cycles later, never with an error.
* ``alloc``: users take buffers at will, link any of the buffers they hold into a
  chain through ``lw_*``, return it on ``cr_*`` with or without its tail, and read
  the links they wrote on ``nb_*``, three at most in flight. No link word has an
  error.
* ``qman``: enqueues to any queue, pops of any queue and host READ, FLUSH and RESUME
  commands at any time, with random back-pressure on every output. A request is held
  until it is taken, and ``dp_rst`` stays low. Lengths are 64 bytes.
* ``sched_*``: a model of the queue manager answers pops in order, sends APPEND for
  the first two copies of a queue and the third length with POP_DONE, and holds up
  to 6 copies of a queue. A model of the reader closes each copy with nothing sent.
  Lengths are 1 to 9,216 bytes, and 64 bytes in ``sched_service``. The host sends
  one request at a time, and in ``sched_deficit`` it writes a quantum only before
  the first enqueue to that queue. There are no flushes.
* ``enq_records``: packets with one or two copies, some abandoned, each with a head
  buffer of its own. Decrements come only for copies that have been enqueued, and
  none poisons its record. Record reads come at any time.
* ``mcast``: a writer takes one or two buffers from the allocator, links them and
  hands the packet to the record engine with a copy mask of one or both beams, or
  abandons it. A reader decrement and a flush decrement each name any enqueued copy
  not already being decremented, at any time, so the two copies of a packet can end
  in either order or together. Chains go back to the allocator on ``cr_*``. No link
  is read and no decrement poisons its record.

Service bound
~~~~~~~~~~~~~

The interface specification states the bound, ``6 * (B + 1) + 16`` cycles for a class
0 queue in the CIR tier, with its conditions. Both the proof and the simulation
checker count the cycles since the conditions last failed and reset the count when
the queue's pop appears on ``pop_*``. The proof answers every pop as soon as its
event channel is free and keeps every bucket and tier bit set, so its conditions
reduce to a known length, a clear ``xoff`` bit and ``pop_ready``. The simulation
checker (``mtm_sched_formal_sva``) follows the lengths the scheduler was told and
checks the same bound with the unit's own ``sh_*`` inputs and unfinished bytes. A
beam in the PIR tier has no bound.

``sched_service`` asserts the bound alone. The harness's checks of pops, lengths and
its own pop count are asserted in the deficit proofs, which run them at 8 queues with
any length and with host traffic. At depth 44 they made this proof too large to decide within
the limit, while the bound costs little in the early steps, where the count cannot
reach it. No assumption is added for this, and the depth of 44 checks the whole bound
for every wait that starts within 9 cycles of reset.

Results
~~~~~~~

Every row comes from ``make formal PROOFS=...``, two or three proofs at a time with
``FORMAL_LIMIT=900``, while the load average of the 8-core build machine was between
3 and 15. The scheduler rows and the ``_small`` rows were run at commit eabcc25, and
the others at commit c8802c5, whose allocator, record engine, queue manager and free
list are those of eabcc25.

.. list-table::
   :header-rows: 1
   :widths: 26 14 40 20

   * - Proof
     - Mode, depth
     - Result
     - Time
   * - ``alloc``
     - bmc, 45
     - Passed
     - 129 s
   * - ``alloc_small``
     - bmc, 30
     - Passed
     - 19 s
   * - ``freelist``
     - bmc, 33
     - Passed
     - 71 s
   * - ``freelist_invariants``
     - bmc, 22
     - Passed, at 8 indexes
     - 72 s
   * - ``freelist_induction``
     - prove, 1
     - Proved by induction (unbounded), at 8 indexes
     - 32 s
   * - ``qman``
     - bmc, 33
     - Passed
     - 51 s
   * - ``sched_deficit``
     - bmc, 26
     - Passed
     - 176 s
   * - ``sched_quantum``
     - bmc, 26
     - Passed
     - 249 s
   * - ``sched_service``
     - bmc, 44
     - Passed
     - 93 s
   * - ``enq_records``
     - bmc, 28
     - Passed
     - 39 s
   * - ``enq_records_small``
     - bmc, 24
     - Passed
     - 27 s
   * - ``mcast``
     - bmc, 40
     - Passed
     - 49 s
   * - ``mcast_small``
     - bmc, 29
     - Passed
     - 27 s
   * - ``alloc_reach``
     - cover, 45
     - Known, 1 of 4 covers not reached
     - 12 s
   * - ``alloc_small_reach``
     - cover, 30
     - Every cover reached
     - 4 s
   * - ``enq_records_reach``
     - cover, 28
     - Known, 2 of 3 covers not reached
     - 22 s
   * - ``enq_records_small_reach``
     - cover, 24
     - Every cover reached
     - 12 s
   * - ``mcast_reach``
     - cover, 40
     - Known, 2 of 2 covers not reached
     - 24 s
   * - ``mcast_small_reach``
     - cover, 29
     - Every cover reached
     - 13 s
   * - ``sched_deficit_reach``
     - cover, 26
     - Known, 1 of 3 covers not reached
     - 15 s
   * - ``sched_service_reach``
     - cover, 44
     - Every cover reached
     - 9 s

The limit holds only while the machine has cores to spare. At a load average of 30
to 85 the three scheduler proofs each ran past it in the proof runner
(``sched_deficit`` at step 20 at commit 42d8537, ``sched_quantum`` at step 23 and
``sched_service`` at step 42 at commit 6dd94d3), and ``sby`` runs of the same
``.sby`` files at 6dd94d3 without the limit, three at a time, passed in 1,536 s,
1,511 s and 548 s.

Every proof other than ``freelist_induction`` is bounded, and the depth counts
cycles from reset. Initialization takes 16 cycles in ``freelist`` and ``alloc`` and
4 to 8 in the others, so the depth leaves about 15 to 30 cycles of traffic.

Induction of the free list
~~~~~~~~~~~~~~~~~~~~~~~~~~

The free lists of buffers, entries and records are linked lists in RAM. Neither
k-induction nor ``abc pdr`` closes the ``freelist`` proof on its own properties,
because the induction step starts from list states that reset never reaches. The
``freelist`` harness therefore keeps a model of the list and asserts the invariants
that tie it to the unit. They are immediate assertions in a combinational block, so
a single induction step assumes them in the state it starts from:

* Every index has exactly one place (a user, the chain that the users build, the
  list, the prefetch FIFO or one of the two returned chains) and a rank in it. The
  index at each rank of a place is the index placed there, so no index appears twice.
* The ranks of the list, of each returned chain and of the chain being built follow
  the links in the link RAM, from the head to the tail. The head of the list is the
  link that a pending pop has read, once that pop is granted.
* The free count is the sum of the list count, the prefetch fill and the counts of
  the returned chains. The prefetch and return FIFO pointers match their fills.
* A held POP request finds at least two indexes in the list and room in the prefetch
  FIFO, a held SPLICE request a returned chain and a list that is not empty, and no
  pop is pending on an empty list. Before initialization ends nothing is held, every
  count is 0 and the links below the initialization index point to the next index.

``freelist_induction`` proves the properties and the invariants by induction of
depth 1 at 8 indexes with bitwuzla, which is an unbounded proof at that size. With
yices the same step closed at 4 indexes but gave no answer at 8 indexes in 10
minutes. A copy of ``freelist_induction.sby`` with ``-G IDX_W=4``, which is the
formal size of 16 indexes, was proved with bitwuzla in 761 s, run with one other
proof beside it. That is over the default ``FORMAL_LIMIT`` of 600 s, so ``make
formal`` runs the proof at 8 indexes.

``freelist_invariants`` checks the invariants in a bounded proof at 8 indexes, where
initialization takes 8 cycles and the depth of 22 leaves 14 cycles of traffic. At 16
indexes they make the bounded proof too slow for the limit, so ``freelist`` runs
without them (``-G INVARIANTS=0``).

The ``alloc``, ``enq_records``, ``mcast`` and ``qman`` proofs stay bounded, because
their harnesses have no model of the free lists inside those units.

The scheduler proofs stay bounded too. ``abc pdr`` was given copies of
``sched_service`` and ``sched_deficit`` in ``mode prove`` and ran 30 and 10 minutes
on a loaded machine without an answer (frame 30 and frame 15), and a copy of
``enq_records`` at 8 buffers and 4 records stopped at frame 18 after 10 minutes. An
induction by hand needs more than the deficit registers. The beam deficit keeps its bound only because
a beam is passed over when its head does not fit, so the induction must also bound
every length that the scheduler holds (the head and next length in each RAM word
and in the current-queue flops, and the load and capture registers) by 9,216, and tie
the registered fit tests to the deficits they were made from. The queue deficits
live in the RAM words beside two banks of the quantum, and the beam weights sit in the
deficit fields of the class 0 and class 1 words, so the RAM needs invariants of its
own. The harness's checks of pops and lengths also need its queue manager model tied
to the scheduler's tallies. None of these invariants is written yet.

Reach of the bounded proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cover statements of the harnesses show how far each depth reaches. In
``alloc`` a buffer is handed out again from step 31, a chain of three is walked from
step 32 and a link read is answered from step 33. In ``enq_records`` a record goes
to a second packet from step 26. Before the free lists waited for their first head
read to report initialization done, an index was handed out again from step 23 and
a chain of three came back from step 25 in ``freelist``, and the second chosen
record of ``qman`` was popped after the first from step 23.

The scheduler harness covers, at 8 queues and 2 beams, both DRR classes of a beam on
its ActiveList, both lists full at some time, and a beam turn that ends while its
beam still has traffic, for both beams. At 4 queues it covers the watched class 0
queue served after a wait in which the other beam was served.

A pop from the free list waits for its link read, so the list gives out at most one
index every two cycles, and a full list at 16 buffers lies beyond any depth that fits
the limit. The ``_small`` proofs therefore run ``alloc`` and ``mcast`` at 4 buffers
and 4 records, and ``enq_records`` at 8 buffers and 2 records. The ``enq_records``
harness gives every packet a head buffer of its own for the whole proof, so 4 buffers
would allow only 4 packets and no record could be used again. At these sizes the
bounded depth reaches a full list, a full record table and the return of a two-copy
packet, which is the most copies that 2 beams allow.

.. list-table::
   :header-rows: 1
   :widths: 24 46 10 20

   * - Proof
     - Cover statement
     - Depth
     - First reached at step
   * - ``sched_deficit_reach``
     - Both DRR classes of one beam on its ActiveList
     - 26
     - 12
   * - ``sched_deficit_reach``
     - The ActiveLists of both beams have each been full
     - 26
     - 17
   * - ``sched_deficit_reach``
     - Both beams have ended a turn while backlogged
     - 26
     - 31, not reached
   * - ``sched_service_reach``
     - The watched queue served after a wait in which the other beam was served
     - 44
     - 20
   * - ``alloc_small_reach``
     - All 4 buffers held by users at once
     - 30
     - 24
   * - ``mcast_small_reach``
     - All 4 buffers held by writers and packets at once
     - 29
     - 24
   * - ``mcast_small_reach``
     - The chain of a two-copy packet whose copies ended by a flush and a read comes
       back
     - 29
     - 28
   * - ``enq_records_small_reach``
     - Both records live at once
     - 24
     - 16
   * - ``enq_records_small_reach``
     - A record goes to a second packet
     - 24
     - 20
   * - ``enq_records_small_reach``
     - The chain of a two-copy packet comes back
     - 24
     - 23
   * - ``alloc_reach``
     - All 16 buffers held by users at once
     - 45
     - Not reached by step 58
   * - ``mcast_reach``
     - All 16 buffers held by writers and packets at once
     - 40
     - Not reached by step 59
   * - ``mcast_reach``
     - The chain of a two-copy packet whose copies ended by a flush and a read comes
       back
     - 40
     - 40
   * - ``enq_records_reach``
     - All 8 records live at once
     - 28
     - Not reached by step 53
   * - ``enq_records_reach``
     - The chain of a two-copy packet comes back
     - 28
     - 29

The steps beyond a proof's depth come from copies of the reach proof run deeper on a
loaded machine: at depth 70 for the scheduler (the finished turns of both beams after
24 minutes) and for the 16-buffer proofs (stopped after 18 minutes). At 8 buffers the
``alloc`` harness had not reached a full list by step 43 after 27 minutes. At 4
records the ``enq_records`` harness reached every record live at step 28, but its
bounded proof at depth 30 was still at step 28 when the limit ended it on a loaded
machine, so ``enq_records_small`` keeps 2 records.

``sched_deficit_reach`` keeps its ``# known:`` line, because the finished turns of
both beams need depth 32, and ``sched_deficit`` at depth 26 already runs past the
limit on a loaded machine. The deficit proofs therefore check the deficit reads with
both ActiveLists full, but not in a state where both beams have finished a turn.
``sched_service`` reaches a full round of the CIR tier. The 16-buffer reach proofs
keep their ``# known:`` lines, and the ``_small`` proofs close those gaps at the
smaller size.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Checker
     - Unit tests
     - Assertions
   * - ``mtm_freelist_formal_sva``
     - ``common_freelist*``
     - Free count plus held indexes, no handout and no link write of a held index,
       and the invariants of the free list induction that need no link RAM (flags
       during initialization, the held request, the prefetch pointers, a pending
       pop on a list that is not empty, and the split of the free count)
   * - ``mtm_alloc_formal_sva``
     - ``alloc_*``
     - Free count plus held buffers, no handout of a held buffer, every returned
       chain made of held buffers, links read back as written
   * - ``mtm_qman_formal_sva``
     - ``qman_unit*``
     - Pops of every queue in arrival order, every popped or dropped copy queued
       once
   * - ``mtm_sched_formal_sva``
     - ``sched_unit*``
     - Range of every ``DEFICIT`` read, the class 0 service bound
   * - ``mtm_enq_formal_sva``
     - ``enq_*``
     - No record reused before its last decrement, every chain returned once
   * - ``mtm_shape_sva``
     - ``shape_unit*``
     - Committed bytes never below zero or wrapped, a close never removes more than
       its beam holds, room for every charge and decision, ``shadow_busy`` after
       every commit and no commit while busy, one answer per host request, 6 cycles
       between decisions

The allocator and record checkers are also bound in every top-level test, so the
properties of the ``mcast`` proof are checked under multicast traffic at full size.
The free-list checker sees only the head and the tail of a returned chain, so it
trusts a held mark only until the next chain of three or more comes back. The
allocator checker follows the links written on ``lw_*`` instead, and stops comparing
the free count after the tail walk drops a chain, whose buffers are then neither
free nor held. The queue
checker keys copies by queue and record, which holds because a record has at most
one live copy in a queue. Each checker prints at the end of the run how many events
it checked.

Protocol model
--------------

The buffer and record protocol between enq, qman, deq, alloc and the memory is
model-checked in Murphi before the RTL that implements it is trusted. ``make model``
runs both models with rumur, each with a five-minute limit. It is not part of CI.

``dv/murphi/buffer_protocol.m`` is the model of the messages. It has 3 buffers, 2
records, 2 queues, 2 writers and 2 reader slots, and packets of one or two buffers
sent to one or both queues, which is the smallest size at which a multicast packet's
copies, a flush and a second packet collide. Its rules are admission, write bursts,
write responses in order (OKAY or SLVERR), visibility after the last response,
abandon, splice, pop, age drop, read bursts, read responses in order (OKAY or
SLVERR), poison, copy finish, flush and the datapath soft reset. A response that its
receiver does not expect is an assertion failure. It checks that every buffer
belongs to exactly one writer, record or free list, that chains are disjoint, that
no buffer on the free list has a read or write outstanding, that no read overtakes
the write of its buffer, and that every reference count equals the queued and
reading copies of its record. Rumur also reports a deadlock when no rule can fire.
It explores about 330,000 states in 2 seconds.

``dv/murphi/record_engine.m`` is the cycle model of the record engine. A decrement
holds the engine for three cycles (read, modify, write) and no other access is
granted in between, which is the rule that the specification states, so the engine
has no bypass. The model checks that an idle engine holds exactly the expected
counts, that a read never sees a count with a decrement in flight, and that a record
is freed exactly once before it is created again. It has 2 records and counts up to
2 (175 states).

What the models leave out: the order of the free list (a set is enough for
ownership), the data values in DRAM (a buffer's write state stands for its data),
the entry free list (entries carry no DRAM state), and more than one copy in flight
per reader slot. Two planted faults were each found by the message model (freeing a
chain with a read outstanding, and making a packet visible before its last write
response), and one by the engine model (a decrement that skips its modify cycle).
These faults were applied to copies under build/ and are not part of the project.

Decisions that the models settled and the specification now states:

* A packet takes its record only when it becomes visible, so an abandoned packet
  never holds a record.
* A reader slot may drop a copy for age only before it has issued a read.
* A poisoned record keeps its buffers until the soft reset, so rumur finds no
  deadlock only because the soft reset rule can always fire once the memory is
  quiet.

Netlist test
------------

``make gatesim`` runs one top-level scenario on the netlist of the full-top
``make synth``, with the kit's standard-cell models and the SRAM macro models of
``dv/unit/common``. The specify blocks of the cells are turned off, and no
register or RAM word gets a random start value, so the simulation starts from
unknown state. The testbench is the one of the top-level tests without the
checkers that bind into units, which a flat netlist does not have.
``dv/gate/mtm_gate_sva.sv`` is bound into ``mtm_top`` instead. It checks in every
cycle from the first one after reset that every valid, ready and ``irq`` output
is known, as are the fields of each channel whose valid is asserted. The run
passes when the testbench prints ``TEST PASSED``, the checker saw no unknown
control output and the reference model accepts the scenario's result.

``GATE_CASE`` picks the scenario (``drr_example`` by default, the worked DRR
example of the reference documents). At 1f2f7ff it passed in about 11 seconds,
58,461 cycles after reset, with every control output known from the first
cycle after reset.
At ff55c30, with the shaper and the beam level of the scheduler, at 46906dd, at
b0488d9 and at e2472bb it passed again, 58,490 cycles after reset, with every
control output known from the first cycle. At e2472bb the run took 46 s.

Continuous integration
----------------------

``.ci/run`` installs its Debian packages (make, gcc, g++ and ccache) and runs the
six CI targets side by side, each into its own log, ``build/ci_<target>.log``.
Every line that a target prints also reaches the console, marked with the
target's name. The targets share one job slot a core. A slot is a file in
``build/ci_slots``, and every simulation, proof and coverage build holds an
exclusive lock on one while it runs, so together the targets never start more
jobs than the machine has cores. Every simulator run and coverage run uses one
thread, so a slot stands for one core. The kernel drops the lock when its holder exits, so a target that
dies gives its slots back. A coverage build takes one slot, and more if they are
free when it starts.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Lane
     - Jobs
     - Notes
   * - ``formal``
     - half the cores
     - Starts first, at normal priority, because its longest proofs run for
       minutes against ``FORMAL_LIMIT``.
   * - ``lint``, then ``elab``
     - one
     - Lower priority. Neither takes a slot.
   * - ``test``, then ``mutants``
     - all cores
     - Lower priority.
   * - ``coverage``
     - all cores
     - Lower priority.

Each runner starts its longest work first. ``make test`` ranks the tests by their
time in the last results file of its output folder (``build/test/results.json``).
Without one, the unit tests go first, because a few of them run as long as the
larger top-level scenarios while all of them together take little, and the
top-level tests follow, largest scenario first. ``make mutants`` starts its
baseline tests in that order and its rows by the baseline time of their test, with
the proofs of the equivalent rows started first in the same slots.
``make coverage`` ranks its runs as ``make test`` does, after the runs that
``COVERAGE_FIRST`` names, which take far longer under the coverage build than in the simulator (see
the table below). ``make formal`` starts the proofs that ``FORMAL_FIRST`` names,
in that order, and then the others by their time in the last
``build/formal/summary.txt``.

The run fails when a target fails, when its log lacks its closing result line
(``N passed, 0 failed`` for ``test``, ``formal: N passed, 0 failed`` for
``formal``, ``coverage: PASS`` for ``coverage`` and the counts line ending in
``0 failed`` for ``mutants``), or when it never ends. The
summary gives each target's result, its time and the time at which it ended. For a
target that failed, the failing lines and the last lines of its log follow, and the
end of the build log of every coverage build that failed. The last line of the log
repeats the closing line of ``make test``.

CI time
~~~~~~~

The figures below are CPU times, taken from runs of a few tests, two jobs at a
time, while other work kept the machine's load average between 30 and 90. They
stand in for a full run because the machine was shared. Wall-clock times on the
loaded machine were two to ten times the CPU times.

.. list-table::
   :header-rows: 1
   :widths: 42 34 24

   * - Measurement
     - Command, commit
     - CPU time
   * - Top-level test in the simulator, 8 tests drawn evenly from the list
     - ``make test``, 83aaa75
     - 25 s mean, 16 to 51 s
   * - ``top_exhaust_buffers``, the largest scenario, in the simulator
     - ``make test``, 83aaa75
     - 89 s
   * - Unit tests, 18 drawn from the list
     - ``make test``, 83aaa75
     - 3.5 s mean, 38.6 s for ``sched_unit``
   * - Coverage build of the top-level testbench, without the cache
     - ``make coverage``, de6a93f
     - 227 s
   * - Coverage build of ``mtm_rr_arb_tb``, without and with the cache
     - ``make coverage``, de6a93f
     - 23 s and 4 s
   * - ``top_rate_128``, ``top_smoke``, ``top_exhaust_buffers`` and
       ``top_mc_softrst_phase_seed2`` under the coverage build
     - ``make coverage``, de6a93f
     - 12, 9, 219 and 270 s, against 18, 11, 89 and 51 s in the simulator
   * - The same build and three of the runs at ``COVERAGE_OPT_FAST=-O2``
     - ``make coverage``, de6a93f
     - 1,141 s build, runs 14, 9 and 293 s
   * - ``sched_deficit`` alone
     - ``make formal``, ebbe1af
     - 256 s (473 s wall)
   * - Lint and elaboration
     - ``make lint``, ``make elab``, 83aaa75
     - 56 s and 6 s

At ``-O2`` the build took five times as long and the runs were no faster, so the
builds stay at ``-O1``. Runs under the coverage build take about as long as in the
simulator for short scenarios, and two to five times as long for the longest ones and for the soft
reset sequences. A profile of ``top_mc_softrst_phase_seed2`` shows 15% of its
time in copying the sampled values of the free list checkers' ``held`` and
``held_since`` arrays (330 KB at every time step) and 12% in Verilator's
assertion control lookups.

From these figures the 204 tests of the list (142 of them top-level) and the
other targets hold about 10,900 s of CPU time: 4,000 s of tests, 5,300 s of
coverage runs and builds, 1,000 s of proofs (half the wall-clock times of the
formal results table, as ``sched_deficit`` measured), 530 s of mutants and 60 s
of lint and elaboration. On 8 slots that is about 1,360 s, and with the packages
and the last runs about 1,460 s (24 minutes).

A full ``.ci/run`` of 54dfe7f took 3,223 s, with the scheduler's unit layout and the
full-top synthesis, equivalence check and netlist test sharing the machine for its
first 16 minutes: test 2,904 s, coverage 2,077 s, mutants 308 s, formal 298 s, lint
59 s and elaboration 9 s, over 364 tests.

A full ``.ci/run`` of fb81f26 took 4,752 s while a two-job diagnosis run shared the
machine for its first 40 minutes: test 4,499 s, coverage 4,433 s, formal 694 s,
mutants 232 s, lint 162 s and elaboration 26 s. ``make lint`` alone then took 54 s,
against 38 s in the run below, so the machine was slower as well.

A full ``.ci/run`` of de78d53 on the 8-core machine alone took 1,837 s: coverage
1,829 s, test 1,659 s, formal 160 s, mutants 56 s, lint and elaboration 36 s. Each
simulator run then used one thread. Before that, a simulator run took about three
cores while it held one slot, and a full ``.ci/run`` of d5e3d03 took 2,104 s (35
minutes), above the half-hour aim. The coverage runs held 9,002 s of CPU and their
builds 1,428 s, twice the estimate, and the coverage lane took every free slot for
its first 25 minutes, so that ``make test`` (2,015 s from its start) ran mostly
after it and ``make mutants`` (74 s) last. ``make formal`` took 390 s, lint and
elaboration 89 s.
