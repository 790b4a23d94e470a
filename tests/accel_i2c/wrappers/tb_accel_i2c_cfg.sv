// Test top: the I2C sequencer built from integer parameters, one per field of i2c_cfg_t
// (defaults from the package). Same flat ports as ivory_accel_i2c_seq; the data-ready vector
// is NUM_SENSORS wide.
module tb_accel_i2c_cfg
  import ivory_accel_pkg::*;
#(
    parameter int unsigned NUM_SENSORS     = ivory_accel_i2c_pkg::I2cCfgDefault.num_sensors,
    parameter int unsigned GLITCH_CYCLES   = ivory_accel_i2c_pkg::I2cCfgDefault.glitch_cycles,
    parameter int unsigned WATCHDOG_CYCLES = ivory_accel_i2c_pkg::I2cCfgDefault.watchdog_cycles,
    parameter int unsigned FIFO_DEPTH      = ivory_accel_i2c_pkg::I2cCfgDefault.fifo_depth,
    parameter int unsigned SCL_LOW_CYCLES  = ivory_accel_i2c_pkg::I2cCfgDefault.scl_low_cycles,
    parameter int unsigned SCL_HIGH_CYCLES = ivory_accel_i2c_pkg::I2cCfgDefault.scl_high_cycles,
    parameter int unsigned STRETCH_LIMIT   = ivory_accel_i2c_pkg::I2cCfgDefault.stretch_limit
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   test_mode_i,
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [      BeatW-1:0] m_axis_tdata,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic                   m_axis_tlast,
    output logic                   i2c_scl_oe_o,
    input  logic                   i2c_scl_i,
    output logic                   i2c_sda_oe_o,
    input  logic                   i2c_sda_i,
    input  logic [NUM_SENSORS-1:0] int_i,
    output logic                   irq_o,
    output logic [      TimeW-1:0] timebase_o
);

  localparam ivory_accel_i2c_pkg::i2c_cfg_t Cfg = '{
      num_sensors: NUM_SENSORS,
      scl_low_cycles: SCL_LOW_CYCLES,
      scl_high_cycles: SCL_HIGH_CYCLES,
      glitch_cycles: GLITCH_CYCLES,
      watchdog_cycles: WATCHDOG_CYCLES,
      fifo_depth: FIFO_DEPTH,
      stretch_limit: STRETCH_LIMIT
  };

  ivory_accel_i2c_seq #(
      .CFG(Cfg)
  ) u_accel_i2c_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .i2c_scl_oe_o  (i2c_scl_oe_o),
      .i2c_scl_i     (i2c_scl_i),
      .i2c_sda_oe_o  (i2c_sda_oe_o),
      .i2c_sda_i     (i2c_sda_i),
      .int_i         (int_i),
      .irq_o         (irq_o),
      .timebase_o    (timebase_o)
  );

endmodule
