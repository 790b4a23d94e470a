"""Top-level latency of data reads that meet a maintenance access already on the bus.

The scheduler never preempts (specification section 9): a data-ready that qualifies just after
a one-byte MAINT access of another sensor was granted waits for that access and its gap. REINIT
through AXI4-Lite restarts one sensor's init table, whose writes and readbacks are such accesses;
each round places the measured INT rise a swept number of cycles before the predicted start of
one of them, so that some rounds qualify just before the grant (the data read wins) and some just
after it (the worst case). The bounds come from sections 4.2 and 12, not from the design:

- one sensor: the single-sensor limit (760) plus the one-byte access's nCS-low time and gap
  (H + 16 x 2H + H = 204, and 2H = 12): 976 cycles;
- NUM_SENSORS = 8, four sensors rising together while a fifth sensor's init access is on the
  bus: the four-sensor limit of the requirements, 3,040 cycles.

Every beat is compared with the transaction model, the sensor under REINIT with the init table.
"""

from __future__ import annotations

from pathlib import Path

import cocotb
from cocotb.triggers import Timer

import model
from top_bench import CLK_NS, OFF_EDGE_NS, TopBench, now_ns

REG_APPLY = 0x010
REG_REINIT = 0x014
REG_ENABLE = 0x040

# Limits of the specification, section 12 (the customer's figures).
LIMIT_ONE_SENSOR = 760
LIMIT_FOUR_SENSORS = 3040
# Section 4.2 at the default configuration: a one-byte access holds nCS low for
# H + 16 x 2H + H cycles, and the gap 2H follows.
CFG = model.Config()
ONE_BYTE_ACCESS = CFG.one_byte_cycles()
GAP = CFG.gap_cycles()
LIMIT_ONE_SENSOR_MAINT = LIMIT_ONE_SENSOR + ONE_BYTE_ACCESS + GAP
# Cycles from the INT pin rise to the predicted nCS fall of the MAINT access, one per round:
# the qualifier needs SyncStages + glitch_cycles = 10 cycles, so the rounds span the grant.
OFFSETS = tuple(range(16, 3, -1))
# The access each round aims at: the 4th of the table (a readback), predicted from the spacing
# of the 1st and 2nd (both follow a write, as the 4th does).
AIMED_ACCESS = 4
INIT_ACCESSES = len(model.expected_init_transactions())


class MaintBench(TopBench):
    """The block with its plants, bus monitor, stream sink, scoreboard and register master."""

    def __init__(self, dut, num_sensors, name):
        super().__init__(dut, num_sensors)
        self.name = name
        self.latency_lines = []

    async def cycles(self, count):
        await self.delay(count)

    def init_done(self, sensor):
        return len(self.plants[sensor].transactions) >= INIT_ACCESSES

    async def wait_init(self):
        while not all(self.init_done(sensor) for sensor in range(self.num_sensors)):
            await self.cycles(50)

    async def wait_quiet(self, quiet_cycles=100):
        while not (self.bus_idle() and now_ns() - self.last_transfer_end_ns() >= quiet_cycles * CLK_NS):
            await self.cycles(5)

    def data_reads(self, sensor):
        return [t for t in self.plants[sensor].transactions[INIT_ACCESSES:] if t.get("addr") == model.REG_DATAX0]

    def report_latency(self, name, cycles, limit):
        line = f"LATENCY {name} cycles={cycles} limit={limit}"
        print(line, flush=True)
        self.dut._log.info(line)
        self.latency_lines.append(line)
        (Path.cwd() / f"{self.name}.latency.txt").write_text("\n".join(self.latency_lines) + "\n")

    def tvalid_cycles(self, arrival_ns, beat):
        """Cycles from the cycle in which INT reached the pin to the first cycle of tvalid
        (tready is held high: the sink takes the beat one edge after tvalid rose)."""
        return self.timebase.cycles_between(arrival_ns, beat.time_ns - CLK_NS)

    async def keep_enabled(self, sensors):
        """ENABLE only the listed sensors and APPLY: the others would go stale without data-ready
        during the sweep (WATCHDOG_CYCLES) and re-init on the bus."""
        mask = sum(1 << sensor for sensor in sensors)
        await self.write_reg(REG_ENABLE, mask)
        await self.write_reg(REG_APPLY, 1)
        for _ in range(200):
            if not await self.read_reg(REG_APPLY) & 1:
                return
            await self.cycles(10)
        raise AssertionError("APPLY still pending after 2,000 cycles")

    def finish(self, maint_sensor, rounds):
        """Bus monitor and plants; the stream against the model; maint_sensor ran its init table
        once after reset and once per REINIT, and nothing else. The model's watchdog check is
        replaced by these counts: a stale re-init of any sensor would add transfers."""
        problems = self.bus_problems()
        transactions = {}
        for sensor, plant in enumerate(self.plants):
            transactions[sensor] = plant.transactions if sensor != maint_sensor else plant.transactions[:INIT_ACCESSES]
        maint = self.plants[maint_sensor].transactions
        if len(maint) != INIT_ACCESSES * (1 + rounds):
            problems.append(f"sensor {maint_sensor}: {len(maint)} transactions, not {1 + rounds} init tables")
        for start in range(INIT_ACCESSES, len(maint), INIT_ACCESSES):
            problems += model.check_init_transactions(maint_sensor, maint[start : start + INIT_ACCESSES])
        expectation = model.expect(
            self.cfg,
            self.timebase,
            self.int_lines.changes,
            transactions,
            now_ns(),
            ready_changes=self.tready_changes,
            ready_initial=self.tready_initial,
            check_watchdog=False,
        )
        try:
            self.scoreboard.check(expectation)
        except AssertionError as error:
            problems.append(str(error))
        if problems:
            raise AssertionError("\n".join(problems))


def preset_sample(bench, sensor):
    for offset in range(model.SAMPLE_BYTES):
        bench.plants[sensor].regs[model.REG_DATAX0 + offset] = bench.rng.randrange(256)


async def until_cycle_start(bench, cycle):
    """Wait until OFF_EDGE_NS into the cycle `cycle` of the time base's count."""
    target = bench.timebase.edge_ns(cycle) + OFF_EDGE_NS
    if target <= now_ns():
        raise AssertionError(f"bench: cycle {cycle} already passed at {now_ns():.0f} ns")
    await Timer(round((target - now_ns()) * 1000), unit="ps")


async def maint_round(bench, maint_sensor, sensors, offset):
    """REINIT maint_sensor; raise INT of every listed sensor `offset` cycles before the predicted
    nCS fall of its AIMED_ACCESS-th init access. Returns a dict with the arrival, the measured
    latency of the last beat, and whether the data reads waited for that access."""
    plant = bench.plants[maint_sensor]
    for sensor in sensors:
        preset_sample(bench, sensor)
    beats_before = len(bench.scoreboard.received)
    base = len(plant.transactions)
    await bench.write_reg(REG_REINIT, 1 << maint_sensor)
    falls = []
    for number in range(1, AIMED_ACCESS):
        falls.append(await bench.wait_ncs_level(maint_sensor, 0, 4000, "an init access after REINIT"))
        if number < AIMED_ACCESS - 1:
            await bench.wait_ncs_level(maint_sensor, 1)
    timebase = bench.timebase
    spacing = timebase.cycles_between(falls[0], falls[1])
    predicted = timebase.cycle_at(falls[-1]) + spacing
    # INT changes reach the pin one cycle after they are asked for (asynchronous arrival).
    request_cycle = predicted - offset - (1 if bench.arrival is not None else 0)
    await until_cycle_start(bench, request_cycle)
    arrivals = [bench.plants[sensor].set_int(1) for sensor in sensors]
    arrival = min(arrivals)
    wanted = beats_before + len(sensors)
    await bench.wait_for(lambda: len(bench.scoreboard.received) >= wanted, "the beats of the round", 6000, step=5)
    await bench.wait_for(lambda: len(plant.transactions) >= base + INIT_ACCESSES, "the re-init to end", 8000)
    await bench.wait_quiet()
    aimed = plant.transactions[base + AIMED_ACCESS - 1]
    reads = [bench.data_reads(sensor)[-1] for sensor in sensors]
    beats = bench.scoreboard.received[beats_before:]
    latency = bench.tvalid_cycles(arrival, beats[-1])
    before_fall = timebase.cycles_between(arrival, aimed["start_ns"])
    waited = all(read["start_ns"] > aimed["end_ns"] for read in reads) and before_fall > 0
    return dict(
        offset=offset,
        arrival=arrival,
        latency=latency,
        waited=waited,
        before_fall=before_fall,
        landed_together=len({timebase.cycle_at(time) for time in arrivals}) == 1,
    )


async def run_sweep(bench, maint_sensor, sensors):
    rounds = []
    for offset in OFFSETS:
        await bench.wait_quiet()
        result = await maint_round(bench, maint_sensor, sensors, offset)
        bench.dut._log.info(
            "offset %d: INT %d cycles before the nCS fall of the aimed access, latency %d cycles, %s",
            offset,
            result["before_fall"],
            result["latency"],
            "waited for the access" if result["waited"] else "served first",
        )
        rounds.append(result)
    return rounds


def check_rounds(rounds, limit, what):
    errors = []
    for result in rounds:
        if result["latency"] > limit:
            errors.append(
                f"{what}: INT {result['before_fall']} cycles before the MAINT access: {result['latency']} cycles,"
                f" limit {limit}"
            )
        if not result["landed_together"]:
            errors.append(f"{what}: offset {result['offset']}: the INT rises did not land in one cycle (bench)")
    waited = [result for result in rounds if result["waited"]]
    if not waited:
        errors.append(f"{what}: no round had the data read wait for the MAINT access (bench)")
    if not any(not result["waited"] for result in rounds):
        errors.append(f"{what}: no round qualified before the MAINT grant (the sweep does not span it)")
    # The sweep must reach the worst case: the latest rise that still lost to the MAINT grant is
    # followed by one that won it, so the grant lies between two adjacent offsets.
    by_offset = {result["offset"]: result for result in rounds}
    crossing = [
        offset
        for offset in OFFSETS
        if offset + 1 in by_offset and by_offset[offset + 1]["waited"] != by_offset[offset]["waited"]
    ]
    if not crossing:
        errors.append(f"{what}: no two adjacent offsets on both sides of the MAINT grant")
    return errors, (max(result["latency"] for result in waited) if waited else None)


@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def latency_maint(dut):
    """One sensor's INT rising around the start of another sensor's one-byte init access
    (REINIT): every latency within 760 + 204 + 12 = 976 cycles, the worst case reached."""
    bench = MaintBench(dut, 4, "latency_maint")
    await bench.start()
    await bench.wait_init()
    await bench.wait_quiet()
    maint_sensor, sensor = bench.rng.sample(range(bench.num_sensors), 2)
    dut._log.info("MAINT sensor %d, measured sensor %d", maint_sensor, sensor)
    await bench.keep_enabled([maint_sensor, sensor])
    rounds = await run_sweep(bench, maint_sensor, [sensor])
    errors, worst = check_rounds(rounds, LIMIT_ONE_SENSOR_MAINT, "one sensor")
    if worst is not None:
        bench.report_latency("one_sensor_maint", worst, LIMIT_ONE_SENSOR_MAINT)
    served_first = [result["latency"] for result in rounds if not result["waited"]]
    if served_first:
        bench.report_latency("one_sensor_before_maint", max(served_first), LIMIT_ONE_SENSOR)
        if max(served_first) > LIMIT_ONE_SENSOR:
            errors.append(f"one sensor served before the MAINT access: {max(served_first)} cycles, limit 760")
    bench.finish(maint_sensor, len(rounds))
    assert not errors, "\n".join(errors)


@cocotb.test(timeout_time=250_000 * CLK_NS, timeout_unit="ns")
async def latency_maint_eight(dut):
    """NUM_SENSORS = 8: four sensors rising together around the start of a fifth sensor's init
    access: the last tvalid within 3,040 cycles of INT, the worst case reached."""
    bench = MaintBench(dut, 8, "latency_maint_eight")
    await bench.start()
    await bench.wait_init()
    await bench.wait_quiet()
    chosen = bench.rng.sample(range(bench.num_sensors), 5)
    maint_sensor, sensors = chosen[0], sorted(chosen[1:])
    dut._log.info("MAINT sensor %d, sensors rising together %s", maint_sensor, sensors)
    await bench.keep_enabled(chosen)
    rounds = await run_sweep(bench, maint_sensor, sensors)
    errors, worst = check_rounds(rounds, LIMIT_FOUR_SENSORS, "four of eight sensors")
    if worst is not None:
        bench.report_latency("four_sensors_maint_n8", worst, LIMIT_FOUR_SENSORS)
    bench.finish(maint_sensor, len(rounds))
    assert not errors, "\n".join(errors)


# -------------------------------------------------------------------------------------------------
# pytest entry points
# -------------------------------------------------------------------------------------------------

WRAPPERS = Path(__file__).resolve().parent / "wrappers"


def _run(testcase, toplevel="ivory_accel_seq", build="maint_default", extra=(), parameters=None):
    import simrun

    simrun.run(toplevel, "test_top_latency_maint", build, testcase, extra_sources=extra,
               parameters=parameters, testcase=testcase,
               address_space_limit=simrun.TOP_LEVEL_ADDRESS_SPACE_LIMIT)


def test_latency_maint():
    _run("latency_maint")


def test_latency_maint_eight():
    _run("latency_maint_eight", "tb_accel_seq_cfg", "maint_n8", (WRAPPERS / "tb_accel_seq_cfg.sv",),
         {"NUM_SENSORS": 8})
