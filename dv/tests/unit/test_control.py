"""Register file, time base and events on jtg_top through the AXI4-Lite slave."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from env.regmap import HEADER, RegisterMap, parse_header_text
from model.timebase import TimeBase

PARAMETER_SETS = [
    dict(NUM_PORTS=2, FLOWS_PER_PORT=64, WINDOW=32),
    dict(NUM_PORTS=8, FLOWS_PER_PORT=512, WINDOW=64),
]
TIMEOUT_S = 600

CLOCK_PS = 2604
INIT_CYCLES = 1024
OKAY = 0
SLVERR = 2
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
# bits of time_events_t, start first
EVENT_BITS = {"start": 3, "stop": 2, "apply": 1, "snapshot": 0}
EVENT_CONTROL = {"start": "ARM_START", "stop": "ARM_STOP", "apply": "ARM_APPLY", "snapshot": "ARM_SNAPSHOT"}
EVENT_STATUS = {"start": "START_ARMED", "stop": "STOP_ARMED", "apply": "APPLY_ARMED", "snapshot": "SNAP_ARMED"}
EVENT_TIME = {"start": "START_TIME", "stop": "STOP_TIME", "apply": "APPLY_TIME", "snapshot": "SNAP_TIME"}

REGS = RegisterMap.load()
MACROS = parse_header_text(HEADER.read_text())


def param(dut, name: str) -> int:
    return int(getattr(dut, name).value)


class Bench:
    """Cycle-exact AXI4-Lite master. Cycle n is the period after edge n + 1."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = -3
        self.ports = param(dut, "NUM_PORTS")
        self.flows = param(dut, "FLOWS_PER_PORT")
        self.window = param(dut, "WINDOW")
        self.events = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("s_axil_awaddr_i", "s_axil_awprot_i", "s_axil_awvalid_i", "s_axil_wdata_i", "s_axil_wstrb_i",
                     "s_axil_wvalid_i", "s_axil_araddr_i", "s_axil_arprot_i", "s_axil_arvalid_i", "tx_tready_i",
                     "rx_tdata_i", "rx_tkeep_i", "rx_tlast_i", "rx_tvalid_i", "credit_tdata_i", "credit_tvalid_i"):
            getattr(dut, name).value = 0
        dut.s_axil_bready_i.value = 1
        dut.s_axil_rready_i.value = 1
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        self.check_quiet("in reset")
        dut.rst_ni.value = 1
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.watch_events())

    async def count_cycles(self):
        edges = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            edges += 1
            self.cycle = edges - 2

    async def watch_events(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            value = self.dut.u_timebase.events_o.value.to_unsigned()
            for name, bit in EVENT_BITS.items():
                if (value >> bit) & 1:
                    self.events.append((name, self.cycle))

    def check_quiet(self, when: str):
        dut = self.dut
        for name in ("s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o", "s_axil_bvalid_o",
                     "s_axil_rvalid_o", "credit_tready_o", "irq_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high {when}"
        assert dut.tx_tvalid_o.value.to_unsigned() == 0, f"tx_tvalid_o high {when}"
        assert dut.rx_tready_o.value.to_unsigned() == 0, f"rx_tready_o high {when}"

    async def until(self, cycle: int):
        """Returns at the falling edge inside the given cycle."""
        await FallingEdge(self.dut.clk_i)
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk_i)

    def time_word(self):
        value = self.dut.u_timebase.time_o.value.to_unsigned()
        return value & ((1 << 48) - 1)

    async def write(self, address: int, data: int, at_cycle: int = None, w_lag: int = 0):
        """Returns (bresp, cycle both halves were accepted, cycle BVALID rose)."""
        dut = self.dut
        if at_cycle is None:
            await FallingEdge(dut.clk_i)
        else:
            await self.until(at_cycle)
        aw_cycle = w_cycle = None
        lag = 0
        while aw_cycle is None or w_cycle is None:
            drive_aw = aw_cycle is None
            drive_w = w_cycle is None and lag >= w_lag
            dut.s_axil_awvalid_i.value = int(drive_aw)
            dut.s_axil_awaddr_i.value = address
            dut.s_axil_wvalid_i.value = int(drive_w)
            dut.s_axil_wdata_i.value = data & MASK32
            dut.s_axil_wstrb_i.value = 0xF
            if drive_aw and int(dut.s_axil_awready_o.value):
                aw_cycle = self.cycle
            if drive_w and int(dut.s_axil_wready_o.value):
                w_cycle = self.cycle
            lag += 1
            await FallingEdge(dut.clk_i)
        dut.s_axil_awvalid_i.value = 0
        dut.s_axil_wvalid_i.value = 0
        while not int(dut.s_axil_bvalid_o.value):
            await FallingEdge(dut.clk_i)
        return int(dut.s_axil_bresp_o.value), max(aw_cycle, w_cycle), self.cycle

    async def read(self, address: int, at_cycle: int = None):
        """Returns (data, rresp, cycle the address was accepted)."""
        dut = self.dut
        if at_cycle is None:
            await FallingEdge(dut.clk_i)
        else:
            await self.until(at_cycle)
        dut.s_axil_araddr_i.value = address
        dut.s_axil_arvalid_i.value = 1
        while not int(dut.s_axil_arready_o.value):
            await FallingEdge(dut.clk_i)
        accepted = self.cycle
        await FallingEdge(dut.clk_i)
        dut.s_axil_arvalid_i.value = 0
        while not int(dut.s_axil_rvalid_o.value):
            await FallingEdge(dut.clk_i)
        return dut.s_axil_rdata_o.value.to_unsigned(), int(dut.s_axil_rresp_o.value), accepted

    async def read_ok(self, address: int) -> int:
        data, resp, _ = await self.read(address)
        assert resp == OKAY, f"read of {address:#06x} answered {resp}"
        return data

    async def write_ok(self, address: int, data: int) -> int:
        resp, _, bvalid = await self.write(address, data)
        assert resp == OKAY, f"write of {address:#06x} answered {resp}"
        return bvalid

    async def wait_init(self):
        await self.until(INIT_CYCLES + 1)


async def bench_started(dut) -> Bench:
    bench = Bench(dut)
    await bench.start()
    return bench


def addr(name: str, **where) -> int:
    return REGS.address(name, **where)


@cocotb.test()
async def test_reset_values_and_access(dut):
    """Reset values, read-back of every writable field and read-only registers."""
    bench = await bench_started(dut)
    await bench.until(0)
    bench.check_quiet("in cycle 0")

    expected = {
        "ID": 0x4A54_4701, "STATUS": 0, "CONTROL": 0, "TIME_HI": 0, "EPOCH": 0, "RUN_CYCLE_HI": 0,
        "INC_FRAC": 0xAAAA_AAAB, "INC_INT": 0x0002_9AAA, "STEP_LO": 0, "STEP_HI": 0, "ERR": 0,
        "ERR_MASK": 0, "IRQ_STATUS": 0, "TBL_CMD": 0, "TBL_INDEX": 0,
        "PARAMS": bench.ports | (bench.flows << 8) | (bench.window << 24),
    }
    for name in EVENT_TIME.values():
        expected[name + "_LO"] = expected[name + "_HI"] = 0
    for name, value in expected.items():
        assert await bench.read_ok(addr(name)) == value, name
    for word in range(16):
        assert await bench.read_ok(addr("TBL_DATA", index=word)) == 0
    for port in range(bench.ports):
        for name in ("TX_CORR_LO", "TX_CORR_HI", "RX_CORR_LO", "RX_CORR_HI", "HIST_BASE_LO", "HIST_BASE_HI",
                     "HIST_SHIFT", "DRAIN_TIME", "RESYNC"):
            assert await bench.read_ok(addr(name, port=port)) == 0, (name, port)
        for channel in (0, 7):
            for name in ("CREDIT_INIT", "CREDIT_COUNT", "STARVE_TIMEOUT"):
                assert await bench.read_ok(addr(name, port=port, channel=channel)) == 0, (name, port)

    # writable fields
    masks = {
        "START_TIME_LO": MASK32, "STOP_TIME_HI": MASK32, "APPLY_TIME_LO": MASK32, "SNAP_TIME_HI": MASK32,
        "STEP_LO": MASK32, "STEP_HI": MASK32, "ERR_MASK": MACROS["JTG_ERR_ALL"], "TBL_INDEX": MACROS["JTG_TBL_INDEX_MASK"],
    }
    for name, mask in masks.items():
        value = random.getrandbits(32) | 1
        await bench.write_ok(addr(name), value)
        assert await bench.read_ok(addr(name)) == value & mask, name
    await bench.write_ok(addr("ERR_MASK"), 0)
    port = bench.ports - 1
    port_masks = {
        "TX_CORR_LO": MASK32, "TX_CORR_HI": MASK32, "RX_CORR_LO": MASK32, "RX_CORR_HI": MASK32,
        "HIST_BASE_LO": MASK32, "HIST_BASE_HI": MACROS["JTG_HIST_BASE_HI_MASK"],
        "HIST_SHIFT": MACROS["JTG_HIST_SHIFT_MASK"], "DRAIN_TIME": MACROS["JTG_DRAIN_TIME_MASK"],
    }
    for name, mask in port_masks.items():
        value = random.getrandbits(32)
        await bench.write_ok(addr(name, port=port), value)
        assert await bench.read_ok(addr(name, port=port)) == value & mask, name
        if port > 0:
            assert await bench.read_ok(addr(name, port=0)) == 0, f"{name} of port {port} reached port 0"
    for name, mask in (("CREDIT_INIT", MACROS["JTG_CREDIT_MASK"]), ("STARVE_TIMEOUT", MACROS["JTG_STARVE_TIMEOUT_MASK"])):
        value = random.getrandbits(32)
        await bench.write_ok(addr(name, port=port, channel=5), value)
        assert await bench.read_ok(addr(name, port=port, channel=5)) == value & mask, name
        assert await bench.read_ok(addr(name, port=port, channel=4)) == 0, name

    # read-only registers keep their value and answer OKAY
    for name in ("ID", "PARAMS", "TIME_HI", "EPOCH", "IRQ_STATUS"):
        before = await bench.read_ok(addr(name))
        await bench.write_ok(addr(name), 0x5A5A_5A5A)
        assert await bench.read_ok(addr(name)) == before, name
    assert await bench.read_ok(addr("CONTROL")) == 0


@cocotb.test()
async def test_slverr(dut):
    """Unmapped addresses and the blocks of missing ports answer SLVERR and change nothing."""
    bench = await bench_started(dut)
    # the first cycle of INIT_DONE, the cycle before is in test_err_and_irq
    data, _, cycle = await bench.read(addr("STATUS"), at_cycle=INIT_CYCLES)
    assert cycle == INIT_CYCLES and data == REGS.mask("STATUS", "INIT_DONE")

    unmapped = [0x0068, 0x007C, 0x00C0, 0x00FC, 0x0124, 0x013C, 0x0300, 0x0500, 0x0700, 0x0900, 0x0FFC,
                0x1000, 0x8000, 0xFFFC]
    for port in range(bench.ports, 8):
        unmapped += [addr("TX_CORR_LO", port=port), addr("RESYNC", port=port),
                     addr("CREDIT_INIT", port=port, channel=0), addr("CREDIT_COUNT", port=port, channel=3),
                     addr("STARVE_TIMEOUT", port=port, channel=7)]
    for address in unmapped:
        _, resp, _ = await bench.read(address)
        assert resp == SLVERR, f"read of {address:#06x}"
        resp, _, _ = await bench.write(address, MASK32)
        assert resp == SLVERR, f"write of {address:#06x}"
    # nothing was written, including aliases of port 0
    for name in ("TX_CORR_LO", "RESYNC"):
        assert await bench.read_ok(addr(name, port=0)) == 0
    assert await bench.read_ok(addr("CREDIT_INIT", port=0, channel=0)) == 0
    assert await bench.read_ok(addr("ERR")) == 0

    # byte lanes are ignored, and AW and W may come in any order
    resp, accepted, bvalid = await bench.write(addr("STEP_LO") | 2, 0x1234_5678, w_lag=3)
    assert resp == OKAY and bvalid > accepted
    assert await bench.read_ok(addr("STEP_LO") | 1) == 0x1234_5678


@cocotb.test()
async def test_time_reads_inc_and_step(dut):
    """TIME_LO, TIME_HI and EPOCH against T(n) while INC commits and steps land in cycle b + 4."""
    bench = await bench_started(dut)
    model = TimeBase()

    async def check_time(at_cycle: int):
        low, resp, cycle = await bench.read(addr("TIME_LO"), at_cycle=at_cycle)
        assert resp == OKAY
        assert cycle == at_cycle, f"read accepted in {cycle}, wanted {at_cycle}"
        assert low == model.time(cycle) & MASK32, f"TIME_LO of cycle {cycle}"
        high = await bench.read_ok(addr("TIME_HI"))
        assert high == model.time(cycle) >> 32, f"TIME_HI of cycle {cycle}"
        assert await bench.read_ok(addr("EPOCH")) == model.epoch(cycle), f"EPOCH of cycle {cycle}"

    await check_time(5)
    await check_time(40)

    # INC commits, probing the cycles around the change
    incs = [0x0003_0000_0000_0001, 0x0001_8000_0000_0000, 0x0000_4000_FFFF_FFFF, 0x0002_9AAA_AAAA_AAAB,
            0x0123_4567_89AB_CDEF, 0x0002_9AAA_AAAA_AAAB]
    for index, inc in enumerate(incs):
        await bench.write_ok(addr("INC_FRAC"), inc & MASK32)
        bvalid = await bench.write_ok(addr("INC_INT"), inc >> 32)
        model.write_inc(bvalid, inc)
        await check_time(bvalid + 3 + index % 4)
        assert await bench.read_ok(addr("INC_FRAC")) == inc & MASK32
        assert await bench.read_ok(addr("INC_INT")) == inc >> 32

    # INC_FRAC alone changes nothing
    await bench.write_ok(addr("INC_FRAC"), 0)
    await check_time(bench.cycle + 8)

    # steps, forward and back, probing b + 4 and b + 5
    steps = [0x0000_0100_0000_0000, (-0x0000_0001_0000_0000) & MASK64, 0x7FFF_FFFF_FFFF_FFFF, 12345,
             (-(1 << 50)) & MASK64]
    for index, step in enumerate(steps):
        await bench.write_ok(addr("STEP_LO"), step & MASK32)
        await bench.write_ok(addr("STEP_HI"), step >> 32)
        bvalid = await bench.write_ok(addr("CONTROL"), REGS.mask("CONTROL", "APPLY_STEP"))
        model.write_step(bvalid, step)
        await check_time(bvalid + 4 + index % 2)
    assert model.epoch(bench.cycle) == len(steps)
    await check_time(bench.cycle + 3)

    # every cycle of the delivered word against the model
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        word = dut.u_timebase.time_o.value.to_unsigned()
        cycle = word & ((1 << 48) - 1)
        assert cycle == bench.cycle
        assert (word >> 48) & MASK64 == model.time(cycle)
        assert word >> 112 == model.epoch(cycle)


@cocotb.test()
async def test_programmed_events(dut):
    """Events fire in the first cycle n >= b + 2 with T(n) >= time, then disarm."""
    bench = await bench_started(dut)
    model = TimeBase()
    status = addr("STATUS")

    async def arm(name: str, when: int) -> int:
        await bench.write_ok(addr(EVENT_TIME[name] + "_LO"), when & MASK32)
        await bench.write_ok(addr(EVENT_TIME[name] + "_HI"), when >> 32)
        return await bench.write_ok(addr("CONTROL"), REGS.mask("CONTROL", EVENT_CONTROL[name]))

    # future times on every event
    for name in EVENT_BITS:
        bench.events.clear()
        when = model.time(bench.cycle + 60) + 12345
        bvalid = await arm(name, when)
        data = await bench.read_ok(status)
        assert data & REGS.mask("STATUS", EVENT_STATUS[name])
        expected = model.fire_cycle(bvalid, when)
        await bench.until(expected + 3)
        assert bench.events == [(name, expected)], (name, bench.events, expected)
        assert await bench.read_ok(status) & REGS.mask("STATUS", EVENT_STATUS[name]) == 0

    # a time already passed fires in b + 2
    bench.events.clear()
    bvalid = await arm("start", 0)
    await bench.until(bvalid + 5)
    assert bench.events == [("start", bvalid + 2)]

    # a second arming replaces the time
    bench.events.clear()
    early = model.time(bench.cycle + 100)
    first = await arm("apply", early)
    late = model.time(bench.cycle + 300)
    second = await arm("apply", late)
    assert model.fire_cycle(first, early) > second + 2
    expected = model.fire_cycle(second, late)
    await bench.until(expected + 3)
    assert bench.events == [("apply", expected)]

    # the programmed time is captured at arming
    bench.events.clear()
    when = model.time(bench.cycle + 80)
    bvalid = await arm("stop", when)
    await bench.write_ok(addr("STOP_TIME_HI"), MASK32)
    expected = model.fire_cycle(bvalid, when)
    await bench.until(expected + 3)
    assert bench.events == [("stop", expected)]


@cocotb.test()
async def test_err_and_irq(dut):
    """Sticky errors, W1C with set winning over clear, ERR_MASK and irq_o."""
    bench = await bench_started(dut)
    overflow = REGS.mask("ERR", "CREDIT_OVERFLOW")

    # INIT_DONE and the credit sideband from cycle 1,024
    async def sideband_ready():
        await bench.until(INIT_CYCLES - 1)
        assert int(dut.credit_tready_o.value) == 0
        assert dut.rx_tready_o.value.to_unsigned() == 0
        await bench.until(INIT_CYCLES)
        assert int(dut.credit_tready_o.value) == 1
        assert dut.rx_tready_o.value.to_unsigned() == (1 << bench.ports) - 1

    ready_check = cocotb.start_soon(sideband_ready())
    init_done = REGS.mask("STATUS", "INIT_DONE")
    data, _, cycle = await bench.read(addr("STATUS"), at_cycle=INIT_CYCLES - 1)
    assert cycle == INIT_CYCLES - 1 and data & init_done == 0
    await ready_check
    data = await bench.read_ok(addr("STATUS"))
    assert data & init_done != 0
    table = REGS.mask("ERR", "TABLE")

    async def credit_return(at_cycle: int):
        # a return to a counter whose ceiling is 0 overflows
        await bench.until(at_cycle)
        dut.credit_tdata_i.value = (5 << 8) | (0 << 3) | 2
        dut.credit_tvalid_i.value = 1
        assert int(dut.credit_tready_o.value) == 1
        await FallingEdge(dut.clk_i)
        dut.credit_tvalid_i.value = 0

    await credit_return(bench.cycle + 1)
    await ClockCycles(dut.clk_i, 4)
    assert await bench.read_ok(addr("ERR")) == overflow
    counter = await bench.read_ok(addr("CREDIT_COUNT", port=0, channel=2))
    assert counter == 0

    # a bad table command sets TBL_CMD.error and ERR.TABLE
    await bench.write_ok(addr("TBL_CMD"), 0xF)
    assert await bench.read_ok(addr("TBL_CMD")) & REGS.mask("TBL_CMD", "ERROR")
    assert await bench.read_ok(addr("ERR")) == overflow | table
    assert int(dut.irq_o.value) == 0
    assert await bench.read_ok(addr("IRQ_STATUS")) == 0

    # mask and interrupt
    bvalid = await bench.write_ok(addr("ERR_MASK"), table)
    await bench.until(bvalid + 1)
    assert int(dut.irq_o.value) == 1
    assert await bench.read_ok(addr("IRQ_STATUS")) == table

    # W1C clears only the written bits
    await bench.write_ok(addr("ERR"), table)
    assert await bench.read_ok(addr("ERR")) == overflow
    await FallingEdge(dut.clk_i)
    assert int(dut.irq_o.value) == 0

    # a set in the cycle of the clear wins; the return in cycle w - 1 sets the
    # bit in the cycle that performs a write whose halves were accepted in w
    start = bench.cycle + 4
    cocotb.start_soon(credit_return(start))
    resp, accepted, bvalid = await bench.write(addr("ERR"), overflow, at_cycle=start + 1)
    assert resp == OKAY and accepted == start + 1
    assert await bench.read_ok(addr("ERR")) == overflow, "set lost to the clear"
    await bench.write_ok(addr("ERR"), MACROS["JTG_ERR_ALL"])
    assert await bench.read_ok(addr("ERR")) == 0

    # the interrupt follows a new error with the mask set
    await bench.write_ok(addr("ERR_MASK"), overflow)
    await credit_return(bench.cycle + 1)
    await ClockCycles(dut.clk_i, 5)
    assert int(dut.irq_o.value) == 1
    await bench.write_ok(addr("ERR_MASK"), 0)
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def test_table_path(dut):
    """Commands wait for INIT_DONE, a command while busy or out of range is refused."""
    bench = await bench_started(dut)
    cmd = addr("TBL_CMD")
    busy = REGS.mask("TBL_CMD", "BUSY")
    error = REGS.mask("TBL_CMD", "ERROR")
    rx_flow = REGS.table("RX_FLOW")

    # issued during the sweep, so it waits
    await bench.write_ok(addr("TBL_INDEX"), 3)
    await bench.write_ok(cmd, rx_flow)
    assert await bench.read_ok(cmd) == busy | rx_flow
    assert await bench.read_ok(addr("STATUS")) & REGS.mask("STATUS", "TABLE_BUSY")

    # a command while busy is refused and the first one carries on
    await bench.write_ok(addr("TBL_INDEX"), 9)
    await bench.write_ok(cmd, REGS.table("PORT_LIVE"))
    assert await bench.read_ok(cmd) == busy | error | rx_flow
    assert await bench.read_ok(addr("ERR")) == REGS.mask("ERR", "TABLE")
    await bench.write_ok(addr("ERR"), MACROS["JTG_ERR_ALL"])

    await bench.wait_init()
    for _ in range(300):
        if not await bench.read_ok(cmd) & busy:
            break
    assert await bench.read_ok(cmd) == error | rx_flow
    # a read leaves the entry, with next 0 and every bitmap bit set
    assert await bench.read_ok(addr("TBL_DATA", index=0)) == 0
    assert await bench.read_ok(addr("TBL_DATA", index=1)) == MASK32

    # out of range
    for table, index in ((rx_flow, bench.ports * bench.flows), (REGS.table("PROFILE"), 128),
                         (REGS.table("HIST_LIVE"), 64 * bench.ports), (REGS.table("PORT_SNAP"), 16 * bench.ports),
                         (0, 0), (11, 0), (15, 0)):
        await bench.write_ok(addr("TBL_INDEX"), index)
        await bench.write_ok(cmd, table)
        assert await bench.read_ok(cmd) & (busy | error) == error, (table, index)
        assert await bench.read_ok(addr("ERR")) == REGS.mask("ERR", "TABLE")
        await bench.write_ok(addr("ERR"), MACROS["JTG_ERR_ALL"])

    # a good command clears the error, and index and data are captured at the start
    await bench.write_ok(addr("TBL_INDEX"), bench.flows + 1)
    await bench.write_ok(addr("TBL_DATA", index=0), 0x1000)
    await bench.write_ok(cmd, rx_flow | REGS.mask("TBL_CMD", "WRITE"))
    await bench.write_ok(addr("TBL_DATA", index=0), 0x2000)
    await bench.write_ok(addr("TBL_INDEX"), 0)
    for _ in range(300):
        if not await bench.read_ok(cmd) & busy:
            break
    await bench.write_ok(addr("TBL_INDEX"), bench.flows + 1)
    await bench.write_ok(cmd, rx_flow)
    for _ in range(300):
        if not await bench.read_ok(cmd) & busy:
            break
    assert await bench.read_ok(cmd) == rx_flow
    assert await bench.read_ok(addr("TBL_DATA", index=0)) == 0x1000
    assert await bench.read_ok(addr("ERR")) == 0


@cocotb.test()
async def test_table_capture_while_waiting(dut):
    """A write issued during the sweep keeps its own index and data."""
    bench = await bench_started(dut)
    cmd = addr("TBL_CMD")
    busy = REGS.mask("TBL_CMD", "BUSY")
    rx_flow = REGS.table("RX_FLOW")
    flow = bench.flows + 2
    other = 5

    # command held until INIT_DONE, then both registers change under it
    await bench.write_ok(addr("TBL_INDEX"), flow)
    await bench.write_ok(addr("TBL_DATA", index=0), 0x0123_4567)
    await bench.write_ok(cmd, rx_flow | REGS.mask("TBL_CMD", "WRITE"))
    await bench.write_ok(addr("TBL_DATA", index=0), 0x89AB_CDEF)
    await bench.write_ok(addr("TBL_INDEX"), other)
    assert await bench.read_ok(cmd) & busy
    assert bench.cycle < INIT_CYCLES, "command was not held by the sweep"

    await bench.wait_init()
    for _ in range(300):
        if not await bench.read_ok(cmd) & busy:
            break
    assert await bench.read_ok(cmd) == rx_flow | REGS.mask("TBL_CMD", "WRITE")

    # read back both entries
    for index, next_sequence in ((flow, 0x0123_4567), (other, 0)):
        await bench.write_ok(addr("TBL_INDEX"), index)
        await bench.write_ok(cmd, rx_flow)
        for _ in range(300):
            if not await bench.read_ok(cmd) & busy:
                break
        assert await bench.read_ok(cmd) == rx_flow, index
        assert await bench.read_ok(addr("TBL_DATA", index=0)) == next_sequence, index
        assert await bench.read_ok(addr("TBL_DATA", index=1)) == MASK32, index
    assert await bench.read_ok(addr("ERR")) == 0
