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
       heads and carrying the lookups with each head are not done. Best figure
       -1,932.6 ps by the timing report and -484 ps by the estimate
       (``make synth-unit UNIT=jtg_sched``), -2,074.4 ps and -235 ps in the
       whole design (``make synth``).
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
     - Each channel keeps its own store of cell fields (8 x ``FLOWS_PER_PORT`` x
       105 bits a port) so that any channel head can be chosen at once, and the
       next pointers are flip-flops with many write ports. Synthesis of the
       default configuration is dominated by them.
   * - ``make pnr`` is not wired
     - The place-and-route command exists in the tool include but has never been
       run.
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
