import heapq
from collections import deque
from dataclasses import dataclass, field, replace

from .cell import beat_count, clamp_length

CHOICE_LEAD = 2
PLACEMENT_DELAY = 2
PLACEMENT_THRESHOLD = 8
START_EXTRA = 16
FIRST_BEAT_DELAY = 2
TABLE_WRITE_DELAY = 4
CREDIT_RETURN_DELAY = 2
STALE_CANDIDATE_DELAY = 3
DROP_SPACING = 3
SWEEP_LEAD = 2
NUM_CHANNELS = 8
NUM_PROFILES = 64
FRAC_BITS = 24
ONE = 1 << FRAC_BITS
GAP_MAX = (1 << 40) - 1
IDEAL_MASK = (1 << 72) - 1
MASK32 = 0xFFFF_FFFF
SAT32 = MASK32

KIND_CONSTANT = 0
KIND_ON_OFF = 1
KIND_RAMP = 2
KIND_RANDOM = 3
KIND_PACED = 4


def cycles(value: float) -> int:
    """16.24 or 48.24 fixed point of a cycle count."""
    return int(round(value * ONE))


def ceil_cycles(ideal: int) -> int:
    return -((-ideal) >> FRAC_BITS)


def signed40(value: int) -> int:
    value &= GAP_MAX
    return value - (1 << 40) if value >> 39 else value


def xorshift32(state: int) -> int:
    state ^= (state << 13) & MASK32
    state ^= state >> 17
    state ^= (state << 5) & MASK32
    return state & MASK32


@dataclass
class Profile:
    kind: int = KIND_CONSTANT
    length: int = 0
    a: int = 0
    b: int = 0
    step: int = 0
    burst: int = 0

    def cell_length(self) -> int:
        return clamp_length(self.length & 0x1FF)

    def to_words(self):
        words = [0] * 16
        words[0] = (self.kind & 7) | ((self.length & 0x1FF) << 16)
        for index, value in ((1, self.a), (3, self.b), (5, self.step)):
            value &= GAP_MAX
            words[index] = value & MASK32
            words[index + 1] = value >> 32
        words[7] = self.burst & 0xFFFF
        return words

    @classmethod
    def from_words(cls, words):
        def wide(index):
            return words[index] | ((words[index + 1] & 0xFF) << 32)

        return cls(words[0] & 7, (words[0] >> 16) & 0x1FF, wide(1), wide(3), wide(5), words[7] & 0xFFFF)


@dataclass
class FlowConfig:
    enable: bool = False
    channel: int = 0
    profile: int = 0
    tag: int = 0
    initial_seq: int = 0
    start_offset: int = 0
    seed: int = 0

    def to_words(self):
        words = [0] * 16
        words[0] = int(self.enable) | ((self.channel & 7) << 1) | ((self.profile & 63) << 4) | ((self.tag & 0xFFFF) << 16)
        words[1] = self.initial_seq & MASK32
        words[2] = self.start_offset & 0x3FFFF
        words[3] = self.seed & MASK32
        return words

    @classmethod
    def from_words(cls, words):
        return cls(
            bool(words[0] & 1), (words[0] >> 1) & 7, (words[0] >> 4) & 63, words[0] >> 16,
            words[1], words[2] & 0x3FFFF, words[3],
        )


@dataclass
class SlipStats:
    slipped: int = 0
    total: int = 0
    largest: int = 0
    sent: int = 0

    def add(self, slip: int) -> None:
        if slip:
            self.slipped = min(self.slipped + 1, SAT32)
        self.total = min(self.total + slip, SAT32)
        self.largest = min(max(self.largest, slip), SAT32)
        self.sent = min(self.sent + 1, SAT32)

    def to_words(self):
        return [self.slipped, self.total, self.largest, self.sent] + [0] * 12


@dataclass
class TxCell:
    flow: int
    port: int
    channel: int
    tag: int
    seq: int
    length: int
    ideal: int
    gap: int
    generation: int
    origin: int = 0
    formed: int = 0
    placed: int = 0
    order: int = 0
    queue: str = None
    chosen: int = None
    planned: int = None
    first_present: int = None
    first_accept: int = None
    last_accept: int = None
    beat_accepts: list = field(default_factory=list)

    @property
    def beats(self) -> int:
        return beat_count(self.length)

    @property
    def due(self) -> int:
        return ceil_cycles(self.ideal)


@dataclass
class FlowState:
    config: FlowConfig
    next_seq: int = 0
    burst_position: int = 0
    ramp_gap: int = 0
    ramp_restart: bool = False
    random_state: int = 1
    generation: int = 0
    written_in: int = None
    stale_since: dict = field(default_factory=dict)
    in_scheduler: bool = False
    queued: TxCell = None
    slip: SlipStats = field(default_factory=SlipStats)

    def restart_profile(self) -> None:
        self.burst_position = 0
        self.ramp_restart = True
        self.random_state = self.config.seed & MASK32 or 1


def next_gap(state: FlowState, profile: Profile) -> int:
    """Gap of the cell being formed, advancing the flow's profile state."""
    kind = profile.kind
    if kind != KIND_RAMP:
        state.ramp_restart = True
    if kind == KIND_ON_OFF:
        burst = profile.burst or 1
        first = state.burst_position < burst - 1
        gap = profile.a if first else profile.b
        state.burst_position = state.burst_position + 1 if first else 0
        return gap & GAP_MAX
    if kind == KIND_RAMP:
        # the last gap is stepped with the STEP and B of the table active now
        if state.ramp_restart:
            gap = profile.a & GAP_MAX
        else:
            step = signed40(profile.step)
            limit = profile.b & GAP_MAX
            gap = state.ramp_gap + step
            gap = min(gap, limit) if step >= 0 else max(gap, limit)
        state.ramp_restart = False
        state.ramp_gap = gap
        return gap
    if kind == KIND_RANDOM:
        state.random_state = xorshift32(state.random_state)
        spread = ((state.random_state >> 16) * ((profile.b >> 24) & 0xFFFF)) << 8
        return min((profile.a & GAP_MAX) + spread, GAP_MAX)
    if kind == KIND_PACED:
        return 0
    return profile.a & GAP_MAX


@dataclass
class ChoiceRecord:
    """A choice or drop, with its channel's queues as the choice found them."""

    cycle: int
    port: int
    channel: int
    source: str
    cell: TxCell
    wheel: list
    late_before: int
    moved: bool


@dataclass
class PortState:
    wheel: list
    holding: list
    late: list
    credits: list
    starve: list
    slot: TxCell = None
    sending: TxCell = None
    beat_index: int = 0
    quiesce: str = "idle"
    dropped_at: int = None
    committed_at: int = None
    last_drop: int = None
    sweep: int = 0
    classified: int = None
    candidate: TxCell = None
    candidate_in: int = None
    stop_since: int = 0
    drain_left: int = 0
    resync_request: int = None


class Emitter:
    """Cycle-by-cycle transmit scheduler of every port, in absolute cycles."""

    def __init__(self, num_ports: int, flows_per_port: int):
        self.num_ports = num_ports
        self.flows_per_port = flows_per_port
        self.flows = [FlowState(FlowConfig()) for _ in range(num_ports * flows_per_port)]
        self.active = [Profile() for _ in range(NUM_PROFILES)]
        self.shadow = [Profile() for _ in range(NUM_PROFILES)]
        self.credit_init = [[0] * NUM_CHANNELS for _ in range(num_ports)]
        self.starve_timeout = [[0] * NUM_CHANNELS for _ in range(num_ports)]
        self.drain_time = [0] * num_ports
        self.ports = [self._new_port() for _ in range(num_ports)]

        # run control
        self.running = False
        self.n0 = None
        self.start_cycle = None
        self.stop_cycle = None
        self.pending_starts = []
        self.pending_stops = []
        self.pending_applies = []
        self.pending_resyncs = []
        self.pending_writes = []
        self.pending_commands = []
        self.pending_profile_writes = []
        self.pending_ceilings = []
        self.order = 0

        # inputs per cycle
        self.tready = lambda port, cycle: True
        self.returns = {}
        self.returned_previous = []

        # results
        self.cycle = 0
        self.sent = []
        self.dropped = []
        self.port_tx_cells = [[] for _ in range(num_ports)]
        self.tx_dropped = [[] for _ in range(num_ports)]
        self.credit_overflow = [[] for _ in range(num_ports)]
        self.credit_clamps = [[] for _ in range(num_ports)]
        self.credit_history = [dict() for _ in range(num_ports)]
        self.starved_errors = []
        self.resync_log = []
        self.violations = []
        self.pending_cells = []
        self.pending_enables = []
        self.enable_placements = [None] * num_ports
        self.placements = {}
        self.flow_writes = []
        self.port_writes = {}
        self.choices = []

    def _new_port(self) -> PortState:
        return PortState(
            wheel=[[] for _ in range(NUM_CHANNELS)],
            holding=[[] for _ in range(NUM_CHANNELS)],
            late=[deque() for _ in range(NUM_CHANNELS)],
            credits=[0] * NUM_CHANNELS,
            starve=[0] * NUM_CHANNELS,
        )

    # configuration before the run
    def write_flow(self, flow: int, config: FlowConfig) -> None:
        state = self.flows[flow]
        state.config = replace(config)
        state.next_seq = config.initial_seq & MASK32
        state.slip = SlipStats()
        state.generation += 1
        state.restart_profile()

    def write_profile(self, index: int, profile: Profile, cycle: int = None) -> None:
        """A shadow entry write, at once or in the step of cycle when one is given."""
        if cycle is None:
            self.shadow[index] = replace(profile)
        else:
            self.pending_profile_writes.append((cycle, index, replace(profile)))

    def schedule_start(self, cycle: int) -> None:
        self.pending_starts.append(cycle)

    def schedule_stop(self, cycle: int) -> None:
        self.pending_stops.append(cycle)

    def schedule_apply(self, cycle: int) -> None:
        self.pending_applies.append(cycle)

    def schedule_resync(self, port: int, bvalid_cycle: int) -> None:
        self.pending_resyncs.append((bvalid_cycle + 1, port))

    def schedule_flow_write(self, cycle: int, flow: int, config: FlowConfig) -> None:
        """A flow entry write performed in cycle."""
        self.pending_writes.append((cycle, flow, replace(config)))

    def schedule_flow_command(self, accepted: int, flow: int, config: FlowConfig) -> None:
        """A flow entry write whose TBL_CMD write is accepted in cycle accepted."""
        self.pending_commands.append((accepted, flow, replace(config)))

    def write_cycle(self, accepted: int, flow: int) -> int:
        """The cycle in which the flow write of a command accepted in accepted was performed."""
        for when, performed, written in self.flow_writes:
            if when == accepted and written == flow:
                return performed
        return None

    def schedule_credit_init(self, cycle: int, port: int, channel: int, value: int) -> None:
        """A CREDIT_INIT write that is the ceiling from cycle on, so it clamps C(cycle + 1)."""
        self.pending_ceilings.append((cycle, port, channel, value))

    def add_return(self, cycle: int, port: int, channel: int, count: int) -> None:
        self.returns.setdefault(cycle, []).append((port, channel, count))

    def run_cycle_of(self, cycle: int) -> int:
        return cycle - self.n0

    def absolute(self, run_cycle: int) -> int:
        return run_cycle + self.n0

    # cell formation, where a first cell enabled during the start may fall due before cycle 0
    def _form(self, flow: int, ideal: int, formed: int) -> TxCell:
        state = self.flows[flow]
        profile = self.active[state.config.profile & 63]
        length = profile.cell_length()
        position = state.burst_position
        gap = next_gap(state, profile)
        cell = TxCell(
            flow=flow, port=flow // self.flows_per_port, channel=state.config.channel & 7,
            tag=state.config.tag & 0xFFFF, seq=state.next_seq, length=length,
            ideal=ideal if ideal < 0 else ideal & IDEAL_MASK, gap=gap, generation=state.generation, origin=self.n0, formed=formed,
        )
        cell.kind = profile.kind
        cell.burst_position = position
        state.next_seq = (state.next_seq + 1) & MASK32
        state.in_scheduler = True
        return cell

    def _place(self, cell: TxCell, run_cycle: int, wheel: bool = None) -> None:
        port = self.ports[cell.port]
        cell.placed = run_cycle
        cell.order = self.order
        self.order += 1
        if wheel is None:
            wheel = cell.due >= run_cycle + PLACEMENT_THRESHOLD
        if wheel:
            heapq.heappush(port.wheel[cell.channel], (cell.due, cell.order, cell))
            cell.queue = "wheel"
        else:
            port.holding[cell.channel].append(cell)
            cell.queue = "holding"
        self.flows[cell.flow].queued = cell

    # one cycle
    def step(self) -> None:
        cycle = self.cycle
        returned_now = self.returns.get(cycle, [])

        for when, port_index, channel, value in [entry for entry in self.pending_ceilings if entry[0] == cycle]:
            self.credit_init[port_index][channel] = value

        if cycle in self.pending_applies:
            self.active, self.shadow = self.shadow, [replace(profile) for profile in self.shadow]

        # a shadow write of the apply cycle lands in the new shadow, after the swap and the refill
        for when, index, profile in [entry for entry in self.pending_profile_writes if entry[0] == cycle]:
            self.shadow[index] = profile

        for when, flow, config in [entry for entry in self.pending_writes if entry[0] == cycle]:
            self._flow_write_now(cycle, flow, config)
        for command in list(self.pending_commands):
            accepted, flow, config = command
            if cycle >= accepted + TABLE_WRITE_DELAY and self._write_may_proceed(cycle, flow):
                self.pending_commands.remove(command)
                self.flow_writes.append((accepted, cycle, flow))
                self._flow_write_now(cycle, flow, config)

        if cycle in self.pending_starts and not self.running:
            self._start(cycle)

        # the start forms flow f of every port in cycle n + 2 + f, after the writes of that cycle
        if self.running and self.start_cycle is not None:
            index = cycle - self.start_cycle - 2
            if 0 <= index < self.flows_per_port:
                for port_index in range(self.num_ports):
                    self._start_flow(port_index * self.flows_per_port + index, cycle)

        stopping = self.stop_cycle is not None and cycle > self.stop_cycle
        if cycle in self.pending_stops and self.running and self.stop_cycle is None:
            self.stop_cycle = cycle

        for when, port_index in [entry for entry in self.pending_resyncs if entry[0] == cycle]:
            port = self.ports[port_index]
            if port.quiesce == "idle":
                port.quiesce = "stop"
                port.stop_since = cycle

        run_cycle = cycle - self.n0 if self.n0 is not None else None
        chosen_now = [[0] * NUM_CHANNELS for _ in range(self.num_ports)]
        load_now = [False] * self.num_ports

        for port_index, port in enumerate(self.ports):
            if self.n0 is None:
                break

            # placement of cells formed in the previous cycle
            for entry in [item for item in self.pending_cells if item[0] == run_cycle and item[1].port == port_index]:
                self._place(entry[1], run_cycle)
            self.pending_cells = [item for item in self.pending_cells
                                  if not (item[0] == run_cycle and item[1].port == port_index)]

            # holding to late
            late_before = [len(queue) for queue in port.late]
            moved = [None] * NUM_CHANNELS
            for channel in range(NUM_CHANNELS):
                ready = [cell for cell in port.holding[channel] if cell.due <= run_cycle + CHOICE_LEAD]
                if ready:
                    first = min(ready, key=lambda item: (item.due, item.order))
                    port.holding[channel].remove(first)
                    port.late[channel].append(first)
                    moved[channel] = first
                    first.queue = "late"

            # presentation and acceptance
            presented_first = False
            remaining_at_choice = 0
            if port.sending is not None and port.sending.last_accept is None:
                presenting = port.sending
            elif port.slot is not None and cycle >= max(port.slot.origin + port.slot.due,
                                                         port.slot.chosen + FIRST_BEAT_DELAY):
                port.sending = port.slot
                port.slot = None
                port.beat_index = 0
                port.sending.first_present = cycle
                presented_first = True
                presenting = port.sending
            else:
                presenting = None
            if presenting is not None:
                remaining_at_choice = presenting.beats - port.beat_index
                if self.tready(port_index, cycle):
                    presenting.beat_accepts.append(cycle)
                    if port.beat_index == 0:
                        self._first_accept(presenting, cycle)
                    port.beat_index += 1
                    if port.beat_index == presenting.beats:
                        presenting.last_accept = cycle

            # resync phases, with the cycle after BVALID always in STOP
            if port.quiesce == "stop" and cycle > port.stop_since and port.slot is None \
                    and (port.sending is None or port.sending.last_accept is not None):
                if port.sending is None or port.sending.last_accept < cycle:
                    port.quiesce = "drain"
                    port.drain_left = self.drain_time[port_index]
                    self.resync_log.append((cycle, port_index, "drain"))
            if port.quiesce == "drain":
                if port.drain_left == 0:
                    port.quiesce = "load"
                else:
                    port.drain_left -= 1
            elif port.quiesce == "load":
                port.quiesce = "idle"
            if port.quiesce == "load":
                load_now[port_index] = True
                self.resync_log.append((cycle, port_index, "load"))

            # offers
            offers = []
            for channel in range(NUM_CHANNELS):
                offer = None
                if port.wheel[channel] and port.wheel[channel][0][0] <= run_cycle + CHOICE_LEAD:
                    offer = ("wheel", port.wheel[channel][0][2])
                if port.late[channel]:
                    late = port.late[channel][0]
                    if offer is None or late.due < offer[1].due:
                        offer = ("late", late)
                offers.append(offer)

            # starvation
            for channel in range(NUM_CHANNELS):
                if offers[channel] is not None and port.credits[channel] == 0:
                    port.starve[channel] += 1
                    timeout = self.starve_timeout[port_index][channel]
                    if timeout and port.starve[channel] == timeout:
                        self.starved_errors.append((cycle, port_index, channel))
                else:
                    port.starve[channel] = 0

            heads = self._heads(port)

            # choice, where a stale cell chosen is dropped and the cycle after it chooses nothing
            active = self.running and not stopping
            may_choose = (
                active and port.quiesce == "idle"
                and (port.slot is None or presented_first)
                and port.dropped_at != cycle - 1
            )
            committed = False
            dropped = None
            purged = None
            if may_choose:
                candidates = [(offers[ch][1].due, ch) for ch in range(NUM_CHANNELS)
                              if offers[ch] is not None and port.credits[ch] > 0]
                if candidates:
                    _, channel = min(candidates)
                    source, cell = offers[channel]
                    self._record_choice(port, port_index, cycle, channel, source, cell, late_before, moved)
                    self._take_head(port, channel, source)
                    committed = True
                    port.committed_at = cycle
                    if cell.generation != self.flows[cell.flow].generation:
                        port.dropped_at = cycle
                        dropped = cell
                        self._drop_from(port, cell, cycle, run_cycle)
                    else:
                        self._choose(port, cell, cycle, run_cycle, remaining_at_choice if presenting is not None else 0)
                        chosen_now[port_index][channel] = 1

            # drop cycle
            if active and not committed and (port.last_drop is None or cycle - port.last_drop >= DROP_SPACING):
                credited = any(offers[ch] is not None and port.credits[ch] > 0 for ch in range(NUM_CHANNELS))
                # after a choice only a purge may take the cycle
                if not credited and port.committed_at != cycle - 1:
                    stale = [(offers[ch][1].due, ch) for ch in range(NUM_CHANNELS)
                             if offers[ch] is not None and self._stale_candidate(offers[ch][1], cycle)]
                    if stale:
                        _, channel = min(stale)
                        source, cell = offers[channel]
                        self._record_choice(port, port_index, cycle, channel, source, cell, late_before, moved)
                        self._take_head(port, channel, source)
                        dropped = cell
                        self._drop_from(port, cell, cycle, run_cycle)
                purge = port.candidate if port.candidate_in == cycle - 1 else None
                if dropped is None and purge is not None and (not credited or port.committed_at == cycle - 1):
                    dropped = purged = purge
                    self._purge(port, purge, cycle, run_cycle)

            # purge candidate, with the flow's cell as this cycle's choice or drop left its queue
            if self.running and cycle >= self.start_cycle + SWEEP_LEAD:
                flow = self._classify(port, port_index, cycle, purged)
                cell = self.flows[flow].queued
                candidate = None
                if cell is not None and cell.queue in ("wheel", "late") and all(cell is not item for item in moved) \
                        and cell.generation != self.flows[flow].generation and cell.due <= run_cycle \
                        and self.flows[flow].stale_since.get(cell.generation, cycle) <= cycle - 1 \
                        and (id(cell) in heads or not self._is_head(port, cell)):
                    candidate = cell
                port.classified = flow
                port.candidate = candidate
                port.candidate_in = cycle

            # an enabled first cell waits for a cycle without a choice or drop, and for the start's
            # last formation
            start_done = self.start_cycle is None or cycle >= self.start_cycle + self.flows_per_port + 2
            if not committed and dropped is None:
                for entry in [item for item in self.pending_enables
                              if item[0] < cycle and start_done and item[1].port == port_index]:
                    placed = run_cycle + PLACEMENT_DELAY
                    self._schedule_placement(placed, entry[1])
                    self.enable_placements[port_index] = self.absolute(placed)
                    self.pending_enables.remove(entry)

        # credit counters for the next cycle
        for port_index, port in enumerate(self.ports):
            if self.start_cycle == cycle or load_now[port_index]:
                port.credits = list(self.credit_init[port_index])
                if load_now[port_index]:
                    port.starve = [0] * NUM_CHANNELS
                self.credit_history[port_index][cycle + 1] = list(port.credits)
                continue
            for channel in range(NUM_CHANNELS):
                returned = sum(count for p, ch, count in self.returned_previous if p == port_index and ch == channel)
                value = port.credits[channel] - chosen_now[port_index][channel] + returned
                ceiling = self.credit_init[port_index][channel]
                if value > ceiling:
                    value = ceiling
                    self.credit_clamps[port_index].append((cycle, channel))
                    # the port counts one overflow a cycle, whatever its channels
                    if cycle not in self.credit_overflow[port_index][-1:]:
                        self.credit_overflow[port_index].append(cycle)
                port.credits[channel] = value
            self.credit_history[port_index][cycle + 1] = list(port.credits)

        if stopping and all(port.slot is None and (port.sending is None or port.sending.last_accept is not None)
                            for port in self.ports):
            self._flush()

        self.returned_previous = [entry for entry in returned_now if entry[0] < self.num_ports and entry[2]]
        for port_index in range(self.num_ports):
            self.placements.pop((port_index, cycle), None)
        self.cycle += 1

    def _start(self, cycle: int) -> None:
        self.running = True
        self.start_cycle = cycle
        self.stop_cycle = None
        self.n0 = cycle + self.flows_per_port + START_EXTRA
        for port in self.ports:
            port.sweep = 0
            port.candidate = None
            port.candidate_in = None
            port.classified = None

    def _start_flow(self, flow: int, cycle: int) -> None:
        state = self.flows[flow]
        if state.config.enable:
            state.generation += 1
            state.restart_profile()
            run_cycle = cycle - self.n0
            cell = self._form(flow, (state.config.start_offset & 0x3FFFF) << FRAC_BITS, run_cycle + 1)
            self._place(cell, run_cycle + PLACEMENT_DELAY, wheel=True)
            self.placements[(cell.port, cycle + PLACEMENT_DELAY)] = flow

    def _start_pending(self, cycle: int, flow: int) -> bool:
        """Whether the start still has to form the flow, in this cycle or later."""
        return self.running and self.start_cycle is not None \
            and cycle <= self.start_cycle + 2 + flow % self.flows_per_port

    def _schedule_placement(self, run_cycle: int, cell: TxCell) -> None:
        self.pending_cells.append((run_cycle, cell))
        self.placements[(cell.port, self.absolute(run_cycle))] = cell.flow

    def _write_may_proceed(self, cycle: int, flow: int) -> bool:
        """A flow write waits while an enable of its port is pending and in a cycle in which the port
        places a cell of another flow."""
        port = flow // self.flows_per_port
        if any(cell.port == port for _, cell in self.pending_enables):
            return False
        placement = self.enable_placements[port]
        if placement is not None and cycle <= placement - PLACEMENT_DELAY:
            return False
        placed = self.placements.get((port, cycle))
        return placed is None or placed == flow

    def _stale_candidate(self, cell: TxCell, cycle: int) -> bool:
        """A stale offer is dropped in a drop cycle from the third cycle after the write that made it stale."""
        state = self.flows[cell.flow]
        if cell.generation == state.generation:
            return False
        since = state.stale_since.get(cell.generation)
        return since is not None and since <= cycle - STALE_CANDIDATE_DELAY

    @staticmethod
    def _heads(port: PortState) -> set:
        heads = {id(entries[0][2]) for entries in port.wheel if entries}
        return heads | {id(queue[0]) for queue in port.late if queue}

    @staticmethod
    def _is_head(port: PortState, cell: TxCell) -> bool:
        if cell.queue == "wheel":
            return port.wheel[cell.channel][0][2] is cell
        return port.late[cell.channel][0] is cell

    def _record_choice(self, port, port_index, cycle, channel, source, cell, late_before, moved) -> None:
        self.choices.append(ChoiceRecord(
            cycle=cycle, port=port_index, channel=channel, source=source, cell=cell,
            wheel=sorted(entry[0] for entry in port.wheel[channel]),
            late_before=late_before[channel], moved=moved[channel] is not None))

    def _take_head(self, port: PortState, channel: int, source: str) -> TxCell:
        if source == "wheel":
            cell = heapq.heappop(port.wheel[channel])[2]
        else:
            cell = port.late[channel].popleft()
        self._unqueue(cell)
        return cell

    def _unqueue(self, cell: TxCell) -> None:
        cell.queue = None
        state = self.flows[cell.flow]
        if state.queued is cell:
            state.queued = None

    def _drop_from(self, port: PortState, cell: TxCell, cycle: int, run_cycle: int) -> None:
        port.last_drop = cycle
        self._drop(cell, cycle, run_cycle)

    def _purge(self, port: PortState, cell: TxCell, cycle: int, run_cycle: int) -> None:
        """Takes a stale cell out of its queue wherever it stands; the cells behind it keep their order."""
        channel = cell.channel
        if cell.queue == "wheel":
            entries = port.wheel[channel]
            port.wheel[channel] = [entry for entry in entries if entry[2] is not cell]
            heapq.heapify(port.wheel[channel])
        else:
            port.late[channel] = deque(item for item in port.late[channel] if item is not cell)
        self._unqueue(cell)
        self._drop_from(port, cell, cycle, run_cycle)

    def _classify(self, port: PortState, port_index: int, cycle: int, purged: TxCell) -> int:
        """The flow whose cell may be the purge candidate of this cycle."""
        written = self.port_writes.get((port_index, cycle - 2))
        if written is not None:
            return written
        if port.candidate is not None and port.candidate_in == cycle - 1 and purged is not port.candidate:
            return port.classified
        flow = port_index * self.flows_per_port + port.sweep
        port.sweep = (port.sweep + 1) % self.flows_per_port
        return flow

    def _choose(self, port: PortState, cell: TxCell, cycle: int, run_cycle: int, remaining: int) -> None:
        cell.chosen = cycle
        port.slot = cell
        planned = max(cell.due, run_cycle + FIRST_BEAT_DELAY, run_cycle + remaining)
        cell.planned = planned
        if getattr(cell, "kind", KIND_CONSTANT) == KIND_PACED:
            ideal = (planned + cell.beats) << FRAC_BITS
        else:
            ideal = cell.ideal + cell.gap
        following = self._form(cell.flow, ideal, run_cycle + 1)
        self._schedule_placement(run_cycle + PLACEMENT_DELAY, following)

    def _drop(self, cell: TxCell, cycle: int, run_cycle: int) -> None:
        self.dropped.append((cycle, cell))
        self.tx_dropped[cell.port].append(cycle)
        state = self.flows[cell.flow]
        state.in_scheduler = False
        if state.config.enable:
            following = self._form(cell.flow, cell.ideal, run_cycle + 1)
            self._schedule_placement(run_cycle + PLACEMENT_DELAY, following)

    def _first_accept(self, cell: TxCell, cycle: int) -> None:
        cell.first_accept = cycle
        # a slip counts from the due cycle in the run of its own cell
        slip = cycle - (cell.origin + cell.due)
        if slip < 0:
            self.violations.append(("early", cell))
        # a cell chosen before an entry write and accepted after it counts in the zeroed counters,
        # one accepted in the cycle of the write is counted before the counters are zeroed
        state = self.flows[cell.flow]
        if cell.generation == state.generation or state.written_in != cycle:
            state.slip.add(max(slip, 0))
        self.sent.append(cell)
        self.port_tx_cells[cell.port].append((cycle, cell.length))

    def _flow_write_now(self, cycle: int, flow: int, config: FlowConfig) -> None:
        state = self.flows[flow]
        had_cell = state.in_scheduler and self.running
        # the cell in the scheduler is stale from the first write after its formation
        state.stale_since.setdefault(state.generation, cycle)
        self.write_flow(flow, config)
        state.written_in = cycle
        self.port_writes[(flow // self.flows_per_port, cycle)] = flow
        if self._start_pending(cycle, flow):
            return
        if self.running and not had_cell and config.enable and self.n0 is not None:
            run_cycle = cycle - self.n0
            cell = self._form(flow, (run_cycle + 2 + (config.start_offset & 0x3FFFF)) << FRAC_BITS, run_cycle)
            self.pending_enables.append((cycle, cell))

    def run_until(self, cycle: int) -> None:
        while self.cycle < cycle:
            self.step()

    def credits_at(self, cycle: int, port: int):
        """C(cycle) per channel, the value a choice in cycle would use."""
        history = self.credit_history[port]
        if cycle in history:
            return history[cycle]
        earlier = [when for when in history if when <= cycle]
        return history[max(earlier)] if earlier else [0] * NUM_CHANNELS

    def _flush(self) -> None:
        self.running = False
        # a cell that was formed but never sent gives its sequence number back, so a flow's sent
        # cells stay gapless across runs, as the cell count identity of the sequence checker needs
        waiting = [cell for _, cell in self.pending_cells]
        for port in self.ports:
            for channel in range(NUM_CHANNELS):
                waiting += [entry[2] for entry in port.wheel[channel]] + port.holding[channel] + list(port.late[channel])
        for cell in waiting:
            state = self.flows[cell.flow]
            if cell.generation == state.generation:
                state.next_seq = cell.seq
        for port in self.ports:
            port.wheel = [[] for _ in range(NUM_CHANNELS)]
            port.holding = [[] for _ in range(NUM_CHANNELS)]
            port.late = [deque() for _ in range(NUM_CHANNELS)]
        self.pending_cells = []
        self.pending_enables = []
        self.enable_placements = [None] * self.num_ports
        self.placements = {key: flow for key, flow in self.placements.items() if key[1] <= self.cycle}
        for state in self.flows:
            state.in_scheduler = False
            state.queued = None
