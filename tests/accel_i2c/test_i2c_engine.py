"""Unit tests of the I2C bit engine (tb_i2c_engine) with ADXL345 target models at 0x53 and 0x1D.
Expected values: the specification, sections 4 and 5, and the bench's register model; the bus
monitor and the edge checker watch every transfer. This file builds the default configuration
for the transfer tests; test_i2c_engine_faults.py and test_i2c_engine_timing.py run the rest.
"""

from __future__ import annotations

from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import i2c_structs as structs
import simrun
from i2c_bus import CLK_NS, read_bit
from i2c_engine_bench import (
    ABSENT_ADDR,
    ADDR_ALT_HIGH,
    ADDR_ALT_LOW,
    STUCK_SLACK_CYCLES,
    EngineBench,
    random_wdata,
    rw_address,
    watchdog,
)
from i2c_sigrok import I2cTraceRecorder, decode_transfers, writes_of
from i2c_target import DEVID_VALUE, REG_DATAX0

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
FILE_LIST = REPO / "rtl" / "accel_i2c" / "accel_i2c.f"
WRAPPER = HERE / "wrappers" / "tb_i2c_engine.sv"
ADDRESSES = (ADDR_ALT_LOW, ADDR_ALT_HIGH)
FRAME_KEYS = ("address", "read", "address_ack", "bytes")
MAX_BYTES = structs.MAX_BYTES

# Default init table for I2C (specification, section 7): register, value.
INIT_TABLE = [(0x31, 0x0F), (0x2D, 0x08), (0x2C, 0x0D), (0x2E, 0x80)]


def stuck_override(bench, dev_addr, read, addr, nbytes, wdata, clock):
    """Response fields when SCL is held low from the low phase of clock `clock` (1: the first
    clock after START) until the time-out: the ACKs and read bytes completed before it."""
    acked_clocks = [9, 18] + ([28] if read else [9 * (index + 3) for index in range(nbytes)])
    ack = 0
    for bit, ack_clock in enumerate(acked_clocks):
        if ack_clock < clock:
            ack |= 1 << bit
    known = {}
    if read:
        registers = bench.model[dev_addr]
        for index in range(nbytes):
            first_bit_clock = 29 + 9 * index
            master_ack_clock = first_bit_clock + 8
            if master_ack_clock < clock:
                known[index] = registers[(addr + index) % 64]
            elif first_bit_clock >= clock:
                known[index] = 0
        for index in range(nbytes, MAX_BYTES):
            known[index] = 0
    else:
        known = dict.fromkeys(range(MAX_BYTES), 0)
    return {"err": structs.ERR_BUS_STUCK, "ack": ack, "rdata_known": known}


def transfer_clocks(read, nbytes):
    """SCL clocks of a plain transfer, the STOP's included (falls counted from START)."""
    return 29 + 9 * nbytes if read else 19 + 9 * nbytes


async def started(dut, name, **kwargs):
    bench = EngineBench(dut, name, **kwargs)
    await bench.start()
    return bench


async def wait_ready(bench, max_cycles):
    for _ in range(max_cycles):
        await FallingEdge(bench.dut.clk_i)
        if read_bit(bench.dut.req_ready_o) == 1:
            return
    raise AssertionError(f"req_ready_o not high within {max_cycles} cycles")


# ----------------------------------------------------------------------------------------------
# Transfer shapes
# ----------------------------------------------------------------------------------------------


@watchdog(1_500_000)
async def every_shape_both_addresses(dut):
    """Writes and reads of 1..6 bytes to both device addresses, exact lengths (section 4.4),
    power-on registers, and a six-byte sample read that drops INT."""
    bench = await started(dut, "every_shape_both_addresses")
    for dev in ADDRESSES:
        for nbytes in range(1, MAX_BYTES + 1):
            addr = rw_address(bench.rng, nbytes)
            await bench.transfer(dev, False, addr, nbytes, idle_cycles=bench.rng.randrange(4))
            await bench.transfer(dev, True, addr, nbytes, idle_cycles=bench.rng.randrange(4))
        result = await bench.transfer(dev, True, 0x00, 1)
        assert result["rsp"]["rdata"][0] == DEVID_VALUE
        await bench.transfer(dev, True, 0x2C, 2)
        target = bench.target_at(dev)
        sample = random_wdata(bench.rng, MAX_BYTES)
        target.new_sample(sample)
        bench.model[dev][REG_DATAX0 : REG_DATAX0 + MAX_BYTES] = sample
        assert target.int_level == 1
        result = await bench.transfer(dev, True, REG_DATAX0, MAX_BYTES)
        assert result["rsp"]["rdata"] == sample
        assert target.int_level == 0, "INT still high after the burst read"
    # The register byte on the wire is {2'b00, addr}: every register byte seen is below 0x40.
    for transfer in bench.monitor.completed():
        register = transfer["segments"][0]["bytes"][0][0]
        assert register < 0x40, f"register byte 0x{register:02X}"
    await bench.finish()


@watchdog(1_500_000)
async def nack_responses(dut):
    """Address NACK (absent device, either direction, and the read address only), data NACK on
    the register byte and on each write data byte: err, ack bits, the STOP right after the
    NACK, and the exact shortened lengths; a plain transfer after each."""
    bench = await started(dut, "nack_responses")
    low, high = bench.targets
    for read in (False, True):
        await bench.transfer(ABSENT_ADDR, read, 0x1E, 2)
        low.nack_address = True
        await bench.transfer(ADDR_ALT_LOW, read, 0x1E, 3)
        low.nack_address = False
        high.nack_byte = 0
        await bench.transfer(ADDR_ALT_HIGH, read, 0x1E, 2)
        high.nack_byte = None
        await bench.transfer(ADDR_ALT_HIGH, read, 0x1E, 2)
    for nbytes in range(1, MAX_BYTES + 1):
        for index in range(1, nbytes + 1):
            target = bench.targets[bench.rng.randrange(2)]
            target.nack_byte = index
            await bench.transfer(target.address, False, rw_address(bench.rng, nbytes), nbytes)
            target.nack_byte = None
    for nbytes in (1, 6):
        low.nack_read_address = True
        await bench.transfer(ADDR_ALT_LOW, True, 0x1E, nbytes)
        low.nack_read_address = False
        await bench.transfer(ADDR_ALT_LOW, True, 0x1E, nbytes)
    await bench.finish()


@watchdog(600_000)
async def all_ones_and_corrupt_readback(dut):
    """A target that sends 0xFF (ACKed, so no error) and one that corrupts a register's
    readback: the engine returns what was on the wire."""
    bench = await started(dut, "all_ones_and_corrupt_readback")
    low, high = bench.targets
    low.all_ones = True
    result = await bench.transfer(ADDR_ALT_LOW, True, REG_DATAX0, MAX_BYTES)
    assert result["rsp"]["rdata"] == [0xFF] * MAX_BYTES and result["rsp"]["err"] == 0
    low.all_ones = False
    for register, value in INIT_TABLE:
        await bench.transfer(ADDR_ALT_HIGH, False, register, 1, wdata=[value])
        high.corrupt = {register: 1 << bench.rng.randrange(8)}
        result = await bench.transfer(ADDR_ALT_HIGH, True, register, 1)
        assert result["rsp"]["rdata"][0] == value ^ high.corrupt[register]
        high.corrupt = {}
    await bench.finish()


@watchdog(1_500_000)
async def back_to_back_bus_free(dut):
    """Requests presented back to back: each is accepted L + 3 cycles after the previous
    response (the STOP's edge), section 4.5; t_BUF on the wire is checked by the monitor."""
    bench = await started(dut, "back_to_back_bus_free")
    requests = []
    for _ in range(10):
        dev = ADDRESSES[bench.rng.randrange(2)]
        read = bench.rng.random() < 0.5
        nbytes = bench.rng.randint(1, MAX_BYTES)
        addr = rw_address(bench.rng, nbytes)
        wdata = random_wdata(bench.rng, nbytes) if not read else []
        expect, _, _ = bench.expected(dev, read, addr, nbytes, wdata)
        requests.append((dev, read, addr, nbytes, wdata, expect))
    responses = len(bench.responses)
    accepted = []
    for index, (dev, read, addr, nbytes, wdata, _) in enumerate(requests):
        accepted.append(
            await bench.present(
                dev, read, addr, nbytes, wdata, hold=index < len(requests) - 1, now=index > 0
            )
        )
    await bench.wait_response(responses + len(requests) - 1, 20_000)
    answers = bench.responses[responses:]
    assert len(answers) == len(requests)
    for index, ((_, read, _, _, _, expect), (accept_edge, sensor)) in enumerate(
        zip(requests, accepted)
    ):
        response_edge, rsp = answers[index]
        bench.check_response(rsp, sensor, read, expect)
        if index:
            gap = accept_edge - answers[index - 1][0]
            assert gap == bench.timing.bus_free, (
                f"accepted {gap} cycles after the previous STOP's edge, section 4.5 gives "
                f"L + 3 = {bench.timing.bus_free}"
            )
    await bench.finish()
    assert bench.monitor.measured["buf_min"] >= 1300


@watchdog(3_000_000)
async def random_transfers_slow_lines(dut):
    """Random transfers and faults with rise times up to 300 ns and falls up to 100 ns: the
    data, the responses, the monitor, the edge checker and the length bounds."""
    bench = await started(dut, "random_transfers_slow_lines", exact=False, rise_ns=300, fall_ns=100)
    for _ in range(40):
        target = bench.targets[bench.rng.randrange(2)]
        dev = ABSENT_ADDR if bench.rng.random() < 0.05 else target.address
        read = bench.rng.random() < 0.5
        nbytes = bench.rng.randint(1, MAX_BYTES)
        fault = bench.rng.choice(["none"] * 6 + ["nack_byte", "nack_address", "all_ones"])
        if fault == "nack_byte":
            target.nack_byte = bench.rng.randint(0, 0 if read else nbytes)
        elif fault == "nack_address":
            target.nack_address = True
        elif fault == "all_ones":
            target.all_ones = True
        await bench.transfer(
            dev,
            read,
            rw_address(bench.rng, nbytes),
            nbytes,
            idle_cycles=bench.rng.randrange(200),
            check_length="bound",
        )
        target.nack_byte = None
        target.nack_address = False
        target.all_ones = False
    await bench.finish()


# ----------------------------------------------------------------------------------------------
# Clock stretching
# ----------------------------------------------------------------------------------------------


@watchdog(2_000_000)
async def clock_stretch_short(dut):
    """A target stretching SCL by a few microseconds, on every clock and on random clocks:
    the high phase counted from SCL seen high (edge checker), the data, and the length grown
    by the stretch."""
    bench = await started(dut, "clock_stretch_short")
    low_ns = bench.timing.low * CLK_NS
    for stretch_ns, every in ((4000, True), (low_ns + 30, True), (25_000, False)):
        for read in (False, True):
            target = bench.targets[bench.rng.randrange(2)]
            nbytes = bench.rng.randint(1, MAX_BYTES)
            clocks = transfer_clocks(read, nbytes)
            target.stretch_ns = stretch_ns
            target.stretch_clocks = (
                None if every else set(bench.rng.sample(range(1, clocks + 1), 5))
            )
            before = target.stretches
            result = await bench.transfer(
                target.address, read, rw_address(bench.rng, nbytes), nbytes, check_length=False
            )
            stretched = target.stretches - before
            assert stretched == (clocks if every else 5), f"{stretched} clocks stretched"
            extra = stretched * (stretch_ns - low_ns) / CLK_NS
            assert result["cycles"] >= result["nominal"] + extra - 2 * stretched, (
                f"{result['cycles']} cycles with {stretched} clocks stretched to {stretch_ns} ns; "
                f"at least {result['nominal']} + {extra:.0f} expected"
            )
            assert result["cycles"] <= result["nominal"] + extra + 4 * stretched
            target.stretch_ns = None
            target.stretch_clocks = None
    await bench.finish()


@watchdog(400_000)
async def stretch_just_below_limit(dut):
    """SCL held low by the target until 64 cycles before STRETCH_LIMIT runs out after the
    master's release: the transfer completes."""
    bench = await started(dut, "stretch_just_below_limit")
    timing = bench.timing
    target = bench.targets[0]
    clocks = transfer_clocks(True, 2)
    target.stretch_ns = (timing.low + timing.stretch_limit - 64) * CLK_NS
    target.stretch_clocks = {bench.rng.randint(1, clocks)}
    await bench.transfer(target.address, True, 0x1E, 2, check_length=False)
    target.stretch_ns = None
    await bench.finish()


@watchdog(1_200_000)
async def stretch_past_limit(dut):
    """SCL held low past STRETCH_LIMIT in an address byte, a write data byte, the Sr clock, a
    read data byte and the STOP's clock: BUS_STUCK that many cycles after the release, both
    lines released, the bytes done so far, no STOP; the next transfer works once SCL is
    let go."""
    bench = await started(dut, "stretch_past_limit")
    timing = bench.timing
    bench.monitor.allow_abandon = True
    cases = [
        (False, 3, 4),  # address byte
        (False, 3, 24),  # first write data byte
        (False, 2, 37),  # the STOP's clock after two data bytes
        (True, 4, 19),  # the Sr clock
        (True, 4, 33),  # first read data byte
        (True, 2, 46),  # second byte's master NACK
    ]
    for read, nbytes, clock in cases:
        target = bench.targets[bench.rng.randrange(2)]
        # Reads from the data registers (zero): a target cut while sending keeps SDA low to
        # the end of its byte and lets go in the master-ACK slot.
        addr = REG_DATAX0 if read else rw_address(bench.rng, nbytes)
        wdata = random_wdata(bench.rng, nbytes) if not read else []
        # The write's bytes before the stuck clock reach the target.
        override = stuck_override(bench, target.address, read, addr, nbytes, wdata, clock)
        if not read:
            for index, value in enumerate(wdata):
                if 9 * (index + 3) < clock:
                    bench.model[target.address][addr + index] = value
        target.stretch_ns = float("inf")
        target.stretch_clocks = {clock}
        releases = len(bench.scl_release_edges)
        result = await bench.transfer(
            target.address, read, addr, nbytes, wdata=wdata, override=override
        )
        release = bench.scl_release_edges[releases:][-1]
        waited = result["response_edge"] - release
        assert (
            timing.stretch_limit - STUCK_SLACK_CYCLES
            <= waited
            <= timing.stretch_limit + STUCK_SLACK_CYCLES
        ), f"BUS_STUCK {waited} cycles after the release, STRETCH_LIMIT is {timing.stretch_limit}"
        cocotb.log.info(f"clock {clock}: BUS_STUCK {waited} cycles after the SCL release")
        await ReadOnly()
        assert read_bit(dut.scl_oe_o) == 0 and read_bit(dut.sda_oe_o) == 0
        completed = len(bench.monitor.completed())
        await Timer(10 * timing.period * CLK_NS, unit="ns")
        assert len(bench.monitor.completed()) == completed, "STOP sent on a stuck bus"
        target.stretch_ns = None
        target.stretch_clocks = None
        target.release_scl()
        await Timer(timing.period * CLK_NS, unit="ns")
        clears = 1 if target.driving_sda_low() else 0
        await bench.transfer(
            target.address, True, addr, nbytes, check_length=False, bus_clears=clears
        )
    await bench.finish()


@watchdog(600_000)
async def scl_held_low_at_idle(dut):
    """SCL held low at idle: the engine takes the request after its bus-free wait runs out,
    sends nothing, and answers BUS_STUCK once the bus has stayed busy STRETCH_LIMIT cycles;
    a transfer works after SCL is let go."""
    bench = await started(dut, "scl_held_low_at_idle")
    timing = bench.timing
    await bench.transfer(ADDR_ALT_LOW, False, 0x1E, 1)
    bench.bus.scl.pull("holder", True)
    await Timer(4 * timing.low * CLK_NS, unit="ns")
    override = {"err": structs.ERR_BUS_STUCK, "ack": 0, "rdata": [0] * MAX_BYTES}
    pulls = len(bench.scl_release_edges)
    result = await bench.transfer(ADDR_ALT_LOW, True, 0x1E, 2, override=override)
    waited = result["response_edge"] - result["accept_edge"]
    assert (
        timing.stretch_limit - STUCK_SLACK_CYCLES
        <= waited
        <= timing.stretch_limit + 2 * timing.low + STUCK_SLACK_CYCLES
    ), f"BUS_STUCK {waited} cycles after the accepting edge, STRETCH_LIMIT {timing.stretch_limit}"
    cocotb.log.info(f"SCL held at idle: BUS_STUCK {waited} cycles after the accepting edge")
    assert len(bench.scl_release_edges) == pulls, "the engine clocked a held bus"
    assert not bench.checker.violations
    bench.bus.scl.pull("holder", False)
    await Timer(4 * timing.low * CLK_NS, unit="ns")
    await bench.transfer(ADDR_ALT_LOW, True, 0x1E, 2)
    await bench.finish()


# ----------------------------------------------------------------------------------------------
# Bus clear and reset
# ----------------------------------------------------------------------------------------------


@watchdog(2_000_000)
async def bus_clear_frees_after_k_clocks(dut):
    """SDA held low at idle by a target that lets go after k SCL falls, k = 1..9: one bus
    clear (bus_clear_o once) of k clocks ended by a START and a STOP in the k-th clock's high
    phase, then the request's transfer."""
    bench = await started(dut, "bus_clear_frees_after_k_clocks")
    for clocks in range(1, 10):
        holder = bench.targets[bench.rng.randrange(2)]
        await bench.transfer(holder.address, True, 0x1E, 1)
        holder.hold_sda_for_falls(clocks)
        await Timer(bench.rng.randrange(1, 4 * bench.timing.low) * CLK_NS, unit="ns")
        clears = len(bench.monitor.bus_clears)
        dev = ADDRESSES[bench.rng.randrange(2)]
        nbytes = bench.rng.randint(1, MAX_BYTES)
        await bench.transfer(dev, bench.rng.random() < 0.5, 0x1E, nbytes, bus_clears=1)
        new = bench.monitor.bus_clears[clears:]
        assert [(clear["clocks"], clear["start_stop"]) for clear in new] == [(clocks, True)], (
            f"bus clear(s) {new}; expected one of {clocks} clocks ended by a START and a STOP"
        )
    await bench.finish()


@watchdog(600_000)
async def bus_clear_never_frees(dut):
    """SDA stuck low: nine clocks, no STOP, both lines released, BUS_STUCK; once SDA is let go
    the next request runs with no bus clear."""
    bench = await started(dut, "bus_clear_never_frees")
    holder = bench.targets[1]
    holder.set_sda_stuck(True)
    await Timer(3 * bench.timing.low * CLK_NS, unit="ns")
    clears = len(bench.monitor.bus_clears)
    override = {"err": structs.ERR_BUS_STUCK, "ack": 0, "rdata": [0] * MAX_BYTES}
    await bench.transfer(ADDR_ALT_LOW, False, 0x1E, 1, override=override, bus_clears=1)
    await ReadOnly()
    assert read_bit(dut.scl_oe_o) == 0 and read_bit(dut.sda_oe_o) == 0
    await Timer(10 * bench.timing.period * CLK_NS, unit="ns")
    new = bench.monitor.bus_clears[clears:]
    assert [(clear["rises"], clear["stopped"]) for clear in new] == [(9, False)], (
        f"bus clear(s) {new}; expected one of nine clocks and no STOP"
    )
    holder.set_sda_stuck(False)
    await Timer(3 * bench.timing.low * CLK_NS, unit="ns")
    await bench.transfer(ADDR_ALT_LOW, True, 0x1E, 1)
    await bench.finish()


@watchdog(600_000)
async def short_sda_low_at_idle(dut):
    """SDA pulled low at idle for fewer than L cycles, with a request presented while it is
    low: no bus clear (section 4.5 asks for L consecutive cycles), the transfer follows once
    the bus is free."""
    bench = await started(dut, "short_sda_low_at_idle")
    low = bench.timing.low
    for _ in range(6):
        await bench.transfer(ADDR_ALT_HIGH, True, 0x1E, 1)
        await Timer(bench.rng.randrange(0, 3 * low) * CLK_NS, unit="ns")
        holder = bench.targets[0]
        holder.set_sda_stuck(True)
        hold_ns = bench.rng.randint(low // 2, low - 12) * CLK_NS
        cocotb.start_soon(_let_go_after(holder, hold_ns))
        await Timer(bench.rng.randint(3, low // 4) * CLK_NS, unit="ns")
        await bench.transfer(ADDR_ALT_LOW, False, 0x1E, 2, check_length=False)
    await bench.finish()


async def _let_go_after(target, hold_ns):
    await Timer(hold_ns, unit="ns")
    target.set_sda_stuck(False)


async def cut_read(bench, target, nbytes, byte_index, bit_index):
    """Start a read from `target` and reset the engine while the target sends bit
    `bit_index` (0 = MSB) of byte `byte_index`, at a random point of that bit."""
    dut = bench.dut
    await bench.present(target.address, True, REG_DATAX0, nbytes)
    while not (
        target.transmitting()
        and target.bits == bit_index + 1
        and len(target.current["segments"][-1]["sent"]) == byte_index + 1
    ):
        await FallingEdge(dut.clk_i)
    # Inside the bit: after the target's hold time, before the next fall.
    bit_ps = bench.timing.period * CLK_NS * 1000
    await Timer(bench.rng.randint(600_000, bit_ps - 100_000), unit="ps")
    await bench.reset_now()


@watchdog(3_000_000)
async def reset_cut_read_target_holds_sda(dut):
    """Reset while a target sends a 0 bit of a read whose bytes are all zero: the target keeps
    SDA low; the first request after reset runs one bus clear of 8 - bit clocks (the target
    lets go in its master-ACK slot) ended by a START and a STOP, then its transfer."""
    bench = await started(dut, "reset_cut_read_target_holds_sda")
    for bit_index in range(8):
        target = bench.targets[bench.rng.randrange(2)]
        target.new_sample([0] * MAX_BYTES)
        bench.model[target.address][REG_DATAX0 : REG_DATAX0 + MAX_BYTES] = [0] * MAX_BYTES
        await cut_read(bench, target, MAX_BYTES, bench.rng.randrange(MAX_BYTES), bit_index)
        await Timer(CLK_NS, unit="ns")
        assert target.driving_sda_low(), "the target does not hold SDA after the cut"
        release = bench.reset_release_edge
        clears = len(bench.monitor.bus_clears)
        dev = ADDRESSES[bench.rng.randrange(2)]
        result = await bench.transfer(dev, True, 0x1E, 2, bus_clears=1)
        ready = bench.ready_edge_after(release)
        assert ready is not None and ready + 1 - release >= bench.timing.low, (
            f"a request could be accepted {ready + 1 - release} cycles after reset"
        )
        new = bench.monitor.bus_clears[clears:]
        ends = [(clear["clocks"], clear["start_stop"]) for clear in new]
        assert ends == [(8 - bit_index, True)], (
            f"bus clear(s) {new}; expected one of {8 - bit_index} clocks ended by a START and "
            "a STOP"
        )
        assert result["rsp"]["err"] == structs.ERR_NONE
    await bench.finish()


@watchdog(1_000_000)
async def reset_cut_read_one_then_zeros(dut):
    """Reset while a target sends the first bit of 0x40: the bus clear's first clock brings
    the 1 and SDA reads high; the target's next bit is a 0, which it would drive at the next
    SCL fall. Sections 4.5 and 4.8: the bus clear ends with a START and a STOP in that clock's
    high phase, and the first transfer after reset completes."""
    bench = await started(dut, "reset_cut_read_one_then_zeros")
    target = bench.targets[0]
    target.new_sample([0x40] * MAX_BYTES)
    bench.model[target.address][REG_DATAX0 : REG_DATAX0 + MAX_BYTES] = [0x40] * MAX_BYTES
    await cut_read(bench, target, MAX_BYTES, 0, 0)
    await Timer(CLK_NS, unit="ns")
    assert target.driving_sda_low()
    bench.monitor.allow_abandon = True
    responses = len(bench.responses)
    accept_edge, sensor = await bench.present(ADDR_ALT_HIGH, True, 0x1E, 1)
    _, rsp = await bench.wait_response(responses, 200_000)
    assert rsp["err"] == structs.ERR_NONE, (
        f"first request after reset answered {structs.ERR_NAMES[rsp['err']]}; bus clears "
        f"(SCL rises, ended by a STOP): "
        f"{[(clear['rises'], clear['stopped']) for clear in bench.monitor.bus_clears]}"
    )
    ends = [(clear["clocks"], clear["start_stop"]) for clear in bench.monitor.bus_clears]
    assert ends == [(1, True)], f"bus clears (clocks, START and STOP): {ends}, expected [(1, True)]"
    await bench.settle()
    bench.check_running()
    await bench.finish()


# Section 4.8: the bus clear frees a target cut anywhere before the first transfer after
# reset, so the first request after a reset completes.
RECOVERY_REQUESTS = 1


@watchdog(6_000_000)
async def reset_at_random_points(dut):
    """Reset at random points of random transfers (both lines released in the step reset
    falls, no response, req_ready_o low for at least L cycles after the release); after it
    each request is answered OK or BUS_STUCK, the bus recovers within RECOVERY_REQUESTS, and
    an OK read returns the register contents."""
    bench = await started(dut, "reset_at_random_points")
    bench.monitor.allow_abandon = True
    outcomes = []
    for _ in range(24):
        target = bench.targets[bench.rng.randrange(2)]
        read = bench.rng.random() < 0.6
        nbytes = bench.rng.randint(1, MAX_BYTES)
        addr = rw_address(bench.rng, nbytes)
        wdata = random_wdata(bench.rng, nbytes)
        writes_before = len(target.writes)
        cycles = bench.timing.read_cycles(nbytes) if read else bench.timing.write_cycles(nbytes)
        responses = len(bench.responses)
        await bench.present(target.address, read, addr, nbytes, wdata if not read else ())
        cut_at = bench.rng.randrange(cycles - 4)
        for _ in range(cut_at):
            await FallingEdge(dut.clk_i)
        await Timer(bench.rng.randrange(1, CLK_NS * 1000), unit="ps")
        await bench.reset_now()
        assert len(bench.responses) == responses, "response to a request cut by reset"
        # Bytes the target took before the cut are a prefix of the request's.
        taken = target.writes[writes_before:]
        expected = [((addr + i) % 64, value) for i, value in enumerate(wdata)][: len(taken)]
        assert read or taken == expected, f"target took {taken} from a write of {expected}"
        for register, value in taken:
            bench.model[target.address][register] = value
        release = bench.reset_release_edge
        clears_before = len(bench.monitor.bus_clears)
        cut_byte = None
        if target.transmitting() and target.current and target.current["segments"]:
            cut_byte = (target.current["segments"][-1]["sent"] or [None])[-1]
        for attempt in range(1, RECOVERY_REQUESTS + 1):
            dev = ADDRESSES[bench.rng.randrange(2)]
            expect, _, _ = bench.expected(dev, True, 0x1E, 3, [])
            responses = len(bench.responses)
            await bench.present(dev, True, 0x1E, 3)
            _, rsp = await bench.wait_response(
                responses,
                2 * bench.timing.stretch_limit + 3 * bench.timing.read_cycles(MAX_BYTES),
            )
            if attempt == 1:
                # Section 4.5: no request is accepted before the lines have read high for L
                # cycles after reset (the earliest accepting edge is one after ready rises).
                ready = bench.ready_edge_after(release)
                assert ready + 1 - release >= bench.timing.low, (
                    f"a request could be accepted {ready + 1 - release} cycles after reset"
                )
            if rsp["err"] == structs.ERR_NONE:
                assert rsp["rdata"] == expect["rdata"], f"{rsp['rdata']} vs {expect['rdata']}"
                assert rsp["ack"] == expect["ack"]
                outcomes.append(attempt)
                break
            assert rsp["err"] == structs.ERR_BUS_STUCK, (
                f"request {attempt} after reset answered {structs.ERR_NAMES[rsp['err']]}"
            )
        else:
            clears = [
                (clear["rises"], clear["stopped"])
                for clear in bench.monitor.bus_clears[clears_before:]
            ]
            raise AssertionError(
                f"the bus did not recover within {RECOVERY_REQUESTS} requests after reset; "
                f"byte the target was sending: {cut_byte}; bus clears (SCL rises, STOP): "
                f"{clears}; targets (phase, bits, pulling SDA): "
                f"{[(tgt.phase, tgt.bits, tgt.driving_sda_low()) for tgt in bench.targets]}"
            )
        await bench.settle()
        bench.check_running()
    cocotb.log.info(f"requests needed after each reset: {outcomes}")
    await bench.finish()


# ----------------------------------------------------------------------------------------------
# sigrok-cli cross-check
# ----------------------------------------------------------------------------------------------


@watchdog(1_500_000)
async def sigrok_decodes_writes(dut):
    """The default init table written to and read back from both targets, then random
    multi-byte writes, traced on the wire: sigrok-cli's I2C decoder gives the writes the
    bench sent and the same transfers as the monitor."""
    bench = await started(dut, "sigrok_decodes_writes")
    trace = Path.cwd() / "i2c_engine_writes.vcd"
    recorder = I2cTraceRecorder(trace, bench.bus)
    recorder.start()
    sent = []
    first = len(bench.monitor.transfers)
    for dev in ADDRESSES:
        for register, value in INIT_TABLE:
            await bench.transfer(dev, False, register, 1, wdata=[value])
            sent.append((dev, register, value))
            result = await bench.transfer(dev, True, register, 1)
            assert result["rsp"]["rdata"][0] == value
    for _ in range(6):
        dev = ADDRESSES[bench.rng.randrange(2)]
        nbytes = bench.rng.randint(2, MAX_BYTES)
        addr = rw_address(bench.rng, nbytes)
        wdata = random_wdata(bench.rng, nbytes)
        await bench.transfer(dev, False, addr, nbytes, wdata=wdata)
        sent += [(dev, addr + index, value) for index, value in enumerate(wdata)]
    recorder.close()
    await bench.finish()
    decoded = decode_transfers(trace)
    assert writes_of(decoded) == sent, f"sigrok-cli decoded {writes_of(decoded)}, sent {sent}"
    monitor_frames = [
        [{key: seg[key] for key in FRAME_KEYS} for seg in transfer["segments"]]
        for transfer in bench.monitor.transfers[first:]
    ]
    assert [transfer["segments"] for transfer in decoded] == monitor_frames
    assert all(transfer["stopped"] for transfer in decoded)


# ----------------------------------------------------------------------------------------------
# Builds (one pytest function each)
# ----------------------------------------------------------------------------------------------

DEFAULT_TIMING = {"scl_low": 80, "scl_high": 45, "stretch_limit": 50_000}
OTHER_TIMING = {"scl_low": 100, "scl_high": 45, "stretch_limit": 2_000}
SHAPE_TESTS = [
    "every_shape_both_addresses",
    "nack_responses",
    "all_ones_and_corrupt_readback",
    "back_to_back_bus_free",
    "random_transfers_slow_lines",
    "sigrok_decodes_writes",
]
FAULT_TESTS = [
    "clock_stretch_short",
    "stretch_just_below_limit",
    "stretch_past_limit",
    "scl_held_low_at_idle",
    "bus_clear_frees_after_k_clocks",
    "bus_clear_never_frees",
    "short_sda_low_at_idle",
    "reset_cut_read_target_holds_sda",
    "reset_at_random_points",
]
# Run at the default configuration in a pytest function of its own (test_i2c_engine_faults.py).
BUS_CLEAR_CASE = "reset_cut_read_one_then_zeros"


def run_build(timing, build_name, seed_name, testcase):
    """Build tb_i2c_engine with `timing` and run the named cocotb tests of this module."""
    simrun.run(
        toplevel="tb_i2c_engine",
        test_module="test_i2c_engine",
        build_name=build_name,
        seed_name=seed_name,
        file_list=FILE_LIST,
        tests_dir=HERE,
        extra_sources=[WRAPPER],
        parameters={
            "SCL_LOW_CYCLES": timing["scl_low"],
            "SCL_HIGH_CYCLES": timing["scl_high"],
            "STRETCH_LIMIT": timing["stretch_limit"],
        },
        plusargs=[f"+{name}={value}" for name, value in timing.items()],
        testcase=testcase,
    )


def test_i2c_engine_transfers():
    """Transfer shapes, NACKs, t_BUF, slow lines and the sigrok-cli decode at the default
    configuration (L 80, Hc 45, STRETCH_LIMIT 1 ms)."""
    run_build(DEFAULT_TIMING, "i2c_engine_default", "i2c_engine_transfers", SHAPE_TESTS)
