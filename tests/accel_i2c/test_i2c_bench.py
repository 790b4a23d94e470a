"""Checks of the I2C bench itself on a pins-only top driven by a Python master: with correct
Fast-mode timing the target models answer, the monitor reports nothing and sigrok-cli decodes
the same bytes; with each figure broken on purpose the monitor reports that figure.
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import simrun
from i2c_bus import CLK_NS, I2cBus, now_ps, read_bit
from i2c_monitor import I2cBusMonitor
from i2c_sigrok import I2cTraceRecorder, decode_transfers, writes_of
from i2c_target import ADDR_ALT_HIGH, ADDR_ALT_LOW, DEVID_VALUE, Adxl345I2cTarget

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
CLOCK_PHASE_PS = 1000

# The engine's default timing (specification, sections 3 and 4.2): L 80, Hc 45, Q = L / 4.
GOOD = {"low": 80, "high": 45, "quarter": 20}
FRAME_KEYS = ("address", "read", "address_ack", "bytes")


class PinMaster:
    """A master on tb_i2c_pins: pulls set at a falling edge take effect at the next rising
    edge, as the engine's flops do. Timing in cycles: low L, high Hc (from SCL read high at
    the pin), data change Q after the SCL pull."""

    def __init__(self, dut, low, high, quarter):
        self.dut = dut
        self.low = low
        self.high = high
        self.quarter = quarter
        self.scl_pulled = False
        self.sda_pulled = False

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    def scl(self, pull):
        self.scl_pulled = pull
        self.dut.scl_pull_i.value = int(pull)

    def sda(self, pull):
        self.sda_pulled = pull
        self.dut.sda_pull_i.value = int(pull)

    async def high_phase(self, cycles=None, sample=True):
        """SCL released: wait for it to read high, hold it high, sample SDA in the middle."""
        self.scl(False)
        while read_bit(self.dut.scl_i) != 1:
            await FallingEdge(self.dut.clk_i)
        cycles = self.high if cycles is None else cycles
        await self.cycles(cycles // 2)
        value = read_bit(self.dut.sda_i)
        await self.cycles(cycles - cycles // 2)
        return value

    async def start(self, hold=None):
        self.sda(True)
        await self.cycles(self.high if hold is None else hold)
        self.scl(True)

    async def clock(self, sda_pull, low=None, quarter=None):
        """One clock from the SCL pull: SDA set at Q, SCL released at L; returns the SDA sample."""
        quarter = self.quarter if quarter is None else quarter
        low = self.low if low is None else low
        await self.cycles(quarter)
        self.sda(sda_pull)
        await self.cycles(low - quarter)
        value = await self.high_phase()
        self.scl(True)
        return value

    async def write_byte(self, value):
        for bit in range(7, -1, -1):
            await self.clock(not (value >> bit) & 1)
        return await self.clock(False) == 0

    async def read_byte(self, ack):
        value = 0
        for _ in range(8):
            value = (value << 1) | await self.clock(False)
        await self.clock(ack)
        return value

    async def stop(self, setup=None):
        await self.cycles(self.quarter)
        self.sda(True)
        await self.cycles(self.low - self.quarter)
        self.scl(False)
        while read_bit(self.dut.scl_i) != 1:
            await FallingEdge(self.dut.clk_i)
        await self.cycles(self.high if setup is None else setup)
        self.sda(False)

    async def repeated_start(self, setup=None):
        await self.cycles(self.quarter)
        self.sda(False)
        await self.cycles(self.low - self.quarter)
        self.scl(False)
        while read_bit(self.dut.scl_i) != 1:
            await FallingEdge(self.dut.clk_i)
        await self.cycles(self.high if setup is None else setup)
        self.sda(True)
        await self.cycles(self.high)
        self.scl(True)

    async def write(self, dev, register, data):
        await self.start()
        acks = [await self.write_byte(dev << 1)]
        if acks[0]:
            for value in [register, *data]:
                acks.append(await self.write_byte(value))
                if not acks[-1]:
                    break
        await self.stop()
        await self.cycles(self.low + 10)
        return acks

    async def read(self, dev, register, count):
        await self.start()
        acks = [await self.write_byte(dev << 1)]
        values = []
        if acks[0]:
            acks.append(await self.write_byte(register))
            await self.repeated_start()
            acks.append(await self.write_byte((dev << 1) | 1))
            if acks[-1]:
                for index in range(count):
                    values.append(await self.read_byte(index < count - 1))
        await self.stop()
        await self.cycles(self.low + 10)
        return acks, values


class PinBench:
    def __init__(self, dut, name, rise_ns, fall_ns, timing=None):
        self.dut = dut
        self.name = name
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{name}")
        self.bus = I2cBus(dut, self.rng, CLOCK_PHASE_PS, rise_ns=rise_ns, fall_ns=fall_ns)
        self.targets = [
            Adxl345I2cTarget(
                self.bus, ADDR_ALT_LOW, "adxl_0x53", seed=self.rng.randrange(1 << 30)
            ),
            Adxl345I2cTarget(
                self.bus, ADDR_ALT_HIGH, "adxl_0x1d", seed=self.rng.randrange(1 << 30)
            ),
        ]
        self.monitor = I2cBusMonitor(self.bus, name=f"{name}: monitor")
        timing = dict(GOOD if timing is None else timing)
        self.master = PinMaster(dut, timing["low"], timing["high"], timing["quarter"])

    async def start(self, first=True):
        """first: the first bench of a cocotb test starts the clock; later ones reuse it."""
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        if first:
            dut.clk_i.value = Immediate(0)
        dut.scl_pull_i.value = 0
        dut.sda_pull_i.value = 0
        if first:
            await Timer(CLOCK_PHASE_PS, unit="ps")
            Clock(dut.clk_i, CLK_NS, unit="ns").start()
        await Timer(3 * CLK_NS, unit="ns")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.bus.start()
        self.monitor.start()
        await self.master.cycles(100)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def clean_transfers_pass(dut):
    """Correct timing, slow and fast lines: the targets answer, the monitor reports nothing,
    the decode and sigrok-cli agree with what was sent."""
    for index, (rise_ns, fall_ns) in enumerate(((19.999, 19.999), (300, 100))):
        bench = PinBench(dut, f"clean_{rise_ns}", rise_ns, fall_ns)
        await bench.start(first=index == 0)
        trace = Path.cwd() / f"bench_clean_{int(rise_ns)}.vcd"
        recorder = I2cTraceRecorder(trace, bench.bus)
        recorder.start()
        master = bench.master
        sent = []
        for dev in (ADDR_ALT_LOW, ADDR_ALT_HIGH):
            data = [bench.rng.randrange(256) for _ in range(3)]
            acks = await master.write(dev, 0x1E, data)
            assert acks == [True] * 5, f"write to 0x{dev:02X}: ACKs {acks}"
            sent += [(dev, 0x1E + index, value) for index, value in enumerate(data)]
            acks, values = await master.read(dev, 0x1E, 3)
            assert acks == [True] * 3 and values == data, f"read back {values} {acks}, wrote {data}"
            acks, values = await master.read(dev, 0x00, 1)
            assert values == [DEVID_VALUE], f"DEVID read {values}"
        acks = await master.write(0x2A, 0x1E, [1])
        assert acks == [False], f"absent address ACKed: {acks}"
        recorder.close()
        bench.monitor.check()
        assert len(bench.monitor.completed()) == 7, bench.monitor.transfers
        assert bench.monitor.measured["low_min"] >= 1300
        decoded = decode_transfers(trace)
        monitor_frames = [
            [{key: seg[key] for key in FRAME_KEYS} for seg in transfer["segments"]]
            for transfer in bench.monitor.transfers
        ]
        assert [transfer["segments"] for transfer in decoded] == monitor_frames, (
            f"sigrok-cli {decoded}\nmonitor {monitor_frames}"
        )
        assert writes_of(decoded) == sent, f"sigrok-cli writes {writes_of(decoded)}, sent {sent}"
        for target in bench.targets:
            mine = [(register, value) for dev, register, value in sent if dev == target.address]
            assert target.writes == mine
        # Leave the bus idle for the next bench on the same pins.
        await master.cycles(200)
        bench.bus.stop()


async def _expect_violation(dut, name, phrase, scenario, timing=None, first=False):
    bench = PinBench(dut, name, 19.999, 19.999, timing)
    await bench.start(first)
    await scenario(bench)
    await bench.master.cycles(200)
    bench.bus.stop()
    found = [text for text in bench.monitor.violations if phrase in text]
    assert found, f"{name}: monitor reported {bench.monitor.violations}, expected '{phrase}'"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def monitor_reports_each_violation(dut):
    """Each Fast-mode figure broken once, and illegal START/STOP placements."""

    async def write(bench):
        await bench.master.write(ADDR_ALT_LOW, 0x1E, [0x5A])

    cases = [
        ("short_low", "t_LOW", write, {"low": 60, "high": 70, "quarter": 15}),
        ("short_high", "t_HIGH", write, {"low": 100, "high": 26, "quarter": 25}),
        ("fast_clock", "SCL period", write, {"low": 66, "high": 30, "quarter": 16}),
        ("late_data", "t_HD;DAT", write, {"low": 80, "high": 45, "quarter": 47}),
        ("short_setup", "t_SU;DAT", write, {"low": 80, "high": 45, "quarter": 78}),
    ]
    for index, (name, phrase, scenario, timing) in enumerate(cases):
        await _expect_violation(dut, name, phrase, scenario, timing, first=index == 0)

    async def short_start_hold(bench):
        master = bench.master
        await master.start(hold=20)
        await master.write_byte(ADDR_ALT_LOW << 1)
        await master.stop()

    async def short_stop_setup(bench):
        master = bench.master
        await master.start()
        await master.write_byte(ADDR_ALT_LOW << 1)
        await master.stop(setup=20)

    async def short_sr_setup(bench):
        master = bench.master
        await master.start()
        await master.write_byte(ADDR_ALT_LOW << 1)
        await master.write_byte(0x00)
        await master.repeated_start(setup=20)
        await master.write_byte((ADDR_ALT_LOW << 1) | 1)
        await master.read_byte(False)
        await master.stop()

    async def short_bus_free(bench):
        master = bench.master
        await master.start()
        await master.write_byte(ADDR_ALT_LOW << 1)
        await master.stop(setup=50)
        await master.cycles(30)
        await master.start()
        await master.write_byte(ADDR_ALT_LOW << 1)
        await master.stop()

    async def stop_inside_byte(bench):
        master = bench.master
        await master.start()
        await master.write_byte(ADDR_ALT_HIGH << 1)
        for _ in range(3):
            await master.clock(False)
        await master.stop()

    async def start_inside_byte(bench):
        master = bench.master
        await master.start()
        await master.write_byte(ADDR_ALT_HIGH << 1)
        for _ in range(4):
            await master.clock(True)
        await master.repeated_start()
        await master.write_byte(ADDR_ALT_HIGH << 1)
        await master.stop()

    async def ten_clear_clocks(bench):
        master = bench.master
        bench.targets[0].hold_sda_for_falls(20)
        await master.cycles(100)
        master.scl(True)
        for _ in range(10):
            await master.clock(False)
        await master.stop()
        bench.targets[0].hold_sda_for_falls(0)

    for name, phrase, scenario in [
        ("short_start_hold", "t_HD;STA", short_start_hold),
        ("short_stop_setup", "t_SU;STO", short_stop_setup),
        ("short_sr_setup", "t_SU;STA", short_sr_setup),
        ("short_bus_free", "t_BUF", short_bus_free),
        ("stop_inside_byte", "STOP inside a byte", stop_inside_byte),
        ("start_inside_byte", "repeated START inside a byte", start_inside_byte),
        ("ten_clear_clocks", "more than nine", ten_clear_clocks),
    ]:
        await _expect_violation(dut, name, phrase, scenario)


# A master SCL fall of 300 ns (I2C-bus specification, Fast-mode t_f maximum); the master's data
# change 32 cycles after its pull keeps the 300 ns transmitter hold after the wire fall.
FULL_FALL_PS = 300_000
SLOW_FALL_QUARTER = 32


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t_low_measured_on_the_wire(dut):
    """The monitor takes t_LOW from the SCL wire, not from the master's own edges: a master
    whose own low phase is 75 cycles (1,500 ns) with a 300 ns SCL fall gives 1,200 ns on the
    wire, which the monitor reports; with 80 cycles (1,600 ns) it gives 1,300 ns and the
    monitor reports nothing. In both, every t_LOW figure of the monitor is a wire low phase
    and lies a full fall time under the master's own low phase."""
    # L 75 with Hc 50 (the configuration before L 80 became the least), L 80 with Hc 45: both
    # keep the 400 kHz period.
    for index, (low, high, reported) in enumerate(((75, 50, True), (80, 45, False))):
        timing = {"low": low, "high": high, "quarter": SLOW_FALL_QUARTER}
        bench = PinBench(dut, f"t_low_{low}", 19.999, 19.999, timing)
        bench.bus.scl.set_full_fall(FULL_FALL_PS)
        wire = []
        own = []

        def record_scl(line, level, time_ps, wire=wire):
            if line == "scl":
                wire.append((time_ps, level))

        async def watch_master(own=own):
            while True:
                await dut.scl_oe_o.value_change
                own.append((now_ps(), read_bit(dut.scl_oe_o)))

        bench.bus.listen(record_scl)

        watcher = cocotb.start_soon(watch_master())
        await bench.start(first=index == 0)
        await bench.master.write(ADDR_ALT_LOW, 0x1E, [0x5A])
        acks, values = await bench.master.read(ADDR_ALT_LOW, 0x1E, 2)
        assert acks == [True] * 3 and values[0] == 0x5A, (acks, values)
        await bench.master.cycles(200)
        watcher.cancel()
        bench.bus.stop()
        monitor = bench.monitor
        figures = monitor.history.get("low_min", [])
        wire_lows = [(rise, (rise - fall) / 1000)
                     for (fall, level_f), (rise, level_r) in zip(wire, wire[1:])
                     if level_f == 0 and level_r == 1]
        own_lows = [(release - pull) / 1000
                    for (pull, level_p), (release, level_r) in zip(own, own[1:])
                    if level_p == 1 and level_r == 0]
        # Write: 19 + 9 clocks; read of two bytes: 29 + 18 (specification, section 4.4).
        assert len(figures) == 28 + 47, f"L {low}: {len(figures)} t_LOW figures, 75 clocks sent"
        assert figures == wire_lows, f"L {low}: monitor {figures[:3]}..., wire {wire_lows[:3]}..."
        assert own_lows == [low * CLK_NS] * len(figures), f"L {low}: master's own lows {set(own_lows)}"
        shortest = min(value for _, value in figures)
        assert low * CLK_NS - 301 < shortest < low * CLK_NS - 279, (
            f"L {low}: shortest t_LOW {shortest} ns, a 300 ns fall under {low * CLK_NS} ns"
        )
        found = [text for text in monitor.violations if "t_LOW" in text]
        others = [text for text in monitor.violations if "t_LOW" not in text]
        assert not others, f"L {low}: monitor reported {others}"
        if reported:
            assert len(found) == len(figures), f"L {low}: t_LOW reports {found[:3]}"
        else:
            assert not found, f"L {low}: t_LOW reported {found[:3]}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def target_faults(dut):
    """The target model's faults as a master sees them: NACKs, all-ones, corruption,
    stretching, SDA held for a number of clocks, and INT dropped after the burst."""
    bench = PinBench(dut, "target_faults", 19.999, 19.999)
    await bench.start()
    master = bench.master
    low, high = bench.targets
    low.nack_byte = 2
    acks = await master.write(ADDR_ALT_LOW, 0x1E, [1, 2, 3])
    assert acks == [True, True, True, False], f"NACK on the second data byte: {acks}"
    low.nack_byte = None
    low.nack_read_address = True
    acks, values = await master.read(ADDR_ALT_LOW, 0x1E, 2)
    assert acks == [True, True, False] and values == [], (acks, values)
    low.nack_read_address = False
    low.all_ones = True
    acks, values = await master.read(ADDR_ALT_LOW, 0x00, 3)
    assert values == [0xFF] * 3, values
    low.all_ones = False
    low.corrupt = {0x00: 0x10}
    acks, values = await master.read(ADDR_ALT_LOW, 0x00, 1)
    assert values == [DEVID_VALUE ^ 0x10], values
    low.corrupt = {}
    high.stretch_ns = 4000
    acks, values = await master.read(ADDR_ALT_HIGH, 0x00, 2)
    assert values == [DEVID_VALUE, 0x00] and high.stretches > 20, (values, high.stretches)
    high.stretch_ns = None
    high.new_sample([1, 2, 3, 4, 5, 6])
    assert high.int_level == 1
    acks, values = await master.read(ADDR_ALT_HIGH, 0x32, 6)
    assert values == [1, 2, 3, 4, 5, 6] and high.int_level == 0, (values, high.int_level)
    await master.cycles(200)
    # SDA held for three clocks, then released: a master sees it high in the third.
    high.hold_sda_for_falls(3)
    await master.cycles(100)
    assert read_bit(dut.sda_i) == 0
    samples = []
    master.scl(True)
    for _ in range(4):
        samples.append(await master.clock(False))
    await master.stop()
    assert samples == [0, 0, 1, 1], f"SDA samples during the clear: {samples}"
    await master.cycles(200)
    bench.monitor.check()
    assert [clear["clocks"] for clear in bench.monitor.bus_clears] == [4], bench.monitor.bus_clears


def test_i2c_bench_checks():
    """The bench's own checks on the pins-only top."""
    simrun.run(
        toplevel="tb_i2c_pins",
        test_module="test_i2c_bench",
        build_name="i2c_bench_pins",
        seed_name="i2c_bench_pins",
        sources=[HERE / "wrappers" / "tb_i2c_pins.sv"],
        tests_dir=HERE,
    )
