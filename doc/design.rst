Jasmine-TG design
=================

This manual describes how the units are built: their pipelines, memories and
the hazards between them. What is seen at the ports and registers is specified
in the interface specification, and that document decides wherever the two
differ.

Flow scheduler
--------------

Statistics
----------

Each bank has one statistics unit (``jtg_stats``). Its latency histogram and
port counters are flip-flops that count at the unit's input. The flow counters
are kept in RAM and are updated through a five-stage pipeline, which the rest of
this section describes.

Flow counter pipeline
~~~~~~~~~~~~~~~~~~~~~

The flow counters of a bank are split into four sub-banks by flow bits 1:0.
Each sub-bank has a live RAM and a snapshot RAM of ``FLOWS_PER_PORT / 4`` rows,
one 432-bit counter set a row, each with one read and one write port. One
operation enters stage 0 a cycle. It is a counter update from the checker bank,
or, in a cycle without one, a step of the wipe sequencer that initializes the
counters after reset and clears them on request.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Reads the live row of the operation's sub-bank, compares its flow with
       the operations in stages 1 to 4 and decides whether it copies the row
       into the snapshot.
   * - 1
     - Takes the RAM data or a forwarded result as the old value.
   * - 2
     - Adds the low 32-bit words and the saturating 32-bit counters, and keeps
       the latency minimum and maximum.
   * - 3
     - Adds the high words with the carries registered in stage 2.
   * - 4
     - Writes the live row, and the old value into the snapshot RAM when the
       operation copies.

An operation reads its row before the operations ahead of it have written
theirs. Stage 0 registers which of the operations in stages 1 to 4 has the same
flow, and each part of the old value is then taken where it is consumed, from
the newest of them that has already produced it. An operation one ahead has no
result while the follower is in stage 1, and one two ahead has its low words
only. The forwarding is therefore spread over three stages:

.. list-table::
   :header-rows: 1

   * - Same flow in stage 0
     - Low words, narrow counters, minimum and maximum
     - High words
   * - One ahead
     - Stage 2, from the stage 3 register
     - Stage 3, from the stage 4 register
   * - Two ahead
     - Stage 1, from the stage 3 register
     - Stage 2, from the stage 4 register
   * - Three ahead
     - Stage 1, from the stage 4 register
     - Stage 1, from the stage 4 register
   * - Four ahead
     - Stage 1, from the stage 5 copy
     - Stage 1, from the stage 5 copy

The nearest operation ahead wins at every stage. A read that meets the stage 4
write of its own flow is not made, since the RAM would return the row before
that write, and the stage 5 copy is taken instead.

The wipe writes the initial counters into the live row. During initialization
it writes them into the snapshot row as well, so every snapshot table reads its
initial value before the first snapshot. A clear writes the live row only.
Initialization takes ``FLOWS_PER_PORT`` cycles from cycle 0. Updates and table
reads never meet it, because the receivers assert ``tready`` only from cycle
1,024 and the unit holds a table operation until initialization is done. The
specification lets an operation issued before ``INIT_DONE`` wait, and
assertions check both.

Snapshot copy
~~~~~~~~~~~~~

The snapshot is kept by copy on first touch. Each flow has an epoch bit and the
bank has one, which flips when the snapshot fires in cycle ``p``. An update
carries the cycle in which the first beat of its cell arrived, and the unit
marks it as from after the boundary when that cycle is ``p`` or later. An
update copies when it is from after the boundary and its flow's bit differs
from the bank's. It then writes the old value into the snapshot RAM in stage 4
and sets the flow's bit. An update from before the boundary neither copies nor
sets the bit, even when it reaches the unit long after ``p``. Wipe steps never
copy, because a snapshot is refused while any bank clears, and a clear is
refused while a snapshot is busy.

The bank has settled once its first update from after the boundary has arrived,
or 512 cycles after ``p``. Once it has settled and no update from before the
boundary is in the pipeline, the sweep walks the rows of every sub-bank. It
skips a touched row in one cycle. Any other row it reads through the live read
port, marks touched and writes into the snapshot RAM a cycle later. The
snapshot RAM has one write port, so the sweep does not read a sub-bank in a
cycle in which the operation in stage 3 copies into it, since that copy writes
in the same later cycle. A sweep read also waits while the stage 4 write is to
its own row.

The histogram and port counters are copied into their snapshot registers by
group, each when its own input passes the boundary:

.. list-table::
   :header-rows: 1

   * - Group
     - Copied
   * - Transmit counters
     - In the cycle after ``p``, with the events that reached the unit in ``p``
   * - Histogram, class, overrun and late-merge counters
     - When the first update from after the boundary reaches the histogram's
       counting stage, or 512 cycles after ``p``
   * - Header, framing, CRC, stale, misdelivered and received-cell counters
     - When the first arrival event from after the boundary reaches the unit, or
       512 cycles after ``p``

``SNAP_BUSY`` drops when every group and every sub-bank has its copy.

A live read port serves the pipeline first, then a live table read, then the
sweep. Snapshot table reads use the snapshot RAM's read port, which only a
snapshot write of the same row blocks. A sub-bank's live port is therefore free
only in a cycle whose operation falls in another sub-bank, and a long run of
updates to one sub-bank stops its table reads and its sweep. The change below
gives both a fixed share of every sub-bank.

Reserved slots
~~~~~~~~~~~~~~

A four-bit frame counter divides time into frames of 16 cycles, and the first
cycle of every frame is a reserved slot. A reserved slot is claimed when a live
table read waits, the sweep has a row to read in any sub-bank, or the wipe has
a step to take. In a claimed slot no update enters stage 0, and the four live
read ports go to the table read and the sweep. Where both want the same
sub-bank, the sweep goes first, except in every fourth reserved slot (frame
number a multiple of four), where the table read goes first. A waiting wipe
step enters stage 0 in the claimed slot. It reads no row, and no clear runs
while the sweep does, so it takes no port from the table read. An unclaimed
reserved slot carries an update as any other cycle does, and outside reserved
slots the port order is unchanged.

The sweep writes its row into the snapshot RAM in stage 4 of the cycle in
which it read, four cycles after the read, with the data held in a three-stage
register per sub-bank. The operation that entered stage 0 in that cycle is in
another sub-bank or there is none, so that write never meets a first-touch
copy, in a claimed slot or in any other cycle. The stage 3 rule above is then
dropped.

The table read and the sweep read can meet the stage 4 write of their own row.
A table read is then still made, and its data is taken from the stage 4 result
registered with the read instead of the RAM. Otherwise a run of updates to one
flow could deny it every reserved slot. The sweep does not meet this case,
because it starts only after every update from before the boundary has been
written, and a later update of a flow marks the flow touched in stage 0, so the
sweep skips it.

Displaced-update queue
~~~~~~~~~~~~~~~~~~~~~~

An update that cannot enter stage 0 because its slot is claimed waits in a
queue in front of stage 0. While the queue holds entries, every new update
joins its tail, so updates enter the pipeline in the order they arrived. The
queue is a ``jtg_checker_queue`` of depth 64, whose two head registers give it
66 entries and one pop a cycle. The wipe sequencer steps in a claimed slot or
in a cycle without an update to issue. The histogram and port counters still
count at the unit's input and do not see the queue.

The depth follows from the bank budget of the specification. Cycles are counted
in any window of ``W`` consecutive cycles.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound in ``W`` cycles
   * - Own records, one cell every two cycles
     - ``W / 2 + 1 / 2``
   * - Misdelivered records of one other port, at most eight in any 64
       consecutive cells
     - ``W / 16 + 7.0625``, reached with eight cells in 16 cycles
   * - Records of the bank, own port and seven others
     - ``15 W / 16 + 50``
   * - Updates that leave the checker bank
     - ``15 W / 16 + 50``
   * - Stage 0 cycles lost to claimed reserved slots
     - ``W / 16 + 1``
   * - Entries in the queue
     - 52

The checker releases a record only once it is due, 64 cycles after its
arrival, and releases one a cycle while any record is due. Take the last cycle
before a window in which no record was due. Every record released from then to
the end of the window arrived in an equally long window 64 cycles earlier, and
every cycle before the window released one. The updates of any window of the
checker's output therefore obey the bound of its arrivals. Stage 0 takes an
update in every cycle that is not a claimed reserved slot, at least
``15 W / 16 - 1`` in ``W`` cycles, so the queue holds at most 51 updates plus
the one arriving, 52 in all.

A queued update has not read its row, so it needs no forwarding of its own. It
is forwarded from the stages ahead when it enters stage 0, as any update is,
and an update that enters stage 0 the cycle after a queued update of the same
flow takes that update's result at the distances given above. Two readers can
meet a flow whose update still waits:

* A live table read returns the counters without the waiting update, so that
  cell falls wholly after the read, as the specification requires. The checker
  and the queue together hold an update at most 56 cycles past its due time
  (52 entries at 15 updates in 16 cycles). The unit's share of the 160-cycle
  visibility bound is then 125 cycles from the checker's arrival (64 due, 56
  queued and 5 in the pipeline), which leaves 35 cycles for the verifier, the
  slow path and the checker's own pipeline.
* The sweep must not copy a row before an update from before the boundary has
  reached it. The sweep therefore also waits until the queue is empty or its
  head is an update from after the boundary. The queue keeps arrival order,
  so every later entry is from after the boundary as well, and the first of
  them to touch a flow copies it as before.

A full queue cannot occur within the specification's traffic, since it holds
at most 52 of its 66 entries. Traffic beyond the misdelivery limit can exceed
the bank budget for as long as it lasts. The unit then raises a registered hold
to the checker bank once the queue holds 58 entries, and the checker stops its
merge. The seven updates already past the merge, or in the hold register,
still fit. Records then back up in the checker's queues, and those that find a
queue full are dropped and counted as ``OVERRUN``, which the specification
allows beyond the limit. No update is lost in the statistics unit, and the
reserved slots keep their share, so the bounds below hold in every traffic
pattern. An assertion reports an update that arrives while the queue is full.

Beyond the limit, a record from before the boundary can also leave the slow
path as ``LATE_MERGE`` after its flow has been copied. It is applied to the
live row only and is missing from the snapshot, which the specification allows
beyond the limit.

Bounds
~~~~~~

A live table read waits for a free cycle of its sub-bank or a claimed reserved
slot. A reserved slot whose frame number is a multiple of four comes within 64
cycles, and in it the table read goes first.

.. list-table::
   :header-rows: 1

   * - Step of a live table read
     - Cycles
   * - Request held in the unit
     - 1
   * - Wait for a slot
     - 64
   * - Read and response
     - 2
   * - Worst case in the unit, against 256
     - 67

The sweep of a sub-bank reads at least three rows in every 64 cycles, because
at most one reserved slot in four goes to a table read first. A clear never
runs during the sweep, so the wipe takes none of these slots.

.. list-table::
   :header-rows: 1

   * - Phase of the snapshot
     - Cycles
   * - Settling, the first update from after the boundary or the bound
     - 512
   * - Updates from before the boundary leave the queue and the pipeline
     - 61
   * - 128 rows of the slowest sub-bank (``FLOWS_PER_PORT`` 512) at three in
       64 cycles
     - 2,752
   * - Touched rows skipped, one cycle each
     - 128
   * - Last snapshot write and completion
     - 6
   * - Worst case, against 4,096
     - 3,459

A waiting wipe step claims the next reserved slot, so a clear ends within
``16 * FLOWS_PER_PORT`` cycles (8,192 at ``FLOWS_PER_PORT`` 512) in every traffic
pattern.

``test_stats`` checks the table read and snapshot bounds with one sub-bank
saturated (``test_saturated_sub_bank``).
