# ivory-accel

SystemVerilog IP for a robot joint-controller chip on IHP SG13G2. The first block,
`ivory_accel_seq`, is a real-time sequencer that runs up to eight ADXL345-class
three-axis accelerometers over one shared 3-wire SPI bus (one nCS and one INT line per
sensor) at one 50 MHz clock. It initializes each sensor and verifies every write by
readback, qualifies the data-ready lines, reads each sample in one six-byte burst and
streams time-stamped 128-bit AXI4-Stream beats. An AXI4-Lite port holds the
configuration (applied only between transfers), status, counters and an interrupt.

The specification is `doc/accel_seq.rst`: ports, configuration, SPI timing, the sensor
controller, the scheduler, the beat layout, the register map, fault handling and the
latency budget.

## Layout

| folder | contents |
| --- | --- |
| `rtl/common/` | wrappers shared with later blocks: `ivory_sync_cell`, `ivory_reset_sync`, `ivory_ram_1r1w` |
| `rtl/accel_seq/` | the sequencer: package, units, top level `ivory_accel_seq`, file list `accel_seq.f` |
| `tests/accel_seq/` | cocotb testbench: plant model of the sensors, bus monitor, sequencer model, unit and top-level tests, `wrappers/` with thin tops for non-default configurations |
| `tests/cases/`, `tests/fixtures/` | test inputs written by the project / taken from elsewhere (none needed yet: every stimulus is generated from named seeds) |
| `doc/` | specification (reStructuredText) |
| `flow/accel_seq/` | OpenROAD-flow-scripts settings (`config.mk`), constraints (`constraint.sdc`), the elaboration check (`elab.tcl`) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, Python 3.11 with
cocotb 2.1.0, cocotbext-axi 0.1.28, pytest and pytest-xdist (`tests/requirements.txt`),
and sigrok-cli (Debian package) for the SPI trace decode. `.ci/run` installs the Python
and Debian packages and runs the test command:

    make lint elab test

pytest-xdist runs the test files in parallel, one worker per core.

| target | what it runs |
| --- | --- |
| `make lint` | `verilator --lint-only -Wall` and `slang -Werror` on the top and on every wrapper top, `verible-verilog-format --verify` on every SystemVerilog file, `verible-verilog-lint` on the RTL. Waivers are inline, each with its reason. |
| `make elab` | Yosys reads the design from the file list and fails on any latch, combinational loop, undriven, multiply driven or initialized net (top and every wrapper top) |
| `make test` | every cocotb test through pytest, in parallel; `TEST=name` selects by name |
| `make pnr` | the stock OpenROAD flow for ihp-sg13g2 in `build/pnr` (not part of CI) |

Every simulation is built with assertions on and a random initial state
(`--x-initial unique --x-assign unique`, `+verilator+rand+reset+2`); seeds have
readable names and are turned into numbers by CRC-32.

## What works today

All units of the sequencer are complete RTL, wired into `ivory_accel_seq`, and run
under self-checking cocotb tests (`make test`):

| area | tests (tests/accel_seq/) | what is checked |
| --- | --- | --- |
| SPI bit engine | `test_spi3w_engine.py` | reads and writes of 1 to 6 bytes to every sensor index (four- and eight-sensor builds), back-to-back transfers, all-ones and all-zeros data, exact nCS-low times, reset at random points and between the command byte and the turnaround, write transfers decoded by sigrok-cli |
| qualifier and time base | `test_int_qualifier.py` | clock-aligned pulses of 1..7 cycles never qualify, 8 or more always do; asynchronous pulses; timestamps; GLITCH_CYCLES = 1 |
| frame builder | `test_frame_builder.py` | axis assembly and sign extension, SUSPECT |
| stream FIFO | `test_stream_fifo.py` | capacity, drop-newest, DROP on the next beat, random ready, depths 2, 16 and 32 |
| scheduler | `test_scheduler.py` | DATA before MAINT, round-robin order and fairness, metadata captured at grant, apply rules, four and eight sensors |
| register block | `test_csr.py` | every register's reset value and access, strobes, AW/W order, backpressure, SLVERR over the whole map, shadow and active copies around apply, status, counters, interrupt |
| top: streaming | `test_top_streaming.py` | init sequence (also decoded by sigrok-cli), four sensors at 3200 Hz for 64 periods beat-exact with the model and none lost, latency, same-cycle INTs, INT high at init exit, glitches, one and eight sensors, backpressure |
| top: registers | `test_top_registers.py` | identification and time base, range change while streaming without a torn frame, disable, re-enable, REINIT, shadow write during an init retry, APPLY during a transfer |
| top: faults and reset | `test_top_faults.py` | stale sensor, stuck INT and polling, init retries and FAILED, floating SDIO, resets at 24 points of operation, the healthy sensors beat-exact meanwhile |
| top: polling | `test_top_polling.py` | polling forced through MODE, POLL_PERIOD changes, a period longer than the watchdog |

Every top-level test runs the SPI bus monitor, which checks the timing table of the
specification, SDIO contention and one nCS low at a time. Every test has a cycle
watchdog. The RTL carries concurrent assertions on handshakes and invariants in every
module, checked in all of these runs.

Not built yet: the `coverage`, `formal` and `mutants` targets. `make pnr` and a
gate-level simulation have not been run on the design.

## Measured figures

Measured by `make test` (`test_top_streaming.py`, tests `latency` and `latency_eight`),
with the default configuration and the bus otherwise idle; the figures are printed at the
end of `make test`:

| figure | measured | requirement |
| --- | --- | --- |
| one sensor, INT pin rise to tvalid | 700 cycles | at most 760 |
| four sensors rising together, last tvalid | 2,791 cycles | at most 3,040 |
| eight sensors rising together (NUM_SENSORS = 8), last tvalid | 5,579 cycles | within 15,625 (one 3200 Hz period) |
| four sensors at 3200 Hz, 64 periods | 256 beats, none lost | every beat equal to the model |
| six-byte read, nCS low (`test_spi3w_engine.py`) | 684 cycles | 56 bits at 12 clocks plus lead and lag |

A maintenance access already on the bus (up to 216 cycles) can delay a data read by that
much; that case is not measured.

## Known issues

| item | reason |
| --- | --- |
| `coverage`, `formal`, `mutants` targets not built | they come once every unit runs at the top level, which it now does |
| `make pnr` not run; no gate-level simulation | the flow settings and constraints are written and parse in the flow; no layout was attempted |
| latency with a maintenance access in flight not measured | the single-sensor figure is measured with an idle bus only |
| assertions can see the random power-up state at the first clock edge | the top-level benches (`top_bench.py`) write `clk_i` low at time 0, pull `rst_ni` low at 1 ns with `test_mode_i` held high until 2 ns so the internal reset falls at once, all before the first clock edge; a bench that starts the clock first can trip reset-gated assertions, e.g. in `ivory_timebase`, on some seeds |
| top-level pin changes land a fixed 7 ns after a clock edge | the one-cycle uncertainty of an asynchronous INT edge is exercised only in the qualifier unit test |
| the time base's 2^32 wrap is not simulated | it would take 86 s of simulated time; only the stamp's wrap near zero is covered |
| the scheduler unit test drives a stand-in engine | the real engine is covered at the top level |
| one fault scenario per fault, on one sensor | the fault tests inject each fault once per seed; exact timings of the first poll instant and the watchdog expiry are bounded, not pinned |
| CONFIG reports only the low 8 bits of SCLK_DIV and GLITCH_CYCLES | the legal ranges of these fields have no upper limit |
| flip-flop count about 5,100 at the default configuration (Yosys generic mapping) | the two init-table copies and the 16 x 128-bit sample FIFO, both in flops, account for most of it |

## References

- ADXL345 data sheet (Analog Devices): SPI section, SPI timing table, register map.
- "FPGA ile ADXL345 Entegresinin Kontrolü" (3-wire SPI controller article): the
  timing diagram of the 3-wire transfer, the default init writes and the axis assembly.
