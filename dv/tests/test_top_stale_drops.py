import random

import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.cell import decode_header
from dv.model.emission import (CREDIT_RETURN_DELAY, KIND_ON_OFF, TABLE_WRITE_DELAY, FlowConfig, Profile, ceil_cycles,
                               cycles)
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32)]
TIMEOUT_S = 600

TX_DROPPED = 14
# counters of a cell are readable this long after its last beat
COUNTER_LAG = 160
# gap of a profile that sends one cell or ends a burst within the test
ONCE = cycles(60000)


class StaleDropTest(JtgTest):
    """Port 0 only. The checks are properties of the monitored cells and of the registers, and the
    reference model is not compared, so they hold whatever the cycle of each drop."""

    CYCLE_LIMIT = 20_000

    async def program(self, profiles, flows, credits):
        await self.wait_init()
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()
        await self.setup_flows(flows, credit=0)
        for channel, value in credits.items():
            await self.set_credit(0, channel, value)

    def cells(self, tag):
        """(seq, channel, first-beat accept run cycle) of every cell of the tag sent on port 0."""
        found = []
        for record in self.bench.tx.cells[0]:
            header = decode_header(record["data"])
            if header.tag == tag:
                found.append((header.seq, header.channel, record["first"] - self.n0))
        return found

    async def dropped(self):
        words = await self.regs.table_read("PORT_LIVE", TX_DROPPED, 2)
        return words[0] | (words[1] << 32)

    async def write_accepted_in(self, flow, config, run_cycle):
        """A flow entry write whose TBL_CMD write is aimed at run cycle run_cycle. Returns the run cycles of its
        acceptance and of the first read that found TBL_CMD idle."""
        at = self.n0 + run_cycle + TABLE_WRITE_DELAY - self.command_lead()
        _, accepted, idle = await self.timed_flow_write(flow, config, at=at)
        accepted -= self.n0
        self.scoreboard.expect(accepted == run_cycle, f"flow {flow}: TBL_CMD write accepted in run cycle {accepted},"
                                                      f" {run_cycle} wanted")
        return accepted, idle - self.n0

    def expect_sent(self, flow, wanted):
        """The cells of a flow, as (seq, channel, first-beat accept run cycle), are exactly wanted."""
        sent = self.cells(flow)
        self.scoreboard.expect(sent == wanted, f"flow {flow} sent (seq, channel, accept) {sent}, {wanted} wanted")
        return sent


class MovedBehindWaitingCells(StaleDropTest):
    """Flows wait on channel 2, which has no credit. Flow 56 waits there behind them and is moved by an
    entry write to channel 5, with credit. Its stale cell must leave without a credit, and the flow must
    then send from the new entry at the ideal times of the old cell onwards, 10 cycles apart."""

    SEED = 43
    GAP = 10
    STARVED = 2
    MOVED_TO = 5
    MOVED = 56
    # (flow, start offset) of the cells ahead of flow 56
    AHEAD = [(4, 0)]
    MOVED_OFFSET = 20
    # flows enabled during the run instead, so their first cells go to the late queue
    ENABLE_IN_RUN = False
    WRITE_AT = 102
    # first cell on channel 5 at most this long after the write, or after the old due if later
    FIRST_BOUND = 40
    WATCH = 400
    LEAST = 35

    def entry(self, flow, channel, offset=0, seed=0):
        return FlowConfig(enable=True, tag=flow, channel=channel, profile=0, start_offset=offset, seed=seed)

    async def scenario(self):
        board = self.scoreboard
        flows = {}
        if not self.ENABLE_IN_RUN:
            for flow, offset in self.AHEAD + [(self.MOVED, self.MOVED_OFFSET)]:
                flows[flow] = self.entry(flow, self.STARVED, offset)
        await self.program([Profile(length=64, a=cycles(self.GAP))], flows, {self.STARVED: 0, self.MOVED_TO: 100})
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0)

        # first cells of enables are due 2 cycles after the write, inside the placement threshold
        ideal = (self.MOVED_OFFSET, self.MOVED_OFFSET)
        if self.ENABLE_IN_RUN:
            for flow, _ in self.AHEAD:
                await self.timed_flow_write(flow, self.entry(flow, self.STARVED))
            _, accepted, idle = await self.timed_flow_write(self.MOVED, self.entry(self.MOVED, self.STARVED))
            ideal = (accepted + TABLE_WRITE_DELAY + 2 - n0, idle + 2 - n0)

        moved = self.entry(self.MOVED, self.MOVED_TO, seed=1)
        board.expect(moved.to_words()[:4] == [0x0038_000B, 0, 0, 1], f"new entry {moved.to_words()[:4]}")
        at = None if self.ENABLE_IN_RUN else n0 + self.WRITE_AT - self.command_lead()
        _, accepted, idle = await self.timed_flow_write(self.MOVED, moved, at=at)
        # performed no earlier than 4 cycles after its TBL_CMD write is accepted
        write = accepted + TABLE_WRITE_DELAY - n0
        due_by = max(write, ideal[1])
        if ideal[1] < write:
            await self.bench.wait_cycle(n0 + write + self.WATCH + 10)
        else:
            await self.bench.wait_cycle(n0 + due_by + self.FIRST_BOUND + self.WATCH + 10)
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()

        sent = self.cells(self.MOVED)
        first = sent[0][2] if sent else None
        board.notes.append(f"write of flow {self.MOVED} accepted in run cycle {accepted - n0}, TBL_CMD idle in"
                           f" {idle - n0}, old ideal time {ideal}, first cell (seq, channel, accept) {sent[:1]},"
                           f" {len(sent)} cells, TX_DROPPED {dropped}")
        board.expect(dropped == 1, f"TX_DROPPED of port 0 is {dropped}, the one stale cell of flow {self.MOVED}"
                                   f" wanted")
        board.expect(all(channel == self.MOVED_TO for _, channel, _ in sent),
                     f"flow {self.MOVED} sent on channels {sorted({cell[1] for cell in sent})}")
        seqs = [seq for seq, _, _ in sent]
        board.expect(seqs == list(range(len(seqs))), f"flow {self.MOVED} sent sequences {seqs[:6]}..., from the new"
                                                     f" entry's 0 wanted")
        for flow, _ in self.AHEAD:
            board.expect(not self.cells(flow), f"flow {flow} sent {len(self.cells(flow))} cells without credit")

        # the replacement keeps the stale cell's ideal time, so nothing goes before it
        board.expect(first is None or first >= ideal[0], f"flow {self.MOVED}: first cell in run cycle {first},"
                                                         f" before its ideal time {ideal[0]}")
        board.expect(first is not None and first <= due_by + self.FIRST_BOUND,
                     f"flow {self.MOVED}: first cell on channel {self.MOVED_TO} in run cycle {first}, write from"
                     f" {write}, wanted by {due_by + self.FIRST_BOUND}")
        start = write if ideal[1] < write else (first if first is not None else due_by + self.FIRST_BOUND)
        end = start + self.WATCH
        watched = [cell for cell in sent if start < cell[2] <= end]
        board.notes.append(f"flow {self.MOVED}: {len(watched)} cells in run cycles {start} to {end}")
        board.expect(len(watched) >= self.LEAST, f"flow {self.MOVED}: {len(watched)} cells in run cycles {start}"
                                                 f" to {end}, at least {self.LEAST} wanted")

        # cells catch up at one in 2 cycles, so by the end the count is that of the ideal times within one
        by_end = len([cell for cell in sent if cell[2] <= end])
        low = (end - ideal[1]) // self.GAP + 1
        high = (end - ideal[0]) // self.GAP + 1
        board.expect(low - 1 <= by_end <= high + 1, f"flow {self.MOVED}: {by_end} cells by run cycle {end},"
                                                    f" {low} to {high} ideal times")


@pyuvm.test()
class MovedSecondInWheelQueue(MovedBehindWaitingCells):
    """The stale cell is the second of channel 2's wheel queue, behind flow 4's cell."""


@pyuvm.test()
class MovedDeepInWheelQueue(MovedBehindWaitingCells):
    """The stale cell is the fourth of channel 2's wheel queue."""

    SEED = 47
    AHEAD = [(4, 0), (9, 5), (17, 10)]


@pyuvm.test()
class MovedInLateQueue(MovedBehindWaitingCells):
    """Flows 4, 9, 17 and then 56 are enabled on channel 2 during the run with start offset 0.

    Each first cell is placed 3 or 4 cycles after its write, due 2 cycles after it, so it goes to the
    holding set and at once to the late queue, in the order of the writes, and none leaves for want of
    credit. Flow 56's cell is the fourth of the late queue when it is made stale.
    """

    SEED = 53
    AHEAD = [(4, 0), (9, 0), (17, 0)]
    ENABLE_IN_RUN = True


@pyuvm.test()
class MovedBeforeItsDue(MovedBehindWaitingCells):
    """Flow 56's cell is due in run cycle 3000 and is made stale in the wheel about 2900 cycles before it
    reaches the choice, behind flow 4's cell.

    The bound of 1,200 cycles after the old due is a loose one. Over it the flow falls 120 cells
    behind, which it makes up at one cell in 2 cycles well inside the watch.
    """

    SEED = 59
    MOVED_OFFSET = 3000
    WRITE_AT = 100
    FIRST_BOUND = 1200


class RewritesBesideACreditedFlow(StaleDropTest):
    """Flows whose cells wait on channels without credit are rewritten again and again, so each write
    leaves a stale cell that is dropped without a credit. Flow 37 is alone on channel 5 with credit and
    a gap of 20.5 cycles, and every one of its first beats must be accepted 0 to 1 cycle after its ideal
    time 3 + 20.5 k, so its slip counters stay zero."""

    SEED = 61
    CREDITED = 37
    CREDITED_CHANNEL = 5
    # ideal times in half cycles
    OFFSET_HALVES = 6
    GAP_HALVES = 41
    # (flow, channel) of the rewritten flows
    REWRITTEN = [(12, 2)]
    WRITES = 130
    SPACING = 40

    def entry(self, flow, channel, seed):
        return FlowConfig(enable=True, tag=flow, channel=channel, profile=0, seed=seed)

    async def scenario(self):
        board = self.scoreboard
        profiles = [Profile(length=64, a=cycles(10)), Profile(length=64, a=cycles(self.GAP_HALVES / 2))]
        flows = {flow: self.entry(flow, channel, 1) for flow, channel in self.REWRITTEN}
        flows[self.CREDITED] = FlowConfig(enable=True, tag=self.CREDITED, channel=self.CREDITED_CHANNEL, profile=1,
                                          start_offset=self.OFFSET_HALVES // 2)
        credits = {channel: 0 for _, channel in self.REWRITTEN}
        credits[self.CREDITED_CHANNEL] = 4000
        await self.program(profiles, flows, credits)
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + 10)

        spacing = random.Random(self.SEED)
        written = [None] * 4
        writes = []
        for number in range(self.WRITES):
            flow, channel = self.REWRITTEN[number % len(self.REWRITTEN)]
            await self.bench.wait_cycles(spacing.randint(0, self.SPACING))
            _, accepted, idle = await self.timed_flow_write(flow, self.entry(flow, channel, number + 2),
                                                            written=written)
            writes.append((flow, accepted, idle))
        end = self.cycle - n0
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()
        slip = await self.regs.table_read("SLIP", self.CREDITED, 4)

        # a drop comes within a few cycles of w + 3, so a write performed 8 or more cycles after the
        # one before it finds the replacement of the last drop formed and makes it stale
        closest = {}
        for flow, _, _ in writes:
            own = [(accepted, idle) for other, accepted, idle in writes if other == flow]
            closest[flow] = min(later[0] + TABLE_WRITE_DELAY - earlier[1] for earlier, later in zip(own, own[1:]))
        board.notes.append(f"{len(writes)} writes in run cycles {writes[0][1] - n0} to {end}, closest of one flow"
                           f" {closest} cycles apart, TX_DROPPED {dropped}, slip table of flow {self.CREDITED}"
                           f" {slip}")
        board.expect(min(closest.values()) >= 8, f"writes of one flow only {closest} cycles apart")
        board.expect(dropped == len(writes), f"TX_DROPPED of port 0 is {dropped}, one drop for each of the"
                                             f" {len(writes)} writes wanted")
        for flow, _ in self.REWRITTEN:
            board.expect(not self.cells(flow), f"flow {flow} sent {len(self.cells(flow))} cells without credit")

        sent = [cell for cell in self.cells(self.CREDITED) if cell[2] <= end]
        seqs = [seq for seq, _, _ in sent]
        board.expect(seqs == list(range(len(seqs))), f"flow {self.CREDITED} sent sequences {seqs[:6]}...")
        late = []
        for seq, _, accept in sent:
            # accept minus ideal time, in half cycles
            lag = 2 * accept - self.OFFSET_HALVES - self.GAP_HALVES * seq
            if not 0 <= lag <= 2:
                late.append((seq, accept, lag / 2))
        board.notes.append(f"flow {self.CREDITED}: {len(sent)} cells by run cycle {end}, {len(late)} not 0 to 1"
                           f" cycle after the ideal time, first (seq, accept, lag) {late[:4]}")
        board.expect(not late, f"flow {self.CREDITED}: {len(late)} of {len(sent)} first beats not accepted 0 to 1"
                               f" cycle after the ideal time, first (seq, accept run cycle, lag) {late[:4]}")
        board.expect(slip[:3] == [0, 0, 0], f"flow {self.CREDITED}: slip table (slipped cells, sum, largest, sent)"
                                            f" {slip}, no slip wanted")
        ideal = (2 * end - self.OFFSET_HALVES) // self.GAP_HALVES + 1
        board.expect(abs(len(sent) - ideal) <= 1, f"flow {self.CREDITED}: {len(sent)} cells by run cycle {end},"
                                                  f" {ideal} ideal times")


@pyuvm.test()
class DropsBesideACreditedFlow(RewritesBesideACreditedFlow):
    """Flow 12 on channel 2 is rewritten 130 times."""


@pyuvm.test()
class DropsOfTwoFlowsBesideACreditedFlow(RewritesBesideACreditedFlow):
    """Flows 12 on channel 2 and 20 on channel 3 are rewritten in turn, 65 times each."""

    SEED = 67
    REWRITTEN = [(12, 2), (20, 3)]


@pyuvm.test()
class HeadDropBeforeACreditReturn(StaleDropTest):
    """Channel 2 has no credit while flow A's cell, due in d, and flow B's cell, due in d + 2, head its
    wheel queue, and one credit returned in d - 2 counts from d. A is disabled by a write performed in w,
    so its cell is dropped without a credit. The ideal times are d - 0.9 for A and d + 1.5 for B, so the
    64-byte cells do not overlap, and B's first beat must be accepted 0 to 1 cycle after its ideal time
    with no slip.

    Each pair sends a first cell with the two credits loaded or returned for it, which puts the fraction
    of its gap into the ideal time of its second cell. Episodes 200 cycles apart aim w at d - 6, d - 5
    and d - 4, and the last of these must be met.
    """

    FABRIC = FabricSettings(withhold=1.0)
    SEED = 71
    CHANNEL = 2
    SWEEP = (-6, -5, -4)
    MET = -4
    FIRST = 200
    PERIOD = 200
    # run cycles from t: first cells, d, and the return that lets the next first cells go
    A_START = -3
    B_START = 0
    DUE = 29
    REFILL = -40
    A_GAP = 31.1
    # B's ideal time d + 1.5 in half cycles from t
    B_GAP_HALVES = 61
    ONCE = cycles(60000)

    def pair(self, number):
        return 8 + 2 * number, 9 + 2 * number

    async def scenario(self):
        board = self.scoreboard
        channel = self.CHANNEL
        profiles = [Profile(kind=KIND_ON_OFF, length=64, a=cycles(self.A_GAP), b=self.ONCE, burst=2),
                    Profile(kind=KIND_ON_OFF, length=64, a=cycles(self.B_GAP_HALVES / 2), b=self.ONCE, burst=2)]
        flows = {}
        starts = [self.FIRST + number * self.PERIOD for number in range(len(self.SWEEP))]
        for number, t in enumerate(starts):
            first, second = self.pair(number)
            flows[first] = FlowConfig(enable=True, tag=first, channel=channel, profile=0, start_offset=t + self.A_START)
            flows[second] = FlowConfig(enable=True, tag=second, channel=channel, profile=1,
                                       start_offset=t + self.B_START)
        await self.program(profiles, flows, {channel: 2})
        n0 = await self.start_run()

        # the load gives the first pair its two credits
        for number, t in enumerate(starts):
            if number:
                self.bench.credit.add(n0 + t + self.REFILL, 0, channel, 2)
            self.bench.credit.add(n0 + t + self.DUE - CREDIT_RETURN_DELAY, 0, channel, 1)

        writes = []
        for number, (t, aim) in enumerate(zip(starts, self.SWEEP)):
            first, _ = self.pair(number)
            disabled = FlowConfig(enable=False, tag=first, channel=channel)
            at = n0 + t + self.DUE + aim - self.command_lead()
            _, accepted, idle = await self.timed_flow_write(first, disabled, at=at)
            writes.append((accepted + TABLE_WRITE_DELAY - n0, idle - n0))
        await self.bench.wait_cycle(n0 + starts[-1] + self.PERIOD)
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()
        slips = [await self.regs.table_read("SLIP", self.pair(number)[1], 4) for number in range(len(starts))]

        returns = [cycle - n0 for cycle, port, where, count in self.bench.credit.transfers
                   if port == 0 and where == channel and count == 1]
        offsets = []
        for number, t in enumerate(starts):
            first, second = self.pair(number)
            due = t + self.DUE
            write, idle = writes[number]
            offsets.append(write - due)
            where = f"episode {number} (d {due}, w - d {write - due}, aimed {self.SWEEP[number]})"
            board.expect(write <= idle, f"{where}: write performed from {write}, TBL_CMD idle in {idle}")
            board.expect(due - CREDIT_RETURN_DELAY in returns,
                         f"{where}: no return transferred in {due - CREDIT_RETURN_DELAY}, returns in {returns}")
            board.expect([cell[0] for cell in self.cells(first)] == [0],
                         f"{where}: flow {first} sent {self.cells(first)}, only its first cell wanted")

            sent = self.cells(second)
            board.expect([cell[:2] for cell in sent] == [(0, channel), (1, channel)],
                         f"{where}: flow {second} sent (seq, channel, accept) {sent}, two cells on channel {channel}"
                         f" wanted")
            accept = sent[1][2] if len(sent) > 1 else None
            lag = None if accept is None else (2 * (accept - t) - self.B_GAP_HALVES) / 2
            board.notes.append(f"{where}: flow {second} second cell accepted in {accept}, {lag} cycles after its"
                               f" ideal time, slip table {slips[number]}")
            board.expect(lag is not None and 0 <= lag <= 1,
                         f"{where}: flow {second} first beat accepted in {accept}, {lag} cycles after its ideal time"
                         f" {t + self.B_GAP_HALVES / 2}, 0 to 1 wanted")
            board.expect(slips[number][:3] == [0, 0, 0],
                         f"{where}: flow {second} slip table (slipped cells, sum, largest, sent) {slips[number]},"
                         f" no slip wanted")
        board.expect(self.MET in offsets, f"writes performed {offsets} cycles from d, {self.MET} not met")
        board.expect(dropped == len(starts), f"TX_DROPPED of port 0 is {dropped}, one drop for each of the"
                                             f" {len(starts)} disabled flows wanted")


class PurgeAfterSlotCollision(StaleDropTest):
    """Flows on channels 1, 3 and 5, each with credit, are due in one slot, and the fabric returns a credit
    for every cell. A write performed 2 cycles before the slot disables one flow of channel 5, and the
    stale cell is purged in the cycle after the second choice of the slot. Cells with credit go in the
    cycles the collision gives, and those it does not hold back go with no slip."""

    SEED = 73
    SLOT = 300
    CHANNELS = (1, 3, 5)
    # (flow, channel, profile, start offset)
    FLOWS = []
    STALE = None
    WRITE_ACCEPTED = 294
    # flow: (seq, channel, first-beat accept run cycle) of every cell sent
    WANT = {}
    NO_SLIP = ()
    PROFILES = [Profile(length=64, a=ONCE)]

    async def scenario(self):
        board = self.scoreboard
        flows = {flow: FlowConfig(enable=True, tag=flow, channel=channel, profile=profile, start_offset=offset)
                 for flow, channel, profile, offset in self.FLOWS}
        await self.program(self.PROFILES, flows, {channel: 100 for channel in self.CHANNELS})
        n0 = await self.start_run()
        await self.bench.wait_cycle(n0 + self.WRITE_ACCEPTED - 60)

        stale = flows[self.STALE]
        disabled = FlowConfig(enable=False, tag=stale.tag, channel=stale.channel, profile=stale.profile, seed=1)
        accepted, idle = await self.write_accepted_in(self.STALE, disabled, self.WRITE_ACCEPTED)
        await self.bench.wait_cycle(n0 + self.SLOT + 200)
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()
        slips = {flow: await self.regs.table_read("SLIP", flow, 4) for flow in self.NO_SLIP}

        write = accepted + TABLE_WRITE_DELAY
        board.notes.append(f"write of flow {self.STALE} (W0 {disabled.to_words()[0]:#010x}) accepted in run cycle"
                           f" {accepted}, TBL_CMD idle in {idle}, cells {[self.cells(flow) for flow in flows]},"
                           f" TX_DROPPED {dropped}, slip tables {slips}")
        board.expect(write <= idle, f"write performed from {write}, TBL_CMD idle in {idle}")
        for flow, wanted in self.WANT.items():
            self.expect_sent(flow, wanted)
        for flow, slip in slips.items():
            board.expect(slip[:3] == [0, 0, 0], f"flow {flow}: slip table (slipped cells, sum, largest, sent) {slip},"
                                                f" no slip wanted")
        board.expect(dropped == 1, f"TX_DROPPED of port 0 is {dropped}, the one stale cell of flow {self.STALE}"
                                   f" wanted")


@pyuvm.test()
class PurgedHeadAfterCollision(PurgeAfterSlotCollision):
    """Flows 0, 1 and 2 are due in run cycle 300 on channels 1, 3 and 5. Flow 3 sends a burst of two on
    channel 5, its first cell in 200 and its second (ideal time 303.5, due 304) behind flow 2's cell in
    channel 5's wheel queue. A write performed in 298 disables flow 2, so its cell is the purge candidate
    of 300, in which flow 1's cell is chosen, and it is purged from the head of the wheel queue in 301.

    Flow 0 must go in 300 and flow 1 in 302. Flow 2's stale cell is never sent and is counted in
    TX_DROPPED. Flow 3's second cell has credit and no slot collision, so it is chosen in 302, the cycle
    after the purge, and its first beat is accepted in 304 with no slip.
    """

    FLOWS = [(0, 1, 0, 300), (1, 3, 0, 300), (2, 5, 0, 300), (3, 5, 1, 200)]
    PROFILES = [Profile(length=64, a=ONCE), Profile(kind=KIND_ON_OFF, length=64, a=cycles(103.5), b=ONCE, burst=2)]
    STALE = 2
    WANT = {0: [(0, 1, 300)], 1: [(0, 3, 302)], 2: [], 3: [(0, 5, 200), (1, 5, 304)]}
    NO_SLIP = (3,)


@pyuvm.test()
class PurgedSecondBeforeHeadChoice(PurgeAfterSlotCollision):
    """Flows 0 and 1 on channels 1 and 3 and flows 2 and 3 on channel 5 are due in run cycle 300, and
    flows 4 and 5 on channel 5 in 306 and 308, so channel 5's wheel queue holds four cells. A write
    performed in 298 disables flow 3, so its cell, the second of that queue, is the purge candidate of
    300, in which flow 1's cell is chosen, and it is purged in 301. The head, flow 2's cell, is then
    chosen in 302, the cycle after the purge.

    Flows 0, 1 and 2 must go in 300, 302 and 304, the cycles the slot collision gives, and flows 4 and 5
    at their ideal times 306 and 308 with no slip. Flow 3's stale cell is never sent and is counted in
    TX_DROPPED.

    A purge candidate is due, and the queue is ordered by due cycle, so the head of a queue whose second
    cell is purged is always past due when it is chosen. A slot collision holds it back here.
    """

    SEED = 83
    FLOWS = [(0, 1, 0, 300), (1, 3, 0, 300), (2, 5, 0, 300), (3, 5, 0, 300), (4, 5, 0, 306), (5, 5, 0, 308)]
    STALE = 3
    WANT = {0: [(0, 1, 300)], 1: [(0, 3, 302)], 2: [(0, 5, 304)], 3: [], 4: [(0, 5, 306)], 5: [(0, 5, 308)]}
    NO_SLIP = (4, 5)


class HeldCellsBeforeACreditReturn(StaleDropTest):
    """Channel 2 has two credits, which the first cells of flow 8, due in t - 2, and flow 9, due in t,
    take. The second cells of both are due within the placement threshold, so they go to the holding set
    and then to the late queue, where they wait for credit. A write performed in w disables flow 8, and its
    stale second cell is dropped in the drop cycle d - 1 without a credit. One credit returned in d - 2
    counts from d, so flow 9's second cell must be chosen in d and its first beat accepted in d + 2. The
    run cycle t is 200."""

    FABRIC = FabricSettings(withhold=1.0)
    CHANNEL = 2
    DROPPED = 8
    CREDITED = 9
    T = 200
    # from t: second cells' ideal times, d, and w
    DROPPED_IDEAL = 0.0
    CREDITED_IDEAL = 0.0
    DUE = 0
    WRITE = 0

    async def scenario(self):
        board = self.scoreboard
        channel, t = self.CHANNEL, self.T
        dropped_start = t - 2
        profiles = [Profile(kind=KIND_ON_OFF, length=64, a=cycles(t + self.DROPPED_IDEAL - dropped_start), b=ONCE,
                            burst=2),
                    Profile(kind=KIND_ON_OFF, length=64, a=cycles(self.CREDITED_IDEAL), b=ONCE, burst=2)]
        flows = {self.DROPPED: FlowConfig(enable=True, tag=self.DROPPED, channel=channel, start_offset=dropped_start),
                 self.CREDITED: FlowConfig(enable=True, tag=self.CREDITED, channel=channel, profile=1, start_offset=t)}
        await self.program(profiles, flows, {channel: 2})
        n0 = await self.start_run()
        due = t + self.DUE
        self.bench.credit.add(n0 + due - CREDIT_RETURN_DELAY, 0, channel, 1)
        await self.bench.wait_cycle(n0 + t - 60)

        disabled = FlowConfig(enable=False, tag=self.DROPPED, channel=channel, seed=1)
        accepted, idle = await self.write_accepted_in(self.DROPPED, disabled, t + self.WRITE - TABLE_WRITE_DELAY)
        await self.bench.wait_cycle(n0 + t + 200)
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()
        slip = await self.regs.table_read("SLIP", self.CREDITED, 4)

        returns = [cycle - n0 for cycle, port, where, _ in self.bench.credit.transfers
                   if port == 0 and where == channel]
        write = accepted + TABLE_WRITE_DELAY
        ideal = t + self.CREDITED_IDEAL
        accept = due + 2
        lost = accept - ceil_cycles(cycles(ideal))
        board.notes.append(f"d {due}, write of flow {self.DROPPED} accepted in run cycle {accepted}, TBL_CMD idle in"
                           f" {idle}, returns in {returns}, flow {self.DROPPED} sent {self.cells(self.DROPPED)},"
                           f" flow {self.CREDITED} sent {self.cells(self.CREDITED)}, slip table {slip},"
                           f" TX_DROPPED {dropped}")
        board.expect(write <= idle, f"write performed from {write}, TBL_CMD idle in {idle}")
        board.expect(returns == [due - CREDIT_RETURN_DELAY], f"returns transferred in {returns},"
                                                             f" {due - CREDIT_RETURN_DELAY} only wanted")
        self.expect_sent(self.DROPPED, [(0, channel, dropped_start)])
        self.expect_sent(self.CREDITED, [(0, channel, t), (1, channel, accept)])
        board.expect(slip == [int(lost > 0), lost, lost, 2], f"flow {self.CREDITED}: slip table (slipped cells, sum,"
                                                             f" largest, sent) {slip}, {[int(lost > 0), lost, lost, 2]}"
                                                             f" wanted")
        board.expect(dropped == 1, f"TX_DROPPED of port 0 is {dropped}, the one stale cell of flow {self.DROPPED}"
                                   f" wanted")


@pyuvm.test()
class DropOfLateHeadBeforeACreditReturn(HeldCellsBeforeACreditReturn):
    """Flow 8's second cell, due in t + 4, joins the late queue in t + 2, and flow 9's, ideal time t + 7,
    joins behind it in t + 5. The write is performed in t + 2, so flow 8's stale cell, the late queue's
    head, is dropped in t + 5 = d - 1 while flow 9's cell is the late queue's second. Flow 9's cell must
    be chosen in d = t + 6 and accepted in t + 8, 1 cycle after its ideal time.

    Its slip of 1 comes from the late credit. A cell that is in the late queue in d - 1 is due by d + 1,
    and with credit from d it cannot be accepted before d + 2.
    """

    SEED = 97
    DROPPED_IDEAL = 3.5
    CREDITED_IDEAL = 7.0
    DUE = 6
    WRITE = 2


@pyuvm.test()
class DropOfMovingCellBeforeACreditReturn(HeldCellsBeforeACreditReturn):
    """Flow 8's second cell, due in t + 5, and flow 9's, ideal time t + 5.5, wait in the holding set while
    the late queue is empty. The write is performed in t - 1. Flow 8's stale cell joins the late queue in
    t + 3 = d - 1 and is dropped in that cycle. Flow 9's cell joins in d = t + 4, with credit from d, and
    must be chosen there, so its first beat is accepted in t + 6 with no slip.
    """

    SEED = 101
    DROPPED_IDEAL = 4.5
    CREDITED_IDEAL = 5.5
    DUE = 4
    WRITE = -1


# a failed assertion of the design stops the simulator, and every later test of the module then fails
# without running, so the cases that can meet one come last
@pyuvm.test()
class HeadPurgeAfterLatePop(StaleDropTest):
    """Flows 0 to 3 send bursts of eight cells one cycle apart on channel 0, from run cycles 100 to 103,
    and flows 4 to 6 single cells due in 110 to 112. Channel 0 has credit throughout, and the fabric
    returns a credit for every cell. From about run cycle 106 the bursts keep three or four cells in the
    late queue, and flow 4's cell heads the wheel queue behind them. A write performed in 139 disables flow
    4. Flow 3's cell is chosen from the late queue in 142, and in 143, the cycle after that choice, flow
    4's stale cell is purged from the head of the wheel queue.

    No assertion may fire. Every other cell is sent exactly once and, since all are late, back to back
    from run cycle 100, in the order that the emission rule gives here: by due cycle, and within a due
    cycle the higher flow first. Flow 4's stale cell is never sent and is counted in TX_DROPPED.
    """

    SEED = 79
    CHANNEL = 0
    BURSTS = 4
    BURST = 8
    FIRST = 100
    SINGLES = (4, 5, 6)
    SINGLE_FIRST = 110
    STALE = 4
    WRITE_ACCEPTED = 134

    async def scenario(self):
        board = self.scoreboard
        channel = self.CHANNEL
        profiles = [Profile(kind=KIND_ON_OFF, length=64, a=cycles(1), b=ONCE, burst=self.BURST),
                    Profile(length=64, a=ONCE)]
        flows = {flow: FlowConfig(enable=True, tag=flow, channel=channel, start_offset=self.FIRST + flow)
                 for flow in range(self.BURSTS)}
        for flow in self.SINGLES:
            flows[flow] = FlowConfig(enable=True, tag=flow, channel=channel, profile=1,
                                     start_offset=self.SINGLE_FIRST + flow - 4)
        await self.program(profiles, flows, {channel: 4000})
        n0 = await self.start_run()
        # a failed assertion of the design ends the simulation, so the time of run cycle 0 is logged at once
        await self.bench.wait_cycle(n0)
        self.logger.info(f"run cycle 0 is cycle {n0}")
        await self.bench.wait_cycle(n0 + self.WRITE_ACCEPTED - 60)

        disabled = FlowConfig(enable=False, tag=self.STALE, channel=channel, profile=1, seed=1)
        accepted, idle = await self.write_accepted_in(self.STALE, disabled, self.WRITE_ACCEPTED)
        await self.bench.wait_cycle(n0 + 400)
        await self.bench.wait_cycles(COUNTER_LAG)
        dropped = await self.dropped()

        wanted = [(flow, seq, self.FIRST + flow + seq) for flow in range(self.BURSTS) for seq in range(self.BURST)]
        wanted += [(flow, 0, flows[flow].start_offset) for flow in self.SINGLES if flow != self.STALE]
        wanted.sort(key=lambda cell: (cell[2], -cell[0]))
        wanted = [(flow, seq, self.FIRST + 2 * number) for number, (flow, seq, _) in enumerate(wanted)]
        sent = []
        for record in self.bench.tx.cells[0]:
            header = decode_header(record["data"])
            sent.append((header.tag, header.seq, record["first"] - n0))
        apart = [(later[2] - earlier[2], later[:2]) for earlier, later in zip(sent, sent[1:])
                 if later[2] - earlier[2] != 2]
        board.notes.append(f"write of flow {self.STALE} (W0 {disabled.to_words()[0]:#010x}) accepted in run cycle"
                           f" {accepted}, TBL_CMD idle in {idle}, {len(sent)} cells from {sent[:1]} to {sent[-1:]},"
                           f" gaps other than 2 {apart}, TX_DROPPED {dropped}")
        board.expect(accepted + TABLE_WRITE_DELAY <= idle, f"write performed from {accepted + TABLE_WRITE_DELAY},"
                                                           f" TBL_CMD idle in {idle}")
        board.expect(not apart, f"first beats not back to back, (distance, (flow, seq)) {apart[:4]}")
        first = next((number for number, (got, want) in enumerate(zip(sent, wanted)) if got != want),
                     min(len(sent), len(wanted)))
        board.expect(sent == wanted, f"port 0 sent {len(sent)} cells, {len(wanted)} wanted, first difference (flow,"
                                     f" seq, accept) {sent[first:first + 3]}, {wanted[first:first + 3]} wanted")
        board.expect(not self.cells(self.STALE), f"flow {self.STALE} sent {self.cells(self.STALE)}")
        board.expect(dropped == 1, f"TX_DROPPED of port 0 is {dropped}, the one stale cell of flow {self.STALE}"
                                   f" wanted")


@pyuvm.test()
class HeadPurgeAfterLatePopWheelOne(HeadPurgeAfterLatePop):
    """Flow 4 is the only single cell, so its stale cell is alone in channel 0's wheel queue when it is
    purged in 143."""

    SEED = 89
    SINGLES = (4,)
