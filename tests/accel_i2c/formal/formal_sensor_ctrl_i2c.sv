// Formal top of one sensor controller in the I2C block's configuration (specification,
// sections 8 and 11): as tests/accel_seq/formal/formal_sensor_ctrl.sv, with I2C set and every
// done carrying a free response error, so NACKs and stuck-bus errors come at any done.
module formal_sensor_ctrl_i2c
  import ivory_accel_pkg::*;
  import ivory_accel_i2c_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input sensor_cfg_t             cfg_i,
    input logic                    restart_i,
    input logic                    qualify_i,
    input logic                    level_i,
    input logic        [TimeW-1:0] timestamp_i,
    input logic                    int_sync_i,
    input logic        [TimeW-1:0] time_i,
    input logic                    grant_i,
    input logic                    done_i,
    input i2c_done_t               rdata_i
);

  localparam accel_cfg_t Cfg = seq_cfg(I2cCfgDefault);

  // The unit's own assertions read its outputs; this top only connects them.
  // verilator lint_off UNUSEDSIGNAL
  logic req_valid;
  sensor_req_t req;
  sensor_status_t status;
  i2c_sensor_event_t events;
  // verilator lint_on UNUSEDSIGNAL

  ivory_sensor_ctrl #(
      .CFG          (Cfg),
      .cfg_t        (sensor_cfg_t),
      .req_t        (sensor_req_t),
      .status_t     (sensor_status_t),
      .event_t      (i2c_sensor_event_t),
      .rdata_t      (i2c_done_t),
      .I2C          (1'b1),
      .ERR_NONE     (I2cErrNone),
      .ERR_ADDR_NACK(I2cErrAddrNack),
      .ERR_DATA_NACK(I2cErrDataNack)
  ) u_sensor_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .restart_i  (restart_i),
      .qualify_i  (qualify_i),
      .level_i    (level_i),
      .timestamp_i(timestamp_i),
      .int_sync_i (int_sync_i),
      .time_i     (time_i),
      .req_valid_o(req_valid),
      .req_o      (req),
      .grant_i    (grant_i),
      .done_i     (done_i),
      .rdata_i    (rdata_i),
      .status_o   (status),
      .event_o    (events)
  );

  // The proof starts in reset; later resets may come at any cycle.
  // The solver starts from this initial value; a formal top is never synthesized.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic                          granted_q;
  init_entry_t [InitEntries-1:0] table_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else if (grant_i) begin
      granted_q <= 1'b1;
    end else if (done_i) begin
      granted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    table_past_q <= cfg_i.init_table;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (grant_i) begin
      assume (req_valid);
    end
    if (done_i) begin
      assume (granted_q);
    end
    if (started_q && cfg_i.init_table != table_past_q) begin
      assume (restart_i || !cfg_i.enable);
    end
  end

endmodule
