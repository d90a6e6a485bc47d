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


@cocotb.test()
async def test_credit_model(dut):
    """Random consumes, returns, offers and resyncs against the model."""
    ports = int(dut.NUM_PORTS.value)
    dut.rst_ni.value = 0
    for name in ("init_done_i", "credit_tdata_i", "credit_tvalid_i", "running_i", "credit_init_i",
                 "starve_timeout_i", "drain_time_i", "resync_i", "consume_valid_i", "consume_channel_i",
                 "offer_i", "port_idle_i"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.init_done_i.value = 1

    model = Model(ports)
    ceilings = [[random.randint(0, 12) for _ in range(CHANNELS)] for _ in range(ports)]
    timeouts = [[random.choice([0, 1, 3, 20]) for _ in range(CHANNELS)] for _ in range(ports)]
    drains = [random.randint(0, 6) for _ in range(ports)]
    running = False
    seen = {"overflow": 0, "starved": 0, "resync": 0, "empty": 0}
    for cycle in range(CYCLES):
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
        seen["overflow"] += any(model.overflow)
        seen["starved"] += model.starved
        assert int(dut.credit_tready_o.value) == 1

        # inputs of cycle c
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
        seen["resync"] += sum(resync)

        dut.running_i.value = int(running)
        dut.credit_init_i.value = pack([value for row in ceilings for value in row], CREDIT_BITS)
        dut.starve_timeout_i.value = pack([value for row in timeouts for value in row], TIMEOUT_BITS)
        dut.drain_time_i.value = pack(drains, DRAIN_BITS)
        dut.consume_valid_i.value = pack([int(ch is not None) for ch in consume], 1)
        dut.consume_channel_i.value = pack([ch or 0 for ch in consume], 3)
        dut.offer_i.value = pack([int(bit) for row in offer for bit in row], 1)
        dut.resync_i.value = pack([int(bit) for bit in resync], 1)
        dut.port_idle_i.value = pack([int(bit) for bit in idle], 1)
        if transfer:
            port, channel, count = transfer
            dut.credit_tdata_i.value = (count << 8) | (port << 3) | channel
        dut.credit_tvalid_i.value = int(transfer is not None)

        model.step(dict(running=running, init=[row[:] for row in ceilings], timeout=timeouts, drain=drains,
                        consume=consume, transfer=transfer, offer=offer, resync=resync, idle=idle))
    assert seen["overflow"] and seen["starved"] and seen["resync"] and seen["empty"], seen
