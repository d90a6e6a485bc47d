Jasmine-TG design
=================

This manual describes how the units are built: their pipelines, memories and
the hazards between them. What is seen at the ports and registers is specified
in the interface specification, and that document decides wherever the two
differ.

Flow scheduler
--------------

The scheduler is built to the reviewed pipeline of this section. Every wheel
queue and late queue keeps its head and second in flops with its size class,
the second is refilled through one due store per port, the fine slot word
carries each list's second, and the late-queue links are written by holding
entry. The choice runs in the order stage (``jtg_sched_order``), the select
stage (``jtg_sched_select``) and the commit stage (``jtg_sched_commit``), and
the holding set keeps its entries in ``jtg_sched_hold``. The run state, the run
cycle, the initialization sweep and the routing of table requests are in
``jtg_sched_run``, and the scheduler's own module holds only the instances of
its units. The formation reads
its flop arrays (``jtg_sched_fields``) with the registered selection in the
commit cycle, forms the successor's due ``D_{j+1}`` there and registers it with
the flow's xorshift half and the spread of its profile. The random gap's product
is formed in F1, and the flop arrays are written from registers in F2. The flow
table operation, the per-flow enable, stale, linked and given-back bits and the
run start sequencer are in ``jtg_sched_table``, and both the stale and the enable bit of the commit are
forwarded from a flow write in that cycle. The
port's single cell store is written at the end of F1 and read for the
committed cell, and the queues carry dues only. The paced due is formed from
the builder's ``free_beats_o``, and the credit manager's ``credit_next_ok``
feeds the select stage.

Every port has its own scheduler. It holds the port's wheel (coarse and fine
slots), a wheel queue and a late queue for each of the eight channels, the
holding set, the choice pipeline, the formation pipeline and one cell store. The
cell that the emission rule chooses in run cycle ``c`` is selected in cycle
``c - 1`` from an order of the dues computed in cycle ``c - 2``, and the choice is
committed in cycle ``c``. Every RAM and every 512-entry flop array that depends on
the choice is addressed from the registered selection, and the builder receives
tag, length and sequence one cycle after the commit, in time for a first beat in
cycle ``c + 2``.

Below, ``now`` is the run cycle of the current clock cycle and cycles are named
relative to the committed choice ``c``. An item is one cell as the choice sees it:
a queue head, a holding entry or a cell being placed. Flow ``j`` in a formula is
the committed cell, ``j + 1`` its successor and ``j + 2`` the cell after that.

Run cycle and its copies
~~~~~~~~~~~~~~~~~~~~~~~~

The run cycle ``now`` is a 48-bit register in the scheduler's run unit. It is 0
after reset, counts up by one in every cycle, idle ones included, and is
loaded with the start cycle ``1 - FLOWS_PER_PORT - 16`` in the cycle after the
start event. Every value that the design needs at a constant offset from
``now`` is a counter of its own, in the unit that reads it, reset to that
offset and loaded with the start cycle plus that offset by the same start
event. Each copy therefore equals ``now`` plus its lead in every cycle from
reset on, and no sum of ``now`` and a constant is formed in logic. The start
event is formed in the run unit from registers (the time base's start
event, the run state, the sweep and the initialization flag) and is the only
signal that the copies share with the run cycle. The run cycle register
itself drives only the control unit's ``RUN_CYCLE`` capture register and
assertions.

.. list-table:: Copies of the run cycle
   :header-rows: 1

   * - Unit
     - Register
     - Value
     - Read by
   * - wheel
     - scan slot
     - ``now + 6``
     - scan address, scan range, merge due
   * - wheel
     - migration look-ahead
     - ``now + 6 + 256 * (FineRanges - 2)``
     - start of the next block's migration
   * - formation
     - placement horizon
     - ``now + 8``
     - the choice between the wheel and the holding set at placement
   * - order stage
     - eligibility horizons
     - ``now + 3``, ``now + 4``
     - eligibility bits, paced successor's due
   * - formation arrays
     - paced base and paced upper base
     - ``now``, ``now + 64``
     - paced due of the commit cycle
   * - formation
     - enable base
     - ``now + 2``
     - captured by an enable, base of the enabled flow's first due
   * - builder
     - run cycle copy
     - ``now``
     - slip of the accepted first beat
   * - builder
     - limit base
     - ``now + 3``
     - the due limit register, which holds the previous cycle's value
   * - purge unit
     - run cycle copy
     - ``now``
     - the purge candidate's due test

The builder's due limit is the previous run cycle plus 3. It is a register
loaded in every cycle from the limit base, so in the cycle after the start
event it still holds the count before the load plus 3.

The scan runs while the run is live from the first scan slot ``-4`` on. The
run is live in the run states from the cycle after the start event until the
stop, and a quiesce does not change it. The wheel keeps the scan as a flag,
set when the run will be live in the next cycle and the scan slot equals
``-5``, and held while the run stays live. The slot counts up by one from
below ``-4``, so the equality cannot be passed over. The scan copies' read enables, the scan
range and the flag are registered from the next value of the scan slot and
of the run state, so the scan copy RAMs take their address and enable
straight from flops. The flag keeps the scan running past 2^47 cycles of one
run, where a sign compare with the first slot would have stopped it.

The live bit of the scanned slot is read and cleared through a one-hot register
of the fine slot, which rotates by one in every cycle. It is not loaded by the
start event itself but takes the slot after the load slot one cycle later, so
in the cycle after a start the load slot is read and cleared by a fixed select.
The registered start and scan flags that steer it have a copy for every 32
slots, and assertions compare the one-hot and every copy with the scan slot.

Each copy counts in four 12-bit segments. The lowest segment counts in every
cycle, so its carry is the constant 1. The carry into each segment above it is a
register, set when every segment below it will be all ones in the next cycle,
so no carry runs through more than one segment. The count that the consumers
read is a second register loaded with the same value, so their fanout stays off
the counting logic. Synthesis keeps registers that equal others apart, so the
copies of one value stay separate.

An assertion in the unit above each copy compares the copy with ``now`` plus
its lead in every cycle out of reset, so a copy that drifts fails every test.

Pipeline
~~~~~~~~

.. list-table:: Choice and formation stages
   :header-rows: 1
   :widths: 8 8 40 30

   * - Stage
     - Cycle
     - Holds at its end
     - Critical operation
   * - order
     - ``c - 2``
     - ``lt[i][k]`` (due of item ``i`` below due of item ``k``) for the 26 items,
       and per item the eligibility bits ``due <= now + 3`` and ``due <= now + 4``
     - 48-bit compare of two registers or of a register and a pick of
       registers, a three-operand compare of a sum of registers, or a 17-bit
       compare of the flop array's delta plus a register with a register. The
       outcomes with and without a commit are compared in parallel and the
       commit picks one in front of each register
   * - select
     - ``c - 1``
     - selection record: item index, flow, channel, source, due, valid
     - movers, late heads, channel offers and winner from registered bits and
       the predicted credit flags
   * - commit
     - ``c``
     - consume, pops, drop and replacement flags, stale and linked updates,
       successor due, paced due, xorshift half, spread and table bank of the
       profile. RAM reads issued
     - 512-entry flop array read, then the 64-entry spread mux. The commit
       itself is two gates from ``quiesce`` and ``desc_ready`` and drives only
       final selects
   * - F1
     - ``c + 1``
     - gap ``G_{j+1}``, ideal ``I_{j+2}``, due ``D_{j+2}`` and its delta, next
       xorshift half, successor's cell fields and the builder header
     - 16x16 multiply beside the RAM reads, then one carry-save add
   * - F2
     - ``c + 2``
     - placement of the successor, write-back of the flow, ideal and due RAMs,
       flop arrays
     - low 40 bits of ``I + G``, wheel read for a far placement

Two choices never commit in consecutive cycles, because a chosen cell cannot
present its first beat in the cycle after its choice. A drop can commit in the
cycle after a choice or a drop, and a choice in the cycle after a drop (see Drop
cycles and purges). Every cycle runs an order and a select stage. A select
result is used only when its commit cycle may choose or drop.

Queue heads
~~~~~~~~~~~

Each wheel queue and each late queue keeps its first two cells in flops, the head
and the second. Cells behind the second are linked through the next pointers. The
holding set keeps six entries in flops. All fields the order and select stages
use are in these registers. Formation fields that depend on the flow (next-due
delta, xorshift half, profile number, beat count) are read from flop arrays in
the commit cycle, so they are never needed in an item.

.. list-table:: Item registers
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - the position holds a cell
   * - ``flow``
     - 9
     - flow within the port
   * - ``due``
     - 48
     - due cycle as a signed run cycle
   * - ``channel``
     - 3
     - holding entries only, implied by the queue otherwise
   * - ``channel_hot``
     - 8
     - holding entries only, the channel one-hot
   * - ``older``
     - 6
     - holding entries only, placed before each other entry
   * - ``stale``
     - 1
     - queue heads and holding entries only, the flow's ``stale_q`` bit as it
       stood in the cycle before (see Stale flags)

The whole 48-bit due is kept. A narrower form relative to ``now`` would lose the
order of two cells that both lag by more than its range, and such cells must still
leave in due order.

At most five cells are in the holding set at the end of any cycle. A cell enters
it only when its due is below its placement cycle plus 8, so it is eligible at most
five cycles after placement. At most one cell is placed a cycle (one formation
slot), and each channel moves one eligible cell a cycle. At the end of the last
cycle in which a channel moved nothing, it has no eligible cell left, so all its
cells were placed in the five cycles up to then, and in every later cycle it moves
one cell while at most one is placed. Summed over the channels the bound stays
five, because one placement a cycle is shared by all of them. The set has six
entries so that the cell being placed always finds a free entry without waiting
for the entry that a move frees in the same cycle. An assertion fires when a
placement finds no free entry. The bound holds for flow writes at any rate,
including enables placed between commits.

The fine slot word gains the second cell of each channel list (head, second,
tail, valid per channel), maintained by the read-modify-write that appends a cell
at placement and migration. A slot's lists then fill both head positions of an
empty wheel queue without a next-pointer read. All cells of one slot list share
the slot's due.

Each queue also keeps its size class, one of empty, one cell, two cells and three
or more. A merge or move sets the class from the class it finds and the size of
the list it brings, as the table below gives, and never compares with the
queue's tail. A slot list has one cell when its head is its tail, and two when
its second is its tail. Only a refill load compares with the tail. The queue then
has two cells when the loaded second is its tail, and three or more otherwise. The
load compares with the tail as it stood before the cycle, and a merge or move of
the load cycle then acts on the loaded queue, so an append in that cycle leaves
three or more. A pop of a queue with three or more cells keeps that class, with
the refill pending, until the refill lands, and the merge and move rows below use that
class, not the valid bit of the second register, because the second is empty
while its refill is pending.

.. list-table:: Head updates at the end of a cycle
   :header-rows: 1
   :widths: 30 50

   * - Event
     - Update
   * - pop of the head
     - head takes the second, and a queue without a second becomes empty. If the
       second was the tail the queue keeps one cell,
       otherwise the second is refilled (next pointer read and due-store read in
       the commit cycle, loaded at the end of ``c + 1``)
   * - merge into an empty queue
     - head and second from the slot word, due from the merge registers, tail
       from the slot word. One cell for a one-cell list, two for a two-cell
       list, otherwise three or more
   * - merge into a queue with one cell
     - second takes the list head, tail updated, no link write. Two cells for a
       one-cell list, otherwise three or more
   * - merge into a queue with two or more cells (refill pending included)
     - link write ``next[tail] = list head``, tail updated, three or more
   * - move into an empty late queue
     - head from the holding entry (flow, due), one cell
   * - move into a late queue with one cell
     - second from the holding entry, two cells
   * - move into a late queue with two or more cells (refill pending included)
     - link write ``next[tail] = flow``, tail updated, three or more

A pop and a merge of the same wheel queue in one cycle act in the order pop, then
merge, and a pop and a move of the same late queue in the order pop, then move.
The rows above apply to the queue as the pop leaves it, except that the link
write follows the queue before the pop (see Commit stage). A merge into a queue whose
last cell is popped in that cycle therefore loads both head positions from the
slot word, and a move into a late queue whose last cell is popped loads the head
from the holding entry. When a refill reads
``next[second]`` in the cycle after a merge or move wrote that pointer (the
second was the tail), the read takes the written value. No merge or move writes
``next[second]`` in the refill's own cycle, because a refill pops a queue of
three or more cells, whose second is not its tail. A move into an empty late queue in
the cycle the choice commits that same cell (the holding entry was selected as the
channel's late head) removes the entry and leaves the late queue empty. The due
store is written in F2 and read by refills. A refill that reads the address being
written takes the write data.

A pop can meet a refill pending in its channel. A drop in ``c`` that pops a head
or purges the second of a queue of three or more cells leaves that queue's
refill pending in ``c + 1``, in which a choice may pop the same queue, and a
purge of a head in the cycle after a choice pops one queue of a channel while
the other queue's refill is pending. The refill lands before the pop acts, so a
pop of the refilling queue moves the landed second to the head and starts a new
refill from the landed cell's next pointer, which is a register. Each refill
lands in the cycle after its own pop, so the channel's single register of the
refilled pointer is never needed by two refills at once.

Wheel and migration
~~~~~~~~~~~~~~~~~~~

The fine wheel has 1,024 slots of one cycle in four ranges of 256 slots, and
the coarse wheel has 1,024 slots of one block each. Block ``b`` is the run
cycles ``256 b`` to ``256 b + 255``, and its cells go to fine range ``b mod 4``.
The scanner reads slot ``s`` in run cycle ``s - 6``. The open block is the last
block that takes placements straight into the fine wheel. A placement due in
the open block or below it is written to its fine slot, one due in the block
being migrated is appended to the migration, and a later one is linked into
the coarse list of its block.

Placement reads and writes the placement copy of its range, migration those
of the range it fills, so each copy sees at most one read and one write a
cycle, and the write goes to both copies of its range. A placement and the
migration never use the same range in one cycle, because the blocks open for
placement and the migrating block fall in different ranges. The scanner frees
a slot by clearing its live bit, not by a write. Two appends to one slot in
consecutive cycles are chained by forwarding: the second takes the first one's
write data in place of the read data, which is one cycle old. The address
compare of that forward is made in the read cycle, against the write of that
cycle, and registered, so the word select that feeds the slot write and the
link write starts at a flop.

The migration of block ``m``, the block after the open one, is triggered when
no migration is pending or running and the migration look-ahead has reached
the open block. With the previous migration ended, this is run cycle
``256 m - 774``, in which the scanner enters block ``m - 3``.

.. list-table:: Migration of one block
   :header-rows: 1
   :widths: 16 60

   * - Cycle
     - Work
   * - trigger ``T``
     - the block after the open block becomes the migrating block
   * - pending, from ``T + 1``
     - waits for a cycle ``S`` without a coarse placement and reads the coarse
       slot in it. Placements fall in at most three consecutive cycles, so
       ``S <= T + 4``
   * - load ``S + 1``
     - the coarse list arrives, forwarded from a coarse write of ``S``. From
       here on a placement due in the block is an append
   * - walk, from ``S + 2``
     - the walker holds one flow a cycle, reads its slot information and its
       next pointer, and stops after the list tail
   * - fine read, walk plus 1
     - the fine slot of the walked flow is read in the migrating range
   * - fine write, walk plus 2
     - the flow is appended to its channel list in the slot, and the link
       from the list's old tail is written
   * - open ``X``
     - the first cycle after the load with the walker idle and no append. The
       block becomes the open block at the end of ``X``
   * - end ``X + 1``
     - the last fine write lands, and the migration ends. The next one can
       be triggered in ``X + 2``

The migrating block is the open block plus one until the drain cycle, in which
the two are equal, so the append test compares the due with the migrating block
alone. Whether the load is forwarded from a coarse write of ``S`` is decided
by a compare in ``S`` and registered, so the load starts from a flop.

An append made while the walker holds a flow, or in the load cycle behind a
list that is not empty, is linked behind the list tail and walked like the
coarse cells. When the walker holds the tail in the cycle of the append, it
takes the appended flow next, from the placement itself. An append made while
the walker is idle, because the list has been walked or the coarse slot was
empty, takes the direct path instead: its fine read is issued in the cycle
after the placement from the placement registers, and its write in the cycle
after that, through the fine write stage of the walk. The walker is idle in
the cycle of the placement, so no walked flow reads the range in the cycle of
the direct read. The slot's live bit is taken from the placement cycle, and
the slot counts as live as well when the placement's chain compare found a
write of that slot in the placement cycle, which the live bit does not show
until the next cycle. A write in the cycle of the direct read is forwarded
like that of any other append. The walker never starts again once it is idle,
so an append never restarts the walk and the block opens in the first cycle
without an append.

A placement in ``X + 1``, the first one into the open block, reads its slot in
``X + 1`` and writes it in ``X + 2``. No migration read falls in ``X + 1``,
because neither the walker nor an append fed one in ``X``, and the
migration's last write in ``X + 1`` reaches the placement through the chain
forward. Every cell due in the block therefore lands in placement order: the
coarse list, then the walked appends, then the direct appends, then the fine
placements.

.. list-table:: Migration state
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``open_block_q``
     - 40
     - the open block, ``FineRanges - 2`` after reset and clear
   * - ``migrate_block_q``
     - 40
     - the block being migrated
   * - ``migrate_pending_q``
     - 1
     - triggered, coarse read not yet issued
   * - ``migrate_active_q``
     - 1
     - from the load to the end of the migration
   * - ``migrate_drain_q``
     - 1
     - the block is open and the last fine write lands in this cycle
   * - ``walk_valid_q``, ``walk_flow_q``
     - 1, 9
     - the walker's flow
   * - ``list_tail_q``
     - 9
     - the tail of the list being walked
   * - ``migrate_info_q``
     - 1
     - fine read of a walked flow, slot from the slot information RAM
   * - ``append_read_q``
     - 1
     - fine read of a direct append, slot from the placement registers
   * - ``migrate_fine_q``
     - 1
     - fine write, with the flow, channel, slot, chain and live bit

A reset or a clear empties the wheel in any cycle of a migration. It clears the
pending, active and drain flags, the walker and every fine stage, the live bits
of both wheels and the open block, so nothing of the migration is written
after it. The lists left in the next pointers are never read again.

The migration of block ``m`` ends by run cycle ``256 m - 255`` for every
placement stream, which is 249 cycles before the scanner reads the block's
first slot. The bound follows from three facts.

* Every cell a migration moves, whether from the coarse list or appended, is
  due in its block and cannot be chosen before the scanner reaches that block.
  A flow has at most one cell in the scheduler, so a migration moves at most
  ``FLOWS_PER_PORT`` cells.
* From ``S + 2`` to ``X - 1`` every cycle walks a cell or takes a direct append,
  so a migration that moves ``W`` cells opens its block in ``X <= T + 6 + W``,
  and the next trigger is at most ``W + 8`` cycles after ``T``.
* Two cells of one flow are placed only with a commit of the first cell
  between them. A drop's replacement keeps the dropped cell's due, which is at
  most two cycles after the drop, so it is never placed into a block being
  migrated. Choices are at least two cycles apart. A cell due in block ``m0`` or
  later is chosen no earlier than run cycle ``256 m0 - 2``.

Take a run of back-to-back migrations of blocks ``m0`` to ``m0 + k``, each but the
first triggered by the end of the one before, and the first triggered on time
in ``256 m0 - 774``. The number of cells they move is at most ``512 + C``, where
``C`` is the number of choices from ``256 m0 - 2`` to the opening ``X`` of block
``m0 + k``, and ``X <= 256 m0 - 768 + 8 k + 512 + C``. If ``X < 256 m0 - 2``, then
``C = 0`` and ``X <= 256 m0 - 256 + 8 k``. Otherwise ``C <= (X - 256 m0 + 4) / 2``,
which gives ``X <= 256 m0 - 508 + 16 k``, and this is at least ``256 m0 - 2``
only for ``k >= 32``. In both cases ``X <= 256 (m0 + k) - 256``, and the last
write lands one cycle later. The run start places its flows before the scan
starts, when no migration runs, and an enable places a cell only for a flow
without one, so both are covered by the first and third facts. A direct append
placed in run cycle ``t`` is written in ``t + 2``, long before its slot is
scanned.

Assertions check that a migration is pending or active only while the scanner
is below its block, that every fine write of the migration reaches its slot
before the scanner reads it, and that the open block is never below the
scanner.

Order stage
~~~~~~~~~~~

In cycle ``t`` the order stage forms the items as they stand in cycle ``t + 2``,
for a commit in ``t + 2``, and compares every pair. The 26 items are:

* eight wheel heads, each ``pop ? (two or more ? second : merge head) : (head
  valid ? head : merge head)``, where ``pop`` is the commit of cycle ``t`` popping
  that queue and ``merge head`` is the head of the merge of cycle ``t`` (invalid
  without a merge),
* eight late heads, each the second if the commit of cycle ``t`` pops its head,
  otherwise the head,
* the six holding entries as they stand in ``t + 1``. The entry that a placement
  of cycle ``t`` takes carries the due of the cell placed in ``t``, and every
  other entry its own due (see Select stage),
* the cell placed in cycle ``t`` (its record was registered in ``t - 1``),
* the cell placed in ``t + 1`` (the successor or replacement of the commit of
  ``t - 1``, or an enabled flow's first cell),
* the two cells that the commit of cycle ``t`` may place in ``t + 2``: the
  successor with due ``D_j + delta_j`` and the replacement with due ``D_j``. When
  the formation slot of ``t`` serves an enable instead, the first of them is the
  enabled flow's first cell. Which of the two exists is known only at the end of
  ``t``: the successor when the commit chooses, the replacement when it drops a
  cell of a flow that is still enabled (see Drops). Both flags are registered at
  the end of ``t`` for the select stage of ``t + 1``.

A merge in ``t + 1`` carries due ``t + 5`` and cannot be offered in ``t + 2``, so it
is left out. The cell placed in ``t`` keeps its own item beside its entry's row,
because a cell that moves in the cycle it is placed never takes an entry. The
select stage gives a late head that such a move brings the index of that item.

The commit of cycle ``t`` changes two items: the head of the queue it pops and
the first cell of the formation slot (the successor, or an enabled flow's
first cell without a commit). Every other item is a register or a 2:1
pick of registers. The stage compares both outcomes of the commit from
registers, and the commit bit picks between them in front of each order and
eligibility register. No compare waits for the commit. The popped head's next
due is a single operand, picked from registers by the registered selection, and
one row compares it with every item and gives its eligibility. The popped head's
row and column take the results of that row. The entry that a placement takes
picks the placed cell's order and eligibility bits among the results, in place
of those of its own row.

.. list-table:: Compare sets of the order stage
   :header-rows: 1
   :widths: 18 50 22

   * - Set
     - Compares
     - Used
   * - unpopped
     - every pair of items without a pop, the formation slot's first cell left
       out
     - always, except for the pairs below
   * - popped head
     - the popped head's next due, one operand picked from the seconds' dues and
       the merge due by the selection's source bits, against every other
       unpopped item, and its eligibility
     - with a commit, for the row and column of the popped head, and for the
       select stage in the cycle of a drop (see Drop cycles and purges)
   * - refilled head
     - the due store's read data of a refill that lands in this cycle, against
       every other unpopped item, and its eligibility
     - with a commit that pops a queue whose refill is pending, in place of the
       popped head's row
   * - enabled cell
     - enable base plus offset against every unpopped item, and its eligibility
     - without a commit, for the formation slot's first cell
   * - successor
     - ``D_j + delta_j``, or ``now + 4`` for a paced successor, against every
       item with the popped head's next due in place of its head (the
       refilled head's due when the popped queue's refill is pending), and its
       eligibility
     - with a commit, for the formation slot's first cell

The popped head is the head of the queue that the registered selection names
(its source bits), so it is known at the start of ``t`` whether or not the commit
happens. Its next due is a pick among the queues' second dues and the merge due,
all registers. When the popped queue's refill is pending, which follows a drop
in the cycle before (see Queue heads), its next head is the second that lands in
``t``, whose due arrives late in the cycle from the due store. That due has a row
of compares of its own, and the refill flag of the popped queue, a register,
picks it in place of the popped head's row. The successor set compares the
successor with that due as well, as one more target of its split compares, whose
terms then wait for the due store as the delta does. The row from registers
alone is the one the select stage reads, so no path runs from the due store into
the select stage. The select stage waits for that row in the cycle of a drop,
so the popped head's next due is picked by copies of the selection's queue bits
and of each wheel queue's size test, registered beside the originals, four of
each, each copy picking twelve bits of the due. ``D_j`` is the registered
selection's due, and ``delta_j``, the
paced flag and the paced due are read from the formation's flop arrays with the
registered flow, so the successor's compares do not wait for the commit either.
The order bits and eligibility bits that result are those of the item values
that the commit leaves, exactly as if the items had been formed after the
commit, so every cycle of the choice stays the same.

The successor's due is not yet a register in cycle ``t``. The compares of an
enabled flow's first cell are made as three-operand compares, a 3:2 compressor on
the two addends and the negated other due followed by the carry chain. Equality
with a sum is found from the compressor outputs without a carry. The successor's
delta arrives from the flop array read late in the cycle, so its compares are
split at the delta's 17 bits. For each due ``x`` that the successor meets, the
borrow of ``x - D_j`` out of the low 17 bits, whether its upper bits are zero
and its sign (``x`` against ``D_j``) come from registers. The zero test needs no
carry chain: each upper bit's half sum must equal the carry that the bit below
gives on the way to zero, and the borrow enters only at the lowest bit. After the read,
one sum of the delta and the low 17 bits of ``D_j`` is compared with the low 17
bits of every ``x``. The sign of ``D_j + delta - x`` differs from the inverted
sign of ``x - D_j`` only when the upper bits are zero and the delta reaches the
low bits of the difference, so the order and equality bits are those of a
three-operand compare, modulo 2^48.
A credit-paced successor is due ``c + m`` with ``m >= 4`` (see Formation). Only
``m = 4`` can make it eligible two cycles later, so its compares use the register
``now + 4`` and its eligibility bit is ``m = 4``. The successor and the
replacement never exist together, so that one pair is not compared.

Eligibility is registered twice per item, ``due <= t + 3`` (eligible in ``t + 1``)
and ``due <= t + 4`` (eligible in ``t + 2``), against the registers ``now + 3`` and
``now + 4``, which count up with the run cycle. A tie sets neither order bit of a
pair. For the formation slot's first cell, the equality found beside its compare
clears the other item's bit on a tie and completes its eligibility test, so no
compare decides a tie. The select stage resolves ties from static facts: the wheel
head wins a tie within its channel, an earlier placed holding entry wins within the
holding set, every holding entry wins over the cell placed in the select cycle and
that cell over the cell in F1, and the lower channel wins across channels.

Select stage
~~~~~~~~~~~~

In cycle ``s = c - 1`` the select stage decides which cell the emission rule
chooses in cycle ``c``, if a choice happens then. It uses only the order bits
registered in ``s - 1``, the queue and holding registers of ``s`` and the
predicted credit flags.

1. Holding movers of ``s`` are computed in every cycle from the same registered
   bits (eligible entry of the channel with no eligible earlier entry of that
   channel). The select stage computes them and hands them to the holding unit,
   which keeps the entries and their age bits. A cell placed into the holding
   set takes the lowest entry that was free at the start of its placement
   cycle, never one that a move frees in that cycle. At most five cells are
   held at the end of any cycle (see Queue heads), so such an entry always
   exists. It is known from the valid bits alone, so the order stage of the
   placement cycle compares the cell under the entry's own index, and the
   select stage reads every entry's order bits from the entry's row.
2. The late head of cycle ``c`` for each channel is the late-queue head of ``s``
   if the queue is not empty, else the channel's mover of ``s`` if there is one,
   else the entry that moves in ``c``: the eligible-in-``c`` entry of that
   channel, among the entries of ``s`` (the cell placed in ``s`` included) and the
   cell placed in ``c``, with no eligible earlier one. The cell placed in ``c``
   counts only when its registered flag of ``s`` is set (successor, replacement or
   enabled first cell). A late head that arrived by a move in ``s - 1`` carries
   for one cycle the order-stage index it had, so its order bits are found.
3. The offer of each channel is its wheel head if eligible in ``c`` and not later
   than the late head, otherwise the late head.
4. Channel ``a`` precedes ``b`` when its offer's due is lower, or equal and
   ``a < b``.
5. The candidates are the offering channels whose predicted credit flag is set.
   When there is none, they are the channels whose offer carries a set stale
   flag, all of which lack credit. The winner is the candidate that no other
   candidate precedes. Its record is registered as the selection.

The select stage compares and decodes channels only in one-hot form. Each
holding entry, the F1 registers and the F2 registers keep the channel one-hot
beside the 3-bit channel, registered from the same source, so the mover search,
the late-head picks and the move decodes start at flops rather than behind a
decoder. The order stage registers its order bits twice, and the mover search
reads a copy of its own.

The order between two channels' offers (step 4) is looked up for all four
pairings of wheel head and late head beside step 3, and each channel's choice of
head then picks one of the four results.

The flag of the cell placed in ``s`` comes late, behind the clear. Both mover
searches of step 1 therefore run once with that cell and once without it, and
the flag picks one result.

Stale flags
~~~~~~~~~~~

A stale cell must reach the commit whatever the credit of its old channel, so
its position tells the select stage that it is stale. Every wheel head, late
head and holding entry has a stale flag beside its flow. In every cycle the flag
is loaded with ``stale_q`` of the flow that the position holds in the next
cycle, read in the current cycle, so in cycle ``s`` it equals ``stale_q[flow]``
as it stood in ``s - 1``. That value holds every write performed up to
``s - 2``, so for the commit of ``c = s + 1`` a write counts from ``c - 3`` back.
The flow table unit makes 32 one-bit reads of ``stale_q`` for the flags, each
addressed from registers:

* the eight wheel heads, the eight late heads and the eight merge heads,
* the second of the queue that the selection names, which a pop makes the head
  (the address the refill reads, so it does not wait for the commit),
* the six holding entries and the cell placed in the cycle.

Each queue carries the flag through the same pop, merge and move updates as the
head, formed with and without the pop, and the commit picks one in front of the
flag register, as for the head itself. A late head that a move brings takes its
mover's flag, which the select stage picks with the mover's flow. A holding
entry takes the read of the placed cell when a placement fills it and its own
read otherwise. The cell placed in ``s`` and the cell in F1 have no flag. Neither
can be stale by a write performed up to ``c - 3``, because a write to a flow in
its commit cycle or earlier is forwarded to that commit, which drops the old cell
and forms the new one from the written entry, the start forms a flow from its
entry as written up to the slot, and no write is performed while an enable is
pending.

A stale offer on a channel with credit is one of the credited set and can win
the choice by due order. Every stale offer also sets its channel's drop bit,
formed for both heads (the wheel head's eligibility and flag, and the late head's
presence and the flag of the picked late item, found from the late pick in the
same way as the late head's order bits). The head choice of step 3 picks one,
beside its pick of the offer order.

A selection of a stale cell always ends in a drop. ``stale_q`` of a flow is
cleared only by the drop of its one cell and by the clear after a stop, so the
commit of ``s + 1`` still finds the bit set, and the commit stage checks by
assertion that every commit without credit is a drop.

Drop cycles and purges
~~~~~~~~~~~~~~~~~~~~~~

A drop sends nothing and takes no credit, so it never waits for a free cycle of
the choice. The select stage registers one selection a cycle, of one of two
kinds. A choice selection is the winner of the credited set. It commits under the
conditions of a choice (see Commit stage), sets the commit stage's flag of a
choice in the last cycle, and is dropped in place of the choice when the commit
finds it stale. A drop selection is the winner of the drop bits or the port's
purge candidate. It commits whenever it is valid and the run is live and not
stopping, which are registers, so the commit of a drop is known at the start of
its cycle, and it does not set the flag.

The select stage of ``s`` searches the credited set, or the drop bits when the
credited set is empty, as before. When the commit of ``s`` commits a choice
selection, ``s + 1`` cannot choose, so the record of ``s + 1`` is the purge
candidate instead, and the winner is masked out of the read-out by that commit.
When the search finds neither, the record is the purge candidate as well. The
candidate's flow, due, head position and predecessor enter the read-out of the
selection record beside the channels' picks, so the late commit steers only the
last gates of the read-out. The drop bits and the candidate are left out when the
commit of ``s`` is a drop, or a drop took place in ``s - 1``, which leaves at
least one cycle without a commit in every three and keeps the formation slot and
the flow RAM's read port free for the start sequencer, an enable and a table
read.

A drop that commits in ``s`` pops a queue's head (a drop bit or a candidate at a
head), removes the second of a queue or unlinks a cell behind the second. The
select stage of ``s`` chooses for ``s + 1`` from the order bits of ``s - 1``,
which do not show that drop. A drop of the second or third kind leaves every
head in place, so those order bits stay exact. The second kind leaves a refill
pending, which a pop in ``s + 1`` meets (see Queue heads). A pop of a head
replaces that item by the queue's second. The order stage of ``s`` compares the
popped head's next due, picked by the registered selection, with every item from
registers, and tests its eligibility in ``s + 1`` (see Order stage). The row's
compares are taken as the order stage makes them, before the entry that a
placement of ``s`` takes is given the placed cell's results. Their operands are
then the dues of the view of ``s``, and each view cell's compare sits at the
view cell's own position: a queue head at its queue's item, a holding entry at
its entry's item, the cell placed in ``s`` at the item of the cell placed in
the order stage's own cycle and the cell in F1 at the item of the cell placed in
the cycle after. A late head
that moved in ``s - 1`` is compared by its own due at its late queue's item. The
select stage of ``s`` puts that row and column in place of the popped head's,
and the second's flow, due and presence in place of the head's. The commit of ``s`` is
known from registers, so these picks are made early in the cycle. A drop bit of
the popped channel is never needed in ``s``, because no drop follows a drop
within two cycles.

The popped head can be a held cell that the drop takes as it moves into its
empty late queue in ``s`` (a drop bit on the cell that moves in ``s``). The
select stage of ``s`` finds that cell by comparing the selection's flow with the
flows of the held cells and of the cell placed in ``s``, all registers. The
cell still moves in ``s`` and the drop takes it, but the channel's late head for
``s + 1`` is picked without it, from a search for the mover of ``s + 1`` that
leaves it out. The channel's next held cell is then its late head in ``s + 1``,
as if the dropped cell had moved and left.

A drop that commits in ``c`` is the commit of ``c`` for the order stage, which
forms the replacement as its item for ``c + 2`` from the selection's due, so the
order stage forms no new item for a drop. The formation takes the slots of both
commits, one a cycle. The start sequencer, a pending enable and a table read
wait for a cycle without a commit.

Purge candidate
~~~~~~~~~~~~~~~

A stale cell behind the head of its queue is not in the view, and a stale head
is a drop bit only when it is its channel's offer, so the port finds stale cells
by flow as well. The purge unit (``jtg_sched_purge``) classifies one flow a cycle
in three stages.

.. list-table:: Purge stages of one flow
   :header-rows: 1
   :widths: 14 60

   * - Cycle
     - Work
   * - read ``k - 1``
     - the flow is picked: the flow of a write performed in ``k - 2`` (the
       flow table unit's registered write), otherwise the sweep counter. The
       due copy is read for it
   * - classify ``k``
     - the flow read in ``k - 1``, or the flow held from ``k - 1`` with its due
       when there was no write. Its ``stale_q``, its compares with the sixteen
       heads and seconds of the queues and the search of the next pointers for
       its predecessor. The candidate and its predecessor go to the select stage
   * - purge ``k + 1``
     - the drop selection commits. The queues and the next pointers remove the
       cell, and the formation forms the replacement

The due copy is a RAM of the due store's size, written with the due store at
placement, whose read takes the write of the same cycle by a compare of the two
addresses. The candidate of ``k`` is valid when ``stale_q`` is set, the due is at
most ``now`` and the flow is a head, the second or a later cell of a queue, and
the commit of ``k`` neither takes it nor makes it a head. A cell due at most
``now`` was placed into the holding set, or its slot was scanned and its list
merged into the wheel queue by ``now - 5``, so a cell that has a predecessor is
in a wheel or late queue and never in a slot list of the wheel. The flow is the
second of a queue when it equals the queue's second as the cycle finds it, a
second that a pending refill loads in ``k`` included. It is a later cell when
the search finds its predecessor (see Next pointers). The queue registers of ``k`` hold the moves of ``k - 1``, which
the specification makes in ``k``, so a cell that moves in ``k`` is classified
from ``k + 1`` on, and the specification takes the queues before the moves of
``k``. The commit of ``k`` takes the cell or makes it a head only when it pops a
queue whose head or second it is. For a choice this is late, so the unit forms
the candidate both ways, and the select stage picks one by the commit.

A candidate that is not purged in ``k + 1`` is held: the unit classifies the
same flow again in ``k + 1`` from the held flow and due. A write performed in
``k - 1`` takes the place of the held flow. The sweep counter is a flow index,
cleared by the start event and stepped at the end of each cycle whose read the
next classification takes, which is known then from the registered write and
the select stage's hold. The first flow it gives is classified in the second
cycle after the start event.

A candidate at a head is purged as a drop of that head: the record carries the
queue's source bit, and the commit pops it. Behind the head
the purge in ``c`` acts on each queue from its state as the cycle finds it, with
the refill of that cycle loaded, before the merge or move of the cycle:

* the flow is the queue's second: the second is removed. A queue of two cells
  keeps one, and its tail becomes the head. A queue of three or more starts a
  refill of the second from ``next[flow]``, read by the refill port in ``c``,
  with the due store read in ``c`` as for a pop,
* the flow is the queue's tail and not its second: the tail becomes the
  predecessor, and a queue whose second is the predecessor keeps two cells.

A cell further inside a queue changes no queue register. In every case the next
pointers unlink the cell: a request writes the pointer of the cell before it
(the head for a second, the search's predecessor otherwise) with ``next[flow]``
read by the refill port in ``c``, or with the head of a merge or move of ``c``
into the queue whose tail the flow is, and writes the entry's link flag clear
when the flow was the tail and nothing was appended. A merge or move into that
queue in ``c`` still writes ``next[flow]``, which the flow's unlink clears. No
drop follows a purge within two cycles, so the predecessor found in ``k`` is
still the predecessor in ``k + 1``: a pop in ``k`` can only turn a third cell into
the second, which the purge then finds in the refill it loads.

Reset and the clear after a stop drop the link flags, the purge unit's held
flow and its read of a write. The sweep counter is cleared by the start event.

Predicted credit
~~~~~~~~~~~~~~~~

Credit is not used in the order stage, and the select stage uses exactly
``C(c) > 0`` for a cell that is not flagged stale. A choice in ``c`` requires that the commit stage's flag of a choice
in the last cycle is clear. Every commit of a choice selection sets it, so no cell was
chosen in ``c - 1``, ``chosen(c - 1) = 0`` and
``C(c) = min(C(c - 1) + returned(c - 2), K(c - 1))``, where ``K(c - 1)`` is
``CREDIT_INIT`` as it stands in ``c - 1``. When ``c - 1`` is a load cycle (the
``LOAD`` phase of a resynchronization), ``C(c) = K(c - 1)``. Because
``min(x, K) > 0`` exactly when both are above zero, the flag is formed in two
parts. The credit manager registers the first at the end of ``c - 2``. It is set
when the counter's next value ``C(c - 1)`` is not zero (after the choice and
return of ``c - 2`` and the ceiling of ``c - 2``, or after a load in ``c - 2``),
when the sideband transfer of ``c - 2`` returns a nonzero count to that port and
channel, or when ``c - 1`` is a load cycle. In ``c - 1`` the manager ands that
register with the zero test of the ceiling as it stands then, and the result is
``credit_next_ok``. A write of ``CREDIT_INIT`` that reaches the credit manager in
``c - 1`` is therefore seen by the select stage of ``c - 1``. A write of 0 keeps
the channel out of that selection, and a write from 0 to a nonzero value lets a
return of ``c - 2`` be chosen in ``c``. The commit does not test credit again,
and the starvation timer keeps testing the counter, not this flag.

A return transferred in ``c - 2``, between the order and select stages, is
counted exactly when the specification counts it. A return in ``c - 1`` first
counts in ``C(c + 1)``, as specified. The load at run start is seen only in its
own cycle, so the flag of that cycle does not predict it. No commit can follow in
the next cycle, because the start sequencer forms every enabled flow first.

Commit stage
~~~~~~~~~~~~

The commit stage is the unit ``jtg_sched_commit``, which also holds the port's
cell store and due store, the late-queue links of the moves and the next-pointer
read of a refill. In cycle ``c`` a choice selection commits when the
selection is valid, the run is active and not stopping, the port is not quiesced
and the builder's slot is free (``desc_ready``, a builder register). The commit
chooses the cell unless it is stale, in which case it drops it. A drop selection
commits when it is valid and the run is active and not stopping.

The first three conditions, and the flag of a commit in the last cycle, are
scheduler registers. The quiesce flag is the credit manager's register and
``desc_ready`` the builder's, and both reach the scheduler late in the cycle.
Neither can be registered again in the scheduler. The quiesce flag is set in
the cycle after the ``BVALID`` of the ``RESYNC`` write, and the builder's slot
register clears at the end of the cycle in which its cell launches, which
depends on ``tready`` in that cycle. The specification fixes the choice to
those cycles, and a copy would delay each by one. The commit is therefore an
AND of three registers with the two inputs, and everything that it steers is
formed for both outcomes from registers before the commit picks one.

.. list-table:: Uses of the commit
   :header-rows: 1
   :widths: 25 45 30

   * - Use
     - Formed from registers
     - Picked by the commit
   * - queue update
     - each queue's next state after a pop of its head and without one, with the
       merge or move of the cycle applied to both. The pop is the commit and
       the selection's source bit of that queue
     - the queue registers
   * - link write of a merge or move
     - the write enable, from the queue before the pop
     - nothing
   * - late head that a move brings
     - the flag after a pop and without one
     - the select stage's register
   * - refill
     - the next pointer of the second of the queue that the selection names,
       read in every cycle, and the due-store read address from it
     - the due store's read enable and the queue's refill bit
   * - order stage
     - both compare outcomes (see Order stage)
     - the order and eligibility registers
   * - formation slot
     - the operands of each kind of slot, with every flop array and RAM read
       addressed from registers (see Formation)
     - the slot's mode ahead of the F1 registers
   * - consume, drop, descriptor valid
     - the stale bit, read with the registered flow
     - the credit manager, the builder and the drop register
   * - stale flags of the heads
     - each head's flag after a pop and without one, from the reads of
       ``stale_q``
     - the flag registers
   * - cell store
     - read address from the registered flow
     - the read enable

The next-pointer read of a refill therefore never waits for the commit. It
reads ``next[second]`` of the named queue whether or not the commit happens,
and only a refill uses its result. The rule that a refill reads a pointer no
port writes in that cycle is checked on the cycles with a refill.

A merge or move writes ``next[tail]`` whenever its queue holds two or more cells
before the pop of that cycle, so no next-pointer write enable depends on the
commit. When the pop leaves one cell, the merge or move also makes the second,
and the write links the tail to that same cell, which is the order of the list.
Such a pointer is never read. Its cell is the head after the pop, a refill
reads only the pointer of a second, and the flow's next cell has its pointer
written again when a cell is appended behind it.

.. list-table:: Commit outputs
   :header-rows: 1

   * - Output
     - Source
   * - ``consume_valid_o``, ``consume_channel_o``
     - commit and not stale. The credit manager applies it in ``C(c + 1)`` through
       its prepared take path, as today
   * - pops
     - the selection's source queue, or the holding entry for a same-cycle move.
       An assertion checks that the popped cell is the selected flow
   * - stale
     - ``stale_q[flow]`` read with the registered flow, or a flow write performed
       in ``c`` to that flow
   * - enabled
     - ``enable_q[flow]`` read with the registered flow, or the enable bit of a
       flow write performed in ``c`` to that flow
   * - descriptor to the builder
     - flow, channel and due from the selection in ``c``. Tag, length and
       sequence from the cell store in ``c + 1``
   * - ``tx_event_o.dropped``
     - registered drop

The builder marks its slot full in ``c``. In ``c + 1`` it takes the store's read
data straight into the header beat, computing the header check and the PRBS seed
in that cycle, and launches the cell if the due test (made in ``c`` on the
registered due) and the port allow. Otherwise it keeps the fields in the staged
slot. The first-payload trailer term is computed one cycle later from the seed
register. The builder gives ``free_beats_o``, the registered number of beats the
port still has to present from the present cycle on (0 to 8), from which the
scheduler forms paced dues. A cell waiting in the staged slot is not counted,
because no commit takes place while the slot is full.

Formation
~~~~~~~~~

The successor's due ``D_{j+1}`` is known in the commit cycle, because every flow
keeps the delta from its linked cell's due to its next cell's due in a flop array.
``delta = D_{j+1} - D_j`` is below 2^17, so it takes 17 bits. The formation of
``j + 1`` must then produce ``D_{j+2}`` and the new delta by the end of ``c + 1``,
because ``j + 1`` can be committed in ``c + 2`` and its own successor enters the
order stage in ``c + 2``. The new fields are held in F2 registers in ``c + 2``
and reach the flop arrays at its end, so a read in ``c + 2`` takes them from
those registers.

The formation has one slot a cycle, taken by the commit, else by the run start
sequencer, else by a pending enable. Whether the commit takes place is known
only late in the cycle, so no flop array read is addressed through it. The
flop arrays are read with the registered selection's flow in every cycle, and
the profile number array with the sequencer's flow register in the sequencer's
slots and with the selection's flow otherwise. The select stage registers four
copies of the selection's flow beside it, and each addresses one part of the
fields read: the beat count and paced flag, the deltas of the lower and of the
upper half of the flows, and the xorshift half and channel. No register or
decode net therefore drives the whole array. The enabled flow's restarted
xorshift half, channel and profile number are registered by the flow write that
enables it. No flow write is performed while an enable is pending, so these
registers equal the entry. The run start takes its half and channel from the
entry it read in the cycle before. Each of these operands is read for every
kind of slot in parallel, and the slot's mode (next, drop, start or enable)
picks among them ahead of the F1 registers. The profile number is picked
before the spread read, so the spread, the bank and the profile RAM row are
those of the slot's own flow. The successor's delta and the paced due, which
the order stage uses in the commit cycle, depend on the selection and the
registers only.

The RAM reads of the slot return their data in F1, so their addresses and
enables may follow the commit. The flow RAM and the ideal RAM are read at the
committed flow in a cycle that commits, at the enabled flow in an enable's
slot, and at the sequencer's next flow while the sequencer runs. The profile
RAM is read at the picked profile number in both banks. The flow RAM's read
port is therefore free in every cycle without a commit, a sequencer read or an
enable's slot, and a software read of the transmit flow table takes the first
such cycle. Choices are at least two cycles apart and no drop follows a drop
within two cycles, so every four consecutive cycles hold one without a commit,
and an enable takes at most one of them. Outside the run start and the sweep a
read is therefore performed at most eight cycles after it is issued.

.. list-table:: Formation stages
   :header-rows: 1
   :widths: 10 30 30 30

   * - Stage
     - Reads
     - Computes
     - Registers
   * - commit ``c``
     - flop arrays at the selection's flow: ``delta``, xorshift half
       ``x_{j+1}[31:16]``, beat count ``B_j``, paced, channel, stale, linked,
       enable. Profile number. ``B[39:24]`` of both tables at that profile
       number from the spread flops, and the bank of the entry in the table
       active in ``c + 1``. Issued: flow RAM, ideal RAM, profile RAM (both
       banks), cell store, due store for a refill
     - ``D_{j+1} = D_j + delta``. Paced successor due
       ``c + max(2, free_beats) + B_j``, added on the low 6 bits with the upper
       bits taken from ``now`` or from a registered ``now + 64``. The carry out
       of the low bits is a compare of ``B_j`` with 64 less the wait and the
       low bits of ``now``, formed beside the read. Restarted
       half of a start from its seed. Mode mux
     - mode as one flag per use, due, channel, half, spread ``B[39:24]``,
       profile bank in four copies, enabled flow's ``I_0``, start word
   * - F1 ``c + 1``
     - flow word, ideal word, profile record from the registered bank
     - ``P = x[31:16] * B[39:24]`` from the registers, beside the RAM reads.
       ``G_{j+1}`` by kind: ``A``, ``A`` or ``B`` by ``position < N - 1``
       (``N = 0`` counting as 1), ``A`` after a ramp restart and else the
       stored ramp gap plus ``STEP`` clamped to ``B``, or
       ``min(A + P << 8, 2^40 - 1)``. ``D_{j+2} = (I + G + 2^24 - 1) >> 24``
       with ``I = I_{j+1}`` (or ``I_j`` for a replacement). The new delta,
       ``(f + G + 2^24 - 1 - [f != 0] 2^24) >> 24`` with ``f`` the fraction of
       ``I``, which is ``(G + d) >> 24`` with ``d = (f - 1) mod 2^24``, summed
       for each kind's gap in parallel. Random reduces the product's 16 rows
       to two in a carry-save tree, adds ``A`` in one more level for the gap
       and ``d`` and then ``A`` for the delta, and selects the saturated sum by
       the carry out of ``A + P << 8``.
       The stored xorshift state advances once when the kind is random, and the
       new half is the upper half of the state advanced once more. Sequence
       increment, next burst position (on/off only), length clamp and beat
       count. Propagates and generates of ``I + G``
     - F2 registers: due, ideal, terms of ``I + G``, flow word, new fields
       (delta, half, beats, paced, channel). Writes the cell store (tag,
       length, sequence)
   * - F2 ``c + 2``
     - F2 registers
     - carries of ``I_{j+2} = I + G``. Placement of the
       successor (or replacement): holding set if ``due < now + 8``, else the
       wheel
     - writes: flow RAM (state), ideal RAM (``I`` of the new cell and of its
       successor), due store, linked bit, flop arrays (delta, half, beats,
       paced, channel)

No stage chains a 512-entry read, the 64-entry spread read and the multiply.
The commit cycle ends after the spread read, and F1 multiplies two registers
while the profile RAM is read. The profile unit registers the bank of the
profile number in the commit cycle, from ``loc`` as an apply of that cycle
leaves it, which is the bank ``loc_q`` selects in ``c + 1``. F1 therefore
selects the profile record by that register, without the 64-entry ``loc``
mux, and the register has a copy for each group of fields it selects. The
mode has one register per use for the same reason. F1 ends in registers
except for the cell store write and the forming cell's due, which the order
and select stages read in ``c + 1``.

Synthesis builds an add operator as a ripple chain, which the wide sums of the
formation cannot afford. The sums of the delta, ``A + P << 8``, the ramp step
and its clamp compare, the burst compare, an enable's first due and the groups
of ``I + G`` are therefore parallel-prefix adders (``jtg_prefix_adder``).

``I + G`` is split between F1 and F2, so that F2 holds no wide sum. F1
registers the propagate and generate of each of the low 40 bits and of each
group of 8 bits, and increments the upper 32 bits. F2 resolves the carries,
each of which passes at most the five groups and the bits of one group, and
picks the incremented upper bits or ``I``'s own by the carry out of the low 40
bits. Each quarter of the upper bits takes that carry from a register copy of
the group terms of its own. The collision register of the ideal RAM has a
second set of copies, so its data is formed apart from the RAM's write data,
which loads every bank of the RAM.

F2's due has a register copy for the wheel and one for the compare with the
placement horizon. The holding set, the order and select stages and the due
store take the due register itself.

The ramp state in the flow word is the gap ``G_k`` of the flow's last ramp
cell, and F1 steps it with the ``STEP`` and ``B`` of the record it reads. Both
candidates of the clamp are carried to the end of F1 in parallel.
``G_k + STEP`` is one prefix sum, its delta is a carry-save level of ``G_k``,
``STEP`` and ``d`` followed by a prefix sum, and ``B`` has its plain delta. The
clamp compare is the sign of ``G_k + STEP + ~B + s`` in 42 bits, a carry-save
level and a prefix carry, where ``s`` is the sign of ``STEP``. The sign is set
for a rising ramp when ``G_k + STEP <= B`` and for a falling one when
``G_k + STEP < B``, so its XNOR with ``s`` picks ``B`` for the gap and the
delta. These paths have one carry-save level and one prefix network after the
flow word and the record, as the random gap's have after the record, and the
stepped delta has one carry-save level fewer than the random delta after the
fraction. F2 writes the gap back as it was used.

A restart (``A``) is picked last, by a select formed from registers and the
flow word's restart bit. F2 sets that bit when the cell was formed under
another kind, so whether a ramp starts over depends on the kind of the flow's
previous cell and not on the applies since then. A replacement, a start cell
and an enable's first cell restart as well, and each takes ``A`` as its own
gap, so the next cell follows it by ``A``.

.. list-table:: Forwards of the formation
   :header-rows: 1
   :widths: 40 60

   * - Hazard
     - Forward
   * - commit read in ``c`` of the flow in F2 (the successor or replacement
       formed from a commit in ``c - 2``)
     - the F2 registers replace the array word when F2's flow equals the
       selection's flow and F2 writes back. Both flows are registers, so the
       compare runs beside the read and the mux follows it. F2's flow has a
       copy for this compare alone, apart from the register that addresses
       the array writes
   * - flow write performed in ``c`` to the selection's flow
     - stale and enable bits, restarted half, channel and profile number from
       the write, ahead of the F2 forward
   * - flow write performed in ``c`` to the flow in F2
     - the write takes the flow RAM. F2 still writes the delta, beat count and
       paced bit, and the write's half and channel win in the array
   * - flow write performed in ``c + 1`` to the flow in F1
     - F2 writes back neither the flow RAM nor the flop arrays. The ideal RAM
       is written and the cell placed, so the replacement of the stale cell
       takes the placed cell's ideal time
   * - flow RAM or ideal RAM word written in the cycle of its read
     - the write data is registered and replaces the read data in the next
       cycle. The start sequencer's word also takes a flow write of its slot
   * - software read of the transmit flow table in the cycle of a write-back
       of the same flow
     - the read takes the registered write data, as F1 does, under a collision
       flag of its own, so the table word is the entry after that write-back
   * - flow write's go condition
     - the pending write's flow is compared with the flow in F1 and the result
       registered, so the go condition of the next cycle is formed from
       registers

A flow write is performed in a cycle with a valid F2 only when it is to the
flow in F2, and it is held in ``table_flow_q`` for at least one cycle before it
goes. The compare with the flow entering F2 is therefore made a cycle ahead,
against F1's flow or, in the cycle the write arrives, against its request. The
go condition takes F2's own valid bit beside that registered match, so an F1
flow that does not reach F2 (flushed, or a sequencer slot of a disabled flow)
holds no write back. The ideal RAM write of F2 is never suppressed, so a
replacement always finds the ideal time of the cell it replaces.

Each profile entry sits in one of two banks. ``loc`` names the bank that holds
the active entry and a mirror bit marks a shadow entry that still equals it.
An apply swaps the entries written since the last apply, which stands for the
specification's refill of the shadow and takes no RAM cycles. A shadow write
performed in the apply cycle goes to the new shadow and clears the entry's
mirror bit, so it is kept, as a write performed after the refill is.

``PlacementDelay = 2`` holds. The successor is formed in ``c + 1`` and placed in
``c + 2``. Its due entered the order stage of cycle ``c`` (three-operand compare),
it was selectable in ``c + 1`` through the holding-set prediction of the select
stage, and it can be committed in ``c + 2``. Its own delta and formation fields are
in the F2 registers in ``c + 2``, which is when its commit reads them. A flow
enabled by a write performed in ``w`` gets ``I_0 = w + 2 + offset``. The write
registers the enable base (``w + 2``, the formation's copy of the run cycle) in
``w`` itself, with the offset, half, channel and profile number, and the sum is
added in the enable's formation slot, where the order stage compares it as a
three-operand sum of base, offset and the other due, and registered for F1. The
cell uses the formation slot of ``w + 1`` and is placed in ``w + 3``. A commit in
``w + 1``, whether it chooses or drops, takes that slot, so the cell then uses the
slot of ``w + 2`` and is placed in ``w + 4``, as the specification states. One
formation slot a cycle means that at most one cell is placed in a cycle. At run
start every enabled flow is formed and placed in the wheel in flow order, at
least ``FLOWS_PER_PORT + 16`` cycles before it can be due. The run start restarts
the xorshift state, which the flop array does not hold yet, so the start
sequencer reads each flow's entry one cycle ahead of its formation slot and
forms the restarted half from the seed in the slot itself.

The start fires in ``n``. The sequencer reads flow ``f`` in ``n + 1 + f`` and
forms it in the slot of ``n + 2 + f``, every cycle without a pause, because no
commit takes place before the wheel is scanned and an enable's formation waits
for the sequencer. A flow write performed in the read cycle or in the slot
itself is forwarded to the formation, so flow ``f`` is placed from its entry as
it stands after ``n + 2 + f``. Its profile number is read from the profile
number array with the sequencer's flow, which a write of the read cycle has
already updated and a write of the slot reaches through the forward. A write
to a flow that the sequencer has not formed yet changes only the entry and
starts no enable. A later write acts as during the run. It finds a placed flow
linked and marks it stale, or it enables a flow that was disabled in its turn,
and that enable's formation takes the first free slot,
``n + FLOWS_PER_PORT + 2`` at the earliest, so the cell is placed in run cycle
``-12`` or later. Such a cell can be due before cycle 0 and still be placed in a
fine slot, from slot ``-4`` on (eight cycles after ``-12``). The scanner
therefore starts with slot ``-4`` in run cycle ``-10``, after the sequencer's
last placement in ``-13``, and no slot that a placement can reach is passed
before it is written.

Back-to-back cells of one flow at the smallest gap. Flow ``j`` is committed in
``c`` and its successor in ``c + 2``. The commit of ``c + 2`` finds the
successor's fields in F2 and takes delta, half, beat count, paced and channel
from the F2 registers, so the order stage of ``c + 2`` compares the next
successor's due from the new delta and the paced due from the new beat count.
The flow RAM and ideal RAM words read in ``c + 2`` are written by F2 in the
same cycle and reach F1 through the registered write data. No flow is in F1
while its commit reads, because the flow in F1 was committed or enabled in the
cycle before, and its next cell is not placed yet.

A flow write to ``j`` against a formation of ``j``. Performed in ``c``, the
commit finds the cell stale and drops it, and the replacement is formed from
the written half, channel and profile number, and from the written flow RAM
word through the collision forward. Performed in ``c + 1`` (the cell in F1),
it marks the flow stale and kills the write-back, so the arrays keep the
written half and channel and the cell is placed stale. Performed in ``c + 2``
(the cell in F2), it takes the flow RAM, wins over F2's half and channel, and
marks the placed cell stale. A commit of ``j`` in ``c + 2`` then takes the
write's fields ahead of F2's and drops the cell. In each case the cell placed
is dropped at its choice and replaced from the written entry.

A profile apply between two formations of one flow. The spread read in the
commit cycle and the registered bank both follow ``loc`` as an apply in that
cycle leaves it, and the profile RAM returns the row of that bank in
``c + 1``. A formation therefore uses the table active in ``c + 1`` for the
spread and the record alike, whatever apply falls between two formations.
The flow keeps only the gap of its last ramp cell, so a new ``STEP`` or ``B``
also takes effect at the first cell formed after the apply. An
apply in ``c + 1`` changes ``loc`` only from ``c + 2`` on, and a shadow write of
``c`` or ``c + 1`` goes to the bank not selected.

A random-gap flow formed in consecutive commits. The commit of ``c`` registers
the half read from the array and F1 multiplies it. F1 advances the stored state,
and F2 writes the state to the flow RAM and the next half to the array. The
commit of ``c + 2`` takes that half from the F2 registers and F1 of ``c + 3``
takes the state from the registered write data of the flow RAM, so each
formation uses the state its predecessor left.

Offers and starvation
~~~~~~~~~~~~~~~~~~~~~

``offer_o[ch]`` in cycle ``x`` is the specification's offer: the wheel head is
eligible in ``x`` (bit registered by the order stage of ``x - 1`` for the head
after that cycle's pop), or the late queue is not empty in ``x``, or the holding
unit moves a cell of that channel in ``x``. All three are registers or the
holding unit's mover logic, so the offer has no gap after a pop. The credit
manager's timer is unchanged. For an episode whose first starving cycle is
``x0``, the timer reaches a ``STARVE_TIMEOUT`` of ``N`` in cycle ``x0 + N - 1``, the
cycle in which the specification sets ``ERR.CREDIT_STARVED``. The register path
after the credit manager is unchanged. The reference model already evaluates the
offer in every cycle, so it is unchanged.

Cell store and next pointers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flow has at most one cell in the scheduler and belongs to one channel, so one
store indexed by flow serves all channels of the port. The order stage needs only
dues, which live in the item registers and in the due store, so tag, length and
sequence are read once, for the committed flow.

.. list-table:: Memories of one port at the default size
   :header-rows: 1
   :widths: 24 14 8 8 30

   * - Memory
     - Words x bits
     - Reads
     - Writes
     - Users
   * - cell store (RAM)
     - 512 x 57
     - 1
     - 1
     - commit read, F1 write
   * - due store (RAM)
     - 512 x 48
     - 1
     - 1
     - refill read, F2 write
   * - flow RAM
     - 512 x 229
     - 1
     - 1
     - commit or table read, F2 or table write
   * - ideal RAM
     - 512 x 145
     - 1
     - 1
     - commit read, F2 write
   * - fine ranges (RAM)
     - 4 x 2 x 256 x 224
     - 1 each
     - 1 each
     - scan and placement copies
   * - due copy (RAM)
     - 512 x 48
     - 1
     - 1
     - purge read, F2 write
   * - coarse wheel (RAM)
     - 1,024 x 18
     - 1
     - 1
     - as today
   * - slot info (RAM)
     - 512 x 13
     - 1
     - 1
     - as today
   * - next pointers (flops)
     - 512 x 9
     - 2, and a search
     - 20
     - refill or purge and migration walk, 4 wheel, 8 merge, 7 move and 1 purge
       writes, a predecessor search for the purge
   * - formation arrays (flops)
     - 512 x 41
     - 1
     - 2
     - delta 17, xorshift half 16, beats 4, paced 1, channel 3. Commit read,
       F2 and table writes
   * - stale, linked, enable, profile (flops)
     - 512 x 9
     - 2
     - 2 for each of stale, linked and enable, 1 for profile
     - commit and table reads, and 32 one-bit reads of stale for the stale
       flags. Stale: table set, drop clear. Linked: enable or start set, drop
       clear. Enable and profile: table write
   * - profile RAM
     - 2 x 64 x 148
     - 1
     - 1
     - one copy per port, read by the port's own commit, written by the profile
       table and the apply refill
   * - profile ``B[39:24]`` copy (flops)
     - 2 x 64 x 16
     - 1 per port
     - 1
     - shared by the ports, written with the profile RAMs

The late-queue links are written by holding entry (six entries and the cell being
placed) instead of by channel, because at most seven cells can move in a cycle. The
next-pointer array therefore has 19 write ports for the lists instead of 20, and
a twentieth for the purge. No two ports write one entry in a cycle, so each
entry takes the or of the values of the ports that hit it rather than a
priority chain through all 20, and an assertion checks the single writer. The item registers and order bits hold about 3,000 flops a
port. Against the eight stores of 512 x 105 bits that they replace, a port saves
about 210 kbit of RAM, after the cell store, the due store, the wider ideal RAM
and the wider fine slots, and adds about 21,000 flops in the formation arrays.
The formation arrays are flops because the successor's due and the multiply
operands are needed in the commit cycle itself, and a RAM read issued from the
registered selection returns one cycle too late.

Next-pointer writes take a cycle of their own. The links unit registers the 20
write requests (valid, entry, value and link flag of each port) and the two
unlinks at its input at the end of
the cycle in which the writers issue them. In the next cycle it decodes the
registered requests for every entry and writes the array at the end of that
cycle. The writers' paths end at the request registers, and the 512-entry
decode starts at a register.

.. list-table:: Next-pointer write stages
   :header-rows: 1
   :widths: 16 60

   * - Cycle
     - Work
   * - request ``t``
     - a writer drives valid, entry and value, and the links unit registers
       them. Reads of ``t`` do not see them
   * - write ``t + 1``
     - per entry, the hit and the or of the hitting values from the request
       registers, giving the entry's next value. Reads of ``t + 1`` select from
       the next values, and the array loads them at the end of ``t + 1``
   * - ``t + 2`` on
     - reads find the value in the array

Both reads return an entry as it stands after the registered requests, which is
the value that the entry's flops load at the end of the cycle. Each entry's next
value is the or of the values of the requests that hit it, or the stored word
when none does, and the two read multiplexers select from the next values rather
than from the flops. A read in cycle ``t`` therefore returns every write
requested up to ``t - 1`` and none requested in ``t``, which is what an array
written at the end of the requesting cycle returns. Every read value is the same
in every cycle, and with it every refill, walk step, placement and choice. The
read address still passes through one 512-way multiplexer, without a compare
against the requests. Its leaves are the next values, which synthesis merges
into the first level of the multiplexer, and the decode and the or of the
requests lie on the data side, which starts at the request registers.

.. list-table:: Next-pointer reads
   :header-rows: 1
   :widths: 16 30 40

   * - Read
     - Cycle and entry
     - Write of the cycle before that it must see
   * - refill (read 0)
     - commit cycle ``c``, ``next[second]`` of the popped queue
     - the merge or move of ``c - 1`` that linked behind the second while it
       was the tail
   * - migration walk (read 1)
     - every cycle in which the walker holds a flow, ``next[walk flow]``
     - the append of ``t - 1`` to the tail of the migrating list, when the
       walker reaches the old tail in ``t``

Each entry has a link flag beside its pointer, set when the pointer holds the
successor of the entry's cell in a list. A write request sets it, and it is
cleared when its cell leaves its list or the link is no longer followed: the pop
of a head or a drop of the cell, the purge of the cell, the migration walk of the
cell (its coarse link is dead once it is read) and the clear. A purge's request
writes the flag as well, clear when the purged cell was the tail and nothing was
appended behind it in that cycle. A clear of an entry wins over a set of the same
entry in one cycle, which a merge or move writing ``next[flow]`` behind a purged
tail makes. The flags are taken from the request registers like the pointers.

The purge's search compares every entry's next value with the classified flow
and ands its next link flag. A cell has at most one cell before it in its list,
so at most one entry hits, which is asserted, and the hit is encoded to the
predecessor's index, which the selection record registers. A cell due at most ``now`` is in no slot list,
so a hit always names a predecessor in a queue. A queue's head may have no live
link to its second, because a merge into a queue of one cell makes the second
without a write, so the purge finds a second by the queue registers, never by the
search.

No reader needs a write of its own cycle. A refill pops a queue of three or more
cells, whose second is not its tail, so no merge or move writes ``next[second]``
in that cycle, and an assertion in the scheduler checks this. A walker that holds
the tail in the cycle of an append takes the appended flow from the placement
itself. The single-writer assertion checks the requests at the unit's inputs.
A reset clears the request valid bits, so a request of the cycle before the
reset is not written, which no read can see because every list is empty after a
reset.

.. list-table:: Request registers of the links unit
   :header-rows: 1

   * - Register
     - Bits
     - Reset
   * - request valid
     - 20
     - cleared
   * - request entry
     - 20 x 9
     - none
   * - request value
     - 20 x 9
     - none
   * - request link flag
     - 20
     - none
   * - unlink valid
     - 2
     - cleared
   * - unlink entry
     - 2 x 9
     - none
   * - clear
     - 1
     - set

The next pointers stay in flip-flops. One port's array of 512 x 9 bits with 19
write ports and 2 read ports synthesizes to 76,757 cells, 4,969 of them
flip-flops, and 10,241 um2 (``make synth-unit UNIT=jtg_sched_links`` at the
default size, on the RTL of 730ccdc). Its worst path runs from a read address
at the unit's input to the read data at its output. The decode of the
registered requests into the array starts at the request registers. Within the
scheduler the read address of a refill does not depend on the commit. It is the
second of the queue that the registered selection names, picked from the queue
registers by the selection's source bits. The read data is the due store's read
address and the data of the queues' refill registers, and the commit drives
only the due store's read enable and the enables of those registers. The refill
path therefore runs from registers through the channel pick and the 512-way
read multiplexer. No RAM organization of
the PDK's one-read one-write register files takes its writes. A scanned fine
slot brings up to eight channel lists in one cycle, and each list that joins a
queue of two or more cells writes ``next[tail]`` of its own queue, so eight
writes fall in one cycle beside up to seven late-queue links and the wheel's
four. Banking by flow does not separate them, because software binds any flow
to any channel, so the eight tails can lie in one bank. A write queue in front
of one RAM port would have to take a burst of 19 writes in one cycle, and a
refill that reads ``next[second]`` in the cycle after a merge would have to
search every queued write in the cycle of the read. A
live-value table over one RAM per write and read port needs 38 macros and still
keeps a 512-entry flop array with 19 write ports, only narrower.

Drops, table writes, stop and resynchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flow is linked from the moment it has a cell in the scheduler or in formation
until that cell is dropped with nothing to replace it. ``linked_q`` is set by the
run start sequencer and by a flow write that enables a flow without a cell (in
``w``, before its formation), and is cleared at the end of ``c`` by a drop whose
flow is disabled, and by the flush. The drop finds the enable bit in the flop
array with ``stale_q``, forwarded from a flow write performed in ``c``. A commit
that chooses leaves the bit set, because a successor is formed. A flow write in
``c + 1`` or later therefore finds the flow unlinked and places a first cell.

A flow write performed in ``w`` changes the flow RAM, the enable bit and the
profile number and sets ``stale_q`` when the flow is linked. It also writes the
formation arrays with the restarted xorshift half (the seed advanced once, a zero
seed counting as 1) and the new channel. A formation of that flow still in flight keeps neither its state
write-back nor its array write of the xorshift half, as the state write-back is
suppressed today, and the cell it places is stale. The cell in the scheduler keeps
its due and position. On a channel with credit it is selected as any cell. On a
channel without credit it is selected from ``w + 3`` on by the stale flag of its
position, and behind the head as the purge candidate (see Drop cycles and
purges). When it is committed it is dropped: no consume, ``TX_DROPPED`` counts,
and the queue is popped or the cell purged. If the flow is still enabled the
replacement is formed from the new entry with ``I = I_j`` and due ``D_j``, placed
in ``c + 2`` on its new channel, and the select stage of ``c + 1`` uses the
replacement item of the order stage of ``c``. A write performed in the commit cycle itself is forwarded to the stale test,
to the enable bit and to the half, channel and profile number of the formation. The drop clears
``stale_q[flow]`` at the end of ``c``, and this clear wins over a set by a write in
``c``, whose entry the replacement already uses. A drop's clear of ``linked_q``
likewise wins over any set of that flow in ``c``. The replacement is therefore
not stale, and its stale flag, read from ``stale_q`` after the clear, is clear. Stale, linked and enable each
have their own write enables, so the table write, the drop and the start
sequencer never share a port of one field.

The flow RAM has one read and one write port. The formation write-back in F2 has
the write port first, except against a flow write to the flow in F2. That write
is performed and the write-back is dropped, because the cell in F2 was formed
from the old entry and is stale. This keeps ``w`` fixed when a replacement is
placed and chosen in the cycle of a write to its flow. A write to another flow is
performed only in a cycle without an F2 write and without a pending enable, so
``w`` moves later and the register slave holds ``BVALID`` until then. Drops can
place replacements in consecutive cycles, so the wait is bounded by the stale
cells of the port, each of which is dropped once. The write also zeroes the flow's slip counters. The builder
reports a first beat accepted in ``w`` in ``w + 1``, and the zeroing waits for that
report's update, so the cell is counted before the zeroing. The enable holds a
single flow. During the run, it is formed in the first cycle without a commit,
at most four cycles after its write. A
second write to the flow of a pending enable waits like any other write. The
first cell is formed from the first write's entry and placed, and the second
write, performed from the cycle after that formation slot on, finds the flow
linked and marks it stale. That cell is dropped at its choice and, if the flow is
still enabled, replaced from the second entry with the dropped cell's ideal time
and due. An
enable performed during the start waits for the end of the sequencer, and so
does the next flow write. The read port serves the commit, then the run start
sequencer, then an enable's formation, then a software read, which waits for a
cycle with none of these and for the end of the start, as today.

Run stop fires in cycle ``n``. A commit in ``n`` still takes place and its cell
goes to the builder. From ``n + 1`` no commit takes place, so a selection made in
``n`` is discarded, and the scheduler is cleared: the wheel, the queues, the
holding set, the item and selection registers, the formation valid bits and the
linked and stale bits. No cell is placed while the clear runs, including one that
reaches F2 in its first cycle, and the clear stops the start sequencer and cancels
a pending enable. The successor of the commit of ``n`` is therefore discarded in
F1 and gives its sequence number back (see Sequence numbers at run stop).

The run stays active until the builders have finished. The chosen cell waits in
the builder's slot and the cell being sent in its output registers, and the
builder's ``idle_o`` shows both done. The top ands ``idle_o`` of every port, and
each port's run unit registers the result in the finish state only, so the
register is clear in the first finish cycle, which ignores the descriptor of a
commit in ``n``. Every run unit sees the same register and the ports leave each
state together. The run cycle and its copies keep counting, so a first beat
accepted in the finish state takes its slip and due test in its own run.

.. list-table:: Run states
   :header-rows: 1
   :widths: 12 10 10 10 10 48

   * - State
     - ``RUNNING``
     - ``FLUSHING``
     - Live
     - Clear
     - Left
   * - idle
     - 0
     - 0
     - no
     - no
     - on a start event (initialization done, sweep ended)
   * - place
     - 1
     - 0
     - yes
     - no
     - for live when the start sequencer has placed its last flow, for
       finish on a stop
   * - live
     - 1
     - 0
     - yes
     - no
     - for finish on a stop
   * - finish
     - 1
     - 0
     - no
     - yes
     - for flush in the cycle after one in which every port's builder was
       idle, from ``n + 2`` on
   * - flush
     - 1
     - 1
     - no
     - yes
     - for idle after ``FlushDrainCycles + 1`` (7) cycles

The run unit registers the live, clear, ``RUNNING`` and ``FLUSHING`` flags from
the next state, so every reader takes them from a flop. The formation's clear
and the commit stage's live flag are copies of their own.

A start event that fires in the finish or flush state is ignored, as the
specification requires, and its arm bit clears as it fires. With ``tready`` high
the finish ends by ``n + 16``. A cell committed in ``n`` waits at most for the 8
beats that the port still has to send from ``n`` and then sends its own 8 at
most, so the builder is idle by ``n + 15``. ``RUNNING`` then clears by ``n + 24``,
and by ``n + 10`` when the port has nothing to send at the stop. Software arms a
start after ``STATUS`` shows ``RUNNING`` clear.

A ``RESYNC`` quiesce blocks choices from ``b + 1``, and drops go on. The order
and select stages keep running. In the ``LOAD`` cycle the credit manager predicts ``CREDIT_INIT`` for the
next cycle, so the select stage of ``LOAD`` can choose for ``LOAD + 1``.

Sequence numbers at run stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cell takes its sequence number when it is formed. When the clear starts every linked
flow whose cell is not stale sets a given-back bit, except the flow in F1, whose
formation is killed before it writes back, and a flow whose enable is pending.
The flow in F2 sets it too, because its write-back is kept, unless a flow write
to it takes the write port in that cycle. The next formation
of the flow uses ``next_seq - 1`` and writes ``next_seq`` back unchanged, and a
table read of the next sequence subtracts the bit. The bit is cleared by that
formation, by a write of the flow's entry and by the initialization sweep.

Due compares and long lags
~~~~~~~~~~~~~~~~~~~~~~~~~~

Dues and the run cycle are 48-bit run cycles taken modulo 2^48, so a due beyond
2^47 and a run cycle before ``n0`` are both plain 48-bit words. Every compare takes
the sign of the 48-bit difference: ``a < b`` when bit 47 of ``a - b`` is set. This is
exact whenever the two values are less than 2^47 cycles (about 4.2 days) apart,
whatever their absolute values, so it holds across run cycle 2^47 and for every
lag of a cell behind ``now`` up to that distance, including lags beyond 2^31
cycles. Synthesis maps a subtraction to a ripple chain, so the carry into bit 47
is formed by a parallel-prefix network of six levels, and the three-operand
compares of the order stage take the same network after their 3:2 compressor.
The eligibility
bits compare against the registers ``now + 3`` and ``now + 4``, which wrap with
the run cycle. The builder's due test takes the sign of ``limit - due`` in the
same way, with the limit registered from a copy of the run cycle at ``now + 3``,
so it holds the previous run cycle plus 3.

A formal property checks the compare functions with free 51-bit signed values
``A`` and ``B`` less than 2^47 apart: ``cycle_lt(A mod 2^48, B mod 2^48)`` equals
``A < B``, and ``cycle_le`` likewise. The run cycle is free, so the proof covers
lags beyond 2^31 cycles and the values on both sides of 2^47 and 2^48.

Cases
~~~~~

A choice meeting a refill of the same channel. The commit in ``c`` pops the head
of wheel queue 3, whose second is present. The order stage of ``c`` already uses
the second, so channel 3 can be chosen again in ``c + 2``. The refill reads
``next[second]`` and the due store in ``c`` and loads the new second at the end
of ``c + 1``, in time for the order stage of ``c + 2`` and a further pop in
``c + 4``. If a merge in ``c - 1`` linked behind the second, the read takes the
merge head.

A merge into an empty queue in the choice cycle. The merge registers of ``c``
carry slot ``c + 4``. The order stage of ``c`` uses the merge head as the wheel
head, and it is eligible for a commit in ``c + 2``, exactly when the
specification first offers it. If the commit of ``c`` pops the queue's last cell,
pop then merge leaves the slot's head and second in the queue.

Credit arriving between the two halves. With ``C = 0`` on channel 2, a return of 1
for channel 2 is transferred in ``c - 2``. It sets ``credit_next_ok`` at the end of
``c - 2``, and the select stage of ``c - 1`` may pick channel 2 for ``c``, as
``C(c) = 1``. The counter itself takes the return in ``c - 1``, as today. The same return in ``c - 1`` is not seen by
that select stage, and the specification does not count it before ``c + 1``.

Back-to-back cells of one flow at gap 2.0. Cell ``k`` is due ``c + 2`` and committed
in ``c``, ``delta = 2``. The order stage of ``c`` compares ``D_k + 2 = c + 4``. The
successor is placed in ``c + 2`` into the holding set, is eligible in ``c + 2`` and
moves to the empty late queue in that cycle. The select stage of ``c + 1``
predicted that move, so it is committed in ``c + 2``. F1 of ``c + 1`` wrote its delta
of 2, and the pattern repeats every two cycles. The builder gets each cell's
fields in the cycle after its commit and presents the first beat at its due, so
the slip is zero.

A stale cell at the head. Flow 40 is written in ``w``. Its cell heads the late
queue of channel 1 and is selected in ``c - 1``. The commit in ``c`` finds
``stale_q[40]`` set, drops the cell without a credit and pops the queue. No choice
takes place in ``c + 1``. The replacement, due ``D`` on the flow's new channel, is
placed in ``c + 2`` and, since ``D <= c + 2``, moves to that channel's late queue and
may be committed in ``c + 2``.

A stale cell on a channel without credit. Flow 7 is enabled on channel 2, whose
counter is 0, and its cell heads wheel queue 2. A write performed in ``w`` moves
the flow to channel 5. ``stale_q[7]`` is set at the end of ``w`` and the head's
stale flag at the end of ``w + 1``, so the select stage of ``w + 2`` may take
channel 2. If ``w + 3`` is a drop cycle, the commit of ``w + 3`` drops the cell,
and the select stage of ``w + 3`` masks channel 2 but may pick a choice of
another channel for ``w + 4``. The replacement is formed in ``w + 4`` from the
new entry with ``I = I_j`` and placed in ``w + 5`` on channel 5, where it is
chosen with that channel's credit.

A stale cell behind a cell without credit. Flows 4 and 56 wait on channel 2,
whose counter is 0, flow 4 at the head of wheel queue 2 and flow 56 its second.
A write performed in ``w`` moves flow 56 to channel 5. The flow table unit
registers the write, the purge unit reads the due copy for flow 56 in ``w + 1``
and classifies it in ``w + 2``: stale, due in the past, the second of wheel queue
2. No channel with credit offers, so ``w + 3`` is a drop cycle, and with no stale
offer the drop selection is the purge. The commit of ``w + 3`` removes the second
(one cell left, the tail is flow 4), and the replacement is placed in ``w + 5``
on channel 5. Had flow 56 been the fourth cell, the search in ``w + 2`` would
have found the third as its predecessor, and the purge would have written
``next[third]`` with ``next[56]``.

Run stop in the middle of a choice. The stop fires in ``n``, after the select stage
of ``n - 1`` picked cell A and while the select stage of ``n`` picks cell B. A is
committed in ``n`` and its successor is discarded in F1 by the clear of
``n + 1``. B is not committed. The run stays in the finish state until A's last
beat is accepted, even with ``tready`` held low, and then flushes for 7 cycles
before ``RUNNING`` clears.

Size by sub-unit
~~~~~~~~~~~~~~~~

One port's scheduler at the default size, each sub-unit synthesized alone
with ``make synth-unit UNIT=...`` on the RTL of 730ccdc (the link store with
the 19 write ports and 2 read ports that the scheduler gave it then, before its
purge port, link flags and search). The
formation's figures include the flow table unit, its flop arrays and the
random gap logic, which it instantiates. The whole scheduler (``make
synth-unit UNIT=jtg_sched``) gave 313,437 cells, 43,574 flip-flops and 126
macros on the same RTL.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Cells
     - Flip-flops
     - Macros
     - Area (um2)
   * - ``jtg_sched_form`` (with ``jtg_sched_table``, ``jtg_sched_fields`` and
       ``jtg_sched_gap``)
     - 118,405
     - 28,317
     - 28
     - 24,891
   * - ``jtg_sched_fields``
     - 90,505
     - 24,256
     - 0
     - 13,631
   * - ``jtg_sched_links``
     - 76,757
     - 4,969
     - 0
     - 10,241
   * - ``jtg_sched_order``
     - 63,886
     - 1,602
     - 0
     - 7,199
   * - ``jtg_sched_wheel``
     - 21,063
     - 3,757
     - 76
     - 24,079
   * - ``jtg_sched_table``
     - 16,204
     - 2,291
     - 0
     - 2,180
   * - ``jtg_sched_profile``
     - 9,051
     - 2,347
     - 6
     - 2,687
   * - ``jtg_sched_select``
     - 8,283
     - 293
     - 0
     - 1,134
   * - ``jtg_sched_hold``
     - 1,379
     - 450
     - 0
     - 205
   * - ``jtg_sched_run``
     - 1,203
     - 122
     - 0
     - 143
   * - ``jtg_sched_slip``
     - 1,152
     - 204
     - 8
     - 2,359
   * - ``jtg_sched_queue`` (one of eight)
     - 1,056
     - 265
     - 0
     - 181
   * - ``jtg_sched_commit``
     - 859
     - 25
     - 8
     - 2,300

Timing risks
~~~~~~~~~~~~

The select stage is the deepest logic: mover and late-head selection, offer
selection, channel order from one-hot picks of order bits, the credit mask and a
26-way record mux. Its channel compares take one-hot copies of the held, placed
and forming cells' channels, registered beside the binary ones, and the order
of two channels' offers is looked up for every pairing of wheel and late heads
beside the choice between them, so neither a channel decode nor the head choice
sits in front of the order lookup. The credit mask keeps its credited set and adds a
drop bit per channel from the registered stale flags, picked by the head choice
beside the same pick of the offer order, and the two sets are chosen between by
whether the credited set is empty. The placed cell's flag picks between mover
searches made with and without that cell and gates with a copy of the clear of
its own, and the run unit's live and clear
flags are registered from the next run state. The order stage's successor compares sit
behind the delta read of the selection's flow and its forward from F2, and the
formation's successor due behind the same read. The read is split over four
copies of the selection's flow, and the compares take every term but the
delta from registers. The winner of the search still drives about 50 loads of
the record mux. The popped head's row that the select stage takes in the cycle
of a drop starts at the copies of the selection's queue bits, and runs through
a 16-way pick of the seconds' dues and one 48-bit compare against every item,
each bit of the picked due loading some hundred gates. It reaches the order
lookup later than the mover search does, and in ``make synth`` on e6d1f61 the
worst path of the whole design (-122.4 ps by the timing report, see the known
issues) runs from the due of the cell in F1 through that compare and the search
to the selection's due.
Synthesis maps every add and subtraction to a ripple chain, so the wide sums of
the formation and the due compares are prefix networks written out in the RTL.
Synthesis can still fold such a network back into a chain where its estimate
shows time to spare, so the nodes of the slip unit's networks carry a keep
attribute.

The commit arrives late from the quiesce flag and ``desc_ready`` and picks
some 3,000 loads: the order and eligibility registers, every queue register and
the next-pointer and RAM enables. Its buffer tree therefore lies on the path
from those inputs, and only the final selects may follow it.

Cell builder
------------

Transmit stamp
~~~~~~~~~~~~~~

The epoch and time of a first beat (bytes 23 to 31) come from the stamp
registers. A select on the ``tdata`` output replaces those bytes of the beat
register with the stamp while the first beat is presented, and passes the beat
register on every other beat. The running CRC-32 takes the beat after this
select. The stamp registers are reloaded every cycle, so a first beat waiting for
``tready`` follows the time base and the CRC-32 covers the value of the cycle in
which the beat is accepted. The builder keeps its own registered copy of the
port's transmit correction (``tx_corr_q``), loaded every cycle from the control
unit's register, and adds it to the time one cycle ahead. ``time_ahead_i``
carries ``T(n + 1)`` and ``E(n + 1)`` in cycle ``n``, straight from the time
base's look-ahead registers. The correction copy and the stamp registers hold
data that is reloaded every cycle and have no reset, because no first beat is
presented in the first two cycles after reset.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Register
     - Contents for a first beat accepted in cycle ``a``
   * - ``a - 2``
     - control ``tx_corr_q``
     - every ``TX_CORR_LO`` and ``TX_CORR_HI`` write whose ``BVALID`` was first
       asserted in ``a - 2`` or earlier, because the register is written in the
       cycle before ``BVALID`` rises
   * - ``a - 1``
     - builder ``tx_corr_q``
     - the control register of ``a - 2``
   * - ``a``
     - stamp registers (``stamp_plain_q``, ``stamp_set_q``, ``stamp_carry_q``,
       ``stamp_epoch_q``)
     - ``T(a)`` plus the builder's ``tx_corr_q`` of ``a - 1`` once the segments
       are selected, and ``E(a)``, both from ``time_ahead_i`` of ``a - 1``

A write therefore reaches the stamp two cycles after its ``BVALID`` first rises,
as the interface specification's time base rule requires. The two halves are
copied as they stand, so a beat accepted between the writes of a pair is stamped
with one new and one old half.

The 64-bit add is built as four 16-bit segments. Every segment above the lowest
is summed for a carry in of 0 and of 1, and both sums are registered
(``stamp_plain_q``, ``stamp_set_q``). The carry into each segment is resolved
from the carry outs of the segments below and registered (``stamp_carry_q``),
and it selects one of the two sums after the registers. The path from the time
base's registers is then one 16-bit carry chain and three selects, and the
stamp's only logic after the registers is one select, ahead of the ``tdata``
select. The sums are picked after the registers because synthesis builds every
add as a ripple chain and folds a sum pair that is selected ahead of the
registers back into one 64-bit chain, which does not fit behind the time base's
output delay.

Receive path
------------

Each port has a verifier (``jtg_verifier``) and a checker bank
(``jtg_checker``). The misdelivered records of every port pass through one slow
path (``jtg_slowpath``) to the bank of their flow, and each bank merges them with
its own records in arrival order.

Record timing
~~~~~~~~~~~~~

The verifier registers every accepted beat together with the time word of its
cycle. The framer ends a cell on the beat with ``tlast``, or on the eighth beat
when ``tlast`` is missing, and the cell's arrival cycle is the cycle of that
beat, taken from the input register in the cycle the cell ends. Idle cycles
between beats only stall the framer, the CRC and the payload reference, because
each of them advances on a live beat. The first beat loads the header context
and starts the latency stage with its own time word.

The end of a cell enters a four-stage pipeline that compares the CRC and
collects the bit-error count, and the record and the port event are registered
after it. Both are therefore presented exactly ``RecordDelay`` (6) cycles after
the arrival cycle for any beat timing, and header and framing errors leave the
verifier at the same delay. The latency stage holds its result from four cycles
after a first beat until four cycles after the next one. A cell read at its end
plus four is inside that window however far apart its beats are, because the
next first beat comes after the end. A classified cell has at least two beats,
so a port presents at most one record every two cycles, in arrival order.

Merge order
~~~~~~~~~~~

Records are ordered on a key of the low 11 bits of the arrival cycle and the
arrival port. The slow path stages the misdelivered records of each port and
moves the oldest staged record when no port can still deliver an older one. A
port with an empty stage stands in with its watermark, the cycle after the
arrival cycle of its last record, raised to a floor of ``RecordLatency - 1``
cycles before the next cycle. Watermark and floor are correct as long as every
record reaches the slow path at most ``RecordLatency`` (16) cycles after its
arrival cycle and the records of a port come in arrival order. The verifier's fixed
delay gives both, and a static assertion keeps ``RecordDelay`` within
``RecordLatency``. The checker bank releases an own record ``MergeDelay`` (64)
cycles after its arrival cycle and a slow record from the same due on, the
smaller key first.

Statistics
----------

Each bank has one statistics unit (``jtg_stats``). Its latency histogram and
port counters are flip-flops that count at the unit's input. The flow counters
are kept in RAM and are updated through a five-stage pipeline. Table reads and
the snapshot sweep have a reserved slot in every 16-cycle frame, and updates
displaced from a claimed slot wait in a queue in front of the pipeline. Both are
built (``jtg_stats_intake``), so the table and snapshot bounds hold with every
update slot of a sub-bank in use.

Flow counter pipeline
~~~~~~~~~~~~~~~~~~~~~

The flow counters of a bank are split into four sub-banks by flow bits 1:0.
Each sub-bank has a live RAM and a snapshot RAM of ``FLOWS_PER_PORT / 4`` rows,
one 432-bit counter set a row, each with one read and one write port. One
operation enters stage 0 a cycle. It is a counter update from the checker bank
or the displaced-update queue, or, in a cycle without one, a step of the wipe
sequencer that initializes the counters after reset and clears them on request.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Reads the live row of the update's sub-bank, compares its flow with
       the operations in stages 1 to 4 and decides whether it copies the row
       into the snapshot. A wipe step reads no row.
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
carries the arrival cycle of its cell, the cycle of the last beat, and the unit
marks it as from after the boundary when that cycle is ``p`` or later. An
update copies when it is from after the boundary and its flow's bit differs
from the bank's. It then writes the old value into the snapshot RAM in stage 4.
Every update from after the boundary sets its flow's bit from stage 1, which
keeps the boundary compare of an arriving update off the 512 bit enables. An
update in stage 0 and the sweep therefore treat a flow as touched when stage 1
sets its bit in the same cycle. An update from before the boundary neither
copies nor sets the bit, even when it reaches the unit long after ``p``. Wipe
steps never copy, because a snapshot is refused while any bank clears, and a
clear is refused while a snapshot is busy.

The initialization is not a clear, so a snapshot that fires during it is
accepted. Its sweep is held until the initialization has ended, and the
initialization keeps the histogram and port snapshot registers at their
initial values, so the snapshot holds the initial value of every counter.

The bank has settled once its first update from after the boundary has arrived,
or 512 cycles after ``p``. Once it has settled and no update from before the
boundary is in the queue or the pipeline, the sweep walks the rows of every
sub-bank. It skips a touched row in one cycle. Any other row it reads through
the live read port and marks touched. The row is held in a three-stage register
of its sub-bank and written into the snapshot RAM in stage 4 of the read cycle,
four cycles after the read. The operation that entered stage 0 in that cycle is
in another sub-bank or is a wipe step, so the sweep's write never meets a
first-touch copy, which also writes in stage 4.

The histogram and port counters are copied into their snapshot registers by
group, each when its own input passes the boundary:

.. list-table::
   :header-rows: 1

   * - Group
     - Copied
   * - Transmit counters
     - In the cycle after ``p``, with the events that reached the unit in ``p``
   * - Histogram and class counters
     - When the first update from after the boundary reaches the histogram's
       counting stage, or 512 cycles after ``p``
   * - Header, framing, CRC, stale, misdelivered and received-cell counters
     - When the first arrival event from after the boundary reaches the unit, or
       512 cycles after ``p``
   * - Overrun and late-merge counters
     - At the end of ``p``, with the counts that reached the unit before ``p``

Every arrival event carries the cell's arrival cycle, so a header or framing
error falls on the same side of the boundary as a classified cell of that
cycle. The overrun and late-merge counters move only beyond the misdelivery
limit and are copied at once, so no record of an arrival cycle from ``p`` on
is counted in them.

A firing is accepted when no bank is copying and no bank clears. Every bank
takes this decision from the same OR of those flags. ``SNAP_BUSY`` is the OR of
the banks' busy outputs, each of which is the bank's copy flag or the accepted
firing of the cycle, so a refused firing never shows as busy. A clear whose
``BVALID`` falls in the firing cycle is refused when that firing is accepted,
and a refused firing refuses no clear. ``SNAP_BUSY`` drops when every group and
every sub-bank has its copy.

A live read port serves an update in stage 0 first, then a live table read,
then the sweep. Snapshot table reads use the snapshot RAM's read port, which
only a snapshot write of the same row blocks. Without the reserved slots below,
a long run of updates to one sub-bank would stop its table reads and its sweep.

Reserved slots
~~~~~~~~~~~~~~

A six-bit frame counter divides time into frames of 16 cycles, and the first
cycle of every frame is a reserved slot. The claim of a reserved slot is
registered in the last cycle of the frame before. The slot is claimed when in
that cycle a live table read waits, the sweep has rows left in any sub-bank, or
the wipe has a step to take. In a claimed slot no update enters stage 0, and the
four live read ports go to the table read and the sweep. Where both want the
same sub-bank, the sweep goes first, except in every fourth reserved slot (frame
number a multiple of four), where the table read goes first. A waiting wipe step
enters stage 0 in the claimed slot. It reads no row, and no clear runs while the
sweep does, so it takes no port from the table read. An unclaimed reserved slot
carries an update as any other cycle does, and outside reserved slots the port
order is unchanged. A claim that finds its user already served leaves the slot
empty, which the queue depth below allows for.

A live table read can meet the stage 4 write of its own row. It is then still
granted, the RAM read is not made, and the response takes the stage 5 copy of
the stage 4 result. Otherwise a run of updates to one flow could deny it every
reserved slot. Within the misdelivery limit the sweep does not meet this case,
because it starts only after every update from before the boundary has been
written, and a later update of a flow marks the flow touched, so the sweep
skips it. A sweep read still waits while the stage 4 write is to its own row,
which only a late merge beyond the limit can bring about.

Displaced-update queue
~~~~~~~~~~~~~~~~~~~~~~

An update that cannot enter stage 0 because its slot is claimed waits in a
queue in front of stage 0. While the queue holds entries, every new update
joins its tail, so updates enter the pipeline in the order they arrived. The
queue is a ``jtg_checker_queue`` of depth 64, whose two head registers give it
66 entries and one pop a cycle. The wipe sequencer steps in a claimed slot or
in a cycle without an update to issue. The histogram and port counters still
count at the unit's input and do not see the queue.

An entry keeps the update's mark as from after the boundary together with the
bank's epoch bit of its arrival. If the bank's bit has flipped since, a later
snapshot has fired and the update is from before its boundary, so the mark is
dropped as the entry enters stage 0.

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
  (52 entries at 15 updates in 16 cycles). The due is counted from the arrival
  cycle, which is the cycle of the last beat, so the 160-cycle visibility bound
  takes 125 cycles from the last beat (64 due, 56 queued and 5 in the
  pipeline), which leaves 35 cycles for the checker's own pipeline.
* The sweep must not copy a row before an update from before the boundary has
  reached it. The sweep therefore also waits until the queue is empty or its
  head is an update from after the boundary. The queue keeps arrival order,
  so every later entry is from after the boundary as well, and the first of
  them to touch a flow copies it as before.

A full queue cannot occur within the specification's traffic, since it holds
at most 52 of its 66 entries. Traffic beyond the misdelivery limit can exceed
the bank budget for as long as it lasts. The unit then raises a registered hold
(``update_hold_o``) once the queue holds 58 entries. The checker bank registers
the hold once more (``update_hold_i``) and takes no record into its pipeline
while that register is set. Seven updates can still arrive after the queue
reached 58 entries: five that are past the merge, in the checker's compare and
lost-count stages, and two merged while the hold passes through the two
registers. The queue then holds at most 65 entries. A held merge leaves its
slots to the checker's table operations and initialization sweep. Records back
up in the checker's queues, and those that find a queue full are dropped and
counted as ``OVERRUN``, which the specification allows beyond the limit. No
update is lost in the statistics unit, and the reserved slots keep their share,
so the bounds below hold in every traffic pattern. An assertion reports an
update that arrives while the queue is full.

Beyond the limit, a record from before the boundary can also leave the slow
path as ``LATE_MERGE`` after its flow has been copied. It is applied to the
live row only and is missing from the snapshot, which the specification allows
beyond the limit.

Bounds
~~~~~~

A live table read waits for a free cycle of its sub-bank or a claimed reserved
slot. It claims every reserved slot while it waits, and the slot of a frame
whose number is a multiple of four, in which the table read goes first, comes
within 64 cycles of the first cycle of the wait.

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
     - 9
   * - Worst case, against 4,096
     - 3,462

A waiting wipe step claims the next reserved slot, so a clear ends within
``16 * FLOWS_PER_PORT + 6`` cycles of its request (8,198 at ``FLOWS_PER_PORT``
512) in every traffic pattern. The 6 further cycles are the request's register
and the last step's way through the pipeline.

``test_stats`` checks the table read and snapshot bounds with one sub-bank
saturated (``test_saturated_sub_bank``) and the clear bound with every sub-bank
saturated (``test_clear_under_load``).

Layout settings
---------------

Every unit is laid out with the common settings of the layout flow, except
the six below, which the flow gives settings of their own.

The control unit (over 8,000 pins, the table buses of every unit) and the
select stage (some 3,500 pins, every queue head and holding entry) have more ports
than a die at the common utilization has pin slots. Their dies are sized by
their pins instead, with a pin on every track and the core filled to a
quarter. The scheduler's run unit passes the table buses through about 1,200
cells and has 2,169 pins, so its core is filled to 15 % with a pin on every
track.

Each of the wheel's 56 register files (128 by 64) has its 210 signal pins in
one M4 column on one edge, 24 nm from the macro's own M4 supply straps. An
M4-M5 via dropped onto a pin needs a pad and a minimum-area patch, which come
too close to the straps. After macro placement every macro is moved by less
than a track (``syn/macro_tracks.tcl``), so that its pins lie on M4 tracks
and half-way between two M5 tracks. Before global routing an M5 routing
obstruction is placed along each pin edge (``syn/macro_keepout.tcl``), 0.3 um
outside the macro and 0.1 um over it and clear of the supply stripes, so the
router leaves every pin on M4 and climbs to M5 beyond the band. The known
issues give the violations left without these two steps. The wheel's cells are
placed at a density of 0.50 rather than 0.55, because at the common density a
clock leaf wire ended at one register file's clock pin within spacing of that
macro's M4 supply strap, and the router left three spacing violations there.

The queue and the holding set drive nearly every output straight from a
register. Against the minimum output delay of the port budget such a path
needs 130.2 ps at the fast corner, about 30 ps more than the clock tree, the
register and the output buffer give, so each of these outputs takes several
hold buffers. The common hold repair stops once its buffers reach a fifth of
the unit's cells and keeps none at the endpoints that still miss, which leaves
outputs of these small units without a hold buffer. Both units repair hold
once more after the clock tree (``syn/hold_repair.tcl``), with the common
margin and no cap on the buffers.

A unit's ``rst_ni`` is the output of the reset synchronizer's second register
in the top, so a unit laid out alone takes it as an input with the same
budget as its other inputs, and the recovery and removal of its asynchronous
clears are timed at both corners. Only the top's own ``rst_ni``, which reaches
nothing but the synchronizer, is left untimed. The reset net needs no setting
of its own. Synthesis leaves it unbuffered, so before placement every clear
misses recovery (by 1,179 ps in the statistics unit) and the floorplan's
setup repair buffers the net. Those cells are gone again when timing-driven
global placement starts, with one input buffer driving every clear, so the
reset slack before placement means nothing. The design repair after
placement builds the reset tree anew for slew, capacitance and fanout, and
the hold repairs after the clock tree and after global routing pad its trunk
where the early release would come too soon after the clock. The slowest
reset tree is that of the statistics unit (990 clears). On the RTL of ca53fbd
its worst branch is 18 buffers deep, the input buffer and six hold buffers
among them, takes 0.8 ns at the slow corner and still leaves 1,369.9 ps of
recovery slack. The widest is the wheel's, with 2,355 clears.
