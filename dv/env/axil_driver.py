from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event

from .bench import value_of

MASK32 = 0xFFFF_FFFF


@dataclass
class Access:
    write: bool
    address: int
    value: int = 0
    issue: int = None
    address_cycle: int = None
    data_cycle: int = None
    response_cycle: int = None
    resp: int = None
    abandoned: bool = False
    done: Event = field(default_factory=Event)

    @property
    def data(self) -> bytes:
        return (self.value & MASK32).to_bytes(4, "little")

    @property
    def accepted(self) -> int:
        """Cycle of the address handshake, or of the later of both halves of a write."""
        if self.write and self.address_cycle is not None and self.data_cycle is not None:
            return max(self.address_cycle, self.data_cycle)
        return self.address_cycle


class CycleAxiLite:
    """AXI4-Lite master run from the bench's cycle loop, so an access can be presented in a chosen cycle.

    It answers the calls the register layer makes of cocotbext-axi's master. One write and one read are
    in progress at a time, each presented from its issue cycle until accepted. BREADY and RREADY follow
    the attributes of the same name, so a response can be left waiting.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.writes = deque()
        self.reads = deque()
        self.current_write = None
        self.current_read = None
        self.bready = True
        self.rready = True
        self.errors = []
        self.finished = []
        bench.agents.append(self)

    # register layer calls
    async def write(self, address: int, data: bytes) -> Access:
        access = self.issue_write(address, int.from_bytes(bytes(data)[:4].ljust(4, b"\0"), "little"))
        await access.done.wait()
        return access

    async def read(self, address: int, length: int = 4) -> Access:
        access = self.issue_read(address)
        await access.done.wait()
        return access

    def issue_write(self, address: int, value: int, cycle: int = None) -> Access:
        access = Access(True, address, value & MASK32, cycle)
        self.writes.append(access)
        return access

    def issue_read(self, address: int, cycle: int = None) -> Access:
        access = Access(False, address, 0, cycle)
        self.reads.append(access)
        return access

    def busy(self) -> bool:
        return bool(self.writes or self.reads or self.current_write or self.current_read)

    # cycle loop
    def drive(self, cycle: int) -> None:
        put = self.bench._put
        if self.current_write is None and self.writes and (self.writes[0].issue is None or self.writes[0].issue <= cycle):
            self.current_write = self.writes.popleft()
        if self.current_read is None and self.reads and (self.reads[0].issue is None or self.reads[0].issue <= cycle):
            self.current_read = self.reads.popleft()
        write = self.current_write
        read = self.current_read
        put("s_axil_awvalid_i", int(write is not None and write.address_cycle is None))
        put("s_axil_wvalid_i", int(write is not None and write.data_cycle is None))
        if write is not None:
            put("s_axil_awaddr_i", write.address)
            put("s_axil_wdata_i", write.value)
            put("s_axil_wstrb_i", 0xF)
        put("s_axil_awprot_i", 0)
        put("s_axil_bready_i", int(self.bready))
        put("s_axil_arvalid_i", int(read is not None and read.address_cycle is None))
        if read is not None:
            put("s_axil_araddr_i", read.address)
        put("s_axil_arprot_i", 0)
        put("s_axil_rready_i", int(self.rready))

    def sample(self, cycle: int) -> None:
        dut = self.dut
        driven = self.bench.driven
        write = self.current_write
        read = self.current_read
        if write is not None:
            if driven.get("s_axil_awvalid_i") and value_of(dut.s_axil_awready_o):
                write.address_cycle = cycle
            if driven.get("s_axil_wvalid_i") and value_of(dut.s_axil_wready_o):
                write.data_cycle = cycle
        if value_of(dut.s_axil_bvalid_o) and self.bready:
            if write is None or write.accepted is None or write.accepted >= cycle:
                self.errors.append(f"cycle {cycle}: BVALID without a write in progress")
            else:
                write.response_cycle = cycle
                write.resp = value_of(dut.s_axil_bresp_o)
                self._finish(write)
                self.current_write = None
        if read is not None and driven.get("s_axil_arvalid_i") and value_of(dut.s_axil_arready_o):
            read.address_cycle = cycle
        if value_of(dut.s_axil_rvalid_o) and self.rready:
            if read is None or read.address_cycle is None or read.address_cycle >= cycle:
                self.errors.append(f"cycle {cycle}: RVALID without a read in progress")
            else:
                read.response_cycle = cycle
                read.resp = value_of(dut.s_axil_rresp_o)
                read.value = value_of(dut.s_axil_rdata_o)
                self._finish(read)
                self.current_read = None

    def _finish(self, access: Access) -> None:
        self.finished.append(access)
        access.done.set()

    def reset(self) -> None:
        """Abandons every access in progress or queued; its resp stays None."""
        for access in [self.current_write, self.current_read, *self.writes, *self.reads]:
            if access is not None:
                access.abandoned = True
                access.done.set()
        self.current_write = self.current_read = None
        self.writes.clear()
        self.reads.clear()

    def pending_response(self) -> dict:
        """Which responses are waiting on BREADY or RREADY, seen in the last sample."""
        return dict(write=bool(value_of(self.dut.s_axil_bvalid_o)), read=bool(value_of(self.dut.s_axil_rvalid_o)))


def silence(master) -> None:
    """Holds a cocotbext-axi AXI4-Lite master in its own reset so that it never drives the bus."""
    for part in (master.write_if, master.read_if):
        part.assert_reset(True)
    for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                    master.read_if.ar_channel, master.read_if.r_channel):
        channel.assert_reset(True)


def take_register_port(env) -> CycleAxiLite:
    """Replaces the environment's AXI4-Lite master by a cycle driver and returns it."""
    silence(env.bench.axil)
    driver = CycleAxiLite(env.bench)
    env.bench.axil = driver
    env.regs.axil = driver
    return driver
