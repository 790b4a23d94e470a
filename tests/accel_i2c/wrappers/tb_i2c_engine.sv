// Thin top of the I2C bit engine for its unit tests: the bus timing fields of the
// configuration as integer parameters (defaults from the package), the request and the
// response as flat vectors.
module tb_i2c_engine #(
    parameter int unsigned SCL_LOW_CYCLES  = ivory_accel_i2c_pkg::I2cCfgDefault.scl_low_cycles,
    parameter int unsigned SCL_HIGH_CYCLES = ivory_accel_i2c_pkg::I2cCfgDefault.scl_high_cycles,
    parameter int unsigned STRETCH_LIMIT   = ivory_accel_i2c_pkg::I2cCfgDefault.stretch_limit
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             req_valid_i,
    output logic                                             req_ready_o,
    input  logic [$bits(ivory_accel_i2c_pkg::i2c_req_t)-1:0] req_i,
    output logic                                             rsp_valid_o,
    output logic [$bits(ivory_accel_i2c_pkg::i2c_rsp_t)-1:0] rsp_o,
    output logic                                             bus_clear_o,
    output logic                                             scl_level_o,
    output logic                                             sda_level_o,
    output logic                                             scl_oe_o,
    input  logic                                             scl_i,
    output logic                                             sda_oe_o,
    input  logic                                             sda_i
);

  localparam ivory_accel_i2c_pkg::i2c_cfg_t Cfg = '{
      num_sensors: ivory_accel_i2c_pkg::I2cCfgDefault.num_sensors,
      scl_low_cycles: SCL_LOW_CYCLES,
      scl_high_cycles: SCL_HIGH_CYCLES,
      glitch_cycles: ivory_accel_i2c_pkg::I2cCfgDefault.glitch_cycles,
      watchdog_cycles: ivory_accel_i2c_pkg::I2cCfgDefault.watchdog_cycles,
      fifo_depth: ivory_accel_i2c_pkg::I2cCfgDefault.fifo_depth,
      stretch_limit: STRETCH_LIMIT
  };

  ivory_accel_i2c_pkg::i2c_req_t req;
  ivory_accel_i2c_pkg::i2c_rsp_t rsp;

  assign req   = ivory_accel_i2c_pkg::i2c_req_t'(req_i);
  assign rsp_o = rsp;

  ivory_i2c_engine #(
      .CFG  (Cfg),
      .req_t(ivory_accel_i2c_pkg::i2c_req_t),
      .rsp_t(ivory_accel_i2c_pkg::i2c_rsp_t)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp),
      .bus_clear_o(bus_clear_o),
      .scl_level_o(scl_level_o),
      .sda_level_o(sda_level_o),
      .scl_oe_o   (scl_oe_o),
      .scl_i      (scl_i),
      .sda_oe_o   (sda_oe_o),
      .sda_i      (sda_i)
  );

endmodule
