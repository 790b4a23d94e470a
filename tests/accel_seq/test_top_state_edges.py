"""Top-level test of the sensor controller's state edges driven through the register port
(specification sections 6 and 10): POLL to INIT by REINIT and INIT back to POLL under MODE,
INIT, POLL and FAILED to DISABLED by one APPLY of the ENABLE mask, and DISABLED to INIT to RUN
again. The untouched sensor is compared beat by beat with model.py over the whole run, the
others over their last init; the SPI bus monitor checks the bus throughout.
"""

from __future__ import annotations

import cocotb

import csr_model
import model
import pkg_structs
from top_bench import CLK_NS, NUM_SENSORS, ODR_CYCLES, ODR_PERIOD_NS, TopBench, now_ns

FAILING = 2  # its plant corrupts the first four BW_RATE readbacks: four failed attempts
POLLED = 1  # forced to timed polling by MODE
REINIT_DISABLED = 0  # restarted by REINIT and disabled while its init runs
UNTOUCHED = 3
INIT_ATTEMPTS = 4  # the first attempt and InitRetries (3) retries (specification section 6)
SEQ_MASK = 0xFF
# Longer than any wait of a pending read for the bus, shorter than POLL_PERIOD (15,625).
FIRST_POLL_GUARD_CYCLES = 4000
ALL_ENABLED = (1 << NUM_SENSORS) - 1


def flag(fields, bit):
    return fields["flags"] >> bit & 1


class StateEdgeBench(TopBench):
    """The block with four plants, the bus monitor, the stream scoreboard and the register master."""

    WAIT_STEP_CYCLES = 50
    READ_END_STEP_CYCLES = 20

    def before_release(self):
        self.start_healthy_sources()
        self.plants[FAILING].fault_readback = {model.REG_BW_RATE: INIT_ATTEMPTS}

    def transactions_since(self, sensor, time_ns):
        return [t for t in self.plants[sensor].transactions if t["start_ns"] > time_ns]

    def data_reads(self, sensor, since=0.0):
        return [t for t in self.transactions_since(sensor, since) if is_data_read(t)]

    async def state(self, sensor):
        status = await self.read_reg(self.sensor_reg(sensor, csr_model.SENS_STATUS))
        attempts = status >> csr_model.STATUS_ATTEMPTS_LSB & csr_model.STATUS_ATTEMPTS_MASK
        return status & csr_model.STATUS_STATE_MASK, attempts

    async def wait_state(self, sensor, wanted, limit_cycles):
        waited = 0
        while (await self.state(sensor))[0] != wanted:
            if waited >= limit_cycles:
                raise AssertionError(f"sensor {sensor}: STATUS.STATE not {wanted} within {limit_cycles} cycles")
            await self.cycles(50)
            waited += 50

    async def apply(self, limit_cycles=2 * ODR_CYCLES):
        """Write APPLY and wait until it reads 0 (specification section 10); returns that time."""
        await self.write_reg(csr_model.REG_APPLY, 1)
        waited = 0
        while await self.read_reg(csr_model.REG_APPLY) & 1:
            if waited > limit_cycles:
                raise AssertionError(f"APPLY still pending after {limit_cycles} cycles")
            await self.cycles(10)
            waited += 10
        return now_ns()


def is_data_read(transaction) -> bool:
    return (
        bool(transaction.get("complete"))
        and transaction.get("rw") == 1
        and transaction.get("mb") == 1
        and transaction.get("addr") == model.REG_DATAX0
        and len(transaction.get("data", [])) == model.SAMPLE_BYTES
    )


def init_after_restart(transactions, restart_done_ns):
    """The transactions of an init started by a restart answered at restart_done_ns: a DATA read
    granted before the restart may still finish first (specification section 6)."""
    position = 0
    while (position < len(transactions) and is_data_read(transactions[position])
           and transactions[position]["start_ns"] <= restart_done_ns + 2 * CLK_NS):
        position += 1
    return transactions[position:]


def compare_beats(sensor, got, want, errors, label):
    if len(got) != len(want):
        errors.append(f"{label}: sensor {sensor}: {len(got)} beats, the model gives {len(want)}")
    for index, (actual, expected) in enumerate(zip(got, want)):
        for name in model.BEAT_FIELDS:
            if actual[name] != expected.fields[name]:
                errors.append(f"{label}: sensor {sensor} beat {index}: {name} {actual[name]:#x},"
                              f" the model gives {expected.fields[name]:#x} [{expected.describe()}]")


@cocotb.test(timeout_time=20 * ODR_PERIOD_NS // 1000, timeout_unit="us")
async def state_edges(dut):
    """FAILED, POLL and INIT each left by an APPLY that disables the sensor; POLL to INIT to POLL
    by REINIT under MODE; every disabled sensor silent, then back to RUN beat-exact."""
    bench = StateEdgeBench(dut)
    await bench.start()
    await bench.start_stream(range(NUM_SENSORS))
    errors = []

    # FAILED after four attempts, each ending at the corrupted BW_RATE readback.
    await bench.wait_state(FAILING, pkg_structs.STATE_FAILED, 2 * ODR_CYCLES)
    _, attempts = await bench.state(FAILING)
    if attempts != INIT_ATTEMPTS:
        errors.append(f"sensor {FAILING}: STATUS.ATTEMPTS {attempts} in FAILED, expected {INIT_ATTEMPTS}")
    writes = [(addr, value) for addr, value, _ in bench.plants[FAILING].write_log]
    if writes != model.init_writes()[:3] * INIT_ATTEMPTS:
        errors.append(f"sensor {FAILING}: init writes {writes} before FAILED")
    await bench.wait_for(lambda: all(bench.data_reads(s) for s in (REINIT_DISABLED, POLLED, UNTOUCHED)),
                         "first reads", 3 * ODR_CYCLES)

    # RUN to POLL under MODE, then REINIT: POLL to INIT, and INIT to POLL as MODE still forces it.
    await bench.write_reg(csr_model.REG_MODE, 1 << POLLED)
    poll_start = await bench.apply()
    if (await bench.state(POLLED))[0] != pkg_structs.STATE_POLL:
        errors.append(f"sensor {POLLED}: not in POLL after MODE and APPLY")
    # REINIT while a poll read is on the bus: the read finishes and gives its beat, then init.
    await bench.wait_for(lambda: len(bench.data_reads(POLLED, poll_start)) >= 1, "a poll read", 2 * ODR_CYCLES)
    await bench.wait_ncs_level(POLLED, 0, 2 * ODR_CYCLES, f"no poll read of sensor {POLLED}")
    await bench.cycles(20)
    reinit_issue = now_ns()
    reinit_done = await bench.write_reg(csr_model.REG_REINIT, 1 << POLLED)
    init_length = len(model.expected_init_transactions())
    await bench.wait_for(
        lambda: len(init_after_restart(bench.transactions_since(POLLED, reinit_issue), reinit_done)) >= init_length,
        "the init after REINIT", ODR_CYCLES)
    await bench.wait_state(POLLED, pkg_structs.STATE_POLL, ODR_CYCLES)
    spanning = [t for t in bench.plants[POLLED].transactions if t["start_ns"] < reinit_issue < t["end_ns"]]
    if len(spanning) != 1 or not is_data_read(spanning[0]):
        errors.append(f"sensor {POLLED}: the poll read on the bus at REINIT did not finish complete")
    init = init_after_restart(bench.transactions_since(POLLED, reinit_issue), reinit_done)
    errors += [f"after REINIT in POLL: {text}" for text in model.check_init_transactions(POLLED, init[:init_length])]
    await bench.wait_for(lambda: len(bench.data_reads(POLLED, reinit_done)) >= 2, "polled reads after REINIT",
                         4 * ODR_CYCLES)

    # REINIT of a streaming sensor and, while its init runs, one APPLY that disables it, the
    # polled sensor and the failed one.
    reinit_issue = now_ns()
    reinit_done = await bench.write_reg(csr_model.REG_REINIT, 1 << REINIT_DISABLED)
    await bench.write_reg(csr_model.REG_ENABLE, 1 << UNTOUCHED)
    disabled_at = await bench.apply()
    for sensor in (REINIT_DISABLED, POLLED, FAILING):
        if (await bench.state(sensor))[0] != pkg_structs.STATE_DISABLED:
            errors.append(f"sensor {sensor}: STATUS.STATE not DISABLED after the ENABLE bit went off")
    cut = init_after_restart(bench.transactions_since(REINIT_DISABLED, reinit_issue), reinit_done)
    expected = model.expected_init_transactions()
    if not 0 < len(cut) < len(expected):
        errors.append(f"sensor {REINIT_DISABLED}: {len(cut)} init transfers between REINIT and the disabling"
                      f" APPLY; the test needs the APPLY inside the init of {len(expected)}")
    errors += [f"init cut by ENABLE off: {text}" for text in model.check_init_transactions(REINIT_DISABLED, cut)
               if "transactions, init needs" not in text]
    await bench.cycles(2 * ODR_CYCLES)
    for sensor in (REINIT_DISABLED, POLLED, FAILING):
        late = bench.transactions_since(sensor, disabled_at)
        if late:
            errors.append(f"sensor {sensor}: {len(late)} transfers after the APPLY that disabled it")
        if (await bench.state(sensor))[0] != pkg_structs.STATE_DISABLED:
            errors.append(f"sensor {sensor}: STATUS.STATE left DISABLED without an APPLY")

    # All enabled again, MODE clear: DISABLED to INIT to RUN, the failing plant now healthy.
    # No transfer of the disabled sensors before this APPLY: their new init starts after it.
    enabled_at = now_ns()
    await bench.write_reg(csr_model.REG_MODE, 0)
    await bench.write_reg(csr_model.REG_ENABLE, ALL_ENABLED)
    await bench.apply()
    await bench.wait_for(lambda: all(len(bench.data_reads(s, enabled_at)) >= 3 for s in (REINIT_DISABLED, POLLED, FAILING)),
                         "reads after re-enabling", 4 * ODR_CYCLES)
    for sensor in range(NUM_SENSORS):
        state, attempts = await bench.state(sensor)
        if (state, attempts) != (pkg_structs.STATE_RUN, 0):
            errors.append(f"sensor {sensor}: STATUS.STATE {state} ATTEMPTS {attempts}, expected RUN with 0")
    bench.stop_stream()
    await bench.wait_bus_quiet()
    await bench.cycles(200)
    errors += bench.bus_problems()
    drops = await bench.read_reg(csr_model.REG_DROP_COUNT)
    if drops:
        errors.append(f"DROP_COUNT {drops} with tready always high")

    # Beats: the untouched sensor over the whole run, the others over their last init.
    end = now_ns()
    received = {sensor: [beat.fields for beat in beats] for sensor, beats in bench.scoreboard.by_sensor().items()}
    for sensor in range(NUM_SENSORS):
        runs = model.int_high_runs(sensor, bench.int_lines.changes[sensor], bench.timebase, bench.cfg, end)
        got = received.get(sensor, [])
        all_reads = bench.data_reads(sensor)
        if len(got) != len(all_reads):
            errors.append(f"sensor {sensor}: {len(got)} beats for {len(all_reads)} DATA reads")
        since = 0.0 if sensor == UNTOUCHED else enabled_at
        init, reads, split_errors = model.split_transactions(sensor, bench.transactions_since(sensor, since))
        errors += split_errors
        want, model_errors = model.sensor_expected_beats(sensor, runs, init, reads, bench.cfg)
        errors += model_errors
        offset = len(all_reads) - len(reads)
        for beat in want:
            beat.fields["seq"] = (beat.fields["seq"] + offset) & SEQ_MASK
        compare_beats(sensor, got[offset:], want, errors, "last init" if sensor != UNTOUCHED else "whole run")
    # A read made pending in RUN just before MODE took effect may still be served unpolled; the
    # poll timer first expires POLL_PERIOD after POLL is entered (specification section 6).
    polled_from = poll_start + FIRST_POLL_GUARD_CYCLES * CLK_NS
    polled_reads = [t for t in bench.data_reads(POLLED) if polled_from < t["start_ns"] < disabled_at]
    polled_beats = [fields for fields, read in zip(received.get(POLLED, []), bench.data_reads(POLLED))
                    if polled_from < read["start_ns"] < disabled_at]
    if not polled_reads or any(not flag(fields, pkg_structs.FLAG_POLLED) for fields in polled_beats):
        errors.append(f"sensor {POLLED}: {len(polled_reads)} reads under MODE, not all beats POLLED")
    if errors:
        raise AssertionError("\n".join(errors[:40]))


def test_top_state_edges():
    import simrun

    simrun.run("ivory_accel_seq", "test_top_state_edges", "state_edges_top", "state_edges", testcase="state_edges")
