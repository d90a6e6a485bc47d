"""Model of the emission rule and the bench shared by the scheduler tests."""

import collections
import heapq

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CLOCK_PS = 2604
CHANNELS = 8
FRAC_BITS = 24
ONE = 1 << FRAC_BITS
CHOICE_LEAD = 2
PLACEMENT_DELAY = 2
PLACEMENT_THRESHOLD = 8
STALE_LEAD = 3
START_EXTRA = 16
GAP_MAX = (1 << 40) - 1
MASK32 = (1 << 32) - 1
CYCLE_BITS = 48
SKIP_MARGIN = 8
NO_SKIP = bool(__import__("os").environ.get("SCHED_NO_SKIP"))
# whether a drop in place of a choice holds off the drops of the next two cycles
IN_PLACE_SPACING = not __import__("os").environ.get("SCHED_IN_PLACE_FREE")

TABLE_FLOW, TABLE_PROFILE, TABLE_SLIP = 1, 2, 6
CONSTANT, ON_OFF, RAMP, RANDOM, PACED = 0, 1, 2, 3, 4


def signed48(value):
    value &= (1 << CYCLE_BITS) - 1
    return value - (1 << CYCLE_BITS) if value >> (CYCLE_BITS - 1) else value


def ceil_ideal(ideal):
    return -((-ideal) >> FRAC_BITS)


def xorshift(x):
    x ^= (x << 13) & MASK32
    x ^= x >> 17
    x ^= (x << 5) & MASK32
    return x


def clamp_length(length):
    return max(64, min(256, length)) & ~3


def beats(length):
    return (length + 31) // 32


def ramp_next(gap, step, limit):
    if step >> 39:
        step -= 1 << 40
    if step >= 0:
        return min(gap + step, limit)
    return max(gap + step, limit)


Profile = collections.namedtuple("Profile", "kind length a b step n", defaults=(CONSTANT, 64, 2 * ONE, 0, 0, 0))


class Flow:
    def __init__(self, index, enable=True, channel=0, profile=0, tag=None, seq=0, offset=0, seed=0):
        self.index = index
        self.enable = enable
        self.channel = channel
        self.profile = profile
        self.tag = index if tag is None else tag
        self.initial_seq = seq
        self.offset = offset
        self.seed = seed
        self.next_seq = seq
        self.ramp_restart = True
        self.position = 0
        self.ramp = 0
        self.x = seed or 1
        self.ideal = 0
        self.gap = 0
        self.paced = False
        self.linked = False
        self.stale = False
        self.stale_since = None

    def words(self):
        word0 = int(self.enable) | self.channel << 1 | self.profile << 4 | self.tag << 16
        return [word0, self.initial_seq, self.offset, self.seed]


class Cell:
    __slots__ = ("flow", "channel", "due", "length", "seq", "tag", "order")

    def __init__(self, flow, channel, due, length, seq, tag, order):
        self.flow, self.channel, self.due, self.length = flow, channel, due, length
        self.seq, self.tag, self.order = seq, tag, order


class Model:
    """Emission rule of the specification and the builder stand-in."""

    def __init__(self, flows_per_port):
        self.flows_per_port = flows_per_port
        self.flows = [Flow(index, enable=False) for index in range(flows_per_port)]
        self.shadow = [Profile() for _ in range(64)]
        self.active = [Profile() for _ in range(64)]
        self.credit = [0] * CHANNELS
        self.returns = collections.defaultdict(lambda: [0] * CHANNELS)
        self.credit_set = collections.defaultdict(dict)
        self.running = False
        self.order = 0
        self.reset_queues()
        self.slips = collections.defaultdict(lambda: [0, 0, 0, 0])
        self.choices = []
        self.writes = collections.defaultdict(list)
        self.requests = []
        self.enables = []
        self.written_back = {}
        self.enable_waits = set()
        self.performed = []
        self.written_in = {}
        self.start_at = None
        self.dropped = []
        self.purged = []
        self.performed_in = {}

    def reset_queues(self):
        self.wheel = [[] for _ in range(CHANNELS)]
        self.holding = [[] for _ in range(CHANNELS)]
        self.late = [collections.deque() for _ in range(CHANNELS)]
        self.to_form = []
        self.to_place = collections.defaultdict(list)
        self.staged = None
        self.port_free = -(1 << 40)
        self.accepts = collections.defaultdict(list)
        self.last_choice = None
        self.last_drop = None
        self.moved_now = set()
        self.drop_now = None
        self.candidate = None
        self.sweep = 0

    # a flow entry written while running, performed in cycle c
    def write_flow(self, new, c):
        old = self.flows[new.index]
        for name in ("ideal", "gap", "paced", "linked", "stale", "stale_since"):
            setattr(new, name, getattr(old, name))
        self.flows[new.index] = new
        self.slips[new.index] = [0, 0, 0, 0]
        self.written_in[new.index] = c
        if old.linked:
            if not old.stale:
                new.stale_since = c
            new.stale = True
        elif self.running and new.enable and not self.start_pending(new.index, c):
            new.linked = True
            self.enables.append((new.index, c))

    def perform(self, c):
        """Table writes performed in cycle c, seen by the choice of that cycle."""
        for new in self.writes.pop(c, []):
            self.performed.append((c, new.index))
            self.performed_in[c] = new.index
            self.write_flow(new, c)

    def start_pending(self, index, c):
        """The start forms flow f in cycle n + 2 + f from the entry written by then."""
        return self.start_at is not None and c <= self.start_at + 2 + index

    def end(self, c, expected):
        """Start formation or enabling after the choice of cycle c."""
        # a choice or a drop takes the formation slot, even a drop that forms nothing
        taken = expected is not None or self.drop_now is not None
        formed = None
        if expected is not None and (not expected[1] or self.flows[expected[0].flow].enable):
            formed = expected[0].flow
        if self.drop_now is not None and self.flows[self.drop_now.flow].enable:
            formed = self.drop_now.flow
        if self.start_at is not None and 0 <= c - self.start_at - 2 < self.flows_per_port:
            flow = self.flows[c - self.start_at - 2]
            if flow.enable:
                self.place(self.form(flow, "start", flow.offset << FRAC_BITS), c, wheel=True)
            taken = True
            formed = flow.index if flow.enable else None
        waiting = []
        for index, c_write in self.enables:
            if c_write < c and not taken:
                self.to_form.append((index, "enable", (c_write + 2 + self.flows[index].offset) << FRAC_BITS))
                taken = True
                formed = index if self.flows[index].enable else None
            else:
                waiting.append((index, c_write))
        self.enables = waiting
        if waiting:
            self.enable_waits.add(c + 1)
        self.written_back[c + 2] = formed
        # a flow write waits while a formation of another flow writes its state back or an enable waits
        unresolved = []
        for requested, flow in self.requests:
            performed = requested + 1
            while performed <= c + 1 and (self.written_back.get(performed) not in (None, flow.index)
                                          or performed in self.enable_waits):
                performed += 1
            if performed <= c + 1:
                self.writes[performed].append(flow)
            else:
                unresolved.append((requested, flow))
        self.requests = unresolved

    def apply(self):
        self.active, self.shadow = list(self.shadow), list(self.shadow)

    # formation of the next cell of a flow
    def form(self, flow, mode, ideal=None):
        profile = self.active[flow.profile]
        restart = mode != "next"
        if mode == "next":
            new_ideal = ideal if flow.paced else flow.ideal + flow.gap
        elif mode == "drop":
            new_ideal = flow.ideal
        else:
            new_ideal = ideal
        x = (flow.seed or 1) if restart else flow.x
        if profile.kind == RANDOM:
            x = xorshift(x)
        position = 0 if restart else flow.position
        burst = profile.n or 1
        ramp = profile.a if restart or flow.ramp_restart else ramp_next(flow.ramp, profile.step, profile.b)
        if profile.kind == ON_OFF:
            gap = profile.a if position < burst - 1 else profile.b
        elif profile.kind == RAMP:
            gap = ramp
        elif profile.kind == RANDOM:
            gap = min(profile.a + (((x >> 16) * (profile.b >> 24)) << 8), GAP_MAX)
        else:
            gap = profile.a
        cell = Cell(flow.index, flow.channel, ceil_ideal(new_ideal), clamp_length(profile.length),
                    flow.next_seq, flow.tag, 0)
        flow.ideal, flow.gap, flow.paced = new_ideal, gap, profile.kind == PACED
        flow.x, flow.ramp, flow.ramp_restart = x, ramp, profile.kind != RAMP
        if profile.kind == ON_OFF:
            flow.position = 0 if position >= burst - 1 else position + 1
        else:
            flow.position = position
        flow.next_seq = (flow.next_seq + 1) & MASK32
        flow.linked = True
        return cell

    def place(self, cell, c, wheel):
        cell.order = self.order
        self.order += 1
        if wheel or cell.due >= c + PLACEMENT_THRESHOLD:
            heapq.heappush(self.wheel[cell.channel], (cell.due, cell.order, cell))
        else:
            self.holding[cell.channel].append(cell)

    def start(self, c):
        """Start event in cycle c - 1, flows formed by end()."""
        self.running = True
        self.reset_queues()
        self.start_at = c - 1
        for flow in self.flows:
            flow.stale = False
            flow.stale_since = None
            flow.linked = False

    def stop(self):
        self.running = False
        self.start_at = None
        # a discarded cell gives its number back unless its flow's entry was rewritten
        waiting = [cell for cells in self.to_place.values() for cell in cells]
        for channel in range(CHANNELS):
            waiting += [entry[2] for entry in self.wheel[channel]] + self.holding[channel] + list(self.late[channel])
        for cell in waiting:
            flow = self.flows[cell.flow]
            if not flow.stale:
                flow.next_seq = cell.seq
        for flow in self.flows:
            flow.linked = False
            flow.stale = False
            flow.stale_since = None
        staged = self.staged
        accepts = self.accepts
        port_free = self.port_free
        self.reset_queues()
        self.staged = staged
        self.accepts = accepts
        self.port_free = port_free

    # one cycle: formation, placement, holding moves, then the choice
    def begin(self, c):
        returned = self.returns.pop(c, [0] * CHANNELS)
        for channel in range(CHANNELS):
            self.credit[channel] += returned[channel]
        for channel, count in self.credit_set.pop(c, {}).items():
            self.credit[channel] = count
        for flow_index, mode, ideal in self.to_form:
            flow = self.flows[flow_index]
            if mode in ("drop", "enable") and not flow.enable:
                flow.linked = False
                continue
            self.to_place[c + 1].append(self.form(flow, mode, ideal))
        self.to_form = []
        for cell in self.to_place.pop(c, []):
            self.place(cell, c, wheel=False)
        self.moved_now = set()
        for channel in range(CHANNELS):
            ready = [cell for cell in self.holding[channel] if cell.due <= c + CHOICE_LEAD]
            if ready:
                cell = min(ready, key=lambda item: (item.due, item.order))
                self.holding[channel].remove(cell)
                self.late[channel].append(cell)
                self.moved_now.add(id(cell))
        self.ready = self.staged is None or self.staged[1] == c
        self.planned = self.port_free

    def offers(self, c):
        offers = [None] * CHANNELS
        for channel in range(CHANNELS):
            best = None
            if self.wheel[channel] and self.wheel[channel][0][0] <= c + CHOICE_LEAD:
                best = ("wheel", self.wheel[channel][0][2])
            if self.late[channel]:
                cell = self.late[channel][0]
                if best is None or cell.due < best[1].due:
                    best = ("late", cell)
            offers[channel] = best
        return offers

    def exempt(self, cell, c):
        """A stale cell whose write was performed by c - 3 may be dropped without credit."""
        flow = self.flows[cell.flow]
        return flow.stale and flow.stale_since <= c - STALE_LEAD

    def idle(self, c):
        """The builder stand-in has no chosen cell waiting and no beat to send after cycle c."""
        return (self.staged is None or self.staged[1] <= c) and c >= self.port_free - 1

    def choose(self, c, quiesced=False):
        """Returns (cell, dropped) for a choice or a drop in its place, else None.

        A drop of a drop cycle is left in drop_now.
        """
        if self.staged is not None and self.staged[1] == c:
            cell = self.staged[0]
            # a first beat accepted in the cycle of a write to its flow is counted before the zeroing
            self.accepts[c + 1].append([cell.flow, c - cell.due, self.written_in.get(cell.flow) == c])
            self.staged = None
        self.drop_now = None
        if not self.running:
            return None
        offers = self.offers(c)
        heads = self.heads()
        credited = [offer for channel, offer in enumerate(offers) if offer is not None and self.credit[channel] > 0]
        result = None
        if credited and not quiesced and self.ready and self.last_choice != c - 1:
            result = self.take(c, self.first(credited))
        elif self.last_drop is None or self.last_drop < c - 2:
            # a drop cycle purges after a choice, and else without a credited offer drops a stale offer or purges
            stale = [offer for offer in offers if offer is not None and self.exempt(offer[1], c)]
            if self.last_choice == c - 1 or (not credited and not stale):
                if self.candidate is not None:
                    self.drop_now = self.candidate
                    self.remove(self.drop_now, c, purge=True)
            elif not credited:
                self.drop_now = self.first(stale)[1]
                self.remove(self.drop_now, c)
        self.classify(c, heads)
        return result

    @staticmethod
    def first(offers):
        """Smallest due, the lower channel on a tie."""
        return min(offers, key=lambda offer: (offer[1].due, offer[1].channel))

    def heads(self):
        heads = set()
        for channel in range(CHANNELS):
            if self.wheel[channel]:
                heads.add(id(self.wheel[channel][0][2]))
            if self.late[channel]:
                heads.add(id(self.late[channel][0]))
        return heads

    def position(self, cell):
        """Queue ("wheel" or "late") and place of a cell in it, or None."""
        late = self.late[cell.channel]
        for place, other in enumerate(late):
            if other is cell:
                return "late", place
        wheel = self.wheel[cell.channel]
        if any(entry[2] is cell for entry in wheel):
            return "wheel", sum(1 for entry in wheel if (entry[0], entry[1]) < (cell.due, cell.order))
        return None

    def remove(self, cell, c, purge=False):
        """Drop of a stale cell: a queue's head, or any cell of a queue for a purge."""
        queue, place = self.position(cell)
        if queue == "late":
            del self.late[cell.channel][place]
        else:
            wheel = self.wheel[cell.channel]
            wheel.remove((cell.due, cell.order, cell))
            heapq.heapify(wheel)
        flow = self.flows[cell.flow]
        flow.stale = False
        flow.stale_since = None
        self.to_form.append((cell.flow, "drop", None))
        self.dropped.append((c, cell.flow, cell.channel))
        if purge:
            self.purged.append((c, cell.flow, cell.channel, queue, place))
        self.last_drop = c

    def take(self, c, offer):
        queue, cell = offer
        if queue == "wheel":
            heapq.heappop(self.wheel[cell.channel])
        else:
            self.late[cell.channel].popleft()
        self.last_choice = c
        if self.flows[cell.flow].stale:
            self.remove_taken(cell, c)
            return cell, True
        self.credit[cell.channel] -= 1
        start = max(cell.due, c + 2, self.port_free)
        self.port_free = start + beats(cell.length)
        self.staged = (cell, start)
        self.to_form.append((cell.flow, "next", (start + beats(cell.length)) << FRAC_BITS))
        self.choices.append((c, cell.flow, cell.due, start))
        return cell, False

    def remove_taken(self, cell, c):
        """A stale cell chosen with credit is dropped in place of the choice."""
        flow = self.flows[cell.flow]
        flow.stale = False
        flow.stale_since = None
        self.to_form.append((cell.flow, "drop", None))
        self.dropped.append((c, cell.flow, cell.channel))
        if IN_PLACE_SPACING:
            self.last_drop = c

    def classify(self, k, heads):
        """Flow classified in run cycle k and the purge candidate of k."""
        if self.start_at is None or k < self.start_at + 2:
            return
        held = self.candidate
        written = self.performed_in.get(k - 2)
        if written is not None:
            index = written
        elif held is not None and not (self.purged and self.purged[-1][0] == k):
            index = held.flow
        else:
            index = self.sweep
            self.sweep = (self.sweep + 1) % self.flows_per_port
        self.candidate = None
        # a write counts from the cycle after it is performed
        if not self.flows[index].stale or self.flows[index].stale_since > k - 1:
            return
        for channel in range(CHANNELS):
            cells = [entry[2] for entry in self.wheel[channel]] + list(self.late[channel])
            for cell in cells:
                if cell.flow != index:
                    continue
                if cell.due > k or id(cell) in self.moved_now:
                    return
                # a cell that the choice or drop of k makes a head waits for the next classification
                if id(cell) not in heads and id(cell) in self.heads():
                    return
                self.candidate = cell
                return

    def count_slip(self, flow, slip):
        record = self.slips[flow]
        record[0] = min(record[0] + (slip != 0), MASK32)
        record[1] = min(record[1] + slip, MASK32)
        record[2] = max(record[2], min(slip, MASK32))
        record[3] = min(record[3] + 1, MASK32)

    def accept(self, c):
        for flow, slip, counted in self.accepts.pop(c, []):
            if not counted:
                self.count_slip(flow, slip)
            return flow, slip
        return None

    def credit_next(self, c):
        """Channels with credit in cycle c + 1 if no cell is chosen in c."""
        returned = self.returns.get(c + 1, [0] * CHANNELS)
        later = self.credit_set.get(c + 1, {})
        return [later.get(channel, self.credit[channel] + returned[channel]) > 0 for channel in range(CHANNELS)]

    def skipped(self, first, last):
        """Classifications of the cycles first to last, which neither choose nor drop."""
        for k in range(first, last + 1):
            self.moved_now = set()
            self.classify(k, set())

    def next_event(self, c):
        """Earliest cycle after c in which the model may act, for skipping idle stretches."""
        if self.start_at is not None and c < self.start_at + 2 + self.flows_per_port:
            return c + 1
        # a stale cell can be dropped or purged in any cycle
        if self.candidate is not None or any(flow.stale for flow in self.flows):
            return c + 1
        times = [c + 1 + (1 << 40)]
        for channel in range(CHANNELS):
            if self.wheel[channel]:
                times.append(self.wheel[channel][0][0] - CHOICE_LEAD)
            for cell in self.holding[channel]:
                times.append(cell.due - CHOICE_LEAD)
            if self.late[channel] and self.credit[channel] > 0:
                return c + 1
        if self.to_form or self.to_place or self.accepts or self.writes or self.requests or self.enables:
            return c + 1
        if self.staged is not None:
            times.append(self.staged[1])
        if self.returns:
            times.append(min(self.returns))
        if self.credit_set:
            times.append(min(self.credit_set))
        return max(c + 1, min(times))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.flows_per_port = int(dut.FLOWS_PER_PORT.value)
        self.port = int(dut.PORT.value)
        self.model = Model(self.flows_per_port)
        self.cycle = None
        self.checked = 0
        self.drops_expected = []
        self.actions = collections.defaultdict(list)
        self.store_expected = None
        self.checks = collections.defaultdict(list)
        self.busy_until = None

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("start_i", "stop_i", "apply_i", "quiesce_i", "desc_ready_i", "accept_valid_i",
                     "table_valid_i", "table_write_i"):
            getattr(dut, name).value = 0
        for name in ("credit_ok_i", "credit_next_ok_i", "accept_flow_i", "accept_slip_i", "free_beats_i",
                     "table_id_i", "table_index_i", "table_data_i"):
            getattr(dut, name).value = 0
        dut.init_done_i.value = 0
        dut.ports_idle_i.value = 1
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, max(self.flows_per_port, 64) + 8)
        await FallingEdge(dut.clk_i)
        dut.init_done_i.value = 1

    async def table(self, table, index, words=(), write=True):
        dut = self.dut
        data = 0
        for position, word in enumerate(words):
            data |= (word & MASK32) << (32 * position)
        await FallingEdge(dut.clk_i)
        dut.table_valid_i.value = 1
        dut.table_id_i.value = table
        dut.table_write_i.value = int(write)
        dut.table_index_i.value = index
        dut.table_data_i.value = data
        await FallingEdge(dut.clk_i)
        dut.table_valid_i.value = 0
        for _ in range(300):
            await ReadOnly()
            if dut.table_done_o.value:
                result = dut.table_data_o.value.to_unsigned(), int(dut.table_error_o.value)
                await FallingEdge(dut.clk_i)
                return result
            await FallingEdge(dut.clk_i)
        raise AssertionError(f"table {table} index {index} never done")

    async def set_flow(self, flow):
        self.model.flows[flow.index] = flow
        await self.table(TABLE_FLOW, flow.index, flow.words())

    async def set_profile(self, index, profile):
        words = [profile.kind | profile.length << 16, profile.a & MASK32, profile.a >> 32,
                 profile.b & MASK32, profile.b >> 32, profile.step & MASK32,
                 (profile.step >> 32) & 0xFF, profile.n]
        self.model.shadow[index] = profile
        await self.table(TABLE_PROFILE, index, words)

    async def apply(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.apply_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.apply_i.value = 0
        self.model.apply()

    async def start(self, credit):
        dut = self.dut
        self.model.credit = list(credit)
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        self.cycle = signed48(dut.run_cycle_o.value.to_unsigned())
        assert self.cycle == -(self.flows_per_port + START_EXTRA - 1), self.cycle
        assert dut.running_o.value == 1
        self.model.start(self.cycle)
        self.cycle += 1
        await self.run(-self.cycle)

    async def stop(self):
        """Stop event in the next cycle; the model keeps stepping through the flush."""
        dut = self.dut
        await self.step(stop=True)
        self.model.stop()
        for _ in range(40):
            await self.step()
            if not dut.running_o.value:
                break
        assert not dut.running_o.value, "flush did not end"
        await FallingEdge(dut.clk_i)
        dut.stop_i.value = 0
        self.drive_idle()

    def drive_idle(self):
        dut = self.dut
        dut.desc_ready_i.value = 1
        dut.accept_valid_i.value = 0
        dut.ports_idle_i.value = int(self.busy_until is None or self.cycle >= self.busy_until)

    def add_credit(self, cycle, channel, count):
        self.model.returns[cycle][channel] += count

    def set_credit(self, cycle, channel, count):
        """Counter of a channel set from cycle on, as a resynchronization load does."""
        self.model.credit_set[cycle][channel] = count

    def drive(self, c):
        dut = self.dut
        model = self.model
        credit = sum(1 << channel for channel in range(CHANNELS) if model.credit[channel] > 0)
        dut.credit_ok_i.value = credit
        dut.credit_next_ok_i.value = sum(1 << channel for channel, ok in enumerate(model.credit_next(c)) if ok)
        dut.desc_ready_i.value = int(model.ready)
        dut.free_beats_i.value = min(max(model.planned - c, 0), 8)
        # a test may hold the port busy past its last beat, as a tready held low does
        dut.ports_idle_i.value = int(model.idle(c) and (self.busy_until is None or c >= self.busy_until))
        accepted = model.accept(c)
        if accepted is None:
            dut.accept_valid_i.value = 0
        else:
            dut.accept_valid_i.value = 1
            dut.accept_flow_i.value = self.port * self.flows_per_port + accepted[0]
            dut.accept_slip_i.value = accepted[1]

    async def step(self, quiesced=False, stop=False):
        """One cycle in lockstep with the model, entered before the falling edge."""
        dut = self.dut
        model = self.model
        await FallingEdge(dut.clk_i)
        c = signed48(dut.run_cycle_o.value.to_unsigned())
        assert c == self.cycle, (c, self.cycle)
        dut.stop_i.value = int(stop)
        dut.table_valid_i.value = 0
        dut.apply_i.value = 0
        model.begin(c)
        for action in self.actions.pop(c, []):
            action(c)
        self.drive(c)
        dut.quiesce_i.value = int(quiesced)
        await ReadOnly()
        self.compare_store(c)
        model.perform(c)
        expected = model.choose(c, quiesced)
        model.end(c, expected)
        self.compare(c, expected)
        if model.drop_now is not None:
            self.drops_expected.append(c)
        for check in self.checks.pop(c, []):
            check(c)
        # the drop flag is registered, so it shows the drops of the cycle before
        dropped = bool(self.drops_expected) and self.drops_expected[0] == c - 1
        assert dut.dropped_o.value == int(dropped), f"cycle {c - 1}: drop flag {dut.dropped_o.value}, expected {int(dropped)}"
        if dropped:
            self.drops_expected.pop(0)
        self.cycle += 1
        return expected

    async def run(self, cycles, quiesce=None):
        """Runs the port in lockstep with the model for a number of run cycles."""
        end = self.cycle + cycles
        while self.cycle < end:
            expected = await self.step(bool(quiesce and quiesce(self.cycle)))
            if expected is None:
                await self.skip(end)

    def compare(self, c, expected):
        dut = self.dut
        transfer = bool(dut.desc_valid_o.value) and bool(dut.desc_ready_i.value)
        if expected is not None and expected[1]:
            assert not transfer, f"cycle {c}: transfer instead of a drop"
            assert not dut.consume_valid_o.value
            self.drops_expected.append(c)
            return
        if expected is None:
            if transfer:
                flow = dut.desc_flow_o.value.to_unsigned() % self.flows_per_port
                self.dump(flow)
            assert not transfer, (f"cycle {c}: unexpected choice flow "
                                  f"{dut.desc_flow_o.value.to_unsigned()} due "
                                  f"{signed48(dut.desc_due_o.value.to_unsigned())}")
            assert not dut.consume_valid_o.value, f"cycle {c}: consume without a choice"
            return
        cell = expected[0]
        assert transfer, (f"cycle {c}: expected flow {cell.flow} due {cell.due} "
                          f"channel {cell.channel}, none chosen")
        got = (dut.desc_flow_o.value.to_unsigned() - self.port * self.flows_per_port,
               signed48(dut.desc_due_o.value.to_unsigned()),
               dut.desc_channel_o.value.to_unsigned())
        want = (cell.flow, cell.due, cell.channel)
        assert got == want, f"cycle {c}: got {got}, expected {want}"
        assert dut.consume_valid_o.value == 1
        assert dut.consume_channel_o.value.to_unsigned() == cell.channel
        self.store_expected = (c, cell.seq, cell.length, cell.tag)
        self.checked += 1

    def compare_store(self, c):
        """Tag, length and sequence of the cell transferred in the cycle before."""
        if self.store_expected is None:
            return
        chosen, *want = self.store_expected
        self.store_expected = None
        if chosen != c - 1:
            return
        dut = self.dut
        got = [dut.desc_seq_o.value.to_unsigned(), dut.desc_length_o.value.to_unsigned(),
               dut.desc_tag_o.value.to_unsigned()]
        assert got == want, f"cycle {chosen}: store fields {got}, expected {want}"

    def stage(self):
        """Registers of the select and order stages and the commit's pops, read in this cycle."""
        sched = self.dut.u_sched
        select = sched.u_select
        return {
            "valid": int(select.sel_valid_o.value),
            "flow": select.sel_flow_o.value.to_unsigned(),
            "due": signed48(select.sel_due_o.value.to_unsigned()),
            "wheel": select.sel_wheel_o.value.to_unsigned(),
            "late": select.sel_late_o.value.to_unsigned(),
            "eligible_next": sched.u_order.eligible_next_o.value.to_unsigned(),
            "forming": int(sched.u_form.forming_o.value),
            "forming_drop": int(sched.u_form.forming_drop_o.value),
            "forming_flow": sched.u_form.forming_flow_o.value.to_unsigned(),
            "commit": int(sched.u_form.choose_i.value),
            "merge": sched.u_wheel.merge_valid_o.value.to_unsigned(),
            "move": select.move_o.value.to_unsigned(),
        }

    def expect_stage(self, cycle, **fields):
        """Stage registers expected in a cycle, checked at its end."""

        def check(c):
            got = self.stage()
            wrong = {name: (got[name], value) for name, value in fields.items()
                     if not (value(got[name]) if callable(value) else got[name] == value)}
            assert not wrong, f"cycle {c}: stage registers (got, expected) {wrong}"

        self.checks[cycle].append(check)

    def write_live(self, flow):
        """Flow write requested in this cycle, performed in the next free write cycle."""

        def action(c):
            dut = self.dut
            data = 0
            for position, word in enumerate(flow.words()):
                data |= word << (32 * position)
            dut.table_valid_i.value = 1
            dut.table_id_i.value = TABLE_FLOW
            dut.table_write_i.value = 1
            dut.table_index_i.value = flow.index
            dut.table_data_i.value = data
            self.model.requests.append((c, flow))

        return action

    def profile_live(self, index, profile):
        def action(c):
            dut = self.dut
            words = [profile.kind | profile.length << 16, profile.a & MASK32, profile.a >> 32,
                     profile.b & MASK32, profile.b >> 32, profile.step & MASK32,
                     (profile.step >> 32) & 0xFF, profile.n]
            data = 0
            for position, word in enumerate(words):
                data |= word << (32 * position)
            dut.table_valid_i.value = 1
            dut.table_id_i.value = TABLE_PROFILE
            dut.table_write_i.value = 1
            dut.table_index_i.value = index
            dut.table_data_i.value = data
            self.model.shadow[index] = profile

        return action

    def apply_live(self):
        def action(c):
            self.dut.apply_i.value = 1
            self.model.apply()

        return action

    def dump(self, index):
        model = self.model
        flow = model.flows[index]
        log = self.dut._log
        log.info("flow %d: profile %d %s ideal %.4f gap %.4f paced %d", index, flow.profile,
                 model.active[flow.profile], flow.ideal / ONE, flow.gap / ONE, flow.paced)
        for channel in range(CHANNELS):
            for name, cells in (("wheel", [item[2] for item in model.wheel[channel]]),
                                ("holding", model.holding[channel]), ("late", model.late[channel])):
                for cell in cells:
                    if cell.flow == index:
                        log.info("  in %s of channel %d due %d order %d", name, channel, cell.due, cell.order)
        log.info("  recent choices %s", [item for item in model.choices if item[1] == index][-3:])

    async def skip(self, end):
        """Lets an idle stretch run with constant inputs and checks that nothing was chosen."""
        dut = self.dut
        target = min(self.model.next_event(self.cycle - 1), end) - SKIP_MARGIN
        if self.actions and min(self.actions) <= target:
            target = min(self.actions) - 1
        if self.checks and min(self.checks) <= target:
            target = min(self.checks) - 1
        if NO_SKIP or target - self.cycle < 2 * SKIP_MARGIN:
            return
        await FallingEdge(dut.clk_i)
        transfers = dut.transfers_o.value.to_unsigned()
        drops = dut.drops_o.value.to_unsigned()
        dut.accept_valid_i.value = 0
        dut.table_valid_i.value = 0
        dut.apply_i.value = 0
        await ClockCycles(dut.clk_i, target - self.cycle)
        assert dut.transfers_o.value.to_unsigned() == transfers, f"choice while idle before {target}"
        assert dut.drops_o.value.to_unsigned() == drops, f"drop while idle before {target}"
        self.model.skipped(self.cycle, target - 1)
        self.cycle = target

    async def check_slips(self, flows):
        for index in flows:
            data, error = await self.table(TABLE_SLIP, index, write=False)
            assert not error
            got = [(data >> (32 * word)) & MASK32 for word in range(4)]
            assert got == self.model.slips[index], (index, got, self.model.slips[index])


async def setup(dut, profiles=None):
    bench = Bench(dut)
    await bench.reset()
    for index, profile in (profiles or {0: Profile()}).items():
        await bench.set_profile(index, profile)
    await bench.apply()
    return bench


def full_credit():
    return [4095] * CHANNELS
