// Test-plan cover point of the SPI bit engine (specification sections 4.2 and 4.5): a reset
// between the command byte and the SDIO turnaround of a read, seen at the engine's ports.
module ivory_spi3w_engine_cover
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       accept_i,
    input logic                       read_i,
    input logic                       sclk_i,
    input logic [CFG.num_sensors-1:0] ncs_i
);

  localparam int unsigned HalfPeriod = CFG.sclk_div / 2;
  localparam int unsigned CmdBits = 8;
  localparam int unsigned CountW = 8;

  // The trackers follow the ports at every edge, reset or not, so they hold the transfer's
  // progress up to the last edge before a reset; the cover needs a sampled rst_ni high first.
  logic              read_q;
  logic              sclk_q;
  logic [CountW-1:0] rises_q;
  logic [CountW-1:0] low_q;
  logic              selected;

  assign selected = !(&ncs_i);

  always_ff @(posedge clk_i) begin
    sclk_q <= sclk_i;
    if (accept_i) begin
      read_q <= read_i;
    end
    if (!selected) begin
      rises_q <= '0;
    end else if (sclk_i && !sclk_q) begin
      rises_q <= rises_q + CountW'(1);
    end
    if (selected && !sclk_i) begin
      low_q <= low_q + CountW'(1);
    end else begin
      low_q <= '0;
    end
  end

  // The last low cycle before the 8th rising edge of a read: SCLK is low H cycles, so the
  // 8th edge comes at the next clock edge and the enable falls one cycle later. A reset in
  // that cycle after the edge cuts the transfer between the command byte and the turnaround.
  logic before_eighth_rise;
  assign before_eighth_rise = selected && read_q && !sclk_i && rises_q == CountW'(CmdBits - 1)
      && low_q == CountW'(HalfPeriod - 1);

  reset_before_turnaround_c :
  cover property (@(posedge clk_i) (rst_ni && before_eighth_rise) ##1 !rst_ni);

endmodule

bind ivory_spi3w_engine ivory_spi3w_engine_cover #(
    .CFG(CFG)
) u_spi3w_engine_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .accept_i(req_valid_i && req_ready_o),
    .read_i  (req_i.cmd.read),
    .sclk_i  (sclk_o),
    .ncs_i   (ncs_o)
);
