"""Unit tests of ivory_frame_builder: a finished DATA read into one 128-bit sample beat.

The expected beat comes from a Python reference of the specification (section 7): TIME, SENSOR,
FLAGS, SEQ and FORMAT from the frame metadata; each axis is
{DATAx1, DATAx0[7:4]} as a 12-bit two's complement value sign-extended to 16 bits; the
reserved bits are zero; SUSPECT is set when all six data bytes are 0xFF; the beat leaves
with DROP clear (the FIFO adds it), one cycle after the frame (section 13: registered).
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
    REPO_ROOT / "rtl" / "accel_seq" / "ivory_frame_builder.sv",
]

CLK_PERIOD_NS = 20
MAX_REPORTED_ERRORS = 20
# Flags a sensor controller can set in the metadata; SUSPECT and DROP are added downstream
# and bits 7:5 are zero (section 7).
UPSTREAM_FLAGS = (1 << ps.FLAG_POLLED) | (1 << ps.FLAG_OVERRUN) | (1 << ps.FLAG_FIRST)


def rng_for(name: str) -> random.Random:
    """A random generator fixed by a readable seed name."""
    return random.Random(zlib.crc32(name.encode()))


def watchdog_ns(cycles: int) -> int:
    return cycles * CLK_PERIOD_NS


# ------------------------------------------------------------------------------------------------
# Reference (section 7)
# ------------------------------------------------------------------------------------------------


def axis_value(low_byte: int, high_byte: int) -> int:
    """{DATAx1, DATAx0[7:4]} as 12-bit two's complement, sign-extended to 16 bits."""
    raw = (high_byte << 4) | (low_byte >> 4)
    if raw & 0x800:
        raw -= 0x1000
    return raw & 0xFFFF


def is_suspect(rdata: list[int]) -> bool:
    return all(byte == 0xFF for byte in rdata)


def reference_beat(frame: dict) -> dict:
    meta = frame["meta"]
    rdata = frame["rdata"]
    flags = meta["flags"] & ~(1 << ps.FLAG_DROP) & 0xFF
    if is_suspect(rdata):
        flags |= 1 << ps.FLAG_SUSPECT
    return {
        "reserved_hi": 0,
        "z": axis_value(rdata[4], rdata[5]),
        "y": axis_value(rdata[2], rdata[3]),
        "x": axis_value(rdata[0], rdata[1]),
        "format": meta["format"],
        "seq": meta["seq"],
        "flags": flags,
        "reserved_lo": 0,
        "sensor": frame["sensor"],
        "timestamp": meta["timestamp"],
    }


def make_frame(sensor, rdata, timestamp=0, flags=0, seq=0, fmt=0x4F) -> dict:
    return {
        "sensor": sensor,
        "meta": {"timestamp": timestamp, "flags": flags, "seq": seq, "format": fmt},
        "rdata": list(rdata),
    }


def random_frame(rng: random.Random) -> dict:
    rdata = [rng.randrange(256) for _ in range(6)]
    if rng.random() < 0.1:
        rdata = [0xFF] * 6
    elif rng.random() < 0.1:
        rdata = [0xFF] * 6
        rdata[rng.randrange(6)] = rng.choice([0xFE, 0xF0, 0x7F, 0xEF, 0x00])
    flags = rng.randrange(256) & UPSTREAM_FLAGS
    if rng.random() < 0.3:
        flags |= 1 << ps.FLAG_DROP  # must leave cleared
    return make_frame(
        sensor=rng.randrange(8),
        rdata=rdata,
        timestamp=rng.randrange(1 << 32),
        flags=flags,
        seq=rng.randrange(256),
        fmt=rng.randrange(256),
    )


# ------------------------------------------------------------------------------------------------
# Bench
# ------------------------------------------------------------------------------------------------


class FrameBench:
    """Drives one frame (or none) per cycle and compares each cycle with the reference.

    Cycle k: inputs written at the falling edge, outputs read in the same cycle's read-only
    phase. A frame presented in cycle k must appear as beat_valid_o/beat_o in cycle k + 1.
    The spec does not fix the cycle of suspect_o; it must pulse once per SUSPECT beat with the
    sensor, at one fixed latency of 0 or 1 cycles from the frame, the same for the whole run.
    """

    def __init__(self, dut, check_suspect: bool = True) -> None:
        self.dut = dut
        self.check_suspect = check_suspect
        self.cycle = 0
        self.errors: list[str] = []
        self.expected_beat = None  # beat due in the current cycle
        self.beats = 0
        self.suspect_expected: list[tuple[int, int]] = []  # (cycle of the frame, sensor)
        self.suspect_seen: list[tuple[int, int]] = []
        self.in_reset = True

    def error(self, text: str) -> None:
        if len(self.errors) < MAX_REPORTED_ERRORS:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.frame_valid_i.value = 0
        dut.frame_i.value = 0
        assert len(dut.frame_i) == ps.width("frame_req_t"), "frame_i width differs from package"
        assert len(dut.beat_o) == ps.width("sample_beat_t"), "beat_o width differs from package"
        Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(dut.clk_i)

    async def cycle_step(self, frame: dict | None, reset: bool = False) -> None:
        """One clock cycle with `frame` presented (None: frame_valid_i low)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0 if reset else 1
        dut.frame_valid_i.value = 1 if frame is not None else 0
        if frame is not None:
            dut.frame_i.value = ps.pack("frame_req_t", **frame)
        await ReadOnly()
        self.cycle += 1
        if reset:
            # Asynchronous reset: no beat and no suspect pulse, at once.
            self.expected_beat = None
            self.in_reset = True
            if int(dut.beat_valid_o.value):
                self.error(f"cycle {self.cycle}: beat_valid_o high in reset")
            if self.check_suspect and int(dut.suspect_o.value):
                self.error(f"cycle {self.cycle}: suspect_o high in reset")
            return
        valid = int(dut.beat_valid_o.value)
        if self.expected_beat is None:
            if valid:
                self.error(f"cycle {self.cycle}: beat_valid_o without a frame in the cycle before")
        else:
            if not valid:
                self.error(f"cycle {self.cycle}: beat_valid_o low one cycle after a frame")
            else:
                beat = ps.unpack("sample_beat_t", dut.beat_o.value)
                if beat != self.expected_beat:
                    diff = {
                        key: (beat[key], self.expected_beat[key])
                        for key in beat
                        if beat[key] != self.expected_beat[key]
                    }
                    self.error(f"cycle {self.cycle}: beat fields (design, reference) {diff}")
                self.beats += 1
        if int(dut.suspect_o.value):
            self.suspect_seen.append((self.cycle, int(dut.suspect_sensor_o.value)))
        self.in_reset = False
        # The next cycle's expectation.
        if frame is not None:
            self.expected_beat = reference_beat(frame)
            if is_suspect(frame["rdata"]):
                self.suspect_expected.append((self.cycle, frame["sensor"]))
        else:
            self.expected_beat = None

    async def idle(self, cycles: int) -> None:
        for _ in range(cycles):
            await self.cycle_step(None)

    def finish(self, min_beats: int) -> None:
        assert self.beats >= min_beats, f"only {self.beats} beats compared"
        assert not self.errors, f"{len(self.errors)} mismatches; first: {self.errors[0]}"
        if not self.check_suspect:
            return
        assert self.suspect_expected, "no SUSPECT frame was presented"
        for latency in (0, 1):
            shifted = [(cycle + latency, sensor) for cycle, sensor in self.suspect_expected]
            if shifted == self.suspect_seen:
                return
        raise AssertionError(
            f"suspect_o pulses (cycle, sensor) {self.suspect_seen[:8]}... do not match the "
            f"SUSPECT frames {self.suspect_expected[:8]}... at latency 0 or 1"
        )


# ------------------------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_ns(3_000), timeout_unit="ns")
async def directed_fields(dut):
    """Suspect and near-suspect data, sign extension, extremes, every field and sensor."""
    bench = FrameBench(dut)
    await bench.start()
    await bench.cycle_step(None, reset=True)
    await bench.idle(2)

    frames = []
    # All 0xFF: SUSPECT, axes -1.
    frames += [make_frame(sensor, [0xFF] * 6, timestamp=0x1000 + sensor) for sensor in range(8)]
    # One byte off 0xFF, also only in a low nibble that the axes ignore: not suspect.
    for index in range(6):
        for value in (0xFE, 0xF0, 0x7F, 0x00):
            rdata = [0xFF] * 6
            rdata[index] = value
            frames.append(make_frame(index, rdata, seq=value))
    # Sign extension of each axis: 0x800 (most negative), 0x7FF (most positive), 0xFFF,
    # 0x000, 0x001, with garbage in the ignored low nibble of DATAx0.
    for low, high in ((0x0F, 0x80), (0xF0, 0x7F), (0xF5, 0xFF), (0x0A, 0x00), (0x1C, 0x00)):
        frames.append(make_frame(1, [low, high, 0x00, 0x00, 0x00, 0x00]))
        frames.append(make_frame(2, [0x00, 0x00, low, high, 0x00, 0x00]))
        frames.append(make_frame(3, [0x00, 0x00, 0x00, 0x00, low, high]))
    frames.append(make_frame(4, [0x0F, 0x80, 0xF0, 0x7F, 0x3A, 0xC5]))
    # Metadata extremes and every flag bit a controller sets; DROP is cleared.
    frames.append(make_frame(7, [0x12] * 6, timestamp=0xFFFFFFFF, flags=0x1D, seq=0xFF, fmt=0xFF))
    frames.append(make_frame(0, [0x34] * 6, timestamp=0, flags=0x01, seq=0, fmt=0))
    frames.append(make_frame(5, [0xFF] * 6, timestamp=0x80000000, flags=0x1D, seq=0x80, fmt=0x4F))
    for flag in (ps.FLAG_DROP, ps.FLAG_POLLED, ps.FLAG_OVERRUN, ps.FLAG_FIRST):
        frames.append(make_frame(6, [0x56] * 6, flags=1 << flag, timestamp=0xA5A5A5A5))

    # Spot checks of the reference against hand-worked values from the spec's rule.
    assert axis_value(0x0F, 0x80) == 0xF800
    assert axis_value(0xF0, 0x7F) == 0x07FF
    assert axis_value(0x10, 0x00) == 0x0001
    assert axis_value(0xFF, 0xFF) == 0xFFFF

    # Back to back, then with gaps.
    for frame in frames:
        await bench.cycle_step(frame)
    await bench.idle(2)
    for frame in frames:
        await bench.cycle_step(frame)
        await bench.idle(1)
    await bench.idle(3)
    assert len(bench.suspect_expected) == 2 * 9
    bench.finish(min_beats=2 * len(frames))


@cocotb.test(timeout_time=watchdog_ns(6_000), timeout_unit="ns")
async def random_frames(dut):
    """Random frames at random spacing, beat by beat against the reference."""
    bench = FrameBench(dut)
    await bench.start()
    await bench.cycle_step(None, reset=True)
    rng = rng_for("frame_builder_random_frames")
    for _ in range(4_000):
        if rng.random() < 0.6:
            await bench.cycle_step(random_frame(rng))
        else:
            await bench.cycle_step(None)
    await bench.idle(2)
    assert len(bench.suspect_expected) >= 50
    bench.finish(min_beats=2_000)


@cocotb.test(timeout_time=watchdog_ns(2_000), timeout_unit="ns")
async def reset_between_frames(dut):
    """An asynchronous reset drops the beat in flight; frames after the release are built.

    suspect_o is not compared here: its latency is free, so a frame cut by the reset may or
    may not have pulsed it. The other tests compare it.
    """
    bench = FrameBench(dut, check_suspect=False)
    await bench.start()
    await bench.cycle_step(None, reset=True)
    rng = rng_for("frame_builder_reset")
    for _ in range(30):
        for _ in range(rng.randint(1, 6)):
            await bench.cycle_step(random_frame(rng))
        # Reset in the cycle after a frame: its beat must not appear. No frame is presented
        # while in reset: the scheduler upstream shares the reset.
        for _ in range(rng.randint(1, 3)):
            await bench.cycle_step(None, reset=True)
        await bench.idle(rng.randint(0, 2))
    # Reset asserted away from the falling edge also clears the output at once.
    await bench.cycle_step(make_frame(3, [0xFF] * 6))
    await RisingEdge(dut.clk_i)
    await Timer(3, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    assert not int(dut.beat_valid_o.value), "beat_valid_o not cleared by the reset at once"
    await bench.cycle_step(None, reset=True)
    await bench.idle(3)
    bench.finish(min_beats=60)


# ------------------------------------------------------------------------------------------------
# pytest entry
# ------------------------------------------------------------------------------------------------


def test_frame_builder():
    import simrun

    simrun.run(
        toplevel="ivory_frame_builder",
        test_module="test_frame_builder",
        build_name="unit_frame_builder",
        seed_name="frame_builder",
        sources=SOURCES,
    )
