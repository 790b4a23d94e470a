// Test top of the register block, each configuration field a parameter (the package default
// unless set per build): the AXI4-Lite request and response as the top level's flat s_axil_*
// ports, the struct array ports as flat vectors (sensor 0 least significant), and the
// configuration figures the test models.
module tb_csr_cfg
  import ivory_accel_pkg::*;
#(
    parameter int unsigned NUM_SENSORS = AccelCfgDefault.num_sensors,
    parameter int unsigned SCLK_DIV = AccelCfgDefault.sclk_div,
    parameter int unsigned GLITCH_CYCLES = AccelCfgDefault.glitch_cycles,
    parameter int unsigned WATCHDOG_CYCLES = AccelCfgDefault.watchdog_cycles,
    parameter int unsigned FIFO_DEPTH = AccelCfgDefault.fifo_depth,
    localparam accel_cfg_t Cfg = '{
        num_sensors: NUM_SENSORS,
        sclk_div: SCLK_DIV,
        glitch_cycles: GLITCH_CYCLES,
        watchdog_cycles: WATCHDOG_CYCLES,
        fifo_depth: FIFO_DEPTH
    },
    localparam int unsigned NumSensors = Cfg.num_sensors,
    localparam int unsigned CfgW = $bits(sensor_cfg_t),
    localparam int unsigned StatusW = $bits(sensor_status_t),
    localparam int unsigned EventW = $bits(sensor_event_t)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [         AxilAddrW-1:0] s_axil_awaddr,
    input  logic [                   2:0] s_axil_awprot,
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [         AxilDataW-1:0] s_axil_wdata,
    input  logic [       AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    output logic [                   1:0] s_axil_bresp,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    input  logic [         AxilAddrW-1:0] s_axil_araddr,
    input  logic [                   2:0] s_axil_arprot,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    output logic [         AxilDataW-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [   NumSensors*CfgW-1:0] sensor_cfg_o,
    output logic [        NumSensors-1:0] restart_o,
    output logic                          apply_req_o,
    input  logic                          apply_ack_i,
    input  logic [NumSensors*StatusW-1:0] sensor_status_i,
    input  logic [ NumSensors*EventW-1:0] sensor_event_i,
    input  logic                          suspect_i,
    input  logic [        SensorIdxW-1:0] suspect_sensor_i,
    input  logic                          drop_i,
    input  logic [        SensorIdxW-1:0] drop_sensor_i,
    input  logic [                   5:0] fifo_level_i,
    input  logic [             TimeW-1:0] time_i,
    output logic                          irq_o,
    output logic [                  31:0] cfg_num_sensors_o,
    output logic [                  31:0] cfg_sclk_div_o,
    output logic [                  31:0] cfg_glitch_cycles_o,
    output logic [                  31:0] cfg_watchdog_cycles_o,
    output logic [                  31:0] cfg_fifo_depth_o
);

  axil_req_t                       axil_req;
  axil_rsp_t                       axil_rsp;
  sensor_cfg_t    [NumSensors-1:0] sensor_cfg;
  sensor_status_t [NumSensors-1:0] sensor_status;
  sensor_event_t  [NumSensors-1:0] sensor_event;

  // The built configuration, so the test can check it models the one it runs against.
  assign cfg_num_sensors_o = Cfg.num_sensors;
  assign cfg_sclk_div_o = Cfg.sclk_div;
  assign cfg_glitch_cycles_o = Cfg.glitch_cycles;
  assign cfg_watchdog_cycles_o = Cfg.watchdog_cycles;
  assign cfg_fifo_depth_o = Cfg.fifo_depth;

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

  // The SPI map has no DEVICE_ADDR; the register block drives zeros.
  logic [NumSensors-1:0][6:0] unused_dev_addr;

  ivory_csr #(
      .CFG(Cfg)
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
      .dev_addr_o      (unused_dev_addr)
  );

endmodule
