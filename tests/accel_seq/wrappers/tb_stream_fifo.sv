// Test top of the sample FIFO at a chosen depth; everything else at the default
// configuration. depth_o reports the built depth to the test.
module tb_stream_fifo
  import ivory_accel_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = AccelCfgDefault.fifo_depth
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    input  logic [     BeatW-1:0] push_beat_i,
    output logic [     BeatW-1:0] m_axis_tdata_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic                  m_axis_tlast_o,
    output logic                  drop_o,
    output logic [SensorIdxW-1:0] drop_sensor_o,
    output logic [           5:0] level_o,
    output logic [          31:0] depth_o
);

  localparam accel_cfg_t Cfg = '{
      num_sensors: AccelCfgDefault.num_sensors,
      sclk_div: AccelCfgDefault.sclk_div,
      glitch_cycles: AccelCfgDefault.glitch_cycles,
      watchdog_cycles: AccelCfgDefault.watchdog_cycles,
      fifo_depth: FIFO_DEPTH
  };

  assign depth_o = Cfg.fifo_depth;

  ivory_stream_fifo #(
      .CFG(Cfg)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_beat_i    (push_beat_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .drop_o         (drop_o),
      .drop_sensor_o  (drop_sensor_o),
      .level_o        (level_o)
  );

endmodule
