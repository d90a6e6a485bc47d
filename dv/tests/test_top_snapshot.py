import pyuvm

from dv.env.jtg_env import JtgTest
from dv.model.emission import FlowConfig, Profile, cycles
from dv.model.fabric import FabricSettings

PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
TIMEOUT_S = 600


@pyuvm.test()
class SnapshotDuringTraffic(JtgTest):
    """A snapshot fires while one flow's cells arrive back to back: the copy holds exactly the cells before it."""

    CYCLE_LIMIT = 30_000
    FABRIC = FabricSettings(delay=7, jitter=3, credit_delay=4, reorder=0.05, duplicate=0.03)
    SEED = 21

    async def scenario(self):
        await self.wait_init()
        regs = self.regs
        await self.set_histogram(0, 0, 19)
        await self.set_histogram(1, 0, 19)
        await self.write_profile(0, Profile(length=64, a=cycles(2)))
        await self.write_profile(1, Profile(length=128, a=cycles(9.75)))
        await self.apply_profiles()
        side = self.env.flows_per_port
        flows = {
            0: FlowConfig(enable=True, tag=0, profile=0),
            1: FlowConfig(enable=True, tag=side + 1, channel=1, profile=1, start_offset=1),
            side: FlowConfig(enable=True, tag=2, channel=5, profile=1, start_offset=4),
        }
        await self.setup_flows(flows, credit=100)
        n0 = await self.start_run()

        # a second snapshot is armed once the first has fired, to land inside its copy
        fires = []
        for target in (n0 + 800, None):
            if target is None:
                await self.bench.wait_cycle(fires[0] + 1)
                target = self.cycle + 12
            time = self.env.timebase.time(target)
            await regs.write64("SNAP_TIME_LO", time)
            bvalid = await regs.control("ARM_SNAPSHOT")
            fires.append(self.env.timebase.fire_cycle(bvalid, time))
        await self.bench.wait_cycle(n0 + 1500)
        await self.drain(stop_at=self.cycle + 60)
        await regs.wait_status_clear("SNAP_BUSY")

        self.replay()
        self.check_transmit()
        fire = fires[0]
        frozen = self.env.analyzer.snapshot(self.bench.arrivals(), fire, self.model)
        for flow in (0, 2, side + 1, 5):
            words = await regs.table_read("STATS_SNAP", flow)
            self.scoreboard.check_flow_stats(flow, words, frozen, "snapshot")
        await self.check_ports("PORT_SNAP", frozen)
        await self.check_histograms("HIST_SNAP", frozen)
        err = await regs.read("ERR")
        self.scoreboard.expect(err & regs.map.mask("ERR", "SNAP_DONE"), f"ERR {err:#x} without SNAP_DONE")
        # the copy of a whole bank's counters cannot end within a few cycles
        if fires[1] - fires[0] < 64:
            self.scoreboard.expect(err & regs.map.mask("ERR", "SNAP_REFUSED"), f"ERR {err:#x} without SNAP_REFUSED")
        await self.check_flows(flows)
        await self.check_ports()
