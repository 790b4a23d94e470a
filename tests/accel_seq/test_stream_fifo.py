"""Unit tests of ivory_stream_fifo: the sample FIFO with drop-newest and the AXI4-Stream port.

The expected values come from a Python model of the specification (section 8): the FIFO holds
up to fifo_depth beats counting the one on tdata; a beat pushed
while it holds fifo_depth beats is dropped, also when a beat leaves in the same cycle; the
drop is reported with the beat's sensor and the next beat that enters carries DROP; older
beats are never changed; tvalid does not wait for tready and tdata holds while stalled;
tlast is always 1. level_o is the number of beats held, compared in every cycle.

Section 8 leaves two timings open, and the model allows exactly these: a beat may reach
tdata in the cycle after the clock edge that takes it or one cycle later (after that tvalid
must be high while the FIFO holds a beat), and drop_o may pulse in the cycle of the dropped
push or in the next one, at one latency for the whole run.

The depth is a build parameter of the test top; the pytest entries build 16 (default), 2 and
32 and pass the depth they built as +fifo_depth, checked against the top's depth_o.
"""

from __future__ import annotations

import random
import zlib
from pathlib import Path

import cocotb
import pkg_structs as ps
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

TESTS_DIR = Path(__file__).resolve().parent
REPO_ROOT = TESTS_DIR.parents[1]
SOURCES = [
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_accel_pkg.sv",
    REPO_ROOT / "rtl" / "common" / "ivory_ram_1r1w.sv",
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_stream_fifo.sv",
]
WRAPPER = TESTS_DIR / "wrappers" / "tb_stream_fifo.sv"

CLK_PERIOD_NS = 20
MAX_REPORTED_ERRORS = 20
DROP_BIT = 40 + ps.FLAG_DROP  # tdata bit of FLAGS.DROP
SENSOR_LSB = 32


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


def watchdog_ns(cycles: int) -> int:
    return cycles * CLK_PERIOD_NS


def configured_depth() -> int:
    if "fifo_depth" not in cocotb.plusargs:
        raise AssertionError("run without +fifo_depth: the test cannot know the built depth")
    return int(cocotb.plusargs["fifo_depth"])


def beat_sensor(beat: int) -> int:
    return (beat >> SENSOR_LSB) & 0x7


def random_beat(rng: random.Random, serial: int) -> int:
    """A sample beat as the frame builder sends it (DROP clear, reserved bits zero)."""
    flags = rng.randrange(256) & 0x1E
    return ps.pack(
        "sample_beat_t",
        z=rng.randrange(1 << 16),
        y=rng.randrange(1 << 16),
        x=rng.randrange(1 << 16),
        format=rng.randrange(256),
        seq=serial & 0xFF,
        flags=flags,
        sensor=rng.randrange(8),
        timestamp=(serial * 0x9E3779B1) & 0xFFFFFFFF,
    )


# ------------------------------------------------------------------------------------------------
# Model (section 8) and bench
# ------------------------------------------------------------------------------------------------


class FifoModel:
    def __init__(self, depth: int) -> None:
        self.depth = depth
        self.reset()

    def reset(self) -> None:
        self.entries: list[tuple[int, int]] = []  # (beat as it leaves, first cycle held)
        self.drop_pending = False

    def step(self, cycle: int, push_beat: int | None, popped: bool) -> bool:
        """Clock edge at the end of `cycle`. Returns True when the push was dropped."""
        dropped = push_beat is not None and len(self.entries) == self.depth
        if popped:
            self.entries.pop(0)
        if push_beat is not None and not dropped:
            if self.drop_pending:
                push_beat |= 1 << DROP_BIT
                self.drop_pending = False
            self.entries.append((push_beat, cycle + 1))
        if dropped:
            self.drop_pending = True
        return dropped


class FifoBench:
    def __init__(self, dut) -> None:
        self.dut = dut
        self.depth = configured_depth()
        self.model = FifoModel(self.depth)
        self.cycle = 0
        self.errors: list[str] = []
        self.serial = 0
        self.pushed = 0
        self.popped: list[int] = []  # beats taken from tdata, in order
        self.model_drops: list[tuple[int, int]] = []  # (cycle of the push, sensor)
        self.dut_drops: list[tuple[int, int]] = []
        self.max_level = 0
        self.previous = None  # (tvalid, tready, tdata) of the cycle before

    def error(self, text: str) -> None:
        if len(self.errors) < MAX_REPORTED_ERRORS:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.push_valid_i.value = 0
        dut.push_beat_i.value = 0
        dut.m_axis_tready_i.value = 0
        Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        built = int(dut.depth_o.value)
        assert built == self.depth, f"test top built with depth {built}, run for {self.depth}"
        assert len(dut.m_axis_tdata_o) == ps.width("sample_beat_t")
        await self.step(None, False, reset=True)

    def new_beat(self, rng: random.Random) -> int:
        self.serial += 1
        return random_beat(rng, self.serial)

    async def step(self, push_beat: int | None, tready: bool, reset: bool = False) -> None:
        """One cycle: inputs at the falling edge, outputs compared in the read-only phase."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0 if reset else 1
        dut.push_valid_i.value = 1 if push_beat is not None else 0
        dut.push_beat_i.value = push_beat if push_beat is not None else 0
        dut.m_axis_tready_i.value = 1 if tready else 0
        await ReadOnly()
        self.cycle += 1
        where = f"cycle {self.cycle}"
        tvalid = int(dut.m_axis_tvalid_o.value)
        level = int(dut.level_o.value)
        drop = int(dut.drop_o.value)
        if reset:
            self.model.reset()
            self.previous = None
            if tvalid or level or drop:
                self.error(f"{where}: in reset tvalid {tvalid} level {level} drop {drop}")
            return
        if int(dut.m_axis_tlast_o.value) != 1:
            self.error(f"{where}: tlast is 0")
        entries = self.model.entries
        self.max_level = max(self.max_level, len(entries))
        if level != len(entries):
            self.error(f"{where}: level_o {level}, model {len(entries)}")
        tdata = int(dut.m_axis_tdata_o.value) if tvalid else None
        if not entries:
            if tvalid:
                self.error(f"{where}: tvalid with an empty FIFO")
        else:
            head, first_cycle = entries[0]
            if not tvalid and self.cycle - first_cycle >= 1:
                self.error(f"{where}: tvalid low while holding {len(entries)} beats")
            if tvalid and tdata != head:
                self.error(f"{where}: tdata {tdata:#034x}, model head {head:#034x}")
        if self.previous is not None:
            was_valid, was_ready, was_data = self.previous
            if was_valid and not was_ready and (not tvalid or tdata != was_data):
                self.error(f"{where}: tvalid/tdata changed while stalled")
        if drop:
            self.dut_drops.append((self.cycle, int(dut.drop_sensor_o.value)))
        popped = bool(tvalid and tready)
        if popped:
            self.popped.append(tdata)
        if self.model.step(self.cycle, push_beat, popped):
            self.model_drops.append((self.cycle, beat_sensor(push_beat)))
        if push_beat is not None:
            self.pushed += 1
        self.previous = (tvalid, tready, tdata)

    async def idle(self, cycles: int, tready: bool) -> None:
        for _ in range(cycles):
            await self.step(None, tready)

    async def drain(self, limit: int) -> None:
        for _ in range(limit):
            await self.step(None, True)
            if not self.model.entries:
                await self.step(None, True)
                return
        raise AssertionError(f"FIFO not empty after {limit} cycles of tready")

    def check_drops(self) -> None:
        for latency in (0, 1):
            if self.dut_drops == [(c + latency, s) for c, s in self.model_drops]:
                return
        raise AssertionError(
            f"drop_o pulses (cycle, sensor) {self.dut_drops[:6]} (of {len(self.dut_drops)}) do "
            f"not match the dropped pushes {self.model_drops[:6]} (of {len(self.model_drops)}) "
            "at latency 0 or 1"
        )

    def finish(self, min_popped: int) -> None:
        assert len(self.popped) >= min_popped, f"only {len(self.popped)} beats popped"
        assert not self.errors, f"{len(self.errors)} mismatches; first: {self.errors[0]}"
        self.check_drops()


def has_drop(beat: int) -> bool:
    return bool((beat >> DROP_BIT) & 1)


# ------------------------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def overflow_drops_newest(dut):
    """Fill with tready low, drop the next pushes, DROP on the next beat that enters."""
    bench = FifoBench(dut)
    await bench.start()
    rng = rng_for("fifo_overflow_drops_newest")
    depth = bench.depth
    kept = [bench.new_beat(rng) for _ in range(depth)]
    for beat in kept:
        await bench.step(beat, False)
    await bench.idle(2, False)
    assert int(dut.level_o.value) == depth, "level_o after filling"
    extra = [bench.new_beat(rng) for _ in range(5)]
    for beat in extra:
        await bench.step(beat, False)
    await bench.idle(3, False)
    assert len(bench.model_drops) == 5 and len(bench.dut_drops) == 5, (
        f"drops: design {len(bench.dut_drops)}, expected 5"
    )
    assert [s for _, s in bench.dut_drops] == [beat_sensor(b) for b in extra]
    # Free one place, push one beat: it carries DROP; the next one does not.
    await bench.step(None, True)
    after = [bench.new_beat(rng) for _ in range(2)]
    await bench.step(after[0], False)
    await bench.step(after[1], False)  # dropped again: full
    await bench.drain(4 * depth + 10)
    assert bench.popped[:depth] == kept, "the beats held while full did not leave unchanged"
    assert bench.popped[depth] == after[0] | (1 << DROP_BIT), "first beat after the drop lacks DROP"
    assert not any(has_drop(b) for b in kept)
    # After the second drop the next beat that enters carries DROP again, and only it.
    nxt = [bench.new_beat(rng) for _ in range(2)]
    for beat in nxt:
        await bench.step(beat, True)
    await bench.drain(10)
    assert bench.popped[-2:] == [nxt[0] | (1 << DROP_BIT), nxt[1]]
    bench.finish(min_popped=depth + 3)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def full_drops_even_with_pop(dut):
    """A push that meets a full FIFO is dropped even if a beat leaves in the same cycle."""
    bench = FifoBench(dut)
    await bench.start()
    rng = rng_for("fifo_full_with_pop")
    depth = bench.depth
    for _ in range(depth):
        await bench.step(bench.new_beat(rng), False)
    await bench.idle(2, False)
    for round_index in range(3):
        before = len(bench.model_drops)
        await bench.step(bench.new_beat(rng), True)  # pop and push together while full
        assert len(bench.model_drops) == before + 1
        await bench.step(bench.new_beat(rng), False)  # one place free: accepted, carries DROP
        await bench.idle(2, False)
        assert int(dut.level_o.value) == depth, f"round {round_index}: level_o after refill"
    await bench.drain(4 * depth + 10)
    drops = [b for b in bench.popped if has_drop(b)]
    assert len(drops) == 3, f"{len(drops)} beats with DROP, expected 3"
    bench.finish(min_popped=depth + 3)


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def full_rate_streaming(dut):
    """Push and pop every cycle: no drop, one beat out per cycle, order kept."""
    bench = FifoBench(dut)
    await bench.start()
    rng = rng_for("fifo_full_rate")
    sent = []
    for _ in range(600):
        beat = bench.new_beat(rng)
        sent.append(beat)
        await bench.step(beat, True)
    popped_before_drain = len(bench.popped)
    await bench.drain(bench.depth + 10)
    assert not bench.model_drops, "drops while streaming at full rate with tready high"
    assert bench.popped == sent, "beats out of order or changed"
    assert popped_before_drain >= 600 - 3, f"only {popped_before_drain} of 600 beats left in time"
    assert bench.max_level <= 3, f"level reached {bench.max_level} at full rate"
    bench.finish(min_popped=600)


async def random_traffic(bench: FifoBench, rng: random.Random, cycles: int, profile: str) -> None:
    burst_ready = True
    for _ in range(cycles):
        if profile == "bursty":
            if rng.random() < 0.05:
                burst_ready = not burst_ready
            tready = burst_ready and rng.random() < 0.9
            push = rng.random() < 0.5
        elif profile == "mostly_full":
            tready = rng.random() < 0.3
            push = rng.random() < 0.6
        else:  # balanced
            tready = rng.random() < 0.5
            push = rng.random() < 0.5
        await bench.step(bench.new_beat(rng) if push else None, tready)


@cocotb.test(timeout_time=watchdog_ns(12_000), timeout_unit="ns")
async def random_push_and_backpressure(dut):
    """Random pushes and tready on fixed seeds, beat by beat against the model."""
    bench = FifoBench(dut)
    await bench.start()
    for profile in ("balanced", "bursty", "mostly_full"):
        await random_traffic(bench, rng_for(f"fifo_random_{profile}"), 3_000, profile)
        await bench.drain(4 * bench.depth + 10)
    assert len(bench.model_drops) >= 50, "random traffic never filled the FIFO"
    assert bench.max_level == bench.depth
    bench.finish(min_popped=2_000)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def reset_with_beats_inside(dut):
    """A reset empties the FIFO at once; beats after the release are fresh (no DROP)."""
    bench = FifoBench(dut)
    await bench.start()
    rng = rng_for("fifo_reset_with_beats")
    for round_index in range(3):
        for _ in range(bench.depth + 3):
            await bench.step(bench.new_beat(rng), False)
        await bench.idle(2, False)
        # Asynchronous reset away from the falling edge: tvalid and level clear at once.
        await RisingEdge(dut.clk_i)
        await Timer(3 + round_index, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert not int(dut.m_axis_tvalid_o.value), "tvalid not cleared at once by reset"
        assert int(dut.level_o.value) == 0, "level_o not cleared at once by reset"
        for _ in range(2):
            await bench.step(None, True, reset=True)
        beats = [bench.new_beat(rng) for _ in range(2)]  # fits the smallest depth
        start = len(bench.popped)
        for beat in beats:
            await bench.step(beat, rng.random() < 0.5)
        await bench.drain(20)
        assert bench.popped[start:] == beats, "beats after reset differ (stale data or DROP)"
    bench.finish(min_popped=6)


# ------------------------------------------------------------------------------------------------
# pytest entries: the default depth and the two ends of the range
# ------------------------------------------------------------------------------------------------


def run_depth(depth: int, seed_name: str) -> None:
    import simrun

    simrun.run(
        toplevel="tb_stream_fifo",
        test_module="test_stream_fifo",
        build_name=f"unit_stream_fifo_d{depth}",
        seed_name=seed_name,
        extra_sources=[WRAPPER],
        sources=SOURCES,
        parameters={"FIFO_DEPTH": depth},
        plusargs=[f"+fifo_depth={depth}"],
    )


def test_stream_fifo_depth_16():
    run_depth(16, "stream_fifo_default_depth")


def test_stream_fifo_depth_2():
    run_depth(2, "stream_fifo_depth_two")


def test_stream_fifo_depth_32():
    run_depth(32, "stream_fifo_depth_thirty_two")
