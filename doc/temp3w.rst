==========================================================
ivory-accel: DS1626 3-wire thermometer controller
==========================================================

:Block: ``ivory_temp3w``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns)
:Reset: ``rst_ni``, active low, asynchronous assert, synchronous release
:Target: IHP SG13G2

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The controller runs one DS1626 digital thermometer on its 3-wire bus (RST, CLK and a
bidirectional DQ; not SPI). After reset it reads the part's configuration register, TH and
TL, writes each one only when it differs from the register block's value (the part keeps
them in EEPROM, so a restart does not wear it), waits out the EEPROM write and reads every
written value back. It then issues Start Convert T (continuous conversion, CPU mode, the
resolution set in CONFIG, 12 bits by default) and reads the temperature every
``sample_cycles`` on ``timebase_i``. Every reading becomes one 64-bit AXI4-Stream beat and
is followed by a configuration read that detects a part that lost its setup. Limit
registers with hysteresis drive ``over_temp_o`` and ``under_temp_o``. An AXI4-Lite slave
holds shadow copies of the settings, applied only between transfers, and reports the last
reading, minimum and maximum, status, counters and an interrupt.

The reference is the DS1626/DS1726 data sheet ("High-Precision 3-Wire Digital
Thermometer and Thermostat"): sections 3-Wire Serial Data Bus, Command Set,
Configuration Register, Operation—Measuring Temperature, Operation—Thermostat Function,
AC Electrical Characteristics and EEPROM AC Electrical Characteristics.

::

                        ┌──────────────────────── ivory_temp3w ─────────────────────────┐
   s_axil_* ◄──────────►│ csr (shadow ─apply─► active, readings, counters, IRQ) ──► irq_o│
                        │   ▲ reading, events, status   │ active, apply/reinit req      │
                        │   │                           ▼                               │
   timebase_i ─────────►│ ctrl (boot wait, init, sampling, alarms) ──► over/under_temp_o│
                        │   │ req ▲ rsp           │ beat                                │
                        │   ▼     │               ▼                                     │
                        │ engine (RST, CLK, DQ)   fifo (drop-newest) ──────► m_axis_*   │
                        └───┬───────▲────────────────────────────────────────────────────┘
                 t3w_rst_o, t3w_clk_o, t3w_dq_o, t3w_dq_oe_o   t3w_dq_i (through ivory_sync_cell)

2. Ports
========

============================  ======  ==========  ==============================================
port                          dir     width       meaning
============================  ======  ==========  ==============================================
``clk_i``                     in      1           50 MHz clock
``rst_ni``                    in      1           asynchronous reset, active low
``test_mode_i``               in      1           scan: bypasses the reset synchronizer
``timebase_i``                in      32          free-running count of ``clk_i`` (synchronous)
``s_axil_awaddr``             in      12          AXI4-Lite write address (byte)
``s_axil_awprot``             in      3           ignored
``s_axil_awvalid``            in      1
``s_axil_awready``            out     1
``s_axil_wdata``              in      32
``s_axil_wstrb``              in      4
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
``m_axis_tdata``              out     64          one beat per reading (section 9)
``m_axis_tvalid``             out     1
``m_axis_tready``             in      1
``m_axis_tlast``              out     1           high with every beat (one-beat packets)
``t3w_rst_o``                 out     1           RST: high during a transfer, low between
``t3w_clk_o``                 out     1           CLK: idles high
``t3w_dq_o``                  out     1           DQ value driven by the controller
``t3w_dq_oe_o``               out     1           1: the controller drives DQ
``t3w_dq_i``                  in      1           DQ pin (asynchronous; pad and pull-up outside)
``irq_o``                     out     1           interrupt, active high, level
``over_temp_o``               out     1           temperature above HIGH_LIMIT (hysteresis)
``under_temp_o``              out     1           temperature below LOW_LIMIT (hysteresis)
============================  ======  ==========  ==============================================

Every output comes straight from a flop (``m_axis_tlast`` is the tvalid flop). There is
no combinational path from an input pin to an output pin.

3. Configuration
================

One packed struct, ``ivory_temp3w_pkg::temp3w_cfg_t``, passed to every unit as parameter
``CFG``. Values outside the legal range stop elaboration (``$error`` in the top).

======================  ===========  ==========================  ===================================
field                   default      legal range                 meaning
======================  ===========  ==========================  ===================================
``clk_div``             50           even, 30 .. 1000            ``clk_i`` cycles per CLK period
                                                                 (50: 1 MHz)
``sample_cycles``       37,500,000   64 x ``clk_div`` .. 2^30    cycles between readings (750 ms,
                                                                 the 12-bit conversion time tTC)
``eeprom_wait_cycles``  550,000      1 .. 2^26                   wait after an EEPROM write, and
                                                                 after reset (11 ms: the data
                                                                 sheet's tWR maximum and its tRI
                                                                 note after a write, 10 ms, plus
                                                                 10 % for clock tolerance)
``fifo_depth``          4            2 .. 16                     beats held by the stream FIFO
======================  ===========  ==========================  ===================================

H = ``clk_div`` / 2 (25 cycles, 500 ns). The minimum ``clk_div`` of 30 keeps H at 300 ns,
above tCL/tCH (285 ns), and CLK at 1.67 MHz, under fCLK (1.75 MHz). The minimum
``sample_cycles`` leaves room for one reading and its configuration read (80 H plus a few
cycles). A bench scales ``eeprom_wait_cycles`` and ``sample_cycles`` down through a wrapper
top; the RTL carries no test switch.

Named constants in the package (not knobs): ``SyncStages`` = 2 (DQ synchronizer),
``DqReleaseCycles`` = 4 (read turnaround, section 4), ``InitRetries`` = 3, ``TempW`` = 12.

4. The 3-wire bus and the bit engine
====================================

4.1 Protocol
------------

RST high starts a transfer and RST low ends it; the part's DQ is high impedance while
RST is low. Every transfer starts with an 8-bit command. All bits go LSB first. The part
takes DQ at the rising edge of CLK. In a read it drives DQ after each falling edge of CLK
and keeps it valid through the following rising edge, then releases it. CLK idles high.

Three transfer shapes are used (n = bits after RST rises):

=============  ====  ===========================================================
shape          n     used for
=============  ====  ===========================================================
command only   8     Start Convert T
8-bit data     16    Read Config, Write Config
12-bit data    20    Read Temperature, Read TH, Read TL, Write TH, Write TL
=============  ====  ===========================================================

4.2 Transfer timing
-------------------

Cycle 0 is the first cycle with ``t3w_rst_o`` high. Bit k (k = 0 .. n-1) has its low phase
in cycles [H + 2Hk, 2H + 2Hk) and its high phase in [2H + 2Hk, 3H + 2Hk); R_k = 2H(k+1) is
the cycle in which CLK is first high for bit k (its rising edge). RST falls at cycle
2Hn + H, so RST is high for (2n+1) H cycles:

=============  ============  =====================================
shape          RST high      at the default H = 25
=============  ============  =====================================
command only   17 H          425 cycles (8.5 us)
8-bit data     33 H          825 cycles (16.5 us)
12-bit data    41 H          1,025 cycles (20.5 us)
=============  ============  =====================================

Write or command transfer (command bits c0..c7, then data bits d0..):

::

   cycle      0        H        2H       3H       4H          16H      17H      18H
              |        |        |        |        |            |        |        |
   RST   _____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ... ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ... ‾\____
   CLK   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\________/‾‾‾‾‾‾‾‾\________/‾ ... ‾‾\________/‾‾‾‾‾‾‾‾\___ ... ‾‾‾‾‾‾
   DQ oe _____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ... ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ... ‾\____
   DQ         <======= c0 ========><====== c1 ======= ... ==X====== c7 ======X== d0 ...
                                 ^ R_0             ^ R_1               ^ R_7        part takes DQ

Read transfer (12-bit data), from the command's last bit:

::

   cycle     15H      16H 16H+4  17H      18H      19H      20H              40H  40H+3   41H
              |        |   |      |        |        |        |                |    |      |
   RST   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ ... ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   CLK   ‾‾\________/‾‾‾‾‾‾‾‾‾‾‾‾‾\________/‾‾‾‾‾‾‾‾\________/‾‾ ... ‾\________/‾‾‾‾‾‾‾‾‾\_ ...
   DQ oe ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____________________________________ ... __________________________
   DQ    ==X=== c7 ==========)-----< r0 (part) >---< r1 (part) >-- ... < r11 >--------------------
                       ^ R_7              ^ R_8             ^ R_9          ^ R_19 sampled
                                                                               alarms at R_19 + 3

- Lead: RST rises with CLK high; the controller drives DQ with c0 from cycle 0.
- Write bits change at the falling edge that starts their low phase (c0 is already on DQ
  from cycle 0) and hold until the next falling edge, or until RST falls for the last one.
- Read turnaround: ``t3w_dq_oe_o`` falls in cycle R_7 + ``DqReleaseCycles`` (16H + 4), after
  the part's hold time tCDH and H - 4 cycles before the falling edge of bit 8, when the
  part starts to drive. No cycle has both drivers on.
- Read sampling: ``t3w_dq_i`` passes through a two-stage ``ivory_sync_cell``. The value of bit
  k (k >= 8) is the pin value captured by the synchronizer's first stage at the clock edge
  that starts cycle R_k, that is just before CLK rises, H cycles after the falling edge
  at which the part drove it. The engine registers it at the edge that starts cycle
  R_k + 2, before the next falling edge.
- Response: the engine pulses ``rsp_valid`` in cycle R_(n-1) + 2 of every transfer, with the
  read bits (all zero for a write or command-only transfer: DQ is sampled only in the
  data phase of a read). The controller takes it in that cycle; its results (beat,
  alarms, IRQ, registers) show in cycle R_(n-1) + 3.
- Lag: RST falls H cycles after the last rising edge (the last high phase); the
  controller's DQ enable of a write falls with RST.
- Gap: RST stays low for at least 2H cycles. A request waiting at the end of the gap
  starts at once: RST is then low for exactly 2H cycles. After reset the engine starts in
  the gap.
- Idle: RST low, CLK high, DQ enable low.

4.3 Timing figures (data sheet, AC Electrical Characteristics, VDD 2.7 V to 5.5 V)
-----------------------------------------------------------------------------------

==============================  ===========  ===============================================
figure                          data sheet   this design at ``clk_div`` = 50
==============================  ===========  ===============================================
fCLK clock frequency            <= 1.75 MHz  1.00 MHz
tCL, tCH clock low / high time  >= 285 ns    500 ns (H)
tDC data in to clock setup      >= 35 ns     500 ns (bit set at the falling edge)
tCDH clock to data in hold      >= 40 ns     500 ns; 80 ns for c7 of a read (release at
                                             R_7 + 4)
tCDD clock to data out delay    <= 150 ns    read bits sampled 500 ns after the falling edge
tCDZ clock high to DQ Hi-Z      <= 50 ns     part side; the controller drives again only
                                             at the next RST rise, at least 2H later
tRC RST to clock setup          >= 100 ns    500 ns (lead: RST rise to the first CLK fall)
tCRH clock to RST hold          >= 40 ns     500 ns (last rising edge to RST fall)
tRI RST inactive time           >= 125 ns    >= 1,000 ns (gap 2H)
tRI after an EEPROM write       >= 10 ms     >= 2H + ``eeprom_wait_cycles`` (11.001 ms)
tRDZ RST low to DQ Hi-Z         <= 50 ns     part side; covered by the gap
tWR EEPROM write cycle time     <= 10 ms     ``eeprom_wait_cycles`` = 550,000 (11 ms: 10 %
                                             margin, so a clock up to 10 % fast still
                                             waits out tWR)
tTC conversion time, 12 bits    <= 750 ms    ``sample_cycles`` = 37,500,000 (750 ms)
tR, tF clock rise / fall        <= 500 ns    pad and board; not set by the RTL
==============================  ===========  ===============================================

4.4 Reset
---------

Reset (the pin, or the internal reset in test mode) is asynchronous on every output flop
of the engine: RST goes low, CLK high and DQ is released at once, wherever the transfer
was. Reset does not know whether it cut an EEPROM write, so the controller waits
``eeprom_wait_cycles`` after reset before its first transfer (tRI after a write).

5. Command set used
===================

From the data sheet's Command Set section:

===================  ======  ==============  ==========================================
command              code    data            use
===================  ======  ==============  ==========================================
Start Convert T      0x51    none            after init: start continuous conversion
Read Temperature     0xAA    12 bits read    every reading
Read TH              0xA1    12 bits read    init: compare, readback
Read TL              0xA2    12 bits read    init: compare, readback
Write TH             0x01    12 bits write   init, only when TH differs
Write TL             0x02    12 bits write   init, only when TL differs
Read Config          0xAC    8 bits read     init: compare, readback; after every reading
Write Config         0x0C    8 bits write    init, only when the EEPROM bits differ
===================  ======  ==============  ==========================================

Stop Convert T (0x22) and Software POR (0x54) are not issued.

Configuration register (data sheet, Configuration Register): bit 7 DONE, 6 THF, 5 TLF,
4 NVB, 3 R1, 2 R0, 1 CPU, 0 1SHOT; R1, R0, CPU and 1SHOT are EEPROM, the rest SRAM.
``ConfigNvMask`` = 0x0F selects the EEPROM bits. Only the resolution R1:R0 comes from
the register block (CONFIG[3:2] of the active copy); CPU and 1SHOT are fixed by the
block's operation, CPU = 1 (stand-alone mode off) and 1SHOT = 0 (continuous conversion:
with 1SHOT = 1 every reading after the first would repeat the same conversion). The
controller's configuration byte is {4'b0000, R1, R0, 1'b1, 1'b0}: 0x0E at 12 bits. It
writes this byte (this clears THF and TLF; DONE and NVB are read only) and compares the
part's byte with it under ``ConfigNvMask`` (init and the configuration read after every
reading).

Resolution (data sheet, Configuration Register) and the TH/TL bits in use (data sheet,
Operation—Thermostat Function: the part forces TH and TL bits below the resolution to
zero, whatever was written):

=======  ==========  ============  =====================================
R1:R0    resolution  TH/TL mask    TH/TL bits forced to zero by the part
=======  ==========  ============  =====================================
00       9 bits      0xFF8         [2:0]
01       10 bits     0xFFC         [1:0]
10       11 bits     0xFFE         [0]
11       12 bits     0xFFF         none (reset value)
=======  ==========  ============  =====================================

The TH/TL mask is that of the active R1:R0. The controller writes TH and TL as
(value AND mask), a 12-bit transfer whatever the resolution (the part takes TH and TL
only from a full 12-bit data phase), and compares the part's TH and TL with the active
value under the mask: (read AND mask) = (active AND mask). Step CONFIG runs first, so the
part's resolution equals the active one when TH and TL are compared.

Temperature, TH and TL are 12-bit two's complement in 1/16 degC (data sheet,
Operation—Measuring Temperature); the first bit on DQ is bit 0. At lower resolutions
the part leaves the low bits of the temperature zero; the controller passes all 12 bits
of a reading on, unmasked.

6. Controller: init and sampling
================================

::

         reset
           │
           ▼
       BOOT_WAIT ── eeprom_wait_cycles ──┐
                                         ▼
     ┌──────────────► INIT: for step in CONFIG, TH, TL ─────────────────┐
     │                 READ ──equal──► next step                         │
     │                  │ differs                                        │
     │                  ▼                                                │
     │                WRITE ─► EEPROM_WAIT ─► VERIFY ──equal──► next step│
     │                  ▲                       │ differs                │
     │                  └──── attempts < 4 ─────┤                        │
     │                                          │ 4th failed attempt     │ all steps done
     │                                          ▼                        ▼
     │ REINIT, or APPLY that                 FAILED              START (Start Convert T)
     │ changes CONFIG/TH/TL ◄────────────────────┘                       │
     │                                                                   ▼
     ├───────────── lost setup (config read) ◄── CONFIG_READ ◄── READING ◄── RUN (wait for due)
     │                                              │ setup kept            ▲
     └── REINIT, or APPLY that changes CONFIG/TH/TL └───────────────────────┘

=============  ==========================================================================
state          behaviour
=============  ==========================================================================
BOOT_WAIT      after reset: no transfer for ``eeprom_wait_cycles`` cycles, then INIT
INIT           three steps in order: CONFIG (Read Config / Write Config, the byte of
               section 5, compared under ``ConfigNvMask``), TH (Read TH / Write TH, 12
               bits, compared under the TH/TL mask), TL (Read TL / Write TL, likewise).
               READ: read the part's value; equal to the active value (under the step's
               mask): next step; else WRITE the active value (CONFIG: the byte of
               section 5; TH, TL: the active value AND the TH/TL mask), wait
               (EEPROM_WAIT), and VERIFY with a read, compared as READ. A VERIFY
               that differs counts a failed attempt and writes again; the fourth failed
               attempt of a step (the first attempt and ``InitRetries`` retries) is FAILED.
               The attempt count starts at 0 for every step
EEPROM_WAIT    part of INIT: waits until the engine is idle (end of the write's gap), then
               ``eeprom_wait_cycles`` more cycles, then the VERIFY read: RST is low for
               exactly 2H + ``eeprom_wait_cycles`` + 1 cycles after a write
START          Start Convert T; its response sets the first due time (below); then RUN
RUN            a reading falls due when ``timebase_i`` reaches the due time: Read
               Temperature, then Read Config, then RUN again
FAILED         no transfers; left only by REINIT or an APPLY that changes CONFIG, TH or TL
=============  ==========================================================================

STATUS.STATE reports BOOT_WAIT, INIT (also during START and the idle cycle after a
restart), RUN (also while a reading or its configuration read is on the bus) and FAILED.
STATUS.STEP keeps the last init step after INIT ends. BOOT_WAIT registers the first Read
Config request ``eeprom_wait_cycles`` cycles after the internal reset releases.

Sampling on ``timebase_i``:

- The due time of the first reading after START is the ``timebase_i`` value in the
  cycle in which the Start Convert T response is taken (R_7 + 2 of that transfer), plus
  ``sample_cycles``: the first conversion has completed by then.
- In RUN, a reading falls due in the first cycle in which ``timebase_i`` - due, taken as a
  signed 32-bit number, is 0 or more. In that cycle the controller registers the Read
  Temperature request with the due time as its timestamp and adds ``sample_cycles`` to the
  due time. The engine takes the request in the next cycle, and RST rises in the cycle
  after that: RST rises 2 cycles after the cycle in which ``timebase_i`` equals the due
  time. With a free-running ``timebase_i``, timestamps of consecutive readings differ by
  exactly ``sample_cycles``, and so do the RST rises.
- The timestamp is a value of ``timebase_i``, a synchronous input: there is no synchronizer
  to compensate.
- A reading's response (cycle R_19 + 2) produces the beat, the alarm update, the
  registers and the IRQ events; the Read Config request is registered at the same time and
  starts after the gap. After the Read Config response the controller compares the byte's
  EEPROM bits with the active CONFIG: equal keeps RUN; a difference is a lost setup
  (LOST IRQ, LOST_COUNT) and restarts INIT at step CONFIG, and the next reading carries
  FIRST.
- FIRST is set in the first reading after every pass through INIT (reset, REINIT, lost
  setup, an APPLY that changed CONFIG/TH/TL).
- SEQ counts every reading from 0 after reset, 8 bits, wrapping; also readings whose beat
  the FIFO drops. It is not restarted by INIT.

Apply and REINIT (from the register block):

- Both are taken only between transfers: in BOOT_WAIT at any time; in RUN and FAILED in
  a cycle in which no request is registered, no reading falls due and the engine is ready
  (RST low and its gap over). In that cycle the controller pulses
  ``apply_ack`` and/or ``reinit_ack``, registers no request, and the register block copies
  every shadow to the active copy at that clock edge. An APPLY or REINIT written during
  INIT waits until INIT ends (in RUN or FAILED).
- In RUN or FAILED, REINIT, or an APPLY that changes the active CONFIG, TH or TL, restarts
  INIT at step CONFIG (attempts 0, FIRST armed) one cycle after the acknowledge. An APPLY
  changes CONFIG when the stored R1:R0 differ, and TH or TL when any of the 12 stored
  bits differ (also bits below the resolution: INIT then runs and, with the part's value
  equal under the mask, writes nothing). An APPLY that changes only limits or
  hysteresis keeps RUN and its due time; they apply from the next reading.
- In BOOT_WAIT the copy happens and the boot wait runs to its end unchanged.

7. Alarms
=========

Signed 16-bit registers HIGH_LIMIT and LOW_LIMIT and the unsigned 12-bit HYSTERESIS,
all in 1/16 degC, from the active copy. T is the reading, sign-extended. Compare in
18-bit signed arithmetic (no overflow):

============  ==================================  ====================================
output        set when                            cleared when
============  ==================================  ====================================
over_temp     T > HIGH_LIMIT                      T <= HIGH_LIMIT - HYSTERESIS
under_temp    T < LOW_LIMIT                       T >= LOW_LIMIT + HYSTERESIS
============  ==================================  ====================================

Otherwise each keeps its value. Both are evaluated at every reading that is not SUSPECT
(RANGE readings included), and at no other time (an apply of new limits takes effect at
the next reading). A SUSPECT reading (section 8) leaves both outputs, and so their
IRQ_STATUS bits, STATUS.OVER_TEMP/UNDER_TEMP and the beat's OVER/UNDER flags, as they
were: an all-ones reading is what a failed sensor link returns, and must not clear an
active ``over_temp_o``. ``over_temp_o`` / ``under_temp_o`` change in cycle R_19 + 3 of the
reading, 3 cycles after its last bit's rising edge (target: within 4). A rise of either
sets its IRQ_STATUS bit in the same cycle, and ``irq_o`` follows in the same cycle when
enabled. Reset clears both; INIT and FAILED leave them as they are.

8. Reading checks
=================

==================  ====================================  ======================================
check               condition on the 12-bit reading        effect
==================  ====================================  ======================================
SUSPECT             all 12 bits one (0xFFF; floating DQ    beat flag SUSPECT, SUSPECT IRQ; the
                    with its pull-up; also a legal         beat is forwarded and counted
                    -1/16 degC)                            (SEQ, READINGS, TEMP, TEMP_TIME);
                                                           alarms unchanged (section 7)
RANGE               T < -880 (-55 degC) or T > 2000        beat flag RANGE, RANGE IRQ; forwarded
                    (+125 degC)
==================  ====================================  ======================================

TEMP and TEMP_TIME take every reading. TEMP_MIN and TEMP_MAX take readings that are
neither SUSPECT nor RANGE. A CLEAR_MINMAX written in the cycle in which a reading arrives
clears first, so that reading becomes both the new minimum and maximum.

9. Stream beat
==============

=============  ========  ============================================================
tdata bits     field     meaning
=============  ========  ============================================================
[31:0]         TIME      the reading's due time on ``timebase_i``
[47:32]        TEMP      12-bit two's complement reading in 1/16 degC, sign-extended
[55:48]        FLAGS     see below
[63:56]        SEQ       reading sequence number
=============  ========  ============================================================

=====  ==========  =============================================================
bit    flag        set when
=====  ==========  =============================================================
0      DROP        one or more beats were dropped at the FIFO since the last beat
                   that entered it
1      SUSPECT     reading all ones
2      RANGE       reading outside -55 .. +125 degC
3      FIRST       first reading after an init
4      OVER        ``over_temp_o`` after this reading (a SUSPECT reading keeps it)
5      UNDER       ``under_temp_o`` after this reading (a SUSPECT reading keeps it)
7:6    --          zero
=====  ==========  =============================================================

The controller offers the beat in cycle R_19 + 3. ``ivory_temp3w_fifo`` holds up to
``fifo_depth`` beats, counting the one on ``tdata``; an empty FIFO shows the beat on
``m_axis_tdata`` with ``m_axis_tvalid`` high from cycle R_19 + 4. A beat that arrives while
the FIFO holds ``fifo_depth`` beats is dropped (also if a beat leaves in the same cycle):
older beats are never overwritten. The drop is counted (DROPS), raises the DROP IRQ, and
the next beat that enters carries DROP. ``tvalid`` does not wait for ``tready``; ``tdata``
holds while ``tvalid`` is high and ``tready`` low. Storage is an ``ivory_ram_1r1w`` behind an
output register.

10. Register map
================

32-bit registers, byte addresses, ``addr[1:0]`` ignored. AW and W are accepted
independently and in either order; B follows once both have arrived. One write and one
read are outstanding at a time. WSTRB is honoured per byte. Unmapped addresses answer
SLVERR; reads of them return zero and writes change nothing. Writes to read-only
registers answer OKAY and change nothing. Bits above a field read zero.

======  ==================  ======  ============  ===========================================
offset  name                access  reset         fields
======  ==================  ======  ============  ===========================================
0x000   ID                  RO      0x54335743    "T3WC"
0x004   VERSION             RO      0x00010000    [31:16] major, [15:0] minor
0x008   PARAMS              RO      from CFG      [15:0] CLK_DIV, [20:16] FIFO_DEPTH
0x00C   SAMPLE_CYCLES       RO      from CFG      ``sample_cycles``
0x010   EEPROM_WAIT         RO      from CFG      ``eeprom_wait_cycles``
0x014   CONTROL             W1S     0             [0] APPLY: write 1 to request, reads 1
                                                  while pending; [1] REINIT: likewise;
                                                  [2] CLEAR_MINMAX: write 1 sets TEMP_MIN
                                                  and TEMP_MAX to their reset values in the
                                                  same cycle, reads 0
0x018   STATUS              RO      0             [1:0] STATE (0 BOOT_WAIT, 1 INIT, 2 RUN,
                                                  3 FAILED), [3:2] STEP (0 CONFIG, 1 TH,
                                                  2 TL), [6:4] ATTEMPTS, [8] OVER_TEMP,
                                                  [9] UNDER_TEMP, [10] VALID (TEMP holds a
                                                  reading)
0x020   IRQ_STATUS          W1C     0             [0] FAILED [1] LOST [2] RANGE
                                                  [3] OVER_TEMP [4] UNDER_TEMP [5] SUSPECT
                                                  [6] DROP [7] APPLY_DONE
0x024   IRQ_ENABLE          RW      0             same bits
0x040   CONFIG              RW(s)   0x0000000E    [3:2] R1, R0 (resolution, stored); [1] CPU
                                                  reads 1, [0] 1SHOT reads 0 (fixed; writes
                                                  to them are ignored)
0x044   TH                  RW(s)   0x000007D0    [11:0] TH for the part (+125 degC); all 12
                                                  bits stored, written to the part AND the
                                                  TH/TL mask (section 5)
0x048   TL                  RW(s)   0x00000C90    [11:0] TL for the part (-55 degC); as TH
0x04C   HIGH_LIMIT          RW(s)   0x000007D0    [15:0] signed, 1/16 degC (+125 degC)
0x050   LOW_LIMIT           RW(s)   0x0000FC90    [15:0] signed, 1/16 degC (-55 degC)
0x054   HYSTERESIS          RW(s)   0x00000010    [11:0] unsigned, 1/16 degC (1 degC)
0x060   PART_CONFIG         RO      0             [7:0] last byte read by Read Config
0x064   PART_TH             RO      0             [11:0] last value read by Read TH, all
                                                  12 bits as read (the part returns the
                                                  bits below its resolution as zero)
0x068   PART_TL             RO      0             [11:0] last value read by Read TL, as
                                                  PART_TH
0x080   TEMP                RO      0             [15:0] last reading, sign-extended
0x084   TEMP_TIME           RO      0             timestamp of the last reading
0x088   TEMP_MIN            RO      0x00007FFF    [15:0] minimum since reset or clear
0x08C   TEMP_MAX            RO      0x00008000    [15:0] maximum since reset or clear
0x0A0   READINGS            RO      0             readings taken (wraps)
0x0A4   DROPS               RO      0             beats dropped at the FIFO (wraps)
0x0A8   LOST_COUNT          RO      0             lost-setup events (wraps)
0x0AC   EEPROM_WRITES       RO      0             Write Config/TH/TL transfers (wraps)
0x0B0   MISMATCHES          RO      0             VERIFY reads that differed (wraps)
0x0B4   FIFO_STATUS         RO      0             [4:0] level, [12:8] high-water mark
======  ==================  ======  ============  ===========================================

RW(s) registers are shadows: they read back what was written, and take effect at the
next apply (section 6). Only the listed bits are stored: CONFIG stores R1:R0 only and
always reads CPU = 1 and 1SHOT = 0 (a write of 0x0000000F reads back 0x0000000E, one of
0x00000000 reads back 0x00000002); TH and TL store and read back all 12 bits whatever the
resolution. Counters are 32 bits and wrap.
Register values that follow a reading (TEMP, TEMP_TIME, TEMP_MIN, TEMP_MAX, READINGS,
STATUS.VALID, OVER_TEMP, UNDER_TEMP, the IRQ bits) change in cycle R_19 + 3. The
APPLY_DONE bit is set in the cycle after the apply is taken. PART_CONFIG, PART_TH and
PART_TL change in cycle R_(n-1) + 3 of their read. A dropped beat increments DROPS and
sets the DROP IRQ bit in cycle R_19 + 5 of its reading. The FIFO_STATUS high-water mark
follows the level one cycle later. ``irq_o`` is a flop, high
while any IRQ_STATUS bit is set together with its IRQ_ENABLE bit (it follows the
registers in the same cycle). A W1C write and a new event on the same bit in the same
cycle leave the bit set.

11. Faults
==========

===============================  ==========================  ===================================
fault                            detection                   action
===============================  ==========================  ===================================
readback differs after a write   VERIFY compare (CONFIG      MISMATCHES, write again; fourth
                                 under ``ConfigNvMask``,     failed attempt of a step: FAILED,
                                 TH and TL under the TH/TL   FAILED IRQ; REINIT restarts
                                 mask)
part lost its setup              Read Config after every     LOST IRQ, LOST_COUNT, INIT again,
                                 reading: EEPROM bits        FIRST on the next reading
                                 differ from the byte of
                                 section 5
floating DQ, all-ones reading    0xFFF                       SUSPECT flag and IRQ, forwarded
                                                             and counted; ``over_temp_o``,
                                                             ``under_temp_o`` and their IRQ
                                                             bits unchanged
reading outside -55 .. +125      compare                     RANGE flag and IRQ, forwarded
above HIGH_LIMIT / below         compare with hysteresis     ``over_temp_o`` / ``under_temp_o``,
LOW_LIMIT                                                    OVER_TEMP / UNDER_TEMP IRQ
FIFO full                        stream FIFO                 newest beat dropped, DROPS, DROP
                                                             IRQ, DROP in the next beat
reset during a transfer          asynchronous                RST low, DQ released at once;
                                                             boot wait, then init
===============================  ==========================  ===================================

A floating DQ also reads the configuration as 0xFF, whose EEPROM bits (0xF) differ from
the controller's byte at every resolution (its 1SHOT bit is always 0): it shows as a lost
setup after every reading and INIT then fails its verify reads. Limitation: the
configuration check sees only the EEPROM bits; a power cycle or Software POR that keeps
them but stops conversions is not detected (the part then returns its last or power-up
temperature).

12. Unit interfaces
===================

All units take ``CFG``; struct-typed ports use the package types through type parameters.

``ivory_temp3w_engine`` (``req_t`` = ``t3w_req_t``, ``rsp_t`` = ``t3w_rsp_t``): ``clk_i``,
``rst_ni``; ``req_valid_i``, ``req_ready_o``, ``req_i`` (command, data bits 0/8/12, read,
write data); ``rsp_valid_o``, ``rsp_o`` (read bits, bit 0 first received; zero above the
data width, and zero for a write or command-only transfer); ``t3w_rst_o``, ``t3w_clk_o``,
``t3w_dq_o``, ``t3w_dq_oe_o``, ``t3w_dq_i`` (raw pin).
``req_ready_o`` is high only while the engine is idle and the gap is over; an accepted
request starts at once (RST rises in the next cycle). ``rsp_valid_o`` pulses once per
request, in cycle R_(n-1) + 2.

``ivory_temp3w_ctrl`` (``req_t``, ``rsp_t``, ``beat_t`` = ``t3w_beat_t``): ``clk_i``,
``rst_ni``; ``timebase_i``; ``active_i`` (``t3w_active_t``: resolution R1:R0, TH, TL,
limits, hysteresis); ``apply_req_i``, ``apply_restart_i`` (the shadow R1:R0, TH or TL
differ from the active ones), ``apply_ack_o``, ``reinit_req_i``, ``reinit_ack_o``; the
engine's request and response ports; ``beat_valid_o``, ``beat_o`` (registered);
``reading_o`` (``t3w_reading_t``, valid in the cycle a response is taken: the reading and
its checks, or a register value read from the part); ``event_o`` (``t3w_event_t``,
one-cycle pulses in that same cycle); ``status_o`` (``t3w_status_t``); ``over_temp_o``,
``under_temp_o``.

``ivory_temp3w_fifo`` (``beat_t``): ``clk_i``, ``rst_ni``; ``push_valid_i``, ``push_beat_i``;
``m_axis_tdata_o``, ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tlast_o``; ``drop_o``
(pulse), ``level_o``.

``ivory_temp3w_csr`` (``req_t`` = ``t3w_axil_req_t``, ``rsp_t`` = ``t3w_axil_rsp_t``):
``clk_i``, ``rst_ni``; ``axil_req_i``, ``axil_rsp_o``; ``active_o``; ``apply_req_o``,
``apply_restart_o``, ``apply_ack_i``, ``reinit_req_o``, ``reinit_ack_i``; ``reading_i``,
``event_i``, ``status_i``; ``drop_i``, ``fifo_level_i``; ``irq_o``.

``ivory_temp3w`` (top): flat ports of section 2, ``ivory_reset_sync``, the four units,
wiring only. File list: ``rtl/temp3w/temp3w.f`` (package, ``rtl/common`` wrappers, units).

13. Verification plan
=====================

Tests are written from this specification, not from the RTL (``tests/temp3w/``):
cocotb 2.1 on Verilator with assertions on, from a random initial state, fixed seeds with
readable names, wrapper tops with ``eeprom_wait_cycles`` and ``sample_cycles`` scaled down
(a wrapper keeps ``test_mode_i`` as a port, as the top has it: tied to a constant, the
reset synchronizer's output becomes a flop output that Verilator's lint sees used both as
reset and as data).

- A Python DS1626 model on the pins: command decode on rising CLK, LSB first, read data
  driven after falling edges and released after rising edges, RST low aborts, EEPROM
  config/TH/TL with a busy time (NVB) scaled down by the bench, TH and TL bits below the
  resolution forced to zero (section 5), a temperature register updated by a conversion
  timer, faults: readback corruption (n times), lost setup,
  floating DQ (no drive), values out of range, power cycle.
- A bus monitor: every figure of the table in 4.3 at the default ``clk_div`` (and the
  cycle counts of 4.2), RST low at least 2H + ``eeprom_wait_cycles`` after every write,
  no transfer within ``eeprom_wait_cycles`` of reset, no cycle with both drivers on DQ,
  CLK high whenever RST is low.
- A controller model that predicts every transfer in order, every beat (TIME, TEMP,
  FLAGS, SEQ) and every register value.

Cover points:

====================================================  ========================================
point                                                 expected
====================================================  ========================================
init with all three values equal                      no write transfer; EEPROM_WRITES 0
init with each value differing                        one write per differing value, wait,
                                                      verify; EEPROM_WRITES counts them
verify mismatch 1..3 times, then good                 MISMATCHES, RUN reached
verify mismatch 4 times                               FAILED, FAILED IRQ, no more transfers;
                                                      REINIT recovers
R1:R0 below 12 bits, TH/TL with bits below the        TH/TL written AND the mask, verify
resolution set                                        equal under the mask, RUN reached; no
                                                      write at the next reset
CONFIG written with CPU = 0 or 1SHOT = 1              reads back CPU = 1, 1SHOT = 0; the part
                                                      gets CPU = 1, 1SHOT = 0
readings                                              TIME exactly ``sample_cycles`` apart,
                                                      RST rise 2 cycles after due
lost setup after a reading                            LOST IRQ, INIT, FIRST on next beat
all-ones reading                                      SUSPECT, beat forwarded; with
                                                      ``over_temp_o`` or ``under_temp_o`` set,
                                                      both stay, no alarm IRQ
-55 / +125 degC edges, beyond                         RANGE exactly beyond the limits
alarms with hysteresis, both directions               set/clear thresholds exact, latency
                                                      R_19 + 3, IRQ
FIFO full (tready low), drop-newest, DROP             DROPS, DROP flag on the next beat
APPLY of limits in RUN; of CONFIG/TH/TL               limits next reading; INIT restarts
APPLY or REINIT during INIT                           taken after INIT
unmapped address, strobes, AW/W order                 SLVERR, per-byte writes
reset at random points of a transfer                  RST low and DQ released at once; boot
                                                      wait; init again
====================================================  ========================================

14. Known issues
================

See the known-issues list in the README; it is the one list kept for the project.
