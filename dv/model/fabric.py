import random
from collections import deque
from dataclasses import dataclass

from .cell import BEAT_BYTES, MAX_BEATS, decode_header, to_beats

MISDELIVERY_SPAN = 64
MISDELIVERY_LIMIT = 8

DROP = "drop"
DUPLICATE = "duplicate"
HOLD = "hold"
MISROUTE = "misroute"
FLIP_HEADER = "flip_header"
FLIP_STAMP = "flip_stamp"
FLIP_PAYLOAD = "flip_payload"
FLIP_TRAILER = "flip_trailer"
TRUNCATE = "truncate"
BAD_KEEP = "bad_keep"
OVERLONG = "overlong"
WITHHOLD = "withhold"


@dataclass
class FabricSettings:
    delay: int = 8
    jitter: int = 0
    credit_delay: int = 4
    drop: float = 0.0
    duplicate: float = 0.0
    reorder: float = 0.0
    reorder_depth: int = 4
    beyond: float = 0.0
    misroute: float = 0.0
    flip_header: float = 0.0
    flip_payload: float = 0.0
    flip_trailer: float = 0.0
    withhold: float = 0.0
    misdelivery_budget: int = 4


@dataclass
class Delivery:
    port: int
    earliest: int
    beats: list
    flow: int = None
    seq: int = None
    actions: tuple = ()
    bank: int = None
    misroute_to: int = None
    # idle cycles before each beat after the first, or none to leave them to the driver
    gaps: tuple = None


@dataclass
class Held:
    delivery: Delivery
    flow: int
    release_after: int


class Fabric:
    """Cell switch between transmitters and receivers with impairments and credit returns."""

    def __init__(self, num_ports: int, window: int, seed: int = 1, settings: FabricSettings = None):
        self.num_ports = num_ports
        self.window = window
        self.random = random.Random(seed)
        self.settings = settings or FabricSettings()
        self.script = {}
        self.queues = [deque() for _ in range(num_ports)]
        self.recent = [deque(maxlen=MISDELIVERY_SPAN - 1) for _ in range(num_ports)]
        self.held = []
        self.forwarded = {}
        self.credits = []
        self.withheld = []
        self.log = []

    def plan(self, tag: int, seq: int, *actions, **options) -> None:
        """Scripted actions for one cell, keyed by receive tag and sequence."""
        self.script[(tag, seq)] = (actions, options)

    def _random_actions(self):
        settings = self.settings
        actions = []
        draw = self.random.random
        if draw() < settings.drop:
            return [DROP]
        if draw() < settings.duplicate:
            actions.append(DUPLICATE)
        if draw() < settings.beyond:
            actions.append(HOLD)
        elif draw() < settings.reorder:
            actions.append(HOLD)
        if draw() < settings.misroute:
            actions.append(MISROUTE)
        if draw() < settings.flip_header:
            actions.append(FLIP_HEADER)
        if draw() < settings.flip_payload:
            actions.append(FLIP_PAYLOAD)
        if draw() < settings.flip_trailer:
            actions.append(FLIP_TRAILER)
        if draw() < settings.withhold:
            actions.append(WITHHOLD)
        return actions

    def transmit(self, port: int, last_cycle: int, cell: bytes, bank: int) -> None:
        """A cell whose last beat left transmitter port in last_cycle."""
        header = decode_header(cell)
        key = (header.tag, header.seq)
        if key in self.script:
            actions, options = self.script.pop(key)
        else:
            actions, options = self._random_actions(), {}
        actions = list(actions)
        self.log.append((port, last_cycle, header.tag, header.seq, tuple(actions)))

        if WITHHOLD in actions:
            self.withheld.append((last_cycle, port, header.channel))
        else:
            self.credits.append((last_cycle + self.settings.credit_delay, port, header.channel, 1))

        self._count_forwarded(header.tag)
        if DROP in actions:
            self._release(header.tag, last_cycle + self.settings.delay)
            return

        beats = to_beats(self._impair(cell, actions))
        beats = self._reframe(beats, actions)
        earliest = last_cycle + self.settings.delay + self.random.randint(0, self.settings.jitter)
        earliest += options.get("delay", 0)
        delivery = Delivery(bank, earliest, beats, header.tag, header.seq, tuple(actions), bank)
        if MISROUTE in actions:
            delivery.misroute_to = options.get("to", (bank + 1) % self.num_ports)

        if HOLD in actions:
            depth = options.get("depth", self.settings.reorder_depth)
            if "depth" not in options and self.random.random() < self.settings.beyond:
                depth = self.window + 1 + self.random.randint(0, 4)
            self.held.append(Held(delivery, header.tag, self.forwarded.get(header.tag, 0) + depth))
        else:
            self._enqueue(delivery)
        if DUPLICATE in actions:
            copy = Delivery(bank, earliest, list(beats), header.tag, header.seq, ("copy",), bank)
            hold = options.get("copy_depth")
            if hold is None:
                self._enqueue(copy)
            else:
                self.held.append(Held(copy, header.tag, self.forwarded.get(header.tag, 0) + hold))
        self._release(header.tag, earliest)

    def _count_forwarded(self, tag: int) -> None:
        self.forwarded[tag] = self.forwarded.get(tag, 0) + 1

    def _release(self, tag: int, now: int) -> None:
        count = self.forwarded.get(tag, 0)
        ready = [held for held in self.held if held.flow == tag and count >= held.release_after]
        for held in ready:
            self.held.remove(held)
            held.delivery.earliest = max(held.delivery.earliest, now)
            self._enqueue(held.delivery)

    def flush(self, now: int) -> None:
        """Release every held cell, in hold order."""
        for held in list(self.held):
            held.delivery.earliest = max(held.delivery.earliest, now)
            self._enqueue(held.delivery)
        self.held = []

    def _may_misdeliver(self, port: int) -> bool:
        return sum(self.recent[port]) < self.settings.misdelivery_budget

    def _enqueue(self, delivery: Delivery) -> None:
        # the misdelivery budget is checked here, in the order cells will reach the receiver
        other = delivery.misroute_to
        if other is not None and other != delivery.bank and self._may_misdeliver(other):
            delivery.port = other
        misdelivered = delivery.port != delivery.bank and FLIP_HEADER not in delivery.actions
        self.queues[delivery.port].append(delivery)
        self.recent[delivery.port].append(int(misdelivered))

    def _impair(self, cell: bytes, actions) -> bytes:
        data = bytearray(cell)
        length = len(cell)
        regions = {
            FLIP_HEADER: (0, 21),
            FLIP_STAMP: (23, 32),
            FLIP_PAYLOAD: (32, length - 4),
            FLIP_TRAILER: (length - 4, length),
        }
        for action, (low, high) in regions.items():
            if action in actions:
                bit = self.random.randrange(8 * low, 8 * high)
                data[bit // 8] ^= 1 << (bit % 8)
        return bytes(data)

    def _reframe(self, beats, actions):
        beats = list(beats)
        if TRUNCATE in actions and len(beats) > 1:
            beats = beats[:-1]
            tdata, tkeep, _ = beats[-1]
            beats[-1] = (tdata, tkeep, True)
        if BAD_KEEP in actions:
            tdata, tkeep, tlast = beats[-1]
            beats[-1] = (tdata, tkeep >> 1 if tkeep > 1 else 0xFFFF_FFFF, tlast)
        if OVERLONG in actions:
            tdata, tkeep, _ = beats[-1]
            beats[-1] = (tdata, (1 << BEAT_BYTES) - 1, False)
            while len(beats) < MAX_BEATS + 2:
                beats.append((0, (1 << BEAT_BYTES) - 1, False))
            beats[-1] = (0, (1 << BEAT_BYTES) - 1, True)
        return beats

    def take_credits(self):
        credits, self.credits = self.credits, []
        return credits
