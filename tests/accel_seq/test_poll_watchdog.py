"""Top-level test of the watchdog in timed polling (specification sections 6 and 11): in POLL the
watchdog guards only a poll read that does not complete, so the time between polls never counts
towards WATCHDOG_CYCLES. A POLL_PERIOD a little over WATCHDOG_CYCLES puts the end of every poll
read just past WATCHDOG_CYCLES after the end of the one before, where a watchdog that also ran
between polls would expire. Expectations come from test_top_polling's PollTimeline and model.py.
"""

from __future__ import annotations

import cocotb

import fault_expect as fe
import pkg_structs
from test_top_polling import (
    SENS_STATUS,
    SENS_WATCHDOG_EVENTS,
    WATCHDOG_CYCLES,
    PollingBench,
    beats_in_phase,
    check_poll_stay,
    check_seq_and_first,
    start_polling,
)
from top_bench import NUM_SENSORS

# Over WATCHDOG_CYCLES by less than the shortest poll read (696 cycles on the bus), so the
# cycles from one poll read's end to the next one's end pass WATCHDOG_CYCLES during that read.
PERIOD_OVER_WATCHDOG_CYCLES = 200
POLLS = 4
# Longest wait of a poll read for the bus at four sensors, with margin (cycles).
READ_SLACK_CYCLES = 4_000


@cocotb.test(timeout_time=9_000, timeout_unit="us")
async def poll_period_just_over_watchdog(dut):
    """POLL_PERIOD = WATCHDOG_CYCLES + 200 while four sensors stream: the polled sensor stays in
    POLL with a POLLED beat every POLL_PERIOD, never goes stale (STALE 0, WATCHDOG_EVENTS 0, no
    re-init on the bus), and every sensor's stream matches the expectation."""
    period = WATCHDOG_CYCLES + PERIOD_OVER_WATCHDOG_CYCLES
    bench = PollingBench(dut)
    await bench.start()
    polled = bench.rng.randrange(NUM_SENSORS)
    dut._log.info("polled sensor %d, POLL_PERIOD %d", polled, period)
    await start_polling(bench, polled, period=period)
    for number in range(POLLS):
        try:
            await bench.wait_read_end(polled, period + READ_SLACK_CYCLES)
        except AssertionError as error:
            bench.errors.append(f"poll {number}: {error}")
            await bench.check_registers(f"no poll {number}", polled)
            bench.report()
        await bench.check_registers(f"after poll {number}", polled)
    timeline, _ = await bench.finish(polled)
    errors = bench.errors
    kinds = [(phase.kind, phase.period) for phase in timeline.phases]
    if kinds != [("run", 0), ("poll", period)]:
        errors.append(f"sensor {polled}: phases {kinds} (bench)")
    else:
        stay = beats_in_phase(timeline, 1)
        if len(stay) < POLLS:
            errors.append(f"sensor {polled}: {len(stay)} polls, expected at least {POLLS}")
        stay_errors, _ = check_poll_stay(bench, polled, stay, period, f"POLL_PERIOD {period}")
        errors += stay_errors
    status = await bench.read_reg(bench.sensor_reg(polled, SENS_STATUS))
    if status >> 4 & 1 or status & 0x7 != pkg_structs.STATE_POLL:
        errors.append(f"sensor {polled}: STATUS {fe.status_text(status)} at the end, expected POLL without STALE")
    events = await bench.read_reg(bench.sensor_reg(polled, SENS_WATCHDOG_EVENTS))
    if events:
        errors.append(f"sensor {polled}: WATCHDOG_EVENTS {events} at the end, expected 0")
    for sensor in range(NUM_SENSORS):
        errors += check_seq_and_first(bench, sensor)
    bench.report()


def test_poll_period_just_over_watchdog():
    import simrun

    simrun.run(
        "ivory_accel_seq",
        "test_poll_watchdog",
        "poll_watchdog_top",
        "poll_period_just_over_watchdog",
        testcase="poll_period_just_over_watchdog",
    )
