Jasmine-TG interface specification
==================================

Jasmine-TG sends cells on ``NUM_PORTS`` 256-bit AXI4-Stream transmitters, receives
them on as many receivers, takes credits from the fabric on one 16-bit AXI4-Stream
sideband, and is programmed through a 32-bit AXI4-Lite slave. The whole block runs
on ``clk_i`` (384 MHz nominal) and is reset by the active-low asynchronous
``rst_ni``. This document is the contract for the ports and registers. The
testbench and its reference model are written from it.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Tested values
     - Meaning
   * - ``NUM_PORTS``
     - 8
     - 2, 4, 8
     - link ports, each with a transmitter and a receiver
   * - ``FLOWS_PER_PORT``
     - 512
     - 64, 256, 512
     - transmit flows per port and receive flows per bank (a power of two)
   * - ``WINDOW``
     - 64
     - 32, 64, 128
     - width of the receive window bitmap

Transmit flow ``f`` (0 to ``NUM_PORTS * FLOWS_PER_PORT - 1``) is sent on port
``f / FLOWS_PER_PORT``. Receive flow ``r`` belongs to bank ``r / FLOWS_PER_PORT``,
which is checked at its expected egress port of the same number. A transmit flow
carries a programmed receive flow tag, so any transmit flow can target any receive
flow. Software keeps tags unique among enabled flows.

Ports
-----

Vectors indexed by port are packed, with port 0 in the least significant slice.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axil_awaddr_i``
     - in
     - 16
     - write address (byte address, bits 1:0 ignored)
   * - ``s_axil_awprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata_i``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - byte strobes
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp_o``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_araddr_i``
     - in
     - 16
     - read address (byte address, bits 1:0 ignored)
   * - ``s_axil_arprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata_o``
     - out
     - 32
     - read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - ``OKAY`` or ``SLVERR``
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1
     - read data handshake
   * - ``tx_tdata_o``
     - out
     - ``NUM_PORTS`` x 256
     - transmit data
   * - ``tx_tkeep_o``
     - out
     - ``NUM_PORTS`` x 32
     - transmit byte enables
   * - ``tx_tlast_o``
     - out
     - ``NUM_PORTS``
     - last beat of a cell
   * - ``tx_tvalid_o``, ``tx_tready_i``
     - out, in
     - ``NUM_PORTS``
     - transmit handshake
   * - ``rx_tdata_i``
     - in
     - ``NUM_PORTS`` x 256
     - receive data
   * - ``rx_tkeep_i``
     - in
     - ``NUM_PORTS`` x 32
     - receive byte enables
   * - ``rx_tlast_i``
     - in
     - ``NUM_PORTS``
     - last beat of a cell
   * - ``rx_tvalid_i``, ``rx_tready_o``
     - in, out
     - ``NUM_PORTS``
     - receive handshake
   * - ``credit_tdata_i``
     - in
     - 16
     - credit return
   * - ``credit_tvalid_i``, ``credit_tready_o``
     - in, out
     - 1
     - credit handshake
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high, level

Every output is driven from a flip-flop, except ``tx_tdata_o`` bits 255:184 of a
first beat (epoch and timestamp), which are described under the builder.

Cycles and reset
----------------

``rst_ni`` is synchronized by two flip-flops. Let edge 0 be the first rising edge of
``clk_i`` at which ``rst_ni`` is sampled high. The internal reset is released after
edge 1. Cycle ``n`` is the clock period that starts with edge ``n + 1``, so cycle 0
starts with edge 1. A transfer on any port happens in cycle ``n`` when its valid and
ready are both high in that period, that is, when they are sampled high at edge
``n + 2``.

While ``rst_ni`` is low, and until cycle 0, every valid and ready output is low and
``irq_o`` is low. The AXI4-Lite slave may accept transfers from cycle 0. An
initialization sweep clears every table during cycles 0 to 1,023 (``InitCycles``).
``STATUS.INIT_DONE`` is set from cycle 1,024. The receivers and the credit sideband
assert ``tready`` from cycle 1,024 and keep it high until the next reset. Table
operations issued before ``INIT_DONE`` wait for it. Register contents after reset are
the reset values in the register map. Table contents after the sweep are given with
each table. A reset in the middle of traffic abandons every cell in flight. The
transmitters deassert ``tvalid`` at once, so a cell can be cut short, and the fabric
must discard a partial cell.

Cell format
-----------

A cell is 64 to 256 bytes long, in steps of 4 bytes. A cell of ``L`` bytes takes
``B = ceil(L / 32)`` beats. It starts on a new beat, ``tlast`` is set on its last beat
only, and ``tkeep`` has its low ``L - 32 (B - 1)`` bits set on the last beat and all
bits set on the others. Byte ``j`` of a beat is ``tdata[8j+7:8j]``. Bytes of the last
beat beyond the cell are sent as zero. Byte ``k`` of the cell is byte ``k mod 32`` of
beat ``k / 32``. Multibyte fields are least significant byte first.

.. list-table:: First beat (header)
   :header-rows: 1

   * - Bytes
     - ``tdata`` bits
     - Field
   * - 0 to 1
     - 15:0
     - receive flow tag
   * - 2 to 3
     - 31:16
     - length ``L`` in bytes
   * - 4 to 7
     - 63:32
     - sequence number
   * - 8
     - 66:64
     - virtual channel, bits 71:67 zero
   * - 9 to 20
     - 167:72
     - reserved, zero
   * - 21 to 22
     - 183:168
     - header check
   * - 23
     - 191:184
     - time epoch
   * - 24 to 31
     - 255:192
     - transmit timestamp

The header check is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final XOR) over bytes 0 to 20, each byte taken most significant bit
first. Epoch and timestamp are outside it, so a receiver can check the identity of a
cell before it trusts the stamp.

Payload bytes run from byte 32 to byte ``L - 5``. They are PRBS31 (x^31 + x^28 + 1)
from the seed

``s = {tag[15:0], 15'b0} ^ seq[30:0] ^ {seq[31], 30'b0}``, replaced by
``31'h7FFF_FFFF`` when it is zero.

The generator is a 31-bit register ``p``, loaded with ``s``. Each step outputs
``b = p[30] ^ p[27]`` and shifts ``p = {p[29:0], b}``. The first output bit is payload
bit 0, which is bit 0 of byte 32, and payload bit ``i`` is bit ``i mod 8`` of byte
``32 + i / 8``. The generator runs on through the trailer positions, so beat ``m`` of a
cell (``m >= 1``) carries output bits ``256 (m - 1)`` to ``256 m - 1`` in its payload
bytes.

The last four bytes (``L - 4`` to ``L - 1``) are the CRC-32 of bytes 0 to ``L - 5``,
exactly as zlib's ``crc32`` computes it, least significant byte first.

Time base
---------

The time is a 64-bit count of 2^-16 ns. The time base holds a 96-bit accumulator
``A`` whose upper 64 bits are the time ``T`` and an 8-bit epoch ``E``. In every cycle
``n``

``A(n + 1) = A(n) + INC(n) + 2^32 * STEP(n)``, ``T(n) = A(n) >> 32``,

and ``E(n + 1) = E(n) + 1`` when a step is applied in cycle ``n``. ``A(0) = 0`` and
``E(0) = 0``. ``INC`` is the 32.32 increment, 0x0002_9AAA_AAAA_AAAB after reset
(170,666.67 units, 384 MHz). ``STEP(n)`` is a signed 64-bit value in cycle ``n`` and
zero in other cycles. Arithmetic is modulo 2^96 and 2^8.

A write that commits ``INC`` (a write to ``INC_INT``) whose ``BVALID`` is first
asserted in cycle ``b`` sets ``INC(n)`` for ``n >= b + 4``. A step command with
``BVALID`` first asserted in cycle ``b`` applies ``STEP_LO`` and ``STEP_HI`` in cycle
``b + 4``, so ``T(b + 5)`` contains the step. ``S_e`` denotes the step value that
raised the epoch to ``e``.

``TIME_LO`` returns ``T`` of the cycle in which the read is accepted and latches
``T[63:32]`` and ``E`` of the same cycle into ``TIME_HI`` and ``EPOCH``.

Every port stamps and records time through its own signed 64-bit corrections. The
transmit timestamp is ``T(a) + TX_CORR`` and the receive time is ``T(n) - RX_CORR``,
modulo 2^64.

``TX_CORR_LO`` and ``TX_CORR_HI`` take effect separately. The transmit timestamp of
a first beat accepted in cycle ``a`` uses, in each half of ``TX_CORR``, the value of
the last write to that half whose ``BVALID`` was first asserted in a cycle
``b <= a - 2``. A write whose ``BVALID`` is first asserted in cycle ``a - 1`` or later
does not affect that timestamp. When both halves are written, the first with
``BVALID`` first asserted in cycle ``b1`` and the second in cycle ``b2``, a first beat
accepted in a cycle ``a`` with ``b1 + 2 <= a <= b2 + 1`` is stamped with the new value
of the half written first and the old value of the other half.

Programmed-time events
~~~~~~~~~~~~~~~~~~~~~~

Run start, run stop, profile apply and snapshot each have a 64-bit programmed time
and an arm bit in ``CONTROL``. An arming write whose ``BVALID`` is first asserted in
cycle ``b`` captures the programmed time. The event fires in the first cycle
``n >= b + 2`` with ``T(n) >= time`` (unsigned) and disarms itself. Arming an armed
event replaces its time. ``STATUS`` shows the armed bits.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect when it fires in cycle ``n``
   * - start
     - Ignored while the run is active or flushing. Otherwise credit counters are
       loaded with their initial values in cycle ``n + 1``, every enabled flow is
       placed, and the run cycle counter is 0 in cycle
       ``n0 = n + FLOWS_PER_PORT + 16``. ``RUNNING`` is set from cycle ``n + 1``.
   * - stop
     - No cell is chosen from cycle ``n + 1``. A chosen cell and the cell being sent
       finish. The wheels, queues and linked bits are then cleared
       (``FLUSHING``), which ends within ``FLOWS_PER_PORT + 1,040`` cycles, and
       ``RUNNING`` clears. Ignored while no run is active.
   * - apply
     - The active and shadow profile tables are swapped in cycle ``n``. Cells
       formed in cycles after ``n`` use the new active table. The new shadow is then
       refilled from the new active table during cycles ``n + 1`` to ``n + 64``
       (``APPLY_BUSY``). A shadow write that falls in cycle ``n`` or in the
       refill, or is issued during the refill, is performed in the new shadow
       table after the refill, so it is kept for the next apply and never
       reaches the new active table. An apply that fires while ``APPLY_BUSY``
       is set acts as any apply, and ``APPLY_BUSY`` then lasts until 64 cycles
       after it.
   * - snapshot
     - See Snapshot.

Transmit side
-------------

Flows and profiles
~~~~~~~~~~~~~~~~~~

A transmit flow has an enable, a virtual channel, a profile number, a receive flow
tag, an initial sequence number, a start offset and a 32-bit xorshift seed. A
profile (64 of them, shared by every port) has a kind, a cell length and three
16.24 fixed-point values ``A``, ``B`` and ``STEP`` (``STEP`` is signed), plus a burst
count ``N``. Lengths are clamped to 64 to 256 and rounded down to a multiple of 4.

Each flow has exactly one cell in the scheduler while the run is active. Cell ``k``
of a flow has an ideal time ``I_k`` in 48.24 fixed-point cycles, a due cycle
``D_k = ceil(I_k)``, a length ``L_k`` with ``B_k`` beats, and the gap ``G_k`` to the
next cell. ``I_0`` is the start offset, and ``I_{k+1} = I_k + G_k`` with every
fraction carried. Length and gap of a cell are fixed when the cell is formed, from
the profile table active in that cycle and the flow's profile state.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Gap ``G_k``
   * - constant rate
     - 0
     - ``A``
   * - on/off bursts
     - 1
     - ``A`` after the first ``N - 1`` cells of each burst of ``N``, then ``B``
       (``N = 0`` counts as 1). A cell whose burst position is ``N - 1`` or more
       takes ``B``, and the next cell starts a new burst at position 0
   * - linear ramp
     - 2
     - ``G_0 = A``, then ``G_{k+1} = min(G_k + STEP, B)`` for ``STEP >= 0`` and
       ``max(G_k + STEP, B)`` for a negative ``STEP``, so a ramp that starts beyond
       ``B`` goes to ``B`` at its second gap
   * - uniform random
     - 3
     - ``A + ((x_k[31:16] * B[39:24]) << 8)``, saturated at 2^40 - 1, where ``x_k``
       is the flow's xorshift state advanced once per cell (``x ^= x << 13``,
       ``x ^= x >> 17``, ``x ^= x << 5``) from its seed (a zero seed counts as 1)
   * - credit-paced
     - 4
     - none: ``I_{k+1} = P_k + B_k``, where ``P_k`` is the planned first-beat cycle
       of cell ``k``

The profile state (burst position, ramp gap, xorshift state) starts over when the
flow is placed at run start and when its entry is written, and is kept otherwise,
also while an apply gives the flow a profile of another kind. Starting over sets
the burst position to 0 and the xorshift state to the seed, and the next ramp
cell formed takes the ``A`` of the profile table active when it is formed.
A flow that returns to bursts therefore carries on from its burst position. The
xorshift state is advanced before it is used, so the first cell's gap uses the
seed advanced once. A ramp also starts over when the flow's previous cell was
formed under another kind: its first gap is then the ``A`` of the ramp profile
active in that cycle. A flow that an apply switches to a ramp therefore runs the
ramp from its ``A``, as it would at run start. Sequence numbers carry on from one run to the next. A cell
that was formed but not sent when the run stops is discarded, and its sequence
number is given back to its flow, so the next run starts with that number and the
flow table reads it as the next sequence. Writing a flow's entry sets its next
sequence to the initial sequence, and a cell of the old entry that is discarded
at stop gives nothing back.

Emission rule
~~~~~~~~~~~~~

Cycles below are run cycles, ``c = n - n0``. The constants are the choice lead
``ChoiceLead = 2``, the placement delay ``PlacementDelay = 2`` and the placement
threshold ``PlacementThreshold = 8``.

Every channel of a port has two queues, the wheel queue and the late queue.

* At run start every enabled flow is placed, in flow order, with its first cell
  in the wheel queue.
* When cell ``k`` is chosen in cycle ``c_k``, cell ``k + 1`` is formed in cycle
  ``c_k + 1`` and placed in cycle ``c_k + PlacementDelay``.
* Every placement but those of the run start (after a choice, after a drop and of
  an enabled first cell) puts the cell in the wheel queue if its due cycle is at
  least its placement cycle plus ``PlacementThreshold``, and in the holding set of
  its channel otherwise.
* The wheel queue is ordered by due cycle and then by placement order.
* In every cycle, of the cells in a channel's holding set whose due cycle is at
  most ``c + ChoiceLead``, the one with the smallest due cycle (then the earliest
  placed) moves to the tail of the late queue. One cell moves per channel and
  cycle, and a cell can move in the cycle it is placed. The late queue is first in,
  first out.

A channel offers its wheel-queue head if that head is due by ``c + ChoiceLead``, and
its late-queue head. Of two offers the smaller due cycle wins, the wheel queue on a
tie. The port holds at most one chosen cell that has not yet started. In cycle
``c`` a cell is chosen when that slot is empty or its cell presents its first beat
in cycle ``c``, the run is active and the port is not quiesced. The cell chosen is
the offer with the smallest due cycle among channels whose credit counter is above
zero, the lower channel on a tie. Choosing takes one credit of that port and
channel in cycle ``c``, except when the chosen cell is stale (see below).

A chosen cell presents its first beat in the first cycle ``s >= max(D, c + 2)`` in
which every beat of the previous cell on the port has been accepted before ``s``.
Each further beat is presented in the cycle after the previous beat is accepted.
The planned first-beat cycle ``P_k`` of a credit-paced cell is ``s`` computed as if
``tready`` were high from cycle ``c_k`` on. The slip of a cell is its first-beat accept
cycle minus its due cycle. With credit, ``tready`` high and cells whose ideal
intervals on the port do not overlap, every slip is zero and the first beat is
accepted less than one cycle after its ideal time, unless a stale cell is
dropped in place of a choice in the cycle before the one in which the cell
would be chosen (see below).

Each flow counts its cells with a nonzero slip, the sum of its slips and its largest
slip (32 bits each, saturating), read through the slip table.

A transmit flow write is performed in cycle ``w``. With ``a`` the cycle in which
its ``TBL_CMD`` write is accepted, ``w`` is the first cycle from ``a + 4`` on in
which no enable of the flow's port is pending and the port places no cell of
another flow. Every placement of this rule counts: at run start, after a choice,
after a drop and of an enabled first cell. An enable is pending from the cycle
after its write is performed up to two cycles before its first cell is placed. A
placement of the written flow itself does not delay the write.

A write to the entry of a flow whose cell is in the scheduler changes its
configuration at once, and that cell is stale from the cycle ``w`` in which the
write is performed. A later write to the same flow does not move ``w``. A stale
cell keeps its due cycle and its place in the queues of its old channel until it
is dropped. A dropped cell takes no credit, is not sent and counts in the port
counter ``TX_DROPPED``. If the flow is still enabled, its next cell is formed
from the new configuration in the cycle after the drop and placed in the cycle
after that, and its ideal time is the dropped cell's. A write performed in the
cycle of the drop is part of that configuration, so the new cell is not stale.

A stale offer on a channel with credit is chosen by due cycle and channel like
any offer and is dropped in place of the choice. A write performed in the cycle
in which a cell is chosen comes first, so that cell is dropped as well. No cell
is chosen in the cycle after either. Every other drop falls in a drop cycle, a
cycle of an active run that chooses no cell, and needs neither credit, nor an
empty slot for the chosen cell, nor a port out of quiesce. A drop cycle drops at
most one cell.

* A cycle ``c`` in which no channel whose credit counter is above zero has an
  offer, and which does not follow a choice, drops the stale offer with the smallest due cycle, the lower channel on a
  tie, among the offers made stale by a write performed in ``c - 3`` or earlier.
  When there is none, it purges the purge candidate of ``c - 1``.
* A cycle ``c`` after a cell was chosen in ``c - 1`` purges the purge candidate
  of ``c - 1``, whatever the offers of ``c``.
* No drop cycle falls in the two cycles after a drop.

A drop changes the cycle after it only by the cell it removes. The choice of
that cycle is made among the cells that remain, and the cell behind a dropped
head is offered in its place.

Every port sweeps its flows for stale cells. In every run cycle ``k`` it
classifies one flow, and the flow's cell is the port's purge candidate of ``k``
when the cell was made stale by a write performed in ``k - 1`` or earlier, its
due cycle is at most ``k``, it is in the wheel queue
or the late queue of its channel before the moves of ``k``, and the choice
or drop of ``k`` neither takes it nor makes it the head of its queue. The flow
classified in ``k`` is

* the flow of a transmit flow write performed on the port in ``k - 2``,
* otherwise the flow classified in ``k - 1``, when its cell was the candidate of
  ``k - 1`` and was not purged in ``k``,
* otherwise the next flow of the sweep, which visits the flows of the port in
  index order and moves on after each flow it gives. It gives flow 0 first to
  the classification of run cycle ``2 - FLOWS_PER_PORT - 16``, the second cycle
  after the start event.

A purged cell leaves its queue, and the cells behind it keep their order. Every
stale cell therefore leaves the scheduler whatever waits ahead of it.

Enabling a flow
that has no cell in the scheduler places a first cell with
``I_0 = w + 2 + start offset``, where ``w`` is the cycle the write is performed. It is
placed two cycles after the first cycle from ``w + 1`` on in which no cell is
chosen or dropped.
Formations after cycle ``w`` use the new entry. A cell formed in cycle ``w`` itself
was formed from the old entry, so it is dropped as well when it reaches the
choice.

While the run start places flows, flow ``f`` of a port (its index within the port)
is placed from its entry as it stands after the writes performed up to cycle
``n + 2 + f``, where ``n`` is the cycle the start fires, and it is placed in cycle
``n + 4 + f``. A write performed later acts as a write during the run. It makes
the placed cell stale, or, for a flow that was disabled when it was reached,
places a first cell with ``I_0 = w + 2 + start offset`` in run cycles. That cell is
placed in run cycle ``w + 3`` or ``-12``, whichever is later, and ``-12`` is the
cycle after the start places its last flow.

Transmit timestamp
~~~~~~~~~~~~~~~~~~

Epoch (byte 23) and timestamp (bytes 24 to 31) of a first beat are those of the
cycle in which that beat is accepted. While a first beat waits for ``tready``, these
two fields follow the time base every cycle and every other bit holds. The CRC-32
trailer covers the accepted values.

Credit manager
~~~~~~~~~~~~~~

There is one credit counter per port and channel, with a programmed initial value
``CREDIT_INIT`` of 0 to 4,095. One credit is one cell. A sideband transfer carries

.. list-table::
   :header-rows: 1

   * - ``credit_tdata_i`` bits
     - Field
   * - 2:0
     - channel
   * - 5:3
     - port (transfers for ports at or above ``NUM_PORTS`` are ignored)
   * - 7:6
     - zero
   * - 15:8
     - count, 0 to 255 (0 has no effect)

With ``C(c)`` the value used by a choice in cycle ``c``,
``C(c + 1) = C(c) - chosen(c) + returned(c - 1)``, where ``returned(c - 1)`` is the
count of a transfer in cycle ``c - 1``. If the sum exceeds ``CREDIT_INIT`` as it
stands in cycle ``c``, the counter is set to ``CREDIT_INIT`` and the sticky error
``ERR.CREDIT_OVERFLOW`` is set, also when the sum exceeds a ceiling just lowered by
a write. The port's ``CREDIT_OVERFLOW`` counter counts one for each cycle in which
any of its channels overflows. A ``CREDIT_INIT`` write whose ``BVALID`` is first
asserted in cycle ``b`` is the ceiling from cycle ``b`` on, so it first clamps
``C(b + 1)``. Counters are loaded with ``CREDIT_INIT`` at run start and
at the load step of a resynchronization, and a return that would be applied in a
load cycle is discarded. A write to ``CREDIT_INIT`` changes only the ceiling until
then.

A channel starves in a cycle when it has an offer and its counter is zero. Its timer
counts consecutive starving cycles and is cleared by any cycle that is not. When the
timer reaches a nonzero ``STARVE_TIMEOUT``, ``ERR.CREDIT_STARVED`` is set, once per
episode. The timer holds in cycle ``c + 1`` the count of the starving cycles up to
cycle ``c``. With ``e`` the cycle in which an episode has starved for ``STARVE_TIMEOUT``
consecutive cycles, ``ERR`` holds the bit from cycle ``e + 2``, so a read accepted from
cycle ``e + 1`` returns it, and ``irq_o``, with the bit unmasked, is high from cycle
``e + 3``. The load of a resynchronization ends an episode. Whether a channel
starves while a stopped run flushes is free.

Writing 1 to ``RESYNC`` of a port quiesces it. With ``BVALID`` first asserted in
cycle ``b``, no cell is chosen on that port from cycle ``b + 1``. Phase ``STOP`` lasts
from cycle ``b + 1`` up to and including the first cycle in which the port has no
chosen cell waiting and no beat left to send, so it is one cycle long on an idle
port. Phase ``DRAIN`` then lasts exactly ``DRAIN_TIME`` cycles, in which returns
still count. In the single cycle of phase ``LOAD`` every counter of the port is
loaded with its initial value and its starvation timers are cleared, and cells are
chosen again from the next cycle. A return that would be applied in the load cycle
is discarded. Cells due meanwhile wait and slip. A ``RESYNC`` write while the port
is already resynchronizing is ignored.

Receive side
------------

Verifier
~~~~~~~~

The receiver frames cells by ``tlast`` and never deasserts ``tready`` after cycle
1,024. The beats of a cell can be separated by any number of idle cycles. The
arrival cycle of a cell is the cycle of its last beat, which is the beat with
``tlast``, or the eighth beat of a cell cut off after 8 beats. After a reset the
receiver takes the first beat it accepts as the first beat of a cell, so the rest
of a cell cut short by the reset, if the fabric still sends it, is framed as a
cell of its own. Each cell that reaches a receiver falls into exactly one of these
classes, the first that applies:

#. Header error: the header check fails, or the tag is at or above
   ``NUM_PORTS * FLOWS_PER_PORT``.
#. Framing error: the length field is not a multiple of 4 in 64 to 256, the beat
   count differs from the length, ``tkeep`` differs from the cell format, or a cell
   runs past 8 beats without ``tlast`` (the rest up to ``tlast`` is discarded).
#. Classified: the cell goes to the sequence checker of its flow's bank.

Header and framing errors are counted at the arrival port in the cell's arrival
cycle and touch no flow. For a classified cell the verifier also finds:

* the CRC-32 status (a mismatch counts ``CRC_ERROR`` at the arrival port),
* the payload bit errors, the number of bits of bytes 32 to ``L - 5`` that differ
  from the PRBS31 sequence,
* the receive time ``R = T(n) - RX_CORR`` and epoch ``E(n)`` of the first-beat
  cycle ``n``,
* the epoch distance ``d = (E(n) - epoch field) mod 256``. For ``d = 0`` the latency
  is ``R - timestamp``. For ``d`` of 1 to 3 it is
  ``R - timestamp - (S_{E(n)-d+1} + ... + S_{E(n)})``, where a step not applied since
  the time base left reset counts as zero (a corrupted epoch field can name one). For
  ``d`` of 4 or more the cell is stale (``STALE_EPOCH`` at the arrival port) and has
  no latency,
* whether it is misdelivered, that is, its bank differs from the arrival port
  (``MISDELIVERED`` at the arrival port).

The latency is computed as a signed 64-bit value and clamped to 0 to 2^40 - 1. It
is valid only when the CRC is good and the cell is not stale.

Sequence checker
~~~~~~~~~~~~~~~~

Each receive flow has a 32-bit next-expected sequence ``next`` and a ``WINDOW``-bit
bitmap in which bit ``i`` stands for sequence ``next - 1 - i``. Cells of a bank are
classified in order of their arrival cycle, and cells of one arrival cycle in order
of arrival port. A cell with idle cycles between its beats can therefore be
classified after a cell of another port whose first beat came later. For an
arrival with sequence ``s``, ``d = s - next`` as a signed 32-bit value:

.. list-table::
   :header-rows: 1

   * - Condition
     - Class
     - Action
   * - ``d >= 0``
     - in order
     - bitmap shifted up by ``d + 1``, bit 0 set, ``next = s + 1``
   * - ``-WINDOW <= d < 0``, bit ``-d - 1`` clear
     - reordered
     - bit set
   * - ``-WINDOW <= d < 0``, bit ``-d - 1`` set
     - duplicate
     - none
   * - ``d < -WINDOW``
     - beyond window
     - none

An in-order arrival declares lost every zero bit shifted out of the bitmap and
every skipped sequence that never enters it, ``max(0, d + 1 - WINDOW)``. A late copy
of a cell already declared lost is therefore beyond window. Arithmetic is modulo
2^32, so wrap needs no special case. For every flow, cells sent equal in-order plus
reordered arrivals plus lost plus the zero bits still in the bitmap plus the cells
not yet arrived. This balance holds while the flow's counters are below their
saturation value and its sequence has advanced by less than 2^32 since it was
written.

The misdelivery limit is at most eight misdelivered cells in any 64 consecutive
cells received at a port. Within it, every cell is classified in the order above.
Beyond it, a record that reaches its bank too late for its turn is applied at once
and counted as ``LATE_MERGE`` with ``ERR.LATE_MERGE``, and a record that finds the
bank's misdelivery queue full is dropped and counted as ``OVERRUN`` with
``ERR.SLOW_OVERRUN``.

Statistics
~~~~~~~~~~

Every classified cell updates its flow:

.. list-table::
   :header-rows: 1

   * - Counter
     - Bits
     - Update
   * - cells
     - 48
     - every classified cell
   * - bytes
     - 48
     - length field
   * - lost
     - 32
     - as declared (saturating)
   * - duplicated, reordered, beyond window
     - 32
     - by class (saturating)
   * - misdelivered
     - 32
     - misdelivered cells (saturating)
   * - bit errors
     - 32
     - payload bit errors (saturating)
   * - latency minimum, maximum
     - 40
     - valid latencies only, minimum starts at 2^40 - 1, maximum at 0
   * - latency sum
     - 64
     - valid latencies, modulo 2^64

Each bank has a 64-bin histogram of the valid latencies of its own flows. The bin
is ``(latency - HIST_BASE) >> HIST_SHIFT`` clamped to 0 to 63, with latencies below
the base in bin 0. Bins are 32-bit saturating counters. A bank's histogram uses
``HIST_BASE`` and ``HIST_SHIFT`` of the port with the bank's number.

Port counters are 64 bits. Transmit counters count accepted first beats. Header,
framing, CRC, stale, misdelivered and received-cell counters count at the arrival
port. ``RX_CELLS`` counts every cell that reaches the receiver, header and framing
errors included. Class, overrun and late-merge counters count at the bank.

.. list-table::
   :header-rows: 1

   * - Id
     - Counter
   * - 0
     - ``TX_CELLS``
   * - 1
     - ``TX_BYTES``
   * - 2 to 5
     - ``RX_IN_ORDER``, ``RX_REORDERED``, ``RX_DUPLICATE``, ``RX_BEYOND``
   * - 6, 7
     - ``HEADER_ERROR``, ``FRAMING_ERROR``
   * - 8, 9
     - ``CRC_ERROR``, ``STALE_EPOCH``
   * - 10, 11
     - ``OVERRUN``, ``LATE_MERGE``
   * - 12
     - ``MISDELIVERED``
   * - 13
     - ``CREDIT_OVERFLOW``
   * - 14
     - ``TX_DROPPED``
   * - 15
     - ``RX_CELLS``

Live counters of a cell are visible to table reads at most 160 cycles after its
last beat.

Snapshot
~~~~~~~~

A snapshot fires in cycle ``p``. It holds every flow counter, histogram bin and
receive port counter exactly as they are once every cell whose arrival cycle is
before ``p`` has been counted and no later one. The rule is the same for the
counters at the arrival port, header and framing errors included, and for those
at the bank. The transmit cell and byte counters hold the cells whose first beat
was accepted before ``p``, and ``TX_DROPPED`` and ``CREDIT_OVERFLOW`` the drops and
overflows of the cycles before ``p``. ``SNAP_BUSY`` is set from ``p`` until the copy is
complete, at least 64 and at most 4,096 cycles later, and ``ERR.SNAP_DONE`` is
then set.

A snapshot firing while ``SNAP_BUSY`` or ``CLEAR_BUSY`` is set is refused with
``ERR.SNAP_REFUSED``. It starts no copy and does not set ``SNAP_BUSY``, not even in
``p``, and the copy or clear in progress continues.

Beyond the misdelivery limit a cell whose arrival cycle is ``p`` or later is still
never in the snapshot, but a cell of an earlier arrival cycle can be missing from
the counters of its bank. Examples are a cell applied as ``LATE_MERGE`` after its
flow has been copied and a cell whose record is dropped as ``OVERRUN`` after
``p``. Snapshot tables are read through the indirect path.

Register map
------------

Byte addresses, 32-bit registers. Reads and writes of any other address, including
the per-port blocks of ports at or above ``NUM_PORTS``, return ``SLVERR`` and have
no effect. ``wstrb`` is ignored (every write is a full word). One read and one write
can be outstanding. A write is accepted in the cycle of the later of its address
and data transfers, and a read in the cycle of its address transfer. A read returns
``STATUS``, ``TIME_LO`` and ``RUN_CYCLE_LO`` as they stand in the cycle in which it is
accepted, and every other register as it stands in the next cycle. A read and a
write accepted in the same cycle to the same register return the value before the
write. A write to a read-only register completes with ``OKAY`` and changes nothing.
Bits outside a register's listed fields read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4A54_4701
     -
   * - 0x0004
     - ``PARAMS``
     - RO
     -
     - 7:0 ``NUM_PORTS``, 23:8 ``FLOWS_PER_PORT``, 31:24 ``WINDOW``
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``RUNNING``, 2 ``FLUSHING``, 3 ``START_ARMED``,
       4 ``STOP_ARMED``, 5 ``APPLY_ARMED``, 6 ``SNAP_ARMED``, 7 ``SNAP_BUSY``,
       8 ``CLEAR_BUSY``, 9 ``TABLE_BUSY``, 10 ``APPLY_BUSY``
   * - 0x000C
     - ``CONTROL``
     - WO
     - 0
     - write 1: 0 arm start, 1 arm stop, 2 arm apply, 3 arm snapshot, 4 clear
       statistics, 5 apply step. Reads return 0
   * - 0x0010, 0x0014
     - ``START_TIME_LO``, ``_HI``
     - RW
     - 0
     - programmed start time
   * - 0x0018, 0x001C
     - ``STOP_TIME_LO``, ``_HI``
     - RW
     - 0
     - programmed stop time
   * - 0x0020, 0x0024
     - ``APPLY_TIME_LO``, ``_HI``
     - RW
     - 0
     - programmed apply time
   * - 0x0028, 0x002C
     - ``SNAP_TIME_LO``, ``_HI``
     - RW
     - 0
     - programmed snapshot time
   * - 0x0030
     - ``TIME_LO``
     - RO
     -
     - ``T[31:0]``, latches ``TIME_HI`` and ``EPOCH``
   * - 0x0034
     - ``TIME_HI``
     - RO
     - 0
     - latched ``T[63:32]``
   * - 0x0038
     - ``EPOCH``
     - RO
     - 0
     - 7:0 latched ``E``
   * - 0x003C
     - ``RUN_CYCLE_LO``
     - RO
     -
     - run cycle counter bits 31:0, latches ``RUN_CYCLE_HI``
   * - 0x0040
     - ``RUN_CYCLE_HI``
     - RO
     - 0
     - 15:0 latched bits 47:32
   * - 0x0044
     - ``INC_FRAC``
     - RW
     - 0xAAAA_AAAB
     - increment fraction, held until ``INC_INT`` is written
   * - 0x0048
     - ``INC_INT``
     - RW
     - 0x0002_9AAA
     - increment integer part, a write commits both halves
   * - 0x004C, 0x0050
     - ``STEP_LO``, ``STEP_HI``
     - RW
     - 0
     - signed step for the next step command
   * - 0x0054
     - ``ERR``
     - RW1C
     - 0
     - sticky errors, see below
   * - 0x0058
     - ``ERR_MASK``
     - RW
     - 0
     - 1 enables the bit into ``irq_o``
   * - 0x005C
     - ``IRQ_STATUS``
     - RO
     - 0
     - ``ERR & ERR_MASK``
   * - 0x0060
     - ``TBL_CMD``
     - RW
     - 0
     - 3:0 table, 8 write, 30 error (RO), 31 busy (RO). A write starts the
       operation
   * - 0x0064
     - ``TBL_INDEX``
     - RW
     - 0
     - 15:0 entry index
   * - 0x0080 to 0x00BC
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - 0
     - entry words
   * - 0x0100 + 0x40 p
     - ``TX_CORR_LO``, ``_HI`` (+0x0, +0x4)
     - RW
     - 0
     - signed transmit correction of port ``p``
   * - 0x0108 + 0x40 p
     - ``RX_CORR_LO``, ``_HI`` (+0x8, +0xC)
     - RW
     - 0
     - signed receive correction
   * - 0x0110 + 0x40 p
     - ``HIST_BASE_LO``, ``_HI`` (+0x10, +0x14)
     - RW
     - 0
     - 40-bit histogram base (bits 7:0 of ``_HI``)
   * - 0x0118 + 0x40 p
     - ``HIST_SHIFT``
     - RW
     - 0
     - 5:0 log2 bin width
   * - 0x011C + 0x40 p
     - ``DRAIN_TIME``
     - RW
     - 0
     - 15:0 resynchronization drain cycles
   * - 0x0120 + 0x40 p
     - ``RESYNC``
     - RW
     - 0
     - write 1 to bit 0 starts; read 1:0 phase (0 idle, 1 stop, 2 drain, 3 load)
   * - 0x0400 + 0x20 p + 4 ch
     - ``CREDIT_INIT``
     - RW
     - 0
     - 11:0 initial credit of port ``p``, channel ``ch``
   * - 0x0600 + 0x20 p + 4 ch
     - ``CREDIT_COUNT``
     - RO
     - 0
     - 11:0 counter value
   * - 0x0800 + 0x20 p + 4 ch
     - ``STARVE_TIMEOUT``
     - RW
     - 0
     - 23:0 starvation timeout in cycles, 0 disables

The cycle from which a write to ``RX_CORR``, ``HIST_BASE``, ``HIST_SHIFT``,
``DRAIN_TIME`` or ``STARVE_TIMEOUT`` applies is free, so software writes them while
no cell or resynchronization uses them.

.. list-table:: ``ERR`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``CREDIT_OVERFLOW``
     - a counter sum above ``CREDIT_INIT``
   * - 1
     - ``CREDIT_STARVED``
     - a starvation timeout
   * - 2
     - ``SLOW_OVERRUN``
     - a misdelivery queue overrun
   * - 3
     - ``LATE_MERGE``
     - a late merge
   * - 4
     - ``SNAP_REFUSED``
     - a snapshot firing during a copy
   * - 5
     - ``SNAP_DONE``
     - snapshot completion
   * - 6
     - ``TABLE``
     - a bad table command, index, or a command while busy, and a refused
       statistics clear
   * - 7 to 10
     - ``HEADER``, ``FRAMING``, ``CRC``, ``STALE``
     - the matching receive error at any port, at most 160 cycles after the
       cell's last beat

A bit that is set and written with 1 in the same cycle stays set. ``irq_o`` is the
registered OR of ``ERR & ERR_MASK``. An ``ERR`` or ``ERR_MASK`` write whose ``BVALID``
is first asserted in cycle ``b`` changes ``irq_o`` from cycle ``b + 1``.

Indirect tables
---------------

Software writes ``TBL_INDEX`` and, for a write, the data words, then writes
``TBL_CMD``. ``TBL_CMD.busy`` reads 1 until the owning unit has performed the
operation. A transmit flow write is performed in the cycle ``w`` given under the
emission rule. Every other operation is performed at most 256 cycles after the
``TBL_CMD`` write, except that a transmit flow read or a profile read issued while the
run start places flows can wait until 256 cycles after cycle
``n + FLOWS_PER_PORT + 4``.
A read leaves the entry in ``TBL_DATA``. The operation captures index and data
when it starts, so later writes to those registers do not affect it. A command written while busy, an unknown table or an index out of
range sets ``TBL_CMD.error`` and ``ERR.TABLE`` and does nothing. ``TBL_CMD.error``
stays set until the next accepted command. After a refused command the table and
write fields of ``TBL_CMD`` show that command, except after a command written while
busy, which leaves those of the running command. A write to a read-only table (codes 4
to 10) or to an active profile entry (index 64 to 127) completes without error
and changes nothing. Words not listed read 0.

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Index
     - Words
   * - transmit flow
     - 1
     - transmit flow
     - W0: 0 enable, 3:1 channel, 9:4 profile, 31:16 tag. W1 initial sequence.
       W2 17:0 start offset in cycles. W3 xorshift seed. Read only: W4 next
       sequence, W5 0 linked. W4 and W5 are defined only while no run is active
   * - profile
     - 2
     - 0 to 63 shadow, 64 to 127 active (read only)
     - W0: 2:0 kind, 24:16 length (reads back as written, clamped when a cell
       is formed). W1, W2 7:0 ``A``. W3, W4 7:0 ``B``. W5, W6 7:0
       ``STEP``. W7 15:0 ``N``
   * - receive flow
     - 3
     - receive flow
     - W0 ``next``. A write sets ``next`` and every bitmap bit. Read: W1 to W4
       bitmap bits 31:0 to 127:96
   * - live statistics
     - 4
     - receive flow
     - W0, W1 15:0 cells. W2, W3 15:0 bytes. W4 lost. W5 duplicated. W6
       reordered. W7 beyond window. W8 misdelivered. W9 bit errors. W10, W11 7:0
       latency minimum. W12, W13 7:0 maximum. W14, W15 sum
   * - snapshot statistics
     - 5
     - receive flow
     - as live statistics
   * - slip
     - 6
     - transmit flow
     - W0 slipped cells. W1 slip sum. W2 largest slip. W3 cells sent
   * - snapshot histogram
     - 7
     - 64 p + bin
     - W0 count
   * - live port counters
     - 8
     - 16 p + id
     - W0, W1 64-bit value
   * - live histogram
     - 9
     - 64 p + bin
     - W0 count
   * - snapshot port counters
     - 10
     - 16 p + id
     - W0, W1

After the initialization sweep every table entry is zero, except the latency
minimum (2^40 - 1) and the receive flow bitmaps (all ones). Writing a flow table entry
also sets its next sequence to the initial sequence and its slip counters to zero.
A cell of the old entry whose first beat is accepted in the cycle of the write is
counted before the counters are zeroed, and one accepted later is counted in the
zeroed counters.

Table operations meet traffic as follows. A transmit flow write takes effect in one
cycle, ahead of a choice of that flow in the same cycle, as stated under the
emission rule. A receive flow write or a live statistics read is performed in a
free slot of its bank, so a cell of that flow is either wholly before or wholly
after it. ``CONTROL`` bit 4 clears every live counter, bin and port counter bank by
bank in free slots (``CLEAR_BUSY``). A clear sets every counter to its value after
the initialization sweep (the latency minimum to 2^40 - 1) and leaves the slip
table. A clear while ``CLEAR_BUSY`` is set starts again from the first flow.
``CLEAR_BUSY`` lasts at least ``FLOWS_PER_PORT`` and at most
``16 * FLOWS_PER_PORT + 6`` cycles. A cell counted before a flow is cleared is lost
from the counters, one counted after it stays. The clear starts in the cycle in
which ``BVALID`` of its write is first asserted. If ``SNAP_BUSY`` is set in that
cycle, including the cycle in which a snapshot fires and is accepted, the clear is
refused. It then sets ``ERR.TABLE`` and changes no counter, so software clears the
statistics only after ``SNAP_BUSY`` has dropped.
