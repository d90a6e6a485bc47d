from cocotb.triggers import Lock

from .regmap import RegisterMap

OKAY = 0
SLVERR = 2
TABLE_POLLS = 100


class RegisterError(Exception):
    pass


class Registers:
    """Register and table access by name, recording the cycles the time base depends on."""

    def __init__(self, bench, regmap: RegisterMap = None, on_error=None):
        self.bench = bench
        self.axil = bench.axil
        self.on_error = on_error
        self.map = regmap or RegisterMap.load()
        self.lock = Lock()
        self.log = []

    def address(self, name, **where) -> int:
        return self.map.address(name, **where)

    async def write_address(self, address: int, value: int, expect: int = OKAY):
        """Returns the cycle in which BVALID was first asserted."""
        async with self.lock:
            self.bench.bvalid_cycles.clear()
            response = await self.axil.write(address, (value & 0xFFFF_FFFF).to_bytes(4, "little"))
            cycle = self.bench.bvalid_cycles.popleft() if self.bench.bvalid_cycles else None
        code = int(response.resp)
        self.log.append(("write", address, value, code, cycle))
        if expect is not None and code != expect:
            self._fail(f"write 0x{address:04x}: response {code}, expected {expect}")
        return cycle

    async def read_address(self, address: int, expect: int = OKAY):
        """Returns the value and the cycle in which the read was accepted."""
        async with self.lock:
            self.bench.read_accept_cycles.clear()
            response = await self.axil.read(address, 4)
            cycle = self.bench.read_accept_cycles.popleft() if self.bench.read_accept_cycles else None
        code = int(response.resp)
        value = int.from_bytes(response.data, "little")
        self.log.append(("read", address, value, code, cycle))
        if expect is not None and code != expect:
            self._fail(f"read 0x{address:04x}: response {code}, expected {expect}")
        return value, cycle

    def _fail(self, text: str) -> None:
        # a wrong response is recorded and the test goes on, unless no one records it
        if self.on_error is None:
            raise RegisterError(text)
        self.on_error(text)

    async def write(self, name, value, expect=OKAY, **where):
        return await self.write_address(self.address(name, **where), value, expect)

    async def read(self, name, expect=OKAY, **where):
        value, _ = await self.read_address(self.address(name, **where), expect)
        return value

    async def read_timed(self, name, **where):
        return await self.read_address(self.address(name, **where))

    async def write64(self, low_name, value, **where):
        high_name = low_name[:-2] + "HI"
        await self.write(low_name, value & 0xFFFF_FFFF, **where)
        return await self.write(high_name, (value >> 32) & 0xFFFF_FFFF, **where)

    # control
    async def control(self, field: str) -> int:
        return await self.write("CONTROL", self.map.mask("CONTROL", field))

    async def status(self) -> int:
        return await self.read("STATUS")

    async def wait_status_clear(self, field: str, limit: int = 5000):
        mask = self.map.mask("STATUS", field)
        start = self.bench.cycle
        while await self.status() & mask:
            if self.bench.cycle - start > limit:
                raise RegisterError(f"STATUS.{field} still set after {limit} cycles")

    async def wait_status_set(self, field: str, limit: int = 5000):
        mask = self.map.mask("STATUS", field)
        start = self.bench.cycle
        while not await self.status() & mask:
            if self.bench.cycle - start > limit:
                raise RegisterError(f"STATUS.{field} still clear after {limit} cycles")

    # indirect tables
    async def _table_command(self, table: str, index: int, write: bool):
        await self.write("TBL_INDEX", index)
        command = self.map.table(table) | (self.map.mask("TBL_CMD", "WRITE") if write else 0)
        await self.write("TBL_CMD", command)
        busy = self.map.mask("TBL_CMD", "BUSY")
        error = self.map.mask("TBL_CMD", "ERROR")
        for _ in range(TABLE_POLLS):
            value = await self.read("TBL_CMD")
            if not value & busy:
                return value & error
        raise RegisterError(f"table {table} index {index}: still busy after {TABLE_POLLS} polls")

    async def table_write(self, table: str, index: int, words, expect_error: bool = False):
        for number, word in enumerate(words):
            await self.write("TBL_DATA", word, index=number)
        failed = await self._table_command(table, index, True)
        if bool(failed) != expect_error:
            self._fail(f"table {table} write {index}: error bit {bool(failed)}")

    async def table_read(self, table: str, index: int, count: int = 16, expect_error: bool = False):
        failed = await self._table_command(table, index, False)
        if bool(failed) != expect_error:
            self._fail(f"table {table} read {index}: error bit {bool(failed)}")
        return [await self.read("TBL_DATA", index=number) for number in range(count)]
