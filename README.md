# ivory-accel

SystemVerilog IP for a robot joint-controller chip on IHP SG13G2, one 50 MHz clock per block.
Each block is usable alone: its own package, file list, specification, tests and flow
settings; the shared wrappers (`ivory_sync_cell`, `ivory_reset_sync`, `ivory_ram_1r1w`) are
in `rtl/common/`.

| block | top | what it does | specification | state |
| --- | --- | --- | --- | --- |
| SPI accelerometer sequencer | `ivory_accel_seq` | up to eight ADXL345-class sensors on one 3-wire SPI bus (one nCS and one INT each): init with readback, data-ready qualification, one six-byte burst per sample, time-stamped 128-bit AXI4-Stream beats, AXI4-Lite configuration, per-sensor fault handling | `doc/accel_seq.rst` | version 1.1 (VERSION register 0x00010001) |
| I2C accelerometer sequencer | `ivory_accel_i2c_seq` | the same sequencer on one I2C bus (Fast mode, open-drain SCL/SDA), with per-sensor device addresses, NACK handling, clock stretching and bus clear | `doc/accel_i2c.rst` | complete RTL, tested, laid out |
| DS1626 thermometer controller | `ivory_temp3w` | one DS1626 on its 3-wire RST/CLK/DQ bus: EEPROM-sparing init with readback, periodic readings as 64-bit AXI4-Stream beats, alarms with hysteresis, AXI4-Lite registers | `doc/temp3w.rst` | complete RTL, tested, laid out |

## Layout

| folder | contents |
| --- | --- |
| `rtl/common/` | wrappers shared by the blocks: synchronizer cell, reset synchronizer, 1R1W RAM |
| `rtl/accel_seq/`, `rtl/accel_i2c/`, `rtl/temp3w/` | each block's package, units, top and file list (`*.f`); the I2C block reuses the SPI block's units (`doc/accel_i2c.rst`, section 11) |
| `tests/common/` | `simrun.py`: builds and runs one cocotb module on Verilator |
| `tests/accel_seq/`, `tests/accel_i2c/`, `tests/temp3w/` | cocotb testbenches: plant or target models of the parts, bus monitors, block models, unit and top-level tests, `wrappers/` with thin tops for other configurations; `formal/` SymbiYosys proofs in the SPI and I2C folders (the register block's proof in the I2C map sits in `tests/accel_seq/formal/` with the SPI one); in `tests/accel_seq/` also `cover/` (coverage checkers, report, exclusions), `mutants/` (mutant table and runner) and `gate/` (gate-level runs of the flow's netlist) |
| `tests/cases/`, `tests/fixtures/` | not present: they would hold test inputs written by the project and taken from elsewhere; every stimulus is generated from named seeds |
| `doc/` | the specifications (reStructuredText) |
| `flow/<block>/` | OpenROAD-flow-scripts settings (`config.mk`) and constraints (`constraint.sdc`); `flow/accel_seq/` also holds the elaboration check (`elab.tcl`) and the equivalence script (`equiv.tcl`); `flow/pnr_report.*` reads a finished layout's reports |

## Build and test

Tools on the machine: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
with Bitwuzla and ABC, eqy, Icarus Verilog (gate level), OpenROAD-flow-scripts (layout).
`.ci/run` installs the rest (Python 3.11 packages of `tests/requirements.txt`: cocotb 2.1.0,
cocotbext-axi 0.1.28, pytest 9.2.0, pytest-xdist 3.9.0; the Debian packages sigrok-cli, which
decodes the SPI and I2C traces, make, and ccache, through which the simulators' C++ compiles
go) and runs the test command:

    make ci

`make ci` runs `make lint elab`, then `make test coverage formal mutants` two targets at a
time: test beside coverage, then formal and mutants as a slot frees, each with its own eight
workers or jobs, so that one target's last long simulations share the cores with the next
target instead of leaving them idle. Each target also runs on its own.

| target | what it runs |
| --- | --- |
| `make ci` | what `.ci/run` runs: `make lint elab`, then test, coverage, formal and mutants two at a time |
| `make lint` | `verilator --lint-only -Wall` and `slang -Werror` on every block's top and every wrapper top, at its defaults and in the configurations the Makefile lists (not every configuration a test builds), `verible-verilog-format --verify` on every SystemVerilog file, `verible-verilog-lint` on the RTL; waivers are inline, each with its reason |
| `make elab` | Yosys reads each block as synthesis does and fails on any latch, combinational loop, undriven, multiply driven or initialized net |
| `make test` | every cocotb test of the three blocks through pytest, one worker per core, the tests of one file on one worker (they share its builds); `TEST=name` selects by name; the measured latencies are printed at the end |
| `make coverage` | the SPI sequencer's whole suite with Verilator line and user coverage, merged (the branch figure counts the if/else, `?:` and case arms among the line points); fails below 90 % lines or branches in any unit or in total, or on a cover point not hit |
| `make formal` | every `tests/*/formal/*.sby` in prove mode; a bounded, undecided or timed-out proof fails |
| `make mutants` | the 30 planted one-line RTL faults (deliberate test bugs) of `tests/accel_seq/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make pnr BLOCK=<name>` | the stock OpenROAD flow on ihp-sg13g2 in `build/pnr` (not part of CI; about 90 minutes for the SPI sequencer on 8 shared cores) |
| `make pnr-report` | setup and hold slack per corner, routing, DRC and cell figures of the finished layout; fails on a negative slack, an unrouted net, a DRC violation or a report it cannot read |
| `make gl-test`, `make gl-xstart` | the flow's netlist in Icarus with the kit's cell models: four-sensor steady streaming against the model; start from X, every control output known after reset |
| `make equiv-ref REF=<commit>` | Yosys proves the SPI sequencer of the working tree equivalent to that of an earlier revision (another block with `FILELIST=` and `TOP=`) |

Every simulation is built with assertions on and a random initial state
(`--x-initial unique --x-assign unique`, `+verilator+rand+reset+2`); seeds have readable
names and are turned into numbers by CRC-32. Every simulation has a cycle watchdog.

## SPI accelerometer sequencer `ivory_accel_seq` (version 1.1)

A configuration is legal only within the bus budget (spec section 3.1): every part's sample
period must exceed B = (N + 1) x T_DATA + k x T_MAINT, the longest time from a read's nCS fall
to the end of its re-read. At the default SCLK_DIV 12 that holds for eight sensors at 3200 Hz
(B = 6,490 of 15,625 cycles); the section's table gives the largest SCLK_DIV for each sensor
count and data rate (eight sensors at 800 Hz: 104). The block cannot check it, since the data
rate is a value of the init table. Within it no data-ready is left unread and no healthy sensor
is taken for stuck.

### Tests (`make test`, `tests/accel_seq/`)

| area | tests | what is checked |
| --- | --- | --- |
| SPI bit engine | `test_spi3w_engine.py` | reads and writes of 1 to 6 bytes to every sensor index, back-to-back transfers, exact nCS-low times, reset at random points and between the command byte and the turnaround, writes decoded by sigrok-cli |
| qualifier, time base, reset | `test_int_qualifier.py`, `test_reset_sync.py` | pulses of 1..7 cycles never qualify, 8 or more always do; asynchronous pulses; timestamps; reset synchronizer release and bypass |
| frame builder, FIFO | `test_frame_builder.py`, `test_stream_fifo.py` | axis assembly, SUSPECT; capacity, drop-newest, DROP on the next beat, random ready, depths 2, 16 and 32 |
| scheduler | `test_scheduler.py`, `test_scheduler_aging.py`, `test_scheduler_budget.py` | DATA before MAINT, MAINT aging, round-robin order and bound, metadata captured at grant, apply rules; at the bus times of SCLK_DIV 102 (N = 4 and 8): no DATA request sees more than N-1 other DATA grants or more than 1 + floor(W / 15,625) MAINT grants in a wait of W cycles, two aged grants in one wait, aged grants at least 15,625 cycles apart, a re-read's span within the bus budget |
| sensor controller | `test_sensor_ctrl_poll_stale.py`, `test_poll_watchdog.py`, `test_sensor_ctrl_reread.py` | a poll read waiting past the watchdog goes stale and re-inits; the watchdog guards only poll reads; the stuck window to the cycle, the re-read of a sample held through its read (TIME, flags), STUCK only after the re-read's window, INT held high since the grant, a rise since the grant left to the qualifier, a read granted inside the window, the mark cleared by a low cycle, restart and MODE |
| register block | `test_csr.py` | every register's reset value and access, strobes, AW/W order, SLVERR over the whole map, shadow and active copies around apply, status, counters, interrupt |
| top level | `test_top_streaming.py`, `test_top_registers.py`, `test_top_faults.py`, `test_top_polling.py`, `test_top_state_edges.py`, `test_top_latency_maint.py`, `test_top_maint_aging.py`, `test_top_timebase_wrap.py`, `test_top_reread.py`, `test_top_init_masks.py`, `test_top_bus_budget.py` | init (also decoded by sigrok-cli); parts that read unimplemented register bits as zero pass init with the default table and stream; a sample that lands during its own sensor's read (after a reset held longer than a sample period, and while streaming) read once more, none lost, no STUCK; a stuck line flagged after its re-read; four sensors at 3200 Hz for 64 periods beat-exact with the model, latency, same-cycle INTs, glitches, NUM_SENSORS 1 and 8, backpressure; registers while streaming; stale, stuck, init retries and FAILED, floating SDIO, resets at 24 points; polling; every controller state edge; latency with a maintenance access in flight; init under saturating polls; the time base's 2^32 wrap (a deposit in the bench); at the edge of the bus budget (eight sensors, SCLK_DIV 104 at 800 Hz and 28 at 3200 Hz) all eight reads pending at once, the first sensor's next sample swept over its read from its first cycle, the re-read behind the seven other reads (and aged init accesses): no STUCK, no POLLED beat, every sample read once, the span within the budget |

Every top-level test runs the SPI bus monitor (the specification's timing table, SDIO
contention, one nCS low at a time). INT edges and the plant's SDIO output land at a random
phase inside the cycle and inside t_SDO (except in `test_top_reread.py`'s cocotb test
`new_rise_as_read_ends`, which puts the rise on the pin in the cycle nCS rises).

### Measured figures

| figure | measured | requirement | make target (test) |
| --- | --- | --- | --- |
| one sensor, INT pin rise to tvalid | 700 cycles | at most 760 | `make test` (`test_top_streaming.py`, cocotb test `latency`) |
| four sensors rising together, last tvalid | 2,791 cycles | at most 3,040 | `make test` (`test_top_streaming.py`, cocotb test `latency`) |
| eight sensors together (NUM_SENSORS = 8), last tvalid | 5,579 cycles | within 15,625 | `make test` (`test_top_streaming.py`, cocotb test `latency_eight`) |
| one sensor, a one-byte MAINT access in flight | 916 cycles | 760 holds with the bus idle; with an access in flight the specification's bound is 976 (760 + 216, spec section 12), a known issue | `make test` (`test_top_latency_maint.py`, cocotb test `latency_maint`) |
| NUM_SENSORS = 8, four rising together while a fifth sensor's init access is on the bus | 3,007 cycles | at most 3,040 | `make test` (`test_top_latency_maint.py`, cocotb test `latency_maint_eight`) |
| four sensors at 3200 Hz, 64 periods | 256 beats, none lost, each equal to the model | no loss | `make test` (`test_top_streaming.py`, cocotb test `steady_streaming`) |
| coverage, lines | 98.5 % in total (866 of 879); lowest unit `ivory_spi3w_engine` 92.6 % | at least 90 % per unit and in total | `make coverage` |
| coverage, branches | 99.3 % in total (278 of 280); lowest unit `ivory_spi3w_engine` 97.1 % | at least 90 % per unit and in total | `make coverage` |
| cover points | 115 of 115 hit (38 test-plan points, 77 in the RTL) | every one | `make coverage` |
| formal proofs | 8 of 8 pass in prove mode: engine, stream FIFO (depths 16 and 2), scheduler, sensor controller (SPI and I2C configurations), register block (SPI and I2C maps) | all pass | `make formal` |
| mutants | 29 of 30 killed by their tests, 1 proved equivalent by eqy, 0 waived | each killed or proved equivalent by eqy; at most two waived | `make mutants` |
| layout, setup worst slack | slow corner +6.09 ns, fast corner +12.01 ns; total negative slack 0 at both | no negative slack at 50 MHz | `make pnr BLOCK=accel_seq`, `make pnr-report` |
| layout, hold worst slack | slow corner +0.35 ns, fast corner +0.05 ns, beyond a 0.15 ns hold uncertainty; total negative slack 0 at both | no negative slack | `make pnr BLOCK=accel_seq`, `make pnr-report` |
| layout, routing | 30,860 signal nets routed, 0 unrouted, 0 router DRC violations; every port has a minimum and a maximum delay, every input a driving cell and every output a load; OpenSTA check_setup clean | every net routed, no DRC violation | `make pnr BLOCK=accel_seq`, `make pnr-report` |
| layout, size | 31,050 instances, 565,465 um^2 cell area, 5,045 flip-flops | -- | `make pnr BLOCK=accel_seq`, `make pnr-report` |
| gate level, start from X | every control output (nCS, SCLK, SDIO and its enable, tvalid, tlast, the AXI4-Lite ready and valid outputs, irq_o) known in reset and for 2,000 cycles after it, on the netlist of revision 4d6c62a (not repeated since; the bench's model, plant and top bench have changed) | all known | `make gl-xstart` (on the layout's `6_final.v`) |
| gate level, steady streaming | four sensors at 3200 Hz for 64 periods on the netlist (`6_final.v`) of revision 4d6c62a with the kit's cell models (zero delay, Icarus): 256 beats, each equal to the model, none lost (3,720 s); not repeated since the bench's model, plant and top bench changed | beats equal to the model | `make gl-test` |

Per-unit coverage and the exclusions with their reasons are in the specification, section 14,
and in `tests/accel_seq/cover/exclusions.txt`. The latency, coverage, formal and mutant
figures above are those of `.ci/run` on a clean clone of revision 622fd52 with HOME unset,
which passed in 20 min 17 s on the 8-core machine, within the half hour it aims at. Under
`make ci`, `make test` (177 pytest items, 17 min 30 s) ran beside `make coverage` (77 items,
14 min 3 s for the tests), then `make formal` (8 proofs at 8 jobs, the longest 50 s) and
`make mutants` (227 s at 8 jobs); each of those times was taken while another target shared
the cores. After that revision only this paragraph changed.

The layout figures are those of one `make pnr BLOCK=accel_seq` run (87 min of flow stages on
the 8-core machine, a test run beside it for part of the time) on revision 4d6c62a, whose flow
settings are main's and whose RTL differs from main's in comments only: `make equiv-ref
REF=4d6c62a` proves main's SPI sequencer equivalent to it (16,741 of 16,741 points). The
constraints (`flow/accel_seq/constraint.sdc`) give every port a maximum delay of 4 ns and a
minimum one (inputs 0 ns, outputs the receiving kit flop's 0.31 ns hold), a clock uncertainty of 0.25 ns for setup and 0.15 ns for hold, the kit's
weakest buffer as input drive and 0.04 pF of output load; the flow repairs hold 0.1 ns beyond
that (`HOLD_SLACK_MARGIN`). The sample FIFO stores only the beat's 104 variable bits; the
reserved fields are constants.

## I2C accelerometer sequencer `ivory_accel_i2c_seq`

The SPI sequencer's units (time base, qualifier, sensor controller, scheduler, frame builder,
stream FIFO, register block) with the I2C bit engine `ivory_i2c_engine`. The sensor controller
and the register block are generalised through parameters whose defaults give the SPI block.
Beats are bit-identical to the SPI block's. The stuck-INT window is 50 cycles (spec section 8),
long enough for a 300 ns rise of SDA at the STOP. SCL runs at 127 cycles per bit (393.7 kHz)
with the default SCL_LOW_CYCLES 80 and SCL_HIGH_CYCLES 45; legal ranges L 80..115, Hc at least
45, L + Hc at least 125 (spec section 3): t_LOW holds 1.3 us with a 300 ns fall of the master's
own SCL pull at every legal L. After reset only slots 0 and 1 are enabled (the ADXL345 offers
two addresses, 0x53 and 0x1D); software enables slots 2..7 after writing their DEVICE_ADDR.

The SPI block's bus budget holds on this bus with its own figures (I2C spec section 10): at
800 Hz one bus carries three sensors with lines that follow the pad and two with the Fast-mode
300 ns rise (the ADXL345's two addresses fit either way); more need a lower data rate.

### Tests (`make test`, `tests/accel_i2c/`)

| area | tests | what is checked |
| --- | --- | --- |
| I2C bit engine | `test_i2c_engine.py`, `test_i2c_engine_faults.py`, `test_i2c_engine_timing.py`, `test_i2c_engine_review.py`, `test_i2c_bench.py` | every transfer shape, exact cycle counts, address and data NACK, clock stretching below and past STRETCH_LIMIT, bus clear after 1..9 clocks and its START and STOP, t_BUF, reset at random points, the sampling point, the ends of the legal ranges with 300 ns transitions, out-of-range configurations refused; the bus monitor checks the Fast-mode timing table on every transfer |
| register block, I2C map | `test_i2c_csr.py` | every register's reset value and access, SLVERR over the whole map, DEVICE_ADDR shadow and active around apply, NACK, bus-clear and bus-stuck counters and IRQ bits, W1C, a random sequence; 1, 2 and 8 sensors, range ends |
| top: streaming | `test_i2c_top_streaming.py` | init of two sensors (0x53, 0x1D) with readback, the init writes decoded by sigrok-cli; two sensors at 800 Hz for 64 periods beat-exact with the SPI sequencer's model, none lost; latency; glitches 1..7 never start a transfer, 8 or more always do; NUM_SENSORS 1, and 8 at 200 Hz |
| top: stuck window, SCL fall | `test_i2c_top_stuck_window.py`, `test_i2c_top_scl_fall.py` | a sample that the target takes during its own read is read once more, none lost, no STUCK; STOP rises of 240 to 440 ns (SDA reading high 12 to 22 cycles after the release) leave healthy sensors in RUN with exact beats; t_LOW on the wire at least 1.3 us in every clock with a 300 ns fall of the master's own SCL pull |
| top: bus budget | `test_i2c_top_bus_budget.py` | at the edge of the bus budget (three sensors at 800 Hz, seven at 400 Hz, default SCL): every read pending at once, the first sensor's next sample swept over its target's hold (from its acknowledge of address + R, and for a part that holds from address + W), the re-read behind the other reads: no STUCK, no POLLED beat, every sample read once, the span within the budget; the budget formula against section 10's figures |
| top: errors | `test_i2c_top_faults.py`, `test_i2c_top_faults_timing.py` | each error of spec section 5 on either slot (NACK on init and on a data read, SDA held low and the bus clear, SCL stretched past STRETCH_LIMIT, a short stretch, all-0xFF, stale, corrupted readback), reset during a read with the target left driving SDA, DEVICE_ADDR change and apply; the healthy sensor's beats exact meanwhile; also at L 115 / Hc 45 |

### Measured figures

| figure | measured | requirement | make target (test) |
| --- | --- | --- | --- |
| one sensor, INT pin rise to tvalid | 10,647 cycles | at most 10,800 | `make test` (`test_i2c_top_streaming.py`, cocotb test `latency`) |
| two sensors rising together, last tvalid | 21,362 cycles | at most 21,600 | `make test` (`test_i2c_top_streaming.py`, cocotb test `latency`) |
| two sensors at 800 Hz, 64 periods | 128 beats, none lost, each equal to the model | no loss | `make test` (`test_i2c_top_streaming.py`, cocotb test `steady_streaming`) |
| formal: sensor controller in the I2C configuration, register block in the I2C map | pass (prove mode) | pass | `make formal` |
| layout, setup / hold worst slack | slow +8.96 / +0.29 ns, fast +13.14 / +0.03 ns (hold beyond a 0.15 ns hold uncertainty); total negative slack 0 | no negative slack at 50 MHz | `make pnr BLOCK=accel_i2c`, `make pnr-report BLOCK=accel_i2c` |
| layout, routing and size | 18,842 signal nets routed, 0 unrouted, 0 router DRC violations; every port with a minimum and a maximum delay, drive or load; 18,973 instances, 362,240 um^2 cell area, 3,768 flip-flops | every net routed, no DRC violation | `make pnr BLOCK=accel_i2c`, `make pnr-report BLOCK=accel_i2c` |

The layout ran on revision 85688d5 (37 min of flow stages), whose flow settings are main's and
whose RTL differs from main's in comments only: `make equiv-ref REF=85688d5
FILELIST=rtl/accel_i2c/accel_i2c.f TOP=ivory_accel_i2c_seq` proves main's I2C sequencer
equivalent to it (11,909 of 11,909 points). It ran with the constraints described for the
SPI block and a hold repair margin of 0.03 ns (`flow/accel_i2c/config.mk`: 0.1 ns ran the
repair out of its buffer budget). No gate-level simulation of this block's netlist has been
run.

## DS1626 thermometer controller `ivory_temp3w`

RST, CLK (1 MHz at the default CLK_DIV 50) and DQ, LSB first; init reads CONFIG, TH and TL
and writes only what differs from the register block (the part keeps them in EEPROM),
waits out the EEPROM write and reads back; then a reading every SAMPLE_CYCLES (750 ms),
each followed by a configuration read that detects a lost setup. Every AC figure of the
data sheet is met at the default CLK_DIV (spec section 4).

### Tests (`make test`, `tests/temp3w/`)

| area | tests | what is checked |
| --- | --- | --- |
| bit engine | `test_temp3w_engine.py` | every command and data length with random data, back to back and with idle time; all-ones and all-zeros data; reset at random points; each at CLK_DIV 50 and 30, with the bus monitor checking the data sheet's AC table on every transfer |
| top level | `test_temp3w_top.py` | first init writes only what differs and a second reset writes nothing; 16 readings with timestamps exactly SAMPLE_CYCLES apart (scaled down in the bench) equal to the controller model; readback mismatch retries and FAILED; lost setup; floating DQ (SUSPECT); out-of-range readings (RANGE); alarms with hysteresis within 4 cycles of the reading's last bit; backpressure and DROP; resets at random points; the register map; apply only between transfers |

### Figures

| figure | measured | requirement | make target (test) |
| --- | --- | --- | --- |
| reading period | 16 readings, timestamps exactly SAMPLE_CYCLES apart (4,000 and 1,920 cycles in the two scaled builds), across the time base's 2^32 wrap | exactly SAMPLE_CYCLES | `make test` (`test_temp3w_top.py`, cocotb test `sixteen_readings`) |
| alarm output after a reading | R_19 + 3 cycles, asserted within 4 cycles of the reading's last rising CLK edge for every alarm change, both directions, with hysteresis | within 4 cycles | `make test` (`test_temp3w_top.py`, cocotb test `alarms_with_hysteresis`) |
| init after a second reset | no write transfer when CONFIG, TH and TL already match | EEPROM spared | `make test` (`test_temp3w_top.py`, cocotb test `init_writes_only_what_differs`) |
| layout, setup / hold worst slack | slow +9.87 / +0.28 ns, fast +13.40 / +0.01 ns (hold beyond a 0.15 ns hold uncertainty); total negative slack 0 | no negative slack at 50 MHz | `make pnr BLOCK=temp3w`, `make pnr-report BLOCK=temp3w` |
| layout, routing and size | 6,602 signal nets routed, 0 unrouted, 0 router DRC violations; every port with a minimum and a maximum delay, drive or load; 6,566 instances, 110,415 um^2 cell area, 1,059 flip-flops | every net routed, no DRC violation | `make pnr BLOCK=temp3w`, `make pnr-report BLOCK=temp3w` |

The layout ran on revision 85688d5, whose RTL and flow settings are main's (14 min of flow
stages), with the constraints described for the SPI block and a hold repair margin of 0.03 ns.
No gate-level simulation of this block's netlist has been run.

## Known issues

| item | reason |
| --- | --- |
| SPI: SCLK_DIV 6 and 8 are legal but exceed the ADXL345's 5 MHz SCLK maximum | the legal range is the engine's; the specification (section 3) says so; the default 12 gives 4.17 MHz |
| SPI: WATCHDOG_CYCLES is a build-time value | the default (31,250) is two 3200 Hz periods: an ODR of 1600 Hz or lower written into the init table needs a build with two of its periods (spec section 3.1), or a sensor in RUN goes stale between samples |
| SPI: the 8-sensor latency margin with maintenance in flight is 33 cycles | 3,007 of 3,040 |
| SPI: one sensor's INT to tvalid exceeds the requirements' 760 cycles when its data-ready qualifies in or after the cycle of another sensor's MAINT grant (916 measured, 976 bound) | the scheduler does not preempt an access on the bus (spec sections 9 and 12); a MAINT access runs only during a sensor's init, readback or retry |
| SPI bench: the idle-bus latency figures come from one round each | `test_top_streaming.py`'s cocotb test `latency` fires one random sensor once and the four sensors once; the maintenance test's rounds span the grant (its worst rise before the grant: 703 cycles) |
| SPI: a part that drops INT more than 2H after nCS rises (240 ns at SCLK_DIV 12) has every sample read twice | the stuck window (spec section 6); the ADXL345 drops it as the burst read ends |
| SPI and I2C: a re-read frame's TIME is the time base in the last cycle of the stuck window, not an INT edge | the part loaded that sample as the read ended, so there is no edge to stamp (spec section 6) |
| SPI and I2C: a line stuck high is flagged STUCK one read later than by a single window, after one frame of the re-read | the re-read rule (spec section 6); a healthy part whose sample landed during its read is no longer flagged |
| SPI and I2C: the bus budget (SPI spec section 3.1, I2C spec section 10) is the integrator's to keep | the parts' data rate is a value in the init table, which the block does not interpret; outside the budget a healthy sensor can be flagged STUCK or a sample replaced before its read, with no flag |
| SPI and I2C: the first frame after an init that outlasts a sample period (a REINIT of a running part, an init waiting for a busy bus) can carry a sample newer than its TIME | INT stays high while the part replaces an unread sample, so the qualifier sees one rise (spec section 6); the frame carries FIRST |
| sensor controller: the port-level monitor of the stuck rule restates the design's window and held-high logic | its assertions and formal invariants do not check the rule independently; the unit and top-level tests do (`test_sensor_ctrl_reread.py`, `test_top_reread.py`); no assertion checks that each DATA request has a cause, and no mutant sits on the re-read lines |
| I2C: a target that drops INT more than about 560 ns after it sees the STOP has every sample read twice | the stuck window (I2C spec sections 8 and 13): duplicate frames, twice the bus time, the two-sensor latency limit not met |
| I2C: the latency limits (10,800 and 21,600 cycles) hold with the bus idle and no clock stretching | a maintenance access already on the bus delays a data read by up to 4,916 + 84 cycles (I2C spec section 10), and a stretch by its length; no test measures these cases |
| layout: port constraints time the neighbouring logic's flops at the ideal clock edge | its clock insertion delay is not known here; the hold figures of the ports are for that assumption (the constraint files give each value's reason; this assumption is stated here only) |
| SPI bench: ten cover points are hit only once in the suite (`make coverage` prints each count) | `drop_flag_delivered_c`, `tready_held_low_c`, `init_to_poll_c`, `init_to_disabled_c`, `run_to_init_watchdog_c`, `poll_to_init_c`, `failed_to_init_c`, `failed_to_disabled_c`, `stale_c`, `stale_recovered_c`: a stimulus change can make `make coverage` fail |
| coverage: the I2C-only branches and cover points of the shared units are not counted | `make coverage` runs the SPI sequencer's suite; no coverage target runs the I2C block |
| mutants: the eqy proof of the equivalent mutant covers the default configuration only | |
| a bench that starts the clock before pulling reset can trip reset-gated assertions at time 0 | the benches write clock and reset before the first edge |
| Verilator 5.052 fails building the I2C block at NUM_SENSORS = 1 on a procedural loop writing word s of a one-element array from bit s of a vector | the register block uses generate loops there; a new loop of that form would bring the fault back (the N = 1 tests catch it) |
| I2C: no 50 ns spike filter on SCL and SDA | spec section 13 |
| I2C: BUS_STUCK decision time and grants are estimated by the fault tests, not observed | the engine's response is not visible at the top |
| I2C: error tests run one fixed seed per test and at N = 2 only | |
| I2C: the eight-sensor test keeps BW_RATE 0x0D while the bench drives INT at 200 Hz | the target model ignores BW_RATE; 200 Hz is the rate at which eight sensors keep the bus budget at the default SCL (I2C spec section 10) |
| temp3w: EEPROM_WAIT_CYCLES and SAMPLE_CYCLES ranges allow values below tWR and tTC | the bench scales them down; a product build must keep the defaults or larger |
| temp3w: the first reading comes at exactly tTC after Start Convert T | no margin beyond the data sheet's maximum |
| temp3w: CLK_DIV 30 has 5 % margin on tCL and tCH | the legal minimum |
| temp3w: a brown-out that keeps the EEPROM bits is not detected | the configuration read sees the same bits |
| temp3w: the engine samples DQ at the edge that raises CLK | the hold relies on the part's output delay |
| temp3w: a reset in the middle of a transfer violates tCRH | reset drops RST at once by design |
| gate-level runs use zero-delay cell models and one seed | timing is signed off by the layout's static timing analysis, not by these runs; `make gl-test` takes about an hour |
| gate-level and X-start runs exist for the SPI sequencer only | the I2C and thermometer layouts pass `make pnr-report`; their netlists have not been simulated |
| the AXI4-Lite slave structure and the stream FIFO are written twice (SPI and thermometer blocks) | a shared unit in `rtl/common/` would change the released SPI block's files; not done |
