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
       attempt flattened the choice compare. Registering the order of the queue
       heads and carrying the lookups with each head are not done.
   * - Scheduler storage is large
     - Each channel keeps its own store of cell fields (8 x ``FLOWS_PER_PORT`` x
       105 bits a port) so that any channel head can be chosen at once, and the
       next pointers are flip-flops with many write ports. Synthesis of the
       default configuration is dominated by them.
   * - ``make synth`` figures are not in the README
     - The default configuration was not synthesized on this revision.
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
   * - The netlist test has not passed
     - The simulator runs the netlist of the top (345,592 cells) under cocotb
       at about 7 ns of simulated time a second (under two cycles), against
       about 75 cycles a second without cocotb, so ``make netlist-test`` runs
       one test (``BackToBack64``) with a two-hour limit. Its one run took 57
       minutes and failed on the bytes of every cell. The bench read a whole
       ``tx_tdata_o`` or ``tx_tkeep_o`` vector as zero whenever the idle
       port's lanes were unknown. No accept-cycle mismatch was among the
       mismatches logged, and the check of the control outputs after reset
       reported through the same capped list, so that run does not show
       whether they were known. The bench now reads unknown bits as zero one
       by one and reports unknown control outputs on their own, and the test
       has not been run again since.
   * - Builder ``idle_o`` is not a flop output
     - It depends on ``tx_tready_i`` through one gate so that a resynchronization
       leaves phase ``STOP`` in the accept cycle of the last beat.

Function
--------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - A starvation timer can restart one cycle early
     - A channel's offer drops for one cycle after a wheel-queue pop while the
       next head is read, which ends the starving run one cycle early.
   * - Checker queue throughput
     - A pop that leaves two entries can be followed by a cycle without a valid
       head. The bank load stays within its budget, but the queue does not
       sustain one pop a cycle at that depth.
   * - Slow-path overrun count saturates at 255 per bank
     - Beyond the misdelivery limit, sustained overload under-counts overruns.
   * - Statistics table reads and the snapshot sweep use free sub-bank slots
     - At full update duty on one sub-bank, a table read can wait beyond the
       256-cycle bound of the specification. An assertion reports it.
   * - A statistics clear during a snapshot's settling window
     - Updates from before the boundary that arrive after the clear are missing
       from the snapshot.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - CI takes far longer than ten minutes
     - The scheduler's full-load and coarse-lap cases (``test_sched_long``) and
       the coverage and mutant runs are long. CI gives Verilator the first
       parameter set of each test module and the simulator every set.
   * - Three surviving mutants lack an equivalence proof
     - ``sched.05``, ``stats.02`` and ``verifier.01`` survive their tests. Each is
       believed equivalent for the reason in ``dv/mutant_open.tsv`` but has no
       eqy or mcy proof yet, so ``make mutants`` reports them as open. Two other
       equivalent mutants are waived in ``dv/mutant_waivers.tsv``.
   * - The mutant table holds 29 rows
     - ``primitives.02`` left the table because it does not build in the
       register-file macro configuration.
   * - ``make coverage`` has not completed on this revision
     - A run of 19 of its 22 cases gave 99.6% of lines and 98.7% of branches
       with the exclusions of ``dv/coverage_exclusions.txt``. The cover points
       of ``dv/tb/jtg_cover_binds.sv`` have no hit counts yet.
   * - Full-default runs use one window size
     - The eight-port, 512-flow tests run with ``WINDOW`` 64 only. Windows 32 and
       128 are tested with two and four ports.
   * - No test reaches a cell delayed by more than 2^31 cycles
     - The run cycle counter starts at zero and such a test would take seconds of
       simulated time. The design compares 48-bit cycles throughout.
   * - Reset tests are not written
     - Reset in mid-traffic and an access in the first cycle after reset on every
       port are not tested. ``test_control`` checks the first cycle of the
       receivers and the sideband after the initialization sweep.
   * - The slow-path proof is bounded to 12 cycles
     - A full proof did not converge. Waiting-time bounds are checked only in
       simulation.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
