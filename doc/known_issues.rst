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
   * - CI time against the half-hour aim is not measured
     - The last full CI run took 3,511 s on eight idle cores. CI now runs
       Verilator once, in ``make coverage``, takes that run as the mutant
       baseline, shares one compiler cache between the mutant builds and
       leaves the 512-flow scheduler sets to ``make test-long``. It has not
       been run whole since. Verilator builds dominate the steps that were
       timed: the coverage build of one top-level configuration took
       41 minutes on two cores of a loaded machine, while each top-level
       simulation took 16 s to 118 s.
   * - ``sched.05`` survives without a proof, so ``make mutants`` fails
     - It survives ``test_sched`` and is believed equivalent for the reason in
       ``dv/mutant_open.tsv``, but has neither a killing test nor an
       equivalence proof. The profile stage of the flow scheduler is being
       restructured for timing, and the proof is left until then.
       ``stats.02`` and ``verifier.01`` are proved equivalent (Formal proofs,
       section Mutant equivalence), and two equivalent mutants are waived in
       ``dv/mutant_waivers.tsv``.
   * - ``make coverage`` has not completed on this revision
     - The coverage report over 23 of its 25 cases gave 99.9% of lines and
       99.2% of branches with the exclusions of
       ``dv/coverage_exclusions.txt``, and 21 of the 23 cover points hit. The
       two not hit, late merge and misdelivery queue overrun, belong to
       ``test_top_rx_misdelivery``, which had not run, as had not
       ``test_jtg_prim``. The longest case run was ``test_sched_long`` at
       64 flows, with 479 s of simulation.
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
     - The bound does not reach a full stage, an overrun or the wrap of the
       order cycle. k-induction and abc pdr gave no full proof (Formal
       proofs, section Limits). Waiting-time bounds are checked only in
       simulation.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
