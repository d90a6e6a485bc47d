import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600

# words each table defines; the others read 0
DEFINED_WORDS = {"TX_FLOW": 6, "PROFILE": 8, "RX_FLOW": 5, "STATS_LIVE": 16, "STATS_SNAP": 16, "SLIP": 4,
                 "HIST_SNAP": 1, "PORT_LIVE": 2, "HIST_LIVE": 1, "PORT_SNAP": 2}
FULL_PROFILE = Profile(kind=4, length=0x1FF, a=(1 << 40) - 1, b=(1 << 40) - 1, step=(1 << 40) - 1, burst=0xFFFF)
APPLY_PROFILE = Profile(kind=1, length=200, a=cycles(33.25), b=cycles(5), burst=3)
LATE_PROFILE = Profile(kind=2, length=132, a=cycles(40), b=cycles(7), step=cycles(-1.5))


@pyuvm.test()
class TablePaths(JtgTest):
    """Every table through its indirect path: index range, words, profile apply against shadow writes, slip reset."""

    CYCLE_LIMIT = 20_000
    FABRIC = FabricSettings(delay=5)
    SEED = 29

    def sizes(self):
        env = self.env
        flows = env.num_ports * env.flows_per_port
        return {"TX_FLOW": flows, "PROFILE": 128, "RX_FLOW": flows, "STATS_LIVE": flows, "STATS_SNAP": flows,
                "SLIP": flows, "HIST_SNAP": 64 * env.num_ports, "PORT_LIVE": 16 * env.num_ports,
                "HIST_LIVE": 64 * env.num_ports, "PORT_SNAP": 16 * env.num_ports}

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        board = self.scoreboard
        err_table = regs.map.mask("ERR", "TABLE")

        # index range of every table, and the words each leaves in TBL_DATA
        for table, size in self.sizes().items():
            words = await regs.table_read(table, size - 1)
            defined = DEFINED_WORDS[table]
            board.expect(words[defined:] == [0] * (16 - defined), f"{table}[{size - 1}] words past W{defined - 1}: {words}")
            await regs.table_read(table, size, count=0, expect_error=True)
            board.expect(await regs.read("ERR") == err_table, f"ERR.TABLE not set by {table} index {size}")
            await regs.write("ERR", err_table)
            status = await regs.read("TBL_CMD")
            board.expect(status & regs.map.mask("TBL_CMD", "ERROR"), f"TBL_CMD.error clear after {table} index {size}")
        await regs.table_read("SLIP", 0, count=0)
        board.expect(not await regs.read("TBL_CMD") & regs.map.mask("TBL_CMD", "ERROR"),
                     "TBL_CMD.error still set after an accepted command")

        # a shadow profile with every field at its widest, and its active entry left alone
        await self.write_profile(5, FULL_PROFILE)
        words = await regs.table_read("PROFILE", 5)
        board.expect(words == FULL_PROFILE.to_words(), f"shadow profile 5 read {words}")
        words = await regs.table_read("PROFILE", 64 + 5)
        board.expect(words == [0] * 16, f"active profile 5 before an apply {words}")

        # a shadow write during the refill is performed after it
        await self.write_profile(6, APPLY_PROFILE)
        for number, word in enumerate(LATE_PROFILE.to_words()[:8]):
            await regs.write("TBL_DATA", word, index=number)
        await regs.write("TBL_INDEX", 6)
        await regs.write64("APPLY_TIME_LO", 0)
        bvalid = await regs.control("ARM_APPLY")
        fire = self.env.timebase.fire_cycle(bvalid, 0)
        self.model.schedule_apply(fire)
        await regs.wait_status_set("APPLY_BUSY", limit=40)
        issued = await regs.write("TBL_CMD", regs.map.table("PROFILE") | regs.map.mask("TBL_CMD", "WRITE"))
        self.model.write_profile(6, LATE_PROFILE)
        board.expect(fire < issued <= fire + 64, f"shadow write issued in cycle {issued}, refill from {fire + 1} to {fire + 64}")
        await regs.wait_status_clear("APPLY_BUSY")
        for _ in range(100):
            if not await regs.read("TBL_CMD") & regs.map.mask("TBL_CMD", "BUSY"):
                break
        for index, want in ((5, FULL_PROFILE), (64 + 5, FULL_PROFILE), (6, LATE_PROFILE), (64 + 6, APPLY_PROFILE)):
            words = await regs.table_read("PROFILE", index)
            board.expect(words == want.to_words(), f"profile entry {index} after the apply: {words}, expected"
                                                    f" {want.to_words()[:8]}")

        # the error and busy bits of TBL_CMD are read only
        await regs.write("TBL_INDEX", 0)
        await regs.write("TBL_CMD", regs.map.table("SLIP") | regs.map.mask("TBL_CMD", "ERROR") | regs.map.mask("TBL_CMD", "BUSY"))
        for _ in range(20):
            command = await regs.read("TBL_CMD")
            if not command & regs.map.mask("TBL_CMD", "BUSY"):
                break
        board.expect(command == regs.map.table("SLIP"), f"TBL_CMD {command:#x} after a write with its read-only bits set")
        board.expect(not await regs.read("ERR"), "ERR set by a write of the read-only bits of TBL_CMD")

        # receive flow: a write sets next and every bitmap bit
        await self.write_rx_flow(300, 0x8000_0001)
        words = await regs.table_read("RX_FLOW", 300)
        window_words = self.env.window // 32
        board.expect(words[0] == 0x8000_0001 and words[1:1 + window_words] == [0xFFFF_FFFF] * window_words,
                     f"receive flow 300 after a write {words}")

        # slips of a run, then an entry write zeroes them and restarts the sequence
        await self.write_profile(0, Profile(length=128, a=cycles(4.5)))
        await self.apply_profiles()
        flow = 2
        config = FlowConfig(enable=True, channel=1, tag=40, initial_seq=0x10)
        await self.setup_flows({flow: config}, credit=32, channels=[1])
        self.bench.tready_pattern[0] = lambda cycle: cycle % 3 != 0
        n0 = await self.start_run(lead=100)
        await self.bench.wait_cycle(n0 + 300)

        # stop, then FLUSHING until the scheduler is clear and RUNNING falls with it
        fire = await self.stop_run(self.cycle + 20)
        running = regs.map.mask("STATUS", "RUNNING")
        flushing = regs.map.mask("STATUS", "FLUSHING")
        seen = []
        while True:
            status, accepted = await regs.read_timed("STATUS")
            seen.append((accepted, status & (running | flushing)))
            if not status & running or accepted > fire + self.env.flows_per_port + 1100:
                break
        end = self.env.flows_per_port + 1040
        board.expect(any(bits & flushing for _, bits in seen), "STATUS.FLUSHING never seen after the stop")
        board.expect(not seen[-1][1], f"STATUS {seen[-1][1]:#x} in cycle {seen[-1][0]}, {seen[-1][0] - fire} after the stop")
        board.expect(all(accepted <= fire + end for accepted, bits in seen if bits),
                     f"RUNNING or FLUSHING set more than {end} cycles after the stop in cycle {fire}")
        board.expect(all(bits & running for accepted, bits in seen if accepted <= fire),
                     "RUNNING clear before the stop fired")
        await self.drain()
        self.replay()
        self.check_transmit()
        await self.check_flows({flow: config})
        sent = self.sent_by_tag().get(config.tag, 0)
        words = await regs.table_read("TX_FLOW", flow, 6)
        want = self.model.flows[flow].next_seq
        board.expect(words[4] == want, f"next sequence {words[4]:#x} after {sent} cells from 0x10, model {want:#x}")
        slips = await regs.table_read("SLIP", flow, 4)
        board.expect(slips[0] > 0 and slips[3] == sent, f"slip table of flow {flow} after the run: {slips}")
        await self.write_flow(flow, FlowConfig(enable=False, channel=1, tag=40, initial_seq=0x77))
        slips = await regs.table_read("SLIP", flow, 4)
        board.expect(slips == [0, 0, 0, 0], f"slip table of flow {flow} after an entry write: {slips}")
        words = await regs.table_read("TX_FLOW", flow, 6)
        board.expect(words[4] == 0x77 and words[5] == 0, f"next sequence and linked bit after an entry write: {words}")


@pyuvm.test()
class FlowReadsUnderLoad(JtgTest):
    """Transmit flow reads while both ports are saturated with due cells, each against the table bound.

    Port 0 carries three flows of 256-byte cells every 12.0 cycles and port 1 three flows of 64-byte
    cells every 3.0 cycles, so each port is asked for twice its line rate and sends back to back.
    Reads cycle through these flows, a slow flow and a disabled entry of each port. Then each port
    in turn, and both together, hold tready low for 300 cycles while cells are due and credit is
    left, and the reads go on.
    """

    CYCLE_LIMIT = 30_000
    SEED = 31
    BOUND = 256
    # a read accepted in the cycle after the operation may still find the busy bit set
    READ_LAG = 1
    WORDS = 8
    LOADED_FOR = 2000
    STALL = 300
    # no read is issued in the last cycles of a stall
    LAST_READ = 120
    SETTLE = 200

    def flows(self):
        side = self.env.flows_per_port
        flows = {}
        for number in range(3):
            flows[number] = FlowConfig(enable=True, tag=number, channel=number, profile=0, start_offset=20 + number,
                                       initial_seq=0x100 * number)
            flows[side + number] = FlowConfig(enable=True, tag=side + number, channel=4 + number, profile=1,
                                              start_offset=20 + number, initial_seq=0xFFFF_FFF0 + number)
        flows[9] = FlowConfig(enable=True, tag=9, channel=5, profile=2, start_offset=40, initial_seq=0x55)
        flows[side + 9] = FlowConfig(enable=True, tag=side + 9, channel=0, profile=2, start_offset=45,
                                     initial_seq=0x8000_0000)
        return flows

    def idle_entries(self):
        side = self.env.flows_per_port
        return {
            17: FlowConfig(enable=False, channel=6, profile=41, tag=0xBEEF, initial_seq=0x1234_5678,
                           start_offset=0x2_ABCD, seed=0xCAFE_F00D),
            side + 200: FlowConfig(enable=False, channel=7, profile=63, tag=0x7FFF, initial_seq=0xFFFF_FFFF,
                                   start_offset=0x3_FFFF, seed=0xFFFF_FFFF),
        }

    async def timed_read(self, flow):
        """A transmit flow read: the acceptance cycle of its TBL_CMD write, the busy reads, the words."""
        regs = self.regs
        bench = self.bench
        await regs.write("TBL_INDEX", flow)
        bench.write_accept_cycles.clear()
        bench.write_data_cycles.clear()
        await regs.write("TBL_CMD", regs.map.table("TX_FLOW"))
        handshakes = [found[0] for found in (bench.write_accept_cycles, bench.write_data_cycles) if found]
        accepted = max(handshakes, default=None)
        busy = regs.map.mask("TBL_CMD", "BUSY")
        polls = []
        while True:
            value, cycle = await regs.read_timed("TBL_CMD")
            polls.append((cycle, bool(value & busy)))
            if not value & busy or cycle > accepted + 4 * self.BOUND:
                break
        failed = bool(value & regs.map.mask("TBL_CMD", "ERROR"))
        words = [await regs.read("TBL_DATA", index=number) for number in range(self.WORDS)]
        return dict(flow=flow, accepted=accepted, polls=polls, failed=failed, words=words)

    async def read_while(self, targets, until):
        reads = []
        number = 0
        while self.cycle < until:
            reads.append(await self.timed_read(targets[number % len(targets)]))
            number += 1
        return reads

    def next_sequences(self, flow, first, last):
        """The next sequences the model's flow shows from cycle first to cycle last."""
        config = self.model.flows[flow].config
        events = []
        for cell in self.model.sent:
            if cell.flow == flow:
                events.append((cell.origin + cell.formed, (cell.seq + 1) & 0xFFFF_FFFF))
                events.append((cell.chosen + 1, (cell.seq + 2) & 0xFFFF_FFFF))
        events.sort()
        shown = set()
        current = config.initial_seq
        for cycle, value in events:
            if cycle > last:
                break
            if cycle <= first:
                current = value
            else:
                shown.add(value)
        return shown | {current}

    async def scenario(self):
        profiles = [
            Profile(length=256, a=cycles(12)),
            Profile(length=64, a=cycles(3)),
            Profile(length=64, a=cycles(700)),
        ]
        await self.wait_init()
        for index, profile in enumerate(profiles):
            await self.write_profile(index, profile)
        await self.apply_profiles()
        flows = self.flows()
        idle = self.idle_entries()
        await self.setup_flows(flows, credit=64)
        for flow, config in idle.items():
            await self.write_flow(flow, config)
        side = self.env.flows_per_port
        targets = [0, side, 9, 17, 1, side + 1, side + 9, side + 200, 2, side + 2]
        board = self.scoreboard

        n0 = await self.start_run(lead=100)
        await self.bench.wait_cycle(n0 + 100)
        loaded = await self.read_while(targets, n0 + 100 + self.LOADED_FOR)

        # tready low on port 0, then on port 1, then on both
        stalls = []
        for ports in ((0,), (1,), (0, 1)):
            begin = self.cycle + 20
            end = begin + self.STALL
            for port in ports:
                self.bench.tready_pattern[port] = lambda cycle, begin=begin, end=end: not begin <= cycle < end
            await self.bench.wait_cycle(begin)
            port_targets = [flow for flow in targets if flow // side in ports]
            reads = await self.read_while(port_targets, end - self.LAST_READ)
            stalls.append((ports, begin, end, reads))
            await self.bench.wait_cycle(end + self.SETTLE)

        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()
        entries = {**flows, **idle}
        latencies = []
        for phase, reads in [("loaded", loaded)] + [(f"ports {ports} stalled", reads) for ports, _, _, reads in stalls]:
            for read in reads:
                latencies.append(self.check_read(phase, read, entries))
        board.notes.append(f"{len(latencies)} reads, longest from TBL_CMD to an idle read"
                           f" {max(latencies, default=None)} cycles")

        # back to back while loaded, and tready low through each read of a stall
        accepted = [{cycle for record in self.bench.tx.cells[port] for cycle in record["cycles"]} for port in range(2)]
        for read in loaded:
            port = read["flow"] // side
            gaps = [cycle for cycle in range(read["accepted"], read["polls"][-1][0]) if cycle not in accepted[port]]
            board.expect(not gaps, f"flow {read['flow']} read in {read['accepted']}: port {port} idle in {gaps[:4]}")
        for ports, begin, end, reads in stalls:
            inside = [read for read in reads if begin <= read["accepted"] and read["polls"][-1][0] < end]
            board.expect(len(inside) >= 2, f"ports {ports} stalled from {begin} to {end}: {len(inside)} reads"
                                           f" inside the stall")
            for port in ports:
                waiting = [cell for cell in self.model.sent if cell.port == port and cell.origin + cell.due <= begin
                           and (cell.chosen is None or cell.chosen >= end - 1)]
                board.expect(len(waiting) >= 2, f"port {port}: {len(waiting)} cells due and waiting through the stall"
                                                f" from {begin}")
        await self.check_slips(list(flows))
        await self.check_ports()
        await self.check_credit_counts(exact=True)

    def check_read(self, phase, read, entries):
        board = self.scoreboard
        flow = read["flow"]
        where = f"{phase}: flow {flow} read accepted in {read['accepted']}"
        late = [cycle for cycle, busy in read["polls"] if busy and cycle > read["accepted"] + self.BOUND + self.READ_LAG]
        board.expect(not late, f"{where}: TBL_CMD busy in cycle {late[:1]}, {late[0] - read['accepted'] if late else 0}"
                               f" cycles after it, bound {self.BOUND}")
        board.expect(not read["failed"], f"{where}: TBL_CMD error")
        words = read["words"]
        config = entries[flow]
        board.expect(words[:4] == config.to_words()[:4], f"{where}: W0 to W3 {[hex(word) for word in words[:4]]},"
                                                         f" {[hex(word) for word in config.to_words()[:4]]} wanted")
        idle = read["polls"][-1][0]
        shown = self.next_sequences(flow, read["accepted"], idle) if config.enable else {config.initial_seq}
        board.expect(words[4] in shown, f"{where}: next sequence {words[4]:#x}, model {sorted(shown)}")
        if config.enable and config.profile == 2:
            board.expect(words[5] == 1, f"{where}: linked bit {words[5]} of a flow whose cell waits in the wheel")
        elif not config.enable:
            board.expect(words[5] == 0, f"{where}: linked bit {words[5]} of a disabled flow")
        board.expect(words[6:] == [0] * (self.WORDS - 6), f"{where}: unused words {words[6:]}")
        return idle - read["accepted"]

    async def check_slips(self, flows):
        for flow in flows:
            words = await self.regs.table_read("SLIP", flow, 4)
            self.scoreboard.check_slips(flow, words, self.model)


@pyuvm.test()
class FlowReadsAgainstFormation(FlowReadsUnderLoad):
    """Transmit flow reads of the flows that port 0 chooses every few cycles, with no entry write in the run.

    Four flows of port 0 run at gaps of 2, 3, 3 and 5.5 cycles with 64- and 128-byte cells, so the
    port sends back to back and each read of one of them falls near a choice of that flow and the
    forming of its next cell. Every read must return the entry as written.
    """

    CYCLE_LIMIT = 50_000
    SEED = 37
    READS = 400

    def flows(self):
        return {
            5: FlowConfig(enable=True, tag=5, channel=0, profile=3, start_offset=20, initial_seq=0x0505_0000,
                          seed=0x1357_9BDF),
            17: FlowConfig(enable=True, tag=17, channel=1, profile=4, start_offset=21, initial_seq=0x10F1_B75C,
                           seed=0x433B_B9AB),
            40: FlowConfig(enable=True, tag=0x126, channel=6, profile=5, start_offset=29, initial_seq=0xFFFF_FF00,
                           seed=0x2468_ACE0),
            58: FlowConfig(enable=True, tag=0x1C0, channel=3, profile=6, start_offset=23, initial_seq=7,
                           seed=0x8000_0001),
        }

    async def scenario(self):
        profiles = {
            3: Profile(length=64, a=cycles(2)),
            4: Profile(length=64, a=cycles(3)),
            5: Profile(length=128, a=cycles(5.5)),
            6: Profile(length=128, a=cycles(3)),
        }
        await self.wait_init()
        for index, profile in profiles.items():
            await self.write_profile(index, profile)
        await self.apply_profiles()
        flows = self.flows()
        await self.setup_flows(flows, credit=64)
        targets = list(flows)

        n0 = await self.start_run(lead=100)
        latest = max(config.start_offset for config in flows.values())
        await self.bench.wait_cycle(n0 + latest + 20)
        reads = []
        while len(reads) < self.READS:
            reads.append(await self.timed_read(targets[len(reads) % len(targets)]))
        await self.drain(stop_at=self.cycle + 20)
        self.replay()
        self.check_transmit()

        wrong = [read for read in reads if read["words"][:4] != flows[read["flow"]].to_words()[:4]]
        self.scoreboard.notes.append(f"{len(reads)} reads from cycle {reads[0]['accepted']} to"
                                     f" {reads[-1]['accepted']}, {len(wrong)} with a wrong entry")
        for read in wrong[:4]:
            chosen = [cell.chosen for cell in self.model.sent if cell.flow == read["flow"]
                      and read["accepted"] - 8 <= cell.chosen <= read["accepted"] + 8]
            self.scoreboard.notes.append(f"flow {read['flow']} read accepted in {read['accepted']}: chosen in {chosen}")
        for read in reads:
            self.check_read("loaded", read, flows)
        await self.check_slips(list(flows))
        await self.check_ports()
        await self.check_credit_counts(exact=True)
