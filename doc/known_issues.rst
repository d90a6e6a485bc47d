Known issues
============

Every missed target, failing test, untested feature and known weakness of the
current build is listed here with its reason. The targets are those of the
requirements and are not changed by the figures below.

The figures of ``make synth``, ``make synth-unit UNIT=jtg_sched``, ``make
netlist-test`` and of the layout rows of the queues, the order stage and the
select stage come from the RTL of e6d1f61. The other layout rows come from
``make pnr`` and ``make pnr-equiv`` on ac3a492, 85b93bf or ca53fbd, whose logic
of those units is the same. The figures of the CI run (``make test``, ``make
formal``, ``make coverage`` and ``make mutants``) come from the RTL of e6d1f61.

Timing and area
---------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason or figure
   * - The whole design misses 384 MHz by the timing report
     - ``make synth`` on the RTL of e6d1f61 (3,718,255 cells) misses the clock
       by the timing report by 122.4 ps, on 49 endpoints, all of them bits of
       the registered selection's due (``u_select.sel_due_o``) of ports 4 and
       5, and meets it by the estimate with 72.3 ps. The worst path runs from
       the due of the cell in F1 (``u_form.f1_start_due_q``) through the
       order stage's compare of the popped head's next due with every item,
       into the select stage's search, 43 levels. In the cycle of a drop the
       select stage takes that row in place of the popped head's (design
       manual, Drop cycles and purges), and the row reaches the order lookup
       later than the mover search does. Two builds were made on this
       structure: the first missed by 251.1 ps, from the selection's queue
       bits through the pick of the popped head's next due. The second picks
       that due from register copies of the queue bits and of the wheel
       queues' size tests, which moved the worst path to the compare's other
       operand. The same RTL meets the clock in the other six ports, because
       synthesis optimizes against its estimate and draws each port anew.
       One port's scheduler alone misses by 70.9 ps (``make synth-unit
       UNIT=jtg_sched``) and meets the estimate by 71.5 ps. Those runs build
       the buffer trees of nets to 16 or more data pins in synthesis and aim
       at paths 5 % shorter than the period (tools README, Settings). The
       whole design was not synthesized on e6d1f61 with the default settings
       of synthesis. Closing the path needs the popped head's row earlier
       than the compare of the drop's own cycle allows, for example a
       registered compare of each queue's second with the view, which was
       not built.
   * - Scheduler next pointers are flip-flops
     - The requirements keep the wheel's flow lists in SRAM. The next pointers
       of a port are flip-flops with 19 write ports, 76,973 cells at the
       default size on the RTL of 85b93bf (``make synth-unit
       UNIT=jtg_sched_links``), because no
       organization of the one-read one-write register files takes the writes
       of one cycle (design manual, Flow scheduler, Cell store and next
       pointers).
   * - The block is laid out unit by unit
     - The smallest configuration synthesizes to 568,300 cells on the RTL
       of 85b93bf (``make netlist-test``), far past the 40,000 cells of one
       layout, so each unit is laid out alone with the top's port budget at
       its ports. A path through logic on both sides of a unit boundary is
       timed in full only by synthesis of the top (``make synth``).
   * - The reset tree of the top is timed in no layout
     - In the top the second register of the reset synchronizer drives the
       asynchronous clears of every unit across the die. Each unit laid out
       alone times recovery and removal only from its own ``rst_ni`` pin,
       which it takes as an input with the port budget (late by at most
       781.2 ps and early by at least 130.2 ps after the ideal clock edge),
       through the reset tree it builds itself. The part of the tree between
       the synchronizer's register and each unit's pin is never timed,
       because the top is not laid out. That covers the clock-to-output delay
       of the register, the wires and buffers that carry the release across
       the die, and the difference between the clock at the synchronizer and
       the clock at each unit's registers, since every unit builds its own
       clock tree from its own pin. No check therefore shows that the release
       reaches the farthest unit within the late budget, or that it reaches
       the nearest unit no sooner than the early budget at the fast corner.
       Synthesis of the top times the release with ideal clocks and counts
       the wide reset net as buffered, and it does not time removal at all.
       With each unit's clock as its own layout builds it, the release may
       reach a unit's pin up to 1,369.9 ps after the late budget (the
       statistics unit) and no more than 32.0 ps before the early budget (the
       verifier), both at the slow corner (``make pnr`` on ca53fbd, the
       README's layout table). The path from the top's ``rst_ni`` port into
       the synchronizer is asynchronous by design and is not timed anywhere.
   * - The queue and the holding set need a hold repair of their own
     - Nearly every output of these units comes straight from a register, and
       at the fast corner each such output needs several hold buffers to meet
       the port's minimum output delay (Jasmine-TG design, section Layout
       settings). With the common settings the hold repair acts on the fast
       corner and the output ports, but stops at its cap of a fifth of the
       cell count (958 and 1,325 cells after synthesis) after the clock tree
       and again after global routing, and the endpoints still missing hold
       keep none of their buffers. On the RTL of 730ccdc ``make pnr
       PNR_UNIT=jtg_sched_queue`` with the common settings then misses hold at
       the fast corner by -24.6 ps, from ``wheel_q`` to ``wheel_flow_o``, and
       ``make pnr PNR_UNIT=jtg_sched_hold`` by -28.0 ps, from ``older_q`` to
       ``older_o``. A second hold repair after the clock tree without the cap
       (``syn/hold_repair.tcl``, given to these two units alone) took the
       queue from 2,138 to 2,252 cells and the holding set from 2,758 to
       3,384 cells (316 um2 to 374 um2) before the reset was timed. These
       runs were not repeated on ca53fbd. On ca53fbd ``make pnr``, with the
       second repair and the reset timed, gives the two units 2,234 and 3,442
       cells, and both meet setup, hold, recovery and removal at both corners,
       worst hold slack 17.8 ps and 16.4 ps at the fast corner (the README's
       layout table).
   * - The register files' pin access needs settings of the wheel's own
     - Each register file has its 210 signal pins in one M4 column, 24 nm from
       the macro's own M4 supply straps, so an M4-M5 via dropped onto a pin
       breaks the spacing to them. On the RTL of 730ccdc ``make pnr
       PNR_UNIT=jtg_sched_wheel`` with the common settings, for the wheel's 56
       of these macros, ends its detailed routing with 4,652 violations,
       4,455 of them on M4 and most at pin columns hemmed in by the supply
       wires, and with unrouted nets, so the flow stops there. With the macros
       moved onto the track grid and an M5 routing obstruction along each pin
       edge, but the common placement density of 0.55, the router leaves six
       M4 spacing violations where clock leaf wires end at two register
       files' pin edges and supply straps. With both settings and a density of
       0.50 the wheel routes with no violation, meets both corners and its
       routed netlist is proved equal to the RTL. The runs without these
       settings were not repeated since. With them ``make pnr`` and
       ``make pnr-equiv`` on 85b93bf give the same result (the README's layout
       table).
       The settings are given to the wheel alone (Jasmine-TG design, section
       Layout settings). The other units with register files route clean
       without them.
   * - Builder ``idle_o`` is not a flop output
     - It depends on ``tx_tready_i`` through one gate so that a resynchronization
       leaves phase ``STOP`` in the accept cycle of the last beat.

Function
--------

No functional fault of the current build is known. One limit of the emission
rule can delay a cell with credit by one cycle when a stale cell is chosen just
before it.

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - A stale cell with credit is dropped in place of a choice
     - A stale cell that wins the choice on a channel with credit is dropped in
       the choice's cycle, and no cell is chosen in the next cycle, as after a
       choice. A cell that is first due in that cycle is chosen one cycle late.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - The purge unit's run cycle copy has no in-step assertion
     - Every other copy of the run cycle is compared with the run cycle in
       every cycle by an assertion in the scheduler's module (Jasmine-TG
       design, section Run cycle and its copies). The purge unit's copy, which
       its due test reads, is not, so a drift of it would show only as a
       purge at the wrong cycle against the model.
   * - The list proof does not reach a purge behind a head
     - The scheduler's list proof (``make formal``, ``jtg_sched_list``) is
       bounded to 26 cycles, and no purge of a cell behind a queue's head
       falls within that bound, so its purge properties (``ListPurgeKeepsOrder``
       and the purge case of ``ListTakenWhereHeld``) hold there only because
       no purge happens. They run as assertions in every simulation, where the
       unit and top-level tests purge cells at every position.
   * - Only one full-default test runs every window size
     - ``test_top_rx_misdelivery`` runs eight ports and 512 flows with ``WINDOW``
       32, 64 and 128. ``test_top_rx_snapshot`` runs the default configuration
       with ``WINDOW`` 64 only.
   * - ``ERR.SLOW_OVERRUN`` is raised only with four ports
     - With two ports, one port misdelivering at line rate stays within what the
       bank takes, so the two-port set of ``test_top_errors`` does not mask or
       clear this bit.
   * - The first register access after reset is not pinned to a cycle
     - The register port may accept from cycle 0, and the design first accepts
       in cycle 1. ``test_top_reset`` requires only that an access presented in
       cycle 0 completes with ``OKAY`` and takes effect.
   * - Verilator in CI runs one top-level test with eight ports and none with
       512 flows on two or four ports
     - CI gives Verilator the first parameter set of each module, and only
       ``test_top_rx_overload`` and ``test_top_wheel_migration`` start with
       eight ports and 512 flows. The
       simulator runs every set, among them the eight-port sets of
       ``test_top_rx_misdelivery`` and ``test_top_rx_snapshot`` and the
       512-flow set of ``test_top_reset``.
   * - The placement of a first cell enabled after the run start has passed
       its flow is checked only through emission order and the next write
     - ``test_top_start_writes`` ties such a cell on due with cells that the
       start places on its channel and with the cell of a second enable of the
       port. It must leave after the port's last flow, placed in run cycle
       ``-13``, and the second enable must be performed in ``-11``. A
       placement in ``-10`` whose enable stays pending up to ``-12`` would meet
       both, and no case tells it apart from the specified ``-12``.
   * - The scheduler list proof is bounded to 26 cycles
     - At four flows, two channels, a 32-slot fine wheel and 33-bit run
       cycles, 26 cycles reach the run start, coarse migrations and two
       commits, but not a flush after a commit, a second run after commits or
       a wrap of either wheel (Formal proofs, section Limits). The proof also
       takes no flow write from the run start until the scan runs, although the
       unit allows them. With flow writes in every cycle its tasks run far
       past the time limits of ``make formal``. In the CI run on de22b79 its
       twelve tasks took 152 s to 551 s of processor time each, of the 900 s
       that ``make formal`` allows each process.
   * - A CI run on two cores may pass the two hours that CI allows
     - No CI run on two cores was made. The clean-clone run on de22b79 (the
       RTL of e6d1f61) on eight cores (README, Running) took 2,483 s and used
       30,430 s of processor time: lint 1,351 s, the simulator's tests
       3,446 s, formal 10,824 s, coverage 14,277 s and mutants 525 s, with a
       netlist synthesis and simulation beside it for part of the time.
       Spread over two cores that is about 15,000 s, past the 7,200 s limit
       and far from the half hour aimed at. Coverage takes most of it, with
       the Verilator builds of the eight-port design (1,277 s) and of the
       four-port design (767 s) in that run, and formal the next most. The
       Verilator run of ``test_sched_long`` takes three times the simulator's
       time for reasons not yet found.
   * - The unit tests of a migration held open by placements need 512 flows
     - ``test_migration_appends_at_line_rate``, ``test_migration_third_round``
       and ``test_migration_long_list`` of ``test_sched`` find a migration that
       placements hold open only with 512 flows a port, because fewer flows
       cannot keep a coarse list long enough. Their 512-flow set is one of the
       long sets that CI leaves out (``make test-long``). In CI the case is
       covered at the top level by ``test_top_wheel_migration`` on the default
       configuration.
   * - No wait bound of one cell is proved
     - The emission rule lets every cell due no later than a waiting one go
       first, and a gap below one cycle gives a flow many such cells in a row,
       so no bound exists for one cell. ``jtg_sched_list`` proves a commit in
       every cycle that may choose while a channel with credit has a due offer,
       and that the commit is never due after a due head of the tracked flow.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
