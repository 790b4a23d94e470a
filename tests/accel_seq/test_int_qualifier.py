"""Unit tests of the data-ready path: ivory_timebase and ivory_int_qualifier.

The expected values come from a cycle model of the specification (section 5): the time base
counts edges from the reset release, the stamp is the time base minus
SyncStages, the pin passes a two-stage synchronizer with reset value 0, a run of
glitch_cycles consecutive high samples qualifies once with qualify_o in the following cycle,
the timestamp is the stamp of the run's first high sample and the qualified level lasts
until the first low sample. The model runs beside the design and every output is compared
in every cycle. The test top holds one time base and two qualifiers on the same pin: the
default filter (8 cycles) and a filter of one cycle.
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "common" / "ivory_sync_cell.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_timebase.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_int_qualifier.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_qualifier.sv"

CLK_PERIOD_NS = 20
CLK_PERIOD_PS = CLK_PERIOD_NS * 1000
SYNC_STAGES = 2
TIME_MASK = (1 << 32) - 1
GLITCH_BY_INSTANCE = {"default": 8, "short": 1}
PORT_PREFIX = {"default": "", "short": "short_"}
MAX_REPORTED_ERRORS = 20


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


def watchdog_ns(cycles: int) -> int:
    return cycles * CLK_PERIOD_NS


# ------------------------------------------------------------------------------------------------
# Reference models (from the specification, section 5)
# ------------------------------------------------------------------------------------------------


class TimebaseModel:
    """Counts active clock edges from the reset release; 0 while in reset."""

    def __init__(self) -> None:
        self.time = 0

    def reset(self) -> None:
        self.time = 0

    def advance(self) -> None:
        self.time = (self.time + 1) & TIME_MASK

    @property
    def stamp(self) -> int:
        return (self.time - SYNC_STAGES) & TIME_MASK


class QualifierModel:
    """One qualifier, stepped once per active clock edge.

    After edge k the model holds the outputs of cycle k: int_sync is the pin as sampled
    SyncStages edges earlier, qualify is high in the cycle after the glitch_cycles-th
    consecutive high synchronizer sample, level is high in the cycle after every sample of a
    run that has reached glitch_cycles samples.
    """

    def __init__(self, glitch: int) -> None:
        self.glitch = glitch
        self.qualifications = 0
        self.reset()

    def reset(self) -> None:
        self.stages = [0] * SYNC_STAGES  # reset value 0: a low pin
        self.run = 0
        self.candidate = None
        self.qualify = 0
        self.level = 0
        self.timestamp = None  # no value is specified before the first qualification

    @property
    def int_sync(self) -> int:
        return self.stages[-1]

    def edge(self, pin: int, stamp_of_ending_cycle: int) -> None:
        sample = self.stages[-1]  # the synchronizer sample of the cycle that ends here
        if sample:
            self.run += 1
            if self.run == 1:
                self.candidate = stamp_of_ending_cycle
        else:
            self.run = 0
        self.qualify = int(bool(sample) and self.run == self.glitch)
        self.level = int(bool(sample) and self.run >= self.glitch)
        if self.qualify:
            self.timestamp = self.candidate
            self.qualifications += 1
        self.stages = [pin] + self.stages[:-1]

    def allowed_levels(self) -> set[int]:
        # The spec says "high from the qualify pulse until the first low synchronizer sample".
        # Registered reading: low in the cycle after the low sample. Combinational reading: low
        # already in the cycle of the low sample. The two differ only in that one cycle.
        return {self.level, self.level & self.int_sync}


# ------------------------------------------------------------------------------------------------
# Bench: clock, reset, the model beside the design, per-cycle comparison
# ------------------------------------------------------------------------------------------------


class DataReadyBench:
    def __init__(self, dut) -> None:
        self.dut = dut
        self.timebase = TimebaseModel()
        self.models = {name: QualifierModel(g) for name, g in GLITCH_BY_INSTANCE.items()}
        self.errors: list[str] = []
        self.cycle = 0  # rising edges seen by the monitor
        self.compared = 0
        self.dut_qualify: dict[str, list[tuple[int, int]]] = {name: [] for name in self.models}
        self.level_high_cycles = {name: 0 for name in self.models}
        self._monitor_task = None

    async def start(self) -> None:
        """Clock on, reset asserted, models in reset, monitor running."""
        dut = self.dut
        dut.rst_ni.value = 0
        dut.int_i.value = 0
        Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        glitch_default = int(dut.glitch_default_o.value)
        glitch_short = int(dut.glitch_short_o.value)
        assert (glitch_default, glitch_short) == (
            GLITCH_BY_INSTANCE["default"],
            GLITCH_BY_INSTANCE["short"],
        ), f"test top built with glitch cycles {glitch_default}/{glitch_short}"
        self.timebase.reset()
        for model in self.models.values():
            model.reset()
        self._monitor_task = cocotb.start_soon(self._monitor())

    def error(self, text: str) -> None:
        if len(self.errors) < MAX_REPORTED_ERRORS:
            self.dut._log.error(text)
        self.errors.append(text)

    def _reset_models(self) -> None:
        self.timebase.reset()
        for model in self.models.values():
            model.reset()

    async def _monitor(self) -> None:
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            pin = int(dut.int_i.value)
            in_reset = not int(dut.rst_ni.value)
            self.cycle += 1
            if in_reset:
                self._reset_models()
            else:
                for model in self.models.values():
                    model.edge(pin, self.timebase.stamp)
                self.timebase.advance()
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                self._reset_models()  # asserted asynchronously inside this cycle
            self._compare()

    def _read(self, name: str) -> int:
        return int(getattr(self.dut, name).value)

    def _compare(self) -> None:
        self.compared += 1
        where = f"cycle {self.cycle}"
        time_value = self._read("time_o")
        if time_value != self.timebase.time:
            self.error(f"{where}: time_o {time_value:#x}, model {self.timebase.time:#x}")
        stamp_value = self._read("stamp_o")
        if stamp_value != self.timebase.stamp:
            self.error(f"{where}: stamp_o {stamp_value:#x}, model {self.timebase.stamp:#x}")
        for name, model in self.models.items():
            prefix = PORT_PREFIX[name]
            qualify = self._read(prefix + "qualify_o")
            level = self._read(prefix + "level_o")
            timestamp = self._read(prefix + "timestamp_o")
            int_sync = self._read(prefix + "int_sync_o")
            if qualify:
                self.dut_qualify[name].append((self.cycle, timestamp))
            if level:
                self.level_high_cycles[name] += 1
            if qualify != model.qualify:
                self.error(f"{where}: {name} qualify_o {qualify}, model {model.qualify}")
            if level not in model.allowed_levels():
                allowed = sorted(model.allowed_levels())
                self.error(f"{where}: {name} level_o {level}, model {allowed}")
            if int_sync != model.int_sync:
                self.error(f"{where}: {name} int_sync_o {int_sync}, model {model.int_sync}")
            if model.timestamp is not None and timestamp != model.timestamp:
                self.error(
                    f"{where}: {name} timestamp_o {timestamp:#x}, model {model.timestamp:#x}"
                )

    # stimulus helpers -------------------------------------------------------------------------

    async def falling(self, count: int = 1) -> None:
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def release_reset(self) -> None:
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def aligned_pulse(self, length: int, gap: int) -> tuple[int, int]:
        """Pin high for `length` sampling edges from a falling edge, then low for `gap` cycles.

        Returns (cycle in which the pin rose, time_o read in that cycle).
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        rise_cycle = self.cycle
        rise_time = int(dut.time_o.value)
        dut.int_i.value = 1
        await self.falling(length)
        dut.int_i.value = 0
        await self.falling(gap)
        return rise_cycle, rise_time

    def qualify_between(self, name: str, first_cycle: int, last_cycle: int) -> list:
        return [event for event in self.dut_qualify[name] if first_cycle <= event[0] <= last_cycle]

    def finish(self, min_compared: int) -> None:
        if self._monitor_task is not None:
            self._monitor_task.cancel()
        assert self.compared >= min_compared, (
            f"only {self.compared} cycles compared, expected at least {min_compared}"
        )
        assert not self.errors, f"{len(self.errors)} mismatches; first: {self.errors[0]}"


def gap_after(length: int) -> int:
    """Low cycles after a pulse: enough for the longest filter to finish and the pin to settle."""
    return max(GLITCH_BY_INSTANCE.values()) + SYNC_STAGES + 6


# ------------------------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def timebase_starts_at_zero(dut):
    """time_o is 0 in the first cycle after release, counts every edge, stamp_o = time_o - 2."""
    bench = DataReadyBench(dut)
    await bench.start()
    rng = rng_for("timebase_release_offsets")
    # Release at offsets inside the cycle: before and after the falling edge.
    for _ in range(4):
        dut.rst_ni.value = 0
        await bench.falling(3)
        await RisingEdge(dut.clk_i)
        offset = rng.choice([rng.randrange(500, 9_500), rng.randrange(10_500, 19_500)])
        await Timer(offset, unit="ps")
        dut.rst_ni.value = 1
        # Cycle-exact check of the first values, independent of the monitor: sample in the
        # middle of each following cycle; the first edge after the release makes it 1.
        release_edges = bench.cycle
        for _ in range(6):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            edges_since = bench.cycle - release_edges
            # A release after the falling edge is seen first in the next cycle's sample.
            assert int(dut.time_o.value) == edges_since, (
                f"time_o {int(dut.time_o.value)} after {edges_since} edges since release"
            )
            assert int(dut.stamp_o.value) == (edges_since - SYNC_STAGES) & TIME_MASK
        await bench.falling(150)
    assert bench.timebase.time >= 150
    bench.finish(min_compared=600)


@cocotb.test(timeout_time=watchdog_ns(6_000), timeout_unit="ns")
async def aligned_pulses_every_length(dut):
    """Clock-aligned pulses: 1..7 cycles never qualify, 8..20 qualify exactly once."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await bench.falling(5)
    for repeat in range(2):
        for length in range(1, 21):
            rise_cycle, rise_time = await bench.aligned_pulse(length, gap_after(length))
            end_cycle = bench.cycle
            for name, instance_glitch in GLITCH_BY_INSTANCE.items():
                events = bench.qualify_between(name, rise_cycle, end_cycle)
                expected = 1 if length >= instance_glitch else 0
                assert len(events) == expected, (
                    f"{name}: pulse of {length} cycles (pass {repeat}) qualified "
                    f"{len(events)} times, expected {expected}"
                )
                if events:
                    cycle, timestamp = events[0]
                    assert cycle - rise_cycle == SYNC_STAGES + instance_glitch, (
                        f"{name}: qualify {cycle - rise_cycle} cycles after the pin rose, "
                        f"expected {SYNC_STAGES + instance_glitch}"
                    )
                    assert timestamp == rise_time, (
                        f"{name}: timestamp {timestamp:#x}, time_o when the pin rose {rise_time:#x}"
                    )
        # Second pass one cycle later in the time base, so the timestamps differ.
        await bench.falling(1)
    bench.finish(min_compared=800)


async def random_train(
    bench: DataReadyBench, rng: random.Random, cycles: int, long_runs: bool
) -> None:
    dut = bench.dut
    level = 0
    done = 0
    while done < cycles:
        if long_runs:
            length = rng.choice([rng.randint(1, 12), rng.randint(12, 60)])
        else:
            length = rng.choice([rng.randint(1, 3), rng.randint(6, 10), rng.randint(1, 20)])
        await FallingEdge(dut.clk_i)
        level ^= 1
        dut.int_i.value = level
        await bench.falling(length - 1)
        done += length
    await FallingEdge(dut.clk_i)
    dut.int_i.value = 0
    await bench.falling(gap_after(0))


@cocotb.test(timeout_time=watchdog_ns(8_000), timeout_unit="ns")
async def random_trains_near_threshold(dut):
    """Random aligned high/low runs, many close to the filter length, against the model."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await random_train(bench, rng_for("random_trains_near_threshold"), 3_000, long_runs=False)
    assert bench.models["default"].qualifications >= 20, "train gave too few qualifications"
    assert len(bench.dut_qualify["default"]) == bench.models["default"].qualifications
    assert len(bench.dut_qualify["short"]) == bench.models["short"].qualifications
    bench.finish(min_compared=3_000)


@cocotb.test(timeout_time=watchdog_ns(8_000), timeout_unit="ns")
async def random_trains_long_runs(dut):
    """Random aligned runs up to 60 cycles (long qualified levels) against the model."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await random_train(bench, rng_for("random_trains_long_runs"), 3_000, long_runs=True)
    assert bench.models["default"].qualifications >= 20, "train gave too few qualifications"
    assert bench.level_high_cycles["default"] >= 200, "train gave too few qualified-level cycles"
    bench.finish(min_compared=3_000)


@cocotb.test(timeout_time=watchdog_ns(8_000), timeout_unit="ns")
async def asynchronous_pulse_edges(dut):
    """Pulses at random sub-cycle offsets: <= 6 cycles never qualify, >= 9 cycles always do."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await bench.falling(4)
    rng = rng_for("async_pulse_offsets")
    kinds = {"short": 0, "middle": 0, "long": 0}
    for _ in range(150):
        kind = rng.choice(["short", "short", "middle", "long", "long"])
        if kind == "short":
            duration = rng.randint(300, 6 * CLK_PERIOD_PS)
        elif kind == "middle":
            duration = rng.randint(6 * CLK_PERIOD_PS + 1, 9 * CLK_PERIOD_PS - 1)
        else:
            duration = rng.randint(9 * CLK_PERIOD_PS, 14 * CLK_PERIOD_PS)
        kinds[kind] += 1
        await RisingEdge(dut.clk_i)
        # Offsets from a rising edge that put neither pin edge on a clock edge.
        offset = rng.randrange(1, CLK_PERIOD_PS)
        half = CLK_PERIOD_PS // 2
        while offset % half == 0 or (offset + duration) % half == 0:
            offset = rng.randrange(1, CLK_PERIOD_PS)
        first_cycle = bench.cycle
        await Timer(offset, unit="ps")
        dut.int_i.value = 1
        await Timer(duration, unit="ps")
        dut.int_i.value = 0
        await bench.falling(gap_after(0))
        events = bench.qualify_between("default", first_cycle, bench.cycle)
        if kind == "short":
            assert not events, f"pulse of {duration} ps qualified"
        elif kind == "long":
            assert len(events) == 1, f"pulse of {duration} ps qualified {len(events)} times"
        else:
            assert len(events) <= 1, f"pulse of {duration} ps qualified {len(events)} times"
        short_events = bench.qualify_between("short", first_cycle, bench.cycle)
        assert len(short_events) <= 1, f"one-cycle filter qualified {len(short_events)} times"
    assert min(kinds.values()) >= 20, f"pulse mix too thin: {kinds}"
    bench.finish(min_compared=150 * 16)


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def qualified_level(dut):
    """level_o rises with the qualify pulse, holds while INT stays high, ends with a low sample."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await bench.falling(4)
    glitch = GLITCH_BY_INSTANCE["default"]

    # A long level: one qualification, level high from the pulse while the pin stays high.
    before = bench.level_high_cycles["default"]
    rise_cycle, rise_time = await bench.aligned_pulse(40, gap_after(40))
    events = bench.qualify_between("default", rise_cycle, bench.cycle)
    assert len(events) == 1 and events[0][1] == rise_time
    high = bench.level_high_cycles["default"] - before
    # Samples 8..40 of the run are qualified: 33 cycles, or 32 if the level ends with the
    # cycle of the first low sample.
    assert high in (40 - glitch + 1, 40 - glitch), f"level_o high for {high} cycles"

    # A one-cycle low inside a high level ends the run: a second qualification follows with a
    # new timestamp, and the level is low in between.
    dut_pulses_before = len(bench.dut_qualify["default"])
    await FallingEdge(dut.clk_i)
    first_rise = (bench.cycle, int(dut.time_o.value))
    dut.int_i.value = 1
    await bench.falling(20)
    dut.int_i.value = 0
    await FallingEdge(dut.clk_i)
    second_rise = (bench.cycle, int(dut.time_o.value))
    dut.int_i.value = 1
    await bench.falling(20)
    dut.int_i.value = 0
    await bench.falling(gap_after(0))
    pulses = bench.dut_qualify["default"][dut_pulses_before:]
    assert [p[1] for p in pulses] == [first_rise[1], second_rise[1]], (
        f"qualifications {pulses}, expected timestamps {first_rise[1]:#x} and {second_rise[1]:#x}"
    )

    # Pulses below the filter length never raise the level.
    before = bench.level_high_cycles["default"]
    for length in range(1, glitch):
        await bench.aligned_pulse(length, 3)
    await bench.falling(gap_after(0))
    assert bench.level_high_cycles["default"] == before, "level_o rose without qualification"
    bench.finish(min_compared=150)


@cocotb.test(timeout_time=watchdog_ns(4_000), timeout_unit="ns")
async def reset_in_the_middle(dut):
    """Reset during a run, during a qualified level and at random points of a random train."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await bench.falling(30)
    glitch = GLITCH_BY_INSTANCE["default"]

    # Reset five cycles into a high run: everything clears at once, the time base restarts.
    dut.int_i.value = 1
    await bench.falling(5)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    for port, value in (("qualify_o", 0), ("level_o", 0), ("int_sync_o", 0), ("time_o", 0)):
        assert int(getattr(dut, port).value) == value, f"{port} not reset at once"
    await bench.falling(3)
    # Released with the pin still high: a new run starts at the release and qualifies once,
    # stamped as if the pin rose in the first cycle after the release (time base 0).
    dut.rst_ni.value = 1
    release_cycle = bench.cycle
    await bench.falling(SYNC_STAGES + glitch + 4)
    events = bench.qualify_between("default", release_cycle, bench.cycle)
    assert events == [(release_cycle + SYNC_STAGES + glitch, 0)], f"after release: {events}"

    # Reset while the qualified level is high: it drops at once and nothing qualifies after a
    # release with the pin low.
    assert int(dut.level_o.value) == 1
    await RisingEdge(dut.clk_i)
    await Timer(7, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    assert int(dut.level_o.value) == 0, "level_o not reset at once"
    dut.int_i.value = 0
    await bench.falling(2)
    dut.rst_ni.value = 1
    release_cycle = bench.cycle
    await bench.falling(30)
    assert not bench.qualify_between("default", release_cycle, bench.cycle)

    # Random train with resets asserted and released at random sub-cycle offsets.
    rng = rng_for("reset_during_trains")
    level = 0
    for _ in range(120):
        await RisingEdge(dut.clk_i)
        await Timer(rng.randrange(1, CLK_PERIOD_PS // 2 - 1) * 2 + 1, unit="ps")
        if rng.random() < 0.08:
            dut.rst_ni.value = 0
            await bench.falling(rng.randint(1, 4))
            await Timer(rng.randrange(100, 9_000), unit="ps")
            dut.rst_ni.value = 1
        level ^= 1
        dut.int_i.value = level
        await bench.falling(rng.randint(1, 16))
    dut.int_i.value = 0
    await bench.falling(gap_after(0))
    bench.finish(min_compared=1_000)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def glitch_cycles_one(dut):
    """GLITCH_CYCLES = 1: every high run qualifies once, one cycle after its first sample."""
    bench = DataReadyBench(dut)
    await bench.start()
    await bench.release_reset()
    await bench.falling(4)
    first = bench.cycle
    rises = []
    for _ in range(20):
        await FallingEdge(dut.clk_i)
        rises.append(int(dut.time_o.value))
        dut.int_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.int_i.value = 0
    await bench.falling(gap_after(0))
    short = bench.qualify_between("short", first, bench.cycle)
    assert [event[1] for event in short] == rises, f"one-cycle filter: {short}"
    assert not bench.qualify_between("default", first, bench.cycle)
    # A long level qualifies once only.
    rise_cycle, rise_time = await bench.aligned_pulse(30, gap_after(30))
    short = bench.qualify_between("short", rise_cycle, bench.cycle)
    assert short == [(rise_cycle + SYNC_STAGES + 1, rise_time)], f"long level: {short}"
    bench.finish(min_compared=100)


# ------------------------------------------------------------------------------------------------
# pytest entry
# ------------------------------------------------------------------------------------------------


def test_int_qualifier():
    import simrun

    simrun.run(
        toplevel="tb_qualifier",
        test_module="test_int_qualifier",
        build_name="unit_qualifier",
        seed_name="data_ready_qualifier",
        extra_sources=[WRAPPER],
        sources=SOURCES,
    )
