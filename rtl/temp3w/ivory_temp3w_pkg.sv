// Shared definitions of the DS1626 3-wire thermometer controller: the configuration struct
// and its default, the DS1626 command set, request/response structs between the units,
// the stream beat layout, flag and IRQ bits and the register offsets.
// Not every unit or configuration uses every shared constant.
// verilator lint_off UNUSEDPARAM
package ivory_temp3w_pkg;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  // The one configuration struct. Every unit takes it as parameter CFG.
  typedef struct packed {
    int unsigned clk_div;             // clk_i cycles per CLK period, even, 30..1000
    int unsigned sample_cycles;       // cycles between readings on timebase_i
    int unsigned eeprom_wait_cycles;  // wait after an EEPROM write and after reset
    int unsigned fifo_depth;          // stream FIFO entries, 2..16
  } temp3w_cfg_t;

  // 1 MHz CLK; 750 ms, the 12-bit conversion time tTC; 10 ms, the EEPROM write time tWR.
  localparam temp3w_cfg_t Temp3wCfgDefault = '{
      clk_div: 50,
      sample_cycles: 37_500_000,
      eeprom_wait_cycles: 500_000,
      fifo_depth: 4
  };

  // Legal ranges, checked at elaboration by ivory_temp3w. The minimum divider keeps CLK low
  // and high times above the data sheet's 285 ns and CLK under its 1.75 MHz.
  localparam int unsigned MinClkDiv = 30;
  localparam int unsigned MaxClkDiv = 1000;
  // A reading and its configuration read take 80 half periods plus a few cycles.
  localparam int unsigned MinSamplePerClkDiv = 64;
  localparam int unsigned MaxSampleCycles = 32'd1 << 30;
  localparam int unsigned MaxEepromWaitCycles = 32'd1 << 26;
  localparam int unsigned MinFifoDepth = 2;
  localparam int unsigned MaxFifoDepth = 16;

  // ---------------------------------------------------------------------------------------------
  // Named constants (not configuration knobs)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned SyncStages = 2;  // depth of the DQ synchronizer
  // Cycles after the last command bit's rising edge before a read releases DQ: 80 ns, above
  // the part's 40 ns hold time and far before it drives at the next falling edge.
  localparam int unsigned DqReleaseCycles = 4;
  localparam int unsigned InitRetries = 3;  // retries after the first failed attempt
  localparam int unsigned AttemptW = 3;  // holds 0..InitRetries+1
  localparam int unsigned TempW = 12;  // temperature, TH and TL width
  localparam int unsigned TimeW = 32;  // time base and timestamp width
  localparam int unsigned BeatW = 64;  // AXI4-Stream data width
  localparam int unsigned LevelW = 5;  // FIFO level, 0..MaxFifoDepth
  localparam int unsigned AxilAddrW = 12;  // AXI4-Lite byte address width
  localparam int unsigned AxilDataW = 32;

  // ---------------------------------------------------------------------------------------------
  // DS1626 command set and registers (data sheet, Command Set, Configuration Register)
  // ---------------------------------------------------------------------------------------------

  localparam logic [7:0] CmdStartConvert = 8'h51;
  localparam logic [7:0] CmdReadTemp = 8'hAA;
  localparam logic [7:0] CmdReadTh = 8'hA1;
  localparam logic [7:0] CmdReadTl = 8'hA2;
  localparam logic [7:0] CmdWriteTh = 8'h01;
  localparam logic [7:0] CmdWriteTl = 8'h02;
  localparam logic [7:0] CmdReadConfig = 8'hAC;
  localparam logic [7:0] CmdWriteConfig = 8'h0C;

  // R1, R0, CPU and 1SHOT are the EEPROM bits of the configuration register.
  localparam int unsigned ConfigNvW = 4;
  localparam logic [7:0] ConfigNvMask = 8'h0F;

  // Reset values of the shadow and active settings: 12-bit resolution, stand-alone mode off,
  // continuous conversion; TH +125 degC and TL -55 degC; limits at the part's range.
  localparam logic [ConfigNvW-1:0] ConfigDefault = 4'hE;
  localparam logic [TempW-1:0] ThDefault = 12'h7D0;
  localparam logic [TempW-1:0] TlDefault = 12'hC90;
  localparam logic [15:0] HighLimitDefault = 16'h07D0;
  localparam logic [15:0] LowLimitDefault = 16'hFC90;
  localparam logic [TempW-1:0] HysteresisDefault = 12'h010;

  // The part's range, -55 .. +125 degC in 1/16 degC.
  localparam logic signed [TempW-1:0] RangeMin = -12'sd880;
  localparam logic signed [TempW-1:0] RangeMax = 12'sd2000;
  localparam logic [TempW-1:0] ReadingAllOnes = '1;

  // ---------------------------------------------------------------------------------------------
  // Bit engine request and response
  // ---------------------------------------------------------------------------------------------

  // Data phase after the command byte.
  typedef enum logic [1:0] {
    LenNone = 2'd0,  // command only
    Len8    = 2'd1,  // 8 data bits
    Len12   = 2'd2   // 12 data bits
  } t3w_len_e;

  typedef struct packed {
    logic [7:0]       cmd;    // command byte, bit 0 first on DQ
    t3w_len_e         len;
    logic             read;   // 1: the part drives the data phase
    logic [TempW-1:0] wdata;  // write data, bit 0 first; ignored for reads
  } t3w_req_t;

  typedef struct packed {
    logic [TempW-1:0] rdata;  // read bits, bit 0 first received; zero above the data width
  } t3w_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Controller, register block and stream
  // ---------------------------------------------------------------------------------------------

  // Active settings, copied from the shadows at an apply.
  typedef struct packed {
    logic [ConfigNvW-1:0] config_nv;
    logic [TempW-1:0]     th;
    logic [TempW-1:0]     tl;
    logic [15:0]          high_limit;  // signed, 1/16 degC
    logic [15:0]          low_limit;   // signed, 1/16 degC
    logic [TempW-1:0]     hysteresis;  // unsigned, 1/16 degC
  } t3w_active_t;

  // Controller state as reported in STATUS.STATE.
  typedef enum logic [1:0] {
    StateBoot   = 2'd0,
    StateInit   = 2'd1,
    StateRun    = 2'd2,
    StateFailed = 2'd3
  } t3w_state_e;

  // Init step as reported in STATUS.STEP.
  typedef enum logic [1:0] {
    StepConfig = 2'd0,
    StepTh     = 2'd1,
    StepTl     = 2'd2
  } t3w_step_e;

  typedef struct packed {
    t3w_state_e          state;
    t3w_step_e           step;
    logic [AttemptW-1:0] attempts;    // failed verify reads of the current step
    logic                over_temp;
    logic                under_temp;
  } t3w_status_t;

  // A value read from the part, valid in the cycle the controller takes the response.
  typedef struct packed {
    logic             temp_valid;    // a temperature reading
    logic             config_valid;  // a Read Config result
    logic             th_valid;      // a Read TH result
    logic             tl_valid;      // a Read TL result
    logic [TempW-1:0] value;         // the bits read; Read Config in [7:0]
    logic [TimeW-1:0] timestamp;     // temperature readings: the due time
    logic             suspect;       // temperature reading all ones
    logic             out_of_range;  // temperature reading outside -55 .. +125 degC
  } t3w_reading_t;

  // One-cycle events from the controller, in the cycle it takes a response.
  typedef struct packed {
    logic failed;        // a step failed its last verify read
    logic lost;          // the configuration read showed a lost setup
    logic out_of_range;  // RANGE reading
    logic over_rise;     // over_temp_o rises
    logic under_rise;    // under_temp_o rises
    logic suspect;       // SUSPECT reading
    logic eeprom_write;  // a write transfer finished
    logic mismatch;      // a verify read differed
  } t3w_event_t;

  // Stream beat (AXI4-Stream tdata), least significant field last.
  typedef struct packed {
    logic [7:0]       seq;        // [63:56]
    logic [7:0]       flags;      // [55:48]
    logic [15:0]      temp;       // [47:32] sign-extended 12-bit reading
    logic [TimeW-1:0] timestamp;  // [31:0]
  } t3w_beat_t;

  // Flag bit positions inside t3w_beat_t.flags.
  localparam int unsigned FlagDrop = 0;  // beats were dropped at the FIFO before this one
  localparam int unsigned FlagSuspect = 1;  // reading all ones
  localparam int unsigned FlagRange = 2;  // reading outside the part's range
  localparam int unsigned FlagFirst = 3;  // first reading after an init
  localparam int unsigned FlagOver = 4;  // over_temp_o after this reading
  localparam int unsigned FlagUnder = 5;  // under_temp_o after this reading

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
  } t3w_axil_req_t;

  typedef struct packed {
    logic                 awready;
    logic                 wready;
    logic [1:0]           bresp;
    logic                 bvalid;
    logic                 arready;
    logic [AxilDataW-1:0] rdata;
    logic [1:0]           rresp;
    logic                 rvalid;
  } t3w_axil_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // ---------------------------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------------------------

  localparam logic [31:0] IdValue = 32'h5433_5743;  // "T3WC"
  localparam logic [31:0] VersionValue = 32'h0001_0000;  // major 1, minor 0

  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrW-1:0] RegParams = 12'h008;
  localparam logic [AxilAddrW-1:0] RegSampleCycles = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegEepromWait = 12'h010;
  localparam logic [AxilAddrW-1:0] RegControl = 12'h014;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h018;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [AxilAddrW-1:0] RegConfig = 12'h040;
  localparam logic [AxilAddrW-1:0] RegTh = 12'h044;
  localparam logic [AxilAddrW-1:0] RegTl = 12'h048;
  localparam logic [AxilAddrW-1:0] RegHighLimit = 12'h04C;
  localparam logic [AxilAddrW-1:0] RegLowLimit = 12'h050;
  localparam logic [AxilAddrW-1:0] RegHysteresis = 12'h054;
  localparam logic [AxilAddrW-1:0] RegPartConfig = 12'h060;
  localparam logic [AxilAddrW-1:0] RegPartTh = 12'h064;
  localparam logic [AxilAddrW-1:0] RegPartTl = 12'h068;
  localparam logic [AxilAddrW-1:0] RegTemp = 12'h080;
  localparam logic [AxilAddrW-1:0] RegTempTime = 12'h084;
  localparam logic [AxilAddrW-1:0] RegTempMin = 12'h088;
  localparam logic [AxilAddrW-1:0] RegTempMax = 12'h08C;
  localparam logic [AxilAddrW-1:0] RegReadings = 12'h0A0;
  localparam logic [AxilAddrW-1:0] RegDrops = 12'h0A4;
  localparam logic [AxilAddrW-1:0] RegLostCount = 12'h0A8;
  localparam logic [AxilAddrW-1:0] RegEepromWrites = 12'h0AC;
  localparam logic [AxilAddrW-1:0] RegMismatches = 12'h0B0;
  localparam logic [AxilAddrW-1:0] RegFifoStatus = 12'h0B4;

  // CONTROL bits.
  localparam int unsigned CtrlApply = 0;
  localparam int unsigned CtrlReinit = 1;
  localparam int unsigned CtrlClearMinMax = 2;

  // STATUS fields.
  localparam int unsigned StatusStateLsb = 0;  // [1:0]
  localparam int unsigned StatusStepLsb = 2;  // [3:2]
  localparam int unsigned StatusAttemptsLsb = 4;  // [6:4]
  localparam int unsigned StatusOver = 8;
  localparam int unsigned StatusUnder = 9;
  localparam int unsigned StatusValid = 10;

  // IRQ_STATUS / IRQ_ENABLE bits.
  localparam int unsigned IrqFailed = 0;
  localparam int unsigned IrqLost = 1;
  localparam int unsigned IrqRange = 2;
  localparam int unsigned IrqOverTemp = 3;
  localparam int unsigned IrqUnderTemp = 4;
  localparam int unsigned IrqSuspect = 5;
  localparam int unsigned IrqDrop = 6;
  localparam int unsigned IrqApplyDone = 7;
  localparam int unsigned IrqCount = 8;

  // Reset and clear values of TEMP_MIN and TEMP_MAX: the first reading replaces both.
  localparam logic [15:0] TempMinReset = 16'h7FFF;
  localparam logic [15:0] TempMaxReset = 16'h8000;

endpackage
// verilator lint_on UNUSEDPARAM
