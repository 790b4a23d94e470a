// Definitions of the I2C accelerometer sequencer: its configuration struct and default, the
// I2C bit engine's request and response, the I2C sensor configuration and event types, the
// register offsets and fields it adds to the SPI sequencer's map, and the I2C defaults.
// Not every unit or configuration uses every constant.
// verilator lint_off UNUSEDPARAM
package ivory_accel_i2c_pkg;

  import ivory_accel_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  // The one configuration struct of the block. Every I2C unit takes it as parameter CFG.
  typedef struct packed {
    int unsigned num_sensors;      // sensor slots on the bus, 1..8
    int unsigned scl_low_cycles;   // L: SCL low phase, counted from the master's falling edge
    int unsigned scl_high_cycles;  // Hc: SCL high phase, counted from SCL seen high
    int unsigned glitch_cycles;    // consecutive synchronized high samples that qualify INT
    int unsigned watchdog_cycles;  // cycles without data-ready before a sensor is stale
    int unsigned fifo_depth;       // sample FIFO entries, 2..32
    int unsigned stretch_limit;    // cycles SCL may stay low after release before the bus is stuck
  } i2c_cfg_t;

  localparam i2c_cfg_t I2cCfgDefault = '{
      num_sensors: 2,
      scl_low_cycles: 80,
      scl_high_cycles: 45,
      glitch_cycles: 8,
      watchdog_cycles: 125000,
      fifo_depth: 16,
      stretch_limit: 50000
  };

  // Legal ranges, at 50 MHz, with margin for the line transitions (specification, section 4.6):
  // t_LOW 1.3 us (65 cycles) with 300 ns (15 cycles) for the master's own SCL fall;
  // t_HD;STA and t_HIGH 0.6 us with a 300 ns transition; t_VD;DAT 0.9 us with the data change
  // Q + 2 cycles after the SCL fall and a 300 ns transition; a period of at least 2.5 us
  // (400 kHz). The defaults, L 80 and Hc 45, sit at the ends of the first two ranges and keep
  // the period at L + Hc + 2 = 127 cycles.
  localparam int unsigned MinSclLowCycles = 80;
  localparam int unsigned MaxSclLowCycles = 115;
  localparam int unsigned MinSclHighCycles = 45;
  localparam int unsigned MinSclPeriodCycles = 125;
  localparam int unsigned MinStretchLimit = 16;

  // ---------------------------------------------------------------------------------------------
  // Named constants
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned I2cAddrW = 7;  // 7-bit device addresses
  localparam int unsigned MaxAckBytes = 2 + MaxBurstBytes;  // bytes the master sends at most
  localparam int unsigned BusClearClocks = 9;  // SCL clocks of a bus clear at most
  localparam int unsigned PollPeriodDefaultI2c = 62500;  // 800 Hz at 50 MHz
  // Stuck-INT window after a completed read (specification, section 8). The response comes
  // at the edge at which the master releases SDA for the STOP, and a target clears data-ready
  // only once it sees the STOP on the wire. The window's last cycle shows INT through its
  // synchronizer (SyncStages, 2 cycles) as the pin was 50 cycles after that edge: the two
  // cycles from the response to the window's first cycle make up for the synchronizer. A
  // Fast-mode SDA rise (300 ns from 30 % to 70 %) reaches 70 % about 430 ns after the release
  // with a pull-up, which leaves about 28 cycles (560 ns) for the target's INT fall after it
  // saw the STOP. Passed as sclk_div: even and at least MinSclkDiv, as the controller checks.
  localparam int unsigned StuckWindowCycles = 50;

  // ADXL345 device addresses (ADXL345 data sheet, I2C section).
  localparam logic [I2cAddrW-1:0] AdxlAddrAltLow = 7'h53;  // ALT ADDRESS pin low
  localparam logic [I2cAddrW-1:0] AdxlAddrAltHigh = 7'h1D;  // ALT ADDRESS pin high

  // Default init table values for I2C, in the order they are written.
  localparam logic [7:0] InitDataFormatI2c = 8'h0F;  // I2C, full resolution, left, 16 g
  localparam logic [7:0] InitPowerCtlI2c = 8'h08;  // measure
  localparam logic [7:0] InitBwRateI2c = 8'h0D;  // 800 Hz output data rate
  localparam logic [7:0] InitIntEnableI2c = 8'h80;  // DATA_READY interrupt enabled

  // ---------------------------------------------------------------------------------------------
  // I2C bit engine request and response
  // ---------------------------------------------------------------------------------------------

  // The command is the SPI package's, so a sensor controller's request passes through
  // unchanged; the register byte on the wire is {2'b00, cmd.addr}.
  typedef struct packed {
    logic [SensorIdxW-1:0] sensor;    // slot index, returned in the response
    logic [I2cAddrW-1:0]   dev_addr;  // 7-bit device address
    spi_cmd_t              cmd;       // read, first register, 1..MaxBurstBytes bytes, write bytes
  } i2c_req_t;

  typedef enum logic [1:0] {
    I2cErrNone     = 2'd0,
    I2cErrAddrNack = 2'd1,  // device address not acknowledged (either direction)
    I2cErrDataNack = 2'd2,  // register byte or a write data byte not acknowledged
    I2cErrBusStuck = 2'd3   // SCL held low past stretch_limit, or SDA held low after a bus clear
  } i2c_err_e;

  typedef struct packed {
    logic [SensorIdxW-1:0]         sensor;
    logic                          read;
    logic [MaxBurstBytes-1:0][7:0] rdata;   // byte 0 first received; bytes not read are zero
    // Bit i: the target acknowledged the i-th byte the master sent (0 address + W, 1 register,
    // then the write data bytes, or 2 address + R); bits not reached are zero.
    logic [MaxAckBytes-1:0]        ack;
    i2c_err_e                      err;
  } i2c_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Types passed to the reused units in place of the SPI block's
  // ---------------------------------------------------------------------------------------------

  // What a sensor controller receives with done: the engine response's error and read bytes.
  typedef struct packed {
    i2c_err_e                      err;
    logic [MaxBurstBytes-1:0][7:0] rdata;
  } i2c_done_t;

  // One sensor's configuration as the register block holds it: the SPI block's fields and the
  // device address.
  typedef struct packed {
    logic [I2cAddrW-1:0]           dev_addr;
    logic                          enable;
    logic                          force_poll;
    logic [PollPeriodW-1:0]        poll_period;
    init_entry_t [InitEntries-1:0] init_table;
  } i2c_sensor_cfg_t;

  // One-cycle event pulses from one sensor controller: the SPI block's and a NACK.
  typedef struct packed {
    logic         nack;       // a transfer of this sensor was not acknowledged
    logic sample;             // a DATA read was granted (sample counter)
    logic         stale;      // watchdog expired
    logic         stuck;      // INT still high after a completed read
    logic         failed;     // init gave up after the last retry
    logic         init_done;  // init table verified, streaming starts
  } i2c_sensor_event_t;

  // ---------------------------------------------------------------------------------------------
  // Register map additions (byte offsets) and changed read-only values
  // ---------------------------------------------------------------------------------------------

  localparam logic [31:0] IdValueI2c = 32'h4143_4932;  // "ACI2"

  localparam logic [AxilAddrW-1:0] RegBusStatus = 12'h030;
  localparam logic [AxilAddrW-1:0] RegBusClearCount = 12'h034;
  localparam logic [AxilAddrW-1:0] RegBusStuckCount = 12'h038;
  localparam logic [AxilAddrW-1:0] RegI2cTiming = 12'h03C;
  localparam logic [AxilAddrW-1:0] RegStretchLimit = 12'h048;

  localparam logic [AxilAddrW-1:0] SensDeviceAddr = 12'h038;
  localparam logic [AxilAddrW-1:0] SensNackCount = 12'h03C;

  // BUS_STATUS fields.
  localparam int unsigned BusStatusStuck = 0;  // sticky, write one to clear
  localparam int unsigned BusStatusScl = 8;  // synchronized SCL level, live
  localparam int unsigned BusStatusSda = 9;  // synchronized SDA level, live

  // I2C_TIMING fields (low 8 bits of each configuration value).
  localparam int unsigned TimingSclLowLsb = 0;
  localparam int unsigned TimingSclHighLsb = 8;

  // SENSOR_STATUS field added to the SPI block's.
  localparam int unsigned StatusNack = 11;  // sticky, write one to clear

  // IRQ_STATUS / IRQ_ENABLE bits added to the SPI block's six.
  localparam int unsigned IrqNack = 6;
  localparam int unsigned IrqBusClear = 7;
  localparam int unsigned IrqBusStuck = 8;
  localparam int unsigned IrqCountI2c = 9;

  // ---------------------------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------------------------

  // One sensor's init table for I2C: four writes, each read back under mask 0xFF.
  function automatic init_entry_t [InitEntries-1:0] default_init_table_i2c();
    init_entry_t [InitEntries-1:0] table_value;
    table_value = '0;
    table_value[0] = '{
        enable: 1'b1,
        addr: AdxlDataFormat,
        data: InitDataFormatI2c,
        mask: 8'hFF
    };
    table_value[1] = '{enable: 1'b1, addr: AdxlPowerCtl, data: InitPowerCtlI2c, mask: 8'hFF};
    table_value[2] = '{enable: 1'b1, addr: AdxlBwRate, data: InitBwRateI2c, mask: 8'hFF};
    table_value[3] = '{enable: 1'b1, addr: AdxlIntEnable, data: InitIntEnableI2c, mask: 8'hFF};
    return table_value;
  endfunction

  // Reset device address of a slot: the two ADXL345 addresses, alternating.
  function automatic logic [I2cAddrW-1:0] default_dev_addr(input int unsigned slot);
    return (slot % 2 == 0) ? AdxlAddrAltLow : AdxlAddrAltHigh;
  endfunction

  // Device addresses an ADXL345 offers (ALT ADDRESS low or high): the slots whose reset
  // DEVICE_ADDR is unique on the bus.
  localparam int unsigned AdxlAddrCount = 2;

  // Reset ENABLE, bit s for slot s: slots 0 and 1 only. Slots 2..7 reset to the addresses of
  // slots 0 and 1 and start disabled, so they reach no part before software sets their
  // DEVICE_ADDR and enables them (specification, section 6).
  function automatic logic [MaxSensors-1:0] default_enable_i2c();
    logic [MaxSensors-1:0] value;
    for (int slot = 0; slot < MaxSensors; slot++) begin
      value[slot] = (slot < AdxlAddrCount);
    end
    return value;
  endfunction

  // The SPI configuration struct the reused units take, derived from the I2C one. The sensor
  // controller uses sclk_div only for its stuck-INT window. The bus timing fields belong to the
  // I2C engine alone, so this function reads only part of its argument.
  // verilator lint_off UNUSEDSIGNAL
  function automatic accel_cfg_t seq_cfg(input i2c_cfg_t cfg);
    accel_cfg_t value;
    value.num_sensors = cfg.num_sensors;
    value.sclk_div = StuckWindowCycles;
    value.glitch_cycles = cfg.glitch_cycles;
    value.watchdog_cycles = cfg.watchdog_cycles;
    value.fifo_depth = cfg.fifo_depth;
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CONFIG register fields of the I2C block (specification, section 6): [23:16], SCLK_DIV in the
  // SPI block, is zero.
  localparam int unsigned ConfigNumSensorsLsbI2c = 0;
  localparam int unsigned ConfigNumSensorsWI2c = 4;
  localparam int unsigned ConfigFifoDepthLsbI2c = 8;
  localparam int unsigned ConfigGlitchLsbI2c = 24;
  localparam int unsigned ConfigFieldWI2c = 8;

  // Read-only words of the register block, from the configuration. CONFIG and I2C_TIMING show
  // the low bits of each value; the bus timing and STRETCH_LIMIT are not part of CONFIG.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AxilDataW-1:0] config_value_i2c(input i2c_cfg_t cfg);
    logic [AxilDataW-1:0] word;
    word = '0;
    word[ConfigNumSensorsLsbI2c+:ConfigNumSensorsWI2c] = cfg.num_sensors[ConfigNumSensorsWI2c-1:0];
    word[ConfigFifoDepthLsbI2c+:ConfigFieldWI2c] = cfg.fifo_depth[ConfigFieldWI2c-1:0];
    word[ConfigGlitchLsbI2c+:ConfigFieldWI2c] = cfg.glitch_cycles[ConfigFieldWI2c-1:0];
    return word;
  endfunction

  function automatic logic [AxilDataW-1:0] i2c_timing_value(input i2c_cfg_t cfg);
    logic [AxilDataW-1:0] word;
    word = '0;
    word[TimingSclLowLsb+:ConfigFieldWI2c] = cfg.scl_low_cycles[ConfigFieldWI2c-1:0];
    word[TimingSclHighLsb+:ConfigFieldWI2c] = cfg.scl_high_cycles[ConfigFieldWI2c-1:0];
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
// verilator lint_on UNUSEDPARAM
