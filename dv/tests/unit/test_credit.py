"""Credit manager against a cycle model: recurrence, clamp, sideband, starvation and resync."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

TOPLEVEL = "jtg_credit_harness"
SOURCES = ["dv/tests/unit/jtg_credit_harness.sv", "formal/jtg_credit_port_props.sv"]
INCLUDES = ["formal"]
PARAMETER_SETS = [dict(NUM_PORTS=2), dict(NUM_PORTS=8)]

CLOCK_PS = 2604
CYCLES = 8000
CHANNELS = 8
CREDIT_BITS = 12
TIMEOUT_BITS = 24
DRAIN_BITS = 16
IDLE, STOP, DRAIN, LOAD = range(4)


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * bits)
    return word


def unpack(value, bits, count):
    return [(value >> (index * bits)) & ((1 << bits) - 1) for index in range(count)]


class Port:
    def __init__(self):
        self.count = [0] * CHANNELS
        self.timer = [0] * CHANNELS
        self.reported = [False] * CHANNELS
        self.phase = IDLE
        self.drain = 0


class Model:
    """State of cycle c, stepped with the inputs of cycle c."""

    def __init__(self, ports):
        self.ports = [Port() for _ in range(ports)]
        self.pending = None
        self.running = False
        self.overflow = [False] * ports
        self.starved = False

    def step(self, inputs):
        overflow = [False] * len(self.ports)
        starved = False
        load_all = inputs["running"] and not self.running
        for index, port in enumerate(self.ports):
            resync_load = port.phase == LOAD
            load = load_all or resync_load
            for ch in range(CHANNELS):
                ceiling = inputs["init"][index][ch]
                starving = inputs["offer"][index][ch] and port.count[ch] == 0
                # starvation timer of this cycle
                if resync_load or not starving:
                    hit = False
                    port.timer[ch] = 0
                    port.reported[ch] = False
                else:
                    following = min(port.timer[ch] + 1, (1 << TIMEOUT_BITS) - 1)
                    timeout = inputs["timeout"][index][ch]
                    hit = not port.reported[ch] and timeout != 0 and following >= timeout
                    port.timer[ch] = following
                    port.reported[ch] = port.reported[ch] or hit
                starved = starved or hit
                # counter
                if load:
                    port.count[ch] = ceiling
                    continue
                total = port.count[ch]
                if inputs["consume"][index] == ch:
                    assert total > 0
                    total -= 1
                if self.pending and self.pending[0] == index and self.pending[1] == ch:
                    total += self.pending[2]
                if total > ceiling:
                    total = ceiling
                    overflow[index] = True
                port.count[ch] = total
            # phase
            if port.phase == IDLE:
                if inputs["resync"][index]:
                    port.phase = STOP
            elif port.phase == STOP:
                if inputs["idle"][index]:
                    port.drain = inputs["drain"][index]
                    port.phase = LOAD if port.drain == 0 else DRAIN
            elif port.phase == DRAIN:
                if port.drain == 1:
                    port.phase = LOAD
                port.drain -= 1
            else:
                port.phase = IDLE
        transfer = inputs["transfer"]
        self.pending = transfer if transfer and transfer[0] < len(self.ports) and transfer[2] else None
        self.running = inputs["running"]
        self.overflow = overflow
        self.starved = starved


class Bench:
    """Drives one cycle at a time and checks every output against the model.

    credit_next_ok_o of cycle c is compared with the counter that the model
    gives for cycle c + 1, on every channel not chosen in c, unless c loads
    at run start.
    """

    def __init__(self, dut, ports):
        self.dut = dut
        self.model = Model(ports)
        self.cycle = 0
        self.init_zero = None
        self.seen = {"overflow": 0, "starved": 0, "resync": 0, "empty": 0, "next": 0, "early": 0,
                     "ceiling": 0}

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("init_done_i", "credit_tdata_i", "credit_tvalid_i", "running_i", "credit_init_i",
                     "starve_timeout_i", "drain_time_i", "resync_i", "consume_valid_i",
                     "consume_channel_i", "offer_i", "port_idle_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        dut.init_done_i.value = 1

    async def step(self, inputs):
        """Checks the outputs of this cycle, then applies its inputs."""
        dut = self.dut
        model = self.model
        ports = len(model.ports)
        cycle = self.cycle
        await FallingEdge(dut.clk_i)

        # outputs of cycle c
        ok = dut.credit_ok_o.value.to_unsigned()
        counts = unpack(dut.credit_count_o.value.to_unsigned(), CREDIT_BITS, ports * CHANNELS)
        phases = unpack(dut.resync_phase_o.value.to_unsigned(), 2, ports)
        quiesce = dut.quiesce_o.value.to_unsigned()
        for index, port in enumerate(model.ports):
            for ch in range(CHANNELS):
                flat = index * CHANNELS + ch
                assert counts[flat] == port.count[ch], f"count {index}.{ch} in {cycle}"
                assert (ok >> flat) & 1 == (port.count[ch] > 0), f"credit_ok {index}.{ch} in {cycle}"
            assert phases[index] == port.phase, f"phase of port {index} in {cycle}"
            assert (quiesce >> index) & 1 == (port.phase != IDLE), f"quiesce of port {index} in {cycle}"
        assert unpack(dut.overflow_o.value.to_unsigned(), 1, ports) == [int(v) for v in model.overflow], cycle
        assert int(dut.overflow_error_o.value) == any(model.overflow), cycle
        assert int(dut.starved_error_o.value) == model.starved, cycle
        self.seen["overflow"] += any(model.overflow)
        self.seen["starved"] += model.starved
        assert int(dut.credit_tready_o.value) == 1

        # inputs of cycle c
        dut.running_i.value = int(inputs["running"])
        dut.credit_init_i.value = pack([value for row in inputs["init"] for value in row], CREDIT_BITS)
        dut.starve_timeout_i.value = pack([value for row in inputs["timeout"] for value in row], TIMEOUT_BITS)
        dut.drain_time_i.value = pack(inputs["drain"], DRAIN_BITS)
        dut.consume_valid_i.value = pack([int(ch is not None) for ch in inputs["consume"]], 1)
        dut.consume_channel_i.value = pack([ch or 0 for ch in inputs["consume"]], 3)
        dut.offer_i.value = pack([int(bit) for row in inputs["offer"] for bit in row], 1)
        dut.resync_i.value = pack([int(bit) for bit in inputs["resync"]], 1)
        dut.port_idle_i.value = pack([int(bit) for bit in inputs["idle"]], 1)
        transfer = inputs["transfer"]
        if transfer:
            port, channel, count = transfer
            dut.credit_tdata_i.value = (count << 8) | (port << 3) | channel
        dut.credit_tvalid_i.value = int(transfer is not None)
        self.seen["resync"] += sum(inputs["resync"])
        # the early flag tests the ceiling of this cycle after its flop
        await Timer(1, unit="ps")
        next_ok = dut.credit_next_ok_o.value.to_unsigned()

        # early flag against the counter of cycle c + 1
        start_load = inputs["running"] and not model.running
        init_zero = [[value == 0 for value in row] for row in inputs["init"]]
        model.step(dict(inputs, init=[row[:] for row in inputs["init"]]))
        for index, port in enumerate(model.ports):
            for ch in range(CHANNELS):
                if start_load or inputs["consume"][index] == ch:
                    continue
                changed = self.init_zero is not None and init_zero[index][ch] != self.init_zero[index][ch]
                flat = index * CHANNELS + ch
                expected = port.count[ch] > 0
                assert (next_ok >> flat) & 1 == expected, f"credit_next_ok {index}.{ch} in {cycle}"
                self.seen["next"] += 1
                self.seen["ceiling"] += changed
                self.seen["early"] += expected and not (ok >> flat) & 1
        self.init_zero = init_zero
        self.cycle += 1


def quiet_inputs(ports, init, running=True):
    return dict(running=running, init=init, timeout=[[0] * CHANNELS for _ in range(ports)],
                drain=[0] * ports, consume=[None] * ports, transfer=None,
                offer=[[False] * CHANNELS for _ in range(ports)], resync=[False] * ports,
                idle=[True] * ports)


@cocotb.test()
async def test_credit_model(dut):
    """Random consumes, returns, offers and resyncs against the model."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    model = bench.model
    seen = bench.seen
    ceilings = [[random.randint(0, 12) for _ in range(CHANNELS)] for _ in range(ports)]
    timeouts = [[random.choice([0, 1, 3, 20]) for _ in range(CHANNELS)] for _ in range(ports)]
    drains = [random.randint(0, 6) for _ in range(ports)]
    running = False
    for cycle in range(CYCLES):
        if cycle % 1500 == 10:
            running = not running
        if random.random() < 0.002:
            ceilings[random.randrange(ports)][random.randrange(CHANNELS)] = random.randint(0, 12)
        consume = []
        for index, port in enumerate(model.ports):
            choices = [ch for ch in range(CHANNELS) if port.count[ch] > 0]
            if port.phase == IDLE and choices and random.random() < 0.5:
                consume.append(random.choice(choices))
            else:
                consume.append(None)
            seen["empty"] += not choices
        transfer = None
        if random.random() < 0.3:
            transfer = (random.randrange(8), random.randrange(CHANNELS),
                        random.choice([0, 1, 1, 2, 3, random.randrange(256)]))
        offer = [[random.random() < 0.7 for _ in range(CHANNELS)] for _ in range(ports)]
        resync = [random.random() < 0.01 for _ in range(ports)]
        idle = [random.random() < 0.3 for _ in range(ports)]
        await bench.step(dict(running=running, init=ceilings, timeout=timeouts, drain=drains,
                              consume=consume, transfer=transfer, offer=offer, resync=resync, idle=idle))
    assert all(value for name, value in seen.items() if name != "ceiling"), seen


@cocotb.test()
async def test_credit_next_ok_ceiling_writes(dut):
    """credit_next_ok_o against C(c + 1) > 0 in every cycle while ceilings are written to and from 0."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    model = bench.model
    seen = bench.seen
    ceilings = [[random.choice([0, 2]) for _ in range(CHANNELS)] for _ in range(ports)]
    await bench.step(quiet_inputs(ports, ceilings, running=False))
    await bench.step(quiet_inputs(ports, ceilings))
    rises = falls = 0
    for cycle in range(3000):
        ceilings = [row[:] for row in ceilings]
        for index in range(ports):
            for ch in range(CHANNELS):
                if random.random() < 0.1:
                    ceilings[index][ch] = random.choice([0, 0, 1, 2, 3, 9])
        consume = []
        for index, port in enumerate(model.ports):
            choices = [ch for ch in range(CHANNELS) if port.count[ch] > 0]
            consume.append(random.choice(choices) if choices and random.random() < 0.5 else None)
        transfer = None
        if random.random() < 0.6:
            transfer = (random.randrange(ports), random.randrange(CHANNELS), random.choice([0, 1, 1, 2, 5]))
        counts = [port.count[:] for port in model.ports]
        await bench.step(dict(quiet_inputs(ports, ceilings), consume=consume, transfer=transfer))
        for index, port in enumerate(model.ports):
            for ch in range(CHANNELS):
                rises += counts[index][ch] == 0 and port.count[ch] > 0
                falls += counts[index][ch] > 0 and port.count[ch] == 0 and consume[index] != ch
    assert seen["ceiling"] > 100 and rises and falls, (seen, rises, falls)


@cocotb.test()
async def test_credit_next_ok_positions(dut):
    """A return in every cycle from c - 4 to c + 3 around a choice in c and around a resync load."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    port = ports - 1
    channel = 5
    init = [[1] * CHANNELS for _ in range(ports)]
    init[port][channel] = 2

    def inputs(**changes):
        values = quiet_inputs(ports, init)
        values.update(changes)
        return values

    async def idle_cycles(count):
        for _ in range(count):
            await bench.step(inputs())

    def count():
        return bench.model.ports[port].count[channel]

    def consume_here():
        consume = [None] * ports
        consume[port] = channel
        return consume

    async def drain_to_zero():
        while count() > 0:
            await bench.step(inputs(consume=consume_here()))
            await idle_cycles(2)

    # run start loads every counter
    await idle_cycles(3)
    await bench.step(inputs(running=True))
    await idle_cycles(4)

    # a choice from one credit and from two
    for before in (1, 2):
        for offset in range(-4, 4):
            await drain_to_zero()
            await bench.step(inputs(transfer=(port, channel, before)))
            await idle_cycles(2)
            assert count() == before
            # a second choice two cycles later, as the pipelined scheduler may commit
            for relative in range(-4, 6):
                changes = {}
                if relative == 0 or (relative == 2 and count() > 0):
                    changes["consume"] = consume_here()
                if relative == offset:
                    changes["transfer"] = (port, channel, 1)
                await bench.step(inputs(**changes))
            await idle_cycles(3)

    # resynchronization load with and without a drain phase
    for drain in (0, 2):
        for offset in range(-4, 4):
            await drain_to_zero()
            await bench.step(inputs(resync=[index == port for index in range(ports)],
                                    drain=[drain] * ports))
            # STOP lasts one cycle on an idle port, then DRAIN, then LOAD
            load_cycle = 1 + drain
            for step_index in range(load_cycle + 4):
                relative = step_index - load_cycle
                changes = dict(drain=[drain] * ports)
                if relative == 0:
                    assert bench.model.ports[port].phase == LOAD
                if relative == offset:
                    changes["transfer"] = (port, channel, 1)
                if relative == 1:
                    assert bench.model.ports[port].phase == IDLE
                    changes["consume"] = consume_here()
                await bench.step(inputs(**changes))
            await idle_cycles(3)
    assert bench.seen["next"] and bench.seen["early"] and bench.seen["resync"], bench.seen
