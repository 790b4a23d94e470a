// Shared definitions of the ivory-accel sequencer: the configuration struct and its default,
// the request/response structs between units, the sample beat layout, flag bits, register
// offsets and the ADXL345 register addresses the block uses.
// Not every unit or configuration uses every shared constant.
// verilator lint_off UNUSEDPARAM
package ivory_accel_pkg;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  // The one configuration struct. Every unit takes it as parameter CFG.
  typedef struct packed {
    int unsigned num_sensors;      // sensors on the bus, 1..8
    int unsigned sclk_div;         // clk_i cycles per SCLK period, even, 6..254
    int unsigned glitch_cycles;    // consecutive synchronized high samples that qualify INT, 1..255
    int unsigned watchdog_cycles;  // cycles without data-ready before a sensor is stale
    int unsigned fifo_depth;       // sample FIFO entries, 2..32
  } accel_cfg_t;

  localparam accel_cfg_t AccelCfgDefault = '{
      num_sensors: 4,
      sclk_div: 12,
      glitch_cycles: 8,
      watchdog_cycles: 31250,
      fifo_depth: 16
  };

  // Legal ranges, checked at elaboration by ivory_accel_seq. The upper limits of SCLK_DIV
  // and GLITCH_CYCLES are those of their 8-bit fields in the CONFIG register.
  localparam int unsigned MaxSensors = 8;
  localparam int unsigned MinSclkDiv = 6;
  localparam int unsigned MaxSclkDiv = 254;
  localparam int unsigned MinGlitchCycles = 1;
  localparam int unsigned MaxGlitchCycles = 255;
  localparam int unsigned MinFifoDepth = 2;
  localparam int unsigned MaxFifoDepth = 32;

  // ---------------------------------------------------------------------------------------------
  // Named constants (not configuration knobs)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned SensorIdxW = 3;  // index of one of MaxSensors sensors
  localparam int unsigned SyncStages = 2;  // depth of every input synchronizer
  localparam int unsigned TimeW = 32;  // time base and timestamp width
  localparam int unsigned MaxBurstBytes = 6;  // longest SPI data phase (one sample)
  localparam int unsigned BurstCountW = 3;  // holds 1..MaxBurstBytes
  localparam int unsigned SpiAddrW = 6;  // ADXL345 register address width
  localparam int unsigned InitEntries = 8;  // init table entries per sensor
  localparam int unsigned InitIdxW = 3;
  localparam int unsigned InitRetries = 3;  // retries after the first failed attempt
  localparam int unsigned AttemptW = 3;  // holds 0..InitRetries+1
  localparam int unsigned PollPeriodW = 24;  // timed-polling period in cycles
  localparam int unsigned PollPeriodDefault = 15625;  // 3200 Hz at 50 MHz
  localparam int unsigned MaintAgeDefault = 15625;  // MAINT wait before it goes first (cycles)
  localparam int unsigned BeatW = 128;  // AXI4-Stream data width
  localparam int unsigned AxilAddrW = 12;  // AXI4-Lite byte address width
  localparam int unsigned AxilDataW = 32;

  // ---------------------------------------------------------------------------------------------
  // ADXL345 registers (ADXL345 data sheet, register map)
  // ---------------------------------------------------------------------------------------------

  localparam logic [SpiAddrW-1:0] AdxlBwRate = 6'h2C;
  localparam logic [SpiAddrW-1:0] AdxlPowerCtl = 6'h2D;
  localparam logic [SpiAddrW-1:0] AdxlIntEnable = 6'h2E;
  localparam logic [SpiAddrW-1:0] AdxlDataFormat = 6'h31;
  localparam logic [SpiAddrW-1:0] AdxlDataX0 = 6'h32;

  // Default init table values, in the order they are written.
  localparam logic [7:0] InitDataFormat = 8'h4F;  // 3-wire SPI, full resolution, left, 16 g
  localparam logic [7:0] InitPowerCtl = 8'h08;  // measure
  localparam logic [7:0] InitBwRate = 8'hFF;  // 3200 Hz output data rate
  localparam logic [7:0] InitIntEnable = 8'h80;  // DATA_READY interrupt enabled

  // Default readback masks: the bits each register implements (ADXL345 data sheet, register
  // definitions). The others read zero, so BW_RATE written 0xFF reads back 0x1F.
  localparam logic [7:0] InitMaskDataFormat = 8'hEF;  // bit 4 reads zero
  localparam logic [7:0] InitMaskPowerCtl = 8'h3F;  // bits 7:6 read zero
  localparam logic [7:0] InitMaskBwRate = 8'h1F;  // bits 7:5 read zero
  localparam logic [7:0] InitMaskIntEnable = 8'hFF;  // all bits implemented

  // ---------------------------------------------------------------------------------------------
  // SPI bit engine request and response
  // ---------------------------------------------------------------------------------------------

  // The transfer itself, without the sensor index. Byte 0 is the first byte on the wire.
  typedef struct packed {
    logic                          read;    // 1: read (R/W = 1), 0: write
    logic [SpiAddrW-1:0]           addr;    // first register of the burst
    logic [BurstCountW-1:0]        nbytes;  // data bytes, 1..MaxBurstBytes
    logic [MaxBurstBytes-1:0][7:0] wdata;   // write bytes; ignored for reads
  } spi_cmd_t;

  typedef struct packed {
    logic [SensorIdxW-1:0] sensor;  // which nCS to drive low
    spi_cmd_t              cmd;
  } spi_req_t;

  typedef struct packed {
    logic [SensorIdxW-1:0]         sensor;
    logic                          read;
    logic [MaxBurstBytes-1:0][7:0] rdata;   // byte 0 first received; unused bytes zero
  } spi_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Sensor controller to scheduler
  // ---------------------------------------------------------------------------------------------

  typedef enum logic {
    ClassMaint = 1'b0,  // init writes and readbacks
    ClassData  = 1'b1   // sample reads, interrupt driven or polled
  } req_class_e;

  // Frame metadata, captured by the scheduler when a DATA request is granted.
  typedef struct packed {
    logic [TimeW-1:0] timestamp;
    logic [7:0]       flags;      // FlagSuspect and FlagDrop are added downstream
    logic [7:0]       seq;
    logic [7:0]       format;
  } frame_meta_t;

  typedef struct packed {
    req_class_e  cls;
    spi_cmd_t    cmd;
    frame_meta_t meta;  // meaningful for ClassData only
  } sensor_req_t;

  // A finished DATA read on its way to the frame builder.
  typedef struct packed {
    logic [SensorIdxW-1:0]         sensor;
    frame_meta_t                   meta;
    logic [MaxBurstBytes-1:0][7:0] rdata;
  } frame_req_t;

  // ---------------------------------------------------------------------------------------------
  // Sample beat (AXI4-Stream tdata), least significant field last
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0]           reserved_hi;  // [127:112] zero
    logic [15:0]           z;            // [111:96]
    logic [15:0]           y;            // [95:80]
    logic [15:0]           x;            // [79:64]
    logic [7:0]            format;       // [63:56]
    logic [7:0]            seq;          // [55:48]
    logic [7:0]            flags;        // [47:40]
    logic [4:0]            reserved_lo;  // [39:35] zero
    logic [SensorIdxW-1:0] sensor;       // [34:32]
    logic [TimeW-1:0]      timestamp;    // [31:0]
  } sample_beat_t;

  // Flag bit positions inside sample_beat_t.flags.
  localparam int unsigned FlagDrop = 0;  // samples were dropped at the FIFO before this one
  localparam int unsigned FlagSuspect = 1;  // all six data bytes read 0xFF
  localparam int unsigned FlagPolled = 2;  // taken by timed polling
  localparam int unsigned FlagOverrun = 3;  // a second data-ready qualified before the read
  localparam int unsigned FlagFirst = 4;  // first sample after this sensor's init

  // A sample beat as the stream FIFO stores it: only the bits that vary. The reserved fields
  // and flag bits [7:5] are zero in every beat and are rebuilt as zeros at tdata.
  typedef struct packed {
    logic [15:0]           z;
    logic [15:0]           y;
    logic [15:0]           x;
    logic [7:0]            format;
    logic [7:0]            seq;
    logic [FlagFirst:0]    flags;      // DROP .. FIRST
    logic [SensorIdxW-1:0] sensor;
    logic [TimeW-1:0]      timestamp;
  } sample_store_t;

  // ---------------------------------------------------------------------------------------------
  // Configuration held by the register block (active copy), per sensor
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic                enable;  // entry is written and read back
    logic [SpiAddrW-1:0] addr;
    logic [7:0]          data;
    logic [7:0]          mask;    // readback compare mask
  } init_entry_t;

  typedef struct packed {
    logic                          enable;       // ENABLE mask bit
    logic                          force_poll;   // MODE bit
    logic [PollPeriodW-1:0]        poll_period;  // cycles
    init_entry_t [InitEntries-1:0] init_table;
  } sensor_cfg_t;

  // Sensor controller states, as reported in SENSOR_STATUS.STATE.
  typedef enum logic [2:0] {
    SensDisabled = 3'd0,
    SensInit     = 3'd1,
    SensRun      = 3'd2,
    SensPoll     = 3'd3,
    SensFailed   = 3'd4
  } sensor_state_e;

  // Status levels from one sensor controller to the register block.
  typedef struct packed {
    sensor_state_e       state;
    logic [AttemptW-1:0] attempts;  // failed init attempts since the last (re)start
    logic [7:0]          format;    // DATA_FORMAT value last written and verified
  } sensor_status_t;

  // One-cycle event pulses from one sensor controller to the register block.
  typedef struct packed {
    logic sample;    // a DATA read was granted (sample counter)
    logic stale;     // watchdog expired
    logic stuck;     // INT still high after a read and its re-read
    logic failed;    // init gave up after the last retry
    logic init_done; // init table verified, streaming starts
  } sensor_event_t;

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite request and response (flat top-level ports are packed into these)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [AxilAddrW-1:0]   awaddr;
    logic [2:0]             awprot;
    logic                   awvalid;
    logic [AxilDataW-1:0]   wdata;
    logic [AxilDataW/8-1:0] wstrb;
    logic                   wvalid;
    logic                   bready;
    logic [AxilAddrW-1:0]   araddr;
    logic [2:0]             arprot;
    logic                   arvalid;
    logic                   rready;
  } axil_req_t;

  typedef struct packed {
    logic                 awready;
    logic                 wready;
    logic [1:0]           bresp;
    logic                 bvalid;
    logic                 arready;
    logic [AxilDataW-1:0] rdata;
    logic [1:0]           rresp;
    logic                 rvalid;
  } axil_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // ---------------------------------------------------------------------------------------------
  // Register map (byte offsets). Per-sensor registers: SensorBase + s * SensorStride + offset.
  // ---------------------------------------------------------------------------------------------

  localparam logic [31:0] IdValue = 32'h4143_5351;  // "ACSQ"
  localparam logic [31:0] VersionValue = 32'h0001_0001;  // major 1, minor 1

  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrW-1:0] RegConfig = 12'h008;
  localparam logic [AxilAddrW-1:0] RegWatchdogCfg = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegApply = 12'h010;
  localparam logic [AxilAddrW-1:0] RegReinit = 12'h014;
  localparam logic [AxilAddrW-1:0] RegTimebase = 12'h018;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [AxilAddrW-1:0] RegFifoStatus = 12'h028;
  localparam logic [AxilAddrW-1:0] RegDropCount = 12'h02C;
  localparam logic [AxilAddrW-1:0] RegEnable = 12'h040;
  localparam logic [AxilAddrW-1:0] RegMode = 12'h044;

  localparam logic [AxilAddrW-1:0] SensorBase = 12'h100;
  localparam logic [AxilAddrW-1:0] SensorStride = 12'h040;
  localparam logic [AxilAddrW-1:0] SensInitTable = 12'h000;  // eight entries, 4 bytes apart
  localparam logic [AxilAddrW-1:0] SensPollPeriod = 12'h020;
  localparam logic [AxilAddrW-1:0] SensStatus = 12'h024;
  localparam logic [AxilAddrW-1:0] SensFormat = 12'h028;
  localparam logic [AxilAddrW-1:0] SensSamples = 12'h02C;
  localparam logic [AxilAddrW-1:0] SensDrops = 12'h030;
  localparam logic [AxilAddrW-1:0] SensWatchdogEvents = 12'h034;

  // IRQ_STATUS / IRQ_ENABLE bits.
  localparam int unsigned IrqFailed = 0;
  localparam int unsigned IrqStale = 1;
  localparam int unsigned IrqStuck = 2;
  localparam int unsigned IrqDrop = 3;
  localparam int unsigned IrqSuspect = 4;
  localparam int unsigned IrqApplyDone = 5;
  localparam int unsigned IrqCount = 6;

  // SENSOR_STATUS fields.
  localparam int unsigned StatusStateLsb = 0;  // [2:0] sensor_state_e
  localparam int unsigned StatusStale = 4;  // sticky, write one to clear
  localparam int unsigned StatusStuck = 5;  // sticky, write one to clear
  localparam int unsigned StatusFailed = 6;  // sticky, write one to clear
  localparam int unsigned StatusSuspect = 7;  // sticky, write one to clear
  localparam int unsigned StatusAttemptsLsb = 8;  // [10:8] attempt count

  // Init table entry register fields.
  localparam int unsigned EntryDataLsb = 0;  // [7:0]
  localparam int unsigned EntryMaskLsb = 8;  // [15:8]
  localparam int unsigned EntryAddrLsb = 16;  // [21:16]
  localparam int unsigned EntryEnable = 31;

  // Reset value of one sensor's init table: the four writes of the requirements, each read
  // back under the mask of the bits its register implements; the other entries disabled.
  function automatic init_entry_t [InitEntries-1:0] default_init_table();
    init_entry_t [InitEntries-1:0] table_value;
    table_value = '0;
    table_value[0] = '{
        enable: 1'b1,
        addr: AdxlDataFormat,
        data: InitDataFormat,
        mask: InitMaskDataFormat
    };
    table_value[1] = '{
        enable: 1'b1,
        addr: AdxlPowerCtl,
        data: InitPowerCtl,
        mask: InitMaskPowerCtl
    };
    table_value[2] = '{enable: 1'b1, addr: AdxlBwRate, data: InitBwRate, mask: InitMaskBwRate};
    table_value[3] = '{
        enable: 1'b1,
        addr: AdxlIntEnable,
        data: InitIntEnable,
        mask: InitMaskIntEnable
    };
    return table_value;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
