// AXI4-Lite register block of the accelerometer sequencers: shadow and active configuration
// with apply and restart control, per-sensor status and counters, FIFO status and the
// interrupt. Every output comes from a flop; a read answers one cycle after its address.
// I2C_REGS adds the I2C block's registers (the I2C sequencer's specification, section 6); off,
// the SPI map.
module ivory_csr
  import ivory_accel_pkg::*;
#(
    parameter ivory_accel_pkg::accel_cfg_t CFG = ivory_accel_pkg::AccelCfgDefault,
    parameter type req_t = ivory_accel_pkg::axil_req_t,
    parameter type rsp_t = ivory_accel_pkg::axil_rsp_t,
    parameter type cfg_t = ivory_accel_pkg::sensor_cfg_t,
    parameter type status_t = ivory_accel_pkg::sensor_status_t,
    // With I2C_REGS: ivory_accel_i2c_pkg::i2c_sensor_event_t, whose nack field is read.
    parameter type event_t = ivory_accel_pkg::sensor_event_t,
    // CONFIG register field positions, for the default of CONFIG_VALUE.
    localparam int unsigned ConfigNumSensorsLsb = 0,
    localparam int unsigned ConfigNumSensorsW = 4,
    localparam int unsigned ConfigFifoDepthLsb = 8,
    localparam int unsigned ConfigSclkDivLsb = 16,
    localparam int unsigned ConfigGlitchLsb = 24,
    localparam int unsigned ConfigFieldW = 8,
    // Width of a 7-bit I2C device address.
    localparam int unsigned DevAddrW = 7,
    // 1: the I2C block's map; 0: the SPI block's, bit for bit.
    parameter bit I2C_REGS = 1'b0,
    parameter logic [AxilDataW-1:0] ID_VALUE = IdValue,
    // Reset value of every sensor's POLL_PERIOD, shadow and active, in cycles.
    parameter int unsigned POLL_PERIOD_RESET = PollPeriodDefault,
    // Reset value of every sensor's init table, shadow and active.
    parameter init_entry_t [InitEntries-1:0] INIT_TABLE_RESET = default_init_table(),
    // Reset value of sensor s's ENABLE bit, shadow and active, in bit s (bits at or above
    // CFG.num_sensors unused). Default: every sensor enabled, the SPI block's reset.
    parameter logic [MaxSensors-1:0] ENABLE_RESET = '1,
    parameter logic [AxilDataW-1:0] CONFIG_VALUE =
        (AxilDataW'(CFG.num_sensors[ConfigNumSensorsW-1:0]) << ConfigNumSensorsLsb)
        | (AxilDataW'(CFG.fifo_depth[ConfigFieldW-1:0]) << ConfigFifoDepthLsb)
        | (AxilDataW'(CFG.sclk_div[ConfigFieldW-1:0]) << ConfigSclkDivLsb)
        | (AxilDataW'(CFG.glitch_cycles[ConfigFieldW-1:0]) << ConfigGlitchLsb),
    // Read-only contents of I2C_TIMING and STRETCH_LIMIT (I2C_REGS only).
    parameter logic [AxilDataW-1:0] I2C_TIMING_VALUE = '0,
    parameter logic [AxilDataW-1:0] STRETCH_LIMIT_VALUE = '0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  req_t                                        axil_req_i,
    output rsp_t                                        axil_rsp_o,
    output cfg_t    [CFG.num_sensors-1:0]               sensor_cfg_o,
    output logic    [CFG.num_sensors-1:0]               restart_o,
    output logic                                        apply_req_o,
    input  logic                                        apply_ack_i,
    input  status_t [CFG.num_sensors-1:0]               sensor_status_i,
    input  event_t  [CFG.num_sensors-1:0]               sensor_event_i,
    input  logic                                        suspect_i,
    input  logic    [     SensorIdxW-1:0]               suspect_sensor_i,
    input  logic                                        drop_i,
    input  logic    [     SensorIdxW-1:0]               drop_sensor_i,
    input  logic    [                5:0]               fifo_level_i,
    input  logic    [          TimeW-1:0]               time_i,
    output logic                                        irq_o,
    // Active DEVICE_ADDR per sensor; zeros without I2C_REGS.
    output logic    [CFG.num_sensors-1:0][DevAddrW-1:0] dev_addr_o,
    // I2C bus events and levels (I2C_REGS only): a pulse as a bus clear starts, a pulse per
    // engine response with err BUS_STUCK, and the synchronized SCL and SDA levels.
    input  logic                                        bus_clear_i = 1'b0,
    input  logic                                        bus_stuck_i = 1'b0,
    input  logic                                        scl_level_i = 1'b1,
    input  logic                                        sda_level_i = 1'b1
);

  // -----------------------------------------------------------------------------------------
  // Constants
  // -----------------------------------------------------------------------------------------

  localparam int unsigned NumSensors = CFG.num_sensors;
  localparam int unsigned StrbW = AxilDataW / 8;
  localparam int unsigned CounterW = 32;
  localparam int unsigned FifoLevelW = 6;
  localparam int unsigned StrideShift = $clog2(SensorStride);
  localparam int unsigned EntryShift = $clog2(StrbW);
  localparam logic [AxilAddrW-1:0] SensorLimit = AxilAddrW'(SensorBase + NumSensors * SensorStride);
  localparam logic [AxilAddrW-1:0] BlockOffsetMask = SensorStride - 1'b1;
  localparam logic [AxilAddrW-1:0] InitTableSpan = AxilAddrW'(InitEntries * StrbW);
  // IRQ_STATUS and IRQ_ENABLE bits: the I2C map adds three to the SPI map's six.
  localparam int unsigned IrqCountI2cMap = 9;
  localparam int unsigned IrqBits = I2C_REGS ? IrqCountI2cMap : IrqCount;

  // FIFO_STATUS field positions.
  localparam int unsigned FifoLevelLsb = 0;
  localparam int unsigned FifoHighWaterLsb = 8;

  // Reset value of every sensor's configuration, shadow and active alike.
  function automatic cfg_t [NumSensors-1:0] reset_sensor_cfgs();
    cfg_t [NumSensors-1:0] value;
    value = '0;
    for (int s = 0; s < NumSensors; s++) begin
      value[s].enable = ENABLE_RESET[s];
      value[s].force_poll = 1'b0;
      value[s].poll_period = PollPeriodW'(POLL_PERIOD_RESET);
      value[s].init_table = INIT_TABLE_RESET;
    end
    return value;
  endfunction

  localparam cfg_t [NumSensors-1:0] ResetSensorCfgs = reset_sensor_cfgs();

  localparam logic [AxilDataW-1:0] WatchdogWord = AxilDataW'(CFG.watchdog_cycles);

  // CONFIG shows SCLK_DIV, GLITCH_CYCLES and FIFO_DEPTH whole in 8-bit fields: their legal
  // ranges end where the fields do.
  if (CFG.sclk_div > MaxSclkDiv || CFG.glitch_cycles > MaxGlitchCycles
      || CFG.fifo_depth > MaxFifoDepth) begin : gen_config_fields_check
    $error("ivory_csr: CFG.sclk_div, glitch_cycles or fifo_depth does not fit its CONFIG field");
  end

  // The decoder relies on the sensor index fitting its field and REINIT in one byte lane.
  if (NumSensors < 1 || NumSensors > MaxSensors) begin : gen_num_sensors_check
    $error("ivory_csr: CFG.num_sensors must be 1 to %0d", MaxSensors);
  end

  // -----------------------------------------------------------------------------------------
  // Address decode
  // -----------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    RegSelNone,
    RegSelId,
    RegSelVersion,
    RegSelConfig,
    RegSelWatchdog,
    RegSelApply,
    RegSelReinit,
    RegSelTimebase,
    RegSelIrqStatus,
    RegSelIrqEnable,
    RegSelFifoStatus,
    RegSelDropCount,
    RegSelEnable,
    RegSelMode,
    RegSelInitEntry,
    RegSelPollPeriod,
    RegSelStatus,
    RegSelFormat,
    RegSelSamples,
    RegSelDrops,
    RegSelWatchdogEvents,
    // I2C_REGS only
    RegSelBusStatus,
    RegSelBusClearCount,
    RegSelBusStuckCount,
    RegSelI2cTiming,
    RegSelStretchLimit,
    RegSelDeviceAddr,
    RegSelNackCount
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e              kind;
    logic [SensorIdxW-1:0] sensor;  // per-sensor registers only
    logic [InitIdxW-1:0]   entry;   // INIT_ENTRY registers only
  } reg_decode_t;

  // Maps a word address (byte address without addr[1:0]) to a register of the SPI map.
  // Sensors at or above NumSensors and the holes inside a sensor block decode as RegSelNone
  // (SLVERR); with I2C_REGS the I2C additions are decoded from that (gen_i2c_regs).
  function automatic reg_decode_t decode_address(logic [AxilAddrW-1:EntryShift] word_index);
    reg_decode_t result;
    logic [AxilAddrW-1:0] word_addr;
    logic [AxilAddrW-1:0] sensor_offset;
    logic [AxilAddrW-1:0] block_offset;
    logic [AxilAddrW-1:0] entry_offset;
    result = '{kind: RegSelNone, sensor: '0, entry: '0};
    word_addr = {word_index, EntryShift'(0)};
    sensor_offset = word_addr - SensorBase;
    block_offset = sensor_offset & BlockOffsetMask;
    entry_offset = block_offset - SensInitTable;
    case (word_addr)
      RegId: result.kind = RegSelId;
      RegVersion: result.kind = RegSelVersion;
      RegConfig: result.kind = RegSelConfig;
      RegWatchdogCfg: result.kind = RegSelWatchdog;
      RegApply: result.kind = RegSelApply;
      RegReinit: result.kind = RegSelReinit;
      RegTimebase: result.kind = RegSelTimebase;
      RegIrqStatus: result.kind = RegSelIrqStatus;
      RegIrqEnable: result.kind = RegSelIrqEnable;
      RegFifoStatus: result.kind = RegSelFifoStatus;
      RegDropCount: result.kind = RegSelDropCount;
      RegEnable: result.kind = RegSelEnable;
      RegMode: result.kind = RegSelMode;
      default: begin
        if (word_addr >= SensorBase && word_addr < SensorLimit) begin
          result.sensor = SensorIdxW'(sensor_offset >> StrideShift);
          if (entry_offset < InitTableSpan) begin
            result.kind  = RegSelInitEntry;
            result.entry = InitIdxW'(entry_offset >> EntryShift);
          end else begin
            case (block_offset)
              SensPollPeriod: result.kind = RegSelPollPeriod;
              SensStatus: result.kind = RegSelStatus;
              SensFormat: result.kind = RegSelFormat;
              SensSamples: result.kind = RegSelSamples;
              SensDrops: result.kind = RegSelDrops;
              SensWatchdogEvents: result.kind = RegSelWatchdogEvents;
              default: result.kind = RegSelNone;
            endcase
          end
        end
      end
    endcase
    return result;
  endfunction

  // One-hot sensor select of a decoded per-sensor register.
  function automatic logic [NumSensors-1:0] sensor_onehot(logic [SensorIdxW-1:0] sensor);
    logic [NumSensors-1:0] hit;
    for (int s = 0; s < NumSensors; s++) begin
      hit[s] = (sensor == SensorIdxW'(s));
    end
    return hit;
  endfunction

  // One-hot entry select of a decoded INIT_ENTRY register.
  function automatic logic [InitEntries-1:0] entry_onehot(logic [InitIdxW-1:0] entry);
    logic [InitEntries-1:0] hit;
    for (int e = 0; e < InitEntries; e++) begin
      hit[e] = (entry == InitIdxW'(e));
    end
    return hit;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Register word layouts
  // -----------------------------------------------------------------------------------------

  function automatic logic [AxilDataW-1:0] entry_to_word(init_entry_t entry);
    logic [AxilDataW-1:0] word;
    word = '0;
    word[EntryEnable] = entry.enable;
    word[EntryAddrLsb+:SpiAddrW] = entry.addr;
    word[EntryMaskLsb+:8] = entry.mask;
    word[EntryDataLsb+:8] = entry.data;
    return word;
  endfunction

  function automatic init_entry_t word_to_entry(logic [AxilDataW-1:0] word);
    init_entry_t entry;
    entry.enable = word[EntryEnable];
    entry.addr   = word[EntryAddrLsb+:SpiAddrW];
    entry.mask   = word[EntryMaskLsb+:8];
    entry.data   = word[EntryDataLsb+:8];
    return entry;
  endfunction

  // STATUS: live state and attempts, sticky flags in the order STALE, STUCK, FAILED, SUSPECT.
  function automatic logic [AxilDataW-1:0] status_to_word(
      logic [2:0] state, logic [AttemptW-1:0] attempts, logic [3:0] sticky_flags);
    logic [AxilDataW-1:0] word;
    word = '0;
    word[StatusStateLsb+:3] = state;
    word[StatusStale] = sticky_flags[0];
    word[StatusStuck] = sticky_flags[1];
    word[StatusFailed] = sticky_flags[2];
    word[StatusSuspect] = sticky_flags[3];
    word[StatusAttemptsLsb+:AttemptW] = attempts;
    return word;
  endfunction

  // Read-modify-write under the byte strobes: unstrobed lanes keep their old value.
  function automatic logic [AxilDataW-1:0] merge_lanes(logic [AxilDataW-1:0] old_word,
                                                       logic [AxilDataW-1:0] new_word,
                                                       logic [AxilDataW-1:0] lane_mask);
    return (old_word & ~lane_mask) | (new_word & lane_mask);
  endfunction

  // -----------------------------------------------------------------------------------------
  // AXI4-Lite write channels: one holding slot each for AW and W, then one B response
  // -----------------------------------------------------------------------------------------

  logic                                 aw_full_q;
  logic                                 aw_full_d;
  logic        [AxilAddrW-1:EntryShift] aw_word_q;
  logic                                 w_full_q;
  logic                                 w_full_d;
  logic        [         AxilDataW-1:0] w_data_q;
  logic        [             StrbW-1:0] w_strb_q;
  logic                                 awready_q;
  logic                                 awready_d;
  logic                                 wready_q;
  logic                                 wready_d;
  logic                                 bvalid_q;
  logic                                 bvalid_d;
  logic        [                   1:0] bresp_q;
  logic                                 aw_take;
  logic                                 w_take;
  logic                                 write_commit;
  logic        [AxilAddrW-1:EntryShift] write_word_addr;
  logic        [         AxilDataW-1:0] write_data;
  logic        [             StrbW-1:0] write_strb;
  logic        [         AxilDataW-1:0] write_lane_mask;
  reg_decode_t                          write_sel_spi;
  reg_decode_t                          write_sel;
  logic        [        NumSensors-1:0] write_sensor_hit;
  logic        [       InitEntries-1:0] write_entry_hit;
  logic        [         AxilDataW-1:0] write_set_bits;

  // A channel is taken only into an empty slot while no B is pending, so the slots are
  // both empty whenever a response waits, and the bypass below commits at the handshake.
  assign aw_take = axil_req_i.awvalid && awready_q;
  assign w_take = axil_req_i.wvalid && wready_q;
  assign write_commit = (aw_full_q || aw_take) && (w_full_q || w_take) && !bvalid_q;
  assign write_word_addr = aw_full_q ? aw_word_q : axil_req_i.awaddr[AxilAddrW-1:EntryShift];
  assign write_data = w_full_q ? w_data_q : axil_req_i.wdata;
  assign write_strb = w_full_q ? w_strb_q : axil_req_i.wstrb;
  assign write_sel_spi = decode_address(write_word_addr);
  assign write_sensor_hit = sensor_onehot(write_sel.sensor);
  assign write_entry_hit = entry_onehot(write_sel.entry);

  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      write_lane_mask[lane*8+:8] = {8{write_strb[lane]}};
    end
  end

  // Bits a W1C or W1S write acts on: written as one and strobed.
  assign write_set_bits = write_data & write_lane_mask;

  assign aw_full_d = (aw_full_q || aw_take) && !write_commit;
  assign w_full_d = (w_full_q || w_take) && !write_commit;
  assign bvalid_d = write_commit || (bvalid_q && !axil_req_i.bready);
  // Ready flops carry the same value the slot and response flops imply, so the ready
  // outputs come straight from flops.
  assign awready_d = !aw_full_d && !bvalid_d;
  assign wready_d = !w_full_d && !bvalid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_word_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= AxiRespOkay;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      awready_q <= awready_d;
      wready_q  <= wready_d;
      bvalid_q  <= bvalid_d;
      if (aw_take) begin
        aw_word_q <= axil_req_i.awaddr[AxilAddrW-1:EntryShift];
      end
      if (w_take) begin
        w_data_q <= axil_req_i.wdata;
        w_strb_q <= axil_req_i.wstrb;
      end
      if (write_commit) begin
        bresp_q <= (write_sel.kind == RegSelNone) ? AxiRespSlverr : AxiRespOkay;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Shadow configuration and the written-since-apply marks
  // -----------------------------------------------------------------------------------------

  cfg_t        [ NumSensors-1:0]                                 shadow_cfg_q;
  cfg_t        [ NumSensors-1:0]                                 active_cfg_q;
  logic        [ NumSensors-1:0]                                 table_written_q;
  logic        [ NumSensors-1:0]                                 table_written_d;
  logic        [ NumSensors-1:0]                                 table_write;
  logic        [ NumSensors-1:0]                                 table_marks;
  logic        [  AxilDataW-1:0]                                 enable_word;
  logic        [  AxilDataW-1:0]                                 mode_word;
  logic        [  AxilDataW-1:0]                                 enable_merged;
  logic        [  AxilDataW-1:0]                                 mode_merged;
  logic        [ NumSensors-1:0][InitEntries-1:0][AxilDataW-1:0] entry_word;
  logic        [ NumSensors-1:0][  AxilDataW-1:0]                poll_word;
  logic        [  AxilDataW-1:0]                                 entry_old;
  init_entry_t                                                   entry_merged;
  logic        [  AxilDataW-1:0]                                 poll_old;
  logic        [PollPeriodW-1:0]                                 poll_merged;
  logic                                                          enable_write;
  logic                                                          mode_write;
  logic        [ NumSensors-1:0]                                 poll_write;
  logic        [ NumSensors-1:0][InitEntries-1:0]                entry_write;

  always_comb begin
    enable_word = '0;
    mode_word   = '0;
    for (int s = 0; s < NumSensors; s++) begin
      enable_word[s] = shadow_cfg_q[s].enable;
      mode_word[s]   = shadow_cfg_q[s].force_poll;
    end
  end

  // Per-sensor word arrays come from generate loops, not procedural ones: with one sensor
  // and --public-flat-rw, Verilator 5.052 runs out of memory on a procedural loop that
  // writes an element of a [0:0] array of words from another such array.
  for (genvar s = 0; s < NumSensors; s++) begin : gen_shadow_words
    assign poll_word[s] = AxilDataW'(shadow_cfg_q[s].poll_period);
    for (genvar e = 0; e < InitEntries; e++) begin : gen_entry
      assign entry_word[s][e] = entry_to_word(shadow_cfg_q[s].init_table[e]);
    end
  end

  // The addressed init entry and poll period before the write, selected once for all
  // sensors and merged under the strobes.
  always_comb begin
    entry_old = '0;
    poll_old  = '0;
    for (int s = 0; s < NumSensors; s++) begin
      if (write_sensor_hit[s]) begin
        poll_old = poll_word[s];
      end
      for (int e = 0; e < InitEntries; e++) begin
        if (write_sensor_hit[s] && write_entry_hit[e]) begin
          entry_old = entry_word[s][e];
        end
      end
    end
  end

  assign entry_merged = word_to_entry(merge_lanes(entry_old, write_data, write_lane_mask));
  assign poll_merged = PollPeriodW'(merge_lanes(poll_old, write_data, write_lane_mask));
  assign enable_merged = merge_lanes(enable_word, write_data, write_lane_mask);
  assign mode_merged = merge_lanes(mode_word, write_data, write_lane_mask);

  // Write enables per field group; the shadow flops load only the addressed group.
  assign enable_write = write_commit && (write_sel.kind == RegSelEnable);
  assign mode_write = write_commit && (write_sel.kind == RegSelMode);

  for (genvar s = 0; s < NumSensors; s++) begin : gen_shadow_write
    assign poll_write[s] = write_commit && (write_sel.kind == RegSelPollPeriod)
        && write_sensor_hit[s];
    assign entry_write[s] = (write_commit && (write_sel.kind == RegSelInitEntry)
        && write_sensor_hit[s]) ? write_entry_hit : '0;
    // Any strobed write counts, also one that leaves the value unchanged.
    assign table_write[s] = (|entry_write[s]) && (|write_strb);
  end

  // A table write in the cycle of apply_ack reaches the shadow after the copy, so it stays
  // marked for the next apply. With I2C_REGS a DEVICE_ADDR write marks its sensor likewise
  // (table_marks, gen_i2c_regs).
  assign table_written_d = (table_written_q & ~{NumSensors{apply_ack_i}}) | table_marks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_cfg_q <= ResetSensorCfgs;
      table_written_q <= '0;
    end else begin
      for (int s = 0; s < NumSensors; s++) begin
        if (enable_write) begin
          shadow_cfg_q[s].enable <= enable_merged[s];
        end
        if (mode_write) begin
          shadow_cfg_q[s].force_poll <= mode_merged[s];
        end
        if (poll_write[s]) begin
          shadow_cfg_q[s].poll_period <= poll_merged;
        end
        for (int e = 0; e < InitEntries; e++) begin
          if (entry_write[s][e]) begin
            shadow_cfg_q[s].init_table[e] <= entry_merged;
          end
        end
      end
      table_written_q <= table_written_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Apply, active configuration and restart pulses
  // -----------------------------------------------------------------------------------------

  logic                  apply_req_q;
  logic                  apply_req_d;
  logic                  apply_write;
  logic [NumSensors-1:0] reinit_write;
  logic [NumSensors-1:0] apply_restart;
  logic [NumSensors-1:0] restart_q;
  logic [NumSensors-1:0] restart_d;

  assign apply_write = write_commit && (write_sel.kind == RegSelApply) && write_set_bits[0];

  always_comb begin
    for (int s = 0; s < NumSensors; s++) begin
      reinit_write[s] = write_commit && (write_sel.kind == RegSelReinit) && write_set_bits[s];
      // Restart a sensor whose table changed, or that is switched on by this apply.
      apply_restart[s] = apply_ack_i &&
          (table_written_q[s] || (shadow_cfg_q[s].enable && !active_cfg_q[s].enable));
    end
  end

  // A new APPLY write in the cycle of apply_ack keeps the request pending: shadow writes
  // committed in that cycle were not part of the copy.
  assign apply_req_d = apply_write || (apply_req_q && !apply_ack_i);
  assign restart_d   = reinit_write | apply_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= ResetSensorCfgs;
      apply_req_q <= 1'b0;
      restart_q <= '0;
    end else begin
      if (apply_ack_i) begin
        active_cfg_q <= shadow_cfg_q;
      end
      apply_req_q <= apply_req_d;
      restart_q   <= restart_d;
    end
  end

  assign sensor_cfg_o = active_cfg_q;
  assign restart_o    = restart_q;
  assign apply_req_o  = apply_req_q;

  // -----------------------------------------------------------------------------------------
  // Per-sensor sticky status bits, counters and the FIFO high-water mark
  // -----------------------------------------------------------------------------------------

  logic [NumSensors-1:0]               stale_q;
  logic [NumSensors-1:0]               stuck_q;
  logic [NumSensors-1:0]               failed_q;
  logic [NumSensors-1:0]               suspect_q;
  logic [NumSensors-1:0]               stale_d;
  logic [NumSensors-1:0]               stuck_d;
  logic [NumSensors-1:0]               failed_d;
  logic [NumSensors-1:0]               suspect_d;
  logic [NumSensors-1:0]               status_clear;
  logic [NumSensors-1:0]               suspect_event;
  logic [NumSensors-1:0]               drop_event;
  logic [NumSensors-1:0][CounterW-1:0] samples_q;
  logic [NumSensors-1:0][CounterW-1:0] drops_q;
  logic [NumSensors-1:0][CounterW-1:0] watchdog_events_q;
  logic [  CounterW-1:0]               drop_count_q;
  logic [FifoLevelW-1:0]               high_water_q;
  logic [FifoLevelW-1:0]               high_water_d;

  always_comb begin
    for (int s = 0; s < NumSensors; s++) begin
      status_clear[s] = write_commit && (write_sel.kind == RegSelStatus) && write_sensor_hit[s];
      suspect_event[s] = suspect_i && (suspect_sensor_i == SensorIdxW'(s));
      drop_event[s] = drop_i && (drop_sensor_i == SensorIdxW'(s));
      // A write of one clears a sticky bit; an event in the same cycle sets it again.
      stale_d[s] = (stale_q[s] && !(status_clear[s] && write_set_bits[StatusStale]))
          || sensor_event_i[s].stale;
      stuck_d[s] = (stuck_q[s] && !(status_clear[s] && write_set_bits[StatusStuck]))
          || sensor_event_i[s].stuck;
      failed_d[s] = (failed_q[s] && !(status_clear[s] && write_set_bits[StatusFailed]))
          || sensor_event_i[s].failed;
      suspect_d[s] = (suspect_q[s] && !(status_clear[s] && write_set_bits[StatusSuspect]))
          || suspect_event[s];
    end
  end

  // The level of this cycle counts, so a read never shows a level above the mark.
  assign high_water_d = (fifo_level_i > high_water_q) ? fifo_level_i : high_water_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q           <= '0;
      stuck_q           <= '0;
      failed_q          <= '0;
      suspect_q         <= '0;
      samples_q         <= '0;
      drops_q           <= '0;
      watchdog_events_q <= '0;
      drop_count_q      <= '0;
      high_water_q      <= '0;
    end else begin
      stale_q      <= stale_d;
      stuck_q      <= stuck_d;
      failed_q     <= failed_d;
      suspect_q    <= suspect_d;
      high_water_q <= high_water_d;
      if (drop_i) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
      for (int s = 0; s < NumSensors; s++) begin
        if (sensor_event_i[s].sample) begin
          samples_q[s] <= samples_q[s] + 1'b1;
        end
        if (drop_event[s]) begin
          drops_q[s] <= drops_q[s] + 1'b1;
        end
        if (sensor_event_i[s].stale) begin
          watchdog_events_q[s] <= watchdog_events_q[s] + 1'b1;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Interrupt status, enable and output
  // -----------------------------------------------------------------------------------------

  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_enable_d;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_events;
  logic [IrqBits-1:0] irq_clear;
  logic               irq_q;

  always_comb begin
    irq_set = '0;
    for (int s = 0; s < NumSensors; s++) begin
      irq_set[IrqFailed] = irq_set[IrqFailed] || sensor_event_i[s].failed;
      irq_set[IrqStale]  = irq_set[IrqStale] || sensor_event_i[s].stale;
      irq_set[IrqStuck]  = irq_set[IrqStuck] || sensor_event_i[s].stuck;
    end
    irq_set[IrqDrop] = drop_i;
    irq_set[IrqSuspect] = suspect_i;
    irq_set[IrqApplyDone] = apply_ack_i;
  end

  assign irq_clear = (write_commit && (write_sel.kind == RegSelIrqStatus)) ?
      write_set_bits[IrqBits-1:0] : '0;
  // irq_events: irq_set, and with I2C_REGS the I2C events (gen_i2c_regs).
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  assign irq_enable_d = (write_commit && (write_sel.kind == RegSelIrqEnable)) ?
      IrqBits'(merge_lanes(
      AxilDataW'(irq_enable_q), write_data, write_lane_mask
  )) : irq_enable_q;

  // Registered from the next state, so irq_o always equals the AND of the two registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // -----------------------------------------------------------------------------------------
  // AXI4-Lite read channel: decode, select and register in one stage
  // -----------------------------------------------------------------------------------------

  logic                                         arready_q;
  logic                                         arready_d;
  logic                                         rvalid_q;
  logic                                         rvalid_d;
  logic        [  AxilDataW-1:0]                rdata_q;
  logic        [            1:0]                rresp_q;
  logic                                         ar_take;
  reg_decode_t                                  read_sel_spi;
  reg_decode_t                                  read_sel;
  logic        [ NumSensors-1:0]                read_sensor_hit;
  logic        [InitEntries-1:0]                read_entry_hit;
  logic        [  AxilDataW-1:0]                read_word;
  logic        [  AxilDataW-1:0]                read_word_spi;
  logic        [ NumSensors-1:0][AxilDataW-1:0] status_word_spi;
  logic        [ NumSensors-1:0][AxilDataW-1:0] status_word;
  logic        [ NumSensors-1:0][AxilDataW-1:0] format_word;

  assign ar_take = axil_req_i.arvalid && arready_q;
  assign read_sel_spi = decode_address(axil_req_i.araddr[AxilAddrW-1:EntryShift]);
  assign read_sensor_hit = sensor_onehot(read_sel.sensor);
  assign read_entry_hit = entry_onehot(read_sel.entry);
  assign rvalid_d = ar_take || (rvalid_q && !axil_req_i.rready);
  assign arready_d = !rvalid_d;

  for (genvar s = 0; s < NumSensors; s++) begin : gen_status_words
    assign status_word_spi[s] = status_to_word(
        sensor_status_i[s].state,
        sensor_status_i[s].attempts,
        {
          suspect_q[s], failed_q[s], stuck_q[s], stale_q[s]
        }
    );
    assign format_word[s] = AxilDataW'(sensor_status_i[s].format);
  end

  // Unmapped addresses read zero; read_sel.kind RegSelNone answers SLVERR. The registers of
  // the SPI map here; gen_i2c_regs adds the I2C ones into read_word.
  always_comb begin
    read_word_spi = '0;
    case (read_sel.kind)
      RegSelId: read_word_spi = ID_VALUE;
      RegSelVersion: read_word_spi = VersionValue;
      RegSelConfig: read_word_spi = CONFIG_VALUE;
      RegSelWatchdog: read_word_spi = WatchdogWord;
      RegSelApply: read_word_spi = AxilDataW'(apply_req_q);
      RegSelTimebase: read_word_spi = AxilDataW'(time_i);
      RegSelIrqStatus: read_word_spi = AxilDataW'(irq_status_q);
      RegSelIrqEnable: read_word_spi = AxilDataW'(irq_enable_q);
      RegSelFifoStatus: begin
        read_word_spi[FifoLevelLsb+:FifoLevelW] = fifo_level_i;
        read_word_spi[FifoHighWaterLsb+:FifoLevelW] = high_water_d;
      end
      RegSelDropCount: read_word_spi = drop_count_q;
      RegSelEnable: read_word_spi = enable_word;
      RegSelMode: read_word_spi = mode_word;
      default: begin
        for (int s = 0; s < NumSensors; s++) begin
          if (read_sensor_hit[s]) begin
            case (read_sel.kind)
              RegSelInitEntry: begin
                for (int e = 0; e < InitEntries; e++) begin
                  if (read_entry_hit[e]) begin
                    read_word_spi = entry_word[s][e];
                  end
                end
              end
              RegSelPollPeriod: read_word_spi = poll_word[s];
              RegSelStatus: read_word_spi = status_word[s];
              RegSelFormat: read_word_spi = format_word[s];
              RegSelSamples: read_word_spi = samples_q[s];
              RegSelDrops: read_word_spi = drops_q[s];
              RegSelWatchdogEvents: read_word_spi = watchdog_events_q[s];
              default: ;
            endcase
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= AxiRespOkay;
    end else begin
      arready_q <= arready_d;
      rvalid_q  <= rvalid_d;
      if (ar_take) begin
        rdata_q <= read_word;
        rresp_q <= (read_sel.kind == RegSelNone) ? AxiRespSlverr : AxiRespOkay;
      end
    end
  end

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.awready = awready_q;
    axil_rsp_o.wready = wready_q;
    axil_rsp_o.bresp = bresp_q;
    axil_rsp_o.bvalid = bvalid_q;
    axil_rsp_o.arready = arready_q;
    axil_rsp_o.rdata = rdata_q;
    axil_rsp_o.rresp = rresp_q;
    axil_rsp_o.rvalid = rvalid_q;
  end

  // -----------------------------------------------------------------------------------------
  // I2C additions (I2C_REGS): decode, bus registers, DEVICE_ADDR, NACK status and counters
  // -----------------------------------------------------------------------------------------

  if (I2C_REGS) begin : gen_i2c_regs
    // The I2C map's additions (the I2C sequencer's specification, section 6), the values of
    // ivory_accel_i2c_pkg. This unit does not import that package, so that the SPI block's
    // file lists stay as they are; formal_csr_i2c checks these copies against the package
    // and proves the decode against the map of the assertion section.
    localparam logic [AxilAddrW-1:0] RegBusStatusI2c = 12'h030;
    localparam logic [AxilAddrW-1:0] RegBusClearCountI2c = 12'h034;
    localparam logic [AxilAddrW-1:0] RegBusStuckCountI2c = 12'h038;
    localparam logic [AxilAddrW-1:0] RegI2cTimingI2c = 12'h03C;
    localparam logic [AxilAddrW-1:0] RegStretchLimitI2c = 12'h048;
    localparam logic [AxilAddrW-1:0] SensDeviceAddrI2c = 12'h038;
    localparam logic [AxilAddrW-1:0] SensNackCountI2c = 12'h03C;
    localparam int unsigned BusStatusStuckI2c = 0;  // sticky, write one to clear
    localparam int unsigned BusStatusSclI2c = 8;  // live
    localparam int unsigned BusStatusSdaI2c = 9;  // live
    localparam int unsigned StatusNackI2c = 11;  // sticky, write one to clear
    localparam int unsigned IrqNackI2c = 6;
    localparam int unsigned IrqBusClearI2c = 7;
    localparam int unsigned IrqBusStuckI2c = 8;
    // Reset DEVICE_ADDR: the ADXL345's two addresses (ADXL345 data sheet, I2C section),
    // ALT ADDRESS low for even slots and high for odd ones.
    localparam logic [DevAddrW-1:0] DevAddrEvenI2c = 7'h53;
    localparam logic [DevAddrW-1:0] DevAddrOddI2c = 7'h1D;
    localparam int unsigned SlotsPerAddrPair = 2;

    // The SPI map's decode, and the I2C additions in the words it leaves unmapped.
    function automatic reg_decode_t decode_address_i2c(logic [AxilAddrW-1:EntryShift] word_index,
                                                       reg_decode_t spi_sel);
      reg_decode_t result;
      logic [AxilAddrW-1:0] word_addr;
      logic [AxilAddrW-1:0] sensor_offset;
      logic [AxilAddrW-1:0] block_offset;
      result = spi_sel;
      word_addr = {word_index, EntryShift'(0)};
      sensor_offset = word_addr - SensorBase;
      block_offset = sensor_offset & BlockOffsetMask;
      if (spi_sel.kind == RegSelNone) begin
        case (word_addr)
          RegBusStatusI2c: result.kind = RegSelBusStatus;
          RegBusClearCountI2c: result.kind = RegSelBusClearCount;
          RegBusStuckCountI2c: result.kind = RegSelBusStuckCount;
          RegI2cTimingI2c: result.kind = RegSelI2cTiming;
          RegStretchLimitI2c: result.kind = RegSelStretchLimit;
          default: begin
            if (word_addr >= SensorBase && word_addr < SensorLimit) begin
              result.sensor = SensorIdxW'(sensor_offset >> StrideShift);
              case (block_offset)
                SensDeviceAddrI2c: result.kind = RegSelDeviceAddr;
                SensNackCountI2c: result.kind = RegSelNackCount;
                default: result.kind = RegSelNone;
              endcase
            end
          end
        endcase
      end
      return result;
    endfunction

    assign write_sel = decode_address_i2c(write_word_addr, write_sel_spi);
    assign read_sel  = decode_address_i2c(axil_req_i.araddr[AxilAddrW-1:EntryShift], read_sel_spi);

    logic [NumSensors-1:0][ DevAddrW-1:0] dev_addr_shadow_q;
    logic [NumSensors-1:0]                dev_addr_mark;
    logic [NumSensors-1:0][AxilDataW-1:0] status_word_i2c;
    logic [   IrqBits-1:0]                irq_set_i2c;
    logic [ AxilDataW-1:0]                read_word_i2c;
    logic [NumSensors-1:0][ DevAddrW-1:0] dev_addr_active_q;
    logic [NumSensors-1:0]                dev_addr_write;
    logic [ AxilDataW-1:0]                dev_addr_old;
    logic [  DevAddrW-1:0]                dev_addr_merged;
    logic [NumSensors-1:0]                nack_event;
    logic [NumSensors-1:0]                nack_q;
    logic [NumSensors-1:0]                nack_d;
    logic [NumSensors-1:0][ CounterW-1:0] nack_count_q;
    logic                                 bus_status_write;
    logic                                 bus_stuck_q;
    logic                                 bus_stuck_d;
    logic [  CounterW-1:0]                bus_clear_count_q;
    logic [  CounterW-1:0]                bus_stuck_count_q;

    // DEVICE_ADDR: a shadow like the init table, merged under the strobes; any strobed write
    // marks its sensor for a restart at the next apply, also one that leaves the value as it was.
    always_comb begin
      dev_addr_old = '0;
      for (int s = 0; s < NumSensors; s++) begin
        dev_addr_write[s] = write_commit && (write_sel.kind == RegSelDeviceAddr)
            && write_sensor_hit[s];
        if (write_sensor_hit[s]) begin
          dev_addr_old = AxilDataW'(dev_addr_shadow_q[s]);
        end
      end
    end

    assign dev_addr_merged = DevAddrW'(merge_lanes(dev_addr_old, write_data, write_lane_mask));
    assign dev_addr_mark = dev_addr_write & {NumSensors{|write_strb}};
    assign bus_status_write = write_commit && (write_sel.kind == RegSelBusStatus);

    always_comb begin
      for (int s = 0; s < NumSensors; s++) begin
        nack_event[s] = sensor_event_i[s].nack;
        // A write of one clears the sticky bit; an event in the same cycle sets it again.
        nack_d[s] = (nack_q[s] && !(status_clear[s] && write_set_bits[StatusNackI2c]))
            || nack_event[s];
      end
    end

    // A generate loop for the same reason as gen_shadow_words: with one sensor, --public-flat-rw
    // and --x-assign unique, Verilator 5.052 faults on a procedural loop that writes word s of a
    // [0:0] array of words from bit s of a one-bit vector.
    for (genvar s = 0; s < NumSensors; s++) begin : gen_status_words_i2c
      assign status_word_i2c[s] = AxilDataW'(nack_q[s]) << StatusNackI2c;
    end

    assign bus_stuck_d = (bus_stuck_q && !(bus_status_write && write_set_bits[BusStatusStuckI2c]))
        || bus_stuck_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 0; s < NumSensors; s++) begin
          dev_addr_shadow_q[s] <= (s % SlotsPerAddrPair == 0) ? DevAddrEvenI2c : DevAddrOddI2c;
          dev_addr_active_q[s] <= (s % SlotsPerAddrPair == 0) ? DevAddrEvenI2c : DevAddrOddI2c;
        end
        nack_q            <= '0;
        nack_count_q      <= '0;
        bus_stuck_q       <= 1'b0;
        bus_clear_count_q <= '0;
        bus_stuck_count_q <= '0;
      end else begin
        // The copy takes the shadow before a write of this cycle, as for the SPI shadows.
        if (apply_ack_i) begin
          dev_addr_active_q <= dev_addr_shadow_q;
        end
        for (int s = 0; s < NumSensors; s++) begin
          if (dev_addr_write[s]) begin
            dev_addr_shadow_q[s] <= dev_addr_merged;
          end
          if (nack_event[s]) begin
            nack_count_q[s] <= nack_count_q[s] + 1'b1;
          end
        end
        nack_q      <= nack_d;
        bus_stuck_q <= bus_stuck_d;
        if (bus_clear_i) begin
          bus_clear_count_q <= bus_clear_count_q + 1'b1;
        end
        if (bus_stuck_i) begin
          bus_stuck_count_q <= bus_stuck_count_q + 1'b1;
        end
      end
    end

    assign dev_addr_o  = dev_addr_active_q;
    assign table_marks = table_write | dev_addr_mark;
    assign status_word = status_word_spi | status_word_i2c;
    assign irq_events  = irq_set | irq_set_i2c;

    always_comb begin
      irq_set_i2c = '0;
      irq_set_i2c[IrqNackI2c] = |nack_event;
      irq_set_i2c[IrqBusClearI2c] = bus_clear_i;
      irq_set_i2c[IrqBusStuckI2c] = bus_stuck_i;
    end

    // Zero for every register of the SPI map, which read_word_spi carries.
    always_comb begin
      read_word_i2c = '0;
      case (read_sel.kind)
        RegSelBusStatus: begin
          read_word_i2c[BusStatusStuckI2c] = bus_stuck_q;
          read_word_i2c[BusStatusSclI2c]   = scl_level_i;
          read_word_i2c[BusStatusSdaI2c]   = sda_level_i;
        end
        RegSelBusClearCount: read_word_i2c = bus_clear_count_q;
        RegSelBusStuckCount: read_word_i2c = bus_stuck_count_q;
        RegSelI2cTiming: read_word_i2c = I2C_TIMING_VALUE;
        RegSelStretchLimit: read_word_i2c = STRETCH_LIMIT_VALUE;
        RegSelDeviceAddr: begin
          for (int s = 0; s < NumSensors; s++) begin
            if (read_sensor_hit[s]) begin
              read_word_i2c = AxilDataW'(dev_addr_shadow_q[s]);
            end
          end
        end
        RegSelNackCount: begin
          for (int s = 0; s < NumSensors; s++) begin
            if (read_sensor_hit[s]) begin
              read_word_i2c = nack_count_q[s];
            end
          end
        end
        default: ;
      endcase
    end

    // The SPI map's registers read zero in read_word_i2c, the I2C additions in read_word_spi.
    assign read_word = read_word_spi | read_word_i2c;
  end else begin : gen_spi_regs
    // The SPI map alone: the I2C registers, inputs and outputs are absent.
    logic unused_i2c;

    assign write_sel = write_sel_spi;
    assign read_sel = read_sel_spi;
    assign table_marks = table_write;
    assign status_word = status_word_spi;
    assign irq_events = irq_set;
    assign read_word = read_word_spi;
    assign dev_addr_o = '0;
    assign unused_i2c = ^{bus_clear_i, bus_stuck_i, scl_level_i, sda_level_i, I2C_TIMING_VALUE,
                          STRETCH_LIMIT_VALUE};
  end

  // Inputs this block does not use: AXI protection attributes, the byte offset inside a
  // register, and the init-done event (the register map has no field for it).
  logic [NumSensors-1:0] unused_init_done;
  logic                  unused_axil;

  always_comb begin
    for (int s = 0; s < NumSensors; s++) begin
      unused_init_done[s] = sensor_event_i[s].init_done;
    end
  end

  assign unused_axil = ^{
          axil_req_i.awprot,
          axil_req_i.arprot,
          axil_req_i.awaddr[EntryShift-1:0],
          axil_req_i.araddr[EntryShift-1:0]
      };

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset read by the assertions' disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET

  // The concurrent checks look one edge ahead (1'b1 |=> check): the first edge of a simulation
  // samples the power-up state before any reset, and the check of an attempt started there
  // falls into the reset that follows.

  // Port-level monitor: AXI4-Lite handshakes counted at the ports, the address of the open
  // write and read, and last-cycle copies of the response channels. Shared by the concurrent
  // checks that the simulations run and by the one-expression forms of the formal proof.
  localparam logic [AxilAddrW-1:0] SpecGlobalRegs[13] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h040,
      12'h044
  };
  // Added by the I2C map (the I2C sequencer's specification, section 6): BUS_STATUS,
  // BUS_CLEAR_COUNT, BUS_STUCK_COUNT, I2C_TIMING, STRETCH_LIMIT.
  localparam logic [AxilAddrW-1:0] SpecI2cGlobalRegs[5] = '{
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h048
  };
  // Per-sensor blocks of 0x40 bytes from 0x100; words 0x00 .. 0x34 of a block are mapped,
  // and in the I2C map also DEVICE_ADDR (0x38) and NACK_COUNT (0x3C): the whole block.
  localparam int unsigned SpecFirstBlock = 'h100 / 'h40;
  localparam int unsigned SpecWordsPerBlock = I2C_REGS ? ('h3C / 4) + 1 : ('h34 / 4) + 1;

  // Mapped addresses of the register map (specification, section 10; with I2C_REGS also the
  // I2C block's section 6), by word address (the byte address without addr[1:0], which the
  // map ignores).
  function automatic logic spec_mapped(logic [AxilAddrW-1:2] word_index);
    logic [AxilAddrW-1:0] word_addr;
    int unsigned block;
    int unsigned word_in_block;
    logic mapped;
    word_addr = {word_index, 2'b00};
    block = int'(word_index[AxilAddrW-1:6]);
    word_in_block = int'(word_index[5:2]);
    mapped = 1'b0;
    for (int index = 0; index < 13; index++) begin
      if (word_addr == SpecGlobalRegs[index]) begin
        mapped = 1'b1;
      end
    end
    for (int index = 0; index < 5; index++) begin
      if (I2C_REGS && word_addr == SpecI2cGlobalRegs[index]) begin
        mapped = 1'b1;
      end
    end
    if (block >= SpecFirstBlock && block < SpecFirstBlock + NumSensors
        && word_in_block < SpecWordsPerBlock) begin
      mapped = 1'b1;
    end
    return mapped;
  endfunction

  logic                                aw_handshake;
  logic                                w_handshake;
  logic                                b_handshake;
  logic                                ar_handshake;
  logic                                r_handshake;
  logic [           1:0]               aw_open_q;
  logic [           1:0]               w_open_q;
  logic [           1:0]               ar_open_q;
  logic [ AxilAddrW-1:2]               aw_word_seen_q;
  logic [ AxilAddrW-1:2]               ar_word_seen_q;
  logic                                aw_mapped;
  logic                                ar_mapped;
  logic [           1:0]               bresp_expected;
  logic [           1:0]               rresp_expected;
  logic                                b_stalled_q;
  logic                                r_stalled_q;
  logic [           1:0]               bresp_past_q;
  logic [           1:0]               rresp_past_q;
  logic [ AxilDataW-1:0]               rdata_past_q;
  logic                                apply_ack_past_q;
  // The last-cycle copies below hold a cycle out of reset.
  logic                                past_valid_q;
  logic                                bvalid_past_q;
  // The B of a write to REINIT comes up in this cycle.
  logic                                reinit_answered;
  cfg_t [NumSensors-1:0]               sensor_cfg_past_q;
  logic [NumSensors-1:0][DevAddrW-1:0] dev_addr_past_q;

  assign aw_handshake = axil_req_i.awvalid && axil_rsp_o.awready;
  assign w_handshake = axil_req_i.wvalid && axil_rsp_o.wready;
  assign b_handshake = axil_rsp_o.bvalid && axil_req_i.bready;
  assign ar_handshake = axil_req_i.arvalid && axil_rsp_o.arready;
  assign r_handshake = axil_rsp_o.rvalid && axil_req_i.rready;
  assign aw_mapped = spec_mapped(aw_word_seen_q);
  assign ar_mapped = spec_mapped(ar_word_seen_q);
  assign bresp_expected = aw_mapped ? AxiRespOkay : AxiRespSlverr;
  assign rresp_expected = ar_mapped ? AxiRespOkay : AxiRespSlverr;
  assign reinit_answered = axil_rsp_o.bvalid && !bvalid_past_q
      && aw_word_seen_q == RegReinit[AxilAddrW-1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q <= '0;
      ar_open_q <= '0;
      aw_word_seen_q <= '0;
      ar_word_seen_q <= '0;
      b_stalled_q <= 1'b0;
      r_stalled_q <= 1'b0;
      bresp_past_q <= '0;
      rresp_past_q <= '0;
      rdata_past_q <= '0;
      apply_ack_past_q <= 1'b0;
      past_valid_q <= 1'b0;
      bvalid_past_q <= 1'b0;
      sensor_cfg_past_q <= '0;
      dev_addr_past_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_handshake) - 2'(b_handshake);
      w_open_q  <= w_open_q + 2'(w_handshake) - 2'(b_handshake);
      ar_open_q <= ar_open_q + 2'(ar_handshake) - 2'(r_handshake);
      if (aw_handshake) begin
        aw_word_seen_q <= axil_req_i.awaddr[AxilAddrW-1:2];
      end
      if (ar_handshake) begin
        ar_word_seen_q <= axil_req_i.araddr[AxilAddrW-1:2];
      end
      b_stalled_q <= axil_rsp_o.bvalid && !axil_req_i.bready;
      r_stalled_q <= axil_rsp_o.rvalid && !axil_req_i.rready;
      bresp_past_q <= axil_rsp_o.bresp;
      rresp_past_q <= axil_rsp_o.rresp;
      rdata_past_q <= axil_rsp_o.rdata;
      apply_ack_past_q <= apply_ack_i;
      past_valid_q <= 1'b1;
      bvalid_past_q <= axil_rsp_o.bvalid;
      sensor_cfg_past_q <= sensor_cfg_o;
      dev_addr_past_q <= dev_addr_o;
    end
  end

`ifdef FORMAL
  // One-expression forms of the checks below, for the formal proof (tests/accel_seq/formal).
  always_comb begin
    if (rst_ni) begin
      one_write_open_f : assert (aw_open_q <= 2'd1 && w_open_q <= 2'd1);
      one_read_open_f : assert (ar_open_q <= 2'd1);
      b_per_write_f : assert (axil_rsp_o.bvalid == (aw_open_q == 2'd1 && w_open_q == 2'd1));
      r_per_read_f : assert (axil_rsp_o.rvalid == (ar_open_q == 2'd1));
      b_held_f : assert (!b_stalled_q || (axil_rsp_o.bvalid && axil_rsp_o.bresp == bresp_past_q));
      r_held_f :
      assert (!r_stalled_q || (axil_rsp_o.rvalid && axil_rsp_o.rresp == rresp_past_q &&
          axil_rsp_o.rdata == rdata_past_q));
      bresp_decode_f : assert (!axil_rsp_o.bvalid || axil_rsp_o.bresp == bresp_expected);
      rresp_decode_f : assert (!axil_rsp_o.rvalid || axil_rsp_o.rresp == rresp_expected);
      unmapped_read_zero_f : assert (!axil_rsp_o.rvalid || ar_mapped || axil_rsp_o.rdata == '0);
      config_only_at_apply_f :
      assert (!past_valid_q || apply_ack_past_q || sensor_cfg_o == sensor_cfg_past_q);
      dev_addr_only_at_apply_f :
      assert (!past_valid_q || apply_ack_past_q || dev_addr_o == dev_addr_past_q);
    end
  end

  for (genvar s = 0; s < NumSensors; s++) begin : gen_restart_f
    always_comb begin
      if (rst_ni) begin
        restart_has_cause_f : assert (!restart_o[s] || apply_ack_past_q || reinit_answered);
      end
    end
  end
`else
  // At most one write (AW and W) and one read open.
  one_write_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> aw_open_q <= 2'd1 && w_open_q <= 2'd1)
  else $error("ivory_csr: more than one write outstanding");

  one_read_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ar_open_q <= 2'd1)
  else $error("ivory_csr: more than one read outstanding");

  // B is up exactly while an accepted AW and W wait for it: one B per accepted write, in
  // either channel order, and none without both. R likewise for an accepted read.
  b_per_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> axil_rsp_o.bvalid == (aw_open_q == 2'd1 && w_open_q == 2'd1))
  else $error("ivory_csr: B response not one per accepted write");

  r_per_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> axil_rsp_o.rvalid == (ar_open_q == 2'd1))
  else $error("ivory_csr: R response not one per accepted read");

  // B and R hold until taken, with stable response fields.
  b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(b_stalled_q) || (axil_rsp_o.bvalid && axil_rsp_o.bresp == bresp_past_q))
  else $error("ivory_csr: B response dropped or changed before bready");

  r_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(r_stalled_q) || (axil_rsp_o.rvalid && axil_rsp_o.rresp == rresp_past_q
      && axil_rsp_o.rdata == rdata_past_q))
  else $error("ivory_csr: R response dropped or changed before rready");

  // SLVERR exactly for the addresses the register map leaves unmapped; their reads are zero.
  bresp_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(axil_rsp_o.bvalid) || (axil_rsp_o.bresp == bresp_expected))
  else $error("ivory_csr: BRESP %0d for address 0x%03h", axil_rsp_o.bresp, {aw_word_seen_q, 2'b00});

  rresp_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(axil_rsp_o.rvalid) || (axil_rsp_o.rresp == rresp_expected))
  else $error("ivory_csr: RRESP %0d for address 0x%03h", axil_rsp_o.rresp, {ar_word_seen_q, 2'b00});

  unmapped_read_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(axil_rsp_o.rvalid && !ar_mapped) || (axil_rsp_o.rdata == '0))
  else $error("ivory_csr: read of unmapped address 0x%03h not zero", {ar_word_seen_q, 2'b00});

  // The scheduler acknowledges only a pending apply (an input check).
  apply_ack_when_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> !(apply_ack_i) || (apply_req_o))
  else $error("ivory_csr: apply_ack without apply_req");

  // A restart comes in the cycle after an apply or with the B of a REINIT write, never else.
  for (genvar s = 0; s < NumSensors; s++) begin : gen_restart_asserts
    restart_has_cause_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(restart_o[s]) || (apply_ack_past_q || reinit_answered))
    else $error("ivory_csr: restart of sensor %0d without an apply or a REINIT write", s);
  end

  // The active configuration moves only in the cycle after apply_ack.
  config_only_at_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(past_valid_q && !apply_ack_past_q) || (sensor_cfg_o == sensor_cfg_past_q))
  else $error("ivory_csr: sensor_cfg_o changed outside an apply");

  // DEVICE_ADDR likewise (zeros throughout without I2C_REGS).
  dev_addr_only_at_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !(past_valid_q && !apply_ack_past_q) || (dev_addr_o == dev_addr_past_q))
  else $error("ivory_csr: dev_addr_o changed outside an apply");

  // Antecedents of the implications above, and both channel orders of a write.
  b_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_stalled_q);
  r_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_stalled_q);
  b_slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_rsp_o.bvalid && !aw_mapped);
  b_okay_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_rsp_o.bvalid && aw_mapped);
  r_slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_rsp_o.rvalid && !ar_mapped);
  r_okay_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_rsp_o.rvalid && ar_mapped);
  aw_before_w_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      aw_handshake && !w_handshake && w_open_q == '0);
  w_before_aw_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      w_handshake && !aw_handshake && aw_open_q == '0);
  apply_ack_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_i);
  restart_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_o != '0);

  // The I2C additions: sticky bits, counters and IRQ bits follow their events; a DEVICE_ADDR
  // write marks its sensor for a restart at the next apply.
  if (I2C_REGS) begin : gen_i2c_checks
    bus_stuck_sticky_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bus_stuck_i |=> gen_i2c_regs.bus_stuck_q && irq_status_q[gen_i2c_regs.IrqBusStuckI2c])
    else $error("ivory_csr: BUS_STUCK not recorded in BUS_STATUS and IRQ_STATUS");

    bus_clear_irq_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bus_clear_i |=> irq_status_q[gen_i2c_regs.IrqBusClearI2c])
    else $error("ivory_csr: bus clear not recorded in IRQ_STATUS");

    // Each counter moves by one exactly in the cycle after its event.
    bus_stuck_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        1'b1 |=> gen_i2c_regs.bus_stuck_count_q
        == $past(
        gen_i2c_regs.bus_stuck_count_q
    ) + CounterW'($past(
        bus_stuck_i
    )))
    else $error("ivory_csr: BUS_STUCK_COUNT does not count bus_stuck_i");

    bus_clear_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        1'b1 |=> gen_i2c_regs.bus_clear_count_q
        == $past(
        gen_i2c_regs.bus_clear_count_q
    ) + CounterW'($past(
        bus_clear_i
    )))
    else $error("ivory_csr: BUS_CLEAR_COUNT does not count bus_clear_i");

    for (genvar s = 0; s < NumSensors; s++) begin : gen_sensor
      nack_sticky_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          gen_i2c_regs.nack_event[s] |=> gen_i2c_regs.nack_q[s]
          && irq_status_q[gen_i2c_regs.IrqNackI2c])
      else $error("ivory_csr: NACK of sensor %0d not recorded in STATUS and IRQ_STATUS", s);

      nack_count_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          1'b1 |=> gen_i2c_regs.nack_count_q[s]
          == $past(
          gen_i2c_regs.nack_count_q[s]
      ) + CounterW'($past(
          gen_i2c_regs.nack_event[s]
      )))
      else $error("ivory_csr: NACK_COUNT of sensor %0d does not count its NACK events", s);

      dev_addr_marks_restart_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          gen_i2c_regs.dev_addr_mark[s] |=> table_written_q[s])
      else $error("ivory_csr: DEVICE_ADDR write of sensor %0d not marked for a restart", s);

      // Only a write to this sensor's DEVICE_ADDR changes its shadow.
      dev_addr_shadow_write_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !gen_i2c_regs.dev_addr_write[s]
          |=> gen_i2c_regs.dev_addr_shadow_q[s] == $past(
          gen_i2c_regs.dev_addr_shadow_q[s]
      ))
      else $error("ivory_csr: DEVICE_ADDR shadow of sensor %0d changed without a write", s);

      nack_event_c :
      cover property (@(posedge clk_i) disable iff (!rst_ni) gen_i2c_regs.nack_event[s]);
      dev_addr_mark_c :
      cover property (@(posedge clk_i) disable iff (!rst_ni) gen_i2c_regs.dev_addr_mark[s]);
    end

    bus_stuck_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bus_stuck_i);
    bus_clear_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) bus_clear_i);
    dev_addr_applied_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid_q && apply_ack_past_q && dev_addr_o != dev_addr_past_q);
  end
`endif
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
