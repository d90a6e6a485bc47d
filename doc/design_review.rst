Design review
=============

The plan of the block was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added six more cases
(rows S1 to S6). Every row below held for the plan. The fix is what the design and
the specification now do. The last column names the test or run that shows the
fix, and its state in the current build.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A flow whose gap equals its cell time (64-byte cells, gap 2.0) cannot be
       chosen again two cycles after a choice, because gap engine, queue append,
       prefetch and compare take about five cycles. Every cell slips, and a
       credit-paced flow idles the port.
     - high
     - The gap is computed one cell ahead and stored. The next cell is formed the
       cycle after a choice and is choosable two cycles after it through the holding
       set and late queue. A credit-paced cell is due at the previous cell's planned
       first-beat cycle plus its beat count.
     - ``test_top_back_to_back``
   * - 2
     - A cell joined directly to a due-queue tail waits behind a later cell that is
       not yet due (flow A with gap 4 due at 0, flow C due at 6 already scanned, A's
       next cell leaves at 8).
     - high
     - Cells placed inside the placement threshold go to the channel's holding set,
       sorted by due cycle, and then to its late queue. The channel offers the
       earlier of its wheel-queue and late-queue heads, the wheel queue on a tie.
     - ``test_sched`` (unit), ``test_top_constant_rate``
   * - 3
     - Epoch and timestamp are sampled in different cycles, and a 2-bit epoch
       aliases, so a step landing while a first beat waits gives a latency off by
       the step, and a cell held across four steps looks current.
     - high
     - An 8-bit epoch and the timestamp are taken from one time word in the accept
       cycle, outside the header check, and folded into the CRC-32. Distances 1 to 3
       are corrected, 4 and more are stale.
     - ``test_builder_verifier`` (unit), ``test_top_latency``
   * - 4
     - The fine wheel and the next pointers need more than one read and one write
       a cycle at 256 flows with gap 512 on one port.
     - high
     - Four fine ranges, each with a scanner copy and a placement copy. Next
       pointers in flops with the write ports that placement, migration and the
       per-channel appends need. Port-conflict assertions on every RAM wrapper.
     - ``test_sched`` (unit)
   * - 5
     - Without a migration window, a flow placed directly into a fine slot overtakes
       hundreds of flows still waiting in the coarse slot for the same cycle.
     - high
     - Coarse slots of 256 cycles. A fine range opens for direct placement only after
       its coarse slot has migrated. Cells due in an unopened range join its coarse
       list.
     - ``test_sched`` (unit)
   * - 6
     - 16.24 ideal times wrap every 65,536 cycles, so a gap of 40,000 sends the
       second cell about 40,000 cycles early.
     - high
     - Ideal times are 48.24 and are compared with the whole 48-bit run cycle
       counter (see also S5).
     - ``test_sched_long`` (unit, gaps up to 65,535 cycles)
   * - 7
     - Re-enabling a flow that is still linked rewrites its next pointer and cuts
       off every flow behind it.
     - high
     - A table write changes only configuration and generation. The stale cell is
       dropped at the choice without a credit and the flow is placed again from its
       new configuration.
     - ``test_sched`` (unit)
   * - 8
     - The slow path changes the order in which a flow's cells are classified (11
       misrouted and delayed behind other ports' records is counted reordered).
     - high
     - Records carry their arrival cycle and are applied in arrival order, ties by
       port, no earlier than a fixed delay after arrival. A record that misses its
       turn is applied at once and counted as a late merge.
     - ``test_checker`` (unit), ``test_top_rx_misdelivery``
   * - 9
     - The snapshot misses updates in flight at the event.
     - high
     - The boundary is the arrival cycle. Each flow's first update after it copies
       the forwarded value, and the sweep starts after the last earlier update has
       written.
     - ``test_stats`` (unit), ``test_top_rx_snapshot``
   * - 10
     - Slow-path sizing assumed the mildest misdelivery pattern. Seven ports each
       misdelivering eight cells in a row to one bank overrun a small queue.
     - high
     - The misdelivery limit is eight in any 64 consecutive cells of a port. Eight
       staging entries per port, oldest arrival first, and a 64-entry bank queue (see
       S3).
     - ``test_checker`` (unit), ``test_top_rx_misdelivery``
   * - S1
     - Two-bit lap tags repeat, so a coarse slot emptied by migration comes back to
       life four laps later and links a flow a second time.
     - high
     - Every wheel list has a valid bit. It is cleared in a coarse slot after
       migration and in freed fine slots before they are refilled, so an emptied
       slot stays empty over any number of laps.
     - ``test_sched_long`` (unit, more than four coarse laps)
   * - S2
     - The small bypass buffer can be asked to hold every flow of a port when credit
       is withheld at line rate, and a dropped entry silences its flow.
     - high
     - Only cells not yet choosable wait in the small sorted holding set. Choosable
       ones move to the late queue, which is linked through the next pointers and
       can hold every flow of the channel.
     - ``test_sched`` (unit)
   * - S3
     - A 32-entry slow-path queue overflows within the misdelivery limit, because
       records cannot be applied before the release delay while 41 others arrive.
     - high
     - Each bank queue has 64 entries and the arbiter moves the oldest staged record
       first. The release delay is the earliest release, after which the bank
       applies records in arrival order.
     - ``test_checker`` (unit), ``test_top_rx_misdelivery``
   * - S4
     - A second run starts with the first run's cells still linked in the wheels.
     - high
     - At run stop the scheduler empties wheels, queues and holding sets and clears
       the linked bits. The next start places every enabled flow from its start
       offset.
     - ``test_sched`` (unit)
   * - S5
     - A cell delayed by more than 2^31 cycles (5.6 s) is taken for a future cell
       and its channel stops.
     - high
     - Ideal times are 48.24 and every comparison uses the whole 48-bit counter.
     - ``test_sched`` (unit)
   * - S6
     - Due queues receive eight list segments a cycle but can merge only one, so
       512 staggered flows overflow the segment FIFOs.
     - high
     - The scanner appends each channel's slot list to that channel's wheel queue in
       the cycle it reads the slot, with one next-pointer write per channel.
     - ``test_sched`` (unit)

Flow scheduler pipeline
-----------------------

The pipelined flow scheduler of the design manual was reviewed before it was
built, by a reviewer who had only the requirements, the transmit side of the
interface specification and the scheduler section of the design manual. The
reviewer worked the six cases of the requirement and five more through it. Rows
P1 to P11 are the faults it showed. The fix is what the design manual and the
specification now say. Where today's scheduler had the same fault, it was fixed
the same way, and the last column names the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - Four constant-rate flows at gap 7.0 on one channel and three flow writes
       that enable flows between their commits leave five cells in a four-entry
       holding set, so one cell is lost and its flow stops.
     - high
     - A written bound of five cells at the end of a cycle, six entries, and an
       assertion on a placement that finds no free entry. Today's scheduler had
       four entries and now has six.
     - ``test_sched`` (unit, ``test_enables_between_commits``)
   * - P2
     - A flow disabled while its cell is queued, dropped in ``c`` and re-enabled by
       a write in ``c + 1`` or ``c + 2`` finds its linked bit still set and gets
       no cell for the rest of the run.
     - high
     - The linked bit means a cell in the scheduler or in formation. A drop whose
       flow is disabled clears it at the end of ``c``, and the write that enables
       a flow sets it. Today's scheduler clears it in the cycle after the drop,
       forwarded to a write in that cycle.
     - ``test_sched`` (unit, ``test_reenable_after_drop``)
   * - P3
     - An enable written in the cycle before a drop is placed one cycle later
       than the specification said, because a drop takes the formation slot as a
       choice does.
     - high
     - The specification now places the first cell in ``w + 4`` when a cell was
       chosen or dropped in ``w + 1``, and says that a replacement is formed in the
       cycle after the drop and placed in the cycle after that. The reference
       model and the unit bench's model follow it, as today's scheduler does.
     - ``test_model`` (``test_enable_placed_after_choice_or_drop``)
   * - P4
     - The select stage of ``c + 1`` cannot tell whether the replacement of a drop
       in ``c`` exists, because the enable bit is only in the flow RAM, so it picks
       a phantom cell or delays a real one.
     - medium
     - The enable bit joins the stale, linked and profile flop array, read with
       the stale bit in the commit cycle and forwarded from a write in that cycle.
       The successor and replacement flags are registered at the end of ``c``.
     - ``test_sched`` (unit, ``test_write_in_formation_cycle`` and
       ``test_reenable_after_drop``, on the formation's F1 flags and the
       selection record). Top level: ``test_top_sched_hazards``
       (``StaleCellsAndEnables``)
   * - P5
     - A cell due just above run cycle 2^47 is taken for one due at ``-2^47`` and
       leaves four cycles early, because dues were compared as signed whole
       values.
     - medium
     - Every due compare takes the sign of the 48-bit difference, exact for any two
       values less than 2^47 apart. Today's scheduler compared the same way as
       the reviewed design and now uses the difference.
     - ``make formal`` (``jtg_sched_compare``)
   * - P6
     - A placement and the migration walk appending to one fine range in a cycle
       need two reads and two writes of a one-port copy, and two appends to one
       slot in consecutive cycles lose one.
     - medium
     - Stated as today: a range opens for placement only after its migration, a
       placement into the migrating block joins the walk, and the second of two
       appends to one slot takes the first one's write data.
     - ``test_sched`` (unit), ``test_sched_long`` (unit)
   * - P7
     - A flow write performed in the cycle of an F2 write-back takes the flow
       RAM's only write port and loses the other flow's state write-back, and the
       profile RAM was not listed with a read for each port.
     - low
     - The write-back has the port first and a flow write waits for a cycle
       without one, with ``BVALID`` held, as today. The profile RAM has one copy
       per port.
     - ``test_sched`` (unit, ``test_reconfigure``, whose flow writes wait for
       a write-back as the bench's model predicts), ``test_top_cov_flow_write``
   * - P8
     - If the drop's stale clear came with the F2 write, a replacement committed
       in ``c + 2`` would be dropped a second time.
     - low
     - The drop clears the stale bit at the end of ``c``, and the clear wins over a
       set in ``c``. Stale, linked and enable have their own write enables.
     - ``test_sched`` (unit, ``test_reconfigure``)
   * - P9
     - While the refill of a popped queue's second is pending, a merge that tests
       the second's valid bit takes the queue for one cell, writes the second and
       loses the refill or the list.
     - low
     - Each queue keeps its size class (empty, one, two, three or more), and the
       merge and move rows use it.
     - ``test_sched`` (unit, ``test_merge_while_refill``, on the merge and the
       selection record). Top level: ``test_top_sched_hazards``
       (``WheelQueueMerges``)
   * - P10
     - A pop and a move on a late queue holding one cell had no stated order, so
       the moved cell could be lost.
     - low
     - Pop, then move, as for a wheel queue's pop and merge.
     - ``test_sched`` (unit, ``test_late_pop_and_move``, on the move and the
       selection record). Top level: ``test_top_sched_hazards``
       (``LateQueueHandover``)
   * - P11
     - A commit that pops the last cell of a wheel queue while a merge brings a
       list gives the order stage an empty item, so the list's head is chosen one
       cycle late.
     - low
     - The wheel item is ``pop ? (two or more ? second : merge head) : (head valid
       ? head : merge head)``.
     - ``test_sched`` (unit, ``test_last_pop_meets_merge``, on the order
       stage's eligibility bit of the merge head and the selection record).
       Top level: ``test_top_sched_hazards`` (``WheelQueueMerges``)


Split choice
------------

The order, select and commit stages as built differ from the reviewed manual in
two points: the select stage computes the holding movers and hands them to the
holding unit, and the order stage leaves out the pair of successor and
replacement, which never exist together. The scheduler section with these
changes and the cell store per port was reviewed by a reviewer who had only the
requirements, the transmit side of the interface specification and that
section. The reviewer worked a choice meeting a refill of the same channel, a
merge into an empty queue in the choice cycle, credit arriving between the
order and select stages, back-to-back cells at gap 2.0, a stale cell at the
head, a run stop in mid-choice, a flow write performed in the commit cycle and
a ``RESYNC`` load between select and commit through it, and found the
committed cell equal to the emission rule's in each. Rows C1 to C3 are the
faults it showed in the text. Row C4 gives the next pointers, which the
requirements place in SRAM and which stay in flip-flops. Row C5 was found
later by a top-level run that wrote ``CREDIT_INIT`` during traffic, and its fix
was reviewed as a change of the manual's credit paragraph before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The size class of a queue is set when a refill loads its second, by
       comparing the second with the tail. If a move or merge appends to the
       queue in the load cycle and the compare takes the tail after the
       append's cycle is over, a queue of three cells is taken for two, the
       appended cell is never offered and its flow stops.
     - high
     - The manual now states the order: the refill's load is applied first,
       with the tail as it stood, and the append of that cycle then acts on the
       loaded queue, so an append in the load cycle leaves three or more. The
       RTL applies them in that order.
     - ``test_sched`` (unit, ``test_merge_while_refill`` for a wheel queue),
       ``test_top_sched_hazards`` (``DrainMeetsNewDues``)
   * - C2
     - A replacement formed before a run stop reaches F2 in a flush cycle. If
       its placement survived the clear, the next run would offer the old
       holding entry with the new first cell's fields and send that cell twice.
       The same holds for an enable still pending at the flush.
     - high
     - The manual now states that F2 places nothing while the flush runs and
       that the flush cancels a pending enable, as the RTL does.
     - ``test_top_sched_hazards`` (``StopsAroundADrop``)
   * - C3
     - The manual said formation write-backs fall in at most two consecutive
       cycles. A commit, an enable's formation slot and a second commit give
       three.
     - low
     - The text says three. No assertion used the bound.
     - Description only
   * - C4
     - The requirements keep the wheel's flow lists in SRAM. The next pointers
       take up to 19 writes a cycle (eight merges of one scanned slot, seven
       late-queue links and four wheel links), which no one-read one-write
       register file takes.
     - low
     - None. The pointers stay in flip-flops, 73,297 cells a port at the
       default size. The design manual gives the reason that no RAM
       organization serves.
     - ``make synth-unit UNIT=jtg_sched_links``
   * - C5
     - The predicted credit flag took ``CREDIT_INIT`` as it stood in ``c - 2``.
       A write of 0 landing in ``c - 1`` set the counter to 0 in that cycle,
       while the select stage still picked the channel, so the commit in ``c``
       took a cell with ``C(c) = 0`` and counted a second overflow.
     - high
     - The credit manager ands its registered flag with the zero test of the
       ceiling in ``c - 1`` and no longer tests the ceiling of ``c - 2``, so the
       flag is exactly ``C(c) > 0`` for any write of ``CREDIT_INIT``.
     - ``test_top_credits`` (``CeilingWrites``), ``test_credit`` (unit)


Run cycle copies
----------------

The copies of the run cycle (design manual, Flow scheduler, Run cycle and its
copies) were reviewed before their RTL by a reviewer who had only the
requirements, that subsection with the rest of the scheduler section, and the
interface specification's run and emission rules. The reviewer worked each copy
from reset through idle cycles, the start event and the cycle after it, a stop
and flush, a second run and a reset in mid-run, the builder's due limit and
slip with a first beat held by ``tready``, the scan flag against the sign
compare it replaces, and enables during idle, during the start sequencer and in
the start cycle. It found no fault. Rows K1 to K3 are the points the text left
open, which the manual now settles.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - The due limit does not follow the rule of the other copies in the cycle
       after the start event, so an assertion written as ``limit == now + 2``
       fires at every start.
     - low
     - The limit is a register loaded from a copy at ``now + 3``, which follows
       the common rule, so it is the previous ``now`` plus 3 in every cycle.
       The builder checks the copy against its own ``now`` copy, and the top
       checks that copy against the scheduler's run cycle.
     - every top-level test (``BuilderRunCycleInStep``, ``LimitBaseInStep``)
   * - K2
     - "Live" was not defined for the scan flag. If a quiesce cleared it, the
       flag would never be set again in that run and the wheel would stop
       merging.
     - low
     - The manual defines live as the run states from the cycle after the start
       event to the stop, which a quiesce does not change.
     - ``test_top_credit_recovery``, every top-level test (``ScanFlagInStep``)
   * - K3
     - How the scan slot reaching ``-4`` is detected was not stated.
     - low
     - The manual states an equality of the slot with ``-5`` in the cycle
       before, which holds because the slot counts up by one from below.
     - ``test_sched`` (unit, ``ScanFlagInStep``)

Formation, choice and next-pointer writes
-----------------------------------------

The formation's cycle plan, the commit decision formed from both outcomes, the
next-pointer store's write stage and the builder's registered transmit
correction (design manual, Flow scheduler and Cell builder) were reviewed
before their RTL by a reviewer who had only the requirements, those sections and
the interface specification. The reviewer worked back-to-back cells of one flow
at the smallest gap, a flow write landing in the commit cycle, in F1, in F2 and
in the cycle after, a profile apply between two formations of one flow, a
random-gap flow formed in consecutive commits, the run start with flow writes
and a pending enable, pops meeting merges and moves of the same queue, a drop,
a stop, a quiesce and a reset in mid-operation, and a ``TX_CORR`` write of
either half meeting a first-beat accept in each cycle around its boundary. It
found the faults of rows L1 and L2. Rows L3 to L9 are points the text left
open, which the manual now settles.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A selected cell waits because the builder's slot is full, and an enable
       written in the cycle before takes the formation slot, as the
       specification requires. With every read of the slot addressed by the
       selection, the enabled flow's first cell is formed from the selected
       flow's entry and profile.
     - high
     - Only the flop arrays are read with the selection's flow. The flow,
       ideal and profile RAMs are addressed by the slot's owner (the committed,
       the enabled or the sequencer's flow), and the enabled flow's half,
       channel and profile number are registered by the write that enables it.
     - ``test_top_sched_hazards`` (``EnablesBehindBackPressure``,
       ``EnablesWithoutCredit``, ``EnablesBehindBothStalls``), passing
   * - L2
     - With ``tready`` low for 300 cycles and cells due, a selection is valid
       in every cycle. If the flow RAM's read port were kept for the selection,
       a software read of the flow table would wait past the specification's
       256 cycles.
     - medium
     - A software read takes the port in any cycle without a commit, a
       sequencer read or an enable's slot, which the manual bounds at four
       cycles outside the run start and the sweep.
     - ``test_top_table_paths`` (``FlowReadsUnderLoad``, longest read 8
       cycles), passing
   * - L3
     - A shadow profile write performed in the cycle of an apply was not
       ordered against the swap.
     - low
     - The manual states that it writes the new shadow table and clears the
       entry's mirror bit, so it is kept. The interface specification orders
       only writes issued during the refill (see the known issues).
     - Description only
   * - L4
     - The registered match of a pending flow write against the flow entering
       F2 could count a formation that places nothing and hold the write back.
     - low
     - The go condition takes F2's own valid bit beside the registered match.
     - every top-level test (``MatchInStep``)
   * - L5
     - Two sentences still described a refill reading a next pointer written in
       its own cycle, which the write stage no longer serves.
     - low
     - Reworded: a refill reads a pointer written in the cycle before, and no
       merge or move writes ``next[second]`` in the refill's own cycle.
     - ``test_sched_links`` (unit), ``test_sched`` (``RefillReadsSettledLink``)
   * - L6
     - The commit's uses did not list the formation's RAM reads and the owner
       of the formation slot.
     - low
     - The commit stage lists the formation slot, whose reads are addressed
       from registers while the commit picks the slot's mode.
     - as L1 and L2
   * - L7
     - Whether the cell placed in the order cycle keeps an item of its own was
       not stated.
     - low
     - The manual states that a placed cell takes the holding entry free at
       the start of its cycle and is compared under that entry's index.
     - ``test_sched`` (``HoldingRoom``), ``jtg_sched_list`` tasks ``placed``
       and ``holds``
   * - L8
     - The source of the stamp's epoch was not named. Taken from the current
       cycle, a step would be stamped with the old epoch.
     - medium
     - ``time_ahead_i`` carries both ``T(n + 1)`` and ``E(n + 1)``, and both
       stamp registers load from it.
     - ``test_builder_verifier`` (``test_backpressure_and_epoch_steps``),
       ``test_top_time_steps``
   * - L9
     - Where the stamp's output select sits, whether ``time_ahead_i`` is a
       register and the stamp registers' reset were not stated.
     - low
     - The manual places the select on ``tdata`` after the stamp registers,
       names the time base's look-ahead registers as the source and gives the
       stamp registers no reset.
     - ``test_builder_verifier``, ``make synth-unit UNIT=jtg_builder``

Two later changes of the commit and order stages were written into the
manual and built before they were reviewed: the next-pointer write of a merge
or move follows the queue before the pop, so no write enable depends on the
commit, and the order stage compares the popped head's next due as one operand
picked from registers. A reviewer with the requirements, the interface
specification and the scheduler section of the manual then worked pops meeting
merges and moves of one queue with one, two and three cells, back-to-back
commits with refills, a drop, a stop and a reset with a write request in flight,
and the migration walk meeting an append. It found no fault. Rows L10 to L13 are
the points it found open, which the manual now settles.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L10
     - "A drop is no commit" in the select stage's credit rule could be read to
       allow a commit in the cycle after a drop.
     - low
     - The manual states that every commit, a drop included, sets the
       last-commit flag, which blocks the next cycle, so no cell was chosen in
       ``c - 1``.
     - ``test_top_sched_hazards``, ``test_sched``
   * - L11
     - Applied to a merge, the tail compare that sets a refill's size class
       would mark a pop and a one-cell merge into a two-cell queue as three or
       more, and the next refill would read a stale pointer.
     - medium
     - The manual gives the size class of every merge and move row from the
       class it finds and the list it brings. Only a refill load compares with
       the tail, which is what the RTL does.
     - ``jtg_sched_list`` tasks ``linked`` and ``heads``, ``test_sched``
   * - L12
     - The refill's read address was described both as waiting for the
       commit's pop and as independent of the commit.
     - low
     - The manual states that the read is addressed from the queue registers
       by the selection's source bits, and the commit drives only enables.
     - ``make synth-unit UNIT=jtg_sched`` (no failing path in the commit or
       link units)
   * - L13
     - Whether the popped head is compared as one picked operand or by a pick
       among compare results was stated both ways.
     - low
     - The manual states one picked operand and one compare row, as built.
     - Description only

Statistics reserved slots
-------------------------

The change that gives table reads and the snapshot sweep a reserved share of
each statistics sub-bank was reviewed from its description alone. Rows R1, R2, R5,
R7 and R8 concern the pipeline as built, and the RTL was read against each. The
fix column gives what the design now does, and the last column the test that
shows it, where the row was a fault of the RTL. The change has since been
built, and R1 and R4 name the unit tests that run it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A first-touch copy and a sweep read one cycle earlier both write the same
       sub-bank's snapshot RAM in one cycle, so one row keeps the previous
       snapshot.
     - high
     - The RTL skipped a sweep read when stage 3 copied into its sub-bank. With
       reserved slots the sweep writes in stage 4 of its own read cycle, which
       no first-touch copy uses, and that rule is dropped.
     - ``test_snapshot``, ``test_full_load``, ``test_saturated_sub_bank`` (unit)
   * - R2
     - Forwarding placed in stage 1 cannot take the result of an operation one
       or two ahead, so two updates of one flow at distance 1 or 2 lose a cell
       or a carry.
     - high
     - The RTL forwards each part where it is consumed, low words in stages 1
       and 2 and high words in stages 1 to 3. The description gives this as a
       table.
     - Description only. ``test_live``, ``test_full_load`` (unit)
   * - R3
     - A snapshot that fires while a clear runs lets a wipe step copy a row
       before an update from before the boundary reaches it, or copy a wiped
       row that should hold the old counts.
     - medium
     - A snapshot is refused while any bank clears (``ERR.SNAP_REFUSED``), as
       the specification now states, and a wipe step never copies. The
       clear-during-sweep path of the flow counters is removed.
     - ``test_snapshot_during_clear`` (unit), failing before the fix
   * - R4
     - At a bank load of 15 in 16 cycles with the sweep claiming every reserved
       slot, the wipe gets no cycle and ``CLEAR_BUSY`` can stay set.
     - medium
     - A waiting wipe step claims the next reserved slot and enters stage 0 in
       it without a read port, so a clear ends within 16 cycles a flow.
     - ``test_clear_under_load`` (unit)
   * - R5
     - A table read or an update during the wipe after reset reads an
       uninitialized row, or waits longer than 256 cycles.
     - medium
     - The RTL holds table operations until initialization is done, and the
       receivers accept no cell before cycle 1,024. The description states
       both, and assertions check them.
     - Description only. ``test_init`` (unit), ``test_top_reset``
   * - R6
     - An update from before the boundary that reaches the unit after the bank
       bit flipped copies the row without its own cell.
     - low
     - Each update carries its first-beat cycle, and only an update from after
       the boundary copies. The description states the copy condition.
     - Description only. ``test_snapshot`` (unit)
   * - R7
     - A snapshot table read after reset and before any snapshot returns RAM
       contents.
     - low
     - The RTL's initialization writes both RAMs and a clear writes the live RAM
       only. The description states both.
     - Description only. ``test_init``, ``test_clear`` (unit)
   * - R8
     - Copying the histogram and port counters when the snapshot fires misses
       the cells of earlier first beats still in the verifier or checker.
     - low
     - The RTL copies each group when its own input passes the boundary or 512
       cycles after it. The description gives the copy point of each group.
     - Description only. ``test_snapshot`` (unit), ``test_top_rx_snapshot``
   * - R9
     - Beyond the misdelivery limit a record from before the boundary can leave
       the slow path as ``LATE_MERGE`` after its flow was copied, and is then
       missing from the snapshot.
     - low
     - The specification now limits snapshot exactness to traffic within the
       misdelivery limit, and the model says the same.
     - Specification only

Receive order, stale drops, ramp formation and coarse migration
----------------------------------------------------------------

Four changes were written into the design manual and reviewed from their
descriptions alone before their RTL: the arrival cycle of a received cell taken
from its last beat with a snapshot that is refused without showing busy, stale
cells dropped without credit together with a run stop that waits for the
builders, the ramp stepped at formation with a forwarded transmit flow table
read, and a coarse migration that appends cannot hold open. Rows V1 to V10 are
the faults the review showed. The fix is what the design and the
specification now do.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - A reset after three beats of a 256-byte cell, with the fabric sending
       the other five beats after the reset, leaves their framing unstated.
     - low
     - The receiver takes the first beat it accepts after a reset as the first
       beat of a cell, so the rest of the cell is framed as a cell of its own.
       The specification says so.
     - ``test_reset_inside_cell`` (unit ``test_builder_verifier``)
   * - V2
     - A snapshot that fires during the initialization sweep after reset could
       copy rows the sweep has not zeroed.
     - low
     - The copy is held until the initialization ends, so such a snapshot holds
       every counter's initial value. The design manual says so.
     - ``test_snapshot_during_init`` (unit ``test_stats``)
   * - V3
     - A clear meeting a cell whose port event lags its arrival is not given a
       boundary in arrival terms.
     - low
     - None. A clear acts in counting order, as the specification states, and
       the change does not touch it.
     - Description only
   * - V4
     - Sixty-four stale cells on a channel without credit, each winning the
       choice by its older due cycle, hold off a flow with credit at line rate
       on another channel for about 120 cycles.
     - high
     - A stale cell on a channel without credit competes only in a cycle in
       which no channel with credit offers. The one-cycle delay that a drop can
       still cause is listed in the known issues.
     - ``test_stale_drops_yield``, ``test_stale_drop_order`` (unit
       ``test_sched``), ``MoveOffAStarvedChannel`` (``test_top_cov_flow_write``)
   * - V5
     - A second write to a flow in the cycle in which its stale cell is
       dropped leaves the stale bit's set and clear without an order, and the
       fresh replacement could be dropped again.
     - low
     - The drop's clear wins, because the replacement is formed from the entry
       written in that cycle. Both documents state it.
     - ``test_stale_rewritten_at_drop`` (unit ``test_sched``)
   * - V6
     - A start programmed a few tens of cycles after a stop is ignored while
       the run still finishes its cells, and the length of the finish was not
       bounded.
     - medium
     - The start rule stays (ignored while the run is active or flushing). The
       design manual bounds the finish with ``tready`` high, and software arms
       a start after ``STATUS`` shows ``RUNNING`` clear.
     - ``StopWhileAFirstBeatWaits`` (``test_top_sched_hazards``),
       ``test_stop_waits_for_port`` (unit ``test_sched``)
   * - V7
     - A single flow at a gap of two cycles would be committed only every
       third cycle.
     - high
     - None needed. Commits of one flow stay two cycles apart through the
       forward of the write-back to the next formation. The description was
       reworded.
     - ``test_top_back_to_back``
   * - V8
     - A replacement after a drop never takes the ramp's ``A`` as a gap.
     - medium
     - A replacement keeps the dropped cell's ideal time and takes ``A`` as its
       own gap, so the next cell follows it by ``A``. The design manual states
       the gap after every kind of restart.
     - ``test_ramp_applies_between_cells`` (unit ``test_sched``)
   * - V9
     - A ramp changed to another kind and back by two applies between two
       formations is not started over.
     - medium
     - The specification ties a restart to the kind of the flow's previous
       cell, so applies in between are not seen. The design manual says so.
     - ``test_ramp_applies_between_cells`` (unit ``test_sched``),
       ``RampChangedByApply`` (``test_top_profile_state``)
   * - V10
     - A fine write of the walk in the placement cycle of a direct append to
       the same slot and channel is missed, so the walked flow is lost from the
       slot's list.
     - high
     - The direct append's live bit also takes the placement-cycle compare
       against the walk's write (``place_chain_q``), and an assertion checks
       that a migration write never takes a slot whose list is live.
     - ``test_direct_appends_behind_walk`` (unit ``test_sched``)

Drop cycles and purges
----------------------

Drops that do not block the next choice and the purge of stale cells behind the
head of a queue were written into the design manual and the specification and
reviewed from those descriptions alone before their RTL. Rows D1 to D7 are the
faults the review showed. The fix is what the design and the specification now
do.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A purge of a queue's second left the head's link flag naming the purged
       cell, so a later search for that flow found two predecessors, or a
       false one, and a flow could end with two cells.
     - high
     - A purge of a second writes the head's pointer with the purged cell's
       pointer, and clears the head's flag when the second was the tail.
     - ``test_link_flags_and_search`` (unit ``test_sched_links``),
       ``OneLiveLink`` and ``PurgeFound`` assertions, ``ListNextOnce`` and
       ``ListPurgeKeepsOrder`` (``make formal``, ``jtg_sched_list``)
   * - D2
     - A stale head that is not its channel's offer (a late head behind an
       earlier wheel head, or the reverse) was never a drop bit nor a purge
       candidate, so it waited for the channel's credit.
     - high
     - A stale cell at any position of its queue, the head included, is a
       purge candidate, and a candidate at a head is purged by popping it.
     - ``test_stale_drops_yield`` (unit ``test_sched``),
       ``MovedInLateQueue`` (``test_top_stale_drops``)
   * - D3
     - The exclusion of a dropped head's channel delays by one cycle a cell of
       that channel whose credit returns in time to be chosen in the next cycle.
     - medium
     - The select stage of a drop cycle puts the queue's second in place of the
       popped head, with the order stage's compares of that cycle, and a purge
       of a second leaves the channel in the choice (rows N1 to N4).
     - ``HeadDropBeforeACreditReturn`` (``test_top_stale_drops``)
   * - D4
     - Drops in every cycle between back-to-back choices left the formation
       slot and the flow RAM's read port no free cycle, so an enable or a table
       read could wait hundreds of cycles.
     - high
     - No cell is dropped in the two cycles after a drop, so every four
       cycles hold one without a commit.
     - ``ListDropsApart`` (``make formal``, ``jtg_sched_list``),
       ``EnableSoon`` assertion, ``test_stale_drops_yield`` (unit
       ``test_sched``)
   * - D5
     - A cell moved into a late queue in ``k`` was a candidate of ``k`` by the
       specification but not visible to the classification of ``k``.
     - medium
     - The specification takes the queues before the moves of ``k``.
     - ``test_top_stale_drops``, ``test_top_sched_hazards`` against the model
   * - D6
     - The sweep counter stepped after its classification, which repeats a
       flow after a write, and the run cycle of flow 0 was not stated.
     - medium
     - The counter steps at the end of the read cycle whose read the next
       classification takes, and the specification gives the run cycle that
       classifies flow 0.
     - ``test_sweep_finds_stale`` (unit ``test_sched``)
   * - D7
     - The descriptions disagreed on the mask after a purge of a two-cell
       queue's second, on the commit of a drop in place of a choice and on
       quiesce, and left the link flags and the purge state out of reset and
       the clear.
     - low
     - The design manual now treats every purge of a second alike, names
       choice and drop selections, lets drops go on during a quiesce,
       and lists the reset and clear of the new state.
     - ``test_purge_behind_head`` (unit ``test_sched``), ``test_top_reset``

Next choice after a drop
------------------------

The choice in the cycle after a drop, which sees the cells left behind the
dropped one, and pops that meet a pending refill were written into the design
manual and reviewed from it and the requirements alone before their RTL. Rows
N1 to N4 are the faults the review reported. The fix is what the design now
does.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A cell that a choice makes the head, by a pop that meets its queue's
       pending refill, looked like a later cell to the purge candidate's test,
       because the second register is empty while the refill is pending.
     - medium
     - None in the logic, which compares the candidate with each queue's second
       as the cycle finds it, the landing refill included, as the design manual
       states.
     - ``test_candidate_made_head_after_drop`` (unit ``test_sched``)
   * - N2
     - The description placed each view cell's compare "under its own index",
       which read as the select stage's order index and would compare the cell
       in F1 with the wrong due.
     - medium
     - The compares are taken before the placement's entry takes the placed
       cell's results, and the manual maps each view cell to its item.
     - ``test_drop_before_successor_in_f1`` (unit ``test_sched``)
   * - N3
     - The successor's compare with the popped head's next due took the second
       register, which holds no cell while the popped queue's refill is pending.
     - high
     - The successor set compares the successor with the refill's due as well,
       and the pending refill picks that result.
     - ``test_successor_beats_refilled_head`` (unit ``test_sched``)
   * - N4
     - The purge candidate's section still masked the channel after a head
       purge.
     - low
     - The sentence is gone.
     - ``PurgedHeadAfterCollision`` (``test_top_stale_drops``)
