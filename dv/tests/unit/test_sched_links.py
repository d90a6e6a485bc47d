"""Next-pointer store against a model whose writes land at the end of their cycle.

Every read returns the writes requested up to the cycle before it and none of
its own cycle, whatever the store does inside. The reads favour the entries
written in the cycle before and in the same cycle, which the store's request
registers hold apart from the array.

The link flags and the predecessor search follow the same timing. Their test
keeps random disjoint lists, as the scheduler does, so that at most one live
link names any flow, and checks every search against the flags and pointers
that the requests up to the cycle before have left.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

TOPLEVEL = "jtg_sched_links"
SOURCES = ["rtl/sched/jtg_sched_links.sv"]
INCLUDES = ["rtl"]
PARAMETER_SETS = [
    dict(FLOWS=16, WRITES=19, READS=2, CLEARS=2),
    dict(FLOWS=512, WRITES=19, READS=2, CLEARS=2),
]

CLOCK_PS = 2604
CYCLES = 4000


def params(dut):
    flows = int(dut.FLOWS.value)
    return flows, int(dut.WRITES.value), int(dut.READS.value), (flows - 1).bit_length()


def pack(values, width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def field(value, index: int, width: int) -> int:
    return value[(index + 1) * width - 1 : index * width].to_unsigned()


async def start(dut):
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    dut.rst_ni.value = 0
    dut.write_i.value = 0
    dut.write_flow_i.value = 0
    dut.write_next_i.value = 0
    dut.write_live_i.value = 0
    dut.clear_i.value = 0
    dut.unlink_i.value = 0
    dut.unlink_flow_i.value = 0
    dut.read_flow_i.value = 0
    dut.search_flow_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def test_reads_see_earlier_writes(dut):
    """Random writes to distinct entries and reads of every age, each read checked."""
    await start(dut)
    flows, writes, reads, bits = params(dut)
    stored = [None] * flows
    previous = []
    seen = {"previous": 0, "same": 0, "older": 0}
    for cycle in range(CYCLES):
        # writes of this cycle, at most one port an entry
        load = random.choice((0.1, 0.5, 1.0))
        entries = random.sample(range(flows), min(writes, flows))
        enables = [random.random() < load for _ in entries]
        entries += [0] * (writes - len(entries))
        enables += [False] * (writes - len(enables))
        values = [random.randrange(flows) for _ in range(writes)]
        current = [entries[port] for port in range(writes) if enables[port]]

        # reads, many of them at an entry written one cycle ago or being written now
        read_flows = []
        for _ in range(reads):
            pick = random.random()
            if pick < 0.4 and previous:
                read_flows.append(random.choice(previous))
            elif pick < 0.6 and current:
                read_flows.append(random.choice(current))
            else:
                read_flows.append(random.randrange(flows))

        dut.write_i.value = pack([int(enable) for enable in enables], 1)
        dut.write_flow_i.value = pack(entries, bits)
        dut.write_next_i.value = pack(values, bits)
        dut.read_flow_i.value = pack(read_flows, bits)
        dut.search_flow_i.value = random.randrange(flows)
        await ReadOnly()
        for port, flow in enumerate(read_flows):
            if stored[flow] is None:
                continue
            assert field(dut.read_next_o.value, port, bits) == stored[flow], (cycle, port, flow)
            if flow in previous:
                seen["previous"] += 1
            elif flow in current:
                seen["same"] += 1
            else:
                seen["older"] += 1

        for port in range(writes):
            if enables[port]:
                stored[entries[port]] = values[port]
        previous = current
        await FallingEdge(dut.clk_i)

    dut._log.info("reads checked: %s", seen)
    assert all(count > 100 for count in seen.values()), seen


class Requests:
    """Write and unlink requests of one cycle, and the clear."""

    def __init__(self):
        self.writes = []
        self.unlinks = []
        self.clear = False


class Store:
    """Pointers and link flags as the entries hold them after the requests applied so far."""

    def __init__(self, flows: int):
        self.next = [None] * flows
        self.link = [False] * flows

    def apply(self, requests: Requests):
        for entry, value, live in requests.writes:
            self.next[entry] = value
            self.link[entry] = live

        # an unlink or the clear wins over a write of the same cycle
        for entry in requests.unlinks:
            self.link[entry] = False
        if requests.clear:
            self.reset()

    def reset(self):
        self.link = [False] * len(self.link)

    def copy(self):
        other = Store(0)
        other.next = list(self.next)
        other.link = list(self.link)
        return other

    def predecessors(self) -> dict:
        found = {}
        for entry, live in enumerate(self.link):
            if live:
                assert self.next[entry] not in found, ("two live links", self.next[entry])
                found[self.next[entry]] = entry
        return found


class Lists:
    """Disjoint lists of flows, changed only by requests that keep one live link per flow."""

    def __init__(self, flows: int):
        self.flows = flows
        self.dissolve()

    def dissolve(self):
        self.chains = []
        self.free = set(range(self.flows))

    def links(self) -> dict:
        return {chain[i]: chain[i + 1] for chain in self.chains for i in range(len(chain) - 1)}

    def plan(self, writes: int, clears: int, seen: dict) -> Requests:
        requests = Requests()
        spare = list(self.free)
        random.shuffle(spare)
        order = list(range(len(self.chains)))
        random.shuffle(order)
        freed = []

        def take(length):
            for position, index in enumerate(order):
                if len(self.chains[index]) >= length:
                    return self.chains[order.pop(position)]
            return None

        def claim():
            cell = spare.pop()
            self.free.discard(cell)
            return cell

        def room(write_count, unlink_count):
            return (len(requests.writes) + write_count <= writes
                    and len(requests.unlinks) + unlink_count <= clears)

        # growth is favoured while many flows are free, removal once few are
        grow = len(self.free) / self.flows
        kinds = ["new", "append", "merge", "pop", "middle", "tail", "purge", "move", "refresh",
                 "garbage"]
        weights = [grow, 4 * grow, grow, 1, 1, 1, 1, 1, 1, 1]
        for _ in range(random.choice((0, 1, 2, 4, 8))):
            kind = random.choices(kinds, weights)[0]
            if kind == "new" and spare:
                self.chains.append([claim()])
            elif kind == "append" and spare and room(1, 0):
                chain = take(1)
                if chain:
                    cell = claim()
                    requests.writes.append((chain[-1], cell, True))
                    chain.append(cell)
            elif kind == "merge" and room(1, 0):
                first = take(1)
                second = take(1)
                if first and second:
                    requests.writes.append((first[-1], second[0], True))
                    first.extend(second)
                    second.clear()
            elif kind == "pop" and room(0, 1):
                chain = take(1)
                if chain:
                    requests.unlinks.append(chain[0])
                    freed.append(chain.pop(0))
            elif kind == "middle" and room(1, 1):
                chain = take(3)
                if chain:
                    index = random.randrange(1, len(chain) - 1)
                    requests.writes.append((chain[index - 1], chain[index + 1], True))
                    requests.unlinks.append(chain[index])
                    freed.append(chain.pop(index))
            elif kind == "tail" and room(1, 0):
                chain = take(1)
                if chain:
                    tail = chain.pop()
                    if chain:
                        requests.writes.append((chain[-1], random.randrange(self.flows), False))
                    if room(0, 1) and random.random() < 0.5:
                        requests.unlinks.append(tail)
                    freed.append(tail)
            elif kind == "purge" and spare and room(2, 1):
                # a tail leaves while a cell is appended behind it
                chain = take(1)
                if chain:
                    cell = claim()
                    tail = chain[-1]
                    requests.writes.append((tail, cell, True))
                    requests.unlinks.append(tail)
                    seen["conflicts"] += 1
                    if len(chain) > 1:
                        requests.writes.append((chain[-2], cell, True))
                    chain[-1] = cell
                    freed.append(tail)
            elif kind == "move" and room(2, 1):
                source = take(1)
                target = take(1)
                if source and target:
                    index = random.randrange(len(source))
                    cell = source[index]
                    if 0 < index < len(source) - 1:
                        requests.writes.append((source[index - 1], source[index + 1], True))
                    elif 0 < index:
                        requests.writes.append((source[index - 1], random.randrange(self.flows),
                                                False))
                    requests.unlinks.append(cell)
                    del source[index]
                    requests.writes.append((target[-1], cell, True))
                    target.append(cell)
            elif kind == "refresh" and room(1, 0):
                chain = take(2)
                if chain:
                    index = random.randrange(len(chain) - 1)
                    requests.writes.append((chain[index], chain[index + 1], True))
            elif kind == "garbage" and spare and room(1, 0):
                # a free entry written live and unlinked in one cycle keeps its flag clear
                cell = spare.pop()
                live = room(1, 1) and random.random() < 0.5
                requests.writes.append((cell, random.randrange(self.flows), live))
                if live:
                    requests.unlinks.append(cell)
                    seen["conflicts"] += 1

        # spare unlink ports name a free flow or repeat an unlink
        while room(0, 1) and random.random() < 0.3:
            if requests.unlinks and random.random() < 0.5:
                requests.unlinks.append(random.choice(requests.unlinks))
            elif spare:
                requests.unlinks.append(spare.pop())
            else:
                break

        self.free.update(freed)
        self.chains = [chain for chain in self.chains if chain]
        return requests


def changed(old: dict, new: dict) -> list:
    return [flow for flow in old.keys() | new.keys() if old.get(flow) != new.get(flow)]


def drive_requests(dut, requests: Requests, flows: int, writes: int, clears: int, bits: int):
    enables = [0] * writes
    entries = [random.randrange(flows) for _ in range(writes)]
    values = [random.randrange(flows) for _ in range(writes)]
    lives = [random.randrange(2) for _ in range(writes)]
    for port, (entry, value, live) in zip(random.sample(range(writes), len(requests.writes)),
                                          requests.writes):
        enables[port] = 1
        entries[port] = entry
        values[port] = value
        lives[port] = int(live)
    unlinks = [0] * clears
    unlink_flows = [random.randrange(flows) for _ in range(clears)]
    for port, entry in zip(random.sample(range(clears), len(requests.unlinks)), requests.unlinks):
        unlinks[port] = 1
        unlink_flows[port] = entry

    dut.write_i.value = pack(enables, 1)
    dut.write_flow_i.value = pack(entries, bits)
    dut.write_next_i.value = pack(values, bits)
    dut.write_live_i.value = pack(lives, 1)
    dut.unlink_i.value = pack(unlinks, 1)
    dut.unlink_flow_i.value = pack(unlink_flows, bits)
    dut.clear_i.value = int(requests.clear)


@cocotb.test()
async def test_link_flags_and_search(dut):
    """Random lists kept by appends, merges, moves and removals; every search checked."""
    await start(dut)
    flows, writes, reads, bits = params(dut)
    clears = int(dut.CLEARS.value)
    store = Store(flows)
    lists = Lists(flows)
    pending = None
    resets = set(random.sample(range(CYCLES // 10, CYCLES), 3))
    seen = dict.fromkeys(("hits", "misses", "forwarded hits", "forwarded misses", "same cycle",
                          "conflicts", "clears", "resets", "reads"), 0)

    for cycle in range(CYCLES):
        # the reset drops the requests of the cycle before, so none of them is written
        if cycle in resets:
            dut.rst_ni.value = 0
            drive_requests(dut, Requests(), flows, writes, clears, bits)
            await FallingEdge(dut.clk_i)
            dut.rst_ni.value = 1
            store.reset()
            lists.dissolve()
            pending = None
            seen["resets"] += 1

        # state seen in this cycle, and as the array alone would give it
        before = store.predecessors()
        if pending:
            store.apply(pending)
        after = store.predecessors()
        live = {entry: store.next[entry] for entry in range(flows) if store.link[entry]}
        assert live == lists.links(), (cycle, "model lists and flags disagree")

        requests = lists.plan(writes, clears, seen)
        if random.random() < 0.003:
            requests.clear = True
            lists.dissolve()
            seen["clears"] += 1
        future = store.copy()
        future.apply(requests)
        coming = future.predecessors()

        # flows with a predecessor, flows whose predecessor the requests of the cycle before
        # or of this cycle change, flows named by stale pointers, and any flow
        earlier = changed(before, after)
        now = changed(after, coming)
        pick = random.random()
        if pick < 0.3 and after:
            search = random.choice(list(after))
        elif pick < 0.5 and earlier:
            search = random.choice(earlier)
        elif pick < 0.65 and now:
            search = random.choice(now)
        elif pick < 0.8:
            entry = random.randrange(flows)
            search = store.next[entry] if store.next[entry] is not None else entry
        else:
            search = random.randrange(flows)

        written = [entry for entry, _, _ in requests.writes]
        if pending:
            written += [entry for entry, _, _ in pending.writes]
        read_flows = [random.choice(written) if written and random.random() < 0.7
                      else random.randrange(flows) for _ in range(reads)]

        drive_requests(dut, requests, flows, writes, clears, bits)
        dut.read_flow_i.value = pack(read_flows, bits)
        dut.search_flow_i.value = search
        await ReadOnly()

        expected = after.get(search)
        hit = int(dut.search_hit_o.value)
        assert hit == (expected is not None), (cycle, search, hit, expected)
        if expected is not None:
            prev = dut.search_prev_o.value.to_unsigned()
            assert prev == expected, (cycle, search, prev, expected)
        kind = "hits" if expected is not None else "misses"
        seen[kind] += 1
        if before.get(search) != expected:
            seen["forwarded " + kind] += 1
        if coming.get(search) != expected:
            seen["same cycle"] += 1

        for port, flow in enumerate(read_flows):
            if store.next[flow] is not None:
                assert field(dut.read_next_o.value, port, bits) == store.next[flow], (cycle, flow)
                seen["reads"] += 1

        pending = requests
        await FallingEdge(dut.clk_i)

    dut._log.info("%d cycles, searches checked: %s", CYCLES, seen)
    assert seen["hits"] > 500 and seen["misses"] > 500, seen
    assert seen["forwarded hits"] > 50 and seen["forwarded misses"] > 50, seen
    assert seen["same cycle"] > 50 and seen["conflicts"] > 100, seen
    assert seen["clears"] > 2 and seen["resets"] == 3, seen
