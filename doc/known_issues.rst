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
   * - 384 MHz not yet met by the flow scheduler
     - The choice, the formation lookups (profile number and stale bit of the
       chosen flow) and the 72-bit ideal-time add sit in single cycles. One
       attempt flattened the choice compare. One port's scheduler alone misses
       the clock by 2,077 ps with 209,554 cells by the timing report
       (``make synth-sched``), on a path from the placement register through
       the holding set, the choice and the chosen flow's profile number to the
       profile RAM's read address. It missed by 1,933 ps (-484 ps by the
       synthesis estimate of the layout) with 188,245 cells before the holding
       set grew from four entries to six. The whole design gives -2,074.4 ps
       and -235 ps by the estimate (``make synth``). These figures were taken
       before the queue heads were registered. Of the pipelined scheduler of
       the design manual, the registered queue heads are built, and the choice
       split over two cycles, the single cell store per port and the split
       formation are not.
   * - Builder and credit manager paths fail in the whole design
     - The scheduler's descriptor valid and consume outputs come from its
       choice without a register, so the builder's staged-slot load and
       free-cycle sum and the credit counters miss with them (worst -916.9 ps
       and -788.1 ps, ``make synth``). Alone, both units meet by the estimate.
   * - Builder stamp sum misses by the timing report at the unit's ports
     - ``make synth-unit UNIT=jtg_builder`` gives -59.7 ps from ``time_ahead_i``
       to ``stamp_time_q`` (+62.3 ps by the estimate) under the chip's 30 %
       input budget. In the chip that input comes from flops of the time base.
       The whole-design figures of the README were measured before the
       builder's free-cycle tready select moved behind the flops.
   * - Statistics sweep row misses by the timing report in the whole design
     - ``make synth`` gives -99.1 ps from ``table_op_q`` to ``u_flow.sweep_row_q``
       through an unbuffered fan-out. Alone the unit meets (152.8 ps and 2.1 ps
       by the estimate, ``make synth-unit UNIT=jtg_stats``).
   * - Checker margin in the whole design is small
     - ``make synth`` gives 26.7 ps from the state RAM's bank select to
       ``result_q``, under the longer aim that the scheduler's miss sets.
   * - Scheduler storage is large
     - Each channel keeps its own store of tag, length and sequence (8 x
       ``FLOWS_PER_PORT`` x 57 bits a port, beside one due store of
       ``FLOWS_PER_PORT`` x 48 bits) so that any channel head can be chosen with
       its fields at once, and the next pointers are flip-flops with 19 write
       ports. Synthesis of the default configuration is dominated by them.
   * - The block is laid out unit by unit
     - The smallest configuration synthesizes to 345,592 cells, far past the
       40,000 cells of one layout, so each unit is laid out alone with the
       top's port budget at its ports. A path through logic on both sides of
       a unit boundary is timed in full only by synthesis of the top, where
       the worst slack at the smallest configuration is -836 ps: from the
       scheduler's run cycle register (``u_sched.run_cycle_q``) through the
       due-time compares and the choice to the address of the profile
       register file (``u_sched.u_profile``), at the slow corner.
   * - ``jtg_sched_choice`` misses 384 MHz in layout
     - Best figure -380.6 ps of setup slack at the slow corner (``make pnr
       PNR_UNIT=jtg_sched_choice``), from ``run_cycle_i`` to ``choice_word_o``
       through about 35 cells: the compares of each channel head's due cycle
       against the run cycle and the choice among the heads, in one cycle.
       Layout timing repair takes it from -516 ps to -381 ps. The fast corner
       and hold are met, and the router leaves no fault. A second layout that
       lets timing repair use low-threshold cells (``make pnr
       PNR_UNIT=jtg_sched_choice PNR_FLOW_ARGS='ASAP7_USE_VT="RVT LVT"'``)
       met both corners with 9.7 ps of setup slack, at 3,626 um2 against 3,557,
       but it is not the configuration of record, and its netlist was not
       checked for equivalence (the check reads the RVT libraries only).
   * - ``jtg_sched_wheel`` does not route clean
     - The first layout left 3,327 router DRC violations, 3,135 of them on
       M4 beside the columns of its 40 register-file macros, and the
       extraction of the final report refused the layout (``make pnr
       PNR_UNIT=jtg_sched_wheel``). Global routing had found no overflow.
       A second layout with a 6 um macro halo and the core filled to 30 %
       was worse, with 5,485 violations after four rounds, so those settings
       were taken back out of ``syn/config.mk``. The best figure is the first
       one. The
       faults gather in vertical bands beside the macros, where the wheel's
       wide buses reach their pins.
   * - Builder ``idle_o`` is not a flop output
     - It depends on ``tx_tready_i`` through one gate so that a resynchronization
       leaves phase ``STOP`` in the accept cycle of the last beat.

Function
--------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - A ramp that takes over a flow at a profile apply starts from the wrong gap
     - A flow that ran on/off bursts and is switched to a ramp by an apply forms
       its first ramp cell as if its ramp gap were already ``max(G + STEP, B)``.
       The specification keeps the ramp gap in the flow's profile state from run
       start (the ``A`` of its first profile), and the model uses that value.
       ``test_top_full_ports`` (``WholePortsAndMidRunApply``) fails from that cell
       on. The specification says nothing further on a change of kind at an
       apply, so it may be read the other way.
   * - ``test_saturated_sub_bank`` fails: statistics table reads and the
       snapshot sweep use free sub-bank slots only
     - A run of 800 updates to one sub-bank, the longest the bank budget
       allows, keeps a live table read of that sub-bank waiting beyond the
       256-cycle bound of the specification (``TableWithinLimit`` reports it).
       The reserved slots and the displaced-update queue described under
       Statistics in the design manual are not built yet.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - CI takes about 35 minutes against the half-hour aim
     - A whole ``.ci/run`` on eight cores took about 2,080 s: lint 165 s, the
       simulator's tests 310 s, elaboration 6 s, formal 25 s, coverage (the
       Verilator run of every first parameter set) 1,092 s and mutants 473 s.
       The coverage step is dominated by the Verilator builds of the
       eight-port configuration.
   * - The late-merge cover point is not hit
     - ``make coverage`` gives 99.9% of lines and 99.3% of branches with the
       exclusions of ``dv/coverage_exclusions.txt``, and 22 of its 23 cover
       points. The late merge beyond the misdelivery limit is never reached,
       for the reason given under ``ERR.LATE_MERGE`` below.
   * - Only one full-default test runs every window size
     - ``test_top_rx_misdelivery`` runs eight ports and 512 flows with ``WINDOW``
       32, 64 and 128. ``test_top_rx_snapshot`` runs the default configuration
       with ``WINDOW`` 64 only.
   * - ``test_top_rx_classes`` fails on four ports: the slow path's
       ``MovesInOrder`` assertion fires
     - With 20,000 cycles of impaired traffic on four ports of 256 flows
       (``WINDOW`` 128) the assertion ``u_slowpath.MovesInOrder`` fails after
       110,802 ns of simulated time. Verilator stops there, and the simulator
       of CI exits with an error after every check of the test has passed,
       with no overrun and no late merge. With 15,000 cycles the simulator of
       CI reports it after 84,034 ns, and with 3,200 and 10,000 cycles it does
       not fire. The two-port run of 20,000 cycles passes on both simulators.
   * - A change of burst count at a profile apply is not tested
     - The specification does not say how a flow whose burst position is at or
       beyond the new ``N`` continues. ``test_top_full_ports`` changes burst
       lengths and gaps at an apply but keeps ``N``.
   * - Meetings of a software write with credit traffic are not tested at the top
     - A ``CREDIT_INIT`` or ``RESYNC`` write in the cycle of a return, a choice or
       a sideband transfer for a quiescing port is covered by ``test_credit``
       only. The model takes a ``CREDIT_INIT`` write at once, so a top-level test
       would write it only while no run is active.
   * - ``ERR.LATE_MERGE`` is never raised at the top level
     - Misdelivery beyond the limit gave overruns or no error at all, never a
       late merge. On four ports of 64 flows, port 0 sent its own 64-byte cells
       back to back into bank 0 while one, two or three other ports sent bursts
       of 8 to 128 cells into that bank, at line rate or every 4, 6 or 8 cycles.
       The bursts used flows of their own, bank 0's own flow, or flows 4, 8 or 16
       apart. Other runs sent every 2nd to 16th cell of ports 1 to 3 into
       bank 0 and misdelivered the rest to the other banks for up to 1,024
       cycles. Bank 0 overran from three ports with 24 cells each at line rate, or
       from two ports with 64 cells of one flow. Its mask, interrupt and clear are
       therefore not tested, and ``test_top_errors`` only checks that the bit
       agrees with the ``LATE_MERGE`` counters.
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
   * - The builder's due test is an unsigned compare
     - It compares the 48-bit due with the run cycle plus 3 as unsigned words.
       Near run cycle 2^48 (about 8.5 days into a run) the limit wraps before
       the due, and a cell due in the last cycles before the wrap is held back
       until the counter comes round again. The scheduler's compares take the
       sign of the modular difference and are proved by ``make formal``
       (``jtg_sched_compare``), but no simulation reaches such lags.
   * - Review rows P4, P9, P10 and P11 have no test
     - They concern the registered queue heads and the split choice, which are
       not built yet.
   * - The slow-path proof is bounded to 12 cycles
     - The bound does not reach a full stage, an overrun or the wrap of the
       order cycle. k-induction and abc pdr gave no full proof (Formal
       proofs, section Limits). Waiting-time bounds are checked only in
       simulation.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
