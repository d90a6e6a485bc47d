Jasmine-TG test plan
====================

The design is checked against a transaction-level reference model that is
written from the interface specification alone. The model predicts every
transmitted cell to the cycle and byte, and every counter that software can
read. The top-level testbench drives ``jtg_top`` with cocotb and pyuvm, runs the
model over the inputs it actually drove, and compares the two.

Reference model
---------------

The model lives in ``dv/model`` and imports nothing from cocotb, so it runs and is
unit tested under plain pytest (``dv/test_model.py``).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``cell.py``
     - Header fields, the header check, the PRBS31 payload (NumPy) and the
       CRC-32 trailer (``zlib``), beats and byte enables.
   * - ``timebase.py``
     - The accumulator, ``T(n)`` and ``E(n)``, increment writes, steps and the
       firing cycle of programmed-time events.
   * - ``emission.py``
     - Flows, the five profile kinds in 48.24 arithmetic, wheel, holding and
       late queues per channel, the choice, presentation under a ``tready``
       pattern, credit counters, resynchronization, slips and starvation, and a
       log of every choice with the queues of its channel.
   * - ``receive.py``
     - Framing, the verifier classes, latency with epoch correction, the
       sequence checker, flow statistics, histograms, port counters and
       snapshots.
   * - ``fabric.py``
     - The fabric between transmitters and receivers: delay, drop, duplicate,
       reorder within or beyond the window, misroute within the misdelivery
       limit, bit errors, framing damage, and credit returns that can be held
       back or lost.

The transmit model runs in absolute cycles and takes the ``tready`` value of
every cycle and every credit transfer exactly as the testbench drove them.
Expected cells are therefore exact even when the fabric reacts to the design.

Testbench
---------

The environment in ``dv/env`` samples every port once a cycle in the read-only
phase and drives inputs right after the rising edge. Cycle numbers follow the
specification, so cycle 0 starts one edge after ``rst_ni`` is first sampled
high. The register port is driven by the AXI4-Lite master of cocotbext-axi.
Register addresses, fields and table codes are parsed from ``sw/jtg_regs.h``,
and the register map of the specification is used only while that file does
not exist.

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - ``Bench``
     - Clock, reset, cycle loop, ``tready`` patterns, receive and credit
       drivers, transmit and receive monitors, cycle watchdog. It can assert
       ``rst_ni`` in the middle of a cycle and number cycles again from the
       release. The receive driver can hold ``tvalid`` low between the beats
       of a cell, for the idle cycles that the injector gives a cell or for
       random ones drawn by the test's ``BEAT_GAPS`` setting (none by
       default).
   * - ``CycleAxiLite``
     - AXI4-Lite master driven from the cycle loop, for tests that present a
       register access in a chosen cycle or hold a response back. It takes the
       place of the cocotbext-axi master in those tests.
   * - ``Registers``
     - Register and table access by name. It records the cycle in which
       ``BVALID`` was first asserted for every write and the cycle in which
       every read was accepted, which the time base model needs.
   * - ``Scoreboard``
     - Comparison of cells, accept cycles, time stamps and table contents
       against the model.
   * - ``JtgTest``
     - Base test. Every programming step is mirrored into the model.

Every test has a cycle watchdog, so a hang fails. Seeds are fixed. A test reads
the live tables only after every cell has been counted, that is at least 160
cycles after the last beat.

Checks made in every traffic test
---------------------------------

* Every first-beat accept cycle and every beat accept cycle equals the model.
* Every transmitted cell equals the encoding of the model's cell, with the
  time stamp ``T(a) + TX_CORR`` and the epoch ``E(a)`` of its accept cycle.
  The model keeps each half of ``TX_CORR`` by the cycle in which ``BVALID`` of
  its write was first asserted, and takes a write into the stamp two cycles
  later.
* While a first beat waits for ``tready``, epoch and time stamp follow the time
  base every cycle and no other bit changes. ``tvalid`` never falls before a
  beat is accepted.
* No cell is accepted before its due cycle.
* Flow statistics, slip counters and port counters equal the model.
* For every flow, cells sent equal in-order plus reordered arrivals plus lost
  cells plus the zero bits in the window plus cells not yet arrived, using the
  counters read from the design.
* Every ``CREDIT_COUNT`` lies between 0 and ``CREDIT_INIT`` and equals the model
  once traffic has stopped.
* Every copy of a port's run cycle (the wheel's scan slot and look-ahead, the
  placement, eligibility, enable and paced bases and the builder's count and
  limit base) equals the run cycle plus its lead in every cycle, and the
  wheel's scan flag equals the sign compare it stands for (assertions in the
  scheduler, the wheel, the formation arrays, the builder and the top).

Features and tests
------------------

Top-level tests are in ``dv/tests``. Most run with ``NUM_PORTS = 2``,
``FLOWS_PER_PORT = 256`` and ``WINDOW = 64``. ``test_top_full_ports`` and
several receive tests also run with four ports, ``test_top_rx_misdelivery``
runs the default eight ports with 512 flows at each window size, and the
parameter range below names the other sets. ``test_top_rx_classes`` sends
20,000 cycles of traffic through the impairing fabric on two and four ports of
256 flows.

.. list-table::
   :header-rows: 1

   * - Feature
     - Model unit tests
     - Top-level test
   * - Reset values, outputs low in reset, ``INIT_DONE`` and receiver
       ``tready`` from cycle 1,024
     -
     - ``test_top_registers``, ``test_top_reset``
   * - Reset in mid-traffic and during the sweep, every valid and ready
       output low from the moment ``rst_ni`` falls, reset values, tables and
       traffic afterwards as after a first reset
     -
     - ``test_top_reset``
   * - An access on every port presented in cycle 0 and in cycle 1,024
     -
     - ``test_top_reset``
   * - Register access, writable bits, ``SLVERR`` for undecoded addresses and
       absent ports
     - ``test_register_header_matches_register_map``
     - ``test_top_registers``
   * - ``TIME_LO`` and ``TIME_HI``, increment writes, steps and ``EPOCH``
     - ``test_time_*``, ``test_event_fire_cycle``
     - ``test_top_registers``, ``test_top_latency``
   * - Tables after the sweep, flow entry round trip, bad commands, ``ERR``
       write 1 to clear, ``IRQ_STATUS`` and ``irq_o``
     -
     - ``test_top_registers``
   * - Cell format, header check, PRBS31 payload, CRC-32 trailer
     - ``test_header_check_*``, ``test_prbs_*``, ``test_cell_layout``
     - every traffic test
   * - Constant rate at several rates and lengths, length clamping
     - ``test_constant_rate_exact_cycles``, ``test_fractional_gap``
     - ``test_top_constant_rate``
   * - Rate over every window of 10,000 cells
     -
     - ``test_top_rate``
   * - Every flow of four ports, collisions in one slot and overlapping
       cells, a profile apply in mid-run with and without a change of kind
     -
     - ``test_top_full_ports``
   * - Back-to-back cells with zero slip
     - ``test_back_to_back_*``
     - ``test_top_back_to_back``
   * - On/off, ramp, random and credit-paced profiles
     - ``test_on_off_*``, ``test_ramp_*``, ``test_random_*``,
       ``test_credit_paced_profile``
     - ``test_top_profiles``, ``test_top_latency``
   * - Burst position kept while an apply gives a flow another kind and
       taken up again when it returns to bursts, burst counts lowered below
       and raised above the positions of flows in mid-burst
     - ``test_burst_position_kept_across_kinds``,
       ``test_burst_count_changed_mid_burst``
     - ``test_top_profile_state``
   * - Shadow profile writes performed before, in and after the apply cycle
       and during the refill
     - ``test_shadow_write_around_the_apply``
     - ``test_top_profile_state``, ``test_top_table_paths``
   * - A running ramp given a new ``STEP`` and ``B`` by one apply, and by two
       with no cell of the flow formed between them
     - ``test_ramp_steps_with_the_table_of_its_formation``,
       ``test_ramp_steps_with_the_last_of_two_applies``
     - ``test_top_profile_state``
   * - Choice order: due cycle, wheel before late queue, lower channel
     - ``test_two_flows_same_due_order``, ``test_lower_channel_wins_tie``,
       ``test_holding_and_late_queue_priority``
     - ``test_top_constant_rate``, ``test_top_credits``
   * - Slips under ``tready`` stalls and the slip table
     - ``test_tready_stall_slips``
     - ``test_top_latency``, ``test_top_profiles``
   * - Credit recurrence, return delay, overflow, absent-port returns,
       starvation
     - ``test_credit_*``
     - ``test_top_credits``
   * - A return and a choice on one counter in one cycle, at the ceiling and
       below it
     -
     - ``test_top_credit_recovery``
   * - Cycle of ``ERR.CREDIT_STARVED``, one error per episode
     -
     - ``test_top_starvation``
   * - Verifier classes, CRC status, payload bit errors
     - ``test_error_classes``, ``test_framer_overlong_discards_rest``
     - ``test_top_classes``, ``test_top_rx_classes``
   * - Sequence checker classes and lost counting, every window size
     - ``test_sequence_classes_and_lost``, ``test_lost_bits_shifted_out``,
       ``test_conservation_invariant``, ``test_lost_saturates``
     - ``test_top_classes``, ``test_top_rx_classes``, ``test_top_rx_corners``
   * - Misdelivery within the limit, aligned bursts, eight ports at line rate
     - ``test_misdelivered_counts_at_arrival_and_bank``
     - ``test_top_classes``, ``test_top_rx_misdelivery``
   * - Idle cycles between the beats of received cells, classification by
       the cycle of the last beat, then by port
     - ``test_cells_classified_by_last_beat``,
       ``test_same_last_beat_ordered_by_port``,
       ``test_framer_keeps_the_last_beat_cycle``
     - ``test_top_rx_corners``, ``test_top_classes``
   * - Latency with corrections and epoch correction, stale cells, histograms
     - ``test_latency_epoch_correction``, ``test_unapplied_steps_count_zero``,
       ``test_stale_epoch_and_clamp``, ``test_histogram_bins``
     - ``test_top_latency``, ``test_top_time_steps``
   * - ``TX_CORR_LO``, ``TX_CORR_HI`` and both written during traffic, the
       first cell stamped with each new half
     - ``test_tx_correction_halves_take_effect_two_cycles_after_bvalid``
     - ``test_top_latency``
   * - Steps applied while a first beat waits on ``tready``, cells held across
       three steps (corrected) and four (stale)
     -
     - ``test_top_time_steps``
   * - The epoch counted from 255 to 0 in ``EPOCH``, in the epoch byte of a
       cell and in the latency correction of cells that arrive after the wrap
     -
     - ``test_top_time_steps``
   * - Programmed start and stop whose firing cycles move with increment
       writes, and a second run after a stop
     - ``test_second_run_continues_the_sequence``
     - ``test_top_time_steps``
   * - Snapshot contents, ``SNAP_DONE`` and ``SNAP_REFUSED``
     - ``test_snapshot_before_cycle``,
       ``test_snapshot_takes_cells_by_last_beat``
     - ``test_top_snapshot``, ``test_top_rx_snapshot``, ``test_top_rx_corners``
   * - ``STATUS`` in the firing cycle of a snapshot refused during a clear
     -
     - ``test_top_clear_snapshot``
   * - Writes to read-only tables, statistics clear, run cycle readout
     -
     - ``test_top_cov_tables``
   * - Index range and unused words of every table, the read-only bits of
       ``TBL_CMD``, a shadow profile write during the refill, ``FLUSHING``
       after a stop, slip counters and next sequence after an entry write
     -
     - ``test_top_table_paths``
   * - Transmit flow reads within the table bound while both ports send back
       to back above line rate and while ``tready`` is low for 300 cycles, and
       reads of flows that are chosen every few cycles
     -
     - ``test_top_table_paths``
   * - Every ``ERR`` bit raised by its own cause, ``IRQ_STATUS``, ``irq_o``
       under each mask, write 1 to clear bit by bit, the cycle of ``irq_o``
       after each ``ERR`` and ``ERR_MASK`` write and after a starvation
     -
     - ``test_top_errors``, ``test_top_rx_late_merge`` (``LATE_MERGE``)
   * - A read and a write of one register in the same cycle, writes to
       read-only registers, a credit ceiling lowered below the counter
     -
     - ``test_top_register_pairs``
   * - Stop, flush and ``RUNNING``
     - ``test_stop_chooses_nothing_after``
     - every traffic test
   * - A stop while a first beat waits on ``tready``, ``RUNNING`` until the
       waiting cells have left, and starts armed before and after that
     -
     - ``test_top_sched_hazards``
   * - Flow entry write during a run, and one that moves a flow off a channel
       without credit
     - ``test_flow_write_drops_cell``,
       ``test_stale_cell_leaves_a_channel_without_credit``
     - ``test_top_cov_flow_write``
   * - Coarse wheel blocks that take next cells at line rate while they
       migrate, with cells due at the placement threshold
     -
     - ``test_top_wheel_migration``
   * - Scheduler hazards: entry writes that meet a queued cell, enables one to
       three cycles after a drop, writes swept over the choice of their cell
       and over the forming of a replacement, crowded wheel queues, late
       queues of one cell, dues two cycles apart, stops swept across a choice
       and across a drop, a channel emptied by a credit return while another
       cell of it falls due, entry writes of random gap flows swept over their
       choices after an apply that widens the spread, enables swept across a
       ``tready`` stall and across a wait for credit
     - ``test_no_choice_in_the_cycle_after_a_drop``,
       ``test_enable_placed_after_choice_or_drop``,
       ``test_write_in_the_choice_cycle_comes_first``,
       ``test_write_in_the_formation_cycle_drops_the_new_cell``
     - ``test_top_sched_hazards``
   * - Enables, disables and rewrites performed while the run start places
       flows, for flows placed before, in and after the cycle of the write
     - ``test_start_takes_writes_up_to_the_flow_placement``
     - ``test_top_start_writes``
   * - Placement order of a first cell enabled during the run start, tied on
       due with first cells that the start places on its channel
     - ``test_flow_writes_wait_through_the_start``
     - ``test_top_start_writes``
   * - Flow writes that wait for a placement of another flow of the port or
       for a pending enable, during the run start and during a run
     - ``test_flow_write_waits_for_a_placement_of_another_flow``,
       ``test_flow_write_in_its_own_placement_is_performed_at_once``,
       ``test_flow_writes_wait_through_the_start``
     - ``test_top_start_writes``
   * - Resynchronization, with returns counted during ``DRAIN`` and one
       discarded in the load cycle
     - ``test_resync_reloads_counters``
     - ``test_top_profiles``, ``test_top_credit_recovery``

Reset
-----

``test_top_reset`` runs two lives of the block. In the first, every receiver,
the sideband and the register port (a read and a write) are presented a
transfer in cycle 1,024. The receivers and the sideband must take it in that
cycle, and the read of ``STATUS`` must show ``INIT_DONE`` exactly when it is
accepted in cycle 1,024 or later. A run is then started with both flows of each
port loading it near line rate, and a snapshot, a stop far in the future, an
unmasked error and changed corrections, time base and histogram settings are
left behind. ``rst_ni`` falls in the middle of a cycle in which every
transmitter and one receiver are inside a cell, a credit return is presented,
a table command is busy and a register read and write each wait on a held-back
response. From that moment until cycle 0 every valid and ready output and
``irq_o`` must be low, while every valid input is held high. Cells completed
before the reset must equal the model run up to the cut cycle.

In the second life the same transfers are presented in cycle 0. The receivers
and the sideband must take them in cycle 1,024 and not before, and the read
presented in cycle 1,023 must show ``INIT_DONE`` clear. Every register must
hold its reset value and every table entry the first life touched must read as
the sweep leaves it. The same traffic then runs and is checked against a fresh
model. The register port may accept from cycle 0, so the test requires only
that the early accesses complete with ``OKAY`` and take effect.

A second case asserts ``rst_ni`` in cycle 512 of the sweep, while a receive
flow write waits for ``INIT_DONE`` and a cell and a credit return wait for
``tready``. The sweep must start again in full, with ``INIT_DONE`` clear
before cycle 1,024 and the receivers and the sideband ready from cycle 1,024
after the new release, and the waiting write must be lost.

Scheduler hazards
-----------------

``test_top_sched_hazards`` puts the emission rule into the cases in which a
pipelined scheduler can go wrong, and compares every cell with the model as the
other traffic tests do. Each case is written in the terms of the specification,
so the test holds for any scheduler that keeps the rule.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``StaleCellsAndEnables``
     - Flows with one cell each are rewritten well before their cell reaches
       the choice, once kept enabled with a new length and sequence, once
       disabled, with neighbours due up to four cycles later on the same and
       other channels. A pair 6 cycles apart on a channel with one credit puts a
       cell in the late queue, where it is rewritten and dropped without a
       credit three cycles after the write. Five flows are disabled and
       enabled again by a write performed one, two or three cycles after their
       drop.
   * - ``WheelQueueMerges``
     - Eight flows of port 0 and ten of port 1 due in one cycle on one
       channel, with single flows due one to twelve cycles later on the same
       channel and on others, and chains of flows due exactly two cycles apart.
       Most flows repeat every 400 cycles. A second crowd and a few others
       repeat every 397 cycles and so drift through them.
   * - ``LateQueueHandover``
     - Gaps of 6.0 to 7.5 cycles, inside the placement threshold, on two
       channels of each port with eight credits, while the testbench holds
       credit returns back for 30 to 36 cycles in every 200.
   * - ``BackToBackStops``
     - A gap 2.0 flow of 64-byte cells alone on port 0, which must never slip,
       and a gap 3.0 flow of 96-byte cells on port 1. Six runs stop in run
       cycles 150 to 155, so the stop meets every position of a choice on both
       ports, and each run is restarted. A flow of port 1 is rewritten in every
       run so that its stale cell is dropped in run cycle 154, and the stops
       fall before, in and after that drop. Another is rewritten while its next
       cell waits through the third stop.
   * - ``WritesAtTheChoice``
     - Flows that send a pair of cells 40 cycles apart. Six are rewritten by a
       write performed two cycles before to three cycles after the choice of
       the first cell, so one write meets that choice and one the forming of
       the second cell. Five are rewritten well ahead, so the first cell is
       dropped, and again one cycle before to three cycles after the drop, so
       one write meets the forming of the replacement and one its choice.
   * - ``DrainMeetsNewDues``
     - Five flows of one channel fall due while it has no credit, out of flow
       order and with a tie, and wait in its wheel queue. The testbench then
       returns six credits at once, and the channel sends a cell in every
       choice of its port. A sixth flow of the channel falls due one cycle
       later in each period, from four cycles before to nine cycles after the
       first choice after the return. Port 0 sends 64-byte cells on channel 2
       and port 1 96-byte cells on channel 7, so the choices come two or three
       cycles apart. The fabric withholds every credit.
   * - ``StopsAroundADrop``
     - A flow whose first cell is queued is rewritten early in the run and
       stays enabled, with a new channel, length and initial sequence, so the
       cell is dropped at its choice and a replacement is due at once. Seven
       runs stop from three cycles before to three cycles after the drop, each
       followed by a run with the same entries. The block is otherwise idle,
       and in a second set of seven runs a gap 3.0 flow of the same port is due
       with the victim, so the drop takes its choice.
   * - ``WritesAcrossASpreadApply``
     - Random gap flows of 64-byte cells with ``A`` of 2.0 cycles, so a flow
       can be chosen every other cycle, one alone on port 0 and two of the same
       profile on port 1, which is overloaded and chooses them in turn. Each of sixteen runs widens ``B`` from 1.0 to 3.0 by a shadow write
       and an apply in run cycle 100 or 101, and then rewrites the lone flow and
       one flow of port 1, kept enabled, with a new seed in the first eight runs
       and another random profile in the last eight. The issue cycle of the
       writes moves by one from run to run over eight cycles, and the traffic
       before them is the same in every run of a set.
   * - ``EnablesBehindBackPressure``, ``EnablesWithoutCredit``,
       ``EnablesBehindBothStalls``
     - Both ports repeat an episode every 400 cycles. A 64-byte cell on
       channel 1 presents its first beat in the episode's first cycle, a cell
       on channel 3 is due one cycle later and a 128-byte cell on channel 2
       three cycles later. The first test holds ``tready`` low for 24 cycles
       from the first beat, so the second cell is chosen and waits while the
       channel 2 cell is due. The second leaves ``tready`` high and channel 2
       without credit until a return 22 cycles in. The third does both, with
       the return 28 cycles in. In each episode an idle flow of channel 2 is
       enabled by a write performed five cycles before to five cycles after the
       stall's first cycle or the port's first choice after it, with start
       offsets 0 and 12, 44 episodes a port. The enabled flow has a constant
       profile on port 0 and a random one on port 1. Once its second cell
       presents its first beat it is rewritten to a single-cell profile, so its
       third cell is dropped and replaced. The fabric withholds every credit.
   * - ``StopWhileAFirstBeatWaits``
     - A flow of 128-byte cells every 10 cycles on port 0, whose ``tready``
       is low from run cycle 205, so the first beat of the cell due in 210
       waits and the next cell is chosen. A stop fires in run cycle 267 and
       ``tready`` returns 280 cycles later. A start set to fire 150 cycles
       after the stop must be ignored. ``STATUS`` is polled from the stop, and
       no read may show ``RUNNING`` clear while the first beat waits or before
       the model's last beat of the run. A start with a time already passed is
       armed as soon as ``RUNNING`` clears, and the next run's cells and the
       slip table, with each slip taken in the run of its own cell, must equal
       the model.

The test counts the choices of the model's log that meet each hazard, and
requires a least number of each: a choice from a wheel queue that offers three
or more cells, with a later cell of the channel becoming due and the next choice
of the port taken from the same queue (20), a choice of the only offered wheel
cell while the next wheel cell of the channel is due two cycles after it (20),
and a choice from a late queue of one cell in the cycle another cell of the
channel moves into it (10).

``DrainMeetsNewDues`` requires every flow to send one cell in every period, and
the sixth flow's cell to fall due in each cycle from three before to three after
each of the first three choices after a return, by the model's choices.
``StopsAroundADrop`` requires the stop to fall in each cycle from three before to
three after the model's drop in both sets. In the run after a stop, the rewritten
flow must send exactly one first cell, whose sequence is the new initial sequence,
or the next one when its replacement was sent before the stop.

``WritesAcrossASpreadApply`` requires, in each set, a write on port 0 performed
in the cycle of a choice of its flow and writes one, two and three cycles after
one. On port 1 the other flow's cell is placed in every cycle in which the
written flow is chosen, which holds the write off by a cycle. There it requires
writes one, two and three cycles after a choice of the written flow and two
writes in a choice cycle of the other flow. Every cell formed before the apply
must have a gap below 3.0 cycles, and some formed after it a wider one.

The stall tests require an enable performed in every cycle of each sweep except
those in which the port places a cell of another flow, where the rule holds the
write off. On each port at least 16 enables must be performed while the channel
2 cell is due and waits behind a full slot or a channel without credit, and in
the third test at least 12 behind both. The enabled flow must send its initial
sequence and the next one with its own tag and its profile's length, then the
replacement with the rewritten initial sequence. After an enable aimed at the
end of a stall the port's first choice must come in the cycle the stall
predicts.

Every flow write is given to the model by the cycle in which its ``TBL_CMD``
write is accepted, and the model finds the cycle ``w`` in which it is performed
by the rule of the specification. ``w`` must come no later than the first read
that finds ``TBL_CMD.busy`` clear. A write that makes a queued cell stale shows
``w`` only through that bound, because any cycle between the placement and the
choice gives the same cells. An enable shows it through the due cycle of its
first cell. The writes that meet a choice, a forming cycle or an enable's
distance from a drop are aimed from the acceptance cycle, and the test counts
the meetings in the model. It requires one write in the cycle of its cell's
choice, one in the forming cycle of the next cell, a second write in the forming
cycle of a replacement, and enables performed one and two cycles after their
drop.

Stale cells
-----------

``test_top_stale_drops`` checks the requirements for flows rewritten during a
run without the model, from the cells seen on the link and the registers, so it
holds whatever cycle each drop takes. On port 0, channel 2 has no credit and
channel 5 has credit.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic and checks
   * - ``MovedSecondInWheelQueue``, ``MovedDeepInWheelQueue``
     - Flow 56 waits on channel 2 behind one or three other flows' cells in the
       wheel queue and is moved to channel 5 by a write. ``TX_DROPPED`` counts
       one drop, flow 56 sends its first cell on channel 5 within 40 cycles of
       the write and from then on one cell for each ideal time of the old
       cell's sequence, within one cell, and the flows ahead send nothing.
   * - ``MovedInLateQueue``
     - The same with the cells enabled during the run, so that they wait in the
       late queue.
   * - ``MovedBeforeItsDue``
     - Flow 56 is written while its cell is 2,900 cycles ahead of its due in the
       wheel. Its first cell on channel 5 comes within 1,200 cycles of the old
       due.
   * - ``DropsBesideACreditedFlow``, ``DropsOfTwoFlowsBesideACreditedFlow``
     - One or two flows on channels without credit are rewritten 130 times, 0 to
       40 cycles apart, beside flow 37 on channel 5 with a gap of 20.5 cycles.
       Every first beat of flow 37 is accepted 0 to 1 cycle after its ideal
       time, its slip table stays zero, and ``TX_DROPPED`` counts every write.
   * - ``HeadDropBeforeACreditReturn``
     - Flow A's cell (due ``d``, ideal time ``d - 0.9``) and flow B's (due
       ``d + 2``, ideal time ``d + 1.5``) head channel 2's wheel queue, and a
       single credit returned in ``d - 2`` counts from ``d``. A is disabled by a
       write performed in ``d - 6``, ``d - 5`` or ``d - 4``, one episode each.
       B's first beat is accepted 0 to 1 cycle after its ideal time, its slip
       table stays zero, and ``TX_DROPPED`` counts every write.
   * - ``PurgedHeadAfterCollision``
     - Three flows collide in slot 300 on channels 1, 3 and 5. The stale cell of
       the one on channel 5 is purged from the head of its wheel queue in the
       cycle after the second choice of the slot, and the cell behind it, with
       credit and no collision, is chosen in the next cycle with no slip.
   * - ``PurgedSecondBeforeHeadChoice``
     - The stale second of a wheel queue of four cells is purged in the cycle
       before the head's choice. The head goes in the cycle the slot collision
       gives, and the two cells behind it at their ideal times with no slip.
   * - ``DropOfLateHeadBeforeACreditReturn``
     - A stale late-queue head on a channel without credit is dropped, and the
       late queue's next cell, whose credit counts from the next cycle, is
       chosen in that cycle.
   * - ``DropOfMovingCellBeforeACreditReturn``
     - A stale held cell is dropped in the cycle it joins its empty late queue,
       and the channel's next held cell, with credit from the next cycle, joins
       and is chosen there with no slip.
   * - ``HeadPurgeAfterLatePop``
     - Four bursts keep three or four cells in channel 0's late queue, and a
       stale wheel-queue head is purged in the cycle after a choice from the
       late queue. No assertion fires, every other cell is sent once in the
       order of the rule, and ``TX_DROPPED`` counts the purge.
   * - ``HeadPurgeAfterLatePopWheelOne``
     - The same with the stale cell alone in the wheel queue.

Profile state
-------------

``test_top_profile_state`` changes profiles with applies in mid-run. Its first
two tests run six or eight on/off flows on each of two ports, spread over the
channels and over start offsets, and the third one constant-rate flow a port.
Every cell, the slip tables and the port counters are compared with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``BurstsAcrossKinds``
     - An apply in run cycle 1,500 turns the four burst profiles into a
       constant, a falling ramp, a random and a rising ramp profile, and an
       apply in run cycle 3,000 turns them back into bursts. At least six
       flows must leave in mid-burst and resume at a nonzero burst position
       in the model.
   * - ``BurstCountChanges``
     - Applies lower ``N`` from 8 to 3, from 6 to 0 and from 5 to 2, and later
       raise it to 10, 7 and 9. At least three flows must be beyond the lowered
       ``N - 1``, and at least two must go on past the end of the lowered burst.
   * - ``ShadowWriteAroundApply``
     - One flow on each port takes profile 0. Writes of its shadow entry are
       performed from three cycles before an apply to two cycles after its
       refill, once with the entry written before the apply and once with it
       equal to the active entry, and a second apply follows each. The
       performed cycle is bracketed by ``TBL_CMD`` reads, and two writes whose
       brackets end and start in the apply cycle must both land in it. The
       shadow and active entries are read after the refill and after the
       second apply. A write before the apply cycle must be active at once,
       every later one only after the second apply.
   * - ``RampChangedByApply``
     - A ramp from 20 cycles up to 40 by 2 on port 0 is turned down by 3
       towards 10 by an apply 21 cycles before its eighth cell is formed, so
       its next gaps are 29, 26 and 23. A ramp from 300 up to 600 by 30 on
       port 1 gets two applies between the forming of its fourth and fifth
       cells, the first raising ``STEP`` to 70 and ``B`` to 900 and the second
       turning it down by 30 towards 100. The model must form no cell of that
       flow between the two applies.

Writes during the run start
---------------------------

``test_top_start_writes`` writes flow entries while the start places flows,
two writes a run, each aimed at a flow of its own port whose index lies up to
two below or above that of the flow placed in the cycle of the write. The model
finds the cycle of every write from its ``TBL_CMD`` acceptance. Each target flow
has a band of run cycles in which nothing else falls due on its port. A first
cell that an enable of an already passed flow places is due at least 140 cycles
into the run, so the cycle in which the start places it does not change its
emission, while its due cycle shows the cycle of the write.
``DisablesDuringStart``, ``EnablesDuringStart`` and ``RewritesDuringStart``
each require writes to meet the flow placed in their cycle and the flows placed
one cycle before and after it.

``WritesWaitForPlacements`` meets the cycles in which a flow write waits. The
start places a block of 16 enabled flows of port 0 in consecutive cycles. An
enable of a flow that the start has passed is accepted so that ``a + 4`` falls
in the middle of the block, and a second enable is accepted while the first is
pending, so it waits for the end of the start. During the run, six enables of
idle flows of port 1 are aimed at and next to the placement cycles of the
successors of a flow with a gap of 50 cycles, and at least two must fall in
such a placement. Two more are aimed at the placements of the replacements of
two stale cells, and at least one must fall there. Every cell, the slip table of every written flow and the port
counters are compared with the model. An enable is formed within two cycles of
its write during a run, before the next ``TBL_CMD`` write can be accepted, so no
write can meet a pending enable then.

``EnablesTieWithStartPlacements`` makes the cycle in which the start places a
first cell enabled during the start visible. Each swept enable targets a disabled flow, aimed as in the cases above
with delta from -3 to 2, and its port holds a group of enabled flows whose first
cells fall due in one run cycle. Three of them are on the target's channel, two
with lower and one with a higher index, and so is the port's last flow. One flow
below the target is on the next higher channel and one above it on the next lower
channel. The target's start offset is chosen from the cycle its write is aimed
at, so that its first cell ties with the group on either side of the rule. A
target reached enabled must leave between its lower and higher neighbours of the
channel, and one passed over must leave after the port's last flow. The lower
channel leaves first and the higher channel last. In one run a second enable of
the same port is accepted while the first is pending. It must be performed in
run cycle -11, after the placements of the last flow in -13 and of the pending
cell in -12, and its cell, due with the group, must leave after that pending
cell. Every cell is compared with the model. The deltas met must include -1
and 0, and each of the three orders must occur.

Parameter range
---------------

Each configuration of the Makefile runs at least one top-level test.

.. list-table::
   :header-rows: 1

   * - ``NUM_PORTS``, ``FLOWS_PER_PORT``, ``WINDOW``
     - Top-level tests
   * - 2, 256, 64
     - every top-level test but ``test_top_full_ports``,
       ``test_top_rx_misdelivery``, ``test_top_rx_overload``,
       ``test_top_rx_late_merge``, ``test_top_rx_beyond_limit``,
       ``test_top_sched_hazards`` and ``test_top_profile_state``
       (``test_top_start_writes`` in ``make test-long``)
   * - 2, 64, 32
     - ``test_top_rx_corners``, ``test_top_sched_hazards``,
       ``test_top_profile_state``, ``test_top_start_writes``
   * - 4, 256, 128
     - ``test_top_rx_classes``, ``test_top_rx_corners``,
       ``test_top_rx_misdelivery``, ``test_top_rx_beyond_limit``
   * - 4, 64, 64
     - ``test_top_reset``, ``test_top_errors``
   * - 2, 512, 128
     - ``test_top_reset``
   * - 8, 512, 64
     - ``test_top_rx_misdelivery``, ``test_top_rx_snapshot``,
       ``test_top_rx_overload``, ``test_top_rx_late_merge``,
       ``test_top_wheel_migration``

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Where it is checked
   * - Sequence wrap inside the window
     - The main flow of ``test_top_classes`` starts at 0xFFFF_FFF0, and one of
       its cells is held back across the wrap so that it arrives reordered.
       ``test_sequence_wrap_inside_window`` covers the checker alone.
   * - A duplicate of a cell already declared lost
     - In ``test_top_classes`` a cell and its copy are both held until more
       than ``WINDOW`` later cells have passed, so both are beyond the window.
       ``test_duplicate_of_lost_is_beyond`` covers the checker alone.
   * - The lost counter saturated by the largest skips
     - ``LostSaturates`` of ``test_top_rx_corners`` sends one flow three cells
       that each skip 2^31 - 1 sequence numbers, the largest skip that is still
       in order. A reordered cell, a duplicate and a cell at a distance of
       -2^31, which is beyond the window, arrive between them. The lost counter
       must read 2^32 - 1 after the third skip, and still after a short skip
       and a fourth largest skip. The other counters and the window of the
       flow, a second flow of the same bank and the counters of the receiving
       port must equal the model. The conservation of cells is not checked for
       the saturated flow, because its counter no longer holds every declared
       loss. ``test_lost_saturates`` and
       ``test_largest_skip_in_order_and_one_more_beyond`` cover the checker
       alone at every window size.
   * - A snapshot of a saturated lost counter
     - ``SnapshotOfSaturatedLost`` of ``test_top_rx_corners`` saturates the
       lost counter as ``LostSaturates`` does and fires a snapshot at a
       programmed time. A cell adding loss has its first beat four cycles before
       the snapshot and another in its cycle, and a reordered cell, a duplicate
       and two more skips follow. The snapshot statistics of both flows, the
       port's snapshot counters and its snapshot histogram must equal the model
       as of the snapshot cycle, and the lost counter must read 2^32 - 1 in both
       the snapshot and the live table.
   * - A misdelivered cell between back-to-back cells of one flow
     - In ``test_top_classes`` a flow on port 1 sends bursts of 24 back-to-back
       cells while cells of bank 0 are misrouted to port 1.
   * - A snapshot falling between a flow's read and write
     - ``test_top_snapshot`` fires a snapshot while one flow receives a cell
       every other cycle, so its counters are being updated in the snapshot
       cycle. A second snapshot fires during the copy and must be refused.
       In ``test_top_rx_snapshot`` a 96-byte cell of the boundary flow runs
       from ``p - 2`` to ``p`` and must be left out of the snapshot.
   * - Misdelivered cells with idle cycles between their beats among own
       cells sent back to back
     - In ``SpreadCellsBesideMisdelivery`` of ``test_top_rx_corners`` port 0
       sends 248-byte cells of a bank 1 flow with nine idle cycles before
       each beat after the first, each followed by nine 64-byte cells of bank
       0, so one cell in ten is misdelivered. Port 1 sends 64-byte cells of
       bank 1 back to back, the spread flow among them. Every cell is numbered
       in the order of its last beat, so the model must find every cell in
       order, and the stimulus must hold cells of the spread flow whose first
       beats come in another order. Flow statistics, windows, port counters
       and histograms must equal the model, and ``LATE_MERGE``, ``OVERRUN``
       and their ``ERR`` bits must stay clear.
   * - Own cells whose last beat comes 11 or more cycles after the first
     - In ``LongCellsOfTheOwnBank`` of ``test_top_rx_corners`` port 0 sends
       cells of its own bank whose last beat comes 11, 12 or 20 cycles after
       the first (8 beats with 4 or 5 idle cycles before the last, 4 beats
       with 3 before each, and 2 beats 20 cycles apart), each followed by two
       cells. Port 1 misdelivers one cell of the same flow 1, 4, 9 or 13
       cycles after the first beat of each long cell and otherwise sends its
       own cells. The checks are those of the case above.
   * - A snapshot firing inside a cell with idle cycles between its beats
     - ``SnapshotInsideASpreadCell`` of ``test_top_rx_corners`` fires a
       snapshot in cycle ``p`` while cells with idle cycles between their
       beats end just before ``p``, in ``p`` and well after it. At least two
       cells must begin before ``p`` and end in or after it, and the snapshot
       must hold none of them. The snapshot and live statistics of every flow,
       the port counters and the histograms must equal the model.
   * - Random idle cycles inside received cells under fabric impairments
     - ``test_top_classes`` holds ``tvalid`` low before a beat after the first
       with a chance of 0.25, for 1 to 12 cycles. At least 20 cells must span
       12 cycles or more from first to last beat.
   * - A checker queue popped in every cycle down to its last entry
     - The queue proof shows a head in the cycle after every pop that leaves
       an entry (``QueueHeadAfterPop``), and the same property is bound into
       both queues of every bank in ``test_checker``, whose over-limit case
       drains the misdelivery queues at one record a cycle.
   * - Two misdelivered records of one port more than 1,024 cycles apart
     - The slow path orders records on 11 bits of their arrival cycle.
       ``test_moves_far_apart`` of ``test_checker`` sends two misdelivered
       cells of port 1 1,400 cycles apart, with port 1 idle in between, and
       two of port 2 with its own cells in between. The moves must keep
       arrival order by whole arrival cycles, and each bank must classify
       its records exactly as the model does.
   * - One bank overloaded far beyond the misdelivery limit
     - In ``test_overrun_every_record`` of ``test_checker`` every other port
       misdelivers to bank 0 at line rate for 2,000 cycles. Every record is
       either applied once or counted as an overrun, and more than 255 are
       counted. In ``test_top_rx_overload`` all eight ports send cells of bank 0
       back to back for 3,000 cycles. ``OVERRUN`` of port 0 equals the model's
       classified cells of the bank less the cells it counted by class, and the
       bank's flows hold as many cells as its class counters.
   * - A late merge beyond the misdelivery limit
     - In ``test_top_rx_late_merge`` all eight ports send 64-byte cells back
       to back for 800 cycles. Port 0 sends every other cell to bank 0 and
       misdelivers the rest, and the other ports misdeliver every cell, one in
       eight of them to bank 0. Every stage of the slow path stays full, so a
       record waits about as many cycles as the stages hold records, and
       records for bank 0 reach it after own records of later arrival have
       been released. ``LATE_MERGE`` of bank 0 must be nonzero and that of
       every other bank zero. Each flow is fed by one port, so a late merge
       changes no class. The arrival counters equal the model's, each bank's
       ``OVERRUN`` equals the model's classified cells of the bank less the
       cells it counted by class, and ``ERR`` holds exactly ``SLOW_OVERRUN``
       and ``LATE_MERGE``. The test then masks ``LATE_MERGE`` into ``irq_o``,
       clears ``SLOW_OVERRUN`` under its own mask, and clears ``LATE_MERGE``
       with a one (a zero write keeps it), with ``irq_o`` checked four cycles
       after each write. ``test_over_limit`` of ``test_checker`` reaches late
       merges with eight ports and random misdelivery and checks each record
       applied once in the order the bank applied them.
   * - The statistics hold beyond the misdelivery limit
     - ``test_statistics_hold`` of ``test_checker`` overloads bank 0 at line
       rate and raises its hold for 1 to 17 cycles at a time, and once for 300
       cycles. No update may leave the bank six or more cycles after a cycle
       with the hold raised, and one must leave six cycles after each short
       hold ends. Every record is applied once or counted as an overrun, the
       delay buffer must overflow in the long hold, and a table operation of
       the held bank must finish within 8 cycles. ``test_hold_fills_and_drains``
       of ``test_stats`` sends an update in every cycle that the hold allows,
       six cycles after the hold as the checker bank takes it, and keeps a live
       read of the busy sub-bank waiting, so that every frame claims its
       reserved slot. The hold must rise more than once and fall once the
       updates stop, and the live and snapshot tables must equal the model.
       ``test_saturated_sub_bank`` requires that the hold never rises within
       the bank budget. In ``test_top_rx_beyond_limit`` four ports send
       back-to-back cells of bank 0 for 4,000 cycles, to flows of one sub-bank,
       while snapshots are copied one after another. Bank 0's class counters
       plus its ``OVERRUN`` must equal the cells sent, its flows must hold as
       many cells as its class counters, and every flow must keep its
       conservation with each drop as a lost or open sequence number. The
       assertion ``NoUpdateLost`` must not fire.
   * - A statistics clear during a snapshot
     - ``test_clear_during_snapshot`` of ``test_stats`` fires a snapshot under
       traffic and clears in its firing cycle, then one cycle later in each
       round, up to one cycle past the longest copy seen. Every clear inside the copy
       is refused and leaves the snapshot equal to the model, and the later
       one empties the live counters. ``test_top_clear_snapshot`` checks the
       same through the registers, with ``ERR.TABLE`` against the model.
   * - A snapshot firing during a statistics clear
     - In ``SnapshotFiringDuringAClear`` of ``test_top_clear_snapshot`` a
       clear has ``BVALID`` in cycle ``b`` and a snapshot fires in ``b + 1``,
       ``b + 2``, ``b + 3``, ``b + 4``, ``b + 9`` or ``b + 17``. Twice more a
       single ``CONTROL`` write arms the snapshot and clears, with a snapshot
       time already passed, so it fires in ``b + 2``. A ``STATUS`` read
       accepted in the firing cycle must return ``INIT_DONE`` and
       ``CLEAR_BUSY`` only (0x101), and a read after it must still find
       ``CLEAR_BUSY`` set. ``SNAP_BUSY`` must never be read set afterwards,
       ``ERR`` must hold ``SNAP_REFUSED`` without ``SNAP_DONE`` or ``TABLE``,
       and the snapshot tables must stay as the sweep left them.
   * - A snapshot refused during a clear
     - ``test_refused_snapshot_not_busy`` of ``test_stats`` clears and lets a
       snapshot fire 1, 2, 3, 7 and 40 cycles later, and once more in the
       cycle of a second clear. ``SNAP_BUSY`` must stay low in every firing
       cycle, every firing must be refused without ``SNAP_DONE``, and the
       second clear must be taken. An accepted snapshot must then show
       ``SNAP_BUSY`` in its firing cycle and refuse a clear of that cycle.
   * - A snapshot during the initialization
     - ``test_snapshot_during_init`` of ``test_stats`` fires a snapshot 50
       cycles after reset. It must be taken, and every snapshot table must
       read its initial value once the copy is done.
   * - Idle cycles between the beats of a received cell
     - ``test_idle_cycles_inside_cells`` of ``test_builder_verifier`` sends
       cells with up to 19 idle cycles before a beat, among them 8 beats with
       4 idle cycles before the last, 2 beats 20 cycles apart, header and
       framing errors and a cell cut off after 8 beats. Every record and
       event must carry the cycle of the last beat, come 6 cycles after it
       and take the latency from the first beat, in this test and in every
       other test of the module. ``test_idle_cycles_inside_cells`` of
       ``test_checker`` sends such cells of one bank from two ports, one of
       them misdelivering, and each bank must classify in the order of last
       beats. The proof ``jtg_verifier`` covers every spacing (Formal proofs,
       section Proofs).
   * - A reset inside a received cell
     - ``test_reset_inside_cell`` of ``test_builder_verifier`` resets the
       verifier after three beats of a 256-byte cell and sends the other five
       beats right after the reset. They must be framed as a cell of their
       own, here a header error, and the next cell must be classified.
   * - One statistics sub-bank saturated by updates
     - ``test_saturated_sub_bank`` of ``test_stats`` sends runs of 800 updates
       to the flows of one sub-bank with 54 idle cycles between them, reads
       those flows back to back and fires a snapshot in the second run. Every
       live read must finish within 256 cycles and the copy within 4,096.
   * - A statistics clear with every update slot in use
     - ``test_clear_under_load`` of ``test_stats`` clears in the middle of runs
       of 800 updates spread over every flow. ``CLEAR_BUSY`` must drop within
       the clear bound of the design manual (section Statistics), and each
       flow must then hold exactly the updates from some point on, with every
       update more than 80 cycles older than the clear wiped.
   * - The epoch wrapping from 255 to 0
     - ``EpochWrap`` of ``test_top_time_steps`` applies 252 steps before the
       run and eight more during it, 64 cycles apart and each of its own
       value. Cells of a port 0 flow stamped in epochs 253 to 255 are held in
       the fabric until one to four steps later, so they arrive after the
       wrap. The model must find a cell across the wrap at each distance from
       1 to 4, and the flow's latency minimum, maximum and sum and the bank's
       histogram must equal the model. ``TIME_LO``, ``TIME_HI`` and ``EPOCH``
       are read after every step and must equal the model, with ``EPOCH``
       going from 255 to 0.
   * - Latency with no step, or a single step, applied since reset
     - ``LatencyBeforeAnyStep`` of ``test_top_latency`` injects cells on port 1
       in epoch 0 with epoch fields at distances 0 to 4, whose steps were never
       applied, and after one step cells stamped before it at distances 1 to 4,
       where only ``S_1`` was applied. Each cell has a receive flow of its own.
       The model must give each cell the latency the test derives from the
       epoch rule, with every step not applied counting as zero, and each flow's
       latency minimum, maximum and sum, the histograms and ``STALE_EPOCH`` must
       equal the model. A port 0 flow runs through both phases, and at least
       three of its cells are held across the step.
   * - A ``TX_CORR`` write that meets a first beat
     - ``CorrectionWrittenDuringTraffic`` of ``test_top_latency`` writes the
       correction of port 0 while a gap 2.0 flow of 64-byte cells presents a
       first beat in every other cycle with ``tready`` high. The low half alone,
       the high half alone and both halves, low first, are each written eight
       times, with the issue cycle moving by one from write to write. For each
       half written, the last cell stamped with the old half and the first with
       the new one must be those the time base rule names, and the model must
       show that the first new cell was accepted two cycles after ``BVALID`` in
       some writes and three in others of each kind, so a write whose
       ``BVALID`` rises one cycle before a first beat is seen to miss it. Every
       value keeps the correction negative, so each latency carries the
       correction of its cell. The flow's latency minimum, maximum and sum must
       equal those computed from the model's stamps, and the histogram the
       model's. Port 1 sends under ``tready`` stalls, and its low half is then
       written twelve times with ``BVALID`` at the start of a stall. At least
       two of these changes must fall while a first beat waits, whose stamp is
       compared with the model in every cycle.
   * - A whole port's flows due in one slot while their channel has no credit
     - In ``test_top_credits`` 32 flows on channel 2 fall due in the same cycle
       with four credits, and again while every return is held back. In
       ``test_top_full_ports`` all 256 flows of port 1 fall due in one cycle on a
       channel with 16 credits while every return is held back until run cycle 900.
   * - A coarse block that placements reach at line rate while it migrates
     - At 512 flows a port, the unit tests of ``test_sched`` place successors
       one every two cycles into the block being migrated.
       ``test_migration_appends_at_line_rate`` gives 408 flows successors late
       in one block and 104 flows successors due 8 to 22 cycles after their
       placement in the same block, ``test_migration_third_round`` runs every
       flow at a gap of 1,100.5 cycles for three rounds, and
       ``test_migration_long_list`` walks a coarse list of 256 cells while the
       other 256 flows append to it. Every choice is compared with the model,
       and the wheel's assertions require every migration to end, with its
       last slot written, before the scanner reaches its block.
   * - A credit return in each cycle around a choice and around a resync load
     - ``test_credit_next_ok_positions`` of ``test_credit`` transfers a return in
       every cycle from ``c - 4`` to ``c + 3`` around a choice in ``c`` from one and
       from two credits, and around the ``LOAD`` cycle with and without a drain
       phase. ``credit_next_ok_o`` of every cycle without a choice is compared
       with the model's counter of the next cycle, here and in the random test.
   * - A ``RESYNC`` write in the cycle of a choice, a return or a sideband
       transfer of its port
     - ``ResynchronizeAcrossCreditTraffic`` of ``test_top_credit_recovery``
       resynchronizes port 0 twelve times with a drain of 20 cycles, each
       ``BVALID`` one cycle later on the port's traffic than the one before.
       Two flows at gap 6, three cycles apart, on channels 0 and 3 with a
       ceiling of 3 keep the port choosing, sending and getting a return every
       three cycles, and port 1 sends two flows of its own on the same
       sideband. ``CREDIT_COUNT`` of both channels and the ``RESYNC`` phase are
       read just after each write, during the drain and after the load. Cells
       of both ports, these reads, the slip table, the port counters and
       ``ERR`` must equal the model, and the model must show ``BVALID`` cycles
       that meet a choice, a transfer and a return of port 0, and a stop
       longer than one cycle.
   * - A ``CREDIT_INIT`` write that meets a choice in flight
     - ``CeilingWrites`` of ``test_top_credits`` writes 0 to the ceiling of a
       channel that port 0 chooses in every second cycle, twelve times at
       shifting phases, so that writes land in ``c``, ``c - 1`` and ``c - 2`` of
       a commit. On port 1 it writes 3 to a ceiling of 0 in each cycle from one
       before to three after a return's transfer, and it lowers a ceiling below
       the counter twice. Cells, the ``CREDIT_OVERFLOW`` port counter, ``ERR``
       and the counters must equal the model, and the model must show that
       each of these writes met what it was aimed at.
       ``test_credit_next_ok_ceiling_writes`` of ``test_credit`` writes random
       ceilings to and from 0 beside returns and choices and compares
       ``credit_next_ok_o`` with the model's counter of the next cycle in every
       cycle without a choice.
   * - A ceiling lowered below one channel's counter in the cycle in which a
       return overflows another channel of the port
     - ``OverflowMeetsLowering`` of ``test_top_credits`` lowers the ceiling of
       port 0 channel 2 from 100 to 50 while a return of 3 overflows channel 5,
       which holds its ceiling of 10. The write lands in each cycle from two
       before to two after that overflow. The port's ``CREDIT_OVERFLOW``
       counter must grow by one when both fall in one cycle and by two
       otherwise, as in the model. ``ERR``, ``IRQ_STATUS``, ``irq_o`` with the
       bit masked in and both counters are read before and after each trial
       and must equal the model, and ``ERR`` is cleared between trials. The
       model's own ``test_ceiling_lowered_as_another_channel_overflows`` checks
       the landings one cycle before, in and after the overflow.
   * - A due and the run cycle on both sides of 2^47 and 2^48
     - ``test_due_across_2_47`` and ``test_due_across_2_48`` of
       ``test_builder_verifier`` start the run cycle 90 cycles before each
       boundary and load cells before it that are due after it. Every first beat
       must be presented at its due or when the port frees, as in the other
       builder tests.
   * - A transmit flow read while the port is saturated
     - ``FlowReadsUnderLoad`` of ``test_top_table_paths`` asks port 0 for three
       flows of 256-byte cells every 12.0 cycles and port 1 for three flows of
       64-byte cells every 3.0 cycles, so both send back to back, which the test
       requires over every read. Reads cycle through these flows, a slow flow
       and a disabled entry of each port, and go on while port 0, then port 1,
       then both hold ``tready`` low for 300 cycles with cells due and credit
       left. No read of ``TBL_CMD`` accepted more than 257 cycles after the
       command may find it busy, which allows the status one cycle. Words 0 to
       3 must equal the entry, the next sequence one that the model's flow
       shows between the command and the idle read, the linked bit 1 for the
       slow flows and 0 for the disabled entries, and words 6 and 7 zero.
   * - A transmit flow read that meets a choice of its flow
     - ``FlowReadsAgainstFormation`` of ``test_top_table_paths`` runs four
       flows of port 0 at gaps of 2, 3, 3 and 5.5 cycles with 64- and 128-byte
       cells and no entry write, so the port sends back to back and each flow
       is chosen every few cycles. 400 reads cycle through the four flows, and
       every read must meet the conditions of ``FlowReadsUnderLoad``.
   * - A flow moved off a channel that has no credit
     - ``MoveOffAStarvedChannel`` of ``test_top_cov_flow_write`` enables a
       flow of 64-byte cells every 10 cycles on channel 2 of port 0, whose
       ``CREDIT_INIT`` is 0, so its first cell waits there. An entry write 100
       cycles after that cell is due moves the flow to channel 5, with credit,
       and a new initial sequence. In the 400 cycles after the write the flow
       must send at least 32 cells, all on channel 5 and the first with the new
       sequence, and every cell must equal the model.
   * - A coarse block kept migrating by placements at line rate
     - ``test_top_wheel_migration`` runs every flow of port 0 of the default
       configuration, flow ``i`` on channel ``i mod 8`` and profile ``i / 8``
       with its first cell due in run cycle 2,000 + ``i / 8``, so the port
       sends at line rate until about run cycle 3,024 and places each next
       cell two cycles after its choice. In ``AppendsAtLineRate`` profiles 0
       to 50 have gaps of 1,000 - 0.75 ``g`` cycles, so their next cells are
       due late in the block of run cycles 2,816 to 3,071 and join it while it
       migrates, and profiles 51 to 63 have gaps of 22 + 15 ``g``, so their
       next cells fall due 8 to 22 cycles after their placement in the same
       block. At least ten next cells must be placed exactly at the placement
       threshold in the model, and each must leave in the model's cycle. In
       ``ThirdRoundInAMigratingBlock`` every flow has a gap of 1,100.5 cycles
       and the third round fills a block that is still migrating when the
       scanner reaches it. Every cell, the slip tables of the sampled flows
       and the port counters must equal the model.

Cover points
------------

The coverage builds bind cover properties into the checker, the credit ports
and the control unit, and the statistics flow unit holds its own. ``make
coverage`` fails unless every cover point of the table below is in the
coverage data and hit at least once, and unless every exclusion rule of the
line and branch figures matches a line that carries a coverage point. The
tests named are those that hit the points in the coverage run.

.. list-table::
   :header-rows: 1

   * - Case
     - Cover points
     - Tests
   * - Sequence wrap inside the window
     - ``cov_wrap_in_order``, ``cov_wrap_reordered``
     - ``test_top_rx_corners``, ``test_top_rx_classes``,
       ``test_top_classes``
   * - A duplicate of a cell already declared lost
     - ``cov_beyond``
     - ``test_top_classes``, ``test_top_rx_corners``
   * - A misdelivered cell between back-to-back cells of one flow
     - ``cov_misdelivered_among_own``
     - ``test_top_classes``, ``test_top_rx_misdelivery``
   * - A snapshot falling between a flow's read and write
     - ``CopyAfterForward``
     - ``test_top_snapshot``, ``test_top_rx_snapshot``,
       ``test_stats``
   * - Statistics updates forwarded from one to four updates ahead
     - ``ForwardOneAhead``, ``ForwardTwoAhead``, ``ForwardThreeAhead``,
       ``ForwardFourAhead``
     - ``test_stats``
   * - A whole port's flows due in one slot while their channel has no credit
     - ``cov_offer_without_credit``
     - ``test_top_credits``, ``test_credit``
   * - Reordered and duplicate classes
     - ``cov_reordered``, ``cov_duplicate``
     - ``test_top_classes``, ``test_top_rx_corners``
   * - A late merge beyond the misdelivery limit
     - ``cov_late_merge``
     - ``test_top_rx_late_merge``
   * - Misdelivery queue overrun
     - ``cov_slow_overrun``
     - ``test_top_rx_overload``, ``test_top_rx_late_merge``,
       ``test_top_rx_beyond_limit``
   * - Credit overflow
     - ``cov_credit_overflow``
     - ``test_top_credits``, ``test_control``
   * - Starvation timeout
     - ``cov_credit_starved``
     - ``test_top_credits``, ``test_top_starvation``
   * - Resynchronization drain
     - ``cov_resync_drain``
     - ``test_top_profiles``, ``test_top_credit_recovery``,
       ``test_credit``
   * - A credit return discarded in the load cycle
     - ``cov_return_in_load``
     - ``test_credit``, ``test_top_credit_recovery``
   * - Snapshot done and refused
     - ``cov_snap_done``, ``cov_snap_refused``
     - ``test_top_snapshot``, ``test_top_rx_snapshot``
   * - A bad table command
     - ``cov_table_error``
     - ``test_top_registers``, ``test_control``
   * - A stale epoch
     - ``cov_stale``
     - ``test_top_latency``, ``test_top_time_steps``
   * - An ``ERR`` bit set and cleared in one cycle
     - ``cov_set_and_clear``
     - ``test_control``

Measured targets
----------------

The rate target is checked by ``test_top_rate``. Cell ``k`` of a flow has the ideal
time ``I_k`` that the test computes from the gap of its profile kind. The exact
span of the 10,000 cells from ``k`` is ``I_{k+10,000} - I_k``. A window opens at the
observed first-beat accept cycle of cell ``k`` and lasts that span, and its exact
count is 10,000 cells. The test counts the observed accepts in every such window of
each flow and requires the count to lie within one cell of 10,000. Each flow sends
10,300 cells of 64 bytes with ``tready`` high and credit to spare, one flow a port.

.. list-table::
   :header-rows: 1

   * - Profile
     - Gaps (cycles)
     - Exact span of 10,000 cells
   * - constant rate
     - 2.7183
     - 10,000 ``A``
   * - on/off bursts of 4
     - 2.0 within a burst, 5.4366 after it
     - 7,500 ``A`` + 2,500 ``B``
   * - ramp down, then held
     - 6.0 falling by 0.25 to 2.2361
     - the sum of the ramp gaps, then ``B`` a cell
   * - ramp up, then held
     - 2.0 rising by 0.0078125 to 2.6458
     - the sum of the ramp gaps, then ``B`` a cell

The starvation error is checked to the cycle by ``test_top_starvation``. A
starvation timer, like a credit counter, holds in cycle ``c + 1`` what cycle ``c``
made of it. After the N-th consecutive starving cycle ``e`` it holds N in cycle
``e + 1``, which sets ``ERR.CREDIT_STARVED`` in that cycle. ``ERR`` reads the bit from
cycle ``e + 2``, and ``irq_o`` with the bit unmasked is high from cycle ``e + 3``. The
test observes ``irq_o`` because it shows the cycle directly, and it also polls
``ERR`` around the first episode. The entry of the stale head is rewritten while
its channel starves, and the model is given the write by the cycle in which its
``TBL_CMD`` write is accepted, as in the scheduler hazard tests, so the cycle
of the write follows the rule of the specification.
