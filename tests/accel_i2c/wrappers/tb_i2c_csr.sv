// Test top of the register block in I2C mode (I2C_REGS, specification section 6), each
// I2C configuration field a parameter (the package default unless set per build): the
// AXI4-Lite request and response as flat s_axil_* ports, the struct array ports as flat
// vectors (sensor 0 least significant), and the configuration figures the test models.
module tb_i2c_csr
  import ivory_accel_pkg::*;
  import ivory_accel_i2c_pkg::*;
#(
    parameter int unsigned NUM_SENSORS = I2cCfgDefault.num_sensors,
    parameter int unsigned SCL_LOW_CYCLES = I2cCfgDefault.scl_low_cycles,
    parameter int unsigned SCL_HIGH_CYCLES = I2cCfgDefault.scl_high_cycles,
    parameter int unsigned GLITCH_CYCLES = I2cCfgDefault.glitch_cycles,
    parameter int unsigned WATCHDOG_CYCLES = I2cCfgDefault.watchdog_cycles,
    parameter int unsigned FIFO_DEPTH = I2cCfgDefault.fifo_depth,
    parameter int unsigned STRETCH_LIMIT = I2cCfgDefault.stretch_limit,
    localparam i2c_cfg_t Cfg = '{
        num_sensors: NUM_SENSORS,
        scl_low_cycles: SCL_LOW_CYCLES,
        scl_high_cycles: SCL_HIGH_CYCLES,
        glitch_cycles: GLITCH_CYCLES,
        watchdog_cycles: WATCHDOG_CYCLES,
        fifo_depth: FIFO_DEPTH,
        stretch_limit: STRETCH_LIMIT
    },
    localparam int unsigned NumSensors = Cfg.num_sensors,
    localparam int unsigned CfgW = $bits(sensor_cfg_t),
    localparam int unsigned StatusW = $bits(sensor_status_t),
    localparam int unsigned EventW = $bits(i2c_sensor_event_t)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [          AxilAddrW-1:0] s_axil_awaddr,
    input  logic [                    2:0] s_axil_awprot,
    input  logic                           s_axil_awvalid,
    output logic                           s_axil_awready,
    input  logic [          AxilDataW-1:0] s_axil_wdata,
    input  logic [        AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                           s_axil_wvalid,
    output logic                           s_axil_wready,
    output logic [                    1:0] s_axil_bresp,
    output logic                           s_axil_bvalid,
    input  logic                           s_axil_bready,
    input  logic [          AxilAddrW-1:0] s_axil_araddr,
    input  logic [                    2:0] s_axil_arprot,
    input  logic                           s_axil_arvalid,
    output logic                           s_axil_arready,
    output logic [          AxilDataW-1:0] s_axil_rdata,
    output logic [                    1:0] s_axil_rresp,
    output logic                           s_axil_rvalid,
    input  logic                           s_axil_rready,
    output logic [    NumSensors*CfgW-1:0] sensor_cfg_o,
    output logic [         NumSensors-1:0] restart_o,
    output logic                           apply_req_o,
    input  logic                           apply_ack_i,
    input  logic [ NumSensors*StatusW-1:0] sensor_status_i,
    input  logic [  NumSensors*EventW-1:0] sensor_event_i,
    input  logic                           suspect_i,
    input  logic [         SensorIdxW-1:0] suspect_sensor_i,
    input  logic                           drop_i,
    input  logic [         SensorIdxW-1:0] drop_sensor_i,
    input  logic [                    5:0] fifo_level_i,
    input  logic [              TimeW-1:0] time_i,
    output logic                           irq_o,
    output logic [NumSensors*I2cAddrW-1:0] dev_addr_o,
    input  logic                           bus_clear_i,
    input  logic                           bus_stuck_i,
    input  logic                           scl_level_i,
    input  logic                           sda_level_i,
    output logic [                   31:0] cfg_num_sensors_o,
    output logic [                   31:0] cfg_scl_low_cycles_o,
    output logic [                   31:0] cfg_scl_high_cycles_o,
    output logic [                   31:0] cfg_glitch_cycles_o,
    output logic [                   31:0] cfg_watchdog_cycles_o,
    output logic [                   31:0] cfg_fifo_depth_o,
    output logic [                   31:0] cfg_stretch_limit_o
);

  // The SPI configuration struct the reused units take (specification, section 11).
  localparam accel_cfg_t SeqCfg = seq_cfg(Cfg);

  // Read-only words of the I2C map (section 6): CONFIG without SCLK_DIV, and I2C_TIMING.
  localparam int unsigned ConfigNumSensorsLsb = 0;
  localparam int unsigned ConfigNumSensorsW = 4;
  localparam int unsigned ConfigFifoDepthLsb = 8;
  localparam int unsigned ConfigGlitchLsb = 24;
  localparam int unsigned ConfigFieldW = 8;
  localparam int unsigned TimingFieldW = 8;
  localparam logic [AxilDataW-1:0] ConfigWordI2c =
      (AxilDataW'(Cfg.num_sensors[ConfigNumSensorsW-1:0]) << ConfigNumSensorsLsb)
      | (AxilDataW'(Cfg.fifo_depth[ConfigFieldW-1:0]) << ConfigFifoDepthLsb)
      | (AxilDataW'(Cfg.glitch_cycles[ConfigFieldW-1:0]) << ConfigGlitchLsb);
  localparam logic [AxilDataW-1:0] TimingWordI2c =
      (AxilDataW'(Cfg.scl_low_cycles[TimingFieldW-1:0]) << TimingSclLowLsb)
      | (AxilDataW'(Cfg.scl_high_cycles[TimingFieldW-1:0]) << TimingSclHighLsb);

  axil_req_t                                        axil_req;
  axil_rsp_t                                        axil_rsp;
  sensor_cfg_t       [NumSensors-1:0]               sensor_cfg;
  sensor_status_t    [NumSensors-1:0]               sensor_status;
  i2c_sensor_event_t [NumSensors-1:0]               sensor_event;
  logic              [NumSensors-1:0][I2cAddrW-1:0] dev_addr;

  // The built configuration, so the test can check it models the one it runs against.
  assign cfg_num_sensors_o = Cfg.num_sensors;
  assign cfg_scl_low_cycles_o = Cfg.scl_low_cycles;
  assign cfg_scl_high_cycles_o = Cfg.scl_high_cycles;
  assign cfg_glitch_cycles_o = Cfg.glitch_cycles;
  assign cfg_watchdog_cycles_o = Cfg.watchdog_cycles;
  assign cfg_fifo_depth_o = Cfg.fifo_depth;
  assign cfg_stretch_limit_o = Cfg.stretch_limit;

  assign axil_req = '{
          awaddr: s_axil_awaddr,
          awprot: s_axil_awprot,
          awvalid: s_axil_awvalid,
          wdata: s_axil_wdata,
          wstrb: s_axil_wstrb,
          wvalid: s_axil_wvalid,
          bready: s_axil_bready,
          araddr: s_axil_araddr,
          arprot: s_axil_arprot,
          arvalid: s_axil_arvalid,
          rready: s_axil_rready
      };

  assign s_axil_awready = axil_rsp.awready;
  assign s_axil_wready = axil_rsp.wready;
  assign s_axil_bresp = axil_rsp.bresp;
  assign s_axil_bvalid = axil_rsp.bvalid;
  assign s_axil_arready = axil_rsp.arready;
  assign s_axil_rdata = axil_rsp.rdata;
  assign s_axil_rresp = axil_rsp.rresp;
  assign s_axil_rvalid = axil_rsp.rvalid;

  assign sensor_cfg_o = sensor_cfg;
  assign sensor_status = sensor_status_i;
  assign sensor_event = sensor_event_i;
  assign dev_addr_o = dev_addr;

  ivory_csr #(
      .CFG                (SeqCfg),
      .event_t            (i2c_sensor_event_t),
      .I2C_REGS           (1'b1),
      .ID_VALUE           (IdValueI2c),
      .POLL_PERIOD_RESET  (PollPeriodDefaultI2c),
      .INIT_TABLE_RESET   (default_init_table_i2c()),
      .ENABLE_RESET       (default_enable_i2c()),
      .CONFIG_VALUE       (ConfigWordI2c),
      .I2C_TIMING_VALUE   (TimingWordI2c),
      .STRETCH_LIMIT_VALUE(AxilDataW'(Cfg.stretch_limit))
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axil_req_i      (axil_req),
      .axil_rsp_o      (axil_rsp),
      .sensor_cfg_o    (sensor_cfg),
      .restart_o       (restart_o),
      .apply_req_o     (apply_req_o),
      .apply_ack_i     (apply_ack_i),
      .sensor_status_i (sensor_status),
      .sensor_event_i  (sensor_event),
      .suspect_i       (suspect_i),
      .suspect_sensor_i(suspect_sensor_i),
      .drop_i          (drop_i),
      .drop_sensor_i   (drop_sensor_i),
      .fifo_level_i    (fifo_level_i),
      .time_i          (time_i),
      .irq_o           (irq_o),
      .dev_addr_o      (dev_addr),
      .bus_clear_i     (bus_clear_i),
      .bus_stuck_i     (bus_stuck_i),
      .scl_level_i     (scl_level_i),
      .sda_level_i     (sda_level_i)
  );

endmodule
