"""Unit tests of ivory_temp3w_engine, the 3-wire bit engine (specification sections 4 and 12).

The DS1626 model answers on the pins and the bus monitor checks the data sheet's AC table and
the exact cycle counts of section 4.2. Checked here: every transfer shape with random data,
the request handshake (RST rises at the edge that takes the request; back-to-back requests
keep a gap of exactly 2H), the response pulse in cycle R_(n-1) + 2 with the bits the part put
on DQ, and reset at random points (RST low, CLK high, DQ released at once; the engine starts
again in the gap).
"""

from __future__ import annotations

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import simrun
import temp3w_plant as plant
from temp3w_monitor import Temp3wBusMonitor
from temp3w_plant import DqLine, Ds1626, now_ns

REPO = Path(__file__).resolve().parents[2]
WRAPPER = REPO / "tests" / "temp3w" / "wrappers" / "tb_temp3w_engine_cfg.sv"
FILE_LIST = REPO / "rtl" / "temp3w" / "temp3w.f"
CLK_NS = 20
OFF_EDGE_NS = 7
LEN_NONE, LEN_8, LEN_12 = 0, 1, 2
RELEASE_CYCLES = 4  # DqReleaseCycles of the package (specification section 3)

# (command, length code, read) of every transfer the controller uses, from the Command Set.
SHAPES = [
    (plant.CMD_START_CONVERT, LEN_NONE, 0),
    (plant.CMD_READ_CONFIG, LEN_8, 1),
    (plant.CMD_WRITE_CONFIG, LEN_8, 0),
    (plant.CMD_READ_TEMP, LEN_12, 1),
    (plant.CMD_READ_TH, LEN_12, 1),
    (plant.CMD_READ_TL, LEN_12, 1),
    (plant.CMD_WRITE_TH, LEN_12, 0),
    (plant.CMD_WRITE_TL, LEN_12, 0),
]
DATA_BITS = {LEN_NONE: 0, LEN_8: 8, LEN_12: 12}


def pack_request(command, length, read, wdata):
    """t3w_req_t: cmd [22:15], len [14:13], read [12], wdata [11:0]."""
    return (command & 0xFF) << 15 | (length & 0x3) << 13 | (read & 1) << 12 | (wdata & 0xFFF)


class EngineBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.clk_div = int(cocotb.plusargs.get("temp3w_clk_div", 50))
        self.half = self.clk_div // 2
        self.responses: list[tuple[float, int]] = []
        self.accepts: list[float] = []
        self.resets: list[tuple[float, float]] = []

    async def start(self):
        dut = self.dut
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        dut.req_valid_i.value = Immediate(0)
        dut.req_i.value = Immediate(0)
        dut.t3w_dq_i.value = Immediate(1)
        self.first_edge_ns = now_ns() + CLK_NS // 2
        Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        self.line = DqLine(dut.t3w_dq_o, dut.t3w_dq_oe_o, dut.t3w_dq_i)
        await Timer(CLK_NS, unit="ns")
        self.line.start()
        self.part = Ds1626(dut.t3w_rst_o, dut.t3w_clk_o, self.line, lambda: 0, eeprom_write_ns=0,
                           log=dut._log, seed=self.rng.randrange(1 << 30))
        self.part.start()
        # The engine knows nothing of the EEPROM wait: that is the controller's (note 7 is
        # checked at the top level).
        self.monitor = Temp3wBusMonitor(dut.t3w_rst_o, dut.t3w_clk_o, dut.t3w_dq_o, dut.t3w_dq_oe_o, self.line,
                                        reset_n=dut.rst_ni, eeprom_write_ns=0, half_cycles=self.half,
                                        release_cycles=RELEASE_CYCLES)
        self.monitor.parts.append(self.part)
        self.monitor.start()
        cocotb.start_soon(self._watch_outputs())
        await Timer(5 * CLK_NS + OFF_EDGE_NS, unit="ns")
        dut.rst_ni.value = 1
        self.resets.append((0.0, now_ns()))

    async def _watch_outputs(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            edge = now_ns()
            await ReadOnly()
            # Values in the cycle that this edge starts.
            if str(dut.rsp_valid_o.value) == "1":
                self.responses.append((edge, int(dut.rsp_o.value)))

    async def request(self, command, length, read, wdata=0, hold_idle=0):
        """Offer one request until the engine takes it; returns the edge time that took it."""
        dut = self.dut
        dut.req_i.value = pack_request(command, length, read, wdata)
        dut.req_valid_i.value = 1
        while True:
            await RisingEdge(dut.clk_i)
            edge = now_ns()
            # ready_watch() holds ready as it was in the cycle this edge ends.
            if self._ready_before:
                break
        self.accepts.append(edge)
        dut.req_valid_i.value = 0
        for _ in range(hold_idle):
            await RisingEdge(dut.clk_i)
        return edge

    _ready_before = False

    def randomize_part(self):
        part = self.part
        part.temperature = self.rng.randrange(1 << 12)
        part.th = self.rng.randrange(1 << 12)
        part.tl = self.rng.randrange(1 << 12)
        part.nv_config = self.rng.randrange(16)
        part.flags = self.rng.choice([0, plant.CFG_DONE, plant.CFG_DONE | plant.CFG_THF | plant.CFG_TLF])

    async def wait_idle(self):
        """Until the transfer just requested has ended (RST rises at the accepting edge)."""
        await Timer(CLK_NS, unit="ns")
        while str(self.dut.t3w_rst_o.value) != "0":
            await RisingEdge(self.dut.clk_i)


async def ready_watch(bench):
    """Keep bench._ready_before: req_ready_o as it was in the cycle before each edge."""
    dut = bench.dut
    while True:
        await ReadOnly()
        bench._ready_before = str(dut.req_ready_o.value) == "1"
        await RisingEdge(dut.clk_i)


def check_transfers(bench, requests):
    """requests: (command, length, read, wdata, accept edge) per transfer, in order."""
    completed = bench.monitor.completed()[: len(requests)]
    assert len(completed) == len(requests), f"{len(completed)} transfers for {len(requests)} requests"
    part_transfers = [t for t in bench.part.transfers if t.end_ns is not None]
    responses = list(bench.responses)[: len(requests)]
    assert len(responses) == len(requests), f"{len(responses)} responses for {len(requests)} requests"
    h_ns = bench.half * CLK_NS
    previous_end = None
    for index, ((command, length, read, wdata, accepted), seen, part_seen, (rsp_edge, rsp_value)) in enumerate(
            zip(requests, completed, part_transfers, responses)):
        what = f"transfer {index} ({command:#04x})"
        assert seen.command == command, f"{what}: command on DQ {seen.command:#04x}"
        bits = DATA_BITS[length]
        assert seen.bits == 8 + bits
        assert abs(seen.end_ns - seen.start_ns - (2 * (8 + bits) + 1) * h_ns) < 1e-3, f"{what}: RST high time"
        assert abs(seen.start_ns - accepted) < 1e-3, f"{what}: RST rose at {seen.start_ns}, request taken {accepted}"
        if previous_end is not None:
            assert seen.start_ns - previous_end >= 2 * h_ns - 1e-3
        previous_end = seen.end_ns
        # The response pulses in cycle R_(n-1) + 2.
        assert abs(rsp_edge - (seen.rising_ns[-1] + 2 * CLK_NS)) < 1e-3, (
            f"{what}: response in the cycle from {rsp_edge} ns, last rising CLK at {seen.rising_ns[-1]} ns")
        if read:
            expected = part_seen.value_out
            assert seen.read_value == expected
            assert rsp_value == expected, f"{what}: rdata {rsp_value:#x}, the part sent {expected:#x}"
        else:
            # The specification leaves rdata of a write open, except zero above the data width.
            assert rsp_value >> bits == 0, f"{what}: rdata {rsp_value:#x} for a write"
            if bits:
                assert part_seen.value_in == wdata & ((1 << bits) - 1), f"{what}: the part took {part_seen.value_in}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def every_shape_random_data(dut):
    """Every command and data length with random data, random idle time, and back to back."""
    bench = EngineBench(dut)
    await bench.start()
    cocotb.start_soon(ready_watch(bench))
    requests = []
    order = SHAPES * 4
    bench.rng.shuffle(order)
    for index, (command, length, read) in enumerate(order):
        bench.randomize_part()
        wdata = bench.rng.randrange(1 << 12)
        idle = 0 if index % 3 == 0 else bench.rng.randrange(3 * bench.half)
        accepted = await bench.request(command, length, read, wdata, hold_idle=idle)
        requests.append((command, length, read, wdata, accepted))
        # Keep the part's registers until its read has passed the command byte.
        while len(bench.part.transfers) < len(requests) or bench.part.transfers[-1].command is None:
            await RisingEdge(dut.clk_i)
    await bench.wait_idle()
    await Timer(4 * bench.half * CLK_NS, unit="ns")
    bench.monitor.check()
    check_transfers(bench, requests)
    # Back-to-back requests: the gap is exactly 2H.
    starts = [t.start_ns for t in bench.monitor.completed()]
    ends = [t.end_ns for t in bench.monitor.completed()]
    gaps = [start - end for start, end in zip(starts[1:], ends)]
    assert min(gaps) == 2 * bench.half * CLK_NS, f"shortest gap {min(gaps)} ns"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def all_ones_and_zeros(dut):
    """Reads of all-zero and all-one registers, and a part that does not drive (pull-up)."""
    bench = EngineBench(dut)
    await bench.start()
    cocotb.start_soon(ready_watch(bench))
    requests = []
    for level in (0, 0xFFF):
        bench.part.temperature = level
        bench.part.th = level
        for command, length, read in ((plant.CMD_READ_TEMP, LEN_12, 1), (plant.CMD_READ_TH, LEN_12, 1),
                                      (plant.CMD_WRITE_TL, LEN_12, 0)):
            accepted = await bench.request(command, length, read, level)
            requests.append((command, length, read, level, accepted))
    await bench.wait_idle()
    bench.part.float_dq = True
    accepted = await bench.request(plant.CMD_READ_TEMP, LEN_12, 1)
    await bench.wait_idle()
    await Timer(4 * bench.half * CLK_NS, unit="ns")
    bench.monitor.check()
    assert bench.responses[-1][1] == 0xFFF, "a floating DQ must read as all ones"
    assert len(bench.responses) == len(requests) + 1
    check_transfers(bench, requests)
    del accepted


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_at_random_points(dut):
    """Reset anywhere in a transfer: RST low, CLK high, DQ released at once; no response; the
    engine starts in the gap (RST low 2H after reset) and then works normally."""
    bench = EngineBench(dut)
    await bench.start()
    cocotb.start_soon(ready_watch(bench))
    h_ns = bench.half * CLK_NS
    for round_index in range(24):
        command, length, read = bench.rng.choice(SHAPES)
        if round_index < 2:
            command, length, read = plant.CMD_READ_TEMP, LEN_12, 1
        bench.randomize_part()
        responses_before = len(bench.responses)
        await bench.request(command, length, read, bench.rng.randrange(1 << 12))
        last_rise_ns = 2 * (8 + DATA_BITS[length]) * h_ns  # R_(n-1) after RST rose
        # Before the response cycle R_(n-1) + 2, so the transfer leaves no response behind.
        cut_ns = bench.rng.uniform(0, last_rise_ns + CLK_NS)
        if round_index < 2:
            # Between the last command bit and the turnaround, and between turnaround and bit 8.
            cut_ns = 16 * h_ns + (0 if round_index == 0 else RELEASE_CYCLES * CLK_NS) + CLK_NS
        await Timer(cut_ns // CLK_NS * CLK_NS + OFF_EDGE_NS, unit="ns")
        dut.rst_ni.value = 0
        reset_ns = now_ns()
        await ReadOnly()
        assert str(dut.t3w_rst_o.value) == "0" and str(dut.t3w_clk_o.value) == "1", "reset did not act at once"
        assert str(dut.t3w_dq_oe_o.value) == "0", "DQ not released at once"
        await Timer(bench.rng.randint(1, 4) * CLK_NS, unit="ns")
        dut.rst_ni.value = 1
        release_ns = now_ns()
        bench.resets.append((reset_ns, release_ns))
        assert len(bench.responses) == responses_before, "a response from a transfer cut by reset"
        # The next transfer starts no sooner than 2H after the reset.
        accepted = await bench.request(plant.CMD_READ_CONFIG, LEN_8, 1)
        assert accepted - release_ns >= 2 * h_ns - CLK_NS, f"RST rose {accepted - release_ns} ns after reset"
        await bench.wait_idle()
        assert len(bench.responses) == responses_before + 1
        assert bench.responses[-1][1] == bench.part.transfers[-1].value_out
    await Timer(4 * h_ns, unit="ns")
    bench.monitor.check()
    assert sum(1 for t in bench.monitor.transfers if t.cut_by_reset) >= 20


def run_build(build_name, seed_name, clk_div):
    simrun.run(
        toplevel="tb_temp3w_engine_cfg",
        test_module="test_temp3w_engine",
        build_name=build_name,
        seed_name=seed_name,
        file_list=FILE_LIST,
        tests_dir=REPO / "tests" / "temp3w",
        extra_sources=[WRAPPER],
        parameters={"CLK_DIV": clk_div},
        plusargs=[f"+temp3w_clk_div={clk_div}"],
    )


def test_temp3w_engine_default():
    """The default divider (1 MHz CLK)."""
    run_build("temp3w_engine_div50", "temp3w_engine_default", 50)


def test_temp3w_engine_fastest():
    """The smallest legal divider (1.67 MHz CLK, H = 300 ns)."""
    run_build("temp3w_engine_div30", "temp3w_engine_fastest", 30)
