// Test top of the data-ready path: one time base whose stamp feeds two qualifiers on the same
// pin, one at the default glitch filter length and one at a filter of GLITCH_SHORT cycles.
module tb_qualifier
  import ivory_accel_pkg::*;
#(
    parameter int unsigned GLITCH_SHORT = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        int_i,
    output logic [31:0] time_o,
    output logic [31:0] stamp_o,
    output logic        qualify_o,
    output logic        level_o,
    output logic [31:0] timestamp_o,
    output logic        int_sync_o,
    output logic        short_qualify_o,
    output logic        short_level_o,
    output logic [31:0] short_timestamp_o,
    output logic        short_int_sync_o,
    output logic [31:0] glitch_default_o,
    output logic [31:0] glitch_short_o
);

  localparam accel_cfg_t CfgShort = '{
      num_sensors: AccelCfgDefault.num_sensors,
      sclk_div: AccelCfgDefault.sclk_div,
      glitch_cycles: GLITCH_SHORT,
      watchdog_cycles: AccelCfgDefault.watchdog_cycles,
      fifo_depth: AccelCfgDefault.fifo_depth
  };

  // The built filter lengths, so the test can check it runs against the configuration it
  // models.
  assign glitch_default_o = AccelCfgDefault.glitch_cycles;
  assign glitch_short_o   = CfgShort.glitch_cycles;

  ivory_timebase #(
      .CFG(AccelCfgDefault)
  ) u_timebase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .time_o (time_o),
      .stamp_o(stamp_o)
  );

  ivory_int_qualifier #(
      .CFG(AccelCfgDefault)
  ) u_qualifier_default (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .int_i      (int_i),
      .stamp_i    (stamp_o),
      .qualify_o  (qualify_o),
      .level_o    (level_o),
      .timestamp_o(timestamp_o),
      .int_sync_o (int_sync_o)
  );

  ivory_int_qualifier #(
      .CFG(CfgShort)
  ) u_qualifier_short (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .int_i      (int_i),
      .stamp_i    (stamp_o),
      .qualify_o  (short_qualify_o),
      .level_o    (short_level_o),
      .timestamp_o(short_timestamp_o),
      .int_sync_o (short_int_sync_o)
  );

endmodule
