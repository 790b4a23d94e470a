// Formal top of the transfer scheduler: free sensor requests and apply requests, and an
// engine that takes one transfer at a time and answers it once, as section 4.4 states.
module formal_scheduler
  import ivory_accel_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic        [AccelCfgDefault.num_sensors-1:0] sensor_req_valid_i,
    input sensor_req_t [AccelCfgDefault.num_sensors-1:0] sensor_req_i,
    input logic                                          spi_req_ready_i,
    input logic                                          spi_rsp_valid_i,
    input spi_rsp_t                                      spi_rsp_i,
    input logic                                          apply_req_i
);

  localparam accel_cfg_t Cfg = AccelCfgDefault;

  // The unit's own assertions read its outputs; this top only connects them.
  // verilator lint_off UNUSEDSIGNAL
  logic [Cfg.num_sensors-1:0] grant;
  logic [Cfg.num_sensors-1:0] done;
  logic [MaxBurstBytes-1:0][7:0] rdata;
  logic spi_req_valid;
  spi_req_t spi_req;
  logic frame_valid;
  frame_req_t frame;
  logic apply_ack;
  // verilator lint_on UNUSEDSIGNAL

  ivory_scheduler #(
      .CFG(Cfg)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sensor_req_valid_i(sensor_req_valid_i),
      .sensor_req_i      (sensor_req_i),
      .grant_o           (grant),
      .done_o            (done),
      .rdata_o           (rdata),
      .spi_req_valid_o   (spi_req_valid),
      .spi_req_ready_i   (spi_req_ready_i),
      .spi_req_o         (spi_req),
      .spi_rsp_valid_i   (spi_rsp_valid_i),
      .spi_rsp_i         (spi_rsp_i),
      .frame_valid_o     (frame_valid),
      .frame_o           (frame),
      .apply_req_i       (apply_req_i),
      .apply_ack_o       (apply_ack)
  );

  // The proof starts in reset; later resets may come at any cycle.
  // The solver starts from this initial value; a formal top is never synthesized.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The engine: busy from the accepting edge until its one response, not ready meanwhile,
  // and the response names the sensor and direction of the request it took.
  logic                  engine_busy_q;
  logic [SensorIdxW-1:0] engine_sensor_q;
  logic                  engine_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_busy_q   <= 1'b0;
      engine_sensor_q <= '0;
      engine_read_q   <= 1'b0;
    end else if (spi_req_valid && spi_req_ready_i) begin
      engine_busy_q   <= 1'b1;
      engine_sensor_q <= spi_req.sensor;
      engine_read_q   <= spi_req.cmd.read;
    end else if (spi_rsp_valid_i) begin
      engine_busy_q <= 1'b0;
    end
  end

  // Strengthening invariant for the induction only: the engine is busy exactly while the
  // scheduler's granted transfer has been taken and not yet answered.
  always_comb begin
    if (started_q && rst_ni) begin
      inv_engine_f :
      assert (engine_busy_q == (u_scheduler.busy_q && !u_scheduler.handover_q) &&
          (!engine_busy_q || (engine_sensor_q == u_scheduler.owner_q &&
          engine_read_q == u_scheduler.granted_q.cmd.read)));
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (engine_busy_q) begin
      assume (!spi_req_ready_i);
    end
    if (spi_rsp_valid_i) begin
      assume (engine_busy_q && spi_rsp_i.sensor == engine_sensor_q
          && spi_rsp_i.read == engine_read_q);
    end
  end

endmodule
