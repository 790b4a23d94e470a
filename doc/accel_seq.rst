==========================================================
ivory-accel: 3-wire SPI accelerometer sequencer
==========================================================

:Block: ``ivory_accel_seq``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns)
:Reset: ``rst_ni``, active low, asynchronous assert, synchronous release
:Target: IHP SG13G2

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The sequencer runs up to eight ADXL345-class three-axis accelerometers on one shared
3-wire SPI bus (SCLK and a bidirectional SDIO line, one nCS and one INT line per
sensor). After reset it writes each sensor's init table and reads every value back,
then reads six bytes from DATAX0 (0x32) in one auto-incrementing burst on every
qualified data-ready, and streams one time-stamped 128-bit AXI4-Stream beat per
sample. An AXI4-Lite slave holds shadow copies of the configuration, applied only
between SPI transfers, and reports status, counters and an interrupt. A faulty sensor
is handled on its own; the others keep streaming.

::

   int_i[s] ─► int_qualifier[s] ──qualify, level, stamp──► sensor_ctrl[s] ──req──► scheduler ──req──► spi3w_engine ─► spi_sclk_o
                    ▲                                       ▲  │   ▲ ◄──grant, done────┘  │  ▲ ◄──rsp──────┘   spi_ncs_o[N]
   timebase ────────┴── stamp, time ────────────────────────┘  │   │                      │  │                spi_sdio_o/_oe_o
      │                                                        │   │          frame_req   │  └── apply_ack    ◄─ spi_sdio_i
      └─► timebase_o                   status, events ◄────────┘   │ cfg, restart         ▼
                                                                   │               frame_builder ─► stream_fifo ─► m_axis_*
   s_axil_* ◄──► csr (shadow ─apply─► active) ─────────────────────┘                    │ suspect        │ drop, level
                     ▲ ◄────────────────────────────────────────────────────────────────┴────────────────┘
                     └─► irq_o

2. Ports
========

============================  ======  ==========  ==============================================
port                          dir     width       meaning
============================  ======  ==========  ==============================================
``clk_i``                     in      1           50 MHz clock
``rst_ni``                    in      1           asynchronous reset, active low
``test_mode_i``               in      1           bypasses the reset synchronizer (scan)
``s_axil_awaddr``             in      12          AXI4-Lite write address (byte)
``s_axil_awprot``             in      3           ignored
``s_axil_awvalid``            in      1
``s_axil_awready``            out     1
``s_axil_wdata``              in      32
``s_axil_wstrb``              in      4           byte enables, honoured
``s_axil_wvalid``             in      1
``s_axil_wready``             out     1
``s_axil_bresp``              out     2           OKAY or SLVERR
``s_axil_bvalid``             out     1
``s_axil_bready``             in      1
``s_axil_araddr``             in      12
``s_axil_arprot``             in      3           ignored
``s_axil_arvalid``            in      1
``s_axil_arready``            out     1
``s_axil_rdata``              out     32
``s_axil_rresp``              out     2
``s_axil_rvalid``             out     1
``s_axil_rready``             in      1
``m_axis_tdata``              out     128         sample beat, section 7
``m_axis_tvalid``             out     1
``m_axis_tready``             in      1
``m_axis_tlast``              out     1           always 1: each beat is a one-beat packet
``spi_sclk_o``                out     1           SCLK, idles high
``spi_ncs_o``                 out     N           one chip select per sensor, active low
``spi_sdio_o``                out     1           SDIO output value
``spi_sdio_oe_o``             out     1           SDIO output enable (pad and pull-up are outside)
``spi_sdio_i``                in      1           SDIO pin value, asynchronous
``int_i``                     in      N           data-ready per sensor, asynchronous
``irq_o``                     out     1           interrupt, active high, level
``timebase_o``                out     32          free-running time base for companion blocks
============================  ======  ==========  ==============================================

N is ``CFG.num_sensors``. Every output comes straight from a flop. There is no
combinational path from an input pin to an output pin.

3. Configuration
================

One packed struct, ``ivory_accel_pkg::accel_cfg_t``, passed to every unit as parameter
``CFG``. Out-of-range values stop elaboration.

===================  ========  ======================  =====================================
field                default   legal range             meaning
===================  ========  ======================  =====================================
``num_sensors``      4         1 .. 8                  sensors on the bus
``sclk_div``         12        even, 6 .. 254          clk_i cycles per SCLK period
``glitch_cycles``    8         1 .. 255                high samples that qualify INT (160 ns)
``watchdog_cycles``  31,250    >= 1                    two 3200 Hz periods without data-ready
``fifo_depth``       16        2 .. 32                 sample FIFO entries
===================  ========  ======================  =====================================

The range limits are named constants in the package (``MinSclkDiv``, ``MaxSclkDiv``,
``MinGlitchCycles``, ``MaxGlitchCycles``, ``MaxSensors``, ``MinFifoDepth``, ``MaxFifoDepth``)
and ``ivory_accel_seq`` checks them at elaboration. The upper limits of ``sclk_div`` and
``glitch_cycles`` are those of their 8-bit fields in the CONFIG register (section 10), which
therefore shows every legal value whole. ``sclk_div`` below 10 at 50 MHz gives SCLK above
5 MHz, beyond the ADXL345's f_SCLK maximum (ADXL345 data sheet, SPI timing table): such
values are legal for the block but not for that sensor.

Other figures are named constants in the package: ``SyncStages`` = 2, ``InitEntries`` = 8,
``InitRetries`` = 3, ``PollPeriodDefault`` = 15,625 cycles, ``MaxBurstBytes`` = 6.
Non-default configurations are built through thin wrapper tops in the test tree.

3.1 Bus budget
--------------

The parts' output data rate (ODR) is not a field of ``CFG``: software sets it in the init
table (BW_RATE), and the block cannot check it. A configuration is legal only where the
bus budget B is shorter than the sample period P of every part on the bus: 50,000,000 / ODR
cycles, or the part's shortest period where its data clock has a tolerance. Within the
budget every data-ready that qualifies in RUN is read before the part's next sample replaces
it, and a healthy sensor is never taken for stuck (section 6). Outside it either can fail,
and nothing flags it.

::

   nCS falls (a's read)                                        nCS rises (a's re-read)
   v                                                                                v
   |== read (a) ==|--- up to N - 1 other reads, k MAINT accesses ---|== re-read (a) ==|
   |<------------------------------ at most B ------------------------------------->|
   |<-------------------------------------- P ---------------------------------------->|
   ^ a sample lands here, held                             the part's next sample ^

B bounds the time from the nCS fall of a sensor's read to the nCS rise of its re-read
(section 6). A sample that lands while the read holds nCS low is held, loaded as nCS rises
and read by the re-read. The part's next sample comes P after the held one, so with B < P it
comes after the re-read's nCS rise and the re-read's window sees INT low. The re-read waits
for at most N - 1 other reads (round robin, section 9) and for the MAINT accesses granted
meanwhile. Every MAINT grant restarts the aging count, and while a DATA request waits a MAINT
access is granted only once aged (section 9): after the first in the span, each needs 15,625
cycles since the one before, in which the bus carries that access (T_MAINT) and otherwise
only the other sensors' reads. So at most k accesses go between:

   B = (N + 1) x T_DATA + k x T_MAINT
   k = 1 + floor((N - 1) x T_DATA / (15,625 - T_MAINT))

T_DATA = 116H + 1 and T_MAINT = 36H + 1 are the bus times from one grant to the next of a
six-byte read and of a one-byte access (697 and 217 at the default, section 4.2). The last
T_DATA holds the re-read's nCS-low time (114H) and the three cycles from the end of the
read's T_DATA to the re-read's request (2H + 2 cycles after the read's response). In them
another request may take the bus: another sensor's read, or a MAINT access that has not
aged, which restarts the aging count and is the first of the k. B also bounds the time from
a data-ready rise at the pin to the nCS fall of its read (``glitch_cycles`` + 3 cycles to the
request and 2 from its grant to the nCS fall, with the transfer on the bus, at most N - 1
other reads and k accesses in all ahead of it), so every read starts before the part's next
sample replaces the one it was asked for.

With B < P the part's next sample comes at least 2H - 1 cycles after the re-read's nCS rise,
two fewer for each apply in the span (an apply holds the grants for two cycles, section 9).
The re-read's window sees INT low if the part drops INT within that time; the ADXL345 drops
it as nCS rises.

The first promise has three exceptions: frames dropped at a full FIFO (counted and flagged
DROP, section 8); sensors in POLL, which read every POLL_PERIOD and not per sample; and the
first read after init, whose data-ready may have risen during the init (section 6: its frame
carries the rise the qualifier saw). The second holds for every read, the first after init
included: within the budget that read is the one in which a sample can land, since a read
served from a qualify pulse in RUN ends before the part's next sample.

At the default ``sclk_div`` 12 (k = 1), B is 3,702 cycles for four sensors and 6,490 for
eight: 24 % and 42 % of the 15,625 cycles of 3200 Hz. The largest legal ``sclk_div`` by
sensor count:

=====  ==========  =====  =====  =====  =====  =====  =====  =====  =====
ODR    P (cycles)  N = 1  2      3      4      5      6      7      8
=====  ==========  =====  =====  =====  =====  =====  =====  =====  =====
3200   15,625      116    80     62     50     42     36     32     28
1600   31,250      232    162    116    94     80     70     62     54
800    62,500      254    254    218    180    154    134    116    104
400    125,000     254    254    254    254    254    234    210    192
200    250,000     254    254    254    254    254    254    254    254
=====  ==========  =====  =====  =====  =====  =====  =====  =====  =====

Every SCLK of 2 MHz or more (``sclk_div`` up to 24, the rate the ADXL345 data sheet asks
for at 3200 Hz and 1600 Hz) keeps the budget at every sensor count; the larger figures of
those two rows are for ADXL345-class parts without that limit. Eight sensors at 800 Hz need
``sclk_div`` 104 or less (481 kHz). A rate below 3200 Hz also needs a ``watchdog_cycles`` of
two of its periods (62,500 at 1600 Hz up to 500,000 at 200 Hz, section 6).

4. The SPI bus and the bit engine
=================================

4.1 Framing
-----------

SPI mode 3 (ADXL345 data sheet, SPI section): SCLK idles high; the master changes SDIO
at the falling edge; both sides sample on the rising edge. The first byte is the command:

====  =====================================================
bit   meaning
====  =====================================================
7     R/W: 1 = read, 0 = write
6     MB: 1 = multi-byte; set whenever more than one data byte
5:0   register address
====  =====================================================

Data bytes follow, most significant bit first. Under MB the sensor increments the
address after each byte until nCS rises, so six bytes from 0x32 are DATAX0, DATAX1,
DATAY0, DATAY1, DATAZ0, DATAZ1.

4.2 Timing
----------

H = ``sclk_div`` / 2 (6 cycles, 120 ns). SCLK = 50 MHz / 12 = 4.17 MHz, under the
sensor's 5 MHz limit and above the 2 MHz it needs for 3200 Hz output.

::

   cycle:      |<-H->|<-H->|<-H->|<-H->|<-H->|       ...     |<-H->|<-H->|<-2H->|
   nCS[s]  ‾‾‾‾\____________________________________ ... __________________/‾‾‾‾‾‾‾‾‾
   SCLK    ‾‾‾‾‾‾‾‾‾‾‾‾\_____/‾‾‾‾‾\_____/‾‾‾‾‾\____ ... ___/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   SDIO(m) ----< R/W        >< MB        >< A5  ...           (write: held) >-------
                lead  bit 0 low  high  bit 1 low  high            last high   lag   gap
   read:   master releases SDIO 1 cycle after the 8th rising edge; the sensor
           drives each data bit t_SDO after the falling edge; master samples at
           each rising edge.

==========  =====================  =====================================================
phase       cycles                 what happens
==========  =====================  =====================================================
lead        H                      nCS[s] low, SCLK high, master drives command bit 7
bit         2H each, 8 x (1 + n)   SCLK low H cycles (the master's next bit is set at
                                   the falling edge), then high H cycles; the rising
                                   edge is the sampling instant
turnaround  inside the 8th bit     read only: SDIO enable falls one cycle after the 8th
                                   rising edge, H-1 cycles before the 9th falling edge
                                   at which the sensor starts to drive
lag         H                      after the last bit's high phase (2H after the last
                                   rising edge); then nCS rises, SDIO is released and
                                   the response is issued
gap         2H                     every nCS high before the next transfer may start
==========  =====================  =====================================================

A six-byte read holds nCS low for H + 56 x 2H + H = 684 cycles (13.68 us); at the top level
one sample read occupies the bus for 697 cycles (the gap 2H and the scheduler's hand-off
cycle, section 9). A one-byte access holds nCS low for H + 16 x 2H + H = 204 cycles, 217 at
the top level.

Sensor figures met (ADXL345 data sheet, SPI timing table), at the default configuration:

=============  =================  ==================================
figure         limit              this design
=============  =================  ==================================
f_SCLK         <= 5 MHz           4.17 MHz
t_SCLK high    >= 100 ns          120 ns (H cycles)
t_SCLK low     >= 100 ns          120 ns (H cycles)
t_DELAY        >= 5 ns            120 ns (lead)
t_QUIET        >= 5 ns            240 ns (last high phase and lag)
t_CS,DIS       >= 150 ns          >= 240 ns (gap)
t_DIS          <= 10 ns           sensor side; covered by the gap
t_SETUP        >= 5 ns            120 ns (data set at the falling edge)
t_HOLD         >= 5 ns            120 ns (held to the next falling edge)
t_SDO          <= 40 ns           read data sampled 120 ns after the falling edge
=============  =================  ==================================

4.3 Sampling and drivers
------------------------

``spi_sdio_i`` is asynchronous and passes through a two-stage ``ivory_sync_cell``
(reset value 1, the pull-up level). The engine takes the synchronizer output
``SyncStages`` cycles after the clock edge that raised SCLK; that is the pin value at
the rising edge, because the sensor holds each bit until after the next falling edge
and H > ``SyncStages``. SCLK, every nCS, SDIO and its enable are flop outputs. At most
one nCS is low at a time. SCLK toggles only while an nCS is low. In a read the master's
enable is low from one cycle after the 8th rising edge until the transfer ends, and the
sensor does not drive before the 9th falling edge, so the line never has two drivers.
Idle: SCLK high, all nCS high, SDIO enable low.

The sensor starts in 4-wire mode and does not drive SDIO until DATA_FORMAT bit 6 (SPI)
is set; reads before that see the pull-up, 0xFF.

4.4 Request and response
------------------------

The engine accepts one request (``spi_req_t``: sensor, read, address, 1..6 bytes, write
bytes) with a valid/ready handshake. ``req_ready_o`` is high only when the engine is idle
and the gap is over, so an accepted request starts at once: nCS falls at the clock edge
that accepts it. After reset the engine starts in the gap, so it takes its first request
2H cycles after the internal reset releases at the earliest; at the top level nCS first
falls 2H + 1 cycles after it (the scheduler's hand-off cycle, section 9: nCS first low in
the cycle in which ``timebase_o`` is 2H + 1, 13 at the default configuration). t_CS,DIS
then holds even when the reset cut a transfer short. The request is held stable by the
requester while valid and not ready. At the clock edge at which nCS rises the engine
issues one response (``spi_rsp_t``: sensor, read, read bytes, byte 0 first received) with
a one-cycle ``rsp_valid_o``. A transfer ends only by finishing, or by reset.

4.5 Reset
---------

Reset is asynchronous on every output flop: nCS high, SCLK high and SDIO released at
once, wherever the transfer was, far inside one SCLK period. The sensor sees an aborted
transaction (nCS rising in the middle of a byte); init runs again after release.

5. Data-ready qualification and the time base
=============================================

``ivory_timebase`` counts clock cycles from reset. ``timebase_o`` is 0 in the first cycle
after the internal reset releases (the second rising edge of ``clk_i`` after ``rst_ni``
rises, through the reset synchronizer) and increments by one every cycle, wrapping at
2^32. The stamp value offered to the qualifiers is ``timebase_o - SyncStages``.

``ivory_int_qualifier`` (one per sensor):

- INT passes through a two-stage ``ivory_sync_cell`` (reset value 0).
- A counter counts consecutive high synchronizer samples. When it reaches
  ``glitch_cycles``, ``qualify_o`` pulses for one cycle (in the next cycle). One pulse per
  high run; a low sample clears the counter.
- A pin pulse aligned to the clock that lasts 1 .. ``glitch_cycles``-1 cycles never
  qualifies; one of ``glitch_cycles`` or more always does. An asynchronous pulse is
  uncertain by one cycle at each edge.
- ``timestamp_o`` holds, from the qualify pulse on, the stamp latched with the first high
  sample of the run that qualified: the value ``timebase_o`` had in the cycle in which the
  pin rose; a pin already high when the internal reset releases is stamped 0. Runs that do
  not qualify leave it unchanged.
- ``level_o`` is the qualified level: high from the qualify pulse until the first low
  synchronizer sample. ADXL345 data-ready is a level that stays high until the data
  registers are read, so a sensor whose INT is already high when it starts streaming is
  served at once (section 6).
- ``int_sync_o`` is the synchronized pin, used for stuck detection.

From the pin rise to ``qualify_o`` is ``SyncStages`` + ``glitch_cycles`` cycles (10).

6. Sensor controller
====================

One ``ivory_sensor_ctrl`` per sensor. It presents at most one transfer request at a time,
of class DATA (sample reads) or MAINT (init writes and readbacks).

::

                 restart (apply, REINIT)              restart
        ┌──────────────────────────────────┐  ┌─────────────────────┐
        ▼                                  │  │                     │
   DISABLED ──enable──► INIT ──table ok──► RUN ◄──INT low 8 cycles── POLL
        ▲                │  ▲  │            │ ──INT stuck high───────►▲
        │                │  └──┘ mismatch,  │ ──watchdog──► INIT      │ force_poll
        │                │       attempts<4 └────────────force_poll───┘
        └──enable off────┤ 4th mismatch
                         ▼
                       FAILED ──restart──► INIT

=========  ================================================================================
state      behaviour
=========  ================================================================================
DISABLED   no requests; entered when the active ENABLE bit is 0
INIT       for each enabled table entry in order: MAINT write of one byte, then MAINT read
           of one byte, compared under the entry's mask. A mismatch restarts the table at
           entry 0 and counts an attempt; the first attempt and ``InitRetries`` (3) retries
           failing means FAILED. When the table is done: RUN, or POLL if MODE forces it
RUN        a DATA read of six bytes from 0x32 on each qualified data-ready
POLL       a DATA read every POLL_PERIOD cycles, flagged POLLED
FAILED     no requests, INT ignored; left only by a restart
=========  ================================================================================

Details:

- After reset every sensor enabled in the reset ENABLE mask starts INIT at entry 0.
- FORMAT is the data of the last entry with address DATA_FORMAT (0x31) that was written
  and verified; it goes into every beat of that sensor.
- The sequence number (8 bits, wrapping) increments when a DATA read is granted, so it
  counts every sample read, also the ones later dropped at the FIFO; the first frame after
  reset carries 0; init does not restart the count.
- On entering RUN, if the qualified level is already high, the sensor requests a read at
  once with the qualifier's held timestamp (the last init write enables data-ready, and
  INT then stays high until read). That timestamp is the rise the qualifier saw: a part
  that keeps measuring through a long init (a REINIT of a running part, an init that waits
  for a busy bus) replaces its unread sample with INT still high, so this first frame may
  carry a sample newer than its TIME.
- RUN: a qualify pulse makes a read pending with its timestamp. A second qualify pulse
  before the pending read is granted sets OVERRUN and takes the newer timestamp. A qualify
  pulse after the grant makes the next read pending.
- FIRST is set in the first frame after every entry into streaming from INIT.
- Watchdog (RUN): a counter restarted by each qualify pulse and on entering RUN; reaching
  ``watchdog_cycles`` raises the stale event and restarts INIT. In POLL the controller times
  the reads itself, so the watchdog runs only while a poll read is pending or on the bus and
  is restarted by each completed poll read: a POLL_PERIOD longer than ``watchdog_cycles``
  polls normally.
- Stuck window: after a completed DATA read in RUN, the window is the 2H (``sclk_div``)
  cycles that follow the cycle of the response (``done_i`` in cycle d: cycles d + 1 ..
  d + 2H). INT high in every cycle of it (the synchronized level) has two causes: a stuck
  line, or a sample that the part took during the burst. The ADXL345 holds its data
  registers during a burst and loads a sample that arrived meanwhile as the burst ends, so
  DATA_READY is set again as the read clears it and INT stays high, or drops for less than
  a cycle, which the synchronizer cannot see.
- Held high: INT high in every cycle from the grant of the read whose response opened the
  window to the end of the window. Only such a window counts below. A window that ends
  high after INT was seen low since that grant is a new rise (for example a read that
  started with INT low, and the part's next sample came as it ended): the qualifier serves
  it as any data-ready, and the window clears the re-read mark. A DATA read of the sensor
  granted during the window (one a qualify pulse made pending) ends the window with no
  verdict and leaves the mark as it is: that read takes whatever the part loaded, and its
  own window decides.
- What the rule assumes: the part drops INT within the window (and, within the budget,
  before its next sample), that is by 2H cycles after nCS rose as the window's last cycle
  sees the pin (240 ns at the default; a part slower than that has each sample read
  twice); and the configuration keeps the bus budget of
  section 3.1, so that the part's next sample comes after the re-read's nCS rise. Outside
  the budget a sample can land in both the read and its re-read, and the sensor is then
  taken for stuck.
- Re-read: the first window that ends with INT held high is taken as a new data-ready. In
  its last cycle (d + 2H) a DATA read becomes pending (``req_valid_o`` from d + 2H + 1)
  with the time base of that cycle as TIME; it carries no flag of its own (not POLLED;
  OVERRUN, FIRST and the sequence number follow the rules above) and does not restart the
  watchdog. A window in which INT is seen low in any cycle, a window that ends high
  without INT held high, an entry into RUN or POLL and a start of INIT clear the re-read
  mark.
- Stuck: a window that ends with INT held high while the re-read mark is set (the read
  before it was itself followed by a window with INT held high) raises the stuck event
  and the sensor enters POLL in the next cycle (d + 2H + 1, d the re-read's response): a
  stuck line stays high, where a sample that landed in the first read was cleared by the
  second. A stuck line is so flagged one read later than by a single window, after one
  frame of the re-read. The sensor returns to RUN once INT is seen low for
  ``glitch_cycles`` consecutive cycles (unless MODE forces polling).
- POLL: the poll timer first expires POLL_PERIOD cycles after entering POLL and then every
  POLL_PERIOD cycles. Each expiry makes a read pending with POLLED and the current
  ``timebase_o`` value as timestamp; an expiry while a read is still pending sets OVERRUN.
  A POLL_PERIOD of 0 acts as 1 (a timer of zero cycles cannot expire). A POLL_PERIOD
  applied while the sensor polls takes effect at the next expiry.
- A restart (REINIT; an apply that enabled the sensor; or an apply after a write to the
  sensor's table, any write with a WSTRB bit set, also one that leaves the value as it was)
  goes to INIT at entry 0 with a fresh attempt count, from any state, when the sensor is enabled.
  A restart that arrives while a transfer of this sensor is granted waits for that
  transfer's response, whose data the controller discards (a granted DATA read still
  produces its frame).
- The request's class and command are stable while ``req_valid_o`` is high and the grant
  has not come, except that a restart may withdraw or replace an ungranted request. The
  frame metadata of an ungranted request may change (newer timestamp, OVERRUN).

7. Sample beat
==============

=============  ========  ============================================================
tdata bits     field     meaning
=============  ========  ============================================================
[31:0]         TIME      timestamp of the data-ready rise (or poll instant; for a
                         re-read, the last cycle of the stuck window, section 6),
                         timebase
[34:32]        SENSOR    sensor index
[39:35]        --        zero
[47:40]        FLAGS     see below
[55:48]        SEQ       per-sensor sequence number
[63:56]        FORMAT    sensor's verified DATA_FORMAT value
[79:64]        X         {DATAX1, DATAX0[7:4]} as 12-bit two's complement, sign-extended
[95:80]        Y         {DATAY1, DATAY0[7:4]}, likewise
[111:96]       Z         {DATAZ1, DATAZ0[7:4]}, likewise
[127:112]      --        zero
=============  ========  ============================================================

The axis assembly is the reference article's ("FPGA ile ADXL345 Entegresinin Kontrolü",
the VHDL design) for left-justified full-resolution data at 16 g.

=====  =========  ==============================================================
bit    flag       set when
=====  =========  ==============================================================
0      DROP       one or more frames were dropped at the FIFO since the last
                  frame that entered it
1      SUSPECT    all six data bytes read 0xFF (floating SDIO)
2      POLLED     taken by timed polling; TIME is the poll instant
3      OVERRUN    a second data-ready qualified (or poll expired) before the read
4      FIRST      first frame after this sensor's init
7:5    --         zero
=====  =========  ==============================================================

8. Stream FIFO and backpressure
===============================

``ivory_stream_fifo`` holds up to ``fifo_depth`` beats, counting the one on ``tdata``.
A frame that arrives while the FIFO holds ``fifo_depth`` beats is dropped (also if a beat
leaves in the same cycle): older beats are never overwritten. The drop is counted
(global and per sensor) and the next frame that enters carries DROP. ``tvalid`` does not
wait for ``tready``; ``tdata`` holds while ``tvalid`` is high and ``tready`` low.

The FIFO stores only a beat's 104 variable bits (``sample_store_t``): the reserved fields
[127:112] and [39:35] and the flag bits [47:45] are zero in every beat, are not stored, and
are rebuilt as zeros at ``tdata``.

=====================  ==================  ==============================================
place                  beats               storage
=====================  ==================  ==============================================
output register        1 (on ``tdata``)    104 flops
next register          1                   104 flops
``ivory_ram_1r1w``     ``fifo_depth`` - 2  flops; 14 x 104 bits at the default depth
=====================  ==================  ==============================================

The register pair hides the RAM's one-cycle read latency: a beat read from the RAM always
has a free register to go to in the next cycle.

9. Scheduler and apply
======================

``ivory_scheduler`` is non-preemptive. When the engine is ready, no transfer is being
handed to it and no apply is due, it grants one request: DATA before MAINT, round-robin
inside each class starting after the last sensor granted in that class (after reset,
sensor 0 first). Two INTs qualifying in the same cycle are served back to back (unless an
aged MAINT access goes between them, below), and no
pending DATA request waits for more than N-1 other DATA grants and the MAINT grants of the
aging (below): at most one, and one more for every 15,625 cycles it has waited.

Interrupt-driven reads alone cannot fill the bus: eight sensors at 3200 Hz use
8 x 697 / 15,625 = 36 % of it. Timed polling can: a POLL_PERIOD shorter than the bus needs
keeps a DATA request pending at every grant, and strict DATA-first would then hold an init
or readback access back for ever. So MAINT is aged: once a MAINT request has waited
15,625 cycles (one 3200 Hz period, ``MaintAgeDefault``) the next grant goes to MAINT
(round-robin among the MAINT requesters). The wait count restarts at every MAINT grant and
whenever no MAINT request is pending. At the default ``sclk_div`` a MAINT request waits that
long only when polling saturates the bus (eight reads take 5,576 cycles). With a large
``sclk_div`` a run of reads can outlast 15,625 cycles (eight reads at ``sclk_div`` 104 take
48,264), and an aged access then goes between two of them; the bus budget (section 3.1)
counts such accesses.

At grant the scheduler captures the request and the frame metadata; the next cycle it
hands the request to the engine, which accepts it at once. When the engine's response
arrives the scheduler pulses ``done`` to the owning sensor with the read bytes and, for a
DATA read, passes the frame (captured metadata and bytes) to the frame builder.

Apply: the register block raises ``apply_req`` when software writes APPLY. In the first
cycle in which the engine is ready and no request is being handed to it, the scheduler
pulses ``apply_ack`` and grants nothing; it also grants nothing in the following cycle,
while the sensor controllers take up the new active configuration. The register block
copies every shadow group to the active copy at that clock edge.

10. Register map
================

32-bit registers, byte addresses, ``addr[1:0]`` ignored. AW and W are accepted
independently and in either order; B follows once both have arrived. One write and one
read are outstanding at a time. WSTRB is honoured per byte. Unmapped addresses,
including every per-sensor register of a sensor at or above N, answer SLVERR; reads of
them return zero and writes change nothing. Writes to read-only registers answer OKAY and
change nothing.

Global registers:

======  ==============  ======  ============  ================================================
offset  name            access  reset         fields
======  ==============  ======  ============  ================================================
0x000   ID              RO      0x41435351    "ACSQ"
0x004   VERSION         RO      0x00010001    [31:16] major, [15:0] minor (1.1)
0x008   CONFIG          RO      from CFG      [3:0] NUM_SENSORS, [15:8] FIFO_DEPTH,
                                              [23:16] SCLK_DIV, [31:24] GLITCH_CYCLES
                                              (each whole: section 3's ranges fit)
0x00C   WATCHDOG        RO      from CFG      WATCHDOG_CYCLES
0x010   APPLY           W1S     0             [0] write 1: request apply; reads 1 while
                                              pending
0x014   REINIT          WO      0             [N-1:0] write 1: restart that sensor's init;
                                              reads 0
0x018   TIMEBASE        RO      --            current time base
0x020   IRQ_STATUS      W1C     0             [0] FAILED [1] STALE [2] STUCK [3] DROP
                                              [4] SUSPECT [5] APPLY_DONE
0x024   IRQ_ENABLE      RW      0             same bits
0x028   FIFO_STATUS     RO      0             [5:0] level, [13:8] high-water mark since reset
0x02C   DROP_COUNT      RO      0             frames dropped at the FIFO (wraps)
0x040   ENABLE          RW(s)   N ones        [N-1:0] sensor enabled
0x044   MODE            RW(s)   0             [N-1:0] force timed polling
======  ==============  ======  ============  ================================================

Per-sensor registers at 0x100 + 0x40 x s, s < N:

======  ===============  ======  ============  ===============================================
offset  name             access  reset         fields
======  ===============  ======  ============  ===============================================
0x00    INIT_ENTRY0      RW(s)   0x8031EF4F    [31] ENABLE, [21:16] ADDR, [15:8] MASK,
                                               [7:0] DATA: DATA_FORMAT = 0x4F, mask 0xEF
0x04    INIT_ENTRY1      RW(s)   0x802D3F08    POWER_CTL = 0x08, mask 0x3F
0x08    INIT_ENTRY2      RW(s)   0x802C1FFF    BW_RATE = 0xFF, mask 0x1F
0x0C    INIT_ENTRY3      RW(s)   0x802EFF80    INT_ENABLE = 0x80, mask 0xFF
0x10    INIT_ENTRY4..7   RW(s)   0             unused entries (0x10, 0x14, 0x18, 0x1C)
0x20    POLL_PERIOD      RW(s)   15625         [23:0] cycles between polls
0x24    STATUS           RO/W1C  0             [2:0] STATE, [4] STALE, [5] STUCK,
                                               [6] FAILED, [7] SUSPECT (sticky, W1C),
                                               [10:8] ATTEMPTS
0x28    FORMAT           RO      0             [7:0] verified DATA_FORMAT
0x2C    SAMPLES          RO      0             DATA reads granted (wraps)
0x30    DROPS            RO      0             this sensor's frames dropped (wraps)
0x34    WATCHDOG_EVENTS  RO      0             stale events (wraps)
======  ===============  ======  ============  ===============================================

The reset masks are the bits each register implements in the ADXL345 register map (the
data sheet's register definitions: DATA_FORMAT bit 4, POWER_CTL bits 7:6 and BW_RATE bits
7:5 read zero). A part returns zero there, so BW_RATE written 0xFF reads back 0x1F and
passes the compare; the data values are the customer's table.

RW(s) registers are shadows: they read back what was written, and take effect at the
next apply. Counters are 32 bits wide and wrap. Bits above the field widths read zero. STATE encoding: 0 DISABLED, 1 INIT,
2 RUN, 3 POLL, 4 FAILED.

Apply: write 1 to APPLY. At the scheduler's ``apply_ack`` every shadow (ENABLE, MODE,
POLL_PERIOD, INIT_ENTRY) is copied to the active copy in one cycle. Sensors whose table
was written since the last apply, and sensors that became enabled, restart init from
entry 0 with a fresh attempt count; sensors that became disabled get no further
transfer. APPLY reads 0 and IRQ_STATUS.APPLY_DONE is set when it is done. A shadow write
while a sensor retries its init changes nothing in that retry.

``irq_o`` is high while any IRQ_STATUS bit is set together with its IRQ_ENABLE bit.

11. Faults
==========

==============================  ==============================  ===============================
fault                           detection                       action
==============================  ==============================  ===============================
no data-ready for               watchdog in RUN (section 6)     STALE sticky, IRQ, counted,
``watchdog_cycles``                                             init again, FIRST
INT high after a read           2H window after the response    first time: the sample is read
                                (section 6)                     again; after that re-read too:
                                                                STUCK sticky, IRQ, POLL until
                                                                INT low ``glitch_cycles``
init readback mismatch          compare under mask              table again; fourth failed
                                                                attempt: FAILED sticky, IRQ
all six bytes 0xFF              frame builder                   SUSPECT flag and sticky, IRQ
FIFO full                       stream FIFO                     newest frame dropped, counters,
                                                                DROP in next beat, IRQ
reset during a transfer         asynchronous                    nCS high, SDIO released at
                                                                once; init re-runs
==============================  ==============================  ===============================

Every fault is handled per sensor; the other sensors' streams are unaffected, except that
the FIFO is shared.

12. Latency and bus budget
==========================

==========================================  ============  ==================================
target (customer requirement)               limit         budget at the default config
==========================================  ============  ==================================
one sensor, INT pin rise to tvalid          760 cycles    10 qualify + about 3 grant + 684
                                                          + about 4 frame and FIFO: ~701
four sensors rising together, last tvalid   3,040 cycles  ~13 + 3 x 697 + 684 + 4: ~2,792
eight sensors together, all served          15,625        ~13 + 7 x 697 + 688: ~5,580
four sensors, 3200 Hz, 64 periods           no loss       bus load 4 x 697 / 15,625 = 18 %
==========================================  ============  ==================================

Within the bus budget of section 3.1 every data-ready in RUN is read before the part's next
sample: at the default and 3200 Hz, B is 3,702 cycles for four sensors and 6,490 for eight,
against the period's 15,625.

The single-sensor figure holds with the bus otherwise idle. The scheduler does not preempt
(section 9), so a data-ready that qualifies in the cycle of a MAINT grant or later waits for
that whole access: a one-byte init write or readback holds nCS low for H + 16 x 2H + H = 204
cycles and the bus for 217 from its grant (section 4.2). A read whose data-ready qualifies in
the grant's cycle is pending from the next one, the access's hand-off cycle, so the worst case
with maintenance in flight is the figure without it plus 217 - 1 = 216 cycles:

==============================================  ============  ==============================
case                                            limit         budget at the default config
==============================================  ============  ==============================
one sensor, INT rise just after another         976 cycles    ~701 + 216: ~917
sensor's one-byte MAINT access was granted      (760 + 216)
NUM_SENSORS = 8, four sensors rising together   3,040 cycles  ~2,792 + 216: ~3,008
just after a fifth sensor's MAINT access was
granted, last tvalid
==============================================  ============  ==============================

Measured by ``make test`` (the default configuration; the last row NUM_SENSORS = 8 through
the wrapper top ``tb_accel_seq_cfg``), counted from the cycle in which the INT rise reached
the pin, at a random phase inside that cycle, to the first cycle of tvalid with tready high;
``make test`` prints them at its end (test files in ``tests/accel_seq/``):

==============================================  ========  ======  ======================================
figure                                          measured  limit   test
==============================================  ========  ======  ======================================
one sensor, MAINT access in flight (worst of    916       976     ``test_top_latency_maint.py``,
13 rise times around the grant)                                   ``latency_maint``
one sensor, rise before that grant (the data    703       760     ``test_top_latency_maint.py``,
read goes first; worst of those rounds)                           ``latency_maint``
four of eight sensors, a fifth sensor's init    3,007     3,040   ``test_top_latency_maint.py``,
access in flight (worst of 13 rise times)                         ``latency_maint_eight``
==============================================  ========  ======  ======================================

In these tests REINIT through AXI4-Lite restarts the MAINT sensor's init table; each round
puts the rise a swept 4 to 16 cycles before the predicted nCS fall of the table's fourth
access, so that the early rises qualify before the grant (the data read goes first) and the
late ones just after it (the read waits for the access). The test fails unless the sweep has
rounds on both sides of the grant at adjacent offsets, and asserts every round against the
limits above, not against a measured value.

13. Unit interfaces
===================

All units take ``CFG``; struct-typed ports use the package types as type parameters.

``ivory_spi3w_engine``: ``clk_i``, ``rst_ni``; ``req_valid_i``, ``req_ready_o``,
``req_i`` (``spi_req_t``); ``rsp_valid_o``, ``rsp_o`` (``spi_rsp_t``); ``sclk_o``,
``ncs_o[N]``, ``sdio_o``, ``sdio_oe_o``, ``sdio_i`` (raw pin).

``ivory_timebase``: ``clk_i``, ``rst_ni``; ``time_o[31:0]``, ``stamp_o[31:0]``
(``time_o - SyncStages``).

``ivory_int_qualifier``: ``clk_i``, ``rst_ni``, ``int_i`` (raw pin), ``stamp_i``;
``qualify_o``, ``level_o``, ``timestamp_o[31:0]``, ``int_sync_o``.

``ivory_sensor_ctrl``: ``clk_i``, ``rst_ni``; ``cfg_i`` (``sensor_cfg_t``, active),
``restart_i``; ``qualify_i``, ``level_i``, ``timestamp_i``, ``int_sync_i``, ``time_i``;
``req_valid_o``, ``req_o`` (``sensor_req_t``), ``grant_i``, ``done_i``, ``rdata_i``;
``status_o`` (``sensor_status_t``), ``event_o`` (``sensor_event_t``, one-cycle pulses).
``grant_i`` is high only in a cycle in which ``req_valid_o`` is high; the request is taken
at that clock edge and ``req_valid_o`` falls in the next cycle. ``done_i`` pulses once per
grant, with ``rdata_i`` valid in that cycle.

``ivory_scheduler``: ``clk_i``, ``rst_ni``; ``sensor_req_valid_i[N]``,
``sensor_req_i[N]``, ``grant_o[N]`` (combinational from the requests and registered
state), ``done_o[N]``, ``rdata_o``; ``spi_req_valid_o``, ``spi_req_ready_i``,
``spi_req_o``, ``spi_rsp_valid_i``, ``spi_rsp_i``; ``frame_valid_o``, ``frame_o``
(``frame_req_t``); ``apply_req_i``, ``apply_ack_o``.

``ivory_frame_builder``: ``clk_i``, ``rst_ni``; ``frame_valid_i``, ``frame_i``;
``beat_valid_o``, ``beat_o`` (``sample_beat_t``, registered, DROP clear);
``suspect_o``, ``suspect_sensor_o``.

``ivory_stream_fifo``: ``clk_i``, ``rst_ni``; ``push_valid_i``, ``push_beat_i``;
``m_axis_tdata_o``, ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tlast_o``;
``drop_o``, ``drop_sensor_o``, ``level_o[5:0]``.

``ivory_csr``: ``clk_i``, ``rst_ni``; ``axil_req_i`` (``axil_req_t``), ``axil_rsp_o``
(``axil_rsp_t``); ``sensor_cfg_o[N]``, ``restart_o[N]``; ``apply_req_o``,
``apply_ack_i``; ``sensor_status_i[N]``, ``sensor_event_i[N]``; ``suspect_i``,
``suspect_sensor_i``, ``drop_i``, ``drop_sensor_i``, ``fifo_level_i``, ``time_i``;
``irq_o``. ``sensor_cfg_o`` and ``restart_o`` change in the cycle after ``apply_ack_i``.

Wrappers in ``rtl/common``: ``ivory_sync_cell`` (``STAGES``, ``RESET_VALUE``; ``d_i``,
``q_o``), ``ivory_reset_sync`` (``rst_ni``, ``test_mode_i``, ``rst_no``),
``ivory_ram_1r1w`` (``WIDTH``, ``DEPTH``; ``rst_ni`` for its checks only; write port
``wr_en_i``, ``wr_addr_i``,
``wr_data_i``; read port ``rd_en_i``, ``rd_addr_i``, ``rd_data_o`` one cycle later).

14. Verification
================

cocotb 2.1 on Verilator with assertions on, from a random initial state, fixed seeds
with readable names. A Python transaction model written from this specification gives
every expected beat; a plant model per sensor holds a 64-byte register file, decodes the
command on rising SCLK, auto-increments under MB, drives read data t_SDO after falling
edges, stays off SDIO until DATA_FORMAT.SPI is set, raises INT at its data rate and drops
it once the burst read finishes. A bus monitor checks the timing table of section 4.2,
contention on SDIO and one nCS low. sigrok-cli's SPI decoder decodes a trace of the
write transfers and the decoded bytes are compared with the model's.

Test plan (cover points). The cover properties sit in two checkers under
``tests/accel_seq/cover/``, bound into the design in coverage builds only:
``ivory_accel_seq_cover`` in every ``ivory_accel_seq`` (sensor states, events, stream,
bus and register port as the top level sees them) and ``ivory_spi3w_engine_cover`` in the
bit engine (its ports). Sensor rows count every sensor of the build together.

=============================================  ===========================  ===========================================
point                                          cover property               hit in (tests/accel_seq/)
=============================================  ===========================  ===========================================
reads and writes of 1..6 bytes, every index    --                           test_spi3w_engine.py
reset between command byte and turnaround      reset_before_turnaround_c    test_spi3w_engine.py, test_top_faults.py
init writes decoded by sigrok-cli              --                           test_spi3w_engine.py, test_top_streaming.py
qualify: pulses 1..7 never, 8+ always          --                           test_int_qualifier.py, test_top_streaming.py
two INTs qualifying in the same cycle          two_ints_same_cycle_c        test_top_streaming.py, test_top_polling.py
7-cycle INT glitch as a burst ends             glitch_at_burst_end_c        test_top_streaming.py, test_top_faults.py
shadow INIT_ENTRY write during an init retry   shadow_write_in_retry_c      test_top_faults.py, test_top_registers.py
INT already high when a sensor leaves INIT     --                           test_top_streaming.py
round-robin fairness, DATA before MAINT        --                           test_scheduler.py
DISABLED to INIT (enable)                      disabled_to_init_c           test_top_registers.py, test_top_state_edges.py
INIT to RUN (table verified)                   init_to_run_c                every top-level test
INIT to POLL (table verified, MODE set)        init_to_poll_c               test_top_state_edges.py
INIT to INIT (readback mismatch, retry)        init_retry_c                 test_top_faults.py, test_top_state_edges.py
INIT to FAILED (fourth failed attempt)         init_to_failed_c             test_top_faults.py, test_top_state_edges.py
INIT to DISABLED (enable off)                  init_to_disabled_c           test_top_state_edges.py
RUN to POLL (stuck INT)                        run_to_poll_stuck_c          test_top_faults.py
RUN to POLL (MODE set)                         run_to_poll_forced_c         test_top_polling.py, test_top_state_edges.py
RUN to INIT (watchdog)                         run_to_init_watchdog_c       test_top_faults.py
RUN to INIT (REINIT, apply)                    run_to_init_restart_c        test_top_registers.py, test_top_faults.py
RUN to DISABLED (enable off)                   run_to_disabled_c            test_top_registers.py
POLL to RUN (INT low glitch_cycles)            poll_to_run_c                test_top_faults.py
POLL to INIT (REINIT)                          poll_to_init_c               test_top_state_edges.py
POLL to INIT (watchdog, poll read held)         --                           test_sensor_ctrl_poll_stale.py (unit)
POLL to DISABLED (enable off)                  poll_to_disabled_c           test_top_state_edges.py
FAILED to INIT (REINIT)                        failed_to_init_c             test_top_faults.py
FAILED to DISABLED (enable off)                failed_to_disabled_c         test_top_state_edges.py
stale sensor, and its next beat                stale_c, stale_recovered_c   test_top_faults.py
stuck INT, and back to RUN                     stuck_c, stuck_recovered_c   test_top_faults.py
a sample lands during its own read: re-read,   sample_in_own_read_c,        test_top_reread.py, test_top_faults.py
then INT low in RUN                            sample_in_own_read_run_c
init readback failure (FAILED), beat after     init_failed_c,               test_top_faults.py, test_top_state_edges.py
REINIT; retries, then RUN                      init_failed_recovered_c,
                                               init_retry_recovered_c
all six bytes 0xFF (SUSPECT), then a clean     suspect_c,                   test_top_faults.py, test_top_streaming.py
beat                                           suspect_recovered_c
FIFO full with a drop; DROP on the next beat   fifo_full_drop_c,            test_top_streaming.py (the FIFO unit test
                                               drop_flag_delivered_c        checks the rule without the checker)
APPLY while a transfer is on the bus           apply_during_transfer_c      test_top_registers.py, test_top_state_edges.py
tready held low for ten 3200 Hz periods        tready_held_low_c            test_top_streaming.py
NUM_SENSORS = 1, 4 and 8 (one per build)       num_sensors_1_c, _4_c, _8_c  test_top_streaming.py (wrapper tops)
four sensors, 3200 Hz, 64 periods, no loss     --                           test_top_streaming.py
latency: one sensor, four and eight together   --                           test_top_streaming.py
bus budget edge: eight reads pending at once,  --                           test_top_bus_budget.py,
re-read behind seven reads and aged MAINT                                   test_scheduler_budget.py (unit)
=============================================  ===========================  ===========================================

``make coverage`` runs the whole suite (``tests/accel_seq``) built with Verilator's line and
user coverage, merges the runs' coverage files with ``verilator_coverage`` and prints, per
RTL file and in total, the line figure and the branch figure (every if/else arm, ``?:`` arm
and case item), then every cover property of the checkers and of the RTL (except those
under ```ifdef FORMAL``, which only the proofs build) with its hit count. It fails below 90 % lines or 90 % branches in any file or in total, on a cover
property never hit or never built, and on a run without a coverage file. Code inside
```ifndef SYNTHESIS`` is not counted; every other exclusion is a line with its reason in
``tests/accel_seq/cover/exclusions.txt``. Code in generate branches that no tested
configuration builds has no coverage points at all and so does not show in the figures.

Measured by ``make coverage`` in ``make ci`` (``.ci/run``) on a clean clone, 77 tests and 71
simulation runs merged (the README names the revision and gives the run times):

=====================================  ===============  ===============
unit                                   lines            branches
=====================================  ===============  ===============
``ivory_csr``                          279/279 100.0 %  110/110 100.0 %
``ivory_frame_builder``                26/26 100.0 %    4/4 100.0 %
``ivory_int_qualifier``                23/23 100.0 %    8/8 100.0 %
``ivory_scheduler``                    75/75 100.0 %    20/20 100.0 %
``ivory_sensor_ctrl``                  270/276 97.8 %   70/71 98.6 %
``ivory_spi3w_engine``                 87/94 92.6 %     34/35 97.1 %
``ivory_stream_fifo``                  85/85 100.0 %    22/22 100.0 %
``ivory_timebase``                     7/7 100.0 %      2/2 100.0 %
``ivory_ram_1r1w`` (common)            6/6 100.0 %      4/4 100.0 %
``ivory_reset_sync`` (common)          1/1 100.0 %      2/2 100.0 %
``ivory_sync_cell`` (common)           7/7 100.0 %      2/2 100.0 %
total                                  866/879 98.5 %   278/280 99.3 %
=====================================  ===============  ===============

The package and ``ivory_accel_seq`` (wiring only) have no points. Every cover property was
hit: the 38 of the checkers (test plan above) and the 77 of the RTL's assertion sections
(the controller's and the register block's I2C-only checks are left out, exclusions.txt).
Not hit, and counted: the engine's default state arm (seven lines, one case item), which
only an upset state register reaches; the controller's POLL_PERIOD = 0 arm (``?:``), which
no test writes; and the controller's restarts after an I2C response error in RUN and POLL
(four lines) with the SPI build's ``done_error`` function (two lines), which no SPI build
runs (parameter ``I2C`` is 0 in all of them).

14.1 Formal properties
----------------------

``make formal`` runs every ``tests/*/formal/*.sby`` with SymbiYosys (``read_slang``,
prove mode) and fails unless each proof ends in PASS; a bounded (BMC-only), undecided or
timed-out run fails. The harness tops ``tests/accel_seq/formal/formal_*.sv`` instantiate
one unit and hold its input assumptions. The properties sit in the unit's assertion
section on a port-level monitor (outputs one cycle back, counts of requests, responses,
pushes and pops, SCLK edges, nCS-high cycles). Under ``FORMAL`` each is written as one
clocked expression (label ``*_f``); the same property is concurrent SVA (label ``*_a``)
in every Verilator run of the unit. The ``inv_*_f`` assertions are strengthening
invariants on the unit's internal state that make the properties inductive at a small
depth; they are proved with the rest, not assumed.

Engine harness: the default configuration (4 sensors, SCLK_DIV 12); reset in the first
cycle and free after it; every input free, except that an accepted request names a
sensor below NUM_SENSORS and 1..6 bytes. FIFO harness: default depth 16; reset in the
first cycle and free after it; pushes, beats and tready free, except that a pushed beat
has its reserved fields and flag bits 7:5 zero and DROP clear, as the frame builder makes
it.

=================  ==========================================================  ====================  ==============
unit               property                                                    how proved            configuration
=================  ==========================================================  ====================  ==============
spi3w_engine       at most one nCS low                                         k-induction, depth 4  default
spi3w_engine       SCLK changes only with an nCS low in that cycle and the     k-induction, depth 4  default
                   one before
spi3w_engine       SDIO enable low from the cycle after the 8th rising SCLK    k-induction, depth 4  default
                   edge of a read until nCS rises
spi3w_engine       at least 2H cycles with every nCS high before an nCS        k-induction, depth 4  default
                   falls, also the first after reset
spi3w_engine       accepted requests minus responses is 0 or 1                 k-induction, depth 4  default
spi3w_engine       a response only with a request outstanding, with that       k-induction, depth 4  default
                   request's sensor index and read flag
spi3w_engine       the response at most 685 cycles after the accepting edge    k-induction, depth 4  default
                   (H + 56 x 2H + H of nCS low, then nCS rises)
sync_cell          q_o is d_i of two edges back (the SDIO synchronizer)        k-induction, depth 4  default
stream_fifo        level_o never above FIFO_DEPTH                              k-induction, depth 4  depth 16
stream_fifo        level_o is the accepted pushes less the pops (modulo 64)    k-induction, depth 4  depth 16
stream_fifo        tvalid high exactly when level_o is not zero                k-induction, depth 4  depth 16
stream_fifo        tvalid never falls and tdata never changes while tvalid     k-induction, depth 4  depth 16
                   is high and tready low
stream_fifo        two tokens (push numbers chosen by ``anyconst``): the pop   k-induction, depth 4  depth 16
                   of a token's number takes that token's beat, unchanged: in
                   order, none lost, repeated or overwritten
stream_fifo        the pop of a token's number has DROP set exactly when a     k-induction, depth 4  depth 16
                   push was refused between the previous accepted push and
                   the token's
ram_1r1w           write and read addresses below DEPTH (inside the FIFO)      k-induction, depth 4  depth 16
stream_fifo        every FIFO row above, a second proof                        k-induction, depth 4  depth 2
=================  ==========================================================  ====================  ==============

The depth-2 proof covers the smallest FIFO, whose two beats both sit in the output
register pair and whose RAM is never written. The engine's properties need an induction
depth of at least 3 (the SDIO synchronizer's history), the FIFO's at least 2; every proof
runs at depth 4.

In simulation the two token numbers are drawn from the run's seed and repeat every 64
pushes, so a run checks a sample of the beats this way; the FIFO unit tests compare every
beat with the model.

14.2 Formal properties: control units
-------------------------------------

SymbiYosys proves these in prove mode (``tests/accel_seq/formal``: one formal top
``formal_<unit>.sv`` holding the input assumptions, one ``<unit>.sby``). Each property is on
the unit's ports, with small monitor logic that counts what the ports show (grants,
hand-overs, responses, AXI4-Lite handshakes, failed init readbacks); it is written twice in
the unit's assertion section: as a one-expression immediate assertion under ``ifdef FORMAL``
for the proof, and as concurrent SVA that every Verilator run of the unit checks. Each
implication's antecedent has a ``cover property``. "pdr" is ``abc pdr`` (an unbounded proof,
no depth); "k-induction" is ``smtbmc bitwuzla`` with the depth given.

.. list-table::
   :header-rows: 1
   :widths: 14 50 20 16

   * - unit
     - property
     - how proved
     - configuration
   * - scheduler
     - At most one grant per cycle, only to a sensor with a valid request. No grant while a
       granted transfer has no response yet (grants minus responses at the ports), while the
       engine is not ready or a request is being handed over, in the ``apply_ack`` cycle or
       the cycle after it. No MAINT grant while any DATA request is valid unless a MAINT
       request has waited the aging time (15,625 cycles of a valid MAINT request since the
       last MAINT grant, counted at the ports), and then the next grant is MAINT. Round-robin
       bound: a valid DATA request sees at most N-1 DATA grants to other sensors before its
       own.
       ``apply_ack_o`` only with ``apply_req_i``, the engine ready, no hand-over and nothing in
       flight. The cycle after a grant the engine request is valid with the granted sensor and
       command, handed over once. ``done_o`` goes one-hot to the owner in the cycle after the
       response, with its bytes; ``frame_valid_o`` exactly for finished DATA reads, with the
       metadata captured at the grant.
     - k-induction, depth 4, with strengthening invariants that tie the monitor (transfer in
       flight, captured request, apply hold, MAINT age, round-robin distance) to the design's
       registers. Inputs free except the engine: not ready from the accepting edge to its
       response, one response per accepted request, naming its sensor and direction
       (section 4.4).
     - default (N = 4)
   * - sensor controller
     - No request in DISABLED or FAILED. FAILED exactly when four readback responses (the
       first attempt and ``InitRetries`` retries) differed under the entry's mask since INIT
       last started (restart, disable or stale event): never fewer, never more; ATTEMPTS in
       STATUS equals that count; the failed event only in the first FAILED cycle. Init writes
       and readbacks follow the active table in order. At most one request outstanding: no
       request while a granted transfer waits for its done, and none in the cycle after a
       grant. Class and command hold until the grant unless a restart, a disable or the stale
       event replaces the request. The state code is one of the five states.
     - k-induction, depth 4, with strengthening invariants that tie the init walk's internal
       state (entry, phase, captured entry, attempt count) to the monitor. Inputs free except:
       a grant only while the request is valid, one done per grant, and the init table
       changing only with a restart or while disabled (what the register block does).
     - default (WATCHDOG_CYCLES 31,250; POLL_PERIOD free)
   * - register block
     - At most one write and one read open. BVALID exactly while an accepted AW and an
       accepted W wait for their B, in either order: one B per accepted write and none
       without both; RVALID exactly while an accepted read waits: one R per read. B and R hold
       with stable fields until taken. BRESP and RRESP are SLVERR exactly for the addresses
       section 10 leaves unmapped (a decoder of the map written from that section), and
       unmapped reads return zero. A restart comes only the cycle after an apply or with the
       B of a REINIT write; the active configuration changes only the cycle after
       ``apply_ack``.
     - pdr. A free AXI4-Lite master (no protocol assumption), free status and events;
       ``apply_ack`` only while ``apply_req_o`` is high (section 9).
     - default (N = 4)

``make formal`` also fails a proof whose prepared model holds no assertion, and prints the
number each proof checked. Measured by ``make formal`` (8 jobs) in ``make ci``: eight proofs
(the six above, and ``formal_csr_i2c`` and ``formal_sensor_ctrl_i2c``, the register block's
I2C map and the controller's I2C build, specified with the I2C accelerometer sequencer), all
PASS in prove mode; the longest are ``formal_csr`` (pdr, 15 assertions) and
``formal_stream_fifo`` (k-induction depth 4, 19 assertions). The controller's proofs check
37 assertions each, the stuck window and re-read rule among them.

14.3 Mutation testing
---------------------

``make mutants`` plants 30 one-line faults, each in its own copy of ``rtl/`` under
``build/mutants/``, and runs for each the one test named for it in
``tests/accel_seq/mutants/mutants.tsv``. The lines were drawn once with ``shuf`` (seed
name ``ivory-mutants-draw``) from the functional lines of ``rtl/accel_seq`` (package left
out) and ``rtl/common``: statements, conditions, case labels and loop headers, not
declarations, instance connections, elaboration checks or code inside ``ifndef SYNTHESIS``;
the first 15 control lines (state machines, handshakes, deciding counters, conditions) and
the first 15 data-path lines of the stream became the rows. The table's header holds the
command that repeats the draw. Each fault is a realistic slip (wrong signal, inverted
condition, operator, constant, missing statement) that still builds. One drawn fault, a
controller watchdog that also counts between polls, passed every existing test;
``test_poll_watchdog.py`` was written from section 6 (in POLL the watchdog guards only a
poll read) with a POLL_PERIOD just over ``watchdog_cycles``, and kills it.

A fault is killed when its test fails by a failed check, an assertion or the bench's cycle
watchdog; a build error or a wall-clock time-out is no kill, and every test used must pass on
the unmutated design first. A row marked equivalent is not simulated: eqy proves the
mutated unit equivalent to the unmutated one (default configuration, the synthesis view
without the assertion sections, the whole unit as one partition proved by SAT), and the row
fails unless the proof passes. The target fails on any row that is neither killed, proved
equivalent nor waived (at most two, each with its reason in the table).

Measured by ``make mutants`` (8 jobs) in ``make ci`` on a clean clone: 29 of 30 killed by
their tests; one, a default of the POLL_PERIOD read-modify-write that every POLL_PERIOD write
overwrites, proved equivalent by eqy; none waived. The rows find their lines by text; the
controller's rows still plant the same faults after the re-read rule moved their lines. As a
check that the eqy set-up can fail, the same proof run outside ``make mutants`` on the counter
fault of row m13 ends in FAIL within a minute.

14.4 Run times
--------------

``make ci``, the command ``.ci/run`` runs, takes lint and elaboration first and then the four
long targets two at a time (``make -j2``): ``make test`` beside ``make coverage``, then
``make formal`` and ``make mutants`` as a slot frees. Each target keeps its own parallelism
(pytest's eight workers, eight proofs, eight mutants), so two running together share the
cores; the pairing fills the cores that one target leaves idle at its end, when only its
longest simulations still run (the eight-sensor bus-budget tests and the I2C streaming and
error files). Verilator's C++ compiles go through ccache where it is installed: every build
compiles the same runtime library, and several test files build the same design. The
README gives the figures of the last clean-clone run.

15. Known issues
================

See the known-issues list in the README; it is the one list kept for the block.
