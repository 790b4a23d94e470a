// Formal top of the register block: a free AXI4-Lite master and free status and event
// inputs; the scheduler acknowledges an apply only while it is requested (section 9).
module formal_csr
  import ivory_accel_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input axil_req_t                                        axil_req_i,
    input logic                                             apply_ack_i,
    input sensor_status_t [AccelCfgDefault.num_sensors-1:0] sensor_status_i,
    input sensor_event_t  [AccelCfgDefault.num_sensors-1:0] sensor_event_i,
    input logic                                             suspect_i,
    input logic           [                 SensorIdxW-1:0] suspect_sensor_i,
    input logic                                             drop_i,
    input logic           [                 SensorIdxW-1:0] drop_sensor_i,
    input logic           [                            5:0] fifo_level_i,
    input logic           [                      TimeW-1:0] time_i
);

  localparam accel_cfg_t Cfg = AccelCfgDefault;

  // The unit's own assertions read its outputs; this top only connects them.
  // verilator lint_off UNUSEDSIGNAL
  axil_rsp_t axil_rsp;
  sensor_cfg_t [Cfg.num_sensors-1:0] sensor_cfg;
  logic [Cfg.num_sensors-1:0] restart;
  logic apply_req;
  logic irq;
  logic [Cfg.num_sensors-1:0][6:0] dev_addr;
  // verilator lint_on UNUSEDSIGNAL

  ivory_csr #(
      .CFG(Cfg)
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
      .dev_addr_o      (dev_addr)
  );

  // The proof starts in reset; later resets may come at any cycle.
  // The solver starts from this initial value; a formal top is never synthesized.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (apply_ack_i) begin
      assume (apply_req);
    end
  end

endmodule
