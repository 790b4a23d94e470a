// Formal top of the register block in the I2C map (I2C_REGS, the I2C sequencer's specification,
// section 6): a free AXI4-Lite master and free status, event and bus inputs; the scheduler
// acknowledges an apply only while it is requested.
module formal_csr_i2c
  import ivory_accel_pkg::*;
  import ivory_accel_i2c_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input axil_req_t                                         axil_req_i,
    input logic                                              apply_ack_i,
    input sensor_status_t    [I2cCfgDefault.num_sensors-1:0] sensor_status_i,
    input i2c_sensor_event_t [I2cCfgDefault.num_sensors-1:0] sensor_event_i,
    input logic                                              suspect_i,
    input logic              [               SensorIdxW-1:0] suspect_sensor_i,
    input logic                                              drop_i,
    input logic              [               SensorIdxW-1:0] drop_sensor_i,
    input logic              [                          5:0] fifo_level_i,
    input logic              [                    TimeW-1:0] time_i,
    input logic                                              bus_clear_i,
    input logic                                              bus_stuck_i,
    input logic                                              scl_level_i,
    input logic                                              sda_level_i
);

  localparam accel_cfg_t Cfg = seq_cfg(I2cCfgDefault);

  // The unit's own assertions read its outputs; this top only connects them.
  // verilator lint_off UNUSEDSIGNAL
  axil_rsp_t axil_rsp;
  sensor_cfg_t [Cfg.num_sensors-1:0] sensor_cfg;
  logic [Cfg.num_sensors-1:0] restart;
  logic apply_req;
  logic irq;
  logic [Cfg.num_sensors-1:0][I2cAddrW-1:0] dev_addr;
  // verilator lint_on UNUSEDSIGNAL

  ivory_csr #(
      .CFG              (Cfg),
      .event_t          (i2c_sensor_event_t),
      .I2C_REGS         (1'b1),
      .ID_VALUE         (IdValueI2c),
      .POLL_PERIOD_RESET(PollPeriodDefaultI2c),
      .INIT_TABLE_RESET (default_init_table_i2c())
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axil_req_i      (axil_req_i),
      .axil_rsp_o      (axil_rsp),
      .sensor_cfg_o    (sensor_cfg),
      .restart_o       (restart),
      .apply_req_o     (apply_req),
      .apply_ack_i     (apply_ack_i),
      .sensor_status_i (sensor_status_i),
      .sensor_event_i  (sensor_event_i),
      .suspect_i       (suspect_i),
      .suspect_sensor_i(suspect_sensor_i),
      .drop_i          (drop_i),
      .drop_sensor_i   (drop_sensor_i),
      .fifo_level_i    (fifo_level_i),
      .time_i          (time_i),
      .irq_o           (irq),
      .dev_addr_o      (dev_addr),
      .bus_clear_i     (bus_clear_i),
      .bus_stuck_i     (bus_stuck_i),
      .scl_level_i     (scl_level_i),
      .sda_level_i     (sda_level_i)
  );

  // The proof starts in reset; later resets may come at any cycle.
  // The solver starts from this initial value; a formal top is never synthesized.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The register block keeps its own copies of the I2C map's constants: they are the
  // package's.
  always_comb begin
    offsets_f :
    assert (u_csr.gen_i2c_regs.RegBusStatusI2c == RegBusStatus
        && u_csr.gen_i2c_regs.RegBusClearCountI2c == RegBusClearCount
        && u_csr.gen_i2c_regs.RegBusStuckCountI2c == RegBusStuckCount
        && u_csr.gen_i2c_regs.RegI2cTimingI2c == RegI2cTiming
        && u_csr.gen_i2c_regs.RegStretchLimitI2c == RegStretchLimit
        && u_csr.gen_i2c_regs.SensDeviceAddrI2c == SensDeviceAddr
        && u_csr.gen_i2c_regs.SensNackCountI2c == SensNackCount);
    fields_f :
    assert (u_csr.gen_i2c_regs.BusStatusStuckI2c == BusStatusStuck
        && u_csr.gen_i2c_regs.BusStatusSclI2c == BusStatusScl
        && u_csr.gen_i2c_regs.BusStatusSdaI2c == BusStatusSda
        && u_csr.gen_i2c_regs.StatusNackI2c == StatusNack
        && u_csr.gen_i2c_regs.IrqNackI2c == IrqNack
        && u_csr.gen_i2c_regs.IrqBusClearI2c == IrqBusClear
        && u_csr.gen_i2c_regs.IrqBusStuckI2c == IrqBusStuck
        && u_csr.IrqCountI2cMap == IrqCountI2c);
    dev_addr_reset_f :
    assert (u_csr.gen_i2c_regs.DevAddrEvenI2c == default_dev_addr(
        0
    ) && u_csr.gen_i2c_regs.DevAddrOddI2c == default_dev_addr(
        1
    ) && u_csr.DevAddrW == I2cAddrW);
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (apply_ack_i) begin
      assume (apply_req);
    end
  end

endmodule
