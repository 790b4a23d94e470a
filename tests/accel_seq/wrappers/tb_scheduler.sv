// Test top of the transfer scheduler for NUM_SENSORS sensors, everything else at the default
// configuration. The per-sensor request array and the structs are flat vectors here, element
// s of an array in bits [s * width +: width]; num_sensors_o reports the built count.
module tb_scheduler
  import ivory_accel_pkg::*;
#(
    parameter int unsigned NUM_SENSORS = AccelCfgDefault.num_sensors
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [                    NUM_SENSORS-1:0] sensor_req_valid_i,
    input  logic [NUM_SENSORS*$bits(sensor_req_t)-1:0] sensor_req_i,
    output logic [                    NUM_SENSORS-1:0] grant_o,
    output logic [                    NUM_SENSORS-1:0] done_o,
    output logic [                MaxBurstBytes*8-1:0] rdata_o,
    output logic                                       spi_req_valid_o,
    input  logic                                       spi_req_ready_i,
    output logic [               $bits(spi_req_t)-1:0] spi_req_o,
    input  logic                                       spi_rsp_valid_i,
    input  logic [               $bits(spi_rsp_t)-1:0] spi_rsp_i,
    output logic                                       frame_valid_o,
    output logic [             $bits(frame_req_t)-1:0] frame_o,
    input  logic                                       apply_req_i,
    output logic                                       apply_ack_o,
    output logic [                               31:0] num_sensors_o
);

  localparam accel_cfg_t Cfg = '{
      num_sensors: NUM_SENSORS,
      sclk_div: AccelCfgDefault.sclk_div,
      glitch_cycles: AccelCfgDefault.glitch_cycles,
      watchdog_cycles: AccelCfgDefault.watchdog_cycles,
      fifo_depth: AccelCfgDefault.fifo_depth
  };

  assign num_sensors_o = Cfg.num_sensors;

  ivory_scheduler #(
      .CFG(Cfg)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sensor_req_valid_i(sensor_req_valid_i),
      .sensor_req_i      (sensor_req_i),
      .grant_o           (grant_o),
      .done_o            (done_o),
      .rdata_o           (rdata_o),
      .spi_req_valid_o   (spi_req_valid_o),
      .spi_req_ready_i   (spi_req_ready_i),
      .spi_req_o         (spi_req_o),
      .spi_rsp_valid_i   (spi_rsp_valid_i),
      .spi_rsp_i         (spi_rsp_i),
      .frame_valid_o     (frame_valid_o),
      .frame_o           (frame_o),
      .apply_req_i       (apply_req_i),
      .apply_ack_o       (apply_ack_o)
  );

endmodule
