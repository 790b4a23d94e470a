// Formal harness of the SPI bit engine at the default configuration: every input free, reset
// in the first cycle and free after it, and the requester's one obligation assumed.
module formal_spi3w_engine
  import ivory_accel_pkg::*;
(
    input logic     clk_i,
    // The formal properties read the reset as a condition of each clocked check.
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic     req_valid_i,
    input spi_req_t req_i,
    input logic     sdio_i
);

  localparam accel_cfg_t Cfg = AccelCfgDefault;

  // The unit's outputs have no load here: its properties sit inside it.
  // verilator lint_off UNUSEDSIGNAL
  logic                           req_ready;
  logic                           rsp_valid;
  spi_rsp_t                       rsp;
  logic                           sclk;
  logic     [Cfg.num_sensors-1:0] ncs;
  logic                           sdio;
  logic                           sdio_oe;
  // verilator lint_on UNUSEDSIGNAL
  // The solver starts from any state; only this flag has an initial value, so that the
  // first cycle is a reset.
  // verilator lint_off PROCASSINIT
  logic                           first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end
  // verilator lint_on PROCASSINIT

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  // An accepted request names a sensor on the bus and 1..MaxBurstBytes data bytes (the
  // engine reports any other as a requester error in simulation). Nothing else is assumed:
  // the request may change or be withdrawn at any time, SDIO is any value in any cycle.
  always_comb begin
    if (req_valid_i && req_ready) begin
      assume (32'(req_i.sensor) < Cfg.num_sensors);
      assume ((32'(req_i.cmd.nbytes) >= 1) && (32'(req_i.cmd.nbytes) <= MaxBurstBytes));
    end
  end

  ivory_spi3w_engine #(
      .CFG(Cfg)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_i      (req_i),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .sclk_o     (sclk),
      .ncs_o      (ncs),
      .sdio_o     (sdio),
      .sdio_oe_o  (sdio_oe),
      .sdio_i     (sdio_i)
  );

endmodule
