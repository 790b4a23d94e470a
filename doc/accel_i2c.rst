==========================================================
ivory-accel: I2C accelerometer sequencer
==========================================================

:Block: ``ivory_accel_i2c_seq``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns)
:Reset: ``rst_ni``, active low, asynchronous assert, synchronous release
:Target: IHP SG13G2

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The SPI sequencer ``ivory_accel_seq`` (specification "ivory-accel: 3-wire SPI accelerometer
sequencer") on one I2C bus. Up to eight ADXL345-class sensors share SCL and SDA; each has
its own INT (data-ready) line and a 7-bit device address held per sensor slot. After reset
the block writes each enabled sensor's init table (slots 0 and 1 start enabled, section 6)
and reads every value back, then reads six bytes from DATAX0 (0x32) in one auto-incrementing
burst on every qualified data-ready, and streams one time-stamped 128-bit AXI4-Stream beat
per sample, bit-identical to the SPI sequencer's. An AXI4-Lite slave holds shadow copies of
the configuration, applied only between transfers, and reports status, counters and an
interrupt.

The units are the SPI sequencer's, generalised where I2C needs more (section 11). New
are the I2C bit engine ``ivory_i2c_engine`` and the top.

::

   int_i[s] ─► int_qualifier[s] ──qualify, level, stamp──► sensor_ctrl[s] ──req──► scheduler ──req──► i2c_engine ──► i2c_scl_oe_o
                    ▲                                       ▲  │   ▲ ◄──grant, done, err──┘  │  ▲ ◄──rsp─────┘ │ ──► i2c_sda_oe_o
   timebase ────────┴── stamp, time ────────────────────────┘  │   │                         │  │              │ ◄── i2c_scl_i
      │                                                        │   │          frame_req      │  └ apply_ack    │ ◄── i2c_sda_i
      └─► timebase_o                   status, events ◄────────┘   │ cfg, restart, address   ▼                 │ bus clear,
                                                                   │                  frame_builder ─► stream_fifo ─► m_axis_*
   s_axil_* ◄──► csr (shadow ─apply─► active) ─────────────────────┘                       │ suspect       │ drop   │ levels
                     ▲ ◄───────────────────────────────────────────────────────────────────┴───────────────┴────────┘
                     └─► irq_o

One instance runs one bus. An integrator who needs more buses instantiates more blocks and
aligns their streams downstream.

2. Ports
========

The SPI sequencer's ports (the SPI sequencer's specification, section 2) with the four SPI
pins replaced by the four I2C pins:

============================  ======  ==========  ==============================================
port                          dir     width       meaning
============================  ======  ==========  ==============================================
``clk_i``                     in      1           50 MHz clock
``rst_ni``                    in      1           asynchronous reset, active low
``test_mode_i``               in      1           bypasses the reset synchronizer (scan)
``s_axil_*``                  --      --          AXI4-Lite slave, as the SPI sequencer's
``m_axis_tdata``              out     128         sample beat, section 9
``m_axis_tvalid``             out     1
``m_axis_tready``             in      1
``m_axis_tlast``              out     1           always 1
``i2c_scl_oe_o``              out     1           high: pull SCL low (open drain)
``i2c_scl_i``                 in      1           SCL pin value, asynchronous
``i2c_sda_oe_o``              out     1           high: pull SDA low (open drain)
``i2c_sda_i``                 in      1           SDA pin value, asynchronous
``int_i``                     in      N           data-ready per sensor, asynchronous
``irq_o``                     out     1           interrupt, active high, level
``timebase_o``                out     32          free-running time base for companion blocks
============================  ======  ==========  ==============================================

N is ``CFG.num_sensors``. The pads and the pull-up resistors are outside the block; a pad
pulls its line low while its ``*_oe_o`` is high and leaves it to the pull-up otherwise.
Both outputs come straight from flops; both inputs pass through ``ivory_sync_cell``.
There is no combinational path from an input pin to an output pin.

3. Configuration
================

One packed struct, ``ivory_accel_i2c_pkg::i2c_cfg_t``, passed to every I2C unit as
parameter ``CFG``. Out-of-range values stop elaboration.

=====================  ========  ======================  =======================================
field                  default   legal range             meaning
=====================  ========  ======================  =======================================
``num_sensors``        2         1 .. 8                  sensor slots on the bus
``scl_low_cycles``     80        80 .. 115               L: SCL low phase (1.6 us)
``scl_high_cycles``    45        >= 45                   Hc: SCL high phase, counted from SCL
                                                         seen high (0.9 us)
(both)                           L + Hc >= 125           SCL period at least 2.5 us (400 kHz)
``glitch_cycles``      8         1 .. 255                high samples that qualify INT (160 ns)
``watchdog_cycles``    125,000   >= 1                    two 800 Hz periods without data-ready
``fifo_depth``         16        2 .. 32                 sample FIFO entries
``stretch_limit``      50,000    >= 16                   cycles SCL may stay low after the master
                                                         released it (1 ms) before the bus is
                                                         declared stuck
=====================  ========  ======================  =======================================

The limits keep every figure of the I2C-bus specification's Fast-mode table with margin
for the line transitions (section 4.6 has the margins):

==============  ======================================================================
limit           why
==============  ======================================================================
L >= 80         t_LOW 1.3 us (65 cycles) counted between the master's own SCL edges,
                with 300 ns (15 cycles) for its own SCL fall, the Fast-mode maximum
L <= 115        t_VD;DAT 0.9 us: SDA changes Q + 2 = floor(L / 4) + 2 cycles after
                SCL falls, plus a 300 ns transition: at most 30 cycles + 300 ns
Hc >= 45        t_HD;STA 0.6 us with a 300 ns SDA fall (START and Sr); t_HIGH,
                t_SU;STA, t_SU;STO 0.6 us counted from SCL seen high
L + Hc >= 125   f_SCL 400 kHz
==============  ======================================================================

A configuration outside them stops elaboration (``$error`` in ``ivory_i2c_engine``); the
engine's review tests lint the test top with values just outside each range and with the
range ends (``tests/accel_i2c/test_i2c_engine_review.py``).

The sensor count, the SCL setting and the parts' data rate must also keep the bus budget of
section 10 (at 800 Hz and the default SCL, three sensors with lines at the pad, two with a
300 ns rise); the block cannot check it, since the rate is the init
table's.
A large ``scl_high_cycles`` lengthens every transfer: the budget also needs an init readback
shorter than the scheduler's 15,625-cycle MAINT aging.

Named constants in the package: ``SyncStages`` = 2 (from the SPI package), ``I2cAddrW`` = 7,
``MaxAckBytes`` = 8, ``PollPeriodDefaultI2c`` = 62,500 cycles (800 Hz),
``StuckWindowCycles`` = 50 (section 8). The reused SPI units take the SPI configuration
struct; the I2C top derives one from ``CFG`` (section 11).

4. The I2C bus and the bit engine
=================================

4.1 Transfers
-------------

Single master, 7-bit addressing, MSB first. The register byte carries the 6-bit register
address with its two upper bits zero. A = ACK from the target (SDA low in the ninth clock),
N = NACK (SDA high), Am = ACK from the master, Nm = NACK from the master.

::

   register write (1..6 data bytes):
     S | dev[6:0] 0 | A | 0 0 reg[5:0] | A | data0 | A | ... | data(n-1) | A | P

   burst read (1..6 data bytes):
     S | dev[6:0] 0 | A | 0 0 reg[5:0] | A | Sr | dev[6:0] 1 | A | byte0 | Am | ... | byte(n-1) | Nm | P

The ADXL345 increments the register address after each byte of a multi-byte access
(ADXL345 data sheet, I2C section; there is no MB bit on I2C), so six bytes from 0x32 are
DATAX0, DATAX1, DATAY0, DATAY1, DATAZ0, DATAZ1. The init table uses one-byte writes and
one-byte reads; a sample is a six-byte read.

A NACK where the target must ACK ends the transfer at once with a STOP: on the device
address (either direction) it is an address NACK, on the register byte or a write data
byte a data NACK.

4.2 One bit
-----------

L = ``scl_low_cycles`` (80), Hc = ``scl_high_cycles`` (45), Q = floor(L / 4) (20),
S = floor(Hc / 2) (22). Every symbol on the wire, START and STOP excepted, is one SCL
clock:

::

   edge:       f  f+2      f+Q+2                    f+L          f+L+2                 f+L+2+Hc
               |   |         |                        |             |                      |
   SCL (wire) ‾\__________________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___
   SCL seen    ‾‾‾\____________________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   SDA (mast.) ============X================================================================X==
                   ^ Q cycles ^ master changes SDA         ^ released ^ high phase counted    ^ next
                   counted      (22 after f)                  SCL       from here, sample at  bit
                   from here                                            high cycle S+1

- **Low phase**: the master pulls SCL low at edge f and releases it at edge f + L (the
  master's own count: nobody else can hold SCL high).
- **Data change**: counted from the first cycle in which the synchronized SCL reads low,
  as the high phase is counted from SCL seen high: the master changes ``sda_oe`` at the
  end of the Q-th cycle of the synchronizer output low, edge f + Q + 2 (f + 22) with a
  line that follows the pad, and at no other edge of a clock (START, Sr and STOP
  excepted, section 4.3). So the SDA hold after SCL falls covers the fall itself: SDA moves
  at least Q + 1 cycles after the SCL pin crossed the input threshold, whatever the fall
  time. Should SCL not read low by edge f + floor(L / 2) (a line far slower than the
  Fast-mode 300 ns), SDA changes at that edge. For a bit the target sends and for the
  target's ACK slot the master releases SDA there; in its own ACK slot of a read it pulls
  SDA low there (ACK) or releases it (NACK after the last byte).
- **High phase**: counted from the first cycle in which the synchronized SCL reads high.
  A target that holds SCL low (clock stretching) lengthens the low phase on the wire; the
  rise time of the line is absorbed the same way. The high phase lasts Hc cycles of the
  synchronizer output; the master pulls SCL low again at their end. With a line that
  follows the pad within the cycle, SCL reads high at the synchronizer output two cycles
  after the release, so SCL is high on the wire for Hc + 2 = 47 cycles.
- **Sampling**: the master takes the synchronized SDA in high-phase cycle S + 1 (23 of 45),
  the middle of the high phase; it shows the pin as it was ``SyncStages`` cycles earlier,
  well inside the high phase.

"A line that follows the pad within the cycle" means: ``scl_i`` and ``sda_i`` show the
wired AND of the master's and the targets' drivers before the next rising edge of
``clk_i`` after a change. With no stretching and such lines, one SCL period is
P = L + Hc + ``SyncStages`` = 127 cycles (2.54 us, 393.7 kHz). Every count below assumes that.

4.3 START, repeated START, STOP
-------------------------------

::

   START (bus free, both lines high, request accepted at edge a):
   edge:        a                      a+Hc
   SDA  ‾‾‾‾‾‾‾‾\_________________________________ ...
   SCL  ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\__________ ...   first bit's low phase
        t_HD;STA = Hc (45) cycles

   repeated START (after the register byte's ACK; a clock whose high phase ends in Sr):
   edge:    f   f+Q+2            f+L   f+L+2          f+L+2+Hc        f+L+2+2Hc
   SCL  ‾‾‾\_____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____ ...
   SDA  ====X (released) ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_________________________ ...
                                     t_SU;STA = Hc+2  t_HD;STA = Hc
                                     (47) cycles      (45) cycles

   STOP (after the last ACK or NACK; a clock whose high phase ends in P):
   edge:    f   f+Q+2            f+L   f+L+2          f+L+2+Hc = s
   SCL  ‾‾‾\_____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   SDA  ====X______________________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
                                     t_SU;STO = Hc+2   response at edge s, then t_BUF
                                     (47) cycles

The master changes SDA while SCL is high only at these three conditions, at the START and
STOP that end a bus clear, and when it abandons a stuck bus (section 4.5).

4.4 Transfer lengths
--------------------

From the accepting edge (SDA falls for START) to the STOP's SDA release, which is the
edge of the response:

=======================================  ===================================  ==============
transfer                                 symbols                              cycles
=======================================  ===================================  ==============
register write, n data bytes             S + (19 + 9n) P                      Hc + (19+9n) P
one-byte write (init entry)              S, 27 clocks, P                      3,601
burst read, n data bytes                 S + 18 P + Sr + 9 P + 9n P + P       2 Hc + (29+9n) P
one-byte read (init readback)            S, 18 clocks, Sr, 18 clocks, P       4,916
six-byte read (sample)                   S, 18 clocks, Sr, 63 clocks, P       10,631
=======================================  ===================================  ==============

Sr counts as P + Hc (one clock and its START hold), STOP as P, START as Hc. A six-byte
read is 83 SCL periods plus two START holds. Clock stretching adds its length.

4.5 Bus free, line check, bus clear and time-outs
-------------------------------------------------

**t_BUF.** After a STOP (and after reset) the engine accepts no request until both
synchronized lines have read high for L consecutive cycles. With a line that follows the
pad, the earliest accepting edge is L + 3 = 83 cycles after the STOP's edge s (1.66 us).
If the lines do not come free within 2L cycles, the engine takes requests anyway and the
line check below deals with the bus.

**Line check.** A request accepted while the bus is free starts at once (START at the
accepting edge). Otherwise the engine checks the lines before it starts:

===============================================  ===========================================
synchronized lines                               action
===============================================  ===========================================
both high for L cycles (bus free)                START
SCL high, SDA low for L consecutive cycles       bus clear (once per request), then check
                                                 again; if SDA is still held low after it:
                                                 response BUS_STUCK
anything else (SCL held low, lines moving)       wait; bus still not free ``stretch_limit``
                                                 cycles after the check began (or after the
                                                 bus clear's STOP): response BUS_STUCK, no
                                                 transfer
===============================================  ===========================================

**Bus clear.** For a target left driving SDA low (a reset that cut its read, say). The
I2C-bus specification (section Bus clear) has the master send nine SCL clocks when SDA is
stuck low, within which the device holding it lets go. The engine sends up to nine clocks
with SDA released, each with the timing of section 4.2, and looks at the SDA sample of
each. In the high phase where SDA first reads high it ends the clear at once, with SCL
still high: a START at the end of the high phase (t_SU;STA = Hc + 2 cycles), held Hc
cycles, then a STOP. No further SCL fall comes: a target that was sending would drive its
next bit at that fall (a 0 holds SDA low again and blocks a STOP), and a receiver would
take the clocks for a data byte. The START ends whatever transfer a target was in, the
STOP leaves every target idle; the bus-free wait and the line check of the request
follow. If SDA is still low after the ninth clock, no START or STOP is possible: the
engine releases both lines and answers BUS_STUCK.

::

   bus clear, SDA first reads high in clock k (1 <= k <= 9):
   edge:   f       f+L  f+L+2        f+L+2+Hc           f+L+2+2Hc
   SCL  ‾‾\________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ...
   SDA  __________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ...
        target lets go   sampled     START (Hc + 2     STOP (Hc         line check,
        in clock k       high        after SCL rose)   after START)     t_BUF, request

A target cut while sending has at most nine bit slots left (its remaining bits and the
master's ACK slot, where it releases SDA), so nine clocks free any ADXL345-class target.
``bus_clear_o`` pulses once when a bus clear starts (the bus-clear counter and IRQ).
After reset the first request runs the check, so a target left driving SDA is freed
before the first transfer.

**Clock stretching and STRETCH_LIMIT.** After each SCL release the engine waits for SCL to
read high. If it stays low for ``stretch_limit`` cycles (1 ms), the transfer ends at once:
the master releases SDA (SCL is already released), answers BUS_STUCK with the bytes read
so far, and goes to the bus-free wait. No STOP is sent on a stuck bus.

4.6 Timing table
----------------

Limits: I2C-bus specification, Fast-mode table and its notes, and the ADXL345 data sheet,
I2C timing table and its notes (the same figures). "Default" is the default configuration
with a line that follows the pad within the cycle. "Worst case" counts the transitions
listed under the table and gives the figure at the range end of section 3 where it is
smallest. The synchronizer adds 2 cycles (40 ns) to every seen edge, 3 (60 ns) for an
asynchronous edge in the worst case. The figures are computed from the cycle counts; the
bus monitor of the engine tests measures every one of them on the pins (``make test
TEST=i2c_engine``, lines that follow the pad and 300 ns rise times).

.. list-table::
   :header-rows: 1
   :widths: 14 11 19 8 42

   * - figure
     - limit
     - cycles
     - default (ns)
     - worst case (ns)
   * - f_SCL
     - <= 400 kHz
     - P = L + Hc + 2 = 127
     - 127 cycles
     - 393.7 kHz at L + Hc = 125; stretching and rise time only lower it
   * - t_LOW
     - >= 1.3 us
     - L = 80
     - 1,600
     - 1,300 at L = 80 with a 300 ns SCL fall of the master's own pull-down
   * - t_HIGH
     - >= 0.6 us
     - Hc + 2 = 47
     - 940
     - 920 at Hc = 45: Hc + 1 cycles after SCL crossed the input threshold
   * - t_HD;STA
     - >= 0.6 us
     - Hc = 45
     - 900
     - 600 at Hc = 45 with a 300 ns SDA fall (START, Sr)
   * - t_SU;STA
     - >= 0.6 us
     - Hc + 2 = 47
     - 940
     - 920 at Hc = 45, as t_HIGH (Sr and the bus clear's START)
   * - t_SU;DAT
     - >= 100 ns
     - L - Q - 2 = 58
     - 1,160
     - 560 at L = 80: a 300 ns SCL fall delays the change, a 300 ns SDA rise follows it
   * - t_HD;DAT, t_VD;DAT
     - <= 0.9 us
     - Q + 2 = 22
     - 440
     - 900 at L = 115 (Q = 28): Q + 2 cycles after SCL crossed the input threshold and a
       300 ns SDA transition
   * - transmitter hold
     - >= 300 ns
     - Q + 1 = 21 after SCL seen low
     - 420
     - 420 at L = 80, after the SCL pin crossed the input threshold, for any fall time
   * - t_SU;STO
     - >= 0.6 us
     - Hc + 2 = 47
     - 940
     - 920 at Hc = 45, as t_HIGH
   * - t_BUF
     - >= 1.3 us
     - L + 3 = 83
     - 1,660
     - 1,640 at L = 80: L + 2 cycles after the STOP's SDA crossed the input threshold
   * - t_r, t_f
     - <= 300 ns
     - --
     - --
     - bus property (pull-up, load); the engine tolerates any rise time
   * - sample point
     - --
     - high cycle S + 1 = 23
     - --
     - SDA as it was 23 cycles after SCL was released: mid-way through its 47-cycle high
       phase (Hc + 2)
   * - target hold
     - <= 0.9 us
     - --
     - --
     - a target's bit is sampled L + 23 = 103 cycles (2,060 ns) after SCL fell

What the worst case counts:

- **A 300 ns transition where the tables count one.** t_VD;DAT: the Fast-mode table's note
  puts the largest t_HD;DAT a transition time below the 0.9 us of t_VD;DAT, so the data
  change plus a 300 ns SDA transition stays within 0.9 us; this sets L <= 115. t_SU;DAT:
  the ADXL345 note gives t_HD;DAT(max) = t_LOW - t_r - t_SU;DAT(min), so the SDA rise
  comes off the set-up time. Transmitter hold: both notes ask a transmitter to hold SDA
  300 ns after SCL passes V_IH(min), to bridge the undefined region of the SCL fall; the
  engine counts Q from SCL seen low, and the falling line passes V_IH(min) before it
  reaches the input threshold, so the hold covers the whole fall.
- **The master's own falls.** t_HD;STA runs from the master's SDA pull to its SCL pull:
  a 300 ns SDA fall comes off it, which sets Hc >= 45. t_LOW runs between the master's own
  SCL edges: its SCL fall comes off it. L >= 80 leaves the full 300 ns of the Fast-mode
  table for that fall at every legal L (80 cycles, 1,600 ns, less 300 ns is 1,300 ns).
- **Figures counted from a line seen high** (t_HIGH, t_SU;STA, t_SU;STO, t_BUF): the
  engine starts the count when the synchronized line reads high, so the rise up to the
  input threshold is absorbed; a part of the rise above the threshold is not counted
  (section 13).

4.7 Request and response
------------------------

``i2c_req_t`` (``ivory_accel_i2c_pkg``):

==============  =====  ============================================================
field           bits   meaning
==============  =====  ============================================================
``sensor``      3      slot index, returned in the response
``dev_addr``    7      7-bit device address
``cmd.read``    1      1: burst read, 0: register write
``cmd.addr``    6      first register; sent as the register byte {2'b00, addr}
``cmd.nbytes``  3      data bytes, 1 .. 6
``cmd.wdata``   6 x 8  write bytes, byte 0 first on the wire; ignored for reads
==============  =====  ============================================================

``cmd`` is the SPI package's ``spi_cmd_t``, so the sensor controller's request passes
through unchanged.

``i2c_rsp_t``:

==============  =====  ============================================================
field           bits   meaning
==============  =====  ============================================================
``sensor``      3      from the request
``read``        1      from the request
``rdata``       6 x 8  read bytes, byte 0 first received; bytes not read are zero
``ack``         8      bit i: the target ACKed the i-th byte the master sent
                       (0 device address + W, 1 register, then the write data bytes,
                       or 2 device address + R); bits not reached are zero
``err``         2      ``I2cErrNone`` 0, ``I2cErrAddrNack`` 1, ``I2cErrDataNack`` 2,
                       ``I2cErrBusStuck`` 3
==============  =====  ============================================================

Handshake as the SPI engine's: ``req_ready_o`` is high only when the engine is idle and
the bus-free wait is over; an accepted request starts at the accepting edge when the bus
is free. The requester holds its request stable while valid and not ready. The engine
issues exactly one response per accepted request, with a one-cycle ``rsp_valid_o``, at the
edge of the STOP's SDA release (or of the BUS_STUCK decision). A transfer ends only by
finishing, by a NACK, by a time-out, or by reset.

4.8 Reset
---------

Reset is asynchronous on both ``*_oe_o`` flops: SCL and SDA are released at once, wherever
the transfer was. The target sees a cut transfer; if it was sending a 0 it keeps SDA low,
and the bus clear frees it before the first transfer after reset (section 4.5). After
reset the engine starts in the bus-free wait.

4.9 Engine interface
--------------------

``ivory_i2c_engine`` #(``CFG`` (``i2c_cfg_t``), ``req_t`` = ``i2c_req_t``, ``rsp_t`` =
``i2c_rsp_t``): ``clk_i``, ``rst_ni``; ``req_valid_i``, ``req_ready_o``, ``req_i``;
``rsp_valid_o``, ``rsp_o``; ``bus_clear_o`` (one-cycle pulse at the start of a bus clear);
``scl_level_o``, ``sda_level_o`` (synchronized line levels, for BUS_STATUS);
``scl_oe_o``, ``scl_i``, ``sda_oe_o``, ``sda_i`` (raw pins).

5. Errors
=========

Per sensor; the other sensors are unaffected, except that the bus is shared.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - error
     - detection
     - action
   * - NACK on an init access
     - ACK bit read high (``err`` ADDR or DATA NACK)
     - counts as a failed attempt: the same retry and FAILED rules as a readback mismatch;
       NACK counter, sticky NACK status, IRQ NACK
   * - NACK on a data read
     - ACK bit read high
     - no beat; NACK counter, sticky NACK status, IRQ NACK; the sensor re-runs init (it lost
       power or state) and its next beat carries FIRST
   * - SDA held low when the engine wants to start, or after reset
     - SDA low, SCL high, L cycles, at the line check
     - bus clear: up to nine SCL clocks until SDA reads high, then a START and a STOP;
       bus-clear counter, IRQ BUS_CLEAR. Still low: as the next line
   * - SCL held low past STRETCH_LIMIT (or SDA still low after a bus clear)
     - SCL low ``stretch_limit`` cycles after release
     - transfer ends with BUS_STUCK, both lines released, sticky BUS_STUCK status, bus-stuck
       counter, IRQ BUS_STUCK; the access counts as failed for its sensor: a failed attempt
       in init, in streaming no beat and init again
   * - all six bytes 0xFF, ACKed
     - frame builder
     - SUSPECT, as in the SPI block
   * - no data-ready, INT stuck, init readback mismatch, FIFO full
     - as the SPI block
     - as the SPI block (the SPI sequencer's specification, section 11)

An all-0xFF read is ACKed by definition here: a read that the target did not ACK produces
no beat. A floating SDA reads as a NACK on the device address.

6. Register map
===============

The SPI sequencer's map is kept: every offset, field, access and reset rule of
the SPI sequencer's specification, section 10, holds, with the differences and additions
below. Offsets not listed in either answer SLVERR.

Changed reset values and read-only contents:

===============  ==============  ==================================================================
register         value           why
===============  ==============  ==================================================================
ID (0x000)       0x41434932      "ACI2": software tells the blocks apart
CONFIG (0x008)   from CFG        [3:0] NUM_SENSORS, [15:8] FIFO_DEPTH, [23:16] zero (no SCLK),
                                 [31:24] GLITCH_CYCLES (low 8 bits)
WATCHDOG         from CFG        WATCHDOG_CYCLES (125,000)
INIT_ENTRY0..3   I2C table       section 7
POLL_PERIOD      62,500          800 Hz, the I2C data rate (the SPI block's 15,625 would load the
                                 bus more than it can carry)
ENABLE (0x040)   0x03 (N >= 2),  slots 0 and 1 only (the SPI block: N ones). Slots 2 .. 7 reset
                 0x01 (N = 1)    to the DEVICE_ADDR of slots 0 and 1 and start disabled, so no
                                 two slots address one part after reset
===============  ==============  ==================================================================

Added global registers:

======  ================  ======  ============  ============================================
offset  name              access  reset         fields
======  ================  ======  ============  ============================================
0x030   BUS_STATUS        RO/W1C  0             [0] BUS_STUCK sticky (W1C); [8] SCL level,
                                                [9] SDA level (synchronized, live, RO)
0x034   BUS_CLEAR_COUNT   RO      0             bus clears started (wraps)
0x038   BUS_STUCK_COUNT   RO      0             BUS_STUCK responses (wraps)
0x03C   I2C_TIMING        RO      from CFG      [7:0] SCL_LOW_CYCLES, [15:8] SCL_HIGH_CYCLES
                                                (low 8 bits of each)
0x048   STRETCH_LIMIT     RO      from CFG      STRETCH_LIMIT in cycles
======  ================  ======  ============  ============================================

IRQ_STATUS and IRQ_ENABLE gain [6] NACK, [7] BUS_CLEAR, [8] BUS_STUCK (bits 0 .. 5 as the
SPI block's). NACK is set by a NACK event of any sensor, BUS_CLEAR when a bus clear starts,
BUS_STUCK by each engine response with ``err`` BUS_STUCK; W1C as the other bits.

Added per-sensor registers, at 0x100 + 0x40 x s, s < N:

======  ===============  ======  ============  ===============================================
offset  name             access  reset         fields
======  ===============  ======  ============  ===============================================
0x24    STATUS           RO/W1C  0             as the SPI block's, plus [11] NACK (sticky,
                                               W1C): a transfer of this sensor was NACKed
0x38    DEVICE_ADDR      RW(s)   0x53 / 0x1D   [6:0] 7-bit device address: 0x53 (ALT ADDRESS
                                               low) for even s, 0x1D (high) for odd s
0x3C    NACK_COUNT       RO      0             NACKed transfers of this sensor (wraps)
======  ===============  ======  ============  ===============================================

DEVICE_ADDR is a shadow like the init table: it takes effect at the next apply, and a
sensor whose DEVICE_ADDR was written since the last apply restarts init from entry 0 with
a fresh attempt count, as one whose table was written. Only two ADXL345 fit one bus (the
data sheet offers two addresses); slots 2 .. 7 reset to the same two addresses, and
therefore disabled. Software brings one up by writing its distinct DEVICE_ADDR (another
ADXL345-class part), setting its ENABLE bit and writing APPLY; the apply starts its init
at entry 0, as for any sensor that the apply switches on.

::

    after reset        ENABLE = 0x03: slots 0 (0x53) and 1 (0x1D) run init
    software           DEVICE_ADDR of slot s (s >= 2) := its part's address
                       ENABLE[s] := 1
                       APPLY := 1
    at apply_ack       slot s takes its DEVICE_ADDR and starts init at entry 0

Details of the additions:

- **DEVICE_ADDR written.** A write counts once it has at least one WSTRB bit set, also
  one that leaves the value as it was or strobes only bytes 1 .. 3 (the rule of
  INIT_ENTRY). Byte 0 is merged under its strobe; bits [31:7] read zero. A write in the
  cycle of the scheduler's ``apply_ack`` reaches the shadow after the copy and stays
  marked for the next apply.
- **Sticky bits** (BUS_STATUS.BUS_STUCK, STATUS.NACK): set by their event, cleared by a
  write of one; an event in the cycle of the clearing write sets the bit again.
- **Counters** (BUS_CLEAR_COUNT, BUS_STUCK_COUNT, NACK_COUNT): 32 bits, wrap, one count
  per event pulse; NACK_COUNT counts the sensor's NACKed transfers (address or data NACK).
- **BUS_STATUS levels**: SCL and SDA as synchronized by the engine, sampled in the cycle
  that accepts the read address. The reset value 0 is that of BUS_STUCK; on an idle bus
  (both lines high) BUS_STATUS reads 0x300.
- Writes to the read-only additions answer OKAY and change nothing; the holes that stay
  (0x01C, 0x04C .. 0x0FC, sensors at or above N, above the last sensor block) answer
  SLVERR, read zero and change nothing.

In the RTL the additions sit in ``ivory_csr`` behind parameter ``I2C_REGS`` (default off:
the SPI map exactly). The I2C top sets ``I2C_REGS`` = 1, ``event_t`` =
``i2c_sensor_event_t``, ``ID_VALUE`` = ``IdValueI2c``, ``POLL_PERIOD_RESET`` =
``PollPeriodDefaultI2c``, ``INIT_TABLE_RESET`` = ``default_init_table_i2c()``,
``ENABLE_RESET`` = ``default_enable_i2c()`` (bit s the reset ENABLE of slot s; default all
ones, the SPI block's reset), and the read-only words ``CONFIG_VALUE``,
``I2C_TIMING_VALUE``, ``STRETCH_LIMIT_VALUE`` as the tables above; it connects
``dev_addr_o`` (active DEVICE_ADDR per sensor), ``bus_clear_i`` (the engine's
``bus_clear_o``), ``bus_stuck_i`` (a pulse per response with ``err`` BUS_STUCK) and
``scl_level_i``, ``sda_level_i``. ``sensor_cfg_o`` keeps the SPI type ``sensor_cfg_t``.
Proof of the I2C map's decode: ``tests/accel_seq/formal/formal_csr_i2c.sby`` (``make
formal``).

7. Default init table
=====================

Per sensor, in this order, each written with a one-byte write and read back with a one-byte
read, mask 0xFF:

=====  =============  ======  =====  ===========================================================
entry  register       addr    data   meaning
=====  =============  ======  =====  ===========================================================
0      DATA_FORMAT    0x31    0x0F   SPI bit clear (I2C), full resolution, left-justified,
                                     +/-16 g: the axis assembly of the SPI block
1      POWER_CTL      0x2D    0x08   measure
2      BW_RATE        0x2C    0x0D   800 Hz output data rate (the data sheet's rate for 400 kHz
                                     I2C)
3      INT_ENABLE     0x2E    0x80   DATA_READY interrupt
=====  =============  ======  =====  ===========================================================

Entries 4 .. 7 are off. FORMAT (and each beat's FORMAT field) is 0x0F after init.

8. Sensor controller, scheduler, qualifier, FIFO
================================================

As the SPI block's (the SPI sequencer's specification, sections 5, 6, 8, 9), with the I2C
response error:

- a response with ``err`` != none to an init access is a failed attempt (as a mismatch);
- a response with ``err`` != none to a data read gives no frame; the sensor re-runs init,
  and its next beat carries FIRST; the sequence number still counted the granted read;
- a NACK (address or data) raises the sensor's NACK event; BUS_STUCK is counted once per
  response by the register block from the engine's response.

Cycle by cycle, with c the cycle in which the engine's ``rsp_valid_o`` is high:

=========  ======================================================================================
cycle      what happens
=========  ======================================================================================
c          the response is on ``rsp_o``; at the closing edge the scheduler takes it and the
           top's ``done_err_q`` takes ``err``
c + 1      the owner's ``done_i`` is high, with ``rdata_i`` = {``err``, read bytes}; the frame
           builder sees the scheduler's ``frame_valid_o`` only if ``err`` is none; the
           controller decides at the closing edge: INIT goes to the retry (or FAILED), RUN
           and POLL to INIT
c + 2      the controller is in its new state; the sensor's NACK event pulse (``err`` ADDR or
           DATA NACK) is high, and the register block counts it (NACK_COUNT, STATUS.NACK,
           IRQ NACK)
=========  ======================================================================================

The NACK event is raised for every NACKed response of the sensor, also one that a restart
discards. A failed sample read in the cycle in which the watchdog expires counts as the
watchdog's: stale event and init. ``done_err_q`` holds from one response to the next; the
controllers read it only with ``done_i``.

The stuck-INT window after a completed read is ``StuckWindowCycles`` (50) cycles, counted
as in the SPI block (the SPI sequencer's specification, section 6: the cycles after the one
of ``done_i``, with the re-read rule): cycles c + 2 .. c + 51. The response comes at the
edge at which the master releases SDA for the STOP (the edge that starts cycle c), and a
target clears data-ready only when it sees the STOP on the wire. Through the INT
synchronizer (2 cycles) the window's last cycle shows INT as the pin was 50 cycles after
that edge. The Fast-mode rise time (at most 300 ns) is counted from 30 % to 70 % of the
supply; a pull-up's RC rise reaches 70 % about 430 ns (22 cycles) after the release. The
window so leaves about 28 cycles (560 ns) for the target's INT to fall after it saw the
STOP. A target slower than that makes a sample read twice (the re-read's window then finds
INT low and the sensor stays in RUN): an extra frame with the same data and no flag of its
own, and the bus time of one more six-byte read (section 13).

9. Sample beat
==============

Bit-identical to the SPI sequencer's beat: the SPI sequencer's specification, section 7
(layout, flags, axis assembly). FORMAT is the verified DATA_FORMAT, 0x0F with the default
table.

10. Latency and bus budget
==========================

Default configuration, no clock stretching, bus otherwise idle. The fixed parts are the SPI
block's (the SPI sequencer's specification, section 12): 10 cycles from the pin to the
qualify pulse, about 3 from there to the accepting edge, about 4 from the response to
tvalid. The budget column is computed from section 4.4; the measured figures follow the
table. The top's adapter between scheduler and engine (section 11) adds no cycle: the device
address and the frame gate are combinational from flops.

.. list-table::
   :header-rows: 1
   :widths: 39 12 38

   * - target
     - limit
     - budget
   * - one sensor, INT pin rise to tvalid
     - 10,800
     - 10 + 3 + 10,631 + 4 = 10,648
   * - two sensors rising together, last tvalid
     - 21,600
     - 10 + 3 + 10,631 + (83 + 1) + 10,631 + 4 = 21,363
   * - two sensors at 800 Hz for 64 periods
     - no loss
     - bus load 2 x (10,631 + 84) / 62,500 = 34 %

Measured by ``make test`` (``tests/accel_i2c/test_i2c_top_streaming.py``, test ``latency``,
five rounds per case, from the cycle in which the INT rise reached the pin to the first cycle
of tvalid with tready high): one sensor 10,647 cycles (limit 10,800), two sensors rising
together 21,362 cycles for the last tvalid (limit 21,600). ``make test`` prints them at its
end.

The 83 + 1 is t_BUF (section 4.5) and the scheduler's one hand-off cycle between two reads
(the SPI sequencer's specification, section 9). A maintenance access already on the bus (up
to 4,916 + 84 cycles for an init readback) can delay a data read by that much. Init of one
sensor takes 4 x (3,601 + 84 + 4,916 + 84) = 34,740 cycles (0.7 ms).

Bus budget. The SPI block's rule holds here (the SPI sequencer's specification, section
3.1), with the figures of this bus: a configuration is legal only where every part's sample
period P (50,000,000 / ODR cycles) is longer than

   B = (N + 1) x T_DATA + k x T_MAINT
   k = 1 + floor((N - 1) x T_DATA / (15,625 - T_MAINT))

with T_DATA the bus time of a six-byte read and T_MAINT that of an init readback (the longer
init access), each from one grant to the next, and k the MAINT accesses that the aging can
let in between a read and its re-read. The target holds its data registers from its
acknowledge of address + R, after the repeated START, to the STOP, inside T_DATA. The
re-read's request comes before t_BUF ends, so no other request slips in between as on the
SPI bus, and the hold starts about 3,500 cycles into the read: the spare before the part's
next sample is far larger than on SPI. Within the budget every data-ready that qualifies in RUN is read
before the part's next sample replaces it, and a healthy sensor is never taken for stuck;
outside it the block guarantees neither, and nothing flags it. The block cannot check it:
the data rate is the init table's BW_RATE.

The high phases and t_BUF are counted from a line seen high (sections 4.2 and 4.6), so the
lines' rise time lengthens both figures: a line seen high r cycles later than one that
follows the pad adds 84 r to a six-byte read (83 SCL periods and t_BUF) and 39 r to a
readback. With lines that follow the pad, T_DATA = 10,631 + 84 = 10,715 and T_MAINT =
4,916 + 84 = 5,000 cycles. With the Fast-mode rise of 300 ns (70 % reached about 430 ns after
the release, section 8: 21 cycles later; 22 counted here, a cycle's margin) they are at most
12,563 and 5,858. Clock stretching adds its length to both.

=====  ==========  ===========================  ===========================
ODR    P (cycles)  sensors, lines at the pad    sensors, 300 ns rise
=====  ==========  ===========================  ===========================
800    62,500      1 .. 3 (B = 57,860 at 3)     1 .. 2 (B = 49,405 at 2)
400    125,000     1 .. 7 (B = 120,720 at 7)    1 .. 5 (B = 110,526 at 5)
200    250,000     1 .. 8 (B = 136,435 at 8)    1 .. 8 (B = 171,647 at 8)
=====  ==========  ===========================  ===========================

At 800 Hz one bus so carries three sensors with lines at the pad and two with the 300 ns
rise; two ADXL345, the two addresses it offers, fit whatever the rise time. The longest legal
low phase (L 115) at Hc 45 (T_DATA 13,655, T_MAINT 6,365) keeps two as well (B = 53,695 with
lines at the pad, 60,955 with the 300 ns rise). More sensors need a lower data rate in the init
table (BW_RATE 0x0C, 400 Hz, or 0x0B, 200 Hz) and a WATCHDOG_CYCLES of two of those periods
(250,000 or 500,000).

11. Reuse of the SPI sequencer's units
======================================

The SPI block's ports, behaviour, register map, tests and measured figures stay as they
are. The SPI structs (``ivory_accel_pkg``) do not change, because the SPI unit tests check
their widths at the ports. The I2C block passes its own struct types through the units'
type parameters; a unit that reads or writes an I2C-only field does so inside a generate
branch, or a procedural branch, selected by a new parameter whose default is the SPI
behaviour, so the SPI top and the SPI test wrappers compile unchanged.

The units of the SPI top get no new ports. Yosys (``read_slang``, ``synth -flatten``) gives
the same logic a different cell count as soon as the elaborated design gains any object,
even an unused input with a default value; with no new port and the SPI code left in place,
the SPI top synthesizes to the same cell statistics as before the generalisation. Where
I2C needs more at a unit's boundary, an existing port takes an I2C type, or the I2C top
does it between the units.

The reused units take the SPI configuration struct ``accel_cfg_t``; the I2C top derives
it from ``CFG``: ``num_sensors``, ``glitch_cycles``, ``watchdog_cycles``, ``fifo_depth``
copied, ``sclk_div`` = ``StuckWindowCycles`` (50; the sensor controller uses it only for the
stuck window, and checks that it is even and at least ``MinSclkDiv``, 6).

=======================  ==================  =================================================
unit                     reuse               what changes
=======================  ==================  =================================================
``ivory_accel_pkg``      as is               types and constants used by both blocks
``ivory_timebase``       as is               --
``ivory_int_qualifier``  as is               --
``ivory_frame_builder``  as is               --
``ivory_stream_fifo``    as is               --
``ivory_sensor_ctrl``    generalised         parameter ``I2C`` (default 0) with
                                             ``ERR_NONE``, ``ERR_ADDR_NACK``,
                                             ``ERR_DATA_NACK`` (the top passes the engine's
                                             codes); type parameter ``rdata_t`` of
                                             ``rdata_i`` (SPI: the six read bytes; I2C:
                                             ``i2c_done_t``, {``err``, ``rdata``}): an error
                                             on an init access is a failed attempt, on a data
                                             read init again; event type
                                             ``i2c_sensor_event_t`` with ``nack`` (SPI:
                                             ``sensor_event_t``, no such field)
``ivory_scheduler``      as is               SPI request and response types; the top adapts
                                             them to the engine (below)
``ivory_csr``            generalised         parameters for ID, CONFIG word, POLL_PERIOD,
                                             ENABLE and init-table reset values; behind one
                                             parameter (default off): DEVICE_ADDR shadow
                                             and active copies (output ``dev_addr_o[N]``),
                                             NACK_COUNT, STATUS.NACK, the global bus
                                             registers and IRQ bits 6 .. 8; inputs
                                             ``bus_clear_i``, ``bus_stuck_i``, bus levels
``ivory_spi3w_engine``   not used            --
``ivory_i2c_engine``     new                 section 4
``ivory_accel_i2c_seq``  new                 top: flat ports, reset synchronizer, instances,
                                             wiring, the adapter below
``ivory_accel_i2c_pkg``  new                 ``i2c_cfg_t``, request/response, ``i2c_done_t``,
                                             I2C sensor configuration and event types,
                                             register offsets added, CONFIG and I2C_TIMING
                                             words (``config_value_i2c``,
                                             ``i2c_timing_value``), constants
=======================  ==================  =================================================

The adapter in the top, between the scheduler's ``spi_req_t``/``spi_rsp_t`` and the
engine's ``i2c_req_t``/``i2c_rsp_t``:

- **request**: ``sensor`` and ``cmd`` from the scheduler, ``dev_addr`` =
  ``dev_addr_o[sensor]`` of the register block (the active DEVICE_ADDR, which changes only
  at an apply; no apply is taken between a grant and its response, so the request holds
  while it waits for ``req_ready_o``);
- **response**: ``sensor``, ``read`` and ``rdata`` to the scheduler; ``err`` into the flop
  ``done_err_q`` at the response edge, so that it stands beside the scheduler's ``done_o``
  and ``frame_valid_o`` one cycle later (section 8); ``ack`` is not used (``err`` sums it
  up);
- **frame gate**: the frame builder takes the scheduler's frame only when ``done_err_q`` is
  none;
- **register block events**: ``bus_stuck_i`` = ``rsp_valid_o`` AND ``err`` = BUS_STUCK,
  ``bus_clear_i`` = the engine's ``bus_clear_o``, the line levels from the engine.

The sensor controller's port-level checks are proved by k-induction in the I2C
configuration, with a free response error at every done
(``tests/accel_i2c/formal/formal_sensor_ctrl_i2c.sby``, ``make formal``), as in the SPI one
(``formal_sensor_ctrl``).

rtl/accel_i2c/accel_i2c.f names every file the block needs: the SPI package, the
rtl/common wrappers, the reused units from rtl/accel_seq/, and the I2C files.

12. Verification plan
=====================

cocotb 2.1 on Verilator with assertions on, from a random initial state, fixed seeds with
readable names, as the SPI block's. Tests are written from this specification, not from
the RTL.

- **Target model** (Python, per sensor): the ADXL345's I2C side: 64-byte register file,
  address match on DEVICE_ADDR, ACK/NACK, auto-increment on multi-byte access, INT raised
  at its data rate and dropped after the burst, open-drain SCL and SDA resolved with the
  engine's outputs (wired AND), and fault injection: NACK on address or data, SDA stuck low
  (also across a reset), SCL stretch (short, and past STRETCH_LIMIT), readback corruption,
  all-ones data.
- **Bus monitor**: START/STOP legality, SDA stable while SCL is high except for START,
  Sr, STOP, and the timing table of section 4.6 measured on the pins.
- **Models**: the SPI sequencer model, reused for the beats; the register model extended by
  section 6; cocotbext-axi drives the register port and receives the stream.
- **Trace**: sigrok-cli's I2C decoder decodes a trace of the init writes; the decoded
  writes are compared with the model's.

Cover points:

===================================================  =========================================
point                                                test
===================================================  =========================================
write and read of 1..6 bytes, both device addresses  engine unit test
exact cycle counts of section 4.4                    engine unit test
address NACK, data NACK (register and data byte)     engine unit test
clock stretch below and past STRETCH_LIMIT           engine unit test
bus clear: SDA freed after k of 9 clocks, and never  engine unit test
reset at random points, SDA left low by the target   engine unit test, top level
t_BUF between back-to-back transfers                 engine unit test
init writes decoded by sigrok-cli                    engine unit test, top level
two sensors, 800 Hz, 64 periods, beats equal model   top level
latency: one sensor, two together                    top level
NACK on init and on a data read, others unaffected   top level
DEVICE_ADDR change and apply                         top level
glitch filter 1..7 never, 8+ always                  top level (qualifier as in the SPI block)
NUM_SENSORS = 1 and 8                                top level (wrapper tops)
bus budget edge: 3 at 800 Hz, 7 at 400 Hz, re-read   top level (wrapper tops)
===================================================  =========================================

13. Limits of this design
=========================

- The inputs have no 50 ns spike filter (t_SP of the I2C-bus specification's Fast-mode
  table): a spike on SDA in the sampling cycle, or on SCL while the engine waits for it to
  rise, is taken as a level.
- t_HIGH, t_SU;STA, t_SU;STO and t_BUF are counted from the line seen high. A rise that
  crosses the input threshold early and takes the full 300 ns to V_IH(min) takes that
  much off each: t_HIGH, t_SU;STA and t_SU;STO keep 620 ns at Hc = 45 (limit 600 ns),
  t_BUF keeps 1,340 ns at L = 80 (limit 1,300 ns).
- SCL that never reads low in a low phase (a line held high, or one falling far slower
  than 300 ns) gets its SDA change half-way through the low phase; with SCL still high on
  the wire that change is a START or a STOP to the targets.
- The stuck window (section 8) assumes that a target drops INT within about 560 ns of
  seeing the STOP. A slower target has every sample read twice: duplicate frames, twice the
  bus time per sample, and the two-sensor latency limit is then not met.
- The master does not check that SDA is high before it sends Sr or after it sends STOP;
  a target that holds SDA low there is found by the line check of the next transfer.

The block's known-issues list is the README's.
