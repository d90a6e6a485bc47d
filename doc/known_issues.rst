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
       the clock by 2,077 ps with 209,554 cells (``make synth-sched``), on a
       path from the placement register through the holding set, the choice
       and the chosen flow's profile number to the profile RAM's read address.
       It missed by 1,933 ps with 188,245 cells before the holding set grew
       from four entries to six. The
       pipelined scheduler of the design manual (registered queue heads, a
       choice split over two cycles, one cell store per port, a split
       formation) is not built yet.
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
