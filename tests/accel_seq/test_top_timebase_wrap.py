"""Top-level test of the time base's wrap at 2^32 (specification section 5) while four sensors stream.

Counting up to 2^32 takes 86 s of simulated time, so the bench writes the time base's count
register a few thousand cycles before the wrap: ivory_timebase's time_q, and stamp_q (which the
design keeps equal to time_q - SyncStages). The cocotb runner builds Verilator with
--public-flat-rw, which makes both registers writable through VPI; nothing in the product
changes. The jump breaks the time base's own step-by-one assertion at the next clock edge, as it
should, so the test runs on the wrapper top tb_accel_seq_pause: its assert_pause_i input turns
every assertion of the design off for that one edge ($assertoff / $asserton) and on again.

Four sensors are set to rise before, around and after the wrap; every beat's timestamp must
equal the model's (the model's time base takes the same deposit), timebase_o must read the
model's value on both sides, and the latency a consumer computes (time base at tvalid minus the
beat's timestamp, modulo 2^32) must equal the cycles counted from the INT pin rise.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer

import model
from top_bench import CLK_NS, ODR_CYCLES, ODR_PERIOD_NS, OFF_EDGE_NS, TopBench, healthy_source, now_ns

TIME_MASK = model.TIME_MASK
INIT_ACCESSES = len(model.expected_init_transactions())
# Where each sensor's data-ready is set, in cycles from the wrap: one well before, one whose read
# ends after the wrap, one a few cycles before it (it qualifies after the wrap) and one after.
RISE_FROM_WRAP = (-1500, -300, -5, 200)
# The deposit lies this many cycles before the first of those rises; no INT edge may land near it.
DEPOSIT_LEAD_CYCLES = 2000
QUIET_AROUND_DEPOSIT_CYCLES = 40
PERIODS_AFTER = 3
# Requirement: four sensors together, last tvalid within 3,040 cycles (specification section 12).
LIMIT_FOUR_SENSORS = 3040


class WrapBench(TopBench):
    async def cycles(self, count):
        await self.delay(count)

    def init_done(self):
        return all(len(plant.transactions) >= INIT_ACCESSES for plant in self.plants)

    async def wait_quiet(self, quiet_cycles=100):
        while not (self.bus_idle() and now_ns() - self.last_transfer_end_ns() >= quiet_cycles * CLK_NS):
            await self.cycles(5)

    async def deposit_timebase(self, wrap_cycle):
        """Write the count registers between two edges so that the time base wraps to 0 in the
        cycle wrap_cycle, with the assertions paused for the edge that sees the jump. Returns
        the time of the write and the value written."""
        timebase = self.dut.u_accel_seq.u_timebase
        await self.off_edge()
        value = -(wrap_cycle - self.timebase.cycle_at(now_ns())) & TIME_MASK
        self.dut.assert_pause_i.value = 1
        timebase.time_q.value = value & TIME_MASK
        timebase.stamp_q.value = (value - model.SYNC_STAGES) & TIME_MASK
        written = now_ns()
        self.timebase.deposit(written, value)
        await self.off_edge()
        self.dut.assert_pause_i.value = 0
        return written, value

    async def check_timebase_o(self, label, errors):
        """timebase_o in the middle of a cycle against the model's time base."""
        await RisingEdge(self.dut.clk_i)
        await Timer(CLK_NS // 2, unit="ns")
        seen = int(self.dut.timebase_o.value)
        want = self.timebase.value_at(now_ns())
        if seen != want:
            errors.append(f"{label}: timebase_o = 0x{seen:08X}, the model's time base gives 0x{want:08X}")
        return seen


def int_edges_near(bench, time_ns, cycles):
    near = []
    for sensor, changes in bench.int_lines.changes.items():
        near += [(sensor, t) for t, _ in changes if abs(t - time_ns) <= cycles * CLK_NS]
    return near


@cocotb.test(timeout_time=(8 + PERIODS_AFTER) * ODR_CYCLES * CLK_NS, timeout_unit="ns")
async def timebase_wrap(dut):
    """Four sensors streaming across the time base's wrap: timestamps equal to the model,
    timebase_o on both sides, latency modulo 2^32 equal to the cycles from INT."""
    dut.assert_pause_i.value = Immediate(0)
    bench = WrapBench(dut)
    await bench.start()
    errors = []
    while not bench.init_done():
        await bench.cycles(50)
    bench.sources = [healthy_source(random.Random(bench.rng.random())) for _ in range(bench.num_sensors)]
    await bench.start_stream(range(bench.num_sensors))
    await bench.cycles(2 * ODR_CYCLES)
    bench.stop_stream()
    await bench.wait_quiet()
    # Plan: the wrap WRAP cycles from now; restart each data-ready at its place around it.
    timebase = bench.timebase
    now_cycle = timebase.cycle_at(now_ns())
    deposit_cycle = now_cycle + 400
    wrap_cycle = deposit_cycle + DEPOSIT_LEAD_CYCLES - min(RISE_FROM_WRAP)
    order = list(range(bench.num_sensors))
    bench.rng.shuffle(order)
    for sensor, offset in zip(order, RISE_FROM_WRAP):
        # Asked for a cycle early (the arrival lands one cycle later, at a random phase).
        request_ns = timebase.edge_ns(wrap_cycle + offset - 1) + OFF_EDGE_NS
        bench.stream_start[sensor] = request_ns
        bench.plants[sensor].start_data_ready(ODR_PERIOD_NS, phase_ns=request_ns - now_ns(),
                                              sample_source=bench.sources[sensor])
    await bench.delay(deposit_cycle - timebase.cycle_at(now_ns()) - 1)
    before = await bench.check_timebase_o("before the deposit", errors)
    written, value = await bench.deposit_timebase(wrap_cycle)
    wrap_at = timebase.edge_ns(wrap_cycle)
    dut._log.info("time base 0x%08X, deposited 0x%08X at %.0f ns; wrap at %.0f ns", before, value, written, wrap_at)
    after = await bench.check_timebase_o("after the deposit", errors)
    if not 0 < (1 << 32) - after < 10_000:
        errors.append(f"time base 0x{after:08X} after the deposit, not a few thousand cycles before 2^32")
    # timebase_o in the two cycles before the wrap and the two after it: 2^32 - 2, 2^32 - 1, 0, 1.
    await Timer(round(wrap_at - 2.5 * CLK_NS - now_ns()), unit="ns")
    around = [await bench.check_timebase_o("around the wrap", errors) for _ in range(4)]
    if around != [TIME_MASK - 1, TIME_MASK, 0, 1]:
        errors.append(f"timebase_o around the wrap {[hex(v) for v in around]}, expected 0xfffffffe 0xffffffff 0 1")
    dut._log.info("timebase_o around the wrap: %s", [hex(v) for v in around])
    await bench.cycles(PERIODS_AFTER * ODR_CYCLES)
    bench.stop_stream()
    await bench.wait_quiet()
    await bench.cycles(200)

    near = int_edges_near(bench, written, QUIET_AROUND_DEPOSIT_CYCLES)
    if near:
        errors.append(f"INT edges {near} within {QUIET_AROUND_DEPOSIT_CYCLES} cycles of the deposit (bench)")
    problems = bench.bus_problems()
    expectation = model.expect(
        bench.cfg,
        timebase,
        bench.int_lines.changes,
        {sensor: plant.transactions for sensor, plant in enumerate(bench.plants)},
        now_ns(),
        ready_changes=bench.tready_changes,
        ready_initial=bench.tready_initial,
    )
    try:
        bench.scoreboard.check(expectation)
    except AssertionError as error:
        problems.append(str(error))
    errors += problems

    # The consumer's latency arithmetic across the wrap.
    crossed = 0
    received = bench.scoreboard.by_sensor()
    for sensor in range(bench.num_sensors):
        for expected, beat in zip(expectation.kept(sensor), received.get(sensor, [])):
            if expected.rise_ns is None:
                continue
            tvalid_ns = beat.time_ns - CLK_NS
            elapsed = timebase.cycles_between(expected.rise_ns, tvalid_ns)
            stamp = beat.fields["timestamp"]
            tvalid_value = timebase.value_at(tvalid_ns)
            modular = (tvalid_value - stamp) & TIME_MASK
            if modular != elapsed:
                errors.append(
                    f"sensor {sensor} seq {beat.fields['seq']}: time base at tvalid 0x{tvalid_value:08X} minus"
                    f" TIME 0x{stamp:08X} is {modular} cycles modulo 2^32, the INT rise was {elapsed} cycles before"
                )
            if elapsed > LIMIT_FOUR_SENSORS:
                errors.append(f"sensor {sensor} seq {beat.fields['seq']}: {elapsed} cycles from INT, limit 3,040")
            if tvalid_value < stamp:
                crossed += 1
    dut._log.info("%d beats with INT before the wrap and tvalid after it", crossed)
    if not crossed:
        errors.append("no beat had its INT before the wrap and its tvalid after it (bench)")
    stamps = [beat.fields["timestamp"] for beat in bench.scoreboard.received]
    if not any(stamp > TIME_MASK - 20_000 for stamp in stamps) or not any(stamp < 20_000 for stamp in stamps):
        errors.append("the beats do not have timestamps on both sides of the wrap (bench)")
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} problem(s):\n  " + "\n  ".join(errors[:40])


def test_model_timebase_deposit():
    """The model's time base after a deposit: the value moves, the cycle count does not."""
    timebase = model.TimeBase(207.0)  # zero in the cycle from 240 ns
    written = 240.0 + 100 * 20 + 7  # in cycle 100
    timebase.deposit(written, TIME_MASK - 2)
    assert timebase.value_at(240.0 + 99 * 20 + 7) == 99
    assert timebase.value_at(written + 1) == TIME_MASK - 2
    assert [timebase.value_at(written + k * 20) for k in range(1, 5)] == [TIME_MASK - 1, TIME_MASK, 0, 1]
    assert timebase.cycles_between(written, written + 5 * 20) == 5
    try:
        timebase.value_at(240.0 + 100 * 20 + 3)
    except model.ModelAmbiguity:
        pass
    else:
        raise AssertionError("a time in the deposit's cycle before the deposit must be ambiguous")


# -------------------------------------------------------------------------------------------------
# pytest entry point
# -------------------------------------------------------------------------------------------------

WRAPPERS = Path(__file__).resolve().parent / "wrappers"


def test_timebase_wrap():
    import simrun

    simrun.run("tb_accel_seq_pause", "test_top_timebase_wrap", "wrap_top", "timebase_wrap",
               extra_sources=(WRAPPERS / "tb_accel_seq_pause.sv",), testcase="timebase_wrap",
               address_space_limit=simrun.TOP_LEVEL_ADDRESS_SPACE_LIMIT)
