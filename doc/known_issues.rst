Known issues
============

Every missed target, failing test, untested feature and known weakness of the
current build is listed here with its reason. The targets are those of the
requirements and are not changed by the figures below.

Timing and area
---------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason or figure
   * - 384 MHz is not met by the flow scheduler by the timing report
     - One port's scheduler alone (``make synth-unit UNIT=jtg_sched``, 307,607
       cells) meets the clock by the estimate with 33 ps to spare and misses
       by -840.9 ps by the timing report. The timing report's worst path runs
       from the run cycle register through 25 cells of the wheel's scan to the
       read bank select of a scan copy (``read_bank_q``), which the split
       choice did not change. The estimate's latest path runs from the
       ``quiesce_i`` input through the commit to a partial product of the
       random gap (``f1_part_low_q``). The first build of the split choice
       gave -803.1 ps by the timing report, in the 40-bit add of ``I + G`` in
       F2, and missed by 15 ps by the estimate, in an order-stage compare of a
       holding entry's due. The present figures come from one more attempt
       that adds the low half of ``I + G`` and both outcomes of the upper half
       in parallel, and takes each reverse order bit from the forward compare
       and an equality test. With the one-cycle choice the best figures were
       -1,481.5 ps and -512.3 ps, and its last build gave -2,786.6 ps and
       -555.4 ps. The timing report moves between builds also in units a
       change did not touch, because synthesis optimizes against the estimate.
   * - The whole design misses 384 MHz
     - ``make synth`` of the default build on the RTL of 596ea36 (3,194,485
       cells) misses by -2,386.7 ps by the timing report, from a scheduler's
       run cycle register through the wheel's scan to ``scan_live_q``, and by
       -42.2 ps by the estimate, at a link write of the wheel
       (``link_next_o``). Outside the scheduler only the builder fails, by
       -1,023.1 ps at 95 endpoints, on paths from the scheduler's run cycle
       register to the builder's slip (``slip_q``). With the one-cycle choice
       the figures were -2,477.9 ps and -475.2 ps, and the builder, the credit
       manager and the top's descriptor register failed on the scheduler's
       unregistered outputs, which the commit stage now drives from the
       registered selection. Two attempts were made at the clock on the
       split choice (see the row above).
   * - Builder stamp sum misses by the timing report at the unit's ports
     - ``make synth-unit UNIT=jtg_builder`` gives -93.3 ps from ``tx_corr_i``
       to ``stamp_time_q`` (+3.9 ps by the estimate) under the chip's 30 %
       input budget. In the chip that input comes from flops of the time base.
   * - Scheduler next pointers are flip-flops
     - The requirements keep the wheel's flow lists in SRAM. The next pointers
       of a port are flip-flops with 19 write ports, 91,128 cells at the
       default size (``make synth-unit UNIT=jtg_sched_links``), because no
       organization of the one-read one-write register files takes the writes
       of one cycle (design manual, Flow scheduler, Cell store and next
       pointers).
   * - The block is laid out unit by unit
     - The smallest configuration synthesizes to 501,568 cells on the RTL of
       596ea36 (``make netlist-test``), far past the 40,000 cells of one
       layout, so each unit is laid out alone with the top's port budget at
       its ports. A path through logic on both sides of a unit boundary is
       timed in full only by synthesis of the top, and so are the commit
       stage and the due and cell stores, which sit in the scheduler's own
       module. In that synthesis the worst slack at the slow corner is
       -2,048.9 ps by the timing report, from the scheduler's run cycle
       register (``u_sched.run_cycle_q``) through 21 levels of logic to the
       wheel's ``scan_live_q``, and -233.8 ps by the estimate, from the same
       register to a partial product of the random gap in the formation
       (``u_sched.u_form.f1_part_low_q``).
   * - The queue and the holding set need a hold repair of their own
     - Nearly every output of these units comes straight from a register, and
       at the fast corner each such output needs several hold buffers to meet
       the port's minimum output delay. With the common settings, hold repair
       stopped at its cap of a fifth of the cell count (946 and 1,154 cells
       after synthesis) after the clock tree and again after global routing,
       and the endpoints still missing hold kept none of their buffers. On the
       RTL of 596ea36 ``make pnr PNR_UNIT=jtg_sched_queue`` then left 13
       outputs with negative hold slack at the fast corner, worst -18.2 ps
       from ``wheel_q`` to ``link_wheel_flow_o``, and ``make pnr
       PNR_UNIT=jtg_sched_hold`` left 157, worst -29.0 ps from ``channel_q``
       to ``channel_o``, none of them with a hold buffer. The repair did work
       on the fast corner and on the output ports. No other unit laid out on
       f2cab9c or 596ea36 reached the cap. A second hold repair after the
       clock tree without the cap (``syn/hold_repair.tcl``, given to these two
       units alone) adds 430 and 921 buffers, and both units then meet both
       corners (Jasmine-TG, section Layout), worst hold slack 17.7 ps and
       17.1 ps at the fast corner. The holding set grows from 282 um2 to
       336 um2. Both routed netlists are proved equal to the RTL (``make
       pnr-equiv``).
   * - The register files' pin access needs settings of the wheel's own
     - Each register file has its 210 signal pins in one M4 column, 24 nm from
       the macro's own M4 supply straps, so an M4-M5 via dropped onto a pin
       breaks the spacing to them. With the common settings the wheel, with 56
       of these macros, left 5,443 router DRC violations on the RTL of
       09f3c36, 5,118 of them on M4 and nearly all within 0.15 um of a pin
       column, and the extraction of the final report refused the layout.
       Moving the macros onto the track grid alone, with the pins half-way
       between M5 tracks, left 1,992 violations after four rounds and unrouted
       nets. With an M5 routing obstruction along each pin edge as well, the
       wheel routes with no violation and meets both corners (``make pnr
       PNR_UNIT=jtg_sched_wheel``, Jasmine-TG, section Layout), and
       its routed netlist is proved equal to the RTL (``make pnr-equiv
       PNR_UNIT=jtg_sched_wheel``). Both settings are given to the wheel alone.
       The other units with register files route clean without them. Given
       the same two hook scripts through ``PNR_FLOW_ARGS``, the checker and the
       statistics also routed with no violation and met both corners (``make
       pnr PNR_UNIT=jtg_checker`` and ``PNR_UNIT=jtg_stats``, worst slack 24.2
       ps and 17.5 ps, both of hold). The other units were not laid out with
       them.
   * - Builder ``idle_o`` is not a flop output
     - It depends on ``tx_tready_i`` through one gate so that a resynchronization
       leaves phase ``STOP`` in the accept cycle of the last beat.

Function
--------

No functional fault of the current build is known. Every failing case found
by the tests and proofs has been fixed, and ``dv/known_failing.txt`` lists no
test.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - Only one full-default test runs every window size
     - ``test_top_rx_misdelivery`` runs eight ports and 512 flows with ``WINDOW``
       32, 64 and 128. ``test_top_rx_snapshot`` runs the default configuration
       with ``WINDOW`` 64 only.
   * - A ``RESYNC`` write that meets credit traffic is not tested at the top
     - A ``RESYNC`` write in the cycle of a return, a choice or a sideband
       transfer for a quiescing port is covered by ``test_credit`` only.
   * - ``ERR.SLOW_OVERRUN`` is raised only with four ports
     - With two ports, one port misdelivering at line rate stays within what the
       bank takes, so the two-port set of ``test_top_errors`` does not mask or
       clear this bit.
   * - The first register access after reset is not pinned to a cycle
     - The register port may accept from cycle 0, and the design first accepts
       in cycle 1. ``test_top_reset`` requires only that an access presented in
       cycle 0 completes with ``OKAY`` and takes effect.
   * - ``irq_o`` is checked within four cycles of a register write
     - The specification gives no cycle in which an ``ERR`` or ``ERR_MASK`` write
       takes effect, so ``test_top_errors`` allows four cycles after ``BVALID``.
   * - Verilator in CI runs one top-level test with eight ports and none with
       512 flows on two or four ports
     - CI gives Verilator the first parameter set of each module, and only
       ``test_top_rx_overload`` starts with eight ports and 512 flows. The
       simulator runs every set, among them the eight-port sets of
       ``test_top_rx_misdelivery`` and ``test_top_rx_snapshot`` and the
       512-flow set of ``test_top_reset``.
   * - The cycle in which the run start places a first cell enabled during the
       start is not checked
     - ``test_top_start_writes`` makes such a
       cell due at least 140 cycles into the run, with nothing else due near it,
       so its emission does not depend on that cycle. Its case
       ``EnableDueBeforeZero`` sends a cell due in run cycle ``-3``, which the
       rule places in a fine slot in ``-12``.
   * - The scheduler list proof is bounded to 26 cycles
     - At four flows, two channels, a 32-slot fine wheel and 33-bit run
       cycles, 26 cycles reach the run start, coarse migrations and two
       commits, but not a flush after a commit, a second run after commits or
       a wrap of either wheel (Formal proofs, section Limits). The proof also
       takes no flow write from the run start until the scan runs, although the
       unit allows them. With flow writes in every cycle its tasks had reached
       only 23 cycles after 25 minutes on a machine loaded about twice over,
       far past the time limits of ``make formal``. On the split choice each of
       its nine tasks took 100 s to 269 s of processor time, of the 900 s that
       ``make formal`` allows each process, and up to 740 s of wall time beside
       coverage (``make formal`` in an eight-core CI run).
   * - A CI run on two cores takes 5,850 s of the two hours that CI allows
     - A clean-clone ``.ci/run`` limited to two cores of this machine, with an
       empty HOME, on 5ad74be, passed 193 checks in 5,850 s: lint 346 s, the
       simulator's tests 1,266 s, elaboration 9 s, formal 1,174 s (no proof
       task over 240 s of processor time, of its 900 s limit), coverage 2,797 s
       and mutants 247 s. That is inside the 7,200 s limit by 1,350 s, not by
       the wide margin aimed at. The slowest cases are the Verilator coverage
       runs of ``test_top_rx_late_merge`` (1,277 s with its eight-port build)
       and ``test_sched_long`` (960 s). Coverage's processor time fell from
       13,964 s to about 5,600 s when the fast C++ of its models went from
       ``-Os`` to ``-O1``. Making only the top's ports public, in place of
       every signal, made the builds twice as costly and was not kept.
   * - No wait bound of one cell is proved
     - The emission rule lets every cell due no later than a waiting one go
       first, and a gap below one cycle gives a flow many such cells in a row,
       so no bound exists for one cell. ``jtg_sched_list`` proves a commit in
       every cycle that may choose while a channel with credit has a due offer,
       and that the commit is never due after a due head of the tracked flow.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
