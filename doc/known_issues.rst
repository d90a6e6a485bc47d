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
       next head is read, so a starving run that begins right after a choice
       starts one cycle late. ``test_top_starvation`` fails on its two episodes
       of this kind, with ``irq_o`` one cycle later than the specification gives.
   * - A ramp that takes over a flow at a profile apply starts from the wrong gap
     - A flow that ran on/off bursts and is switched to a ramp by an apply forms
       its first ramp cell as if its ramp gap were already ``max(G + STEP, B)``.
       The specification keeps the ramp gap in the flow's profile state from run
       start (the ``A`` of its first profile), and the model uses that value.
       ``test_top_full_ports`` (``WholePortsAndMidRunApply``) fails from that cell
       on. The specification says nothing further on a change of kind at an
       apply, so it may be read the other way.
   * - A second run skips one sequence number of every flow
     - At run stop each flow's cell in the scheduler is discarded after its
       sequence number was taken, and the next run starts with the number after
       it. The receiver then counts a cell as lost that was never sent, which
       breaks the cell count identity of the sequence checker.
       ``test_top_time_steps`` (``SecondRunAfterStop``) fails on it, and
       ``test_top_table_paths`` (``TablePaths``) reads a next sequence one above
       the model's after a stop.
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
   * - Only one full-default test runs every window size
     - ``test_top_rx_misdelivery`` runs eight ports and 512 flows with ``WINDOW``
       32, 64 and 128. ``test_top_rx_snapshot`` runs the default configuration
       with ``WINDOW`` 64 only.
   * - Receive impairment runs are short
     - ``test_top_rx_classes`` runs 3,200 cycles of traffic on two and four ports,
       not tens of thousands. The long transmit runs are ``test_top_rate`` (about
       30,000 cycles a test) and ``test_top_full_ports`` (12,000 cycles on four
       ports of 256 flows).
   * - A change of burst count at a profile apply is not tested
     - The specification does not say how a flow whose burst position is at or
       beyond the new ``N`` continues. ``test_top_full_ports`` changes burst
       lengths and gaps at an apply but keeps ``N``.
   * - Meetings of a software write with credit traffic are not tested at the top
     - A ``CREDIT_INIT`` or ``RESYNC`` write in the cycle of a return, a choice or
       a sideband transfer for a quiescing port is covered by ``test_credit``
       only. The model takes a ``CREDIT_INIT`` write at once, so a top-level test
       would write it only while no run is active.
   * - No test reaches a cell delayed by more than 2^31 cycles
     - The run cycle counter starts at zero and such a test would take seconds of
       simulated time. The design compares 48-bit cycles throughout.
   * - ``ERR.LATE_MERGE`` is never raised at the top level
     - Misdelivery beyond the limit, back to back from one and from three ports
       and in bursts of 4 to 64 cells, gave overruns or no error at all. Its mask,
       interrupt and clear are therefore not tested, and ``test_top_errors`` only
       checks that the bit agrees with the ``LATE_MERGE`` counters.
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
   * - Verilator in CI runs no top-level test with eight ports or 512 flows
     - Those configurations are not the first parameter set of any top-level
       module. The simulator runs them in ``test_top_rx_misdelivery``,
       ``test_top_rx_snapshot`` and ``test_top_reset``.
   * - The slow-path proof is bounded to 12 cycles
     - A full proof did not converge. Waiting-time bounds are checked only in
       simulation.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
