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
   * - 384 MHz is not met by the whole design
     - ``make synth`` of the default build on the RTL of 2cb0947 (3,259,662
       cells) meets the clock by the estimate with 6.2 ps to spare and misses
       by -169.3 ps by the timing report, from the channel of a holding entry
       (``u_hold.channel_q``) to the selected due (``u_select.sel_due_o``), 44
       levels. All 217 failing endpoints are in the schedulers: 193 in the
       select stage (the worst above, and -125.3 ps from the placed cell's
       channel register ``u_form.f2_channel_q``), 4 in the order stage (-108.7
       ps from the formation's F2 flow register through the successor's delta
       forward) and 20 in the formation (-10.7 ps, the same start). The
       formation's cycle plan (arrays addressed from registers, the random
       spread's product in F1, the arrays written from F2), the commit formed
       from both outcomes and the next pointers' write stage were built first,
       and each unit then had two timing attempts. The first whole-design
       build of that structure, with the formation's prefix adders, gave
       -243.8 ps by the timing report and -37.7 ps by the estimate (RTL of
       370f3b0), with the order stage's ripple compares worst. The second
       added a prefix carry to every due compare (2cb0947). The select
       stage's paths decode each 3-bit channel register into eight compares
       behind an inverter with some twenty loads. A one-hot copy of the held
       and placed channels for the select stage would take that decode off
       the path, and is not built.
   * - 384 MHz is not met by one port's flow scheduler alone
     - ``make synth-unit UNIT=jtg_sched`` on the RTL of 2cb0947 (313,217 cells)
       meets the clock by the estimate with 70.2 ps to spare and misses by
       -218.8 ps by the timing report, from the placed cell's channel register
       (``u_form.f2_channel_q``) to the selected due, 39 levels. All 57 failing
       endpoints are on that path. No failing path starts at the inputs
       ``quiesce_i`` and ``desc_ready_i`` any more.
   * - Scheduler next pointers are flip-flops
     - The requirements keep the wheel's flow lists in SRAM. The next pointers
       of a port are flip-flops with 19 write ports, 76,757 cells at the
       default size on the RTL of 2cb0947 (``make synth-unit
       UNIT=jtg_sched_links``), because no
       organization of the one-read one-write register files takes the writes
       of one cycle (design manual, Flow scheduler, Cell store and next
       pointers).
   * - The block is laid out unit by unit
     - The smallest configuration synthesizes to 531,228 cells on the RTL
       of d0ff360 (``make netlist-test``), far past the 40,000 cells of one
       layout, so each unit is laid out alone with the top's port budget at
       its ports. A path through logic on both sides of a unit boundary is
       timed in full only by synthesis of the top (``make synth``, the row on
       the whole design above).
   * - The units changed since d0ff360 are not laid out on the current RTL
     - The layout table of the README comes from the RTL of d0ff360. The
       builder and the scheduler's commit, formation, formation arrays,
       holding set, links, order, profile, queue, run, select and wheel units
       have changed since, the flow table unit (``jtg_sched_table``) is new,
       and none of them has been laid out or proved equal after layout on the
       current RTL. The netlist run from X (``make netlist-test``) was last
       made on d0ff360 as well.
   * - The queue and the holding set need a hold repair of their own
     - Nearly every output of these units comes straight from a register, and
       at the fast corner each such output needs several hold buffers to meet
       the port's minimum output delay (Jasmine-TG design, section Layout
       settings). With the common settings the hold repair acts on the fast
       corner and the output ports, but stops at its cap of a fifth of the
       cell count (946 and 1,154 cells after synthesis) after the clock tree
       and again after global routing, and the endpoints still missing hold
       keep none of their buffers. On the RTL of 596ea36 ``make pnr
       PNR_UNIT=jtg_sched_queue`` then leaves 13 outputs with negative hold
       slack at the fast corner, worst -18.2 ps from ``wheel_q`` to
       ``link_wheel_flow_o``, and ``make pnr PNR_UNIT=jtg_sched_hold`` leaves
       157, worst -29.0 ps from ``channel_q`` to ``channel_o``, none of them
       with a hold buffer. No other unit laid out on f2cab9c or 596ea36
       reaches the cap. A second hold repair after the clock tree without the
       cap (``syn/hold_repair.tcl``, given to these two units alone) adds 430
       and 921 buffers, and both units then meet both corners (Jasmine-TG,
       section Layout), worst hold slack 17.7 ps and 17.1 ps at the fast
       corner. The holding set grows from 282 um2 to 336 um2. Both routed
       netlists are proved equal to the RTL (``make pnr-equiv``).
   * - The register files' pin access needs settings of the wheel's own
     - Each register file has its 210 signal pins in one M4 column, 24 nm from
       the macro's own M4 supply straps, so an M4-M5 via dropped onto a pin
       breaks the spacing to them. With the common settings the wheel, with 56
       of these macros, leaves 5,443 router DRC violations on the RTL of
       09f3c36, 5,118 of them on M4 and nearly all within 0.15 um of a pin
       column, and the extraction of the final report refuses the layout.
       With the macros moved onto the track grid alone, the pins half-way
       between M5 tracks, 1,992 violations and unrouted nets are left after
       four rounds. With an M5 routing obstruction along each pin edge as
       well, the wheel routes with no violation and meets both corners
       (``make pnr PNR_UNIT=jtg_sched_wheel``, Jasmine-TG, section Layout),
       and its routed netlist is proved equal to the RTL (``make pnr-equiv
       PNR_UNIT=jtg_sched_wheel``). Both settings are given to the wheel alone
       (Jasmine-TG design, section Layout settings). The other units with
       register files route clean without them. On the RTL of d0ff360 the
       wheel also needs a placement density of 0.50: at the common 0.55 the
       router leaves three M4 spacing violations between a clock leaf wire and
       one register file's pin edge and supply strap, the same with another
       router seed.
   * - Builder ``idle_o`` is not a flop output
     - It depends on ``tx_tready_i`` through one gate so that a resynchronization
       leaves phase ``STOP`` in the accept cycle of the last beat.

Function
--------

No functional fault of the current build is known, and
``dv/known_failing.txt`` lists no test.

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
       ``test_top_rx_overload`` starts with eight ports and 512 flows. The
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
       unit allows them. With flow writes in every cycle its tasks reach only
       23 cycles in 25 minutes on a machine loaded about twice over, far past
       the time limits of ``make formal``. Each of its nine tasks takes 100 s
       to 269 s of processor time, of the 900 s that ``make formal`` allows
       each process, and up to 740 s of wall time beside coverage (``make
       formal`` in an eight-core CI run).
   * - A CI run on two cores takes 5,850 s of the two hours that CI allows
     - A clean-clone ``.ci/run`` limited to two cores of this machine, with an
       empty HOME, on 5ad74be, passed 193 checks in 5,850 s: lint 346 s, the
       simulator's tests 1,266 s, elaboration 9 s, formal 1,174 s (no proof
       task over 240 s of processor time, of its 900 s limit), coverage 2,797 s
       and mutants 247 s. That is inside the 7,200 s limit by 1,350 s, not by
       the wide margin aimed at. The slowest cases are the Verilator coverage
       runs of ``test_top_rx_late_merge`` (1,277 s with its eight-port build)
       and ``test_sched_long`` (960 s). The current revision adds top-level
       cases, among them the enable sweeps of ``test_top_sched_hazards``,
       whose wall clock limit is 2,400 s, and has not been run on two cores.
   * - No wait bound of one cell is proved
     - The emission rule lets every cell due no later than a waiting one go
       first, and a gap below one cycle gives a flow many such cells in a row,
       so no bound exists for one cell. ``jtg_sched_list`` proves a commit in
       every cycle that may choose while a channel with credit has a due offer,
       and that the commit is never due after a due head of the tracked flow.
   * - Assertions are off at time zero
     - A simulator started from a random state can see a clock edge before the
       testbench drives the reset.
