// Test top: the sequencer built for NUM_SENSORS sensors, SCLK_DIV and WATCHDOG_CYCLES, the other
// configuration fields at their defaults. Same flat ports as ivory_accel_seq; the nCS and
// data-ready vectors are NUM_SENSORS wide.
module tb_accel_seq_cfg
  import ivory_accel_pkg::*;
#(
    parameter int unsigned NUM_SENSORS = AccelCfgDefault.num_sensors,
    parameter int unsigned SCLK_DIV = AccelCfgDefault.sclk_div,
    parameter int unsigned WATCHDOG_CYCLES = AccelCfgDefault.watchdog_cycles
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
    output logic                   spi_sclk_o,
    output logic [NUM_SENSORS-1:0] spi_ncs_o,
    output logic                   spi_sdio_o,
    output logic                   spi_sdio_oe_o,
    input  logic                   spi_sdio_i,
    input  logic [NUM_SENSORS-1:0] int_i,
    output logic                   irq_o,
    output logic [      TimeW-1:0] timebase_o
);

  localparam accel_cfg_t Cfg = '{
      num_sensors: NUM_SENSORS,
      sclk_div: SCLK_DIV,
      glitch_cycles: AccelCfgDefault.glitch_cycles,
      watchdog_cycles: WATCHDOG_CYCLES,
      fifo_depth: AccelCfgDefault.fifo_depth
  };

  ivory_accel_seq #(
      .CFG(Cfg)
  ) u_accel_seq (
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
      .spi_sclk_o    (spi_sclk_o),
      .spi_ncs_o     (spi_ncs_o),
      .spi_sdio_o    (spi_sdio_o),
      .spi_sdio_oe_o (spi_sdio_oe_o),
      .spi_sdio_i    (spi_sdio_i),
      .int_i         (int_i),
      .irq_o         (irq_o),
      .timebase_o    (timebase_o)
  );

endmodule
