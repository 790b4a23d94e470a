"""Top-level tests of a sample that lands during its own sensor's read (specification sections
5, 6, 11 and 12; requirements use cases 1 and 3).

The ADXL345 holds its data registers during a burst and loads a sample that arrived meanwhile
as nCS rises, so data-ready is set again as the read clears it: INT stays high, or drops for
less than a cycle. The block must take the first stuck window that ends with INT high as a new
data-ready (the re-read: a DATA read pending in the window's last cycle, TIME its time base,
no flag of its own) and flag STUCK only when the window after that re-read ends high too.

- After a reset held for 16,000 to 26,000 cycles while the plants keep measuring, every INT is
  high at the release and each sensor reads at once after its init; each plant's next sample
  falls due about 300 cycles into that first read.
- While four sensors stream at 3200 Hz, a plant's next sample falls due at a random point
  (from the first cycle to the last) of its own read, a dozen times.
- A held sample followed by a stuck INT line: the re-read takes the held sample, then STUCK,
  POLL and back to RUN.
- A read granted with INT low whose held sample raises INT as nCS rises: INT is high through
  the window but was not held high since the grant, so the qualifier serves the rise once and
  there is no re-read.
- A read granted during the stuck window (a sample rose just before the previous read's grant
  and qualified after it) takes the held sample; that window gives no re-read.

The stream is compared with the transaction model (model.py) and the fault timeline
(fault_expect.py); every plant sample must be read exactly once; STATUS.STUCK and
IRQ_STATUS.STUCK are read through AXI4-Lite. Every test runs the SPI bus monitor.
"""

from __future__ import annotations

import cocotb
from cocotb.triggers import Timer

import fault_expect as fe
import model
import pkg_structs
from test_top_faults import (
    GAP,
    IRQ_STUCK,
    ONE_BYTE_LOW,
    REG_IRQ_STATUS,
    SAMPLE_READ_LOW,
    SENS_STATUS,
    STATUS_STUCK,
    Epoch,
    FaultBench,
    check_seq_and_first,
    flag,
    received_fields,
    report,
)
from top_bench import CLK_NS, NUM_SENSORS, ODR_CYCLES, ODR_PERIOD_NS, OFF_EDGE_NS, now_ns

# The reset of the defect as it was found: held low this long while the plants measure.
LONG_RESET_CYCLES = (16_000, 26_000)
# Where the plant's next sample falls due inside the first read after that reset.
FIRST_READ_SAMPLE_CYCLES = 300
FIRST_READ_SAMPLE_SPREAD = 40
# Specification section 4.2: at the top level nCS stays high 2H + 1 cycles between two transfers
# that wait for the bus (the gap and the scheduler's hand-off cycle), so a one-byte access
# occupies it for 217 cycles: a sensor whose INT is high when its last init readback ends has its
# first DATA read's nCS fall 217 cycles after that readback's.
NCS_HIGH_BETWEEN_CYCLES = GAP + 1
ONE_BYTE_BUS_CYCLES = ONE_BYTE_LOW + NCS_HIGH_BETWEEN_CYCLES
# A read granted in the stuck window's last cycle at the latest has its nCS fall at most this
# many cycles after that cycle (the hand-off cycle, then the accepting edge).
GRANT_IN_WINDOW_CYCLES = 2
# A DATA read that starts this long after the sensor's previous transfer ended follows a new
# data-ready (a re-read starts within one bus round of the window, far sooner).
FRESH_READ_GAP_CYCLES = 4000
STREAMING_PLACEMENTS = 12
# A data-ready pulse the bench drives: long enough to qualify, over before the read's grant.
PULSE_CYCLES = 20
# A sample due this long after another sensor's nCS rise: INT rises a few cycles before the
# pending read's grant (the engine takes the next request 2H + 1 cycles after that rise) and
# qualifies after it.
RISE_BEFORE_GRANT_CYCLES = 7
RESTART_PHASE_CYCLES = (1_000, 4_000)
STATE_MASK = 0x7  # STATUS [2:0] STATE (specification section 10)


class RereadBench(FaultBench):
    """The fault bench with the placement of a plant's next sample inside a chosen read."""

    def __init__(self, dut, num_sensors=NUM_SENSORS, async_arrival=True):
        super().__init__(dut, num_sensors)
        # False: INT edges reach the pin when asked for, so a rise at a burst end lands in the
        # cycle in which nCS rose.
        self.async_arrival = async_arrival
        self.placed: dict[int, list[dict]] = {sensor: [] for sensor in range(num_sensors)}

    def choose_int_variants(self):
        """Half of the plants keep INT high over the burst end, the others drop it for less
        than a cycle (both are what the part may do)."""
        sensors = list(range(self.num_sensors))
        self.rng.shuffle(sensors)
        for position, sensor in enumerate(sensors):
            self.plants[sensor].hold_int_over_burst_end = position % 2 == 0
        held = [s for s in range(self.num_sensors) if self.plants[s].hold_int_over_burst_end]
        self.dut._log.info("INT stays high over the burst end on sensors %s, drops for under a cycle on the others",
                           held)

    def place_next_sample(self, sensor, read_start_ns, offset_cycles):
        """Move the plant's sample clock: its next sample falls due offset_cycles after the nCS
        fall of a read (between clock edges, as every data-ready of the bench), then one every
        3200 Hz period from there."""
        plant = self.plants[sensor]
        if plant.holding_sample:
            raise AssertionError(f"sensor {sensor}: a sample is held as its sample clock is moved (bench)")
        due_ns = read_start_ns + offset_cycles * CLK_NS + OFF_EDGE_NS
        plant.start_data_ready(ODR_PERIOD_NS, phase_ns=due_ns - now_ns(), sample_source=self.sources[sensor])
        self.stream_start[sensor] = due_ns
        self.placed[sensor].append(dict(read_start_ns=read_start_ns, due_ns=due_ns, offset=offset_cycles))
        return due_ns

    async def long_reset(self, hold_cycles):
        """rst_ni low between edges at a moment with the bus idle, held hold_cycles while the
        plants keep measuring, released between edges."""
        while True:
            await self.cycles(self.rng.randrange(20, 400))
            await Timer(OFF_EDGE_NS, unit="ns")
            if self.bus_idle() and now_ns() - self.last_transfer_end_ns() > 2 * GAP * CLK_NS:
                break
        self.dut.rst_ni.value = 0
        self.epoch.cut_ns = now_ns()
        await self.cycles(hold_cycles)
        await Timer(OFF_EDGE_NS, unit="ns")
        self.dut.rst_ni.value = 1
        self.epochs.append(Epoch(now_ns(), f"after a reset of {hold_cycles} cycles"))

    async def place_in_first_read(self, sensor, offset_cycles):
        """From the release on: at the nCS fall of the sensor's last init access, move its sample
        clock so that the next sample falls due offset_cycles into its first DATA read."""
        accesses = len(model.expected_init_transactions())
        limit = 4 * ODR_CYCLES
        fall_ns = None
        for number in range(accesses):
            fall_ns = await self.wait_ncs_level(sensor, 0, limit, f"sensor {sensor}: init access {number} not seen")
            if number < accesses - 1:
                await self.wait_ncs_level(sensor, 1)
        self.place_next_sample(sensor, fall_ns + ONE_BYTE_BUS_CYCLES * CLK_NS, offset_cycles)

    async def wait_fresh_read_start(self, sensor, limit_cycles=3 * ODR_CYCLES):
        """The nCS fall of the sensor's next DATA read that follows a new data-ready; returns its time."""
        start = now_ns()
        while True:
            if now_ns() - start > limit_cycles * CLK_NS:
                raise AssertionError(f"sensor {sensor}: no fresh DATA read within {limit_cycles} cycles")
            await self.wait_ncs_level(sensor, 1)
            fall_ns = await self.wait_ncs_level(sensor, 0)
            if self.in_init(sensor):
                continue
            previous = self.epoch_transactions(sensor)
            if previous and fall_ns - previous[-1]["end_ns"] >= FRESH_READ_GAP_CYCLES * CLK_NS:
                return fall_ns

    # ---------------------------------------------------------------------------------------------
    # Checks
    # ---------------------------------------------------------------------------------------------

    def held_sample_of(self, sensor, read):
        """The plant's sample that fell due during this read and was held until nCS rose."""
        inside = [s for s in self.plants[sensor].samples if s.held and read["start_ns"] < s.due_ns < read["end_ns"]]
        return inside[0] if len(inside) == 1 else None

    def check_placements(self, sensor):
        """Each placed sample fell due inside the read it was meant for and was held there."""
        errors = []
        reads = self.data_reads(sensor)
        for placement in self.placed[sensor]:
            due = placement["due_ns"]
            read = next((r for r in reads if r["start_ns"] <= due <= r["end_ns"]), None)
            if read is None:
                errors.append(f"sensor {sensor}: the sample placed at {due:.0f} ns fell due outside every DATA read"
                              " (stimulus)")
                continue
            if self.held_sample_of(sensor, read) is None:
                errors.append(f"sensor {sensor}: no held sample for the read at {read['start_ns']:.0f} ns (plant)")
        return errors

    def check_reread_after(self, sensor, read_index):
        """The read read_index took the sample before; the next one is its re-read: the held
        sample's bytes, TIME the time base of the stuck window's last cycle (the cycle of the
        response plus 1 + 2H, specification section 6), no flag, the next sequence number."""
        errors = []
        reads = self.data_reads(sensor)
        beats = received_fields(self, sensor, self.epoch.release_ns)
        if read_index + 1 >= min(len(reads), len(beats)):
            return [f"sensor {sensor}: no re-read after read {read_index} ({len(reads)} reads, {len(beats)} beats)"]
        read, reread = reads[read_index], reads[read_index + 1]
        sample = self.held_sample_of(sensor, read)
        timebase = self.epoch.timebase
        window_end = timebase.cycle_at(read["end_ns"]) + 1 + self.cfg.sclk_div
        want_time = timebase.value_of_cycle(window_end)
        fields = beats[read_index + 1]
        where = f"sensor {sensor} beat {read_index + 1} (read at {reread['start_ns']:.0f} ns)"
        if fields["timestamp"] != want_time:
            errors.append(f"{where}: TIME {fields['timestamp']}, the re-read's is {want_time}")
        if fields["flags"]:
            errors.append(f"{where}: flags {model.flag_text(fields['flags'])}, the re-read carries none")
        if fields["seq"] != (beats[read_index]["seq"] + 1) & 0xFF:
            errors.append(f"{where}: SEQ {fields['seq']} after {beats[read_index]['seq']}")
        if sample is None or list(reread["data"]) != list(sample.bytes6):
            errors.append(f"{where}: read {list(reread['data'])}, the held sample is"
                          f" {None if sample is None else sample.bytes6}")
        wait = timebase.cycle_at(reread["start_ns"]) - window_end
        if not 1 <= wait <= fe.bus_wait_cycles(self.cfg):
            errors.append(f"{where}: nCS fell {wait} cycles after the stuck window's last cycle")
        return errors

    def check_each_sample_once(self, sensor, first_read=0):
        """From the sample the read first_read took on, every sample the plant made was read
        exactly once, in order, with its own bytes."""
        reads = self.data_reads(sensor)[first_read:]
        samples = self.plants[sensor].samples
        if not reads:
            return [f"sensor {sensor}: no DATA read"]
        start = reads[0]["start_ns"]
        before = [index for index, sample in enumerate(samples) if sample.due_ns < start]
        served = samples[before[-1]:] if before else samples
        errors = []
        if len(served) != len(reads):
            errors.append(f"sensor {sensor}: {len(reads)} DATA reads for {len(served)} samples from the first on")
        for index, (sample, read) in enumerate(zip(served, reads)):
            if sample.read_ns != read["end_ns"] or list(read["data"]) != list(sample.bytes6):
                errors.append(f"sensor {sensor}: sample {index} (due {sample.due_ns:.0f} ns, {sample.bytes6}) read"
                              f" at {sample.read_ns}, DATA read {index} ends {read['end_ns']:.0f} ns with"
                              f" {list(read['data'])}")
                break
        return errors

    async def check_not_stuck(self, label):
        """Every sensor in RUN with STATUS.STUCK clear, and IRQ_STATUS.STUCK clear."""
        errors = []
        for sensor in range(self.num_sensors):
            status = await self.read_reg(self.sensor_reg(sensor, SENS_STATUS))
            if status >> STATUS_STUCK & 1 or status & STATE_MASK != pkg_structs.STATE_RUN:
                errors.append(f"{label}: sensor {sensor} STATUS {fe.status_text(status)}, expected RUN without STUCK")
        irq_status = await self.read_reg(REG_IRQ_STATUS)
        if irq_status >> IRQ_STUCK & 1:
            errors.append(f"{label}: IRQ_STATUS 0x{irq_status:02X} has STUCK")
        return errors

    def check_no_poll(self, sensor, timelines):
        errors = []
        polled = [index for index, fields in enumerate(received_fields(self, sensor, self.epoch.release_ns))
                  if flag(fields, pkg_structs.FLAG_POLLED)]
        if polled:
            errors.append(f"sensor {sensor}: POLLED beats {polled}")
        events = [name for name, _ in timelines[sensor].events if name in ("stuck", "poll")]
        if events:
            errors.append(f"sensor {sensor}: the expectation has {events}")
        return errors


# -------------------------------------------------------------------------------------------------
# 1. The defect as it was found: every sample falls due during the first read after a long reset
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=8_000, timeout_unit="us")
async def sample_during_first_read_after_reset(dut):
    """A reset held 16,000..26,000 cycles with the plants measuring: INT high at the release, the
    first read of each sensor at once after its init, and each plant's next sample ~300 cycles
    into that read. Each sensor re-reads once (the held sample), stays in RUN without STUCK, no
    sample is lost or read twice, no beat is POLLED and every beat equals the model."""
    bench = RereadBench(dut)
    await bench.start()
    await bench.enable_irqs()
    bench.choose_int_variants()
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(lambda: all(len(bench.data_reads(s)) >= 2 for s in range(NUM_SENSORS)),
                         "streaming before the long reset", 4 * ODR_CYCLES)
    hold = bench.rng.randint(*LONG_RESET_CYCLES)
    offsets = [FIRST_READ_SAMPLE_CYCLES + bench.rng.randint(-FIRST_READ_SAMPLE_SPREAD, FIRST_READ_SAMPLE_SPREAD)
               for _ in range(NUM_SENSORS)]
    dut._log.info("reset held %d cycles; next samples %s cycles into each first read", hold, offsets)
    await bench.long_reset(hold)
    errors = []
    low = [sensor for sensor in range(NUM_SENSORS) if not bench.plants[sensor].int_level]
    if low:
        errors.append(f"INT low at the release on sensors {low} (stimulus: the plants measured through the reset)")
    placers = [cocotb.start_soon(bench.place_in_first_read(sensor, offsets[sensor])) for sensor in range(NUM_SENSORS)]
    await bench.enable_irqs()
    for placer in placers:
        await placer
    await bench.wait_for(lambda: all(len(bench.data_reads(s)) >= 5 for s in range(NUM_SENSORS)),
                         "streaming after the long reset", 6 * ODR_CYCLES)
    errors += await bench.check_registers("streaming after the long reset")
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish(set())
    errors += problems
    before, _, _ = bench.compare_epoch(set(), bench.epochs[0], "before the long reset: ")
    errors += before
    timebase = bench.epoch.timebase
    for sensor in range(NUM_SENSORS):
        errors += bench.check_placements(sensor)
        errors += bench.check_reread_after(sensor, 0)
        errors += bench.check_each_sample_once(sensor)
        errors += bench.check_no_poll(sensor, timelines)
        errors += check_seq_and_first(bench, sensor, [0])
        if timelines[sensor].count("reread") != 1:
            errors.append(f"sensor {sensor}: {timelines[sensor].count('reread')} re-reads in the expectation,"
                          " expected 1")
        first = received_fields(bench, sensor, bench.epoch.release_ns)[:1]
        # INT high since before the release: the first beat is stamped 0 (specification section 5).
        if first and first[0]["timestamp"] != 0:
            errors.append(f"sensor {sensor}: first beat after the reset has TIME {first[0]['timestamp']}, expected 0")
        reads = bench.data_reads(sensor)
        due = bench.placed[sensor][0]["due_ns"]
        if not reads or not reads[0]["start_ns"] < due < reads[0]["end_ns"]:
            errors.append(f"sensor {sensor}: the sample due at {due:.0f} ns missed the first read (stimulus)")
            continue
        into = timebase.cycles_between(reads[0]["start_ns"], due)
        dut._log.info("sensor %d: first read from cycle %d, its next sample due %d cycles into it", sensor,
                      timebase.cycle_at(reads[0]["start_ns"]), into)
    errors += await bench.check_registers("at the end")
    errors += await bench.check_not_stuck("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 2. Steady streaming: a sample falls due at any point of its own read
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=10_000, timeout_unit="us")
async def sample_during_read_streaming(dut):
    """Four sensors at 3200 Hz; twelve times a plant's next sample falls due during its own read,
    from the read's first cycle to its last: one re-read each, never STUCK, every sample read
    exactly once, every beat equal to the model."""
    bench = RereadBench(dut)
    await bench.start()
    await bench.enable_irqs()
    bench.choose_int_variants()
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(lambda: all(len(bench.data_reads(s)) >= 2 for s in range(NUM_SENSORS)),
                         "streaming", 4 * ODR_CYCLES)
    # The two ends of the read and random points between them.
    offsets = [0, SAMPLE_READ_LOW - 1] + [bench.rng.randrange(SAMPLE_READ_LOW) for _ in range(STREAMING_PLACEMENTS - 2)]
    bench.rng.shuffle(offsets)
    for number, offset in enumerate(offsets):
        sensor = number % NUM_SENSORS
        fall_ns = await bench.wait_fresh_read_start(sensor)
        bench.place_next_sample(sensor, fall_ns, offset)
        dut._log.info("placement %d: sensor %d, sample due %d cycles into its read from %.0f ns", number, sensor,
                      offset, fall_ns)
    await bench.wait_for(lambda: all(len(bench.data_reads(s, since=bench.placed[s][-1]["due_ns"])) >= 3
                                     for s in range(NUM_SENSORS)), "streaming after the last placement",
                         4 * ODR_CYCLES)
    errors = await bench.check_registers("after the placements")
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish(set())
    errors += problems
    for sensor in range(NUM_SENSORS):
        errors += bench.check_placements(sensor)
        errors += bench.check_no_poll(sensor, timelines)
        errors += check_seq_and_first(bench, sensor, [0])
        # Every sample from the first one on, the held ones by their re-reads.
        errors += bench.check_each_sample_once(sensor)
        reads = bench.data_reads(sensor)
        for placement in bench.placed[sensor]:
            index = next((i for i, r in enumerate(reads) if r["start_ns"] == placement["read_start_ns"]), None)
            if index is None:
                errors.append(f"sensor {sensor}: no read at {placement['read_start_ns']:.0f} ns (bench)")
                continue
            errors += bench.check_reread_after(sensor, index)
        if timelines[sensor].count("reread") != len(bench.placed[sensor]):
            errors.append(f"sensor {sensor}: {timelines[sensor].count('reread')} re-reads in the expectation for"
                          f" {len(bench.placed[sensor])} samples placed in a read")
    errors += await bench.check_not_stuck("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 3. A held sample, then a stuck INT line: the re-read takes the sample, then STUCK
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=8_000, timeout_unit="us")
async def stuck_int_after_reread(dut):
    """A sample falls due during a read and INT sticks high from then on: the re-read returns the
    held sample (TIME of the window's last cycle, no flag), the window after it ends high too:
    STUCK (STATUS and IRQ_STATUS), POLL with POLLED beats; INT free again: RUN."""
    bench = RereadBench(dut)
    await bench.start()
    await bench.enable_irqs()
    bench.choose_int_variants()
    faulty = bench.rng.randrange(NUM_SENSORS)
    plant = bench.plants[faulty]
    dut._log.info("faulty sensor %d", faulty)
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(lambda: len(bench.data_reads(faulty)) >= 2, "two reads of the faulty sensor", 4 * ODR_CYCLES)
    fall_ns = await bench.wait_fresh_read_start(faulty)
    bench.place_next_sample(faulty, fall_ns, FIRST_READ_SAMPLE_CYCLES)
    plant.fault_stuck_int = True
    held_read = len(bench.data_reads(faulty))
    polls = 2
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=fall_ns - CLK_NS)) >= fe.READS_BEFORE_STUCK + polls,
                         f"the read, its re-read and {polls} polls", (polls + 3) * ODR_CYCLES)
    await bench.cycles(200)
    errors = await bench.check_registers("in POLL")
    status = await bench.read_reg(bench.sensor_reg(faulty, SENS_STATUS))
    if status & STATE_MASK != pkg_structs.STATE_POLL or not status >> STATUS_STUCK & 1:
        errors.append(f"sensor {faulty}: STATUS {fe.status_text(status)}, expected POLL with STUCK")
    irq_status = await bench.read_reg(REG_IRQ_STATUS)
    if not irq_status >> IRQ_STUCK & 1:
        errors.append(f"IRQ_STATUS 0x{irq_status:02X} without STUCK in POLL")
    plant.fault_stuck_int = False
    clear_ns = now_ns()
    await bench.wait_for(lambda: len(bench.data_reads(faulty, since=clear_ns)) >= 3, "reads after INT is free",
                         5 * ODR_CYCLES)
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish({faulty})
    errors += problems
    errors += bench.check_placements(faulty)
    errors += bench.check_reread_after(faulty, held_read)
    errors += check_seq_and_first(bench, faulty, [0])
    beats = received_fields(bench, faulty, bench.epoch.release_ns)
    polled = [index for index, fields in enumerate(beats) if flag(fields, pkg_structs.FLAG_POLLED)]
    # The held read, its re-read, then polling: the first POLLED beat right after the re-read.
    if not polled or polled[0] != held_read + fe.READS_BEFORE_STUCK:
        errors.append(f"sensor {faulty}: POLLED beats {polled}, expected from beat {held_read + fe.READS_BEFORE_STUCK}")
    events = [name for name, _ in timelines[faulty].events if name in ("reread", "stuck", "run")]
    if events != ["reread", "stuck", "run"]:
        errors.append(f"sensor {faulty}: expectation events {events}, expected a re-read, STUCK and RUN again")
    for sensor in range(NUM_SENSORS):
        if sensor != faulty:
            errors += bench.check_no_poll(sensor, timelines)
            errors += bench.check_each_sample_once(sensor)
    errors += await bench.check_registers("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 4. INT low at the grant, high again as nCS rises: a new data-ready, not a re-read
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def new_rise_as_read_ends(dut):
    """A data-ready pulse that falls before its read is granted (another sensor's read holds the
    bus), and the plant's next sample held through that read: INT rises in the cycle nCS rises
    and stays high through the stuck window, but was low since the grant. The qualifier serves
    that rise once (TIME the cycle of the rise, no flag); no re-read, the sample read once."""
    bench = RereadBench(dut, async_arrival=False)
    await bench.start()
    await bench.enable_irqs()
    bench.choose_int_variants()
    target = bench.rng.randrange(NUM_SENSORS)
    other = (target + 1 + bench.rng.randrange(NUM_SENSORS - 1)) % NUM_SENSORS
    dut._log.info("sensor %d gets the pulse, sensor %d's read holds the bus", target, other)
    plant = bench.plants[target]
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(lambda: all(len(bench.data_reads(s)) >= 2 for s in range(NUM_SENSORS)),
                         "streaming", 4 * ODR_CYCLES)
    bench.stop_stream([target])
    await bench.wait_for(lambda: not plant.int_level and not plant.selected and not plant.holding_sample,
                         f"sensor {target}: INT low", 2 * ODR_CYCLES)
    errors = []
    await bench.wait_fresh_read_start(other)
    await bench.cycles(PULSE_CYCLES)
    await Timer(OFF_EDGE_NS, unit="ns")
    plant.set_int(1)
    await bench.cycles(PULSE_CYCLES)
    await Timer(OFF_EDGE_NS, unit="ns")
    plant.set_int(0)
    pulse_read = len(bench.data_reads(target))
    fall_ns = await bench.wait_ncs_level(target, 0, ODR_CYCLES, f"sensor {target}: no read after the pulse")
    if plant.int_level:
        errors.append(f"sensor {target}: INT high as its read started (stimulus)")
    bench.place_next_sample(target, fall_ns, FIRST_READ_SAMPLE_CYCLES)
    await bench.wait_for(lambda: len(bench.data_reads(target)) >= pulse_read + 3, "reads after the pulse",
                         3 * ODR_CYCLES)
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish(set())
    errors += problems
    errors += bench.check_placements(target)
    reads = bench.data_reads(target)
    beats = received_fields(bench, target, bench.epoch.release_ns)
    held = bench.held_sample_of(target, reads[pulse_read])
    timebase = bench.epoch.timebase
    if held is not None and len(beats) > pulse_read + 1:
        # The rise reached the pin t_DIS after nCS rose, inside that cycle.
        want_time = timebase.value_of_cycle(timebase.cycle_at(reads[pulse_read]["end_ns"]))
        fields = beats[pulse_read + 1]
        if fields["timestamp"] != want_time or fields["flags"]:
            errors.append(f"sensor {target}: beat {pulse_read + 1} TIME {fields['timestamp']} flags"
                          f" {model.flag_text(fields['flags'])}, the rise's data-ready gives {want_time} and no flag")
        copies = [index for index, read in enumerate(reads) if list(read["data"]) == list(held.bytes6)]
        if copies != [pulse_read + 1]:
            errors.append(f"sensor {target}: the held sample read by reads {copies}, expected once, by read"
                          f" {pulse_read + 1}")
    else:
        errors.append(f"sensor {target}: no held sample in the read after the pulse, or no beat after it")
    if timelines[target].count("reread"):
        errors.append(f"sensor {target}: {timelines[target].count('reread')} re-reads in the expectation, expected 0")
    errors += bench.check_each_sample_once(target, first_read=pulse_read + 1)
    for sensor in range(NUM_SENSORS):
        errors += bench.check_no_poll(sensor, timelines)
        errors += check_seq_and_first(bench, sensor, [0])
        if sensor != target:
            errors += bench.check_each_sample_once(sensor)
    errors += await bench.check_registers("at the end")
    errors += await bench.check_not_stuck("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# 5. A read granted during the stuck window takes the held sample: no re-read
# -------------------------------------------------------------------------------------------------


@cocotb.test(timeout_time=6_000, timeout_unit="us")
async def read_granted_in_window(dut):
    """A data-ready pulse makes a read pending while another sensor's read holds the bus; a sample
    rises just before that read's grant and qualifies after it, and the next sample lands during
    the read. The window after the read ends with INT held high, but the read the late qualify
    made pending is granted inside it: no verdict, no re-read; that read takes the held sample,
    and every sample is read once (specification section 6)."""
    bench = RereadBench(dut)
    await bench.start()
    await bench.enable_irqs()
    bench.choose_int_variants()
    target = bench.rng.randrange(NUM_SENSORS)
    other = (target + 1 + bench.rng.randrange(NUM_SENSORS - 1)) % NUM_SENSORS
    quiet = [sensor for sensor in range(NUM_SENSORS) if sensor != other]
    dut._log.info("sensor %d gets the late rise, sensor %d's read holds the bus", target, other)
    plant = bench.plants[target]
    await bench.start_stream(range(NUM_SENSORS))
    await bench.wait_for(lambda: all(len(bench.data_reads(s)) >= 2 for s in range(NUM_SENSORS)),
                         "streaming", 4 * ODR_CYCLES)
    # Only the other sensor streams for a while, so that nothing else competes for the grant.
    bench.stop_stream(quiet)
    await bench.wait_for(lambda: not any(bench.plants[s].int_level or bench.plants[s].selected for s in quiet),
                         "INT low on the quiet sensors", 2 * ODR_CYCLES)
    errors = []
    await bench.wait_fresh_read_start(other)
    await bench.cycles(PULSE_CYCLES)
    await Timer(OFF_EDGE_NS, unit="ns")
    plant.set_int(1)
    await bench.cycles(PULSE_CYCLES)
    await Timer(OFF_EDGE_NS, unit="ns")
    plant.set_int(0)
    rise_ns = await bench.wait_ncs_level(other, 1)
    plant.start_data_ready(ODR_PERIOD_NS, phase_ns=RISE_BEFORE_GRANT_CYCLES * CLK_NS + OFF_EDGE_NS,
                           sample_source=bench.sources[target])
    pulse_read = len(bench.data_reads(target))
    fall_ns = await bench.wait_ncs_level(target, 0, ODR_CYCLES, f"sensor {target}: no read after the pulse")
    timebase = bench.epoch.timebase
    if timebase.cycles_between(rise_ns, fall_ns) != NCS_HIGH_BETWEEN_CYCLES:
        errors.append(f"sensor {target}: read started {timebase.cycles_between(rise_ns, fall_ns)} cycles after the"
                      f" other sensor's nCS rose, not {NCS_HIGH_BETWEEN_CYCLES} (stimulus)")
    bench.place_next_sample(target, fall_ns, FIRST_READ_SAMPLE_CYCLES)
    # The others again, their first samples after this read and its window (and well inside
    # the watchdog's time since their last ones).
    await bench.start_stream([s for s in quiet if s != target], phase_range=RESTART_PHASE_CYCLES)
    await bench.wait_for(lambda: len(bench.data_reads(target)) >= pulse_read + 3, "reads after the pulse",
                         3 * ODR_CYCLES)
    await bench.stop_and_quiet()
    problems, timelines, _ = bench.finish(set())
    errors += problems
    errors += bench.check_placements(target)
    reads = bench.data_reads(target)
    beats = received_fields(bench, target, bench.epoch.release_ns)
    late = next((s for s in plant.samples if s.due_ns is not None and rise_ns < s.due_ns < fall_ns), None)
    held = bench.held_sample_of(target, reads[pulse_read])
    if late is None or held is None or len(beats) <= pulse_read + 1:
        errors.append(f"sensor {target}: the late sample or the held one is missing, or no beat after the read")
    else:
        window_end = timebase.cycle_at(reads[pulse_read]["end_ns"]) + 1 + bench.cfg.sclk_div
        gap = timebase.cycle_at(reads[pulse_read + 1]["start_ns"]) - window_end
        if gap > GRANT_IN_WINDOW_CYCLES:
            errors.append(f"sensor {target}: the next read started {gap} cycles after the window's last cycle, not"
                          " granted inside the window (stimulus)")
        if list(reads[pulse_read]["data"]) != list(late.bytes6):
            errors.append(f"sensor {target}: read {pulse_read} did not take the sample that rose before its grant")
        copies = [index for index, read in enumerate(reads) if list(read["data"]) == list(held.bytes6)]
        if copies != [pulse_read + 1]:
            errors.append(f"sensor {target}: the held sample read by reads {copies}, expected once, by read"
                          f" {pulse_read + 1}")
        fields = beats[pulse_read + 1]
        want_time = timebase.value_at(late.int_rise_ns)
        if fields["timestamp"] != want_time or fields["flags"]:
            errors.append(f"sensor {target}: beat {pulse_read + 1} TIME {fields['timestamp']} flags"
                          f" {model.flag_text(fields['flags'])}, the late rise's data-ready gives {want_time}, no flag")
    if timelines[target].count("reread"):
        errors.append(f"sensor {target}: {timelines[target].count('reread')} re-reads in the expectation, expected 0")
    errors += bench.check_each_sample_once(target, first_read=pulse_read)
    for sensor in range(NUM_SENSORS):
        errors += bench.check_no_poll(sensor, timelines)
        errors += check_seq_and_first(bench, sensor, [0])
    errors += await bench.check_registers("at the end")
    errors += await bench.check_not_stuck("at the end")
    report(dut, errors)


# -------------------------------------------------------------------------------------------------
# pytest entry points: one simulation per cocotb test, each with its own seed name
# -------------------------------------------------------------------------------------------------


def _run(testcase):
    import simrun

    simrun.run("ivory_accel_seq", "test_top_reread", "reread_top", testcase, testcase=testcase)


def test_sample_during_first_read_after_reset():
    _run("sample_during_first_read_after_reset")


def test_sample_during_read_streaming():
    _run("sample_during_read_streaming")


def test_stuck_int_after_reread():
    _run("stuck_int_after_reread")


def test_new_rise_as_read_ends():
    _run("new_rise_as_read_ends")


def test_read_granted_in_window():
    _run("read_granted_in_window")
