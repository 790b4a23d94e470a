// Eight-sensor build of the SPI bit engine for the engine unit tests: the default
// configuration with num_sensors = 8 (the most the bus takes), and the request and
// response as flat vectors.
module tb_spi3w_engine_n8 (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         req_valid_i,
    output logic                                         req_ready_o,
    input  logic [$bits(ivory_accel_pkg::spi_req_t)-1:0] req_i,
    output logic                                         rsp_valid_o,
    output logic [$bits(ivory_accel_pkg::spi_rsp_t)-1:0] rsp_o,
    output logic                                         sclk_o,
    output logic [      ivory_accel_pkg::MaxSensors-1:0] ncs_o,
    output logic                                         sdio_o,
    output logic                                         sdio_oe_o,
    input  logic                                         sdio_i
);

  localparam ivory_accel_pkg::accel_cfg_t Cfg = '{
      num_sensors: ivory_accel_pkg::MaxSensors,
      sclk_div: ivory_accel_pkg::AccelCfgDefault.sclk_div,
      glitch_cycles: ivory_accel_pkg::AccelCfgDefault.glitch_cycles,
      watchdog_cycles: ivory_accel_pkg::AccelCfgDefault.watchdog_cycles,
      fifo_depth: ivory_accel_pkg::AccelCfgDefault.fifo_depth
  };

  ivory_accel_pkg::spi_req_t req;
  ivory_accel_pkg::spi_rsp_t rsp;

  assign req   = ivory_accel_pkg::spi_req_t'(req_i);
  assign rsp_o = rsp;

  ivory_spi3w_engine #(
      .CFG  (Cfg),
      .req_t(ivory_accel_pkg::spi_req_t),
      .rsp_t(ivory_accel_pkg::spi_rsp_t)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp),
      .sclk_o     (sclk_o),
      .ncs_o      (ncs_o),
      .sdio_o     (sdio_o),
      .sdio_oe_o  (sdio_oe_o),
      .sdio_i     (sdio_i)
  );

endmodule
